==============================================
Low-order pointer interpreter (fzo_rx_lpi)
==============================================

1 Function
==========

The low-order pointer interpreter sits between the high-order pointer
interpreter and the high-order path monitor. It runs one H4 multiframe machine
per VT-structured high-order path and one pointer machine per low-order
tributary, up to ``28*STS_NUM`` tributaries (5,376 VT1.5 or TU-11, or 4,032
VT2 or TU-12, in the default build). From the accepted pointers it marks, byte
by byte, the multiframe phase, the V bytes, the tributary SPE, the low-order
start (V5, or the J1 of a VC-3 carried in a TU-3), the tributary index, the
tributary pointer state, the justification events and a low-order server
fail. On a TU-3 it also marks the path overhead of the VC-3 and names the
slot's own path record, so that the high-order path monitor can monitor that
VC-3. The data bytes and every other mark pass through unchanged.

Each STS-1 (AU-3 VC-3) is provisioned as not structured or as seven VT groups
(TUG-2s). Each AU-4 carries three TUG-3s, and TUG-3 ``k`` travels in member
slot ``k`` of the AU-4 (rank ``k`` in the terms of the high-order pointer
interpreter). Each TUG-3 is provisioned as one TU-3 or as seven TUG-2s. Every
VT group or TUG-2 holds four VT1.5/TU-11, three VT2/TU-12 or one VT6/TU-2, and
the groups of one STS-1 or TUG-3 may be mixed freely.

The rules follow ITU-T G.707 "Network node interface for the synchronous
digital hierarchy", clause 8.2 (TU-n pointers) and clause 9.3.1.6 (H4), ITU-T
G.783 "Characteristics of synchronous digital hierarchy (SDH) equipment
functional blocks", Annex C (pointer interpretation) and its loss of
multiframe defect (dLOM), Telcordia GR-253-CORE "SONET Transport Systems:
Common Generic Criteria", section 3.5 (payload pointers), and ANSI T1.105.
The checklist rows are the TU [VT] pointer, TU-3 pointer and H4 rows of the
SDH/SONET comparison table, with the note under the pointer rows. SONET or SDH
rules follow ``cfg_glob_i.sdh`` at every decision.

Tributary pointer records sit in four lane memories (``fzo_lane_mem``) on
SRAM, one per byte lane. A record is read and written back once per
multiframe, at the tributary's V2 byte (at H2 once per frame for a TU-3).
State that changes on every byte of a slot (SPE column, multiframe phase, TU-3
pointer frame) is held in slot-rotating flop files of ``STS_NUM/4`` entries per
lane. The stream has no backpressure and one output word leaves for every
input word.

2 Ports
=======

The ports are listed in the following table. Every port is synchronous to
``clk``.

==================  ===  ===================  ===================================================
Port                Dir  Type                 Description
==================  ===  ===================  ===================================================
``clk``             in   logic                Core clock
``rst_n``           in   logic                Active-low asynchronous reset
``cfg_glob_i``      in   ``fzo_cfg_glob_t``   Only ``sdh`` is used (0 SONET, 1 SDH)
``tick_i``          in   ``fzo_tick_t``       Not used
``hpi_lpi_word_i``  in   ``fzo_rx_word_t``    Stream word with the high-order pointer marks
``lpi_hpm_word_o``  out  ``fzo_rx_word_t``    Same word with the low-order marks added
``lpi_all_clr_o``   out  ``fzo_clr_t``        Channel clear on a structure change (section 8)
``win_req_i``       in   ``fzo_win_req_t``    Host register request
``win_rsp_o``       out  ``fzo_win_rsp_t``    Host register response
``init_busy_o``     out  logic                Lane memory sweep running after reset
``irq_o``           out  logic                OR of the unmasked change bits
==================  ===  ===================  ===================================================

The only parameter is ``STS_NUM`` (48 or 192). ``G = STS_NUM/3`` is the number
of STS-3 groups.

3 Structure
===========

3.1 Input
---------

Byte ``b`` of a word belongs to slot ``p = 4*word_idx + b`` and to lane ``b``.
The unit uses ``valid``, ``row``, ``col``, ``word_idx`` and ``data`` of the
word and the high-order marks ``spe``, ``hopoh``, ``poh_row``, ``conc``,
``conc_member``, ``ptr_state`` and ``ho_srv_fail``. A word with ``valid``
clear leaves exactly as it came.

Every SPE byte of a slot has an SPE row ``r`` (0 to 8) and a slot column ``c``
(0 to 86), the row and STS-1 column of its SPE index as defined by the
high-order pointer interpreter (its section 6.1). In an AU-4 every slot of the
group has the same row and column at the same line position, and column 0 is
the VC-4 POH in the head and the VC-4 fixed stuff in members 1 and 2. The unit
finds ``c`` by counting ``spe`` bytes from the ``hopoh`` byte of the slot, or
of the group head for a member, so a slot carries no low-order marks until its
first column-0 byte has passed after reset.

3.2 Slot modes
--------------

Each slot has a SLOT register (section 10) with a mode and seven group types.
The modes are listed in the following table.

======  ========  ==========================================  ===================
Code    Name      Slot carries                                 Needs ``conc``
======  ========  ==========================================  ===================
0       NONE      Nothing low-order, every mark passes         any
1       VT        STS-1 or VC-3 of seven VT groups or TUG-2s   ``CONC_1``
2       TU3       TUG-3 of one TU-3                            ``CONC_3C``
3       TUG2      TUG-3 of seven TUG-2s                        ``CONC_3C``
======  ========  ==========================================  ===================

A mode other than NONE is applied only when the slot's ``conc`` mark agrees,
as the last column shows, and modes TU3 and TUG2 of a member slot (rank 1 or
2) also need the SLOT mode of the group head to be TU3 or TUG2. Otherwise the
slot acts as NONE. The group types are listed in the following table.

======  ===============  =======  ==========  =============  ================
Code    Type             Members  Columns W   Bytes N        Offsets
======  ===============  =======  ==========  =============  ================
0       VT1.5 / TU-11    4        3           26             0 to 103
1       VT2 / TU-12      3        4           35             0 to 139
2       VT6 / TU-2       1        12          107            0 to 427
3       unused           0        -           -              -
======  ===============  =======  ==========  =============  ================

``N`` is the number of bytes of a tributary per frame after its V byte
(``9*W - 1``), and the offset range is 0 to ``4*N - 1``. A TU-3 has offsets 0
to 764.

3.3 Tributary columns
---------------------

In mode VT, slot columns 0 (POH), 29 and 58 (fixed stuff) carry no tributary,
and the other 84 columns are numbered ``k = c - 1`` for ``c`` 1 to 28, ``c -
2`` for 30 to 57 and ``c - 3`` for 59 to 86. In mode TUG2, columns 0, 1 and 2
(POH or VC-4 fixed stuff, TUG-3 null pointer indication and fixed stuff) carry
no tributary, and ``k = c - 3`` for ``c`` 3 to 86.

Column ``k`` belongs to group ``g = k mod 7``. With ``j = k div 7``, the member
and its own column ``v`` are ``j mod 4`` and ``j div 4`` for VT1.5, ``j mod
3`` and ``j div 3`` for VT2, and 0 and ``j`` for VT6. Columns of an unused
group carry no tributary. The tributary index is ``t = 28*p + 4*g + member``.

The byte in row ``r`` and own column ``v`` is the V byte when ``r = 0`` and
``v = 0``. Every other byte has frame byte number ``n = W*r + v - 1``.

In mode TU3 the column-1 bytes of rows 0, 1 and 2 are the TU-3 pointer H1, H2
and H3, the column-1 bytes of rows 3 to 8 are fixed stuff, and column 0
carries no tributary. The bytes of columns 2 to 86 are the TU-3 payload
positions ``P = 85*((r + 7) mod 9) + c - 2`` (0 to 764), numbered from the
byte after H3. The tributary index of a TU-3 is ``t = 28*p``.

4 H4 multiframe
===============

4.1 Paths and phase
-------------------

A multiframe machine runs for every slot in mode VT and for every AU-4 head
in mode TU3 or TUG2. It reads H4 bits 7 and 8 (``data[1:0]`` of the byte with
``hopoh`` and ``poh_row`` 5) once per frame. The members of an AU-4 use the
machine of their head. Following G.707, the H4 bits of one SPE give the phase
of the next SPE: 0 for the V1 frame, 1 for V2, 2 for V3 and 3 for V4.

The phase of an SPE starts at its row-0, column-0 byte. At that byte the
machine's next phase becomes the current phase. After an H4, the next phase is
the received value when the machine is in multiframe after that H4, and the
current phase plus 1 (modulo 4) otherwise.

4.2 Alignment and LOM
---------------------

The machine has the states IM (in multiframe) and OOM (out of multiframe) and
a LOM flag. An H4 is in sequence when its value equals the previous H4 value
plus 1 modulo 4. The rules are given in the following table. They are those
of G.783 for dLOM with the persistence time set to 1 ms (8 frames), and the
unit applies them in both SONET and SDH mode.

=================================  ===========================================
Event                              Action
=================================  ===========================================
H4 out of sequence in IM           OOM
4 consecutive H4 values, each in   IM, LOM cleared
sequence with the one before it
(3 steps), in OOM
8th consecutive H4 received in     LOM declared
OOM
=================================  ===========================================

After reset, and whenever a slot starts a machine (section 8), the machine is
in OOM with LOM clear and both counts at 0, and the SPE that starts it has
phase 0. A run of in-sequence values that is broken starts again at the
breaking value. The OOM count counts H4 bytes received in OOM, including the
one that caused OOM, and is cleared on entering IM.

4.3 Marks
---------

On every byte of a slot in mode VT, TU3 or TUG2, ``mf_phase`` is the current
phase of its path and ``mf_valid`` is set unless the path is in LOM. A LOM
declared or cleared at an H4 shows from the next byte of the path, so the H4
byte itself carries the value before it. On the bytes of a slot acting as NONE
both marks pass unchanged, so they stay 0 there and a consumer must not read
LOM from them.

5 Pointer interpretation
========================

5.1 Decision points
-------------------

A VT1.5, VT2 or VT6 tributary is interpreted at its V2 byte, the V byte of a
phase-1 SPE, from that byte and the tributary's V1 byte of the phase-0 SPE
before it. The V2 is interpreted only when its path is in IM at the V2 byte
and was in IM at the V1 byte, so no pointer is taken from a byte read at a
wrong phase. While the path is out of multiframe the tributary keeps its state,
and a V2 that is not interpreted starts a pointer frame with no justification
and no NDF.

A TU-3 is interpreted at its H2 byte in every frame, from that H2 and the H1 of
the same frame. TU-3 pointers ignore the multiframe.

5.2 Pointer word
----------------

V1 (TU-3 H1) holds ``NNNN SS I D`` and V2 (H2) ``I D I D I D I D``, bit 7
first. The offset is the 10-bit value of bits 1 to 0 of the first byte and the
second byte. Its I bits are offset bits 9, 7, 5, 3 and 1 and its D bits are
offset bits 8, 6, 4, 2 and 0. NDF is enabled when the N bits differ from 1001
in at most one bit and disabled when they differ from 0110 in at most one bit.
The other six codes give an invalid pointer. An offset is in range when it lies
in the range of the tributary's type (section 3.2).

The SS bits are ignored when ``CTRL.SS_CHECK`` is 0, the reset value. When it
is 1, a pointer that is not all ones and whose SS bits differ from the size
code of the tributary (11 for VT1.5, 10 for VT2, 00 for VT6, 10 for TU-3) is
an invalid pointer.

5.3 Indications and machine
---------------------------

Each pointer gives exactly one indication. They are tried in the order of the
following table, and the first that matches is taken. The active offset exists
only in state NORM.

====  ===============  ===================================================================
Ord   Indication       Condition
====  ===============  ===================================================================
1     ``AIS_ind``      Both pointer bytes FFh
2     ``NDF_enable``   NDF enabled and offset in range
3     ``norm_point``   NORM, NDF disabled and offset equal to the active offset
4     ``inc_ind``      NORM, NDF disabled and increment vote true
5     ``dec_ind``      NORM, NDF disabled and decrement vote true
6     ``new_point``    NDF disabled and offset in range
7     ``inv_point``    Any other pointer
====  ===============  ===================================================================

The votes, the counters and the transitions are those of the high-order
pointer interpreter for a head (its sections 4.2 and 4.3), with the offset
range of the tributary. ``CTRL.VOTE`` selects majority (0) or 8-of-10 (1)
voting. In short: ``AIS_ind`` counts to 3 for AIS, ``inv_point`` (and
``new_point`` in NORM) counts to 8 for LOP, ``NDF_enable`` counts to 8 for LOP
from NORM, and 3 equal consecutive ``new_point`` offsets are accepted in any
state. An ``NDF_enable`` is accepted at once in NORM and AIS. An increment
moves the offset up by 1 and wraps from the top of the range to 0, and a
decrement moves it down and wraps from 0 to the top. An ``NDF_enable`` with an
offset out of range is an ``inv_point``. In SONET mode the Telcordia window
and the immediate server fail on ``AIS_ind`` apply as in its section 4.5, with
frames counted as interpretations (one per multiframe for a VT, one per frame
for a TU-3). The machine has no member states. The classifier and machine
are shared with the high-order unit (``rtl/common/fzo_ptr_class.sv`` and
``rtl/common/fzo_ptr_fsm.sv``) and built here with ``CONC_EN`` cleared.

A record also counts the increments and decrements it accepts in two 8-bit
counters that wrap.

6 Justification and marks
=========================

6.1 VT pointer frame
--------------------

The bytes of a tributary from its V2 up to the next V2 form its pointer frame.
Its positions are ``pos = N*q + n`` with ``q = (phase + 3) mod 4``, so the
bytes after V2 are positions 0 to ``N - 1``, after V3 ``N`` to ``2N - 1``,
after V4 ``2N`` to ``3N - 1`` and after the next V1 ``3N`` to ``4N - 1``. The
accepted offset ``o`` after the decision at V2 gives the position of V5.

An increment or decrement takes effect at V3. The bytes before V3 use the
offset before the decision, ``o - 1`` after an increment and ``o + 1`` after a
decrement (modulo ``4N``). In a decrement frame V3 carries a data byte, which
is position ``N - 1`` under the new offset. In an increment frame the byte at
position ``N`` is stuff and carries no data. An ``NDF_enable`` or accepted new
pointer applies from position 0.

6.2 TU-3 pointer frame
----------------------

The pointer frame of a TU-3 starts at H3, as for an AU pointer. The offset
accepted at H2 applies from H3 to the H2 of the next frame, so the payload
bytes of rows 0 and 1 use the offset of the previous frame. In a decrement
frame H3 carries a data byte (position -1), and in an increment frame the byte
at position 0 is stuff.

6.3 Marks
---------

The marks added to the bytes of a slot in mode VT, TU3 or TUG2 are given in
the following table. On a byte that belongs to no tributary (POH, fixed stuff,
null pointer indication, unused groups) every mark other than ``mf_phase`` and
``mf_valid`` is 0.

==================  ===============================================================
Mark                Set on
==================  ===============================================================
``vbyte``           V bytes of every VT tributary, and the H3 of a TU-3
``vbyte_idx``       Phase of the V byte (0 V1, 1 V2, 2 V3, 3 V4), 2 on a TU-3 H3,
                    else 0
``vt_spe``          Tributary SPE bytes: every position byte except the stuff byte of
                    an increment frame, and V3 (TU-3 H3) in a decrement frame
``lo_start``        The ``vt_spe`` byte at the offset position: V5, or the VC-3 J1
                    of a TU-3
``trib``            Tributary index ``t`` on every byte of the tributary (V bytes,
                    TU-3 H1 to H3, stuff and SPE bytes)
``lo_type``         Provisioned type of the tributary on every byte that carries
                    ``trib``: ``TRIB_VT15``, ``TRIB_VT2`` or ``TRIB_VT6`` from the
                    group field (TU-11, TU-12 and TU-2 in a TUG-3 alike), and
                    ``TRIB_TU3`` in a TU-3
``lo_ptr_state``    Section 7, on every byte of the tributary
``lo_inc``          V3 (TU-3 H3) of an increment frame
``lo_dec``          V3 (TU-3 H3) of a decrement frame
``lo_ndf``          V3 (TU-3 H3) of a frame whose pointer was accepted as
                    ``NDF_enable``
``lo_srv_fail``     Section 7, on every byte of the tributary
``lopoh``           The nine POH bytes of the VC-3 in a TU-3 (section 6.4)
``poh_row``         POH row of a ``lopoh`` byte, 0 (J1) to 8 (section 6.4)
``path``            Record of the slot's own VC-3 (``p``) on every byte of a TU-3
                    (H1 to H3, stuff and SPE bytes)
==================  ===============================================================

The ``lo_type`` mark follows the structure applied at the boundary
(section 8), including the frames in which a record still has a pending clear,
so a monitor downstream never has to learn the size of a tributary from the
distance between its V bytes. The unit is also instanced on the transmit add
stream, where the same marks reach the low-order generator.

The position marks use the offset held by the machine in every state, so they
continue in AIS and LOP. A record with a pending clear (section 8) is the one
exception: its bytes are marked as its reset value (offset 0, no
justification), because the held offset belongs to the old tributary type and
can lie outside the range of the new one. The high-order ``hoj1`` mark is never changed. After
a decision, ``lo_ptr_state``, ``lo_srv_fail`` and the position marks take
their new values from the first byte of the tributary after the V2 (from H3 for
a TU-3), and the V2 (H2) byte itself still carries the old values.

6.4 VC-3 of a TU-3
------------------

The VC-3 of a TU-3 is monitored by the high-order path monitor in record
``p`` of its slot, so the unit marks its path overhead. The bytes of the VC-3
are its ``vt_spe`` bytes. A ``vt_spe`` byte at TU-3 position ``P`` is the POH
byte of row ``k`` when ``(P - o) mod 765 = 85*k``, with ``o`` the offset of
its pointer frame (section 6.2). The H3 of a decrement frame counts as
position 764. Such a byte carries ``lopoh`` and ``poh_row = k``, and its J1
(row 0) is the ``lo_start`` byte. The POH marks follow the held offset in
AIS and LOP like every position mark.

The unit sets ``path`` to ``p`` on every byte of a TU-3. The high-order marks
``hoj1``, ``hopoh`` and ``poh_row`` of the AU-4 are never changed, because
they lie in column 0 of the head slot, which carries no TU-3 byte. The
``path`` of the other bytes of the AU-4 (fixed stuff, TUG-3s of TUG-2s) is
left as received. A consumer finds the AU-4 record of a TU-3 byte from its
slot, as ``STS_NUM + (p mod STS_NUM/3)``.

7 Defects and server fail
=========================

``lo_ptr_state`` and ``lo_srv_fail`` of a tributary byte are given in the
following table, first matching row first.

=========================================  =================  =================
Condition                                  ``lo_ptr_state``   ``lo_srv_fail``
=========================================  =================  =================
Record has a pending clear (section 8)     ``PTR_LOP``        1
VT tributary, path in LOM                  ``PTR_AIS``        1
Otherwise                                  record state       see below
=========================================  =================  =================

In the last row ``lo_srv_fail`` is set when the record is in AIS or LOP, when
the decision of the current pointer frame saw ``AIS_ind`` in SONET mode, when
the byte's ``ho_srv_fail`` is set, or when its ``ptr_state`` is neither
``PTR_NORM`` nor ``PTR_CONC``. A TU-3 does not see LOM.

8 Structure changes and clears
==============================

A written SLOT register is applied at the first boundary byte of the slot
that arrives after the write is acknowledged. A boundary byte is the
row-0, column-0 byte of an SPE whose phase is 0, or of any SPE when the slot is
acting as NONE or its path is in OOM or has no running machine. The value applied is the register with
the rules of section 3.2. A new machine starts for a slot that enters mode VT
(or an AU-4 head that enters TU3 or TUG2) from another mode.

When the applied structure differs from the previous one, the unit posts
clears, one for each case in the following table.

======================================================  ================================
Change                                                  Clear posted
======================================================  ================================
Mode changes (NONE, VT, TU3, TUG2 in any direction)     ``CLR_TUG3`` for slot ``p``
Same mode VT or TUG2, group ``g`` changes type          ``CLR_VTG`` for slot ``p``,
                                                        group ``g``
======================================================  ================================

A clear is posted on ``lpi_all_clr_o`` for one cycle with ``valid`` set. The
unit posts at most one clear per cycle, in any order, and every clear leaves
within ``9*STS_NUM`` cycles of its boundary byte. The same clear is applied to
the unit's own records as a pending bit per tributary. A record with a pending
clear reads as its reset value (section 11) on the host port, marks its bytes
as its reset value (sections 6.3 and 7), and is rewritten with its reset value at its next V2 (H2)
without interpreting that pointer. The next pointer after it is interpreted
normally.

9 Timing
========

The latency from ``hpi_lpi_word_i`` to ``lpi_hpm_word_o`` is 6 cycles for every
word, valid or not, measured by the bring-up bench. The unit works with a
valid word in every cycle. The decision for a V2 or H2 that arrives in cycle
``x`` reads ``CTRL`` in cycle ``x + 4`` and ``cfg_glob_i.sdh`` in cycle ``x +
5``.

The V2 bytes of every tributary of a slot lie in the slot's row-0 bytes, so a
lane can see a V2 in every valid word for up to ``7*STS_NUM`` valid words
(1,344 in the default build). Every one of them is read and written back with
no stall. Reads in consecutive cycles come from consecutive slots of the lane
and so change banks of the lane memory. With an even word count ``W`` the
memory has two banks and the bank of a record is bit 0 of its word index. In
the 12-slot build (``W = 3``) it has three banks, the bank is the word index,
and the record address is the tributary slot ``4 * group + member`` followed
by the two-bit word. A word whose index does not follow the previous one (a
framer realignment) could repeat a bank, and a pointer on it is then skipped.
The bank follows from the word index alone, so that check is registered one
stage ahead of the read. The lane
memory, the V1 table and the pointer frame table each take their own copy of
the registered record address, loaded only on the bytes that use it.

The storage of one lane is listed in the following table, with the sizes of the
default build. The lane memory and the two tables are RAMs behind
``fzo_lane_mem`` and ``fzo_ram_1r1w``. The slot-rotating files are flops.

=====================  ============  =======  ==============  ==========================================
Storage                Entries       Bits     Total bits      Contents
=====================  ============  =======  ==============  ==========================================
Lane memory            1,344         57       76,608          Pointer record per tributary (TRIB)
Pointer frame table    1,344         16       21,504          Offset, events and state of the current
                                                              pointer frame, read on every VT byte
V1 table               1,344         9        12,096          V1 byte and in-multiframe flag
Slot files             48            about    about 5,800     SPE column and row, structure,
                                     120                      multiframe machine, TU-3 pointer frames,
                                                              pending clears
=====================  ============  =======  ==============  ==========================================

RAM use is 110,208 bits per lane and 440,832 bits for the unit. The SLOT
registers (3,072 bits) and the posted clears (1,536 bits) are flops shared by
the lanes.

The pointer frame table and the V1 table keep one entry a word of the
128 by 64 register file (11 tiles each) and are not packed through the write
mask, because the field decode would hang on the registered record address
that already feeds the lane memory and both tables, and the one decode of
that kind that was synthesized, in the J2 state memory of the low-order
generator, missed 384 MHz (known issues, section 4).

10 Registers
============

10.1 Access
-----------

Addresses are word offsets in the unit's window. A register request is answered
with ``ack`` exactly 2 cycles after the first cycle in which ``req`` is seen
high, with ``rdata`` for a read and ``err`` set for an unmapped address. A TRIB
read is answered 2 cycles after its lane memory serves it, and the lane memory
serves it only in cycles left free by the stream. A TRIB read is answered
within 4,000 cycles in the default build and 1,000 cycles in the 48-slot build,
both with the line at its nominal rate (81% of cycles valid) and with every
cycle valid. The longest wait is a run of V2 words in the lane (section 9). A
request waits while the lane memories sweep. Writes to read-only addresses are
ignored and acknowledged without ``err``. Writable fields take effect only with
``wstrb`` bit 0 set for bits 7:0 and bit 1 for bits 15:8.

The longest waits measured by the bring-up bench, with every STS-1 carrying 28
VT1.5 and reads issued back to back during traffic, are listed in the following
table.

==============  ===================  ==============
Build           Valid cycles         Longest wait
==============  ===================  ==============
192 slots       81%                  52 cycles
192 slots       100%                 1,343 cycles
48 slots        81%                  27 cycles
48 slots        100%                 337 cycles
==============  ===================  ==============

10.2 Map
--------

The registers and tables are listed in the following table.

=====================  ========  ======  =====  ==============================================
Offset                 Name      Access  Reset  Fields
=====================  ========  ======  =====  ==============================================
0x000                  CTRL      RW      0      bit 0 VOTE (0 majority, 1 eight of ten),
                                                bit 1 SS_CHECK
0x001                  IRQ_CHG   W1C     0      bit 0 LOP change, bit 1 AIS change, bit 2 LOM
                                                change
0x002                  IRQ_MASK  RW      0      mask bits for IRQ_CHG
0x003                  STATUS    RO      -      bit 0 any path in LOM, bit 1 sweep running
0x100 + p              SLOT      RW      0      bits 1:0 MODE, bits 2g+3:2g+2 type of group
                                                ``g`` (0 to 6), one register per slot ``p``
0x200 + p              ACTIVE    RO      0      structure applied to slot ``p``, SLOT layout
0x300 + p              PATH      RO      -      multiframe machine of slot ``p`` (10.3)
0x2000 + 32p + 4g + m  TRIB      RO      -      record of slot ``p``, group ``g``, member ``m``
                                                (10.4). A TU-3 is at ``g = m = 0``
=====================  ========  ======  =====  ==============================================

TRIB addresses with ``4g + m`` above 27 are unmapped.

10.3 Path word
--------------

The fields of a PATH word are listed in the following table. The word of a
slot without a running machine reads 0.

=======  ==========  ============================================================
Bits     Field       Meaning
=======  ==========  ============================================================
1:0      PHASE       Current phase
2        IM          In multiframe
3        LOM         Loss of multiframe
4        RUN         Machine running
7:5      SEQ         Length of the current in-sequence run, saturating at 4
11:8     OOM         H4 bytes received in OOM, saturating at 8
=======  ==========  ============================================================

10.4 Tributary word
-------------------

The fields of a TRIB word are listed in the following table.

=======  ==========  ==========================================================
Bits     Field       Meaning
=======  ==========  ==========================================================
9:0      OFFSET      Offset held by the machine
12:10    STATE       State (``fzo_ptr_state_e``) coded 0 INIT, 1 NORM, 2 AIS, 3 LOP,
                     4 CONC, 5 AISC and 6 LOPC
13       PEND        A clear is pending
23:16    INC         Accepted increments, wrapping
31:24    DEC         Accepted decrements, wrapping
=======  ==========  ==========================================================

10.5 Interrupt
--------------

IRQ_CHG bit 0 is set when a tributary enters or leaves LOP at its V2 or H2
(including the one that applies a pending clear), bit 1 when it enters or
leaves AIS there, and bit 2 when any path declares or clears
LOM. ``irq_o`` is the OR of the change bits with IRQ_MASK.

11 Reset and build options
==========================

A reset clears every register, every slot-rotating file and every machine.
Every multiframe machine is stopped, every slot acts as NONE, and every
tributary has a pending clear. The lane memories then sweep every record to
its reset value (state LOP, offset 0, every counter 0) in ``7*STS_NUM/2``
cycles, ``init_busy_o`` is high meanwhile, and no V2 or H2 is interpreted
until the sweep ends. No clear is posted for the reset itself. The first word
after reset passes normally, and a register request in the first cycle after
reset is answered like any other.

With ``LO_EN = 0`` the top level leaves the unit out. The stream then passes
with every low-order mark as received (0), ``lpi_all_clr`` is idle and every
access to the unit's window completes with an error.

12 Verification
===============

The bring-up bench (``dv/unit/lpi/smoke``) drives one STS-1 of 28 VT1.5, one
STS-1 of mixed VT groups and one AU-4 with a TU-3 and two TUG-3s of TUG-2s
through the unit, with every other slot not structured. Its frame builder
computes the expected marks of every byte from its own tributary sources,
which justify from the sixth superframe on, and it checks every output word
6 cycles after its input word. The low-order marks, including the VC-3 POH
marks and ``path`` of the TU-3, are compared from frame 21 on, once every
machine has accepted its pointer, and every other mark and the data are
compared on every byte. The TU-3 justifies every other frame from frame 24
on, so the POH marks are checked across increments and decrements.

The bench tests are listed in the following table with their results.

===========================  =============  ==========================================  ======
Test                         Build          Scenario                                    Result
===========================  =============  ==========================================  ======
``lpi_smoke_basic``          48 slots       40 frames, 81% valid, SONET                 pass
``lpi_smoke_full_rate_sdh``  48 slots       40 frames, every cycle valid, SDH           pass
``lpi_smoke_lom``            48 slots       H4 held at 0 for 12 frames: OOM, LOM with   pass
                                            AIS on the VT bytes, regain after 4 frames
``lpi_smoke_change``         48 slots       VT group 0 of the mixed STS-1 changes from  pass
                                            VT2 to VT1.5, a clear is posted
``lpi_smoke_ais_sonet``      48 slots       One VT1.5 sends 4 AIS pointers then NDF:    pass
                                            server fail at once, AIS at the third,
                                            NORM with NDF at V3
``lpi_smoke_ais_sdh``        48 slots       The same in SDH mode, no server fail        pass
                                            before AIS
``lpi_smoke_sts192``         192 slots      32 frames, 81% valid                        pass
``lpi_smoke_host_dense``     48 slots       Every STS-1 with 28 VT1.5, TRIB reads       pass
                                            back to back, wait within its bound
``lpi_smoke_host_full``      48 slots       The same with every cycle valid             pass
``lpi_smoke_host_sts192``    192 slots      The same at 81% valid                       pass
``lpi_smoke_host_full_192``  192 slots      The same with every cycle valid             pass
===========================  =============  ==========================================  ======

The unit testbench (``dv/unit/lpi``) was written from this specification
with its own model and checks every mark of every output byte 6 cycles after
its input word, including the VC-3 POH marks, ``lo_type`` and ``path`` of every TU-3, as
well as the posted clears, the registers and the TRIB reads. Its 33 tests are
listed in ``dv/unit/lpi/tests.list`` and cover every pointer event in both
standards and every tributary size in mixed structures, both vote modes with
set bit-error patterns, LOM while VT pointers move, a full lane of V2 bytes
with TRIB reads and a structure change running, every tributary of the
48-slot build justifying at the highest rate with and without STS
justifications, a core reset in mid-traffic and three random seeds. In
``lpi_tu3_just_poh`` every TU-3 of a line of AU-4s justifies, and the H3 of
its decrement frames carries each of the nine POH rows, the J1 included.
Every test passes.

The pointer rule is proved for one tributary with SymbiYosys
(``dv/formal/lpi``, ``abc pdr``, unbounded, all four sizes and both vote
modes): the accepted offset changes only by an increment or decrement that
the selected vote accepts, to the received offset of an ``NDF_enable``, or to
the offset of three equal consecutive NDF-disabled in-range pointers, and it
never leaves the range of the tributary. The proof passes, and its cover task
reaches every kind of change at a depth of 24. The same property runs as a
concurrent assertion on every lane in simulation (``dv/chk/fzo_rx_lpi_chk.sv``),
which also checks that a record is rewritten unchanged when its pointer is not
interpreted and set to its reset value by a pending clear.
