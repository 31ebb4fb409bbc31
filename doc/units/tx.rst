=============================
Transmit overhead generator
=============================

The transmit overhead generator takes the add telecom bus on the system
timing and builds the line signal. Its front rebuilds the frame position of
every add word from the request timing and interprets the source's pointers
with instances of the receive pointer interpreters. The high-order pointer
generator passes valid source pointers and their justifications unchanged
and sends AIS-P or an unequipped signal where the path or the host requires
it. The path and transport overhead stages follow. Sections 1 and 2 fix the
back-reporting rules that the correlator, the generator and the reference
model share.

1. Back-reported REI
====================

1.1 Pending counts
------------------

REI is kept in the correlator as a pending count per channel. Every received
block adds its error count to the pending count of its channel, and the count
saturates at the maximum of the transmitted field. A transmitted REI field
sends the pending count and clears it, so two blocks that fall into one
transmit period share one field and no error is ever reported twice. The
channels and their increments are given in the following table.

=================  ===============================  =============================  ============================
Channel            Record that adds                 Increment                      Saturates at
=================  ===============================  =============================  ============================
Line (REI-L)       MS record with ``bip_valid``     ``bip_err`` (B2 violations)    ``tx_dcpm_line_rei_max_i``
Path (REI-P)       HP record of a PT path with      ``bip_err`` (B3 violations)    8
                   ``bip_valid``
Tributary (REI-V)  LP record of a PT tributary      1 when ``bip_err`` is not 0    1
                   with ``bip_valid``
=================  ===============================  =============================  ============================

The line increment is the same in both standards and whatever the M0/M1
option, because the transmit side sets ``tx_dcpm_line_rei_max_i`` to the
largest value its field can carry (255 for M1 alone, 96 for M1 in the
12-slot build, 1,536 for M0/M1 at STM-64). A record of a NIM path or tributary adds nothing. A record that is
dropped by a channel clear adds nothing, and a clear sets the pending count
of every channel it hits to 0. After reset every pending count is 0.

1.2 Line count timing
---------------------

``dcpm_tx_line_rei_o`` shows the line count at every cycle. A take
(``tx_dcpm_line_take_i`` high in cycle *n*) sends the value shown in cycle
*n*, and the count shown in cycle *n* + 1 holds only what was added in cycle
*n*. An MS record on the input in cycle *m* adds to the count shown from
cycle *m* + 2, so a record in cycle *n* - 1 meets the take and is kept.
The count never exceeds ``tx_dcpm_line_rei_max_i`` for more than one cycle,
including after that input is lowered.

1.3 Path and tributary lookups
------------------------------

The path and tributary counts are read by a lookup on
``tx_dcpm_path_req_i[l]`` or ``tx_dcpm_trib_req_i[l]``, answered on the
response port of the same lane exactly ``BACK_LAT`` (2) cycles after the
request. A request in cycle *n* answers with the count as it stands after
every record on the inputs up to cycle *n* - 1. A record on the inputs in
cycle *n* or later is not in that answer and is kept. A request with
``take`` set clears the count it answers with, and a record of cycle *n*
then starts the new count. A request without ``take`` changes nothing.

A path request on lane ``l`` must carry a path number ``p`` below
``STS_NUM * 4 / 3`` with ``p mod 4`` equal to ``l``. A tributary request
on lane ``l`` must carry a tributary ``t`` below ``STS_NUM * 28`` whose
slot ``t div 28`` has ``slot mod 4`` equal to ``l``. Any other request is
answered with every field 0 and has no effect.

2. Back-reported RDI, ERDI and RFI
==================================

2.1 Levels
----------

RDI and ERDI are raw levels derived from the stored defect vector of the
channel. The transmit generator holds each RDI for the minimum duration of
section 2.3. A channel that is not present (section 3.2 of the correlator
specification), or a NIM path or tributary, sends no RDI and the ERDI code
``001``. For a PT channel the defects fall into the classes of the
following table, taken from the consequent-action rows of the SDH/SONET
comparison table (sections "Path" and "VC-2/12/11 [VT-6/2/1.5]").

==============  ==============================================  ==========
Class           High-order path or tributary defects            ERDI code
==============  ==============================================  ==========
Server          Line AIS action (paths only), AIS, LOP, SRV,     ``101``
                INIT
Connectivity    UNEQ, TIM                                        ``110``
Payload         PLM                                              ``010``
None            None of the above                                ``001``
==============  ==============================================  ==========

The ERDI code is that of the first class that applies, in the order of the
table. ``rdi`` is set in SDH for the server and connectivity classes and in
SONET for the server class only. LOM of the high-order path reaches the
tributaries as SRV. VC-AIS and PDI give no RDI. RDI-L
(``dcpm_tx_line_rdi_o``) is the line AIS action of the correlator (LOS,
LOF, TIM with ``DEF_RS_TIM_AIS``, or AIS-L).

``rfi`` of a path is 0. ``rfi`` of a tributary is set at the close of the
third second in a row in which the tributary's RDI level was set, and
cleared at the close of the tenth second in a row in which it was not
(correlator specification, section 11.2). It is meant for V5 bit 4 of a
VT1.5 (TU-11) only.

2.2 Update timing
-----------------

The delays from an input to the back-reporting outputs are given in the
following table. A record acts on a lookup when the request is made in the
given cycle or later.

===================================  ==============================================
Input in cycle *m*                   Seen by
===================================  ==============================================
MS record or RS record               ``dcpm_tx_line_rdi_o`` from cycle *m* + 4
MS record                            ``dcpm_tx_line_rei_o`` from cycle *m* + 2
HP record, REI                       Path request in cycle *m* + 1
HP record or clear, RDI and ERDI     Path request in cycle *m* + 2
LP record or clear, every field      Tributary request in cycle *m* + 1
===================================  ==============================================

2.3 RDI minimum durations
-------------------------

The minimum time for which RDI is sent after a defect that lasted less is
given in the following table. Low-order minimums count transmitted V5 bytes
of the tributary, because a V5 byte leaves only once every four frames.

=====================  ==================  ==================
Layer                  SDH                 SONET
=====================  ==================  ==================
Line (K2 bits 6-8)     1 frame             20 frames
High-order path (G1)   1 frame             20 frames
TU-3 path (G1)         1 frame             20 frames
Low-order path (V5)    1 V5 byte           20 V5 bytes
=====================  ==================  ==================

3. Transmit chain
=================

3.1 Stages
----------

The transmit direction is one stream of ``fzo_tx_word_t`` words, one word for
every add request, with no backpressure. The stages are listed in the
following table in stream order, with their latency from input word to output
word.

==========================  =============================================  ========
Stage                       Job                                            Cycles
==========================  =============================================  ========
``fzo_tx_add``              Add word, frame position and TOH marks         1
``fzo_rx_hpi`` instance     AU/STS pointer marks of the add stream         5
``fzo_tx_h4``               H4 bits 7 and 8 from the add V1 marks          1
``fzo_rx_lpi`` instance     H4 multiframe and tributary marks (``LO_EN``)  6
``fzo_tx_lpg``              Low-order pointers and POH (``LO_EN``)         5
``fzo_tx_hptr``             High-order pointer generator                   2
``fzo_tx_hpoh``             High-order path overhead                       own
``fzo_tx_toh``              Transport overhead, B1, scrambler              own
==========================  =============================================  ========

The cycle count of ``fzo_tx_add`` is counted from the add word on
``add_data``, which itself follows its request by ``ADD_LAT`` (2) cycles. A
request in cycle ``t`` therefore leaves ``fzo_tx_hptr`` in cycle ``t + 22``
(``t + 11`` with ``LO_EN = 0``). The transmit-only marks (``tx``) are delayed
beside the two interpreter instances, so every mark stays with its byte.

Both interpreter instances run the receive rule set unchanged. The
high-order instance has ``los`` and ``lof`` tied low, and its channel clears
drive ``fzo_tx_hptr`` and ``fzo_tx_hpoh``. Its concatenation provisioning
(``CONC``) and vote mode are its own registers in sub-window 1, and the
slot modes of the low-order instance are its own registers in sub-window 2.
The channel clears of the low-order instance drive ``fzo_tx_lpg`` and
``fzo_tx_hpoh``. Both instances follow ``cfg_glob_i.sdh``.

3.2 Host window
---------------

The window of the unit is split by word-address bits 17:15 as listed in the
following table. Each sub-unit sees bits 14:0 and keeps its own access
timing. A select of 6 or 7, or of 2 or 5 with ``LO_EN = 0``, is answered in
the cycle of the request with ``err`` set.

=======  ==============  ===============================================
Select   Unit address    Sub-unit
=======  ==============  ===============================================
0        ``0x00000``     ``fzo_tx_hptr`` and the add front (section 7)
1        ``0x08000``     High-order interpreter instance
2        ``0x10000``     Low-order interpreter instance
3        ``0x18000``     ``fzo_tx_hpoh``
4        ``0x20000``     ``fzo_tx_toh``
5        ``0x28000``     ``fzo_tx_lpg`` (section 8)
=======  ==============  ===============================================

3.3 Reset and sweep
-------------------

``init_busy_o`` and ``irq_o`` are the OR of the stages' own outputs.
``init_busy_o`` is one input of the elastic store's core-busy OR at the top
and holds its add requests, so no add word is requested while any transmit
stage sweeps. The
elastic store also holds them during its own sweep and while the core is in
reset. The front drops every word until its first frame-start request
(section 4.1), so after a reset ``line_tx_valid`` stays low until the first
``add_fs_req`` after the sweeps.

4. Add front
============

4.1 Frame position
------------------

``fzo_tx_add`` rebuilds the frame position of every add word from the
request timing alone. A request with ``es_tx_fs_req_i`` set is word 0 of a
frame (row 0, column 0, word index 0). Every further request is the next word
in row, column and word-index order, and the position wraps to word 0 after
the last word of a frame if no frame-start request has come. A frame-start
request always restarts at word 0, so a re-phase of the system timing cuts
the transmitted frame short exactly as it cuts the system frame. Requests
before the first frame-start request after reset make no word.

The output word carries ``valid``, ``fs``, ``row``, ``col``, ``word_idx``, the
data and the framer's marks ``soh``, ``loh``, ``hptr`` and ``hptr_idx`` with
the values of the receive framer (the same on every lane), so the interpreter
instance sees the add stream exactly as the receive side sees a framed line.
The ``tx`` marks ``add_spe``, ``add_j1`` and ``add_v1`` are the add bus marks
of the byte. Every other mark is 0.

4.2 Add word checks
-------------------

The add word of a request is taken in the cycle ``ADD_LAT`` (2) cycles after
it. The outcomes are given in the following table.

======================================  =====================================================
Case                                    Outcome
======================================  =====================================================
``add_valid`` high 2 cycles after a     Word taken with its data and marks
request
``add_valid`` low 2 cycles after a      Word taken as ``0xFFFFFFFF`` with every add mark 0,
request                                 ``ADD_MISS`` counts 1, ``IRQ_CHG.ADD_MISS`` is set
``add_valid`` high in a cycle with no   Word ignored, ``ADD_EXTRA`` counts 1,
request 2 cycles before                 ``IRQ_CHG.ADD_EXTRA`` is set
======================================  =====================================================

A missing word in a path with a valid pointer is all ones in the payload and
usually an invalid pointer in H1/H2, so the path follows the rules of the
interpreter instance from there.

5. H4 regeneration
==================

``fzo_tx_h4`` rewrites bits 7 and 8 of H4 (``data[1:0]`` of the byte marked
``hopoh`` with ``poh_row`` 5) so that the multiframe follows the add V1
marks. Following ITU-T G.707 clause 9.3.1.6, the H4 of an SPE carries the
phase of the next SPE. The SPE whose row-0 bytes carry a V1 mark is phase 0,
so the H4 bits of the SPEs are as listed in the following table.

=====================  ===============
SPE                    H4 bits 7 and 8
=====================  ===============
Carries V1 (phase 0)   01
Carries V2 (phase 1)   10
Carries V3 (phase 2)   11
Carries V4 (phase 3)   00
=====================  ===============

A path is regenerated when the SLOT mode of its head in the low-order
interpreter instance is VT (for a ``CONC_1`` slot) or TU3 or TUG2 (for an
AU-4 head, ``CONC_3C``). The unit keeps its own copy of the MODE field of
every SLOT register, taken from the writes acknowledged in sub-window 2.
Every other H4 passes unchanged, and nothing is regenerated with
``LO_EN = 0``.

Each regenerated path keeps a phase and a V1 flag. The head's J1 (``hoj1``)
clears the flag. A byte of any slot of the path with ``spe`` and ``add_v1``
set sets it, so the V1 bytes of all three TUG-3s of an AU-4 count. At the H4
byte the phase of the current SPE is 0 if the flag is set and the stored
phase otherwise, the H4 bits are that phase plus 1 (modulo 4), and that value
is stored as the phase of the next SPE. A path whose source sends no V1 mark
therefore carries a continuous, correct H4 sequence, and the first V1 mark
realigns it.

6. High-order pointer generator
===============================

6.1 Frame modes
---------------

``fzo_tx_hptr`` decides, at the H1 byte of every slot, the mode of the slot
for one frame, from that H1 to the byte before the next H1. The span covers
H1, H2, H3 and exactly the payload positions of the pointer frame that starts
at that H3 (rows 3 to 8 and rows 0 to 2 of the next frame). The inputs of the
decision are uniform over a concatenation group, so every slot of a group
takes the same mode. They are listed in the following table.

=================  =============================================================
Input              Value at the slot's H1
=================  =============================================================
``force_ais``      ``FORCE_AIS`` bit of the byte's ``path``, as sampled at the
                   frame start word
``force_uneq``     ``FORCE_UNEQ`` bit of the byte's ``path``, sampled likewise
``fail``           ``ho_srv_fail`` of the H1 byte, the group's server fail in
                   the previous pointer frame
``restruct``       A channel clear of the interpreter instance for the slot's
                   STS-3 group arrived in the previous frame, before its row-3,
                   column-3, word-0 word reached stage 1
=================  =============================================================

A clear counts for the frame after the one in which it arrives, and a
structure change that moves a slot between head and member also puts the
group in LOP or LOPC, so ``fail`` holds AIS-P until the source's pointer is
accepted again. ``src_ok`` is ``not fail and not restruct``. The modes are
chosen in the order of the following table.

====  ============  ===============================  ===============================
Ord   Mode          Condition                        Pointer bytes sent
====  ============  ===============================  ===============================
1     ``AIS``       ``force_ais``                    All ones
2     ``UNEQ_SRC``  ``force_uneq`` and ``src_ok``    Source H1, H2, H3 unchanged
3     ``UNEQ_OWN``  ``force_uneq``                   Own pointer (section 6.3)
4     ``AIS``       not ``src_ok``                   All ones
5     ``PASS``      otherwise                        Source H1, H2, H3 unchanged
====  ============  ===============================  ===============================

A source pointer never follows the own pointer directly. A far end in NORM
on offset 522 would take a source offset whose bits differ from it in an
increment or decrement pattern as a justification, and so misalign the
path. Each slot therefore keeps a bridge count, set to 3 in every
``UNEQ_OWN`` frame. A frame that the table makes ``PASS`` or ``UNEQ_SRC``
while the count is not 0 is sent as ``AIS`` instead, and every ``AIS`` frame
lowers the count by one. After an own pointer the far end thus sees at least
three AIS-P frames, so it is in AIS and accepts the source pointer as a new
pointer.

6.2 Bytes and marks
-------------------

The generator changes only the bytes of a slot from its H1 to the byte before
its next H1, and only H1, H2, H3 and the payload positions (columns 3 to 89)
among them. Other transport overhead bytes pass unchanged with no mark. What
each mode does to those bytes is given in the following table.

============  ===========================================================================
Mode          Bytes and marks
============  ===========================================================================
``PASS``      Data and marks unchanged. A payload byte whose ``ho_srv_fail`` is set
              becomes ``0xFF`` with ``ho_ais``, so AIS-P starts at position 0 of the
              pointer frame in which the source pointer fails.
``AIS``       H1, H2, H3 and every payload byte become ``0xFF`` with ``ho_ais`` set.
``UNEQ_SRC``  Data and marks unchanged, ``ho_uneq`` set.
``UNEQ_OWN``  H1, H2 and H3 carry the own pointer, ``ho_uneq`` is set, and the SPE
              marks are those of offset 522 (section 6.3).
============  ===========================================================================

Because ``PASS`` and ``UNEQ_SRC`` send the source's pointer bytes, a valid
source pointer and its justifications leave in the same frame. In a
decrement frame the source's data byte in H3 goes out, and in an increment
frame the stuff byte after H3 goes out, both marked by the interpreter
instance (``h3_data``, ``pj_stuff``). The generator never sends NDF of its
own and never re-codes a source pointer. A return from ``AIS`` or
``UNEQ_OWN`` (after the bridge of section 6.1) to a source pointer sends the
source's H1/H2 unchanged, which the far end accepts as three equal new
pointers (or at once when the source sends NDF). A justification of the source in the return frame is sent as it came,
and the far end follows the new offset once it accepts it.

6.3 Own pointer
---------------

The own pointer is offset 522 with NDF disabled, which places J1 at row 0,
column 3 of the frame. The bytes are listed in the following table. The SS
bits are ``10`` in both standards, as on the drop bus.

======  ===============  ===============
Byte    Head             Member
======  ===============  ===============
H1      ``0x6A``         ``0x9B``
H2      ``0x0A``         ``0xFF``
H3      ``0x00``         ``0x00``
======  ===============  ===============

In a ``UNEQ_OWN`` frame every payload byte of the slot has ``spe`` set. On
the head, the column-3 bytes have ``hopoh`` set with ``poh_row`` equal to the
row, and the row-0 column-3 byte has ``hoj1``. ``fstuff`` is set in columns
32 and 61 of a ``CONC_1`` slot and in column 3 of a member in the fixed stuff
ranks. ``h3_data``, ``pj_stuff``, ``ptr_inc``, ``ptr_dec``, ``ptr_ndf`` and
every low-order mark are 0.

6.4 Mark check
--------------

In every byte of a slot whose frame mode was decided with ``src_ok`` set and
whose ``ho_srv_fail`` is clear, the add marks are compared with the
interpreter instance's marks: ``add_spe`` with ``spe`` and ``add_j1`` with
``hoj1``. V1 marks are not checked here. A slot that had at least one
mismatch since its last H1 reports it at its next H1: its ``MARK_ERR`` bit is
set, ``MARK_COUNT`` counts 1 and ``IRQ_CHG.MARK`` is set. The bit and count
are per slot, so a misplaced J1 shows on the head and a misplaced SPE on
every slot of the group that sees it.

6.5 Justification counts
------------------------

Per group head the generator keeps the counts of the following table in a
``fzo_cnt_table`` (common blocks specification, section 8) of four 12-bit
counters per head slot, swapped by ``tick_i.sec``. An event in the cycle of
``tick_i.sec`` counts in the second that ends. A count is taken at the head's
H3 byte on its ``ptr_inc`` or ``ptr_dec`` mark, in the cycle in which the
byte leaves stage 1.

============  ===========================================================
Counter       Counts
============  ===========================================================
``PPJC_GEN``  Increments sent, in a ``PASS`` or ``UNEQ_SRC`` frame (PJE+)
``NPJC_GEN``  Decrements sent, in a ``PASS`` or ``UNEQ_SRC`` frame (PJE-)
``PPJC_ADD``  Increments received on the add bus, in any mode
``NPJC_ADD``  Decrements received on the add bus, in any mode
============  ===========================================================

The counters saturate at 4,095. ``PJCS_GEN`` of a second is 1 when
``PPJC_GEN + NPJC_GEN > 0``, and ``PJCDIFF`` is
``|(PPJC_GEN - NPJC_GEN) - (PPJC_ADD - NPJC_ADD)|``. Both are computed from the
snapshot when it is read.

7. Registers of sub-window 0
============================

7.1 Access
----------

Every request is answered with ``ack`` exactly 3 cycles after the first cycle
in which ``req`` is seen high. The request must be low in the cycle after
``ack``. An unmapped address answers with ``err`` and has no effect. Writes to
read-only words are acknowledged and ignored. Byte strobes are ignored. A
``FORCE_AIS`` or ``FORCE_UNEQ`` write acknowledged before the frame start word
reaches stage 1 of ``fzo_tx_hptr`` applies from the H1 bytes of that frame.

7.2 Map
-------

The registers are listed in the following table at word offsets of
sub-window 0. ``P`` is ``path_num(STS_NUM)`` (256 or 64). Path bits at ``P``
or above and slot bits at ``STS_NUM`` or above read 0 and ignore writes.

==================  ==============  ======  =====  =================================================
Offset              Name            Access  Reset  Fields
==================  ==============  ======  =====  =================================================
0x000               ``STATUS``      RO      0      [0] ``INIT`` count table sweep, [1] ``SYNC`` a
                                                   frame-start request has been seen
0x001               ``IRQ_CHG``     W1C     0      [0] ``MARK``, [1] ``ADD_MISS``, [2] ``ADD_EXTRA``
0x002               ``IRQ_MASK``    RW      0      Mask bits for ``IRQ_CHG``, 1 enables
0x003               ``ADD_MISS``    WC      0      [15:0] requested words without ``add_valid``
0x004               ``ADD_EXTRA``   WC      0      [15:0] ``add_valid`` words without a request
0x005               ``MARK_COUNT``  WC      0      [15:0] slot frames with a mark mismatch
0x040 + i           ``FORCE_AIS``   RW      0      Bit ``j`` forces AIS-P on path ``32i + j``,
                                                   ``i`` 0 to 7
0x048 + i           ``FORCE_UNEQ``  RW      0      Bit ``j`` forces unequipped on path ``32i + j``
0x050 + i           ``MARK_ERR``    W1C     0      Bit ``j`` set on a mark mismatch of slot
                                                   ``32i + j``, ``i`` 0 to 5
0x1000 + s          ``SLOT``        RO      1      [1:0] mode (0 ``PASS``, 1 ``AIS``, 2
                                                   ``UNEQ_SRC``, 3 ``UNEQ_OWN``), [2] ``src_ok``,
                                                   of the current frame of slot ``s``
0x2000 + 4s + k     ``PJC``         RO      0      Last completed second of head slot ``s``,
                                                   word ``k`` of section 7.3
==================  ==============  ======  =====  =================================================

A ``WC`` count saturates at 65,535, and any write clears it. A clearing write
and an increment in the same cycle leave the increment. A set of a
``MARK_ERR`` or ``IRQ_CHG`` bit in the cycle of its write-one-to-clear is
kept. After a reset every slot is in ``AIS`` until its first H1.

7.3 Count words
---------------

The four words of a head slot are listed in the following table. The path
of a head is its slot for ``CONC_1`` and ``STS_NUM`` plus its slot for a
concatenated group, as in the elastic store. A member slot reads zero.

=====  ============================================================
Word   Fields
=====  ============================================================
0      [11:0] ``PPJC_GEN``, [27:16] ``NPJC_GEN``
1      [11:0] ``PPJC_ADD``, [27:16] ``NPJC_ADD``
2      [0] ``PJCS_GEN``
3      [12:0] ``PJCDIFF``
=====  ============================================================

7.4 Storage
-----------

All state of the front, the H4 regeneration and the pointer generator is in
flops. The largest parts are listed in the following table for the default
build. No array exceeds 4,096 bits per lane, so no macro is used.

=============================  ==========================================
State                          Size
=============================  ==========================================
Slot entries (mode, bridge)    4 lanes x 48 x 6 bits
H4 phase and V1 flag           4 lanes x 48 x 3 bits, 192 x 2 mode bits
Forced modes and their copy    4 x 256 bits
Justification count table      4 lanes x 2 banks x 48 x 50 bits (flops)
``MARK_ERR``                   192 bits
=============================  ==========================================

8. Low-order pointers and path overhead
=======================================

8.1 Tributary modes
-------------------

``fzo_tx_lpg`` sits between the low-order interpreter instance and
``fzo_tx_hptr`` and is present only with ``LO_EN = 1``. It works on the marks
that the instance sets on the add stream (``vbyte``, ``vbyte_idx``,
``vt_spe``, ``lo_start``, ``lopoh``, ``lo_type``, ``trib``,
``lo_ptr_state``, ``lo_srv_fail``), so the tributary structure is the
instance's ``SLOT`` provisioning in sub-window 2. A byte belongs to a tributary when its
``lo_ptr_state`` is not ``PTR_INIT``. The latency is 5 cycles for every word,
valid or not, so the stage adds 5 cycles to the chain of section 3.1.

At the V1 byte of every VT tributary the stage decides the mode of the
tributary from that V1 to the byte before its next V1, so one decision covers
V1, V2 and the whole pointer frame that starts at V2. The modes are tried in
the order of the following table. ``src_ok`` is ``lo_srv_fail`` of the V1 byte
inverted, and ``restruct`` is a clear posted for the tributary since its
last V1 (section 8.9).

====  ========  ==========================================  ==============================
Ord   Mode      Condition                                   V1 and V2 sent
====  ========  ==========================================  ==============================
1     ``AIS``   ``restruct``                                All ones
2     ``AIS``   ``FORCE_AIS``                               All ones
3     ``UNEQ``  ``FORCE_UNEQ`` and ``src_ok``               Source V1 and V2 unchanged
4     ``OWN``   ``FORCE_UNEQ``                              Own pointer (section 8.3)
5     ``AIS``   not ``src_ok``                              All ones
6     ``PASS``  otherwise                                   Source V1 and V2 unchanged
====  ========  ==========================================  ==============================

A source pointer never follows the own pointer directly, for the reason
given in section 6.1. Each tributary keeps a bridge count, set to 3 in every
``OWN`` span. A span that the table makes ``PASS`` or ``UNEQ`` while the
count is not 0 is sent as ``AIS``, and every ``AIS`` span lowers the count by
one. After an own pointer the far end therefore sees at least three
superframes of AIS-V and accepts the source pointer as a new pointer.

A TU-3 is decided in the same way at its H3 (the ``vbyte`` in row 2), and
the mode holds from that H3 to the H2 of the next frame. The modes, the
bridge count, the release of forced AIS in a justification frame and the
justification counts are the same as for a VT, with H1 and H2 in place of V1
and V2. The VC-3 path overhead of a TU-3 is generated by ``fzo_tx_hpoh``
(section 9), which also writes the B3 of a TU-3 sent unequipped.

The stage tells ``fzo_tx_hpoh`` how each TU-3 byte leaves by the transmit
marks of the following table. Each mark covers H1 to H3 and every VC-3 byte
of the span, so ``fzo_tx_hpoh`` learns the state of the VC-3 from the mark,
and not from the H3 byte. Both marks are 0 on every other byte.

===========  ==========================================================
Mark         TU-3 bytes that carry it
===========  ==========================================================
``lo_ais``   Mode ``AIS``, and mode ``PASS`` with ``lo_srv_fail`` set
``lo_uneq``  Modes ``UNEQ`` and ``OWN``
===========  ==========================================================

In mode ``OWN`` the stage also replaces the marks ``vt_spe``, ``lo_start``,
``lopoh`` and ``poh_row`` of every TU-3 byte with those of the own VC-3
(section 8.3), because the interpreter instance keeps marking the VC-3 at
the offset it holds. The path overhead stage therefore writes the B3 of the
own VC-3 into the byte that the far end reads as B3.

8.2 Bytes sent
--------------

The bytes of a tributary in each mode are given in the following table. Bytes
that belong to no tributary pass unchanged.

==========  =======================================================================
Mode        Bytes
==========  =======================================================================
``PASS``    Data unchanged, except that a byte with ``lo_srv_fail`` set becomes
            ``0xFF``, so AIS-V starts at position 0 of the pointer frame in which
            the source pointer fails. The V5, J2 and K4 bytes of a terminated
            tributary are generated (sections 8.5 to 8.7).
``AIS``     Every byte of the tributary (V bytes, stuff and SPE bytes) is ``0xFF``.
``UNEQ``    V bytes and the stuff byte of an increment frame unchanged. Every
            ``vt_spe`` byte is 0, except that V5 carries the BIP-2 in bits 1 and 2.
``OWN``     V1 (TU-3 H1) carries the own pointer. Every other byte is 0, except the
            own V5 of a VT, which carries the BIP-2 in bits 1 and 2.
==========  =======================================================================

Because ``PASS`` and ``UNEQ`` send the source V1 and V2, a valid source
pointer and its justifications leave in the same superframe. In a
decrement frame the data byte in V3 leaves as it came, and in an increment
frame the stuff byte after V3 leaves as it came. The stage never sends NDF of
its own and never re-codes a source pointer. A return from ``AIS`` sends the
source pointer unchanged, and the far end accepts it as three equal new
pointers.

8.3 Own pointer
---------------

The own pointer is offset 0 with NDF disabled, so the own V5 is the first
byte of the tributary after V2. V1 is ``0110 SS 00`` with the SS bits of the
size (11 for VT1.5, 10 for VT2, 00 for VT6) and V2 is ``0x00``. V3 and V4 are
0 and no justification is ever sent. The BIP-2 runs over every tributary
byte other than V1 to V4, from one own V5 to the next. The first own V5
covers the bytes sent since the last V5 before the span. The own pointer of a
TU-3 is ``0110 10 00`` in H1 and 0 in H2 and H3, so its VC-3 starts right
after H3 with every byte 0.

The TU-3 bytes are counted from the one after H3 (byte 0) in the tributary
record, and the count restarts at every H3. H1 and H2 of the next frame are
bytes 595 and 681, and the own VC-3 fills the bytes in between. Its path
overhead byte of row ``r`` (J1 at row 0) is byte ``85r`` for ``r`` up to 6,
596 for row 7 and 682 for row 8. In mode ``OWN`` a TU-3 byte leaves with
``vt_spe`` set on every VC-3 byte, ``lopoh`` and ``poh_row`` on the overhead
bytes and ``lo_start`` on byte 0, and with all four clear on H1 to H3.

8.4 VC size and path overhead positions
---------------------------------------

The size of a tributary comes with every byte in its ``lo_type`` mark, which
the interpreter instance sets from its provisioning, so it is known from the
first byte after a reset or a structure change. The sizes and the step N of
the path overhead places are listed in the following table.

=====  ================  ===============  =========
Size   ``lo_type``       Tributary        Step N
=====  ================  ===============  =========
1      ``TRIB_VT15``     VT1.5 / TU-11    26
2      ``TRIB_VT2``      VT2 / TU-12      35
3      ``TRIB_VT6``      VT6 / TU-2       107
=====  ================  ===============  =========

The path overhead bytes are found by their place in the VC, counted in
``vt_spe`` bytes from V5 (place 0). J2 is at place N, N2 (Z6) at 2N and
K4 (Z7) at 3N. A tributary has J2 and K4 bytes only once a V5 has been seen.
N2 always passes from the add bus. A byte marked ``TRIB_TU3`` belongs to a
TU-3, whose only V byte is its H3.

8.5 V5 of a terminated tributary
--------------------------------

A tributary is terminated when its ``TERM`` bit is set. In mode ``PASS`` the
stage builds its V5 byte (the ``lo_start`` byte without ``lopoh``) from the
fields of the following table, bit 1 first. The V5 also decides whether the
J2 and K4 bytes of the VC that it starts are generated: they are when the V5
is generated, and they are sent as generated only while the mode is still
``PASS`` with ``lo_srv_fail`` clear.

=====  ==========  ===============================================================
Bits   Field       Value
=====  ==========  ===============================================================
1-2    BIP-2       Even parity over the odd and the even bits of every ``vt_spe``
                   byte of the previous VC as sent, its V5 included
3      REI-V       1 when the answered pending count is not 0
4      RFI-V       ``rfi`` of the answer for a VT1.5 (size 1), 0 for every other size
5-7    Label       ``LABEL`` field of the tributary
8      RDI-V       RDI bit of the answer, or a running hold (below)
=====  ==========  ===============================================================

The V5 byte raises a request on ``tx_dcpm_trib_req_o`` of its lane with
``take`` set, 2 cycles after the byte is on ``lpi_lpg_word_i``, and the
answer is used when it arrives ``BACK_LAT`` (2) cycles later. No other byte
makes a request, so a pending REI is cleared only by a V5 that carries it.

Each tributary has a hold count of V5 bytes. Without ERDI (SDH mode, or the
ERDI bit clear, section 8.7) an answer with ``rdi`` set loads it with 0 in SDH
mode and 19 in SONET mode, and any other V5 of a terminated tributary lowers
it by 1 down to 0. RDI-V is sent when ``rdi`` is set or the count was not 0,
so RDI-V is sent in at least 1 V5 byte in SDH mode and 20 in SONET mode. In
mode ``UNEQ`` the V5 byte carries the BIP-2 with every other bit 0, and a V5
in mode ``AIS`` or of a tributary that is not terminated makes no request. The
BIP-2 accumulation runs in every mode and restarts at every V5 position that
the interpreter marks (at the own V5 in mode ``OWN``), so the first V5 after a
return to ``PASS`` carries the parity of the VC begun at the last such
position, as sent.

8.6 J2 trace
------------

A terminated tributary sends a 16-byte J2 message in both standards. Byte 0
is ``1`` followed by the CRC-7 of the message, and bytes 1 to 15 carry
the characters with bit 1 cleared. The CRC-7 is that of the section and line
monitor: generator x^7 + x^3 + 1 over the 16 bytes as sent, bit 1 first,
with bits 2 to 8 of byte 0 taken as zero. The message position advances by
one at every J2 byte that is generated, so the first J2 generated after a
tributary becomes terminated is byte 0 of a message.

Each tributary has two message buffers and a select bit. The datapath sends
only the selected buffer. Software writes the 15 characters to the staging
registers ``J2_MSG`` and then writes ``J2_COMMIT`` with the tributary. The
commit computes the CRC-7 of the staged message, reads the select bit of the
tributary, writes the whole message into the buffer that is not selected and
marks a swap as pending. From that read until the pending mark can be read
back, the datapath takes no swap of the same tributary, so the commit never
writes the buffer being sent. The next
generated J2 byte that is byte 0 of a message takes the pending swap, so the
new trace starts at a message boundary and every message sent carries the
CRC-7 of its own 16 bytes. A second commit before the swap replaces the
staged buffer and keeps one swap pending. After a reset both buffers hold the
message of 15 zero characters with its CRC-7 (byte 0 = ``0x80`` + CRC).

8.7 K4 and Z7
-------------

The K4 (Z7) byte of a generated VC is the add bus byte with the fields of the
following table replaced. Bits 2 to 4 and 8 (VCAT, APS and the path data
link, under study or later work) always pass from the add bus.

========  ==================================  ===================================
Bits      Replaced when                       Value
========  ==================================  ===================================
1         ``LABEL`` is 101 at the V5           Bit of the extended label frame
5-7       SONET mode and ``ERDI`` set at V5    ERDI-V code of the VC (below)
========  ==================================  ===================================

The extended label frame has 32 bits, one in each K4 byte of the
tributary. Bits 1 to 11 are the alignment signal ``0111 1111 110``, bit 12 is
0, bits 13 to 20 carry ``EXT_LABEL`` with its MSB first, and bits 21 to 32
are 0. The frame position advances at every K4 byte of the tributary, and
the bit of a VC is chosen at its V5. In SDH mode bits 5 to 7 of K4 are
reserved, with no source process in the SDH/SONET comparison table (section
"VC-2/12/11 [VT-6/2/1.5]"), and pass from the add bus.

With ERDI (SONET mode and the ERDI bit set) the V5 answer decides the code of
the VC. A code with its first bit set (server ``101``, connectivity ``110``)
is sent and loads the hold count with 19. Otherwise a running hold repeats the
last code sent and lowers the count by 1, and with no hold the answered code
(``010`` or ``001``) is sent. V5 bit 8 carries the first bit of the code, and
Z7 bits 5 to 7 of the same VC carry the whole code. A code is therefore sent
in at least 20 V5 and Z7 bytes.

8.8 V1 mark check
-----------------

In every tributary byte of a ``PASS`` or ``UNEQ`` span with ``lo_srv_fail``
clear, ``add_v1`` is compared with the interpreted V1 position (``vbyte`` with
``vbyte_idx`` 0). Each byte that differs increments ``MARK_COUNT`` and sets
``IRQ_CHG.MARK``.

8.9 Structure changes
---------------------

A clear on ``lpi_clr_i`` (``CLR_VTG`` or ``CLR_TUG3``) or on ``hpi_clr_i``
(``CLR_STS3`` for the three slots of the STS-3 group, ``CLR_TUG3``) sets a
pending bit for every tributary it covers. The next V1 (TU-3 H3) of the
tributary takes mode ``AIS`` and clears the bit. The instance marks
the tributaries of a new structure as LOP until their pointers are accepted,
so AIS-V is sent until then.

8.10 Justification counts
-------------------------

Every tributary keeps the counts of the following table in a
``fzo_cnt_table`` (common blocks specification, section 8) of four 12-bit
counters per tributary, swapped by ``tick_i.sec``. A count is taken at the V3
(TU-3 H3) byte that carries ``lo_inc`` or ``lo_dec``, 2 cycles after the
byte is on ``lpi_lpg_word_i``, so an event in the cycle of ``tick_i.sec``
counts in the second that ends.

============  ===============================================================
Counter       Counts
============  ===============================================================
``PPJC_GEN``  Increments sent, in a ``PASS`` or ``UNEQ`` span with
              ``lo_srv_fail`` clear
``NPJC_GEN``  Decrements sent, likewise
``PPJC_ADD``  Increments received on the add bus, in any mode
``NPJC_ADD``  Decrements received on the add bus, in any mode
============  ===============================================================

The counters saturate at 4,095. ``PJCS_GEN`` of a second is 1 when
``PPJC_GEN + NPJC_GEN > 0``, and ``PJCDIFF`` is
``|(PPJC_GEN - NPJC_GEN) - (PPJC_ADD - NPJC_ADD)|``. Both are computed from
the completed second when it is read.

8.11 Registers of sub-window 5
------------------------------

The registers are listed in the following table at word offsets of
sub-window 5. ``s`` is the slot and ``k`` the tributary within the slot (``t =
28*s + k``), and offsets with ``k`` above 27 or ``s`` at ``STS_NUM`` or above
answer with ``err``.

==================  ===============  ======  =====  =================================================
Offset              Name             Access  Reset  Fields
==================  ===============  ======  =====  =================================================
0x000               ``STATUS``       RO      0      [0] ``INIT`` memory sweep in progress
0x001               ``IRQ_CHG``      W1C     0      [0] ``MARK``
0x002               ``IRQ_MASK``     RW      0      [0] mask bit for ``IRQ_CHG.MARK``, 1 enables
0x003               ``MARK_COUNT``   WC      0      [15:0] tributary bytes with a V1 mark mismatch
0x004 + i           ``J2_MSG``       RW      0      Staged J2 bytes 4i to 4i+3, byte 4i in
                                                    [31:24], i = 0 to 3. Byte 0 is not sent
0x008               ``J2_COMMIT``    WO      0      [12:0] tributary as ``32s + k``
0x0800 + 32s + k    ``PJC_DIFF``     RO      0      [12:0] ``PJCDIFF`` of the last completed second
0x2000 + 32s + k    ``PJC_GEN``      RO      0      [11:0] ``PPJC_GEN``, [27:16] ``NPJC_GEN``,
                                                    [31] ``PJCS_GEN``, last completed second
0x4000 + 32s + k    ``TRIB``         RW      0      [0] ``TERM``, [1] ``FORCE_AIS``,
                                                    [2] ``FORCE_UNEQ``, [5:3] ``LABEL``,
                                                    [6] ``ERDI``, [15:8] ``EXT_LABEL``
0x6000 + 32s + k    ``PJC_ADD``      RO      0      [11:0] ``PPJC_ADD``, [27:16] ``NPJC_ADD``,
                                                    last completed second
==================  ===============  ======  =====  =================================================

A register access is answered with ``ack`` 3 cycles after ``req`` is first
seen (4 cycles for a read of a count word, and a write to a count word is
acknowledged and ignored), and the request must be low in the cycle after
``ack``. A ``TRIB`` access waits for a cycle in which the lane reads no
configuration (no V1, TU-3 H3 or V5 byte on that lane), at the latest the
next idle cycle of the stream. A write is answered 2 cycles after that cycle
and a read 3 cycles after it. A ``J2_COMMIT`` write is answered 6 cycles
after ``req`` is first seen when its lane is free. The select read waits
while a J2 byte of the lane reads J2 state, and the pending mark waits while
one takes a swap, one cycle each. A commit that names no
tributary answers with ``err`` and has no effect. The J2 buffers cannot be
read back. Every access during the sweep is answered with ``err``.
``MARK_COUNT`` saturates at 65,535 and any write clears it. A write to
``TRIB`` acts from the next V1 or V5 of the tributary.

8.12 Storage and reset
----------------------

Per lane the stage keeps the memories of the following table, for the
default build. ``W`` is ``STS_NUM/4``, and ``t = 28*s + k`` lives in lane
``s mod 4`` at record ``k*W + s div 4``.

==================================  ===============================  ==================
Memory                              Size per lane                    Kind
==================================  ===============================  ==================
``TRIB`` configuration              1,536 x 16 bits                  ``fzo_ram_sp``
Tributary records                   1,344 x 50 bits                  ``fzo_lane_mem``
J2 message buffers                  5,376 x 64 bits                  ``fzo_ram_1r1w``
J2 swap and select                  1,344 x 2 bits                   flops (``fzo_tx_lpg_j2``)
Pending clears                      48 x 28 bits                     flops
Justification counts                2 banks x 1,536 x 50 bits        ``fzo_cnt_table``
==================================  ===============================  ==================

Every tributary byte reads its record in the cycle it arrives and writes it
back 4 cycles later. The record holds the mode, the bridge count, the BIP-2
sum, the last V byte index and whether the last byte was a V byte, the VC
place of section 8.4, the hold count and ERDI code, the J2 and K4 positions,
the K4 choices made at V5 and the TU-3 byte count of section 8.3. Records
of consecutive words of a lane lie in alternate banks because ``W`` is even,
so a lane takes one read-modify-write in every valid cycle, and the next
byte of the same tributary is at least ``W`` words away, so no read meets
its own writeback.
In the 12-slot build ``W`` is 3, and two banks cannot alternate from the last
word of a column to the first of the next. The record memory then has three
banks, the bank is the word ``s div 4``, and a record lies at address
``4 * k + s div 4``. The J2 state keeps the record number ``k * W + s div 4``,
so each read's bank address waits in a queue of eight entries in the lane
until its writeback, which returns in read order.
The configuration memory is addressed by ``32*(s div 4) + k``.

The J2 swap and select bits of a tributary share the record address. A J2
byte reads them in stage 2 and decides its swap in stage 3, and the trace
read follows in stage 3. The write reaches the flops one cycle later, from
registered bank, group and row selects that were decoded a stage early, and
a read in that cycle takes the pending write. The commit and sweep addresses
are registered twice before their decode, which is possible because a commit
writes at least three cycles after its word is set and the sweep passes
every record more than once. The pending clears stay in flops,
one 28-bit vector per slot, because a clear sets the bits of 4, 28 or 84
tributaries in one cycle. The decision of a V1 (TU-3 H3) reads and clears
the bit of its own tributary only.

After a core reset the J2 buffers are written with their reset message in
``28*STS_NUM`` cycles, and the configuration memory, the records and the
count table are swept in the same time. ``init_busy_o`` is high meanwhile.
The pending clears reset to 0, the swap and select bits are swept to 0
and every record to mode ``AIS``, so every tributary
sends AIS-V until its first V1 (TU-3 H3).

8.13 Verification
-----------------

The unit testbench (``dv/unit/tx_lpg``) drives ``fzo_tx_lpg`` alone in the
48-slot build. It builds the add stream marks itself, as the low-order
interpreter instance would set them, for 47 slots of 28 VT1.5 in the column
order of the standard and one slot carrying a TU-3, with about 19% idle
words. Its model, written from this section, decides the mode of every
tributary at its V1 or H3, takes the VC size from ``lo_type``, tracks the
path overhead places, and predicts every byte, J2 and K4 included, with the
``lo_ais`` and ``lo_uneq`` marks and the low-order position marks of every
output byte. It places the marks of the own VC-3 from the row and column of
the byte by the TU-3 offset numbering, not by counting bytes. A correlator
model answers each request 2 cycles later with its own pending REI, RDI
level, ERDI code and RFI. The far end recomputes BIP-2 over the bytes that leave the stage and
checks it in every generated V5, and it collects every J2 message and checks
its CRC-7 by polynomial long division, independently of the generator's
register form. The checkers ``dv/chk/fzo_tx_lpg_chk.sv``,
``fzo_tx_lpg_j2_chk`` and ``fzo_lane_mem_chk`` are bound into the stage, and
the first also holds the acknowledge latencies of section 8.11 for register
and commit accesses. ``fzo_tx_lpg_j2_chk`` compares every read of the J2
swap and select bits with a shadow written in the cycle of each write, and
asserts the timing that the registered write relies on (no read during the
sweep, no swap or commit in the sweep or the three cycles after it, a swap
only after its address was loaded, a commit address held for the two cycles
before its write). The same comparison is run by SymbiYosys
(``dv/formal/lpg_j2``) on a 40-entry copy with a one-pass sweep, bounded at
72 cycles. The tests are listed in the
following table with the process time of each simulation on this machine.

====================  ======  ====  ==================================================================
Test                  Frames  Time  Content
====================  ======  ====  ==================================================================
``tx_lpg_pass``       16      9 s   Offsets 0 and 30 to 57, every fourth tributary justifying once
                                    in every superframe, terminated and pass-through tributaries,
                                    generated J2 and K4
``tx_lpg_ais``        24      12 s  Forced AIS set and released while the source increments in the
                                    release superframe, source AIS, LOP, ``CLR_VTG``, ``CLR_TUG3``
                                    and ``CLR_STS3`` clears, forced AIS of the TU-3 released in a
                                    TU-3 justification frame, source AIS of the TU-3, ``lo_ais`` on
                                    every byte
``tx_lpg_uneq``       24      13 s  Forced unequipped on valid sources and on LOP sources (own
                                    pointer with BIP-2 checked at the far end, three bridge
                                    superframes, return to the source pointer under forced
                                    unequipped), released while the source decrements,
                                    ``FORCE_UNEQ`` on the TU-3 with its source in LOP for three
                                    frames (own pointer, three AIS frames, source pointer)
``tx_lpg_rei``        32      18 s  Errored blocks in separate superframes and two in one superframe
``tx_lpg_rdi``        96      55 s  SONET mode, one RDI answer, RDI-V in exactly 20 V5 bytes, ERDI
                                    codes 101, 110 and 010 in Z7 and V5 bit 8, RFI-V
``tx_lpg_marks``      12      6 s   Two tributaries with a missing V1 mark, ``MARK_COUNT`` and
                                    ``IRQ_CHG``
``tx_lpg_dense``      12      5 s   Every V1 and V5 in the phase-0 frame, next to each other, J2
                                    and K4 likewise, no idle word in a frame
``tx_lpg_poh``        72      36 s  J2 messages committed before traffic, rewritten in the middle of
                                    the first message and committed twice before the swap, far-end
                                    CRC-7 of every message, K4 extended label frame bits 1 to 18
``tx_lpg_start``      20      8 s   Forced unequipped written before the first V1, on sources in LOP
                                    for the first three pointer frames (own pointer from the first
                                    V1, then three bridge superframes) and on valid sources
``tx_lpg_tu3_uneq``   20      10 s  ``FORCE_UNEQ`` on the TU-3 from frame 2 to 16 with its source in
                                    LOP in frames 4, 5 and 10 (two own-pointer spans, each followed
                                    by three AIS frames), released in a TU-3 increment frame,
                                    ``lo_uneq`` and the own VC-3 marks on every byte
====================  ======  ====  ==================================================================

Every test also ends with a second boundary and compares the three count
words of every third tributary and of the TU-3 with the model, reads back every 37th
``TRIB`` register and checks that a tributary number of 28 answers with
``err``. Every test runs in SDH mode except ``tx_lpg_rdi``, so K4 bits 5 to 7
are checked to pass in SDH mode while a third of the tributaries have
``ERDI`` set. All ten tests pass. ``tx_lpg_start`` fails against the stage
as it was when it learnt the size from the bytes between two V bytes, which
sent AIS-V at the first V1, and ``tx_lpg_ais`` and ``tx_lpg_uneq`` fail
against the stage before it set ``lo_ais`` and built the unequipped TU-3.
``tx_lpg_uneq`` and ``tx_lpg_tu3_uneq`` fail against the stage before it set
``lo_uneq`` and the own VC-3 marks. The bench checks the far end by byte
equality with the source in ``PASS`` and ``UNEQ`` spans, which the source's
own pointers make legal, and checks the own pointer bytes against the
values of section 8.3. It runs no far-end pointer interpreter, carries VT1.5
only (so RFI-V of a VT2 or VT6 and the VT2 and VT6 sizes are not run), and
makes every host change with the stream paused, so a commit that waits for
its lane or meets a swap of its own tributary is not run.

The move of the J2 swap and select bits from flops into their memory was
timed on the 48-slot top-level loop ``top_tx_lo_loop_sonet`` with
``+lo_clean=68``, which simulates 1,059,327 cycles. Run side by side on the
shared machine, it took 616 s before the move and 523 s after it (1,719 and
2,024 cycles per second), and both runs ended with the same result.

The stage alone was synthesized for ASAP7 in the 192-slot build
(``make synth UNIT=fzo_tx_lpg``) and timed before placement at 384 MHz. The
first run missed by 16,360 ps from the sweep flag to the J2 memory write
address, with further paths through the CRC-7 of the staging registers
(-4,050 ps), from the commit word to the J2 write address (-3,766 ps), from
the stage-1 record logic to the J2 read address (-2,440 ps) and from the
stage-1 entry to the flag flops (-1,897 ps). The J2 write port was then
registered in each lane, the CRC-7 is kept as one share per staging word,
and the J2 read was moved to stage 2. The second run meets the clock with
176,576 cells, 21,457 flops and 336 macros of 2,752,512 bits, a worst setup
slack of 705 ps at the slow corner (count table read to write data) and a
worst hold slack of 21 ps at the fast corner. The J2 swap and select bits
then moved into a memory wrapper, the lane was split into
``fzo_tx_lpg_lane`` (cycle 0, memories, stage 1) and ``fzo_tx_lpg_poh``
(J2, V5 and BIP-2, stages 2 to 5), and the record grew by the 10-bit TU-3
byte count. That stage missed the clock by 4,611 ps in the transmit unit
(``make synth UNIT=fzo_tx STS_NUM=192``), on the J2 state write decode behind
the stage-3 record address. With the registered write of section 8.12 the
stage alone (``make synth UNIT=fzo_tx_lpg STS_NUM=192``) meets the clock
with 194,959 cells, 23,418 flops and 336 macros of 2,752,512 bits, a worst
setup slack of 638 ps at the slow corner (count table read select to its
write data) and a worst hold slack of 21 ps at the fast corner. The record
still fits one 64-bit macro column.

8.14 Limits
-----------

N2 (Z6) and the K4 bits under study pass from the add bus unchanged.

9. High-order path overhead
===========================

9.1 Function
------------

The high-order path overhead stage (``fzo_tx_hpoh``) writes the path overhead
of every terminated high-order path into the transmit stream and replaces the
payload and overhead of paths sent as AIS-P or unequipped. It sits between the
high-order pointer generator and the transport overhead stage. It reads the
marks of the transmit pointer interpreters and never locates the path overhead
itself. The stream is never stalled, and every word leaves exactly 5 cycles
after it entered.

Every path is provisioned as terminated or pass-through. For a terminated
path the stage generates J1 from a trace memory, B3 over the VC as sent, C2
from the path configuration and G1 from the back-reporting of the defect
correlator. H4, F2, F3/Z3, K3, N1 and Z4/Z5 pass from the stream, so H4 is
the value regenerated by the front. A pass-through path keeps every overhead
byte of the add bus. AIS-P and unequipped substitution apply to both kinds.
The VC-3 carried in a TU-3 is a path of its own and gets the same J1, B3, C2
and G1 rules in the record of its slot (section 9.8).

Path records use the numbering of the receive path monitor. Record ``p``
below ``STS_NUM`` is the VC-3 or STS-1 SPE of slot ``p``, and record
``STS_NUM + g`` is the concatenated path whose head is slot ``g``. Record
``p`` is held in lane ``p mod 4`` as entry ``p div 4``, so each lane holds
``STS_NUM / 3`` entries and the overhead bytes of every path arrive in the
lane of its record. The per-path state is small (J1 position, message CRC-7,
RDI hold) and changes once a frame, so it is kept in flops next to the
configuration, and no lane memory, scrub or bank rule is needed.

The rules follow the "Path" rows (VC-3/4/4-Xc, STS SPE) of the SDH/SONET
comparison table and the source sections of the documents listed in the
following table.

=====================  ==================================================  =======================================
Document               Title                                               Sections used
=====================  ==================================================  =======================================
ITU-T G.707            Network node interface for the SDH                  Higher order path overhead, path trace
ITU-T G.783            Characteristics of SDH equipment functional blocks  Higher order path termination source
Telcordia GR-253-CORE  SONET transport systems, common criteria            STS path overhead, RDI-P and ERDI-P
=====================  ==================================================  =======================================

9.2 Ports
---------

The ports are listed in the following table. Every port is synchronous to
``clk``.

========================  ====  ============================  ===============================================
Port                      Dir   Type                          Description
========================  ====  ============================  ===============================================
``clk``                   in    logic                         Core clock
``rst_n``                 in    logic                         Active-low asynchronous core reset
``cfg_glob_i``            in    ``fzo_cfg_glob_t``            Only ``sdh`` is used (RDI minimum)
``tick_i``                in    ``fzo_tick_t``                Not used
``hpi_clr_i``             in    ``fzo_clr_t``                 Channel clears of the high-order interpreter instance
``lpi_clr_i``             in    ``fzo_clr_t``                 Channel clears of the low-order interpreter instance
``hptr_hpoh_word_i``      in    ``fzo_tx_word_t``             Stream from the pointer generator
``hpoh_toh_word_o``       out   ``fzo_tx_word_t``             Stream to the transport overhead stage
``tx_dcpm_path_req_o``    out   ``fzo_back_req_t [4]``        Back-reporting lookup, one per lane
``dcpm_tx_path_rsp_i``    in    ``fzo_back_rsp_t [4]``        Answer, ``BACK_LAT`` cycles after the request
``win_req_i``             in    ``fzo_win_req_t``             Host window request (TX sub-window 3)
``win_rsp_o``             out   ``fzo_win_rsp_t``             Host window response
``init_busy_o``           out   logic                         Trace memory sweep in progress
``irq_o``                 out   logic                         Always 0, the stage has no interrupt source
========================  ====  ============================  ===============================================

The output word equals the input word of 5 cycles earlier except for the
data bytes replaced as described below. Every mark is passed unchanged.

9.3 Input marks
---------------

The marks read by the stage are listed in the following table. A mark is used
only in a valid word.

=====================  =================================================================
Mark                   Use
=====================  =================================================================
``spe``                The byte belongs to a VC and is added to the B3 sum of ``path``
``hoj1``               J1 of a path, first byte of a VC, restarts the B3 sum
``hopoh``              POH byte of the row in ``poh_row`` (0 J1, 1 B3, 2 C2, 3 G1)
``path``               Path record of the byte
``conc``               ``CONC_192C`` (``CONC_48C`` in the 48-slot build) marks the
                       group that spans all four lanes (section 9.5)
``soh``, ``loh``,      Transport overhead. These bytes are never changed, so H1 to H3
``hptr``               stay as the pointer generator wrote them. An H3 byte with ``spe``
                       set carries a VC byte (decrement) and is treated as one
``tx.ho_ais``          Send AIS-P on this byte
``tx.ho_uneq``         Send unequipped on this byte
``tx.lo_ais``          On a TU-3 byte, the low-order stage sends the TU-3 as AIS
``tx.lo_uneq``         On a TU-3 byte, the low-order stage sends the TU-3 unequipped
``lopoh``              POH byte of the VC-3 in a TU-3, of the row in ``poh_row``
``vt_spe``             On a TU-3 byte, the byte belongs to the VC-3 and is added to its
                       B3 sum
``lo_srv_fail``        On a TU-3 byte, the TU-3 source has failed
=====================  =================================================================

A TU-3 byte is a byte whose ``conc`` is ``CONC_3C`` and whose ``path`` is
below ``STS_NUM``, as in the receive path monitor. Its ``path`` names the
VC-3 record of its slot, and its AU-4 record is ``STS_NUM + (s mod
STS_NUM/3)`` for slot ``s``.

A ``hopoh`` byte is processed only when ``path`` is below ``STS_NUM * 4 / 3``
and ``path mod 4`` equals the lane of the byte. A ``lopoh`` byte is processed
only on a TU-3 byte whose ``path mod 4`` equals the lane, that carries no
``tx.lo_ais``, and that carries no ``lo_srv_fail`` unless it carries
``tx.lo_uneq`` (section 9.8). Other POH bytes are handled as payload bytes.

9.4 Byte substitution
---------------------

Each byte leaves with the first value of the following table whose condition
holds. "Terminated" means the ``term`` bit of the path configuration (section
5.10) of the byte's ``path``, read when the byte is in stage 1.

=====  ==========================================================  ======================================
Rule   Condition                                                   Byte sent
=====  ==========================================================  ======================================
1      ``soh``, ``loh`` or ``hptr`` set, ``spe`` clear             Input byte
2      ``ho_ais`` set                                              0xFF
3      ``ho_uneq`` set, processed ``hopoh`` row 1                  B3 (section 9.5)
4      ``ho_uneq`` set                                             0x00
5      ``tx.lo_uneq`` set, processed ``lopoh`` row 1               B3 (section 9.5)
6      ``tx.lo_uneq`` set, processed ``lopoh``                     0x00
7      Terminated, processed POH row 0                             J1 (section 9.6)
8      Terminated, processed POH row 1                             B3 (section 9.5)
9      Terminated, processed POH row 2                             C2 of the path configuration
10     Terminated, processed POH row 3                             G1 (section 9.7)
11     Any other byte                                              Input byte
=====  ==========================================================  ======================================

An unequipped path therefore carries zeros in every byte except B3, J1 and C2
included. A path under AIS-P carries all ones in every byte outside the
transport overhead, B3 included. The pointer generator sets ``ho_ais`` and
``ho_uneq`` on every byte of the path, so the substitution does not depend on
the ``spe`` marks, which may be missing under AIS.

9.5 B3
------

Every lane keeps, per entry, a BIP-8 sum and the saved result of the previous
VC in flops. Each byte with ``spe`` set is added to the sum of entry
``path div 4`` of its own lane as it leaves the stage, after every
substitution of section 9.4. A ``hoj1`` byte saves the sum as the result of
the previous VC and starts a new sum with itself. The B3 byte sent in a VC is
the saved result, so it covers every byte of the previous VC as sent, its
own B3 and every inserted POH byte included. The bytes of a concatenated
path's members carry the head's ``path`` and are summed into the same entry.
A TU-3 byte with ``spe`` is summed into the entry of its AU-4 record, so the
B3 of an AU-4 covers its TU-3s as sent.

The VC-3 of a TU-3 has a second sum in the entry of its own record. Each
TU-3 byte with ``vt_spe`` set is added to it, and the ``lopoh`` byte of row 0
saves the result and starts a new sum. Both sums of a TU-3 byte move in the
same cycle, because the two entries always differ.

The group that spans all four lanes has its head in lane 0. A ``hoj1`` in
lane 0 of a byte of that group also restarts the sums of the bytes of the same
word in lanes 1 to 3, and its B3 is the XOR of the four saved results.

The sums and results reset to 0 and are not changed by a channel clear. The
first B3 of a path after reset covers only the bytes since the reset.

9.6 J1
------

The trace of each path is read from the trace memory, one byte per J1 byte,
at the path's own position counter. The format follows ``j1_64`` of the path
configuration. The position advances by one at every J1 sent for a
terminated path (rule 7) and wraps at 16 or 64. When the format is changed,
a position of 16 or more is taken modulo 16.

In the 64-byte format the memory bytes 0 to 63 are sent as written. Software
places CR (0x0D) and LF (0x0A) in bytes 62 and 63.

In the 16-byte format byte 0 is sent as 1 in bit 1 (the MSB) and a CRC-7 in
bits 2 to 8, and bytes 1 to 15 are sent with the MSB forced to 0. Memory bytes
16 to 63 are not used. The CRC-7 uses the generator x^7 + x^3 + 1, most
significant bit first, starting from 0, which is the check of the receive path
monitor. It covers the 16 bytes of the message as sent, byte 0 taken as 0x80.

The stage keeps the CRC-7 of every path's message in a register beside the
trace memory, so byte 0 carries the CRC-7 of the words 0 to 3 held at the
time it is sent. The register is set to 0x09 at reset, which is the CRC-7 of
the swept memory. A trace write to word ``w`` below 4 reads the old word and
moves the register by the CRC-7 of the difference between the old and the
new word in position ``w``, because the CRC-7 is linear when it starts from 0.
A channel clear and a format change leave the register alone. Every message
that is sent whole from an unchanged trace therefore carries its own CRC-7,
the first one after a reset, a clear or a format change included. A message
during which a word of its trace is rewritten is sent partly old and partly
new and can fail the far-end check once. The next message is correct.

9.7 G1
------

For each G1 byte of a terminated path without ``ho_ais`` or ``ho_uneq``, the
stage sends one request on the port of the byte's lane, with ``valid`` and
``take`` set and ``chan`` equal to ``path``. The request is on the port in
the cycle after the byte was in stage 1, and its answer is used exactly
``BACK_LAT`` (2) cycles later. No other request is ever made, so the pending
REI of a path is cleared only by a request whose answer goes into a
transmitted G1. A G1 under AIS-P or unequipped, or of a pass-through path,
makes no request, and the RDI hold below is not advanced.

The byte sent is built as in the following table. Bits are numbered 1 (MSB)
to 8 as in G.707.

===========  =============================================================
G1 bits      Content
===========  =============================================================
1 to 4       ``rei`` of the answer, 8 when the answer is above 8
5 to 7       RDI code after the minimum hold below
8            0
===========  =============================================================

The code before the hold is ``{rdi, 0, 0}`` when ``erdi_en`` of the path is
clear and ``erdi[2:0]`` of the answer (``erdi[2]`` in bit 5) when it is set. A
code is a defect code when bit 5 is set or the code is 010 (ERDI payload
defect). Each path keeps a held code, which is the defect code of its last G1
or 0 when that G1 sent none, and a hold count. Both are 0 after reset and
clear. At each G1 byte with code ``c``:

* When ``c`` is a defect code, ``c`` is sent and held. The count is set to
  ``N - 1`` when the held code was 0, and otherwise decremented unless it is
  already 0.
* Otherwise, when the count is not 0, the held code is sent and the count is
  decremented.
* Otherwise ``c`` is sent and the held code becomes 0.

``N`` is 1 in SDH mode and 20 in SONET mode, read from ``cfg_glob_i.sdh`` at
each G1. RDI is therefore sent in at least ``N`` consecutive frames once it
starts, and a defect that lasts longer is sent for exactly its own duration.
A defect present at one G1 gives RDI in exactly 1 frame in SDH mode and 20
frames in SONET mode.

9.8 VC-3 of a TU-3
------------------

The VC-3 carried in a TU-3 is generated in the record ``p`` of its slot,
with the configuration, trace, CRC-7, RDI hold and back-reporting of that
record and the rules of sections 9.4 to 9.7. Its ``lopoh`` bytes of rows 0 to
3 carry J1, B3, C2 and G1, and the G1 byte requests the correlator's path
record ``p``. Its other POH bytes pass from the stream.

The low-order stage sets ``tx.lo_ais`` on every byte of a TU-3 that it sends
as AIS (forced, after a structure change or with a failed source), and
``tx.lo_uneq`` on every byte of a TU-3 that it sends unequipped (section
8.1). A ``lopoh`` byte with ``tx.lo_ais`` set, or with ``lo_srv_fail`` set
and ``tx.lo_uneq`` clear, is not processed, so it leaves as the low-order
stage sent it and makes no request. The data of the TU-3 H3 plays no part,
so a TU-3 in AIS whose source decrements keeps its all-ones bytes, and a
live TU-3 whose H3 is 0xFF gets its POH.

An unequipped TU-3 follows rules 5 and 6, as an unequipped path follows
rules 3 and 4, so its VC-3 carries zeros in every byte except B3, whether it
is terminated or not. No J1 or G1 is sent for it, so its trace position and
RDI hold stay as they are and no request is made. Under the own pointer
the source has failed, and the ``lopoh`` marks that the low-order stage
sets for the own VC-3 are processed all the same. An AU-4 sent as AIS-P or
unequipped follows rules 2 to 4 in every byte, its TU-3s included.

The B3 of the VC-3 covers its ``vt_spe`` bytes as sent (section 9.5), so the
first B3 after a TU-3 AIS covers the all-ones bytes that were sent. A clear
of kind ``CLR_STS3`` resets the J1 position and RDI hold of the TU-3 records
of the group with the others, and a clear of kind ``CLR_TUG3`` resets the
record of its slot alone (section 9.9).

9.9 Channel clears
------------------

A clear of kind ``CLR_STS3`` for group ``g`` on ``hpi_clr_i`` marks the
records ``g``, ``g + STS_NUM/3``, ``g + 2*STS_NUM/3`` and ``STS_NUM + g`` as
pending. A clear of kind ``CLR_TUG3`` for slot ``s`` below ``STS_NUM`` on
``lpi_clr_i`` marks record ``s`` as pending, which is how a change of the
TUG-3 between TU-3 and TUG-2s restarts the VC-3 record. Both inputs can
clear in the same cycle. The next J1 byte of a pending record starts from
position 0, and the next G1 byte from a held code and count of 0. A clear on
either input in cycle ``t`` applies to J1 and G1 bytes in stage 1 from cycle
``t + 1`` on. Other clear kinds are ignored. The configuration, the trace
memory with its message CRC-7 and the B3 sums are kept.

9.10 Latency and resources
--------------------------

The figures of the stage are listed in the following table. The default
build is given first and the 48-slot build in parentheses.

=====================================  ===============================================
Item                                   Value
=====================================  ===============================================
Stream word, input to output           5 cycles
Trace memory read of a J1 byte         In stage 1, one per lane and cycle
Back-reporting request                 On the port in stage 2, answer used in stage 4
Trace memory                           4 ``fzo_ram_sp``, 1,024 x 32 bits each (256 x 32)
Configuration and records in flops     256 x 11 and 256 x 21 bits (64 x 11, 64 x 21)
B3 sums and results in flops           4 x 64 x 16 bits (4 x 16 x 16)
Trace memory sweep after reset         ``STS_NUM * 16 / 3`` cycles (``init_busy_o``)
Host window acknowledge                at most ``2 * STS_NUM / 3 + 2`` cycles after the
                                       request, trace accesses after the sweep
=====================================  ===============================================

9.11 Host window
----------------

The stage answers in sub-window 3 of the TX unit, word addresses 0x18000 to
0x1FFFF of the unit. Offsets in the following table are relative to 0x18000.
An access outside these ranges, a write to a read-only location or a path of
``STS_NUM * 4 / 3`` or more completes with ``err`` set and has no effect.

===============================  ====  =========================================
Offset                           Type  Content
===============================  ====  =========================================
0x0000                           RO    Bit 0: trace memory sweep in progress
0x0400 + path                    RW    Path configuration
0x1000 + 16 * path + word        RW    Trace to send, words 0 to 15
===============================  ====  =========================================

Trace word ``w`` holds bytes ``4w`` (bits 31:24) to ``4w + 3`` (bits 7:0). The
16-byte format uses words 0 to 3. The trace memory is swept to zero after a
core reset.

The fields of the path configuration are listed in the following table. The
word resets to 0x0000_0100, a pass-through path with C2 0x01.

=======  ============  =====  ===================================================
Bits     Field         Reset  Meaning
=======  ============  =====  ===================================================
0        ``term``      0      1 terminated, 0 pass-through
1        ``j1_64``     0      1 64-byte trace, 0 16-byte trace with CRC-7
2        ``erdi_en``   0      G1 bits 5 to 7 carry the ERDI code of the correlator
7:3      reserved      0      Reads 0
15:8     ``c2``        0x01   C2 sent on a terminated path
31:16    reserved      0      Reads 0
=======  ============  =====  ===================================================

A request is taken in a cycle in which ``req`` is high and no request is
being answered. ``ack`` follows exactly 2 cycles later for
one cycle, and ``req`` must stay high through the acknowledge cycle. Status
and configuration accesses are taken at once. A trace access is taken in a
cycle in which stage 1 of the lane ``path mod 4`` reads no J1 byte and the
input word carries no J1 byte in that lane, because a write reads the old
word in the cycle it is taken and stores the new one in the next. It waits at
most two cycles per entry of the lane. Writes acknowledge with ``rdata`` 0.

The outcome where a host access and the stream meet on one resource is given
in the following table.

=============================================  ==================================================
Case                                           Outcome
=============================================  ==================================================
Configuration write and a byte of the path     A byte in stage 1 in the cycle after the write
                                               was taken, or later, uses the new value
Trace write and the J1 byte of the same path   The J1 byte uses the new word and the new
                                               CRC-7 when it reaches stage 1 after the write
                                               was taken, and the old ones otherwise
Clear in the cycle a J1 or G1 of the record    The byte uses the old record. The record stays
is in stage 1                                  pending and the next J1 or G1 starts clean
=============================================  ==================================================

9.12 Reset
----------

A core reset clears the configuration (every path pass-through), the records,
the pending clears, the B3 sums and the pipeline, and starts the trace memory
sweep. Words inside the stage when the reset is asserted leave with ``valid``
clear. During the sweep every path is treated as pass-through, whatever its
configuration, so the stream passes with only the AIS-P and unequipped
substitution, and trace accesses wait.

9.13 Verification
-----------------

The unit testbench (``dv/unit/tx_hpoh``) drives the stream word from its own
frame source, which marks SPE, J1 and POH rows from a pointer per path with
increments and decrements, AIS-P and unequipped frames, and random data in
every byte. In the TU-3 tests it also marks the TU-3s of chosen AU-4s as the
low-order interpreter would, with their own pointers and justifications. It
sends some TU-3 pointer frames as all ones with ``tx.lo_ais``, with or without
``lo_srv_fail``, marks others with ``lo_srv_fail`` alone, and sends a quarter
of the live TU-3 H3 bytes as 0xFF. In ``tx_hpoh_tu3_uneq`` it also sends TU-3
pointer frames unequipped with ``tx.lo_uneq``, as the low-order stage does.
That test fails against the stage before it read ``tx.lo_uneq``. A model written from this section predicts
every output word. It keeps B3 per
path over the predicted bytes in stream order, computes the CRC-7 of the
trace held at each byte 0 bit by bit, and checks each completed message as a
receiver would. A message may fail that check only after a trace word or
format change of its path, once per change. A correlator model in the testbench answers every
request ``BACK_LAT`` cycles later from pending REI counts and RDI or ERDI
levels that change once a frame, and clears the count on ``take``. At the
end the testbench checks, per terminated path, that the REI sent plus the
REI still pending equals the REI added, that one take was made per G1 sent,
and in the one-frame defect tests that RDI was sent in exactly 1 (SDH) or
20 (SONET) frames. The bound checker ``fzo_tx_hpoh_chk`` holds the window
handshake, the stream latency and the rule that every request is answered
into a G1 that leaves the stage.

The tests are listed in the following table. All run in the 48-slot build
unless marked.

==========================  ==================================================================
Test                        Content
==========================  ==================================================================
``tx_hpoh_sts1_sonet``,     48 STS-1s, every path terminated, pointer moves, REI and random
``tx_hpoh_sts1_sdh``        RDI/ERDI runs, both trace formats
``tx_hpoh_mix_sonet``,      Four STS-3c and 36 STS-1s, 30% pass-through, 10% of path frames
``tx_hpoh_mix_sdh``         in AIS-P or unequipped
``tx_hpoh_all_lanes``       STS-48c over all four lanes with moves, AIS-P and unequipped
``tx_hpoh_alarms``          35% of path frames in AIS-P or unequipped, REI held across them
``tx_hpoh_pass``            Every path pass-through, AIS-P and unequipped only
``tx_hpoh_j1_16``           16-byte traces over 64 frames, receive CRC-7 check per message,
                            the first message after reset included
``tx_hpoh_j1_crc``          16-byte traces with clears, trace rewrites, format and
                            termination changes under traffic
``tx_hpoh_j1_64``           64-byte traces over 140 frames
``tx_hpoh_rdi_sonet``,      One-frame RDI defect on every path, RDI coding
``tx_hpoh_rdi_sdh``
``tx_hpoh_erdi_sonet``      One-frame server defect on every path, ERDI coding
``tx_hpoh_rei_clamp``       Answers up to 15, sent as 8
``tx_hpoh_clear``           Random CLR_STS3 and CLR_VTG clears under traffic, every message
                            after a clear with its own CRC-7
``tx_hpoh_tu3``             Four AU-4s of three TU-3s each, TU-3 justifications, TU-3 AIS,
                            failed TU-3 sources, AU-4 AIS-P and unequipped
``tx_hpoh_tu3_192``         The same in the default build, three AU-4s
``tx_hpoh_tu3_ais``         Half of the TU-3 pointer frames in AIS and half justifying, at
                            least 50 POH bytes of an AIS TU-3 in a decrement frame
``tx_hpoh_tu3_uneq``        Half of the TU-3 pointer frames without AIS sent unequipped,
                            half of those on a failed source with the marks of the own
                            VC-3 at offset 0
``tx_hpoh_tu3_clear``       Random CLR_TUG3 and CLR_VTG clears of the low-order instance,
                            some past the last slot, with CLR_STS3 clears, under traffic
``tx_hpoh_reset_mid``       Core reset in mid frame, window access in the first cycle after it
``tx_hpoh_host_changes``    Trace word, format, C2, ERDI and termination changes of a path
                            under traffic, each written right after the path's J1
``tx_hpoh_host_dense``,     Every STS-1 at one pointer, so J1 bytes fill a column, with host
``tx_hpoh_sts192_dense``    changes and trace read-backs that wait for their lane
``tx_hpoh_sts192_mix``,     Default build, mixed structure and the STS-192c group
``tx_hpoh_sts192_all``
==========================  ==================================================================

Every test also checks the window error responses, the reset value of an
unused path configuration and a read-back of configuration and trace words,
and every acknowledge against the bound of section 9.10. With every J1 of a
lane in one column, the longest acknowledge measured was 14 cycles in the
48-slot build and 51 cycles in the default build. The stage alone was
linted with Verilator and slang and elaborated with Yosys in both builds with
no latch, loop or undriven net. No formal proof covers it.

The stage alone was synthesized for ASAP7 through the synthesis step of the
OpenROAD flow scripts (``make synth UNIT=fzo_tx_hpoh``) and timed with
OpenSTA on data pins, with a 2.60 ns clock and 520 ps of input and output
delay. The results are given in the following table. Layout was not run.

============================  ========================  ========================
Figure                        Default build             48-slot build
============================  ========================  ========================
Cells                         79,673                    25,223
Flops                         14,866                    5,256
Macros                        16 ``fakeram7_256x32``    4 ``fakeram7_256x32``
Area                          16,985 um2                5,071 um2
Worst setup slack, slow       +1,386 ps                 +1,537 ps
Worst hold slack, fast        +29 ps                    +28 ps
============================  ========================  ========================

The worst setup paths start at the window request and end at the trace
memory address. The figures predate the use of ``tx.lo_ais``, ``tx.lo_uneq``
and ``lpi_clr_i``, which removed one flop per record and added the clear
decode and the unequipped TU-3 rules, and synthesis was not run again.

10. Transport overhead and scrambling
=====================================

The last transmit stage (``fzo_tx_toh``) takes the stream word from the
high-order path overhead stage with H1, H2, H3 and every SPE byte complete.
It writes the section and line overhead, computes B2 per STS-1, inserts line
AIS and RDI-L, scrambles the frame and computes B1 over the scrambled output.
Columns 3 to 89 and the whole of row 3 (H1, H2, H3) leave unchanged apart from
line AIS and scrambling. The stage holds no state memory, so ``init_busy_o``
is always 0. It has no interrupt sources and ``irq_o`` is always 0.

Every valid input word produces one output word exactly 3 cycles later. A word
on ``hpoh_toh_word_i`` in cycle ``t`` leaves on ``line_tx_data_o`` with
``line_tx_valid_o`` in cycle ``t + 3``. Positions below are the frame
positions carried by the input word (``row`` 0 to 8, STS-1 column ``col`` 0
to 89, ``word_idx``). Slot ``p`` and its STS-1 number are defined as in the
section and line monitor, and byte ``b`` of word ``w`` is slot ``4w + b``. N
is ``STS_NUM``.

10.1 Ports
----------

The ports of the stage are listed in the following table. Every port is
synchronous to ``clk``.

==============================  ===  ===================  ==========================================================
Port                            Dir  Type                 Description
==============================  ===  ===================  ==========================================================
``clk``, ``rst_n``              in   logic                Core clock and active-low asynchronous reset
``cfg_glob_i``                  in   ``fzo_cfg_glob_t``   ``sdh`` selects the RDI-L minimum, ``dcc_en`` the add ports
``tick_i``                      in   ``fzo_tick_t``       Not used
``es_tx_req_i``                 in   logic                Add word request of the system timing
``es_tx_fs_req_i``              in   logic                With the request of word 0 of the frame
``hpoh_toh_word_i``             in   ``fzo_tx_word_t``    Stream word with pointers and SPE complete
``line_tx_data_o``              out  32 bits              Line word, bit 31 sent first
``line_tx_valid_o``             out  logic                Line word qualifier
``dcpm_tx_line_rei_i``          in   ``REIL_W`` bits      Pending REI-L count of the correlator
``dcpm_tx_line_rdi_i``          in   logic                RDI-L request level of the correlator
``tx_dcpm_line_take_o``         out  logic                REI-L count sampled and sent, one cycle
``tx_dcpm_line_rei_max_o``      out  ``REIL_W`` bits      Largest REI-L count the selected coding carries
``tx_soh_aps_o``                out  ``fzo_aps_t``        Transmitted K1 and K2, once per frame
``dcc_add_req_o``               out  logic                DCC add byte request
``dcc_add_index_o``             out  4 bits               Requested DCC byte, coded as the drop index
``dcc_add_data_i``              in   8 bits               DCC add byte, ``ADD_LAT`` cycles after its request
``ow_add_req_o``                out  logic                Order-wire add byte request
``ow_add_index_o``              out  2 bits               Requested order-wire byte, coded as the drop index
``ow_add_data_i``               in   8 bits               Order-wire add byte, ``ADD_LAT`` cycles after its request
``win_req_i``, ``win_rsp_o``    i/o  window               Host window, sub-window 4 of the transmit unit
``init_busy_o``, ``irq_o``      out  logic                Always 0
==============================  ===  ===================  ==========================================================

10.2 Overhead bytes
-------------------

The bytes written in columns 0 to 2 are listed in the following table. Every
position not listed, in rows 0 to 2 and 4 to 8, is sent as 00h (fixed stuff
of the unused, national use, Z1 and Z2 bytes, as in the SDH/SONET comparison
table, section on the regenerator and multiplex section overhead).

============  ===  ===  ===================  ===================================================
Byte          Row  Col  Slot                 Value
============  ===  ===  ===================  ===================================================
A1            0    0    every slot           F6h
A2            0    1    every slot           28h
J0            0    2    0                    Trace byte (section 10.4)
Z0            0    2    1 to N-1             TOH_CFG.Z0
B1            1    0    0                    BIP-8 of the previous frame (section 10.3)
E1, F1        1    1,2  0                    Order-wire add bytes 0 and 1
D1 to D3      2    0-2  0                    DCC add bytes 0 to 2
H1, H2, H3    3    0-2  every slot           Input byte, unchanged
B2            4    0    every slot           BIP-8 of the slot in the previous frame (section 10.3)
K1            4    1    0                    TOH_APS.K1 (section 10.5)
K2            4    2    0                    TOH_APS.K2 with bits 6 to 8 replaced (section 10.5)
D4 to D12     5-7  0-2  0                    DCC add bytes ``3 + 3*(row-5) + col``
S1            8    0    0                    TOH_S1.S1
M0            8    1    2N/3+1 (129 or 33)   REI-L high bits, M0/M1 coding only (section 10.6)
M1            8    1    2N/3+2 (130 or 34)   REI-L (section 10.6)
E2            8    2    0                    Order-wire add byte 2
============  ===  ===  ===================  ===================================================

When the build has ``DCC_EN = 0`` or ``cfg_glob_i.dcc_en`` is 0, E1, F1, E2
and D1 to D12 are sent as FFh and no add byte is requested.

10.3 Parity
-----------

B2 of slot ``p`` in frame ``n+1`` is the even BIP-8 over every byte of slot
``p`` of frame ``n`` as sent before scrambling, except rows 0 to 2 of columns
0 to 2. It therefore covers the B2, K1, K2, M0, M1 and every other line
overhead byte actually sent in frame ``n``, including all-ones bytes of line
AIS. The running parity of a slot is cleared at row 0, column 0 of each frame.
The B2 bytes of the first frame after reset cover only the words sent since
the reset.

B1 in frame ``n+1`` is the even BIP-8 over every byte of frame ``n`` as it
leaves on ``line_tx_data_o``, after scrambling, from row 0, column 0, word 0 to
the last word of row 8. The first frame after reset carries the parity of the
words sent since reset, or 00h when none were sent.

10.4 Section trace J0
---------------------

The trace is held in the 64-entry table TOH_J0 and sent one byte per frame.
TOH_CFG.J0_MODE selects the format as listed in the following table. The
message index starts at 0 after reset and after every write that changes
J0_MODE, and advances by one after every J0 byte sent.

=======  ========  =====================================================================
J0_MODE  Format    Byte sent at index ``i``
=======  ========  =====================================================================
0, 3     1 byte    Entry 0, every frame
1        16 bytes  ``i`` = 0: 1 in bit 7 and the CRC-7 in bits 6:0. ``i`` = 1 to 15: entry
                   ``i`` with bit 7 cleared. Entry 0 is not sent.
2        64 bytes  Entry ``i`` unchanged, ``i`` = 0 to 63. Software writes CR and LF at
                   entries 62 and 63.
=======  ========  =====================================================================

The CRC-7 is the one the section and line monitor checks: generator
x^7 + x^3 + 1 over the 128 bits of the 16 bytes as sent, bit 7 first, with bits
6:0 of byte 0 taken as zero. It is recomputed every cycle from the table
entries. A write to the table takes effect from the next J0 byte, so one message
may mix old and new bytes. The far end accepts only three identical messages,
so a mixed message delays the new trace by one message and is never accepted.

10.5 K1, K2, RDI-L and line AIS
-------------------------------

K1 is TOH_APS.K1. K2 bits 1 to 5 (``K2[7:3]``) are TOH_APS.K2 bits 7:3. K2
bits 6 to 8 (``K2[2:0]``) are 110 while RDI-L is sent and TOH_APS.K2 bits 2:0
otherwise. Line AIS overrides both.

RDI-L is requested by ``dcpm_tx_line_rdi_i`` or TOH_CFG.RDI_L_FORCE, sampled
in the cycle in which the K2 word (row 4, column 2, word 0) is on
``hpoh_toh_word_i``. A frame counter ``S``, reset to 0, counts consecutive
frames sent with RDI-L. With ``M`` = 1 frame for SDH and 20 frames for SONET,
read from ``cfg_glob_i.sdh`` in the same cycle, a frame is sent with RDI-L when
the request is set or when ``S`` is 1 to ``M-1``. ``S`` then becomes ``S+1``
(saturating at 20) in a frame sent with RDI-L and 0 otherwise. A request of
one frame therefore gives exactly ``M`` frames of RDI-L.

Line AIS is forced by TOH_CFG.AIS_L_FORCE, sampled at the row 0, column 0,
word 0 word of each frame and held for the whole frame. In such a frame every
byte outside rows 0 to 2 of columns 0 to 2 is sent as FFh before scrambling,
so K2 bits 6 to 8 read 111, and B2, H1 to H3 and the SPE are all ones. A1, A2,
J0, Z0, B1, E1, F1 and D1 to D3 are sent as usual. The RDI-L counter runs on as
if RDI-L had been sent.

``tx_soh_aps_o`` carries the K1 and K2 bytes as sent, with ``fop`` = 0.
``valid`` is a one-cycle pulse 2 cycles after the K2 word was on
``hpoh_toh_word_i``, once per frame, and ``k1`` and ``k2`` hold until the
next pulse.

10.6 REI-L in M0 and M1
-----------------------

The REI-L count is sampled from ``dcpm_tx_line_rei_i`` in the cycle in which
the word that holds M1 (row 8, column 1, ``word_idx`` = (2N/3+2)/4) is on
``hpoh_toh_word_i``. ``tx_dcpm_line_take_o`` is high in that cycle only, once
per frame, and the correlator clears its pending count. The value sent is the
smaller of the sample and ``tx_dcpm_line_rei_max_o``. The coding is selected
by TOH_CFG.M0M1_EN as listed in the following table. It is the same for SDH
and SONET, as in the section and line monitor. M0M1_EN has an effect only in
the 192-slot build.

=====================  ====================  =========================================
Coding                 Maximum (rei_max)     Bytes sent for count ``V``
=====================  ====================  =========================================
M1 only                255                   M1 = ``V``, M0 position 00h
M1 only (N = 12)       96                    M1 = ``V``, M0 position 00h
M0/M1 (N = 192)        1536                  M0 = ``V[10:8]``, M1 = ``V[7:0]``
=====================  ====================  =========================================

Under line AIS the take pulse and the sample are made as usual and the bytes
are sent as FFh, so the count taken in that frame is not reported.

10.7 DCC and order-wire add
---------------------------

The stage counts the request timing from ``es_tx_fs_req_i`` (word 0 of the
frame) and every ``es_tx_req_i``. In the cycle in which ``es_tx_req_i``
requests word 0 of a column that holds a DCC or order-wire byte, it raises
``dcc_add_req_o`` or ``ow_add_req_o`` with the byte's drop index, so the byte
request coincides with ``add_req`` of the word that carries it. The byte is
taken from ``dcc_add_data_i`` or ``ow_add_data_i`` ``ADD_LAT`` (2) cycles later
and held until the word reaches the stage, which requires the transmit chain
from ``add_req`` to ``hpoh_toh_word_i`` to take more than 3 cycles and less
than one frame. A frame gives 12 DCC requests (D1 to D3, then D4 to D12) and 3
order-wire requests (E1, F1, then E2). The position of the request timing is unknown
after a core reset until the first ``es_tx_fs_req_i``, because the system
timing keeps running through it. No add byte is requested before that frame
start, and the bytes of that first part frame are sent as FFh.

10.8 Scrambling
---------------

The frame-synchronous scrambler uses the generator x^7 + x^6 + 1. Its state is
set to all ones at the first bit of row 0, column 3, word 0, so its first
byte is FEh, and it advances by 32 bits on every valid word from there to the
end of the frame. Every byte except those of row 0, columns 0 to 2 (A1, A2,
J0, Z0) is XORed with the sequence. TOH_CFG.SCR_OFF leaves every byte
unscrambled for test, and B1 is then computed over the unscrambled output.

10.9 Registers
--------------

The stage answers word offsets of sub-window 4 of the transmit window
(``addr[17:15]`` = 4), listed in the following table. Every register resets
to zero. Any other offset answers with ``err`` set and has no effect. Byte
strobes are ignored.

==============  ===========  ======  ==============================================
Offset          Name         Access  Description
==============  ===========  ======  ==============================================
000h            TOH_CFG      RW      Configuration (fields below)
001h            TOH_APS      RW      K1 in bits 7:0, K2 in bits 15:8
002h            TOH_S1       RW      S1 in bits 7:0
003h            TOH_STATUS   RO      State of the last frame sent (fields below)
1000h + ``i``   TOH_J0       RW      Trace entry ``i`` (0 to 63) in bits 7:0
==============  ===========  ======  ==============================================

The TOH_CFG fields are listed in the following table.

=====  ===========  =============================================================
Bits   Field        Description
=====  ===========  =============================================================
0      SCR_OFF      Scrambler off
1      AIS_L_FORCE  Line AIS in every frame that starts while set
2      RDI_L_FORCE  RDI-L request
3      M0M1_EN      M0/M1 REI-L coding (N = 192 only)
5:4    J0_MODE      0 1-byte, 1 16-byte with CRC-7, 2 64-byte, 3 as 0
15:8   Z0           Value of the Z0 bytes
=====  ===========  =============================================================

The TOH_STATUS fields are listed in the following table.

=====  ===========  =============================================================
Bits   Field        Description
=====  ===========  =============================================================
0      AIS_L        The current frame is sent with line AIS
1      RDI_L        The last K2 was sent with RDI-L
7:2    J0_INDEX     Index of the next J0 byte
26:16  REI_L        REI-L count sent in the last M0/M1 field
=====  ===========  =============================================================

The stage answers every request with ``ack`` one cycle after it first sees
``req``, with ``rdata`` of that first cycle. A write takes effect in the cycle
of ``ack``, so a field is used by the stream from the next cycle on. No request
is acknowledged while ``rst_n`` is low.

10.10 Reset
-----------

A core reset clears every register, parity, counter and the trace table.
``line_tx_valid_o`` stays low, and no take pulse, APS pulse or add request is
made while ``rst_n`` is low. The first valid input word after reset leaves 3
cycles later. An M1 word in the first cycle after reset is not sampled and
gives no take pulse.

10.11 Verification
------------------

The unit testbench (``dv/unit/tx_toh``) drives the input word directly, with
81 valid words in every 100 cycles and the request timing 20 cycles ahead of
the stream (4 in ``tx_toh_dcc``). A model in the testbench, written from this
section, builds each frame before scrambling, scrambles it by position in one
period of the x^7 + x^6 + 1 sequence, computes the CRC-7 by long division and
predicts every line word with its cycle, every take pulse, APS pulse and add
request. It also plays the correlator (pending REI-L cleared by take, RDI-L
levels) and the DCC and order-wire sources. The line output feeds the receive
framer and the section and line monitor, which must stay in frame with no B1
or B2 violation and report the K1, K2, S1, J0, RDI-L, AIS-L and REI-L that
were sent. The bound checker ``fzo_tx_toh_chk`` adds the latency, take, APS,
add request and window assertions.

The tests are listed in the following table. All run in the 48-slot build
unless marked 192. Configuration changes are made with the stream paused, so
no word is in flight when a register changes.

=======================  ==========================================================
Test                     Covers
=======================  ==========================================================
``tx_toh_basic``         Every overhead byte of 10 frames, SONET, far end accepts
                         K1, K2, S1 and J0. Also ``_sdh`` and ``_192`` (SDH)
``tx_toh_j0_1``          1-byte trace
``tx_toh_j0_16``         16-byte trace with CRC-7, accepted by the far end, then
                         rewritten in the middle of a message
``tx_toh_j0_64``         64-byte trace, same steps
``tx_toh_rei``           M1-only REI-L with pending counts above 255, take per
                         frame, far-end total equal to the total sent. Also
                         ``_192``, and ``_m0m1_192`` with the M0/M1 coding
``tx_toh_rdi_sonet``     RDI-L requests of 1 to 12 frames against the 20-frame
                         minimum, forced RDI-L declared and cleared at the far end
``tx_toh_rdi_sdh``       Same with the 1-frame minimum
``tx_toh_ais``           Forced line AIS, far-end AIS-L declared and cleared, B2
                         correct during and after AIS. Also ``_sdh``
``tx_toh_dcc``           Add request timing and bytes, ``dcc_en`` toggled
``tx_toh_dcc0``          Build with ``DCC_EN = 0``: no request, all-ones bytes
``tx_toh_scr_off``       Scrambler off and on again, far end back in step
``tx_toh_reset``         Core reset in the middle of a frame under traffic, window
                         access in the first cycle after it
``tx_toh_host``          Unmapped offsets, read-only writes, field masks, trace
                         table readback
``tx_toh_aps_chan``      Far-end channel mismatch after 400 frames, cleared when
                         the channels agree, never in unidirectional mode
``tx_toh_random``        Random configuration, traces and REI-L, RDI-L. Also
                         ``_192``
=======================  ==========================================================

The stage alone was synthesized for ASAP7 in the 192-slot build
(``make synth UNIT=fzo_tx_toh``). Before placement it has 20,496 cells with
4,045 flops, a worst setup slack of 1,223 ps at the slow corner and a worst
hold slack of 31 ps at the fast corner, at 384 MHz. Placement and routing
were not run. The worst paths run from
the input word to ``tx_dcpm_line_take_o`` and from the host window to the
configuration registers.
11. Verification
================

The unit testbench (``dv/unit/tx``) drives ``fzo_tx`` with its own system
timing and add source, and answers every
request 2 cycles later. Its model, written from this specification, runs the
pointer rules of the high-order interpreter on the source pointers and
predicts the frame mode, the data, ``ho_ais``, ``ho_uneq``, ``spe`` and
``hoj1`` of every byte leaving ``fzo_tx_hptr`` from the third frame on. A
second copy of the pointer rules plays the far end on the transmitted H1/H2
and fails the test whenever it accepts an offset other than the source's in
a frame that sends the source pointer. Every test also compares
``MARK_ERR``, ``MARK_COUNT`` and the four count words of every slot with the
model after a second boundary. The checker ``dv/chk/fzo_tx_chk.sv`` is bound
into ``fzo_tx``. The tests are listed in the following table.

=================  ======  ================================================================
Test               Frames  Content
=================  ======  ================================================================
``tx_pass``        14      Every slot justifying once in four frames, NDF moves to 782 and 0
``tx_pass_sonet``  14      The same in SONET mode
``tx_pass_192``    10      The same in the default build
``tx_ais``         22      Forced AIS, source AIS and back with NDF, LOP and back with three
                           new pointers, release of forced AIS in an increment and a
                           decrement frame
``tx_uneq``        28      Forced unequipped on a valid source, LOP under forced unequipped
                           (own pointer, bridge), forced AIS over forced unequipped, releases
                           in increment and decrement frames
``tx_restruct``    12      Three STS-1s become an AU-4 by a fixed ``CONC`` write
``tx_marks``       10      A missing J1 mark, a wrong SPE mark, a word without ``add_valid``
                           and an unrequested ``add_valid``, with their counts and interrupt
``tx_h4``          14      Every third slot VT-structured, H4 bits checked against the V1
                           marks, the low-order instance in multiframe
``tx_reset``       10      Core reset in mid-traffic, the sweep and an access in the first
                           cycle after it
=================  ======  ================================================================

Every test runs in the 48-slot build and SDH mode unless its row says
otherwise. All nine tests pass. Each test except ``tx_pass_192`` also runs in
the 12-slot build under the same name with the suffix ``_12``. There H3
follows H2 by 3 valid words of a lane, and the add-side interpreter gets
its pointer-frame start to H3 in time only through the forward of the
high-order pointer interpreter specification (section 8). Without it the
12-slot copies fail. In the frame in which the source pointer is first
accepted, still sent as AIS-P, J1 is then marked at the offset 0 of the
pointer frame before. Two faults put in by hand (no bridge frames,
decrements counted as generated in AIS-P frames) are caught by ``tx_uneq``
and ``tx_ais``. The mutants of the transmit direction are not drawn yet.

The stages of this part were synthesized alone in the default build with
``make synth UNIT=...`` and timed before placement at 384 MHz. The results
are listed in the following table. Most cells of ``fzo_tx_regs`` are the
flop banks of the count table and their read multiplexers.

=================  ========  ==================  =================
Module             Cells     Setup slack, WC     Hold slack, BC
=================  ========  ==================  =================
``fzo_tx_add``     690       1,801 ps            31 ps
``fzo_tx_h4``      5,943     1,438 ps            38 ps
``fzo_tx_hptr``    14,518    1,758 ps            31 ps
``fzo_tx_regs``    116,463   1,332 ps            32 ps
=================  ========  ==================  =================

``fzo_tx`` as a whole, with the interpreter instances, has not been
synthesized.

All seven tests pass. The mutants of the transmit direction are not drawn
yet, and the SONET rules are not run by this bench.
