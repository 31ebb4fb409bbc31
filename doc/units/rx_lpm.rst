=========================================
Low-order path monitor (fzo_rx_lpm)
=========================================

1 Function
==========

The low-order path monitor watches the path overhead of every VC-11, VC-12
and VC-2 (VT1.5, VT2 and VT6 SPE) on the line, up to ``28 * STS_NUM``
tributaries (5,376 in the default build). It checks the V5 BIP-2, takes REI-V
and RFI-V from V5, accepts the V5 signal label and the extended signal label
of K4 bit 1, accepts the J2 trace with its CRC-7, filters RDI-V and, in SONET
mode, the enhanced RDI of Z7 bits 5 to 7. Every tributary reports to the
defect correlator once per multiframe at its V3 byte, whatever the state of
its pointer. The unit sits between the high-order path monitor and the
elastic-store write.

The unit also carries out the AIS-V and TU-3 AIS consequent actions of the
correlator. Every byte of a tributary in AIS action, its V bytes included,
leaves the unit as all ones. Apart from that replacement the stream word
leaves unchanged, four cycles after it entered, and no byte is held or
dropped. The unit follows the marks of the low-order pointer interpreter and
never locates a V byte or a V5 itself.

Tributary state is kept in one record per tributary in the lane memories
(``fzo_lane_mem``) on SRAM, and the J2 messages in a trace memory
(``fzo_trace_mem``) addressed by tributary and byte. The V5 BIP-2 sums and
the byte count within each VC, which change on every byte of a tributary, sit
in a per-lane byte table in a one-read, one-write RAM. A scrub visits every
record in cycles free of events, applies the channel clears posted by the
pointer interpreters and sends the record of every live tributary.

Every tributary is provisioned as a path termination (PT) or a non-intrusive
monitor (NIM), with its expected labels, its J2 options and its AIS choices,
in the tributary configuration of this unit. That table is the only copy of
the tributary provisioning, and every event record carries it to the
correlator. SONET or SDH rules follow the ``sdh`` bit of the global
configuration. N2/Z6, K4 bits 2 to 4 and 8 (VCAT, APS, data link) and, in SDH
mode, K4 bits 5 to 7 pass through untouched. The VC-3 carried in a TU-3 is
monitored by the high-order path monitor, and this unit reports the pointer
state of the TU-3 itself once per frame (section 9.4).

The rules follow the documents in the following table and the V5, J2, K4 and
Z7 rows of the SDH/SONET comparison table. Sections are named by their
titles.

=====================  ==================================================  ============================================
Document               Title                                               Sections used
=====================  ==================================================  ============================================
ITU-T G.707            Network node interface for the SDH                  VC-1/VC-2 path overhead, extended signal
                                                                           label
ITU-T G.783            Characteristics of SDH equipment functional blocks  Lower order path termination and monitor
ITU-T G.806            Characteristics of transport equipment              Defect detection, TSL and TTI acceptance
ETSI EN 300 417-4-1    SDH path layer functions                            Unequipped detection in the monitor
ANSI T1.105            SONET basic description                             VT path overhead
Telcordia GR-253-CORE  SONET transport systems, common criteria            VT path defects, RFI-V, ERDI-V
=====================  ==================================================  ============================================

2 Ports
=======

The ports are listed in the following table. Every port is synchronous to
``clk``. The only parameter is ``STS_NUM`` (48 or 192). ``W = STS_NUM / 4``
is the number of words in one column, and every lane carries ``W`` slots.

=========================  ====  =========================  ==================================================
Port                       Dir   Type                       Description
=========================  ====  =========================  ==================================================
``clk``                    in    logic                      Core clock
``rst_n``                  in    logic                      Active-low asynchronous core reset
``cfg_glob_i``             in    ``fzo_cfg_glob_t``         Only ``sdh`` is used (0 SONET, 1 SDH)
``tick_i``                 in    ``fzo_tick_t``             Not used
``hpi_all_clr_i``          in    ``fzo_clr_t``              Channel clears of the high-order interpreter
``lpi_all_clr_i``          in    ``fzo_clr_t``              Channel clears of the low-order interpreter
``hpm_lpm_word_i``         in    ``fzo_rx_word_t``          Stream word with all receive marks
``lpm_es_word_o``          out   ``fzo_rx_word_t``          Same word four cycles later, AIS applied
``lpm_dcpm_event_o``       out   ``fzo_event_t [4]``        Event records, one port per lane
``lpm_dcpm_ais_trib_o``    out   ``fzo_trib_t [4]``         AIS lookup, tributary of each lane's byte
``dcpm_lpm_ais_i``         in    logic [4]                  AIS action of the looked-up tributary
``dcpm_lpm_tu3_ais_i``     in    logic [192]                AIS action of the TU-3 in member slot ``p``
``win_req_i``              in    ``fzo_win_req_t``          Host window request
``win_rsp_o``              out   ``fzo_win_rsp_t``          Host window response
``init_busy_o``            out   logic                      Memories are being initialized
``irq_o``                  out   logic                      Masked interrupt summary
=========================  ====  =========================  ==================================================

3 Input marks
=============

The unit reads the following marks of each lane. A mark is used only in a
valid word. A byte belongs to a tributary when its ``lo_ptr_state`` is not
``PTR_INIT``, because the low-order pointer interpreter leaves every mark at
0 on bytes outside any tributary and never reports ``PTR_INIT`` for a
tributary byte.

=======================  ===========================================================================
Mark                     Use
=======================  ===========================================================================
``trib``                 Tributary of the byte, ``28 * slot + 4 * group + member``
``lo_type``              Provisioned tributary type, gives the size (section 5.1) and
                         is copied into the records
``lo_ptr_state``         Tributary byte (above), AIS and LOP of the report (section 9.2)
``vt_spe``               The byte belongs to the VC and is added to its BIP-2 sum
``lo_start``             First byte of a VC (V5, or the J1 of a VC-3 in a TU-3)
``lopoh``                The byte is POH of a VC-3 in a TU-3, never taken as V5
``vbyte``                V byte, the report position when ``vbyte_idx`` is 2 (V3)
``lo_inc``, ``lo_dec``   Justification of the pointer frame, read on V3
``lo_srv_fail``          Server fail of the tributary, read on every processed byte
``ho_srv_fail``          Server fail of the parent path, kept per slot for the scrub
``ptr_state``            High-order pointer state, ``PTR_INIT`` gives ``DEF_LP_INIT``
=======================  ===========================================================================

4 Tributary records
===================

Tributary ``t = 28 * p + k`` (slot ``p``, ``k = 4 * group + member``, 0 to 27)
lives in lane ``p mod 4`` at entry ``k * W + p div 4``. The bank of the lane
memory is the entry's bit 0, which is the parity of ``p div 4``, so the
records of consecutive words of a lane alternate banks whenever the
tributary column is the same. That holds for the V3 bytes of a slot group
and for V5, J2 and K4 bytes of tributaries with equal pointers, so a lane
takes one read-modify-write in every valid cycle.

In the 12-slot build ``W`` is 3 and the entry is ``4 * k + p div 4``, so
entries with word 3 are unused. The lane memory has three banks there, and
the bank is the word ``p div 4``, so records of consecutive words of a lane
lie in different banks whatever their columns. The scrub keeps one walking
column per bank and picks a bank other than those of the previous read and
of the byte at the read stage, which leaves at least one of the three. The
byte table, configuration table, trace memory and host entries use the same
numbering.

A lane holds ``28 * W`` records (1,344 in the default build, 336 in the
48-slot build). The TU-3 of slot ``p`` uses record ``28 * p`` (section 9.4).
The other tributary indexes of a TU-3 slot and those of an unused group have
records too, and they stay at their initial state because no event reaches
them (section 10.3).

5 Byte table and VC framing
===========================

5.1 Tributary size
------------------

Every tributary has an entry in the byte table of its lane, at the same entry
number as its record. It holds the BIP-2 sum, the VC byte count with its run
flag, and the size under which the count was made.

The size of a byte is given by its ``lo_type`` mark, which the low-order
pointer interpreter takes from the provisioned structure, as listed in the
following table. It is known from the first byte after a reset or a structure
change, and a pointer jump leaves it unchanged.

======  ===============  ==============  ==========  ======================
Size    Tributary        ``lo_type``     VC bytes    POH step ``N``
======  ===============  ==============  ==========  ======================
0       TU-3             ``TRIB_TU3``    none        none
1       VT1.5 / VC-11    ``TRIB_VT15``   104         26
2       VT2 / VC-12      ``TRIB_VT2``    140         35
3       VT6 / VC-2       ``TRIB_VT6``    428         107
======  ===============  ==============  ==========  ======================

A TU-3 has size 0, so none of its bytes is taken as V5, J2 or K4. Its VC-3
is monitored by the high-order path monitor.

A byte whose size differs from the size stored in its entry (the first byte
of a tributary after a structure change) clears the run flag before it is
used, so a count made under the old structure never places a J2 or K4 or
makes a VC whole.

5.2 VC byte count
-----------------

Every byte with ``vt_spe`` set advances the VC count, and a byte with
``lo_start`` set restarts it at 0 and sets its run flag. A VC is whole when
the count at its closing ``lo_start`` shows the VC length of the size (the
count plus one equals the VC bytes of the table above, with the run flag
set). The first VC after a reset, a pointer jump or a new structure is not
whole.

5.3 POH bytes
-------------

The POH bytes of a VC are found by their place in it, counted in VC bytes
from V5 (position 0). They are listed in the following table. The size is
that of the byte and the run flag is the one held before the byte, so every
VC has its V5, J2 and K4, the first VC after a reset, a structure change or a
pointer jump included.

==========  ================================================  ===============
Byte        Condition                                         Processing
==========  ================================================  ===============
V5          ``lo_start``, ``lopoh`` clear, size not 0         Sections 6, 7
J2          Size not 0, VC run flag set, position ``N``       Section 8
N2 (Z6)     Position ``2 * N``                                None
K4 (Z7)     Size not 0, VC run flag set, position ``3 * N``   Sections 7.4, 7.5
==========  ================================================  ===============

A V5, J2 or K4 byte whose ``lo_srv_fail`` is set is not applied. The record
keeps its filters and defects, and the correlator masks the path defects
under the server fail that the report carries.

6 BIP-2 and REI
===============

Bits are numbered 1 (MSB, ``data[7]``) to 8 as in G.707. Every byte with
``vt_spe`` set is added to the sum of its tributary: sum bit 1 collects bits
1, 3, 5 and 7 and sum bit 2 collects bits 2, 4, 6 and 8, by exclusive OR.
At a V5, the sum held (the previous VC, its V5 included) is compared with V5
bits 1 and 2, and the sum then restarts with the new V5 byte. The comparison
counts only when the previous VC was whole (section 5.2). The first V5 after
a reset, a pointer jump or a new structure counts 0, and its other bits are
applied as usual.

The BIP count of a VC is the number of differing bits, 0 to 2, in both modes
and with or without ERDI. The correlator reduces it to an errored block for
those one-second counts that take blocks.

V5 bit 3 is the REI-V of the far end. A value of 1 counts one far-end errored
block, in both modes. The BIP count and the REI count of every applied V5 are
added to the pending counts of the record, which the next report carries and
clears (section 9.1). Both pending counts saturate at 7.

7 Signal label, RFI and RDI
===========================

7.1 Label acceptance
--------------------

V5 bits 5 to 7 carry the signal label. A new label is accepted when it has
been received in 5 consecutive V5 bytes, in both modes (G.806 trail signal
label acceptance, GR-253 VT path signal label). The filter keeps a candidate
and a count. A label equal to the candidate counts up to 5, a different label
becomes the candidate with a count of 1. When the count reaches 5 the
candidate is accepted. No label defect is reported before the first
acceptance.

7.2 Label defects
-----------------

The defects are evaluated from the accepted label (A), the expected label
(E) and the configuration at every applied V5 and K4 byte, as listed in the
following table.

========  ==================================================  ===========  ===========
Defect    Condition                                           SDH          SONET
========  ==================================================  ===========  ===========
UNEQ      A = 000                                             PT and NIM   PT and NIM
VC-AIS    A = 111                                             NIM only     never
PLM       A mismatches E (below)                              PT only      PT and NIM
========  ==================================================  ===========  ===========

A mismatches E unless one of the following holds: A equals E and, when both
are 101, the extended label check below passes, A is 000 (UNEQ is reported
instead), A is 001 and E is not 000, E is 001 and A is not 000, or A is 111
in SDH mode.

When A and E are both 101, a mismatch is also reported when an extended label
has been accepted (section 7.4) and it differs from the expected extended
label of the configuration. Before the first extended label acceptance only
the V5 label is compared.

In SDH NIM mode UNEQ is declared only when, in addition, the J2 byte has read
0x00 in each of the last 5 J2 bytes of the tributary. This gives the extra
robustness against bursts of errors that ETSI EN 300 417-4-1 asks for in the
monitor, because a supervisory unequipped signal carries an all-zero trace
and an errored equipped signal does not. The J2 zero count is kept in every
mode.

7.3 RDI and RFI
---------------

With ERDI disabled, or in SDH mode, V5 bit 8 is RDI-V. It passes a
persistence filter of 5 consecutive V5 bytes in SDH mode and 10 in SONET mode
(G.783 dRDI, GR-253 RDI-V), so RDI is declared and cleared after that many
equal values.

V5 bit 4 is RFI-V of a VT1.5 (size 1). It passes a filter of the same
persistence as RDI. V5 bit 4 of a VT2 or VT6 is reserved and ignored, and the
RFI filter keeps its state there.

7.4 Extended signal label
-------------------------

K4 bit 1 of 32 consecutive multiframes forms the extended label frame of
G.707. Bits 1 to 11 are the frame alignment signal 0111 1111 110, bit 12 is
0, bits 13 to 20 are the extended label (bit 13 its MSB), bit 21 is 0 and
bits 22 to 32 are reserved.

Each record keeps the last 11 K4 bit-1 values and a frame position. When the
last 11 values equal the alignment signal, the record becomes aligned with
the position of bit 11, whatever its state. While aligned, the position
advances by one for every K4 byte, and a position of bit 11 that does not
show the alignment signal loses the alignment. At bit 20 of an aligned frame
the last 8 values are the received extended label. It is accepted after 5
consecutive equal values, with a candidate and count as for the V5 label. A
loss of alignment sets the count to 0 and keeps the accepted value.

The extended label is processed in every tributary and whatever the V5
label, and it is used only as section 7.2 says.

7.5 Enhanced RDI
----------------

In SONET mode with ERDI enabled, the code of Z7 bits 5 to 7 replaces V5 bit
8. It passes the RDI filter at every K4 (Z7) byte, and V5 bit 8 is then
ignored. The accepted code gives the defects in the following table
(GR-253 ERDI-V).

==========  =================  =====  ======  ======  ======
ERDI        Accepted code      RDI    RDIS    RDIC    RDIP
==========  =================  =====  ======  ======  ======
disabled    1xx                1      0       0       0
enabled     100, 101, 111      1      1       0       0
enabled     110                1      0       1       0
enabled     010                0      0       0       1
enabled     000, 001, 011      0      0       0       0
==========  =================  =====  ======  ======  ======

With ERDI disabled the filtered code is V5 bit 8 followed by two zeros. A
change of the ERDI enable or of the mode keeps the accepted code and the
count, and the next byte of the newly selected source continues the filter.

8 J2 trace
==========

8.1 Framing and CRC-7
---------------------

J2 carries the 16-byte trace of G.707 in both modes. The first byte of a
message has bit 1 set and carries the CRC-7 of the message in bits 2 to 8.
Every other byte has bit 1 clear. A tributary is aligned by a byte with bit 1
set, which takes position 0. While aligned, a byte with bit 1 set at any
other position realigns to position 0, and a byte with bit 1 clear at
position 0 loses the alignment. Both restart the acceptance count. A message
ends with an aligned byte at position 15.

The CRC-7 uses the generator x^7 + x^3 + 1 over the 16 bytes in transmission
order, MSB first, with bits 2 to 8 of the first byte taken as zero. A
message whose CRC differs from bits 2 to 8 of its first byte has a CRC
error, unless ``j2_crc_off`` is set in the configuration. It is not counted
toward acceptance, the acceptance count is set to 0, and the CRC error count
of the tributary goes up by one (section 12.4).

8.2 Acceptance
--------------

Every aligned byte is compared with the byte of the same position in the
previous message and stored as the candidate. A message that ends without a
CRC error is counted. The count is 1 when the message differs from the
previous message or the count was 0, and otherwise goes up by one, to at most
3. When the count is 3 at the end of a message, the message becomes the
accepted trace (G.806 trail trace identifier acceptance, 3 messages in both
modes).

Each tributary has two message buffers and a select bit that names the
accepted one. Acceptance toggles the select bit at the last byte. The message
that follows an acceptance is compared with the accepted buffer, which holds
the previous message, and is written into the buffer of the old accepted
trace. With trace X accepted, Y received three times is accepted, and X must
then be received three times before it is accepted again.

8.3 TIM
-------

TIM is decided at the end of every message. Each byte of the message is
compared with the expected byte of its position. When the message is
accepted at that end, TIM is set if the message differs from the expected
trace. Otherwise TIM is set if a trace has been accepted and the accepted
trace differs from the expected trace at any position of the message. A J2
byte with TIM disabled for the tributary clears TIM at once, and TIM is
decided again at the next message end after it is enabled. A rewrite of the
expected trace takes effect at the end of the first message whose bytes were
compared with the new value.

8.4 Trace machine and memory
----------------------------

The rules of sections 8.1 to 8.3 are run by the trace machine that the
high-order path monitor uses for J1 (its specification, section 7.6), in the
16-byte format and with the CRC-7 checked unless ``j2_crc_off`` is set. The
trace state (``fzo_trace_t``, 34 bits) sits in the record.

The messages live in ``fzo_trace_mem`` with 16-byte messages, ``28 * W``
channels per lane and rows of 8 bytes. It holds three one-read, one-write
RAMs per lane: the expected trace and the two message buffers, each of
``56 * W`` rows of 64 bits (2,688 rows in the default build). A J2 byte
reads the three bytes of its position 4 cycles after the byte is at the
unit's input. The candidate row read with them is registered, and the
candidate byte is merged into it and written two cycles after the read, so
the tile multiplexer of the read never drives the write data. Every J2 byte
reads, whether it stores or not, so the read enable comes straight from the
stage-4 registers.

9 Event records
===============

9.1 Report
----------

Every V3 byte of a tributary (``vbyte`` set, ``vbyte_idx`` 2) produces the
record of the tributary, exactly 6 cycles after the byte was at the input.
The H3 byte of a TU-3 carries the same marks and reports once per frame
(section 9.4).
V3 is a fixed position of the pointer frame, so the record leaves in every
multiframe, also in AIS, LOP and LOM, and also when the byte carries data
during a decrement. When that byte is also a V5, J2 or K4, the byte is
applied first and the record carries the result.

The fields of a record are listed in the following table.

=============  ================================================================
Field          Value
=============  ================================================================
``layer``      ``LAYER_LP``
``chan``       Tributary index ``t`` (``28 * p`` for the TU-3 of slot ``p``)
``lo_type``    ``lo_type`` of the byte that made the record
``prov``       ``nim``, ``tim_ais``, ``uneq_ais``, ``plm_ais`` and ``erdi_en``
               of the tributary configuration read by the byte
``defect``     Section 9.2
``bip_valid``  1 when a V5 was applied since the last report, else 0
``bip_err``    Pending BIP violations (section 6), 0 when ``bip_valid`` is 0
``rei_valid``  Same as ``bip_valid``
``rei``        Pending REI count, 0 when ``rei_valid`` is 0
``pj_inc``     ``lo_inc`` of the V3 byte, in bit 0
``pj_dec``     ``lo_dec`` of the V3 byte, in bit 0
``scrub``      0
=============  ================================================================

A report clears the pending counts. The V5, J2 and K4 bytes update the
record without a report, so a defect that changes there is first reported by
the next V3 of the tributary, at most one multiframe later.

9.2 Defect vector
-----------------

The defect bits are listed in the following table. AIS, LOP, SRV and INIT
come from the marks of the V3 byte, and the others from the record.

==============  ====  =======================================================
Bit             Pos   Set when
==============  ====  =======================================================
DEF_LP_AIS      0     ``lo_ptr_state`` is PTR_AIS (AIS-V, or LOM of the path)
DEF_LP_LOP      1     ``lo_ptr_state`` is PTR_LOP
DEF_LP_UNEQ     2     Section 7.2
DEF_LP_PLM      3     Section 7.2
DEF_LP_TIM      4     Section 8.3
DEF_LP_VCAIS    5     Section 7.2
DEF_LP_RFI      6     Section 7.3
DEF_LP_RDI      7     Section 7.5
DEF_LP_RDIS     8     Section 7.5
DEF_LP_RDIC     9     Section 7.5
DEF_LP_RDIP     10    Section 7.5
DEF_LP_SRV      12    ``lo_srv_fail``
DEF_LP_INIT     13    ``ptr_state`` is PTR_INIT
==============  ====  =======================================================

The record stores ``lo_ptr_state`` and ``lo_srv_fail`` of every report, and
``lo_type`` of every V3, V5, J2, K4 or TU-3 H3 byte, for the scrub. Bits 11,
14 and 15 are 0.

9.3 Scrub records
-----------------

A scrub of a live record (section 10.3) without a pending clear sends a
record with ``scrub`` set, 6 cycles after the scrub read. It carries the
stored ``lo_type``. Its defect vector
holds the stored pointer bits and defects of the record, and SRV is set when
the stored ``lo_srv_fail`` or the last ``ho_srv_fail`` seen on a byte of the
tributary's slot is set. INIT is 0, its counts are not valid, its
justification fields are 0, and its pending counts stay for the next report.

9.4 TU-3 records
----------------

The TU-3 of slot ``p`` (a slot in mode TU3 of the low-order pointer
interpreter, one TUG-3 of an AU-4) reports on channel ``28 * p`` with
``lo_type`` set to ``TRIB_TU3``. Its H3 byte carries ``vbyte`` with
``vbyte_idx`` 2 and is taken as its report position. The H3 opportunity is a
fixed position of every frame, and the pointer interpreter marks it with the
state decided at the H2 of the same frame. The record therefore leaves once
per frame, 6 cycles after the H3 byte was at the input, whatever the pointer
state, and a TU-LOP or TU-AIS declared at an H2 reaches the correlator in the
frame in which it is declared.

The fields are those of section 9.1. AIS, LOP, SRV and INIT come from the
marks of the H3 byte as for a VT (section 9.2), ``pj_inc`` and ``pj_dec``
carry the justification of the TU-3 pointer in that frame, and
``bip_valid``, ``rei_valid`` and the counts are 0, because a TU-3 has no V5.
The path overhead defects are 0. The record is live from its first H3 and is
scrubbed like any other (sections 9.3 and 10.3), and its tributary status
word (section 12.3) shows it live.

10 Channel clears and scrub
===========================

10.1 Clears
-----------

A clear on ``hpi_all_clr_i`` or ``lpi_all_clr_i`` marks records as pending,
as listed in the following table. ``G`` is ``STS_NUM / 3``.

=============  =========================================================
Clear          Records marked
=============  =========================================================
CLR_STS3 g     The 28 tributaries of each of slots ``g``, ``g + G`` and
               ``g + 2G``, for ``g < G``
CLR_TUG3 s     The 28 tributaries of slot ``s``
CLR_VTG s, n   Tributaries ``28 * s + 4 * n`` to ``+ 3``
=============  =========================================================

Both ports can carry a clear in the same cycle, and each clear then marks
exactly its own records.

A pending record is set to its initial state by the next read of it, a real
byte or a scrub, before that byte is applied. A host read of its status or
CRC count returns the initial state while the clear is pending. A clear on the input in cycle
``c`` is applied to every byte that enters the unit from cycle ``c`` on, and
to no byte that entered earlier.
A scrub that takes a clear and whose writeback is dropped hands it to the
real byte that caused the drop, so no clear is lost. The byte table and the
trace memory are not cleared. A new tributary takes its size from its marks
at once (section 5.1), and the trace contents are not used before the next
acceptance.

10.2 Initial state
------------------

The initial state of a record is all zeros: not live, no accepted label,
extended label or trace, filters and counts at 0, no defect, pointer state
bits 0 and a CRC error count of 0.

10.3 Live records and scrub
---------------------------

A record becomes live when a V3, V5, J2 or K4 byte of it is processed, also
when a server fail keeps the byte from being applied. Only a clear, which
restores the initial state, makes it not live again. A
tributary that leaves the structure is cleared by the pointer interpreters,
so it is no longer reported. A record that was never in the structure stays
at its initial state and reports nothing.

Each lane reads one record as a scrub in a cycle in which its byte at the
read stage carries no event, at most once in 4 cycles and never while a host
record read of the lane waits. The scrub keeps the bank rule of the lane
memory. The lane memory refuses a scrub of a record whose update is in
flight, and a real byte of a record under scrub drops the scrub's writeback.
The scrub walks every record in turn, so at full line rate every record is
scrubbed well within a superframe.

11 AIS replacement and latency
==============================

11.1 AIS-V and TU-3 AIS
-----------------------

For every lane the unit drives ``lpm_dcpm_ais_trib_o[l]`` with the ``trib``
mark of the lane's byte one cycle after the word entered, and reads
``dcpm_lpm_ais_i[l]`` exactly ``BACK_LAT`` (2) cycles later. In the same
cycle it reads ``dcpm_lpm_tu3_ais_i[p]`` for the slot ``p`` of the byte. A
tributary byte of a valid word is replaced by 0xFF when either input is set.
The marks are never changed. The timing of the action after the defect (1 ms
in SDH mode, 500 us in SONET mode, and on AIS indication in SONET mode) is
that of the correlator's action table.

11.2 Timing
-----------

The timings are listed in the following table.

=====================================  ==========================================
Item                                   Value
=====================================  ==========================================
Stream word, input to output           4 cycles, for every word
AIS lookup after the byte's input      1 cycle
Trace access of a J2 byte              4 cycles after the byte is at the input
Event record after its byte            6 cycles
Records per lane port                  at most 1 per cycle
Initialization after reset             ``56 * W`` cycles (``init_busy_o``)
Host table access acknowledge          at most 4,000 cycles in the default build
                                       and 1,000 in the 48-slot build
=====================================  ==========================================

The unit never stalls the stream. The V3 bytes of every tributary of a lane
can fill every valid word for ``7 * STS_NUM`` words, and each one is read and
written back. Two processed bytes of one tributary are at least ``W`` words
apart, longer than the update pipeline.

11.3 Storage
------------

The storage of one lane is listed in the following table, with the sizes of
the default build. Every RAM sits behind ``fzo_lane_mem``, ``fzo_trace_mem``
or ``fzo_ram_1r1w``.

=====================  ============  =======  ====================================
Storage                Entries       Bits     Contents
=====================  ============  =======  ====================================
Lane memory            1,344         136      Tributary record
Configuration table    1,344         21       Tributary configuration
Byte table             1,344         14       BIP-2 sum, VC count, run flag,
                                              size
Trace memory           3 x 2,688     64       Expected trace, two message buffers
=====================  ============  =======  ====================================

RAM use is 745,920 bits per lane and 2,983,680 bits for the unit, of which
the trace memory takes 69%. The configuration and byte tables keep one entry a
word of the 128 by 64 register file (11 tiles each) and are not packed
through the write mask, because the field decode would hang on the record
address shared with the lane memory, as in the low-order pointer interpreter
(its specification, section 9).

The per-channel state held in flops is listed in the following table, with
the sizes of the default build and, in parentheses, of the 48-slot build.

=====================  ==============  ==============================================
Storage                Bits per lane   Contents
=====================  ==============  ==============================================
Pending clears         1,344 (336)     One bit per record, set by a clear and taken
                                       by the next read of the record
Slot server fail       48 (12)         Last ``ho_srv_fail`` of each slot, for the
                                       scrub
=====================  ==============  ==============================================

The pending clears are kept in flops although they exceed 1,024 bits per
lane, because one ``CLR_STS3`` marks up to 84 records of a lane in one cycle
(the 28 tributaries of each of its three slots, which all lie in the same
lane), and a RAM takes one write a cycle. A clear taken by a scrub has no bit
of its own. It travels with the scrub's update to the writeback, and a read
or host access of the same record finds it by comparing its entry with the
four update stages (section 10.1).

12 Host window
==============

12.1 Map
--------

The host window is listed in the following table. Offsets are word addresses
within the unit's space. The tributary address is ``a = 32 * p + k`` with
``k = 4 * group + member``. An access outside these ranges, a write to a
read-only location, a slot of ``STS_NUM`` or more or a ``k`` above 27
completes with ``err`` set and has no effect.

=================================  ====  ======================================
Offset                             Type  Content
=================================  ====  ======================================
0x000                              W1C   IRQ change bits (section 12.5)
0x001                              RW    IRQ mask
0x002                              RO    Bit 0: initialization busy
0x2000 + a                         RW    Tributary configuration
0x4000 + a                         RO    Tributary status
0x6000 + a                         RO    J2 CRC error count
0x10000 + 4 * a + word             RW    Expected J2, words 0 to 3
0x18000 + 4 * a + word             RO    Accepted J2, words 0 to 3
=================================  ====  ======================================

Trace word ``w`` holds trace bytes ``4w`` (bits 31:24) to ``4w + 3``
(bits 7:0). The initialization sweep writes zeros to the expected trace and
to both message buffers, so every trace word reads 0 after a reset until it
is written, and the accepted trace reads 0 until the first acceptance.

12.2 Tributary configuration
----------------------------

The fields of the configuration word are listed in the following table. The
word resets to 0x0000_0010. The AIS choices are coded as ``fzo_ais_mode_e``
and are only passed on to the correlator, which owns their meaning.

=======  ================  =====  ==========================================
Bits     Field             Reset  Meaning
=======  ================  =====  ==========================================
0        ``nim``           0      0 path termination, 1 non-intrusive monitor
1        ``tim_en``        0      TIM detection enabled
2        ``erdi_en``       0      ERDI enabled (SONET only)
3        ``j2_crc_off``    0      J2 messages are accepted without CRC check
6:4      ``exp_label``     001    Expected V5 signal label
7        reserved          0      Reads 0
15:8     ``exp_ext``       0x00   Expected extended signal label
17:16    ``tim_ais``       0      AIS-V choice on TIM
19:18    ``uneq_ais``      0      AIS-V choice on UNEQ
21:20    ``plm_ais``       0      AIS-V choice on PLM
31:22    reserved          0      Reads 0
=======  ================  =====  ==========================================

A configuration change keeps every accepted value and defect. The affected
defects are evaluated again at the next byte that evaluates them (V5 for
labels, a message end for TIM, V5 or K4 for RDI).

12.3 Tributary status
---------------------

The fields of the status word are listed in the following table. The word
reads 0 after the initialization sweep and after a channel clear.

=======  ===============  ===================================================
Bits     Field            Meaning
=======  ===============  ===================================================
2:0      ``label``        Accepted V5 signal label
3        ``label_ok``     A V5 label has been accepted
11:4     ``ext``          Accepted extended signal label
12       ``ext_ok``       An extended label has been accepted
13       ``aligned``      The extended label frame is aligned
14       ``j2_ok``        A J2 trace has been accepted
17:15    ``rdi_code``     Accepted RDI code (bit 17 is V5 bit 8 or Z7 bit 5)
18       ``live``         The record is live
19       ``uneq``         UNEQ
20       ``plm``          PLM
21       ``tim``          TIM
22       ``vcais``        VC-AIS
23       ``rfi``          RFI
24       ``rdi``          RDI
25       ``rdis``         RDIS
26       ``rdic``         RDIC
27       ``rdip``         RDIP
31:28    reserved         Reads 0
=======  ===============  ===================================================

12.4 CRC error count
--------------------

Bits 15:0 count the J2 messages of the tributary that ended with a CRC error
(section 8.1). The count wraps from 65,535 to 0. It is set to 0 by a core
reset and a channel clear. Bits 31:16 read 0.

12.5 Interrupts
---------------

Each IRQ change bit latches when the bit of any tributary listed in the
following table changes at a record writeback, a scrub's included, and clears
on a write of 1. A change in the cycle of the clear keeps the bit set.
``irq_o`` is the OR of the change bits under the mask.

=====  ===================================================
Bit    Source
=====  ===================================================
0      UNEQ
1      PLM
2      TIM
3      VC-AIS
4      RFI
5      RDI
6      RDIS, RDIC or RDIP
7      Accepted V5 label value
8      Accepted extended label value
9      Accepted trace
=====  ===================================================

12.6 Access timing
------------------

A request is taken in a cycle in which ``req`` is high and no request is
being served, and ``ack`` follows for exactly one cycle. ``req`` must stay
high through the acknowledge cycle and is ignored in it. Registers
acknowledge two cycles after the request is taken.

Configuration reads wait for a cycle in which the lane's configuration table
is not read by the datapath. Configuration writes are written in the cycle
after the request is taken. Status and CRC count reads wait for a cycle in
which the bank of the record is free and no update of the record is in
flight. An expected or accepted trace access is registered in its lane in
the cycle after the request is taken. It then waits for a cycle in which the
lane makes no trace access for a J2 byte and writes no candidate byte, reads
its row in that cycle, and ``ack`` follows three cycles later. An expected
trace write is in the RAM from the start of its ``ack`` cycle. Every table
access waits until the initialization sweep has ended, and writes
acknowledge with ``rdata`` 0. ``wstrb`` is ignored, and a write always
writes the whole word.

12.7 Requests that meet
-----------------------

The outcome where a host access and the datapath meet on one resource is
given in the following table.

==============================================  ============================================
Case                                            Outcome
==============================================  ============================================
Status or CRC count read while an update of     A read taken while the update is in flight
the same record is in flight                    waits for its writeback and returns the
                                                updated record. An update read while the
                                                request already waits may be returned or not
Status or CRC count read and a clear of the     The read returns 0 when the clear was on the
same record                                     input at least 3 cycles before the
                                                acknowledge, and the record before the clear
                                                when it came later
Configuration write in the cycle an event of    The event uses the old value, the next event
the tributary reads the table                   the new one
Expected trace write and the J2 byte of the     The J2 byte uses the new word when its trace
same tributary                                  access is in the acknowledge cycle of the
                                                write or later, and the old word otherwise
Accepted trace read and the acceptance of a     The read returns the trace accepted before
new trace in the same cycle                     the swap
IRQ change in the cycle of its clear            The bit stays set
==============================================  ============================================

13 Reset and build options
==========================

A core reset clears the IRQ registers, the pending clears and the per-slot
state, and starts the sweeps of the records, the configuration table, the
byte table and the trace memory, which end after ``56 * W`` cycles (2,688
in the default build, 672 in the 48-slot build). While ``init_busy_o`` is
set, no byte is processed, scrubbed or reported, and table accesses wait.
The stream word and the AIS replacement run during the sweep. Words inside
the unit when the reset is asserted leave with ``valid`` clear.

With ``LO_EN = 0`` the top level leaves the unit out. The stream then passes
unchanged, no low-order record or AIS lookup is made and every access to the
unit's window completes with ``err``.

14 Verification
===============

The bring-up bench (``dv/unit/lpm/smoke``) drives the unit with every slot
carrying seven groups of VT1.5, or of VT1.5 and VT2 at random, and builds
each VC from its own tributary sources: the V5 BIP-2 of the bytes it sent,
with errored values in about 30% of the VCs, REI, RFI, labels, RDI, 16-byte
J2 messages with a CRC-7 of its own, and K4 with the extended label frame and
ERDI codes. A model written from this specification predicts every report
(cycle, tributary, defects other than TIM, counts and provisioning), and the
bench checks every stream word 4 cycles after its input, every byte replaced
by AIS, every scrub record and, at the end, the status of every tributary. It
answers the AIS lookup as the correlator would, 2 cycles after each request.
The bound checker ``fzo_rx_lpm_chk`` is bound in the bench and holds the
window handshake, stream, lookup, record format, persistence and trace swap
assertions. It also checks that a trace request holds its command until the
acknowledge, and that no J2 byte reads the row of a candidate store still
waiting to be written.

The bench tests are listed in the following table with their results.

==========================  =========  =============================================  ======
Test                        Build      Scenario                                       Result
==========================  =========  =============================================  ======
``lpm_smoke_basic``         48 slots   24 frames, 81% valid, SONET                    pass
``lpm_smoke_sdh_full``      48 slots   24 frames, every cycle valid, SDH              pass
``lpm_smoke_mixed``         48 slots   VT1.5 and VT2 groups, SDH                      pass
``lpm_smoke_dense_host``    48 slots   Every V5 in one column, host reads running     pass
``lpm_smoke_dense_full``    48 slots   The same with every cycle valid                pass
``lpm_smoke_ais``           48 slots   AIS-V of every 13th tributary, TU-3 AIS of     pass
                                       slot 3
``lpm_smoke_ptr``           48 slots   LOP with server fail on every 17th tributary   pass
                                       for 8 frames
``lpm_smoke_clear``         48 slots   CLR_VTG and CLR_STS3 in mid-frame              pass
``lpm_smoke_reset``         48 slots   Core reset in mid-traffic, access in the       pass
                                       first cycle after each reset
``lpm_smoke_trace``         48 slots   206 frames: J2 acceptance, TIM, accepted       pass
                                       trace and CRC counts of every tributary
``lpm_smoke_ext``           48 slots   96 frames: extended label frame alignment      pass
``lpm_smoke_sts192``        192 slots  10 frames, dense V5, host reads                pass
``lpm_smoke_sts192_full``   192 slots  The same with every cycle valid                pass
==========================  =========  =============================================  ======

The longest host wait measured with every V5 in one column is listed in the
following table.

==============  ===================  ==============
Build           Valid cycles         Longest wait
==============  ===================  ==============
48 slots        81%                  34 cycles
48 slots        100%                 340 cycles
192 slots       81%                  30 cycles
192 slots       100%                 1,345 cycles
==============  ===================  ==============

The unit bench with its own model (``dv/unit/lpm``) is written from this
specification, and its tests are listed in the verification plan. The tests
of the tributary size, the pointer jump, the channel clear and the TU-3
records are given in the following table with their run times on one core.
The tests that use the bench's own model, ``lpm_ext_sdh`` included, and the
bring-up tests, 36 in all, pass with this specification.

==========================  =========  =============================================  ======  =========
Test                        Build      Scenario                                       Result  Run time
==========================  =========  =============================================  ======  =========
``lpm_first_jump_sdh``      48 slots   New pointers and a new label on three          pass    12 s
                                       tributaries in one multiframe, BIP-2 errors
                                       in 30% of the VCs. The first V5 after the
                                       jump counts toward the label and is not
                                       BIP-checked
``lpm_first_struct_sonet``  48 slots   Group 1 of slot 0 changed from VT1.5 to VT2    pass    8 s
                                       with ``CLR_VTG``, the other groups of the
                                       slot moved, a new label on three tributaries
``lpm_clear``               48 slots   Status of a cleared tributary read before      pass    5 s
                                       the clear is applied reads 0
``lpm_clear_both``          48 slots   ``CLR_VTG`` of slot 0 group 1 and              pass    3 s
                                       ``CLR_STS3`` of group 4 (slots 4, 20, 36,
                                       all in the lane of slot 0) in one cycle.
                                       The other groups of slot 0 keep their
                                       records
``lpm_first_v5_sonet``      48 slots   Tributaries whose V5 lies between V1 and V2    pass    7 s
                                       from the first frame after the reset, and
                                       group 1 of slot 0 turned into VT2 with its
                                       V5 there, every V5 with REI set. The first
                                       record of each carries the REI of that
                                       first V5
``lpm_first_v5_sdh``        48 slots   The same in SDH mode, every cycle valid        pass    5 s
``lpm_tu3_ptr_sonet``       48 slots   Two TU-3s among the VT slots: AIS, LOP,        pass    9 s
                                       justifications, server fail, ``PTR_INIT`` and
                                       TU-3 AIS, one record per frame at each H3
``lpm_tu3_ptr_sdh``         48 slots   The same in SDH mode                           pass    11 s
==========================  =========  =============================================  ======  =========

The acceptance of an extended label is reached by ``lpm_ext_sdh`` of the unit
bench and not by the bring-up bench.

The proofs ``lpm_record`` and ``lpm_lane`` of ``make formal`` cover the
record update of every read (order, scrub, clear, the label, RDI and RFI
filters and the counts) and the channel clear of one record, the clear that
a scrub hands to a real read included (verification plan, sections 7.3 and
7.4). The checker ``fzo_rx_lpm_chk`` asserts the same properties for every
record of every lane.
