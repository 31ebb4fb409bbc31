========================================
High-order path monitor (fzo_rx_hpm)
========================================

1 Function
==========

The high-order path monitor watches the path overhead of every high-order
path on the line: STS-1 and AU-3 VC-3s, AU-4s, the VC-3s carried in TU-3s of
an AU-4, and every contiguous concatenation up to STS-192c/AU-4-64c
(STS-48c/AU-4-16c in the 48-slot build).
It checks B3, accepts the C2 signal label and the J1 path trace with its CRC-7,
filters G1 REI, RDI and ERDI, and reports the result of every path to the
defect correlator as event records. It also reports every path at payload
position 0 of its head slot, the byte after H3, so that pointer defects reach
the correlator in every frame right after the H2 decision, whatever the state
of the pointer.

The monitor only observes. The stream word leaves the unit unchanged, two
cycles after it entered, and no byte is ever held or dropped. The unit follows
the marks of the two pointer interpreters and never locates the path
overhead itself.

Path state is kept in one record per path in the lane memories, and the J1
messages in a trace memory addressed by path and byte, so a J1 byte touches
one byte of each message. Idle cycles carry a scrub that visits every record,
applies the channel clears posted by the pointer interpreters and keeps a
record outside the provisioned structure at its initial state.

Every path is provisioned as a path termination (PT) or a non-intrusive
monitor (NIM), with its AIS choices, in the path configuration of this unit.
That register is the only copy of the path provisioning, and every event
record carries it to the correlator. SONET or SDH rules follow the ``sdh`` bit
of the global configuration. K3, N1, F2, H4, F3/Z3 and Z4/Z5 pass through
untouched.

The rules follow the documents in the following table and the "Path" rows
(VC-3/4/4-Xc, STS SPE) of the SDH/SONET comparison table. Sections are named
by their titles.

=====================  ==================================================  =========================================
Document               Title                                               Sections used
=====================  ==================================================  =========================================
ITU-T G.707            Network node interface for the SDH                  Higher order path overhead, path trace
ITU-T G.783            Characteristics of SDH equipment functional blocks  Higher order path termination and monitor
ITU-T G.806            Characteristics of transport equipment              Defect detection, TSL and TTI acceptance
ETSI EN 300 417-4-1    SDH path layer functions                            Unequipped detection in the monitor
ANSI T1.105            SONET basic description                             STS path overhead
Telcordia GR-253-CORE  SONET transport systems, common criteria            STS path defects, path trace, ERDI-P
=====================  ==================================================  =========================================

2 Ports
=======

The ports are listed in the following table. Every port is synchronous to
``clk``.

=====================  ====  =========================  ==================================================
Port                   Dir   Type                       Description
=====================  ====  =========================  ==================================================
``clk``                in    logic                      Core clock
``rst_n``              in    logic                      Active-low asynchronous core reset
``cfg_glob_i``         in    ``fzo_cfg_glob_t``         Only ``sdh`` is used (0 SONET, 1 SDH)
``tick_i``             in    ``fzo_tick_t``             Not used
``hpi_all_clr_i``      in    ``fzo_clr_t``              Channel clears of the pointer interpreter (section 10)
``lpi_all_clr_i``      in    ``fzo_clr_t``              Channel clears of the low-order pointer interpreter
``lpi_hpm_word_i``     in    ``fzo_rx_word_t``          Stream word with pointer interpreter marks
``hpm_lpm_word_o``     out   ``fzo_rx_word_t``          Same word, two cycles later
``hpm_dcpm_event_o``   out   ``fzo_event_t [4]``        Event records, one port per lane
``win_req_i``          in    ``fzo_win_req_t``          Host window request
``win_rsp_o``          out   ``fzo_win_rsp_t``          Host window response
``init_busy_o``        out   logic                      Record and trace memories are being initialized
``irq_o``              out   logic                      Masked interrupt summary
=====================  ====  =========================  ==================================================

3 Input marks
=============

The unit reads the following marks of each lane. A mark is used only in a
valid word.

========================  ===========================================================================
Mark                      Use
========================  ===========================================================================
``spe``                   The byte belongs to a path payload envelope and is added to its B3 sum
``hoj1``                  The byte is the J1 of a path (head slot only), the first byte of a VC
``hopoh``                 The byte is path overhead of the row in ``poh_row`` (0 J1, 1 B3, 2 C2, 3 G1)
``path``                  Path record of the byte (section 4)
``hptr``                  Framer position mark of H1 to H3, H3 when ``hptr_idx`` is 2
``ptr_state``             Pointer state, read on the reporting byte (section 9.1)
``conc``                  Concatenation of the slot, read on every processed byte
``conc_member``           The slot is a member, not the head, of a concatenated group
``ptr_inc``               Detected increment, read on the head's H3 byte
``ptr_dec``               Detected decrement, read on the head's H3 byte
``ho_srv_fail``           Server-layer failure of the path, read on the reporting byte
``mf_valid``              H4 multiframe in frame, read on the reporting byte (section 9.2)
``lopoh``                 The byte is POH of the VC-3 in a TU-3, of the row in ``poh_row`` (section 4.1)
``vt_spe``                On a TU-3 byte, the byte belongs to the VC-3 and is added to its B3 sum
``vbyte``                 With ``vbyte_idx`` 2 on a TU-3 byte, the TU-3 H3
``lo_ptr_state``          TU-3 pointer state, read on the TU-3 reporting byte
``lo_srv_fail``           Server-layer failure of the TU-3, read on the TU-3 reporting byte
``lo_inc``, ``lo_dec``    TU-3 justifications, read on the TU-3 H3
========================  ===========================================================================

A TU-3 byte is a byte whose ``conc`` is ``CONC_3C`` and whose ``path`` is
below ``STS_NUM``. The low-order pointer interpreter names the slot's own
record on every TU-3 byte, and an AU-4 byte otherwise carries record
``STS_NUM + g``.

The pointer interpreter sets ``spe`` on the H3 byte when it carries data
(decrement) and clears it on the stuff byte that follows H3 during an
increment, so the B3 sum covers exactly the bytes of the VC.

4 Path records
==============

The unit holds ``STS_NUM * 4 / 3`` path records (256 in the default build,
64 in the 48-slot build). Record ``p < STS_NUM`` belongs to the VC-3 or STS-1
SPE of slot ``p``. Record ``STS_NUM + g`` belongs to the concatenated path
whose head is slot ``g``, the member 0 of STS-3 group ``g``. Every record lives
in the lane of its head slot, as listed in the following table.

==================  ================  ===========================================
Record              Lane              Entry within the lane
==================  ================  ===========================================
``p < STS_NUM``     ``p mod 4``       ``p div 4``
``STS_NUM + g``     ``g mod 4``       ``STS_NUM / 4 + g div 4``
==================  ================  ===========================================

A lane therefore holds ``STS_NUM / 3`` entries. An aligned STS-Nc with N up
to ``STS_NUM / 4`` lies in the lane of its head. Only the largest group
(``conc`` equal to ``CONC_192C``, or ``CONC_48C`` in the 48-slot build) spans
all four lanes, and its head is slot 0.

The POH bytes of a path (``hopoh`` or ``lopoh``) are processed in the
record named by the ``path`` mark of the byte. Payload position 0 (row 3, column 3 of the frame) of a slot is
processed in the record of its own slot when ``conc`` is ``CONC_1``, and in
record ``STS_NUM + slot`` for the head of a group (``conc_member`` clear and
slot below ``STS_NUM / 3``). Position 0 of a member slot is not processed.
The unit keeps the ``ptr_inc`` and ``ptr_dec`` marks of every head's H3 byte
for the position 0 of the same slot. A POH byte whose record lies in another
lane, or whose ``path`` is ``STS_NUM * 4 / 3`` or more, is ignored.

4.1 VC-3 of a TU-3
------------------

The VC-3 carried in the TU-3 of TUG-3 ``k`` of an AU-4 is monitored in record
``p`` of member slot ``k`` (slot ``p = g + k*STS_NUM/3`` of the AU-4 of head
``g``). That record is free, because the AU-4 itself is monitored in its
concatenated record ``STS_NUM + g`` at the same time. Record ``p`` is monitored
exactly as the VC-3 of an AU-3: B3 over the previous VC-3, C2 with UNEQ, PLM,
VC-AIS and PDI, J1 with TIM, G1 REI, RDI and ERDI, and its own PT or NIM
provisioning. Its pointer bits come from the TU-3 marks (section 9.2), and it
is reported once per frame at the TU-3 H3 (section 9.1).

A TUG-3 provisioned as seven TUG-2s, or not structured, carries no TU-3 byte.
Its record ``p`` then receives no byte and sends nothing. The channel clear
posted when the TUG-3 changes mode sets the record to its initial state, and
the scrub keeps it there.

5 B3
====

Every lane keeps a BIP-8 sum per entry in flops. Each valid byte with ``spe``
set is added to the sum of its record. The J1 byte saves the sum as the
result of the previous VC and starts a new sum with itself. For the all-lane
group, the J1 in lane 0 restarts the sums of the bytes of the same word in
lanes 1 to 3, and the B3 check combines the four saved sums.

The VC-3 of a TU-3 is summed in the entry of its record ``p`` at the same
time as the AU-4 in the entry of ``STS_NUM + g``, so the B3 of the AU-4
covers the TU-3 bytes too. Every TU-3 byte with ``spe`` is added to the AU-4
sum, and every TU-3 byte with ``vt_spe`` to the VC-3 sum, which its
``lopoh`` J1 restarts. The two entries of one byte always differ.

The B3 byte is compared with the saved sum of the previous VC. A result is
valid only when that VC was summed from a J1 that arrived while the pointer
was in NORM or CONC (for a TU-3, while its pointer was in NORM). The first B3
of a record after a reset is therefore not checked, and neither is the first
B3 after a pointer is accepted, because the VC before it began at a J1 placed
by the offset held through LOP or AIS. A structure change does not restart the sums
(section 9.3).

The ``bip_err`` of the record is the number of differing bits, 0 to 8, in
both modes and with or without ERDI. It is the BIP violation number that the
source returns in REI-P, and the correlator reduces it to an errored block
for those one-second counts that take blocks.

6 Signal label (C2)
===================

6.1 Acceptance
--------------

A new C2 value is accepted when it has been received in 5 consecutive frames,
in both SONET and SDH mode (G.806 and GR-253 path signal label criteria).
The filter keeps a candidate and a count. A C2 equal to the candidate counts
up to 5, a different C2 becomes the candidate with a count of 1. When the
count reaches 5 the candidate is accepted. No label defect is reported before
the first acceptance.

6.2 Label defects
-----------------

The defects are evaluated from the accepted C2 and the current configuration
at every C2 byte, as listed in the following table.

========  ==================================================  ===========  ===========
Defect    Condition on the accepted C2 (A) and expected (E)   SDH          SONET
========  ==================================================  ===========  ===========
UNEQ      A = 0x00                                            PT and NIM   PT and NIM
VC-AIS    A = 0xFF                                            NIM only     never
PDI       0xE1 <= A <= 0xFC                                   never        PT and NIM
PLM       A mismatches E (below)                              PT only      PT and NIM
========  ==================================================  ===========  ===========

A mismatches E unless one of the following holds: A equals E, A is 0x00
(UNEQ is reported instead), A is 0x01 and E is not 0x00, E is 0x01 and A is
not 0x00, A is 0xFF in SDH mode, or A is a PDI code in SONET mode.

In SDH NIM mode UNEQ is declared only when, in addition, the J1 byte has read
0x00 in each of the last 5 frames. This gives the extra robustness of ETSI
EN 300 417-4-1 (unequipped detection in the non-intrusive monitor) against a
burst of errors that mimics an unequipped label, because a supervisory
unequipped signal or an errored equipped signal carries a non-zero trace. The
J1 zero count is kept in every mode.

7 Path trace (J1)
=================

7.1 Framing
-----------

The trace format is chosen per path (section 12.2). The 16-byte format of
G.707 marks its first byte with bit 1 (the MSB) set, and every other byte has
it clear. The first byte carries the CRC-7 of the message in bits 2 to 8. The
64-byte format of GR-253 ends with CR (0x0D) and LF (0x0A) in positions 62 and
63.

A 16-byte path is aligned by a byte with its MSB set, which takes position 0.
While aligned, a byte with its MSB set at any other position realigns to
position 0, and a byte with its MSB clear at position 0 loses the alignment.
Both restart the acceptance count.

A 64-byte path is aligned by an LF that follows a CR, and the next byte takes
position 0. While aligned, a CR and LF that end before position 63 realign and
restart the count, and a position 63 that does not hold LF after CR loses the
alignment and restarts the count.

A message ends with an aligned byte at position 15 (16-byte format) or with
the LF at position 63 (64-byte format). Every aligned byte from position 0 to
that end belongs to the message.

7.2 CRC-7
---------

The CRC-7 of a 16-byte message is computed as in the J0 check of the section
monitor, with the generator x^7 + x^3 + 1, over the 16 bytes in transmission
order, most significant bit first, with bits 2 to 8 of the first byte taken
as zero. A message whose CRC differs from bits 2 to 8 of its first byte has a
CRC error. It is never counted toward acceptance, its count is set to 0, so
the next message counts 1, and the CRC error count of the path goes up by one
(section 12.4). The 64-byte format has no CRC.

7.3 Acceptance
--------------

Every aligned byte is compared with the byte of the same position in the
previous message and then stored as the candidate. A message that ends
without a CRC error is counted. The count is 1 when the message differs from
the previous message or the count was 0, and otherwise goes up by one, to
at most 3. When the count is 3 at the end of a message, that message becomes
the accepted trace. The persistence is 3 messages in both modes (G.806 trace
acceptance and GR-253 path trace criteria).

The accepted trace is never copied. Each path has two message buffers and a
select bit that names the accepted one. The bytes of a message are written
into the other buffer, and acceptance toggles the select bit at the last
byte. The message that follows an acceptance is compared with the accepted
buffer, which holds the previous message, and is written into the buffer of
the old accepted trace. From the next message on the comparison uses the
candidate buffer again. With trace X accepted, Y received three times is
accepted, and X must then be received three times before it is accepted
again.

7.4 TIM
-------

TIM is decided at the end of every message. Each byte of the message is
compared with the expected byte of its position. When the message is
accepted at that end, TIM is set if the message differs from the expected
trace. Otherwise TIM is set if a trace has been accepted and the accepted
trace differs from the expected trace at any position of the message. Only
the first 16 bytes are compared in the 16-byte format. A J1 byte with TIM
disabled for the path clears TIM at once, and TIM is decided again at the
next message end after it is enabled.

A rewrite of the expected trace therefore takes effect at the end of the
first message whose bytes were compared with the new value. A J1 byte
compares with the expected word as it is in the cycle of its trace access
(section 12.6). Changing the trace format restarts the framing and the count
and keeps the accepted trace and TIM until the next message end.

7.5 Trace memory
----------------

The messages live in ``fzo_trace_mem``, which the low-order path monitor
reuses for J2. It holds three single-read, single-write RAMs per lane behind
``fzo_ram_1r1w``: the expected trace and the two message buffers. A row holds
8 bytes of one path, so a 64-byte message takes 8 rows. The select bits are
flops. The parameters are listed in the following table.

==============  ==========  ======================================================
Parameter       This unit   Meaning
==============  ==========  ======================================================
``ENTRY_NUM``   STS_NUM/3   Channels per lane
``MSG_LEN``     64          Bytes per message, 16 or 64
``LANES``       4           Lanes, each with its own RAMs
``ROW_BYTES``   8           Bytes per RAM row, at most ``MSG_LEN / 2``
==============  ==========  ======================================================

A lane makes at most one byte access per cycle. The access reads the
expected byte and the byte of both buffers at one position, and the cycle
after it writes the candidate byte into its row and may toggle the select
bit. Two accesses of one channel must be at least two cycles apart. Every
RAM of the default build is 512 rows of 64 bits and maps onto four
``fakeregfile_128x64`` macros.

After a core reset the expected trace and both message buffers are swept to
zero at one row per cycle, ``STS_NUM * 8 / 3`` cycles (512 in the default
build, 128 in the 48-slot build), while ``init_busy_o`` is high. The three
RAMs of a lane are written by the same sweep address, so the sweep takes no
longer than the expected trace alone did. Every trace word therefore reads a
defined value after the sweep (section 12.1).

7.6 Trace machine
-----------------

The rules of sections 7.1 to 7.4 are built once and shared with the
low-order path monitor, which runs them on J2 in the 16-byte format. The
machine works in two steps on a trace state (``fzo_trace_t``) that each record
carries. ``fzo_trace_frame`` runs in the update stage, before the trace
memory access. It keeps the format, the alignment and position, the CR seen,
the all-zeros count of section 6.2 and the CRC-7, and it names the position,
the message end and a CRC error. ``fzo_trace_check`` runs one stage later,
when the memory has returned the expected, accepted and candidate bytes. It
compares them, counts messages, accepts, swaps the buffers and decides TIM.
The unit passes the format (``j1_64``) and checks the CRC-7 only in the
16-byte format. The fields of the state are listed in the following table.

============  =====  ==========================================================
Field         Bits   Meaning
============  =====  ==========================================================
``long_fmt``  1      Format of the framing in progress (1 for 64 bytes)
``aligned``   1      The message framing is aligned
``pos``       6      Position of the next aligned byte
``prev_cr``   1      The last byte was CR
``match``     1      The message so far equals the reference message
``cnt``       2      Count of equal messages, 0 to 3
``ok``        1      A trace has been accepted
``zero``      3      Consecutive all-zero bytes, 0 to 5
``ref_acc``   1      The message is compared with the accepted buffer
``rx_diff``   1      The message so far differs from the expected trace
``acc_diff``  1      The accepted trace differs from the expected trace so far
``new_diff``  1      The message so far differs from the accepted trace
``crc``       7      CRC-7 of the message so far
``crc_rx``    7      CRC-7 received in byte 0
============  =====  ==========================================================

8 Path status (G1)
==================

8.1 REI
-------

Bits are numbered 1 (MSB) to 8 as in G.707. G1 bits 1 to 4 carry the REI
count. A value above 8 counts as 0. The ``rei`` field of the record is this
count in both modes and with or without ERDI.

8.2 RDI and ERDI
----------------

G1 bits 5 to 7 pass a persistence filter of 5 frames in SDH mode and 10
frames in SONET mode (G.783 RDI detection, GR-253 RDI-P and ERDI-P criteria).
A code is accepted after it has been received in that many consecutive frames, so a
defect is declared and cleared after the same number of frames. With ERDI
disabled bits 6 and 7 are taken as 0, so only bit 5 counts. The accepted
code gives the defects in the following table.

==========  =================  =====  ======  ======  ======
ERDI        Accepted bits 5-7  RDI    RDIS    RDIC    RDIP
==========  =================  =====  ======  ======  ======
disabled    1xx                1      0       0       0
enabled     100, 101, 111      1      1       0       0
enabled     110                1      0       1       0
enabled     010                0      0       0       1
enabled     000, 001, 011      0      0       0       0
==========  =================  =====  ======  ======  ======

A change of the ERDI enable keeps the accepted code and the count. Because
the filtered code then includes or drops bits 6 and 7, the count restarts at
the next G1 byte when those bits are not 0.

9 Event records
===============

9.1 When records leave
----------------------

A record leaves on lane port ``l`` for each byte of lane ``l`` listed in the
following table, exactly 5 cycles after the byte was at the input. Every byte
produces at most one record, so a lane port carries at most one record a
cycle. No record leaves while the memories are initialized, and the scrub
never sends one.

=============  ===========  =========  =========  =================================
Byte           ``defect``   ``bip``    ``rei``    ``pj_inc``, ``pj_dec``
=============  ===========  =========  =========  =================================
Position 0     Full vector  not valid  not valid  ``ptr_inc``, ``ptr_dec`` of H3
TU-3 H3        Full vector  not valid  not valid  ``lo_inc``, ``lo_dec`` of TU-3 H3
G1             Full vector  valid      valid      0
G1 at pos. 0   Full vector  valid      valid      ``ptr_inc``, ``ptr_dec`` of H3
=============  ===========  =========  =========  =================================

The VC-3 of a TU-3 has its pointer report at the TU-3 H3, the byte after the
TU-3 pointer decision, with ``pj_inc`` and ``pj_dec`` from its ``lo_inc`` and
``lo_dec``. It leaves in every frame whatever the TU-3 pointer state, because
the interpreter marks the H3 in AIS and LOP too, and TU-3 AIS or LOP is
therefore reported in the frame in which it is declared. TUG-3 0 shares the
head slot, so its H3 or one of its POH bytes can fall on the head's position
0 at some pair of offsets. Such a byte keeps one event and the other moves to
the next byte of the slot, as listed in the following table. The moved event
is reported ``STS_NUM / 4`` words later, in the same frame.

=======================================  ===================================================
Head's position 0 carries                Outcome
=======================================  ===================================================
A VC-3 POH byte of the TU-3              POH byte (and TU-3 report at H3) processed there,
                                         AU-4 report at the next byte of the slot, which is
                                         an AU-4 POH byte or carries no event
The TU-3 H3 without a POH byte           AU-4 report there, TU-3 report at TU-3 position 0
=======================================  ===================================================

Position 0 of a head slot is the pointer report of the path. It leaves in
every frame, also in AIS, LOP and PTR_INIT, and also when the byte is an
increment stuff byte. When position 0 holds a J1, B3, C2 or G1 of the path
(pointer offsets 0, 696, 609 and 522), that byte is applied first and one
record reports both, as in the table.

The J1, B3 and C2 bytes elsewhere update the record without a report. Every
record has ``layer`` LAYER_HP, ``chan`` equal to the path record and ``scrub``
clear. Its ``prov`` field holds ``nim``, ``tim_ais``, ``uneq_ais``,
``plm_ais`` and ``erdi_en`` of the path configuration that the byte read.
The G1 record carries the ``bip_err`` of the B3 byte of the same VC, with
``bip_valid`` set only when that B3 result was valid (section 5) and has not
been reported yet. While ``bip_valid`` is clear, ``bip_err`` is 0. A B3
result is reported once, so a VC whose G1 is missing loses its result when
the next B3 byte arrives.

A defect that changes at the J1, C2 or G1 byte of a VC is therefore first
reported by the G1 record of that VC, and a pointer report carries the state
left by every earlier byte of the path.

9.2 Defect vector
-----------------

The defect bits are listed in the following table. The pointer bits and LOM
are taken from the marks and configuration of the byte that produced the
record, and the others from the record.

==============  ====  =======================================================
Bit             Pos   Set when
==============  ====  =======================================================
DEF_HP_AIS      0     ``ptr_state`` is PTR_AIS or PTR_AISC
DEF_HP_LOP      1     ``ptr_state`` is PTR_LOP or PTR_LOPC
DEF_HP_UNEQ     2     Section 6.2
DEF_HP_PLM      3     Section 6.2
DEF_HP_TIM      4     Section 7.4
DEF_HP_VCAIS    5     Section 6.2
DEF_HP_PDI      6     Section 6.2
DEF_HP_RDI      7     Section 8.2
DEF_HP_RDIS     8     Section 8.2
DEF_HP_RDIC     9     Section 8.2
DEF_HP_RDIP     10    Section 8.2
DEF_HP_LOM      11    ``lom_en`` of the path is set and ``mf_valid`` is low
DEF_HP_SRV      12    ``ho_srv_fail``
DEF_HP_INIT     13    ``ptr_state`` is PTR_INIT
==============  ====  =======================================================

For record ``p`` of a TU-3, ``lo_ptr_state`` takes the place of ``ptr_state``
and ``lo_srv_fail`` the place of ``ho_srv_fail`` in every record. The TU-3
server fail includes the AU-4 pointer state and ``ho_srv_fail``.

The unit cannot tell a VT-structured path from the marks, because the
low-order pointer interpreter leaves ``mf_valid`` low on every other path.
Software sets ``lom_en`` on a path whose payload carries VT groups or TUG-2s.

9.3 Structure change
--------------------

The record stores the ``conc`` mark of the last byte that updated it. When a
position 0, J1, B3, C2 or G1 byte arrives with another ``conc``, the record is
cleared before the byte is applied: the C2 and RDI filters, the accepted C2
and code, the label, trace and RDI defects, the J1 framing, count, CRC state
and zero count, the accepted-trace flag, the CRC error count and the pending
B3 result. The trace format is kept. The pointer interpreter switches
``conc`` and ``path`` at payload position 0, so the pointer report of the
first frame of the new structure clears the record. The B3 sums are not
cleared. This rule backs up the channel clears of section 10, which also reach
records that no longer receive any byte.

Any other configuration change keeps the accepted values and states. The
affected defects are evaluated again at the next byte that evaluates them
(C2 for labels, a message end for TIM, G1 for RDI). A change between PT and
NIM never clears a record.

10 Channel clears and scrub
===========================

10.1 Clears
-----------

A clear on ``hpi_all_clr_i`` or ``lpi_all_clr_i`` marks records as pending,
as listed in the following table. Other kinds are ignored.

=============  =========================================================================
Clear          Records marked
=============  =========================================================================
CLR_STS3 g     ``g``, ``g + STS_NUM/3``, ``g + 2*STS_NUM/3`` and ``STS_NUM + g``
CLR_TUG3 s     ``s``, the record of the low-order VC-3 carried in the TU-3 of slot ``s``
CLR_VTG        None
=============  =========================================================================

A pending record is set to its initial state (all zeros) by the next read of
it, a real byte or a scrub, before that byte is applied. A clear on the input
in cycle ``t`` is applied to every byte that enters the unit from cycle
``t + 1`` on. A scrub that takes a clear and whose writeback is then dropped
(section 10.2) hands it to the real byte that caused the drop, so a clear is
never lost. A path that re-enters the structure therefore starts with no
accepted C2 or trace, no defect and a zero CRC error count. The trace memory
is not cleared. Its contents are not used until the next acceptance.

10.2 Scrub
----------

Each lane reads one record as a scrub in an idle cycle, in which the word at
the unit's stage 1 is not valid, and writes it back through the same
pipeline. The scrub applies a pending clear and changes nothing else, and it
never sends a record. Every in-structure path reports its pointer state and
server fail at position 0 (the TU-3 H3 for the VC-3 of a TU-3) in every
frame, so the scrub has no server-fail state to apply.

The scrub keeps the bank rule of the lane memory: its bank differs from the
bank of a read in the previous cycle and from the bank of the next word at
the unit's input. With an even word count the bank is bit 0 of the entry.
In the 12-slot build a lane has three words, and its lane memory has three
banks. An STS-1 entry ``w`` lies in bank ``w`` and the group head entry
``3`` in bank 0, the word of its head slot, at record address 4. The scrub
walks each bank in turn and picks a bank other than those of the previous
read and of the next word. It fires at most once in 4 cycles per lane and waits while
a host read of a record of the lane is pending, so host reads still find
quiet bank cycles. The lane memory refuses a scrub of a record whose update
is in flight, and a real byte of a record under scrub drops the scrub's
writeback. Each bank is walked in order, so at full line rate (about 9,100
idle cycles a frame) every record is scrubbed many times a frame, and the
unit testbench checks that every record is scrubbed in every frame.

11 Latency and throughput
=========================

The timings are listed in the following table.

=====================================  ==========================================
Item                                   Value
=====================================  ==========================================
Stream word, input to output           2 cycles
Trace access of a J1 byte              3 cycles after the byte is at the input
Event record after its byte            5 cycles
Records per lane port                  at most 1 per cycle
Initialization after reset             ``STS_NUM * 8 / 3`` cycles (``init_busy_o``)
Host window acknowledge                at most ``STS_NUM + 64`` cycles after the sweep
=====================================  ==========================================

The unit never stalls the stream. Two processed bytes of one path are at least
``STS_NUM / 4`` words apart, longer than the update pipeline, and the record
memory of every lane takes one read and one writeback in every cycle.

12 Host window
==============

12.1 Map
--------

The host window of the unit is listed in the following table. Offsets are word
addresses within the unit's space. An access outside these ranges, a write to
a read-only location or a path number of ``STS_NUM * 4 / 3`` or more completes
with ``err`` set and has no effect.

=================================  ====  ======================================
Offset                             Type  Content
=================================  ====  ======================================
0x000                              W1C   IRQ change bits (section 12.5)
0x001                              RW    IRQ mask
0x002                              RO    Bit 0: initialization busy
0x1000 + path                      RW    Path configuration
0x1400 + path                      RO    Path status
0x1800 + path                      RO    J1 CRC error count
0x2000 + 16 * path + word          RW    Expected trace, words 0 to 15
0x3000 + 16 * path + word          RO    Accepted trace, words 0 to 15
=================================  ====  ======================================

Trace word ``w`` holds trace bytes ``4w`` (bits 31:24) to ``4w + 3``
(bits 7:0). After a core reset every expected and accepted trace word reads
0 until it is written. The accepted trace therefore reads 0 until the first
acceptance of the path. A 16-byte trace uses words 0 to 3, and its words 4 to
15 read 0 as long as neither message buffer of the path has held a 64-byte
message since the reset. Otherwise they read the bytes 16 to 63 of the last
64-byte message stored in the buffer that is now accepted. A channel clear
does not clear the trace memory (section 10.1).

12.2 Path configuration
-----------------------

The fields of the configuration word are listed in the following table. The
word resets to 0x0000_0100. The AIS choices are coded as ``fzo_ais_mode_e``
(0 default, 1 never, 2 always, 3 default) and are only passed on to the
correlator, which owns their meaning.

=======  ============  =====  ==========================================
Bits     Field         Reset  Meaning
=======  ============  =====  ==========================================
0        ``nim``       0      0 path termination, 1 non-intrusive monitor
1        ``j1_64``     0      0 16-byte trace, 1 64-byte trace
2        ``tim_en``    0      TIM detection enabled
3        ``erdi_en``   0      ERDI enabled (G1 bits 6 and 7, block counts)
4        ``lom_en``    0      The path carries VT groups or TUG-2s, LOM reported
7:5      reserved      0      Reads 0
15:8     ``exp_c2``    0x01   Expected C2
17:16    ``tim_ais``   0      AIS-P choice on TIM
19:18    ``uneq_ais``  0      AIS-P choice on UNEQ
21:20    ``plm_ais``   0      AIS-P choice on PLM
31:22    reserved      0      Reads 0
=======  ============  =====  ==========================================

12.3 Path status
----------------

The fields of the status word are listed in the following table. The word
reads 0 after the initialization sweep and after a channel clear.

=======  ==============  ===================================================
Bits     Field           Meaning
=======  ==============  ===================================================
7:0      ``acc_c2``      Accepted C2
8        ``c2_valid``    A C2 has been accepted
9        ``j1_valid``    A trace has been accepted
12:10    ``acc_g1``      Accepted G1 bits 5 to 7 (bit 12 is G1 bit 5)
15:13    ``conc``        ``conc`` of the last processed byte
16       ``uneq``        UNEQ
17       ``plm``         PLM
18       ``tim``         TIM
19       ``vcais``       VC-AIS
20       ``pdi``         PDI
21       ``rdi``         RDI
22       ``rdis``        RDIS
23       ``rdic``        RDIC
24       ``rdip``        RDIP
31:25    reserved        Reads 0
=======  ==============  ===================================================

With ERDI disabled, ``acc_g1`` holds G1 bit 5 in bit 12 and zeros in bits
11 and 10.

12.4 CRC error count
--------------------

Bits 15:0 count the 16-byte J1 messages of the path that ended with a CRC
error (section 7.2). The count wraps from 65,535 to 0, so software reads the
difference of two reads. It is set to 0 by a core reset, a channel clear and
a structure change (section 9.3). Bits 31:16 read 0.

12.5 Interrupts
---------------

Each IRQ change bit latches when the bit of any path listed in the following
table changes at a record writeback, a scrub's included, and clears on a
write of 1. A change in the cycle of the clear keeps the bit set. ``irq_o``
is the OR of the change bits under the mask.

=====  ===================================================
Bit    Source
=====  ===================================================
0      UNEQ
1      PLM
2      TIM
3      VC-AIS
4      PDI
5      RDI
6      RDIS, RDIC or RDIP
7      Accepted C2 value
8      Accepted trace
=====  ===================================================

12.6 Access timing
------------------

A request is taken in a cycle in which ``req`` is high and no request is
being served, and ``ack`` follows for exactly one cycle. ``req`` must stay
high through the acknowledge cycle and is ignored in it. Registers and the
configuration table acknowledge two cycles after the request is taken.

Expected and accepted trace accesses wait for a cycle in which the lane of
the path makes no trace access for a J1 byte, and acknowledge two cycles
later. A write of the expected trace is written in the RAM at the start of
its acknowledge cycle. Status and CRC count reads wait until the
initialization sweep has ended and then for a cycle in which the bank of the
record is free and no update of the record is in flight. Writes acknowledge
with ``rdata`` 0.

The bound of section 11 holds at full line rate with every path's overhead
in the same column. The testbench measured at most 24 cycles in the 48-slot
build and 95 cycles in the default build under that load.

12.7 Requests that meet
-----------------------

The outcome where a host access and the datapath meet on one resource is
given in the following table.

==============================================  ============================================
Case                                            Outcome
==============================================  ============================================
Status or CRC count read while an update of     The read waits for the writeback and returns
the same record is in flight                    the updated record
Configuration write in the cycle an event of    The event uses the old value, the next event
the path reads the table                        the new one
Expected trace write and the J1 byte of the     The J1 byte uses the new word when its trace
same path                                       access (3 cycles after the byte is at the
                                                input) is in the acknowledge cycle of the
                                                write or later, and the old word otherwise
Accepted trace read and the acceptance of a     The read returns the trace accepted before
new trace in the same cycle                     the swap
IRQ change in the cycle of its clear            The bit stays set
==============================================  ============================================

13 Reset and initialization
===========================

A core reset clears the configuration table, the B3 valid flags, the pending
clears, the select bits and the interrupt registers, and starts the sweeps of
the path records (``STS_NUM / 6`` cycles) and of the trace memory, expected
trace and both message buffers (``STS_NUM * 8 / 3`` cycles). Records in the pipeline at the reset are lost.
While ``init_busy_o`` is set, no record is processed, scrubbed or reported,
and status, count and trace accesses wait. The stream word passes unchanged
during the sweep. Words inside the unit when the reset is asserted leave with
``valid`` clear.

14 Verification
===============

The unit testbench (``dv/unit/hpm``) drives the marks from its own model of
SPE positions and checks every event record, its cycle, the passed-on stream
word, the IRQ change bits, and the final configuration, status, CRC count,
expected and accepted trace of every path against a model written from this
specification. The model's CRC-7 is a bit-serial LFSR of its own. Every frame
with idle cycles it checks that the scrub has read every record. Unmapped and
read-only window locations are checked for ``err``. The bound checker
``fzo_rx_hpm_chk`` holds the window handshake, record format, stream,
persistence, scrub and trace swap assertions. The tests are listed in the
following table.

=========================  ============================================================
Test group                 Content
=========================  ============================================================
``hpm_b3_*``               B3 at 40 to 50 % errored VCs: STS-1s, STS-3c and 12c groups,
                           the all-lane group, bit and block counting
``hpm_c2_*``               C2 acceptance, UNEQ (with the NIM rule), PLM, VC-AIS, PDI in
                           both modes with PT/NIM and expected-C2 changes
``hpm_j1_16``, ``_64``     Framing and acceptance with changes and byte errors, TIM
``hpm_j1_tim_rewrite``     Expected trace rewrite during TIM, cleared at the message end
                           computed from the rewrite position
``hpm_j1_xyx_*``           Traces X, Y, X in both formats: acceptance at messages 3, 7
                           and 10 (16-byte) or 3, 6 and 9 (64-byte), accepted trace
                           reads timed around each swap
``hpm_j1_crc``             Messages with CRC errors: never accepted, counted per path
``hpm_j1_exp_collide``     Expected trace writes timed around the J1 access of the path
``hpm_g1_*``               REI, RDI persistence (persistence - 1 frames do not
                           declare), ERDI codes
``hpm_h3_pointer``         Pointer reports in AIS, LOP, PTR_INIT, justifications, LOM
``hpm_burst_host``,        All paths' overhead in one column with host reads during the
``hpm_sts192_burst``       burst, acknowledge delay
``hpm_reset_mid``          Core reset in mid-frame, access in the first cycle after reset
``hpm_trace_reset_*``      Core reset after traces have been accepted, in both formats:
                           every expected and accepted trace word of every path reads 0
                           in the first frame after the reset
``hpm_restructure*``       Groups dissolved into STS-1s with CLR_STS3 clears, dissolved
                           group records cleared by the scrub alone
``hpm_clear_random``,      Random CLR_STS3, CLR_TUG3 and CLR_VTG clears under traffic
``hpm_sts192_clear``
``hpm_sts192_*``           Default build
``hpm_*_12``               The groups, C2 and restructure tests in the 12-slot build,
                           with STS-3c groups on STS-3 groups 1 and 3 (slots 1, 5, 9
                           and 3, 7, 11) among STS-1s
=========================  ============================================================

A second bench (``tb_hpm_tu3``) runs the low-order pointer interpreter and
this unit in series on an AU-4 that carries a TU-3 in one TUG-3, TUG-2s in
another and nothing in the third. Its source builds the VC-4 and the VC-3
byte by byte, computes both B3 bytes, sends C2 0x02 in the VC-3 against an
expected 0x04, corrupts the VC-3 B3 with one or three bit errors in two of
every three frames from frame 8 to 26, and sends the TU-3 pointer as all
ones in frames 14 to 18 and with NDF in frame 19. From frame 6 on it checks
every record of the TU-3's record ``p`` 11 cycles after its byte (the TU-3
H3 or the G1): the B3 count of each VC-3 (bits in SONET, blocks in SDH), PLM
from frame 10, no UNEQ or RDI, AIS in frames 16 to 18, server fail from frame
14 in SONET mode and from frame 16 in SDH mode, and no LOP. The AU-4 record
must report no B3 error and no defect, and the records of the other two
TUG-3s must never be sent. The status of record ``p`` is read at the end. The
tests are listed in the following table, and all pass.

======================  ==============================================================
Test                    Content
======================  ==============================================================
``hpm_tu3_sonet``       TU-3 in TUG-3 1, SONET, AU-4 offset 0, TU-3 offset 300
``hpm_tu3_sdh``         The same in SDH mode
``hpm_tu3_g1_pos0``     TU-3 in TUG-3 0, AU-4 offset 338, TU-3 offset 8, so the VC-3 G1
                        falls on the head's position 0 and the AU-4 report moves
``hpm_tu3_h3_pos0``     TU-3 in TUG-3 0, AU-4 offset 608, SDH, so the TU-3 H3 falls on
                        the head's position 0 and the TU-3 report moves to position 0
======================  ==============================================================

Every record carries the provisioning drawn at random per path, and the
model checks the ``prov`` field of each. SymbiYosys proves the C2 acceptance
and the RDI/ERDI filter of one record (``dv/formal/hpm``) with unbounded PDR
for both persistence settings. Yosys elaborates the unit in both builds with
no latch, loop or undriven net. The trace memory and the scrub have no proof
of their own.

The unit alone was synthesized for ASAP7 in the default build with
``make synth UNIT=fzo_rx_hpm STS_NUM=192`` (the synthesis step of the OpenROAD
flow scripts) and timed with OpenSTA at the slow corner for setup and the
fast corner for hold, with an ideal clock of 2.60 ns and 520 ps of input and
output delay. The result is given in the following table. Layout was not
run.

=============================  ==================================================
Figure                         Value
=============================  ==================================================
Cells                          241,271, of them 42,247 flops
Macros                         48 ``fakeregfile_128x64`` (trace memory)
Area                           47,112 um2
Worst setup slack              +836 ps, input word to a lane memory record flop
Worst hold slack               +18 ps at the fast corner
=============================  ==================================================
