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

REI is kept per channel (line, high-order path, tributary) as a pending
count, never as a level read once per transmitted frame. Each received BIP
result adds its error count to the channel's pending count. Each transmitted
REI field sends the smaller of the pending count and the field's maximum (8
for G1 and the M1 or M0/M1 field's maximum for REI-L, 1 for V5) and subtracts
what it sent, carrying any excess forward. The pending count saturates at
255 per channel. With the line faster or slower than the system timing, every
received error is then reported exactly once.

2. RDI minimum durations
========================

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
Low-order generator         Not built, the word passes unchanged           0
``fzo_tx_hptr``             High-order pointer generator                   2
``fzo_tx_hpoh``             High-order path overhead                       own
``fzo_tx_toh``              Transport overhead, B1, scrambler              own
==========================  =============================================  ========

The cycle count of ``fzo_tx_add`` is counted from the add word on
``add_data``, which itself follows its request by ``ADD_LAT`` (2) cycles. A
request in cycle ``t`` therefore leaves ``fzo_tx_hptr`` in cycle ``t + 17``
(``t + 11`` with ``LO_EN = 0``). The transmit-only marks (``tx``) are delayed
beside the two interpreter instances, so every mark stays with its byte.

Both interpreter instances run the receive rule set unchanged. The
high-order instance has ``los`` and ``lof`` tied low, and its channel clears
drive ``fzo_tx_hptr`` and ``fzo_tx_hpoh``. Its concatenation provisioning
(``CONC``) and vote mode are its own registers in sub-window 1, and the
slot modes of the low-order instance are its own registers in sub-window 2.
Both follow ``cfg_glob_i.sdh``.

3.2 Host window
---------------

The window of the unit is split by word-address bits 17:15 as listed in the
following table. Each sub-unit sees bits 14:0 and keeps its own access
timing. A select of 6 or 7, of 2 with ``LO_EN = 0``, or of 5 is answered in
the cycle of the request with ``err`` set.

=======  ==============  ===============================================
Select   Unit address    Sub-unit
=======  ==============  ===============================================
0        ``0x00000``     ``fzo_tx_hptr`` and the add front (section 7)
1        ``0x08000``     High-order interpreter instance
2        ``0x10000``     Low-order interpreter instance
3        ``0x18000``     ``fzo_tx_hpoh``
4        ``0x20000``     ``fzo_tx_toh``
5        ``0x28000``     Low-order generator (not built)
=======  ==============  ===============================================

3.3 Reset and sweep
-------------------

``init_busy_o`` and ``irq_o`` are the OR of the stages' own outputs.
``tx_es_busy_o`` equals ``init_busy_o`` and holds the elastic store's add
requests, so no add word is requested while any transmit stage sweeps. The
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

8. Verification
===============

The unit testbench (``dv/unit/tx``) drives ``fzo_tx`` in the 48-slot build,
SDH mode, with its own system timing and add source, and answers every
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

================  ======  ================================================================
Test              Frames  Content
================  ======  ================================================================
``tx_pass``       14      Every slot justifying once in four frames, NDF moves to 782 and 0
``tx_ais``        22      Forced AIS, source AIS and back with NDF, LOP and back with three
                          new pointers, release of forced AIS in an increment and a
                          decrement frame
``tx_uneq``       28      Forced unequipped on a valid source, LOP under forced unequipped
                          (own pointer, bridge), forced AIS over forced unequipped, releases
                          in increment and decrement frames
``tx_restruct``   12      Three STS-1s become an AU-4 by a fixed ``CONC`` write
``tx_marks``      10      A missing J1 mark, a wrong SPE mark, a word without ``add_valid``
                          and an unrequested ``add_valid``, with their counts and interrupt
``tx_h4``         14      Every third slot VT-structured, H4 bits checked against the V1
                          marks, the low-order instance in multiframe
``tx_reset``      10      Core reset in mid-traffic, the sweep and an access in the first
                          cycle after it
================  ======  ================================================================

All seven tests pass. The mutants of the transmit direction are not drawn
yet, and the SONET rules are not run by this bench.

9. Low-order pointers and path overhead
=======================================

9.1 Tributary modes
-------------------

``fzo_tx_lpg`` sits between the low-order interpreter instance and
``fzo_tx_hptr`` and is present only with ``LO_EN = 1``. It works on the marks
that the instance sets on the add stream (``vbyte``, ``vbyte_idx``,
``vt_spe``, ``lo_start``, ``lopoh``, ``trib``, ``lo_ptr_state``,
``lo_srv_fail``), so the tributary structure is the instance's ``SLOT``
provisioning in sub-window 2. A byte belongs to a tributary when its
``lo_ptr_state`` is not ``PTR_INIT``. The latency is 5 cycles for every word,
valid or not, so the stage adds 5 cycles to the chain of section 3.1.

At the V1 byte of every VT tributary the stage decides the mode of the
tributary from that V1 to the byte before its next V1, so one decision covers
V1, V2 and the whole pointer frame that starts at V2. The modes are tried in
the order of the following table. ``src_ok`` is ``lo_srv_fail`` of the V1 byte
inverted, and ``restruct`` is a clear posted for the tributary since its last
V1 (section 9.4).

====  ========  ====================================  ==============================
Ord   Mode      Condition                             V1 and V2 sent
====  ========  ====================================  ==============================
1     ``AIS``   ``restruct``                          All ones
2     ``AIS``   ``FORCE_AIS``                         All ones
3     ``UNEQ``  ``FORCE_UNEQ`` and ``src_ok``         Source V1 and V2 unchanged
4     ``AIS``   ``FORCE_UNEQ``                        All ones
5     ``AIS``   not ``src_ok``                        All ones
6     ``PASS``  otherwise                             Source V1 and V2 unchanged
====  ========  ====================================  ==============================

A TU-3 is decided in the same way at its H3 (the ``vbyte`` in row 2), and the
mode holds from that H3 to the H2 of the next frame. ``FORCE_UNEQ`` has no
effect on a TU-3, so a TU-3 is only ever in mode ``AIS`` or ``PASS``.

9.2 Bytes sent
--------------

The bytes of a tributary in each mode are given in the following table. Bytes
that belong to no tributary pass unchanged.

==========  =======================================================================
Mode        Bytes
==========  =======================================================================
``PASS``    Data unchanged, except that a byte with ``lo_srv_fail`` set becomes
            ``0xFF``, so AIS-V starts at position 0 of the pointer frame in which
            the source pointer fails. The V5 of a terminated tributary is
            generated (section 9.3).
``AIS``     Every byte of the tributary (V bytes, stuff and SPE bytes) is ``0xFF``.
``UNEQ``    V bytes and the stuff byte of an increment frame unchanged. Every
            ``vt_spe`` byte is 0, except that V5 carries the BIP-2 in bits 1 and 2.
==========  =======================================================================

Because ``PASS`` and ``UNEQ`` send the source V1 and V2, a valid source
pointer and its justifications leave in the same superframe. In a decrement
frame the data byte in V3 leaves as it came, and in an increment frame the
stuff byte after V3 leaves as it came. The stage never sends NDF of its own
and never re-codes a source pointer. A return from ``AIS`` sends the source
pointer unchanged, and the far end accepts it as three equal new pointers.

9.3 V5 of a terminated tributary
--------------------------------

A tributary is terminated when its ``TERM`` bit is set. In mode ``PASS`` the
stage builds its V5 byte (the ``lo_start`` byte without ``lopoh``) from the
fields of the following table, bit 1 first.

=====  ==========  ===============================================================
Bits   Field       Value
=====  ==========  ===============================================================
1-2    BIP-2       Even parity over the odd and the even bits of every ``vt_spe``
                   byte of the previous VC as sent, its V5 included
3      REI-V       1 when the answered pending count is not 0
4      RFI         ``rfi`` of the answer
5-7    Label       ``LABEL`` field of the tributary
8      RDI-V       ``rdi`` of the answer, or a running hold (below)
=====  ==========  ===============================================================

The V5 byte raises a request on ``tx_dcpm_trib_req_o`` of its lane with
``take`` set, 2 cycles after the byte is on ``lpi_lpg_word_i``, and the
answer is used when it arrives ``BACK_LAT`` (2) cycles later. No other byte makes a
request, so a pending REI is cleared only by a V5 that carries it. Each
tributary has a hold count of V5 bytes. An answer with ``rdi`` set loads it
with 0 in SDH mode and 19 in SONET mode, and any other V5 of a terminated
tributary lowers it by 1 down to 0. RDI-V is sent when ``rdi`` is set or the
count was not 0, so RDI-V is sent in at least 1 V5 byte in SDH mode and 20 in
SONET mode. In mode ``UNEQ`` the V5 byte carries the BIP-2 with every other
bit 0, and a V5 in mode ``AIS`` or of a tributary that is not terminated
makes no request. The BIP-2 accumulation runs in every mode, so the first V5
after a return to ``PASS`` carries the parity of the bytes actually sent.

9.4 Structure changes
---------------------

A clear on ``lpi_clr_i`` (``CLR_VTG`` or ``CLR_TUG3``) or on ``hpi_clr_i``
(``CLR_STS3`` for the three slots of the STS-3 group, ``CLR_TUG3``) sets a
pending bit for every tributary it covers. The next V1 (TU-3 H3) of the
tributary takes mode ``AIS`` and clears the bit. The instance marks
the tributaries of a new structure as LOP until their pointers are accepted,
so AIS-V is sent until then.

9.5 V1 mark check
-----------------

In every tributary byte of a ``PASS`` or ``UNEQ`` span with ``lo_srv_fail``
clear, ``add_v1`` is compared with the interpreted V1 position (``vbyte`` with
``vbyte_idx`` 0). Each byte that differs increments ``MARK_COUNT`` and sets
``IRQ_CHG.MARK``.

9.6 Justification counts
------------------------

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

9.7 Registers of sub-window 5
-----------------------------

The registers are listed in the following table at word offsets of
sub-window 5. ``s`` is the slot and ``k`` the tributary within the slot (``t =
28*s + k``), and offsets with ``k`` above 27 or ``s`` at ``STS_NUM`` or above
answer with ``err``.

==================  ==============  ======  =====  =================================================
Offset              Name            Access  Reset  Fields
==================  ==============  ======  =====  =================================================
0x000               ``STATUS``      RO      0      [0] ``INIT`` memory sweep in progress
0x001               ``IRQ_CHG``     W1C     0      [0] ``MARK``
0x002               ``IRQ_MASK``    RW      0      [0] mask bit for ``IRQ_CHG.MARK``, 1 enables
0x003               ``MARK_COUNT``  WC      0      [15:0] tributary bytes with a V1 mark mismatch
0x0800 + 32s + k    ``PJC_DIFF``    RO      0      [12:0] ``PJCDIFF`` of the last completed second
0x2000 + 32s + k    ``PJC_GEN``     RO      0      [11:0] ``PPJC_GEN``, [27:16] ``NPJC_GEN``,
                                                   [31] ``PJCS_GEN``, last completed second
0x4000 + 32s + k    ``TRIB``        RW      0      [0] ``TERM``, [1] ``FORCE_AIS``,
                                                   [2] ``FORCE_UNEQ``, [5:3] ``LABEL``
0x6000 + 32s + k    ``PJC_ADD``     RO      0      [11:0] ``PPJC_ADD``, [27:16] ``NPJC_ADD``,
                                                   last completed second
==================  ==============  ======  =====  =================================================

A register access is answered with ``ack`` 3 cycles after ``req`` is first
seen (4 cycles for a read of a count word, and a write to a count word is
acknowledged and ignored), and the request must be low in the cycle after ``ack``. A ``TRIB``
access waits for a cycle in which the lane reads no configuration (no V1,
TU-3 H3 or V5 byte on that lane), at the latest the next idle cycle of the
stream. A write is answered 2 cycles after that cycle and a read 3 cycles
after it.
Every access during the sweep is answered with ``err``. ``MARK_COUNT`` saturates at 65,535 and any write clears
it. A write to ``TRIB`` acts from the next V1 or V5 of the tributary.

9.8 Storage and reset
---------------------

Per lane the stage keeps the memories of the following table, for the
default build.

==================================  ===============================  ============
Memory                              Size per lane                    Kind
==================================  ===============================  ============
``TRIB`` configuration              1,536 x 6 bits                   ``fzo_ram_sp``
RDI hold counts                     1,536 x 5 bits                   ``fzo_ram_1r1w``
Mode, pending clear, BIP-2          48 x 28 x 5 bits                 flops
Justification counts                2 banks x 1,536 x 50 bits        ``fzo_cnt_table``
==================================  ===============================  ============

The memories are addressed by ``32*(s div 4) + k``, so 4 of every 32 words
are unused. After a core reset the two RAMs are swept to 0 in ``8*STS_NUM``
cycles, the count table sweeps its own banks in the same time, and
``init_busy_o`` is high meanwhile. The flop files are reset to
mode ``AIS`` with the pending bit and the BIP-2 clear, so every tributary
sends AIS-V until its first V1 (TU-3 H3).

9.9 Verification
----------------

The unit testbench (``dv/unit/tx_lpg``) drives ``fzo_tx_lpg`` alone in the
48-slot build. It builds the add stream marks itself, as the low-order
interpreter instance would set them, for 47 slots of 28 VT1.5 in the column
order of the standard and one slot carrying a TU-3, with about 19% idle
words. Its model, written from this section, decides the mode of every
tributary at its V1 or H3 and predicts every byte. A correlator model
answers each request 2 cycles later with its own pending REI and RDI level.
The far end recomputes BIP-2 over the bytes that leave the stage and checks
it in every generated V5. The checker ``dv/chk/fzo_tx_lpg_chk.sv`` is bound
into the stage. The tests are listed in the following table.

====================  ======  ==================================================================
Test                  Frames  Content
====================  ======  ==================================================================
``tx_lpg_pass``       16      Offsets 0 and 30 to 57, every fourth tributary justifying once
                              in every superframe, terminated and pass-through tributaries
``tx_lpg_ais``        24      Forced AIS set and released while the source increments in the
                              release superframe, source AIS, LOP, ``CLR_VTG``, ``CLR_TUG3``
                              and ``CLR_STS3`` clears, forced AIS of the TU-3 released in a
                              TU-3 justification frame, source AIS of the TU-3
``tx_lpg_uneq``       24      Forced unequipped on valid sources and on LOP sources, released
                              while the source decrements, ``FORCE_UNEQ`` on the TU-3
``tx_lpg_rei``        32      Errored blocks in separate superframes and two in one superframe
``tx_lpg_rdi``        96      SONET mode, one RDI answer, RDI-V in exactly 20 V5 bytes
``tx_lpg_marks``      12      Two tributaries with a missing V1 mark, ``MARK_COUNT`` and
                              ``IRQ_CHG``
``tx_lpg_dense``      12      Every V1 and V5 in the phase-0 frame, no idle word in a frame
====================  ======  ==================================================================

Every test also ends with a second boundary and compares the three count
words of every third tributary and of the TU-3 with the model, reads back every 37th
``TRIB`` register and checks that a tributary number of 28 answers with
``err``. All seven tests pass. The bench
checks the far end by byte equality with the source in ``PASS`` and ``UNEQ``
spans, which the source's own pointers make legal, and runs no far-end
pointer interpreter.

9.10 Not built
-------------

The following parts of the low-order generator are not built in this
release. Their bytes pass from the add bus unchanged.

* J2 traces with CRC-7, the K4 extended signal label and multiframe, and the
  Z7 ERDI of SONET mode. V5 carries the RDI-V bit only.
* An own pointer for forced unequipped with a failed source. The tributary
  is sent as AIS-V instead (mode order 4).
* The VC-3 path overhead of a TU-3 (J1, B3, C2, G1). A TU-3 gets pointer AIS
  only.
