=========================================
Section and line monitor (fzo_rx_soh)
=========================================

1 Function
==========

The section and line monitor terminates the regenerator section and multiplex
section overhead of the received STS-192/STM-64 (or STS-48/STM-16) frame. It
takes the aligned, descrambled stream from the framer, checks B1 and B2, decodes
the M0/M1 remote error indication, accepts J0 and detects TIM, accepts K1/K2
and S1, detects AIS-L, RDI-L and failure of protocol, and drops the DCC and
order-wire bytes. Once per frame it sends one regenerator section record and
one multiplex section record to the defect correlator.

The stream passes through unchanged, with all marks, exactly 4 cycles later.
The unit adds no marks of its own and never stalls the stream. Its per-channel
state is the B2 parity of 192 STS-1s, held in flops per lane, so it has no
memory to sweep after reset.

The processes follow the regenerator section and multiplex section rows of
"SDH & SONET - commonalities and differences". The SONET or SDH rules are
selected by ``cfg_glob_i.sdh``, read in the cycle in which each rule is applied.

2 Ports
=======

The ports are listed in the following table. Every port is synchronous to
``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - logic
     - Core clock
   * - ``rst_n``
     - in
     - logic
     - Active-low asynchronous core reset, deasserted synchronously
   * - ``cfg_glob_i``
     - in
     - ``fzo_cfg_glob_t``
     - ``sdh`` selects the standard, ``dcc_en`` enables the drop ports
   * - ``tick_i``
     - in
     - ``fzo_tick_t``
     - Only ``sys_frame`` is used (section 9.3)
   * - ``frm_soh_word_i``
     - in
     - ``fzo_rx_word_t``
     - Aligned, descrambled stream word from the framer
   * - ``frm_soh_sts_i``
     - in
     - ``fzo_frm_sts_t``
     - Framer status and B1 parity of the previous frame
   * - ``tx_soh_aps_i``
     - in
     - ``fzo_aps_t``
     - K1 and K2 as transmitted, one ``valid`` pulse per frame (section 6.3)
   * - ``soh_hpi_word_o``
     - out
     - ``fzo_rx_word_t``
     - The input word, delayed by 4 cycles
   * - ``soh_dcpm_event_o``
     - out
     - ``fzo_event_t``
     - Section and line event records (section 9)
   * - ``soh_aps_o``
     - out
     - ``fzo_aps_t``
     - Accepted K1/K2 and FOP (section 6.4)
   * - ``soh_dcc_drop_o``
     - out
     - ``fzo_oh_byte_t``
     - Dropped DCC bytes (section 8)
   * - ``soh_ow_drop_o``
     - out
     - ``fzo_oh_byte_t``
     - Dropped order-wire bytes (section 8)
   * - ``win_req_i``
     - in
     - ``fzo_win_req_t``
     - Host window request
   * - ``win_rsp_o``
     - out
     - ``fzo_win_rsp_t``
     - Host window response
   * - ``init_busy_o``
     - out
     - logic
     - Always 0, because every table is held in reset flops
   * - ``irq_o``
     - out
     - logic
     - Interrupt, OR of the unmasked change bits

The only parameter is ``STS_NUM`` (48 or 192), written N below.

3 Byte positions
================

3.1 Slots and words
-------------------

A byte is named by its row (0 to 8), its STS-1 column (0 to 89) and its slot
``p`` (0 to N-1). Byte ``b`` of a word with ``word_idx`` = ``w`` is slot
``4w+b``, and byte 0 is ``data[31:24]``. Slot ``p`` belongs to STS-3 group
``p mod (N/3)`` as member ``p div (N/3)``, so it carries STS-1 number
``3*(p mod (N/3)) + (p div (N/3)) + 1``. Slot 0 is STS-1 #1, the first STS-1
of an STS-N and the first STM-1 of an STM-N.

3.2 Overhead bytes used
-----------------------

The bytes that the unit reads are listed in the following table. Every byte is
taken only from a word with ``valid`` set. Columns are STS-1 columns.

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 22 48

   * - Byte
     - Row
     - Col
     - Slot
     - Use
   * - J0
     - 0
     - 2
     - 0
     - Section trace (section 5)
   * - B1
     - 1
     - 0
     - 0
     - Section BIP-8 (section 4.1)
   * - E1, F1
     - 1
     - 1, 2
     - 0
     - Order-wire drop
   * - D1 to D3
     - 2
     - 0 to 2
     - 0
     - Section DCC drop
   * - B2
     - 4
     - 0
     - every slot
     - Line BIP-8 of that STS-1 (section 4.2)
   * - K1, K2
     - 4
     - 1, 2
     - 0
     - APS, AIS-L, RDI-L (section 6)
   * - D4 to D12
     - 5 to 7
     - 0 to 2
     - 0
     - Line DCC drop
   * - S1
     - 8
     - 0
     - 0
     - Synchronization status (section 7)
   * - M0
     - 8
     - 1
     - 2N/3 + 1 (129 or 33)
     - REI-L high byte, M0/M1 option only (section 4.3)
   * - M1
     - 8
     - 1
     - 2N/3 + 2 (130 or 34)
     - REI-L (section 4.3)
   * - E2
     - 8
     - 2
     - 0
     - Order-wire drop

M1 and M0 sit in the Z2 column of the third STS-1 member block. M1 is the byte
G.707 places at S(9, 6, 3) and M0 the byte at S(9, 6, 2) (ITU-T G.707,
"Network node interface for the synchronous digital hierarchy", clause 9.2.2,
multiplex section overhead). In the block's numbering, S(9, 6, c) is the
second transport overhead column (the Z2 column) of STS-3 group c-1, member
2, so M1 is slot 130 and M0 slot 129 of that column in the 192-slot build.
A second published description of the STM-N section overhead gives the same
two positions and the same 0 to 1536 range for the M0/M1 count. SONET and SDH
share these physical byte positions, because an OC-192 and an STM-64 frame
must interwork byte for byte. The GR-253-CORE text itself could not be read
for this check, so the SONET side rests on that interworking requirement.

3.3 In-frame qualifier
----------------------

Every process in sections 4 to 7 uses a byte only when ``frm_soh_sts_i.in_frame``
is 1 in the cycle in which the byte's word is on ``frm_soh_word_i``. A byte
taken while out of frame is skipped: persistence counts neither advance nor
restart, and no parity is compared. The drop ports of section 8 do not use
this qualifier.

4 Parity and remote error
=========================

4.1 B1
------

The framer presents the BIP-8 of the previous frame, as received before
descrambling, on ``b1_calc`` with ``b1_valid``. The unit compares it with the
B1 byte of the current frame. The number of B1 violations is the number of
bits in which ``b1_calc`` and B1 differ (0 to 8). A comparison is made only
when ``b1_valid`` and ``in_frame`` are both 1 in the cycle of the B1 word.

SONET counts BIP violations on the section. For SDH, G.829 leaves the
regenerator section errored block "under study", so this unit counts a frame
with at least one B1 violation as one errored block in both modes. Both counts
are kept (registers B1_VIOL and B1_EB) and the record carries the violation
count.

4.2 B2
------

The B2 of slot ``p`` in frame ``n+1`` is the even BIP-8 over every byte of slot
``p`` of frame ``n`` after descrambling, except rows 0 to 2 of columns 0 to 2.
The parity of frame ``n`` therefore covers row 0, column 3 of frame ``n`` to
row 8, column 89 of frame ``n``, including the B2 bytes themselves.

Each lane keeps two 8-bit registers per word index (``STS_NUM/4`` entries):
the running parity and the finished parity of the previous frame. At row 0,
column 0 of a slot, the running parity is copied to the finished parity and
cleared. At every other byte of the slot outside rows 0 to 2 of columns 0 to 2,
the byte is XORed into the running parity. At row 4, column 0, the number of
bits in which the B2 byte differs from the finished parity is the slot's B2
violation count (0 to 8).

A comparison is made only when the unit has been in frame continuously since
the row 0, column 0 word 0 of the previous frame. The condition is tracked by
two flags that are cleared in any cycle with ``in_frame`` = 0. At each row 0,
column 0, word 0, the flag READY takes the value of the flag CLEAN and CLEAN
is set. The comparisons of row 4, column 0 are made while READY is set. After
reset or after an OOF, the first comparison is made in the second frame after
``in_frame`` returns.

The violations of all N slots are added to the line B2 violation count (0 to
192 times 8). A frame whose row 4, column 0 words show at least one violation
is one B2 errored block. The errored block is counted at the last word of that
column (``word_idx`` = N/4 - 1).

4.3 M0/M1 remote error indication
---------------------------------

The REI-L count of a frame is decoded from M1, or from M0 and M1, as listed in
the following table. The M0/M1 option is selected by CFG.M0M1_EN and applies to
the N = 192 build only. The smaller builds always use the M1-only coding, and
the 12-slot build takes the STS-12 and STM-4 range of 0 to 96. Neither
standard has a 24-slot rate, so the 24-slot build takes the 0 to 255 range of
the 48-slot build as a rule of this block only. The
SONET STS-192 coding of GR-253-CORE and the SDH STM-64 M1-only coding of G.707
are the same, so the table does not depend on ``cfg_glob_i.sdh``.

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Coding
     - Received value
     - REI-L count
   * - M1 only (N = 24, 48, 192)
     - M1 = 0 to 255
     - M1 (the far end saturates at 255)
   * - M1 only (N = 12)
     - M1 = 0 to 96
     - M1
   * - M1 only (N = 12)
     - M1 = 97 to 255
     - 0
   * - M0/M1 (N = 192, M0M1_EN = 1)
     - ``V = M0*256 + M1`` = 0 to 1536
     - ``V``
   * - M0/M1 (N = 192, M0M1_EN = 1)
     - ``V`` = 1537 to 65535
     - 0

The REI-L count is added to the far-end violation count (REI_VIOL), and a
frame with a non-zero count is one far-end errored block (REI_EB). A decode is
made once per frame at the word that holds M1, when ``in_frame`` is 1.

5 Section trace J0
==================

5.1 Formats
-----------

J0 is read from slot 0 only. The format is selected by CFG.J0_MODE, as listed
in the following table. A trace is accepted when the same message is received
complete and valid in 3 consecutive message periods (the TTI acceptance rule of
ITU-T G.806, "Characteristics of transport equipment - Description methodology
and generic functionality", clause on trail trace identifier processing). The
1-byte format uses the same persistence of 3 frames.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - J0_MODE
     - Format
     - Message framing
   * - 0
     - 1 byte
     - Every J0 byte is one message.
   * - 1
     - 16 bytes
     - A byte with bit 7 set starts a message at index 0. The next 15 bytes,
       each with bit 7 clear, fill indexes 1 to 15. The message is valid when
       it started with such a byte, has 16 bytes and its CRC-7 matches.
   * - 2
     - 64 bytes
     - A message ends with CR (0Dh) at index 62 and LF (0Ah) at index 63. The
       byte after an LF that follows a CR starts index 0. The message is
       valid when its index 0 followed a CR/LF and its CR/LF fell at indexes
       62 and 63.
   * - 3
     - reserved
     - Treated as 1 byte.

In 16-byte mode a byte with bit 7 set at any index other than 0 restarts the
message at index 0, discards the partial one and clears the count of section
5.3. A byte with bit 7 clear at index 0 (after
index 15) marks the message that it starts as not valid. In 64-byte mode a
CR/LF at indexes other than 62, 63 ends the message as not valid and restarts
at index 0 with the next byte. A message that reaches index 63 without CR/LF
is not valid and the next byte is index 0 of a message that is not valid
either.

5.2 CRC-7
---------

The CRC-7 of the 16-byte format uses the generator x^7 + x^3 + 1 (ITU-T G.707,
Annex B). The 128 message bits are taken from index 0 to 15, bit 7 of each byte
first, with bits 6 to 0 of byte 0 set to zero. The CRC is the remainder of the
message polynomial times x^7 divided by the generator. Bits 6 to 0 of byte 0
carry it, the coefficient of x^6 in bit 6. A register ``c`` of 7 bits starting
at zero computes it by taking, for each message bit ``m``, the feedback
``f = c[6] xor m`` and the new value ``{c[5:0], 0} xor (f ? 09h : 00h)``.
Every complete message with a CRC mismatch that started correctly increments
J0_CRC_ERR.

5.3 Acceptance
--------------

The unit keeps the last received message and a count of identical
consecutive valid messages. When a message ends, the count becomes 1 if the
message is valid but differs from the previous one in any byte, increases by
1 (saturating at 3) if it is valid and identical, and becomes 0 if it is not
valid. When the count reaches 3, the message is copied to the accepted trace
and STATUS.J0_VALID is set. The 1-byte format compares one byte. A write to
CFG that changes J0_MODE clears the count and restarts the message framing at
the next J0 byte. A J0 byte that reaches the unit in the cycle after such a
write is discarded. The accepted trace and J0_VALID are kept.

The accepted trace is readable at 1140h to 117Fh (section 10). In 1-byte mode
only entry 0 is written. In 16-byte mode entry 0 holds the byte with bit 7 set.

5.4 TIM
-------

TIM is a defect of the SDH regenerator section. It is evaluated at every
record start (section 9) as

``TIM = cfg_glob_i.sdh and CFG.TIM_EN and J0_VALID and MISMATCH``

where MISMATCH is set when any of the first L entries of the accepted trace
differs from the same entry of the expected trace, with L = 1, 16 or 64 for
J0_MODE 1-byte, 16-byte or 64-byte. MISMATCH is registered, so a write to the
expected trace is seen by a record start two or more cycles later. TIM is
therefore declared or cleared at the record start of the frame in which the
trace is accepted, or of the first frame after the expected trace or CFG
changes. The SONET table marks no TIM for J0, so TIM stays 0 in SONET mode.

CFG.TIM_AIS requests AIS as the consequent action of TIM. The unit does not act
on it but reports it in every regenerator section record (defect bit
``DEF_RS_TIM_AIS``), and the correlator inserts AIS when both TIM and this bit
are set.

6 K1/K2, AIS-L and RDI-L
========================

6.1 Acceptance
--------------

K1 and K2 are processed together at the K2 byte of each frame, using the K1
byte of the same frame. A K2 byte received while out of frame skips the frame
(section 3.3). If only the K1 byte was out of frame, the last K1 byte taken
in frame is used in its place. Each byte has its own count of identical consecutive frames
(1 to 3). A byte value is accepted when its count reaches 3, that is when the
same value has been received in 3 consecutive frames (ITU-T G.783,
"Characteristics of synchronous digital hierarchy (SDH) equipment functional
blocks", MSP process, and GR-253-CORE, "SONET Transport Systems: Common
Generic Criteria", APS section). K1 and K2 are accepted independently. Both
accepted values reset to 00h.

6.2 AIS-L and RDI-L
-------------------

AIS-L and RDI-L are taken from K2 bits 6 to 8 (``K2[2:0]``, bit 1 being the
MSB) of every frame, not from the accepted K2. The patterns and persistence
counts are listed in the following table. A defect is declared when the
pattern is present in the stated number of consecutive frames and cleared when
it is absent in the stated number of consecutive frames.

.. list-table::
   :header-rows: 1
   :widths: 14 12 18 18 38

   * - Defect
     - Pattern
     - SONET declare / clear
     - SDH declare / clear
     - Reference
   * - AIS-L (MS-AIS)
     - 111
     - 5 / 5
     - 3 / 3
     - GR-253-CORE line AIS criteria, G.783 dAIS of the MS
   * - RDI-L (MS-RDI)
     - 110
     - 5 / 5
     - 5 / 5
     - GR-253-CORE line RDI criteria, G.783 dRDI of the MS

Each defect has one count. While the defect is clear, the count increases in
every frame with the pattern and returns to 0 in every frame without it. When
the count reaches the declare number the defect is set and the count returns to
0. While the defect is set, the count increases in every frame without the
pattern and returns to 0 in every frame with it, and the defect clears when it
reaches the clear number. Exactly persistence - 1 frames change nothing. The
number is read from ``cfg_glob_i.sdh`` in the frame in which it is compared,
with "reaches" meaning greater than or equal.

6.3 Failure of protocol
-----------------------

FOP is evaluated at every K2 byte from the conditions in the following table.
CFG.APS_RING selects the ring rules. The invalid-code conditions use the
accepted values, so they need 3 frames of persistence, as in GR-253-CORE's
APS byte failure criteria.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Condition
     - Mode
     - Rule
   * - Inconsistent K1
     - both
     - A frame is consistent when the K1 count of section 6.1 is 3 (the last
       3 K1 bytes are identical). The number of frames since the last
       consistent frame is counted, saturating at 12. The condition holds
       while this number is 12, that is when no 3 consecutive identical K1
       bytes were seen in the last 12 frames (GR-253-CORE APS byte failure,
       ITU-T G.783 dFOP).
   * - Invalid K1 code
     - linear
     - Accepted K1 bits 1 to 4 are one of the unused codes 0011, 0101,
       0111 or 1001 (GR-253-CORE linear APS K1 request codes).
   * - Mode mismatch
     - linear
     - Accepted K2 bit 5 differs from CFG.APS_1N (0 for 1+1, 1 for 1:n)
       (ITU-T G.783 dFOP, GR-253-CORE mode mismatch). Checked only once an
       accepted K2 exists (K2 count has reached 3 since reset).
   * - Invalid K2 status
     - ring
     - Accepted K2 bits 6 to 8 are 100 or 101, which are reserved in ITU-T
       G.841, "Types and characteristics of SDH network protection
       architectures", MS shared protection ring APS protocol.
   * - Channel mismatch
     - linear
     - The bridged channel in the accepted K2 differs from the request
       channel of the transmitted K1 for 400 frames, in bidirectional
       operation only (described below).

FOP is the OR of the conditions of the selected mode. STATUS shows each
condition.

The channel mismatch condition compares the received and transmitted bytes of
bidirectional linear APS. The unit keeps bits 5 to 8 of the last transmitted K1
(``tx_soh_aps_i.k1[3:0]``, the request channel) and bits 6 to 8 of the last
transmitted K2, both loaded at each ``tx_soh_aps_i.valid``. At every K2 byte
taken in frame, a mismatch count increases by one (saturating at 400) when all
of the following hold, and returns to 0 otherwise:

- CFG.APS_RING is 0,
- the last transmitted K2 bits 6 to 8 are 101 (provisioned bidirectional),
- an accepted K2 exists,
- the accepted K2 bits 1 to 4 (``K2[7:4]``, the bridged channel) differ from
  the transmitted request channel.

The condition holds while the count is 400, that is after a mismatch in 400
consecutive frames (50 ms, the channel mismatch time of ITU-T G.783 dFOP and
GR-253-CORE). Because the transmitted K2 bits 6 to 8 read 110 while RDI-L is
sent and 111 under line AIS, the count restarts in those frames. With the
transmit stage idle (no ``valid`` pulse since reset) both held values are zero
and the check never runs.

6.4 APS port
------------

``soh_aps_o.k1``, ``k2`` and ``fop`` always show the accepted K1, accepted K2
and FOP. ``valid`` is a one-cycle pulse in the cycle in which at least one of
the three changes. All of them change together, 3 cycles after the cycle in
which the K2 word was on ``frm_soh_word_i``. AIS-L and RDI-L change in the same
cycle.

7 Synchronization status S1
===========================

S1 is accepted when the same byte is received in 8 consecutive frames
(GR-253-CORE synchronization status messages), in both modes. The count rules
are those of section 6.1 with 8 in place of 3. The accepted byte and its
decoded quality level are shown in register SYNC. The quality level code QL is
decoded from bits 5 to 8 (``S1[3:0]``) as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 10 37 37

   * - ``S1[3:0]``
     - QL
     - SDH (G.707 S1 coding)
     - SONET (GR-253-CORE coding)
   * - 0000
     - 0 / 0
     - Quality unknown (QL 0)
     - STU, traceable unknown (QL 0)
   * - 0001
     - 15 / 1
     - Reserved (QL 15)
     - PRS (QL 1)
   * - 0010
     - 1 / 15
     - PRC (QL 1)
     - Reserved (QL 15)
   * - 0100
     - 2 / 7
     - SSU-A (QL 2)
     - TNC (QL 7)
   * - 0111
     - 15 / 6
     - Reserved (QL 15)
     - ST2 (QL 6)
   * - 1000
     - 3 / 15
     - SSU-B (QL 3)
     - Reserved (QL 15)
   * - 1010
     - 15 / 9
     - Reserved (QL 15)
     - ST3 (QL 9)
   * - 1011
     - 4 / 15
     - SEC (QL 4)
     - Reserved (QL 15)
   * - 1100
     - 15 / 10
     - Reserved (QL 15)
     - SMC (QL 10)
   * - 1101
     - 15 / 8
     - Reserved (QL 15)
     - ST3E (QL 8)
   * - 1110
     - 15 / 11
     - Reserved (QL 15)
     - RES, reserved for network synchronization (QL 11)
   * - 1111
     - 5 / 5
     - DNU (QL 5)
     - DUS (QL 5)
   * - others
     - 15 / 15
     - Reserved (QL 15)
     - Reserved (QL 15)

QL is decoded from the accepted byte with the standard selected in the cycle of
the register read.

8 DCC and order-wire drop
=========================

The DCC and order-wire bytes of slot 0 leave on their own ports, one byte per
strobe, in the order in which they arrive in the frame. The indexes are listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 20 20 38

   * - Port
     - Byte
     - Position (row, col)
     - ``index``
   * - ``soh_dcc_drop_o``
     - D1, D2, D3
     - (2, 0), (2, 1), (2, 2)
     - 0, 1, 2
   * - ``soh_dcc_drop_o``
     - D4 to D12
     - (5..7, 0..2)
     - ``3 + 3*(row-5) + col``, 3 to 11
   * - ``soh_ow_drop_o``
     - E1, F1
     - (1, 1), (1, 2)
     - 0, 1
   * - ``soh_ow_drop_o``
     - E2
     - (8, 2)
     - 2

``strobe`` is set for exactly one cycle, 2 cycles after the cycle in which the
word that holds the byte was on ``frm_soh_word_i``. ``index`` and ``data`` are
valid with ``strobe`` and hold their value until the next strobe. The ports
drop every such byte whenever ``cfg_glob_i.dcc_en`` is 1, in or out of frame,
and never strobe while it is 0. A frame therefore gives 12 DCC strobes (D1,
D2, D3, then D4 to D12) and 3 order-wire strobes (E1, F1, then E2).

9 Event records
===============

9.1 Content
-----------

The unit sends two records per frame on ``soh_dcpm_event_o``, a regenerator
section record and, in the next cycle, a multiplex section record. Their fields
are listed in the following table. Fields not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Field
     - RS record
     - MS record
   * - ``layer``
     - ``LAYER_RS``
     - ``LAYER_MS``
   * - ``chan``
     - 0
     - 0
   * - ``defect``
     - ``DEF_RS_LOS``, ``DEF_RS_OOF``, ``DEF_RS_LOF`` from
       ``frm_soh_sts_i`` of the start cycle, ``DEF_RS_TIM`` (section 5.4),
       ``DEF_RS_TIM_AIS`` (bit 4) = CFG.TIM_AIS
     - ``DEF_MS_AIS``, ``DEF_MS_RDI``, ``DEF_MS_FOP``, the states in the
       start cycle
   * - ``bip_valid``
     - At least one B1 comparison since the previous record
     - At least one B2 comparison since the previous record
   * - ``bip_err``
     - B1 violations since the previous record
     - B2 violations of all slots since the previous record
   * - ``rei_valid``
     - 0
     - At least one M0/M1 decode since the previous record
   * - ``rei``
     - 0
     - REI-L count since the previous record

The counts in the records saturate at 8191. A count that arrives in the start
cycle itself goes to the next record, so no violation is lost or reported
twice.

9.2 Timing
----------

A record pair starts in the cycle after the trigger word, the word of row 8,
column 2, ``word_idx`` ``STS_NUM/4 - 1`` with ``valid`` set, was on
``frm_soh_word_i``. The REI-L of M1 enters the counts in the third cycle after
its word was on the input, and the trigger word follows M1 by at least three
words (exactly three in the 12-slot build), so every byte of the frame that
the records describe has been counted. If the trigger word was on the input in
cycle T, the RS record is valid in cycle T+2 and the MS record in cycle T+3. The
defects carried are the states after the frame's own K2 (declared or cleared
in that frame) and ``frm_soh_sts_i`` of cycle T. The trigger is used in and out
of frame.

9.3 Records without a stream
----------------------------

When no trigger word arrives, for example under LOS, records are still sent on
the system frame timing. The unit counts ``tick_i.sys_frame`` pulses since the
last trigger, saturating at 3, and clears the count at each trigger. A pulse
that brings the count to 3 or finds it at 3 starts a record pair, with the
pulse's cycle taking the place of T. Such records normally carry
``bip_valid`` = 0 and ``rei_valid`` = 0. A trigger and a pulse in the same
cycle start one pair. A start in the cycle after a start is ignored, and its
counts go to the next record.

10 Registers and tables
=======================

10.1 Map
--------

The unit's window is selected by PADDR[23:20] = 2. The registers and tables
are listed in the following table as word offsets within the window. Any other
offset answers with ``err`` set and has no effect. Writes to read-only
registers and tables are ignored without error. Byte strobes are ignored, so
every write writes the whole word.

.. list-table::
   :header-rows: 1
   :widths: 14 16 12 58

   * - Offset
     - Name
     - Access
     - Description
   * - 000h
     - CFG
     - RW
     - Configuration (section 10.2)
   * - 001h
     - STATUS
     - RO
     - Defects and acceptance (section 10.3)
   * - 002h
     - APS
     - RO
     - Accepted K1 in bits 7:0, accepted K2 in bits 15:8, FOP in bit 16
   * - 003h
     - SYNC
     - RO
     - Accepted S1 in bits 7:0, QL in bits 11:8 (section 7), S1_VALID in
       bit 12
   * - 004h
     - IRQ_CHANGE
     - W1C
     - Change bits (section 10.4)
   * - 005h
     - IRQ_MASK
     - RW
     - Interrupt enables in the IRQ_CHANGE layout
   * - 010h
     - B1_VIOL
     - RO, WC
     - B1 violations
   * - 011h
     - B1_EB
     - RO, WC
     - Frames with at least one B1 violation
   * - 012h
     - B2_VIOL
     - RO, WC
     - B2 violations of all slots
   * - 013h
     - B2_EB
     - RO, WC
     - Frames with at least one B2 violation
   * - 014h
     - REI_VIOL
     - RO, WC
     - Sum of decoded REI-L counts
   * - 015h
     - REI_EB
     - RO, WC
     - Frames with a non-zero REI-L count
   * - 016h
     - J0_CRC_ERR
     - RO, WC
     - 16-byte J0 messages with a CRC-7 mismatch
   * - 1000h + ``p``
     - B2_SLOT
     - RO, WC
     - B2 violations of slot ``p``, ``p`` = 0 to N-1, 16 bits, saturating at
       FFFFh
   * - 1100h + ``i``
     - J0_EXP
     - RW
     - Expected trace byte ``i`` (0 to 63) in bits 7:0
   * - 1140h + ``i``
     - J0_ACC
     - RO
     - Accepted trace byte ``i`` (0 to 63) in bits 7:0

The line counters (010h to 016h) are 32 bits and wrap. A register marked WC is
cleared by any write. If the clear meets an increment in the same cycle, the
counter takes the value of the increment. Every register and table resets to
zero.

10.2 CFG
--------

The CFG fields are listed in the following table. Bits not listed read zero.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Description
   * - 1:0
     - J0_MODE
     - 0 1-byte, 1 16-byte with CRC-7, 2 64-byte CR/LF, 3 as 0
   * - 2
     - M0M1_EN
     - M0/M1 REI-L coding (N = 192 only)
   * - 3
     - TIM_EN
     - Enables TIM detection
   * - 4
     - TIM_AIS
     - AIS requested as consequent action of TIM
   * - 5
     - APS_RING
     - 0 linear APS rules, 1 ring APS rules
   * - 6
     - APS_1N
     - Provisioned linear architecture, 0 for 1+1, 1 for 1:n

10.3 STATUS
-----------

The STATUS fields are listed in the following table. Bits not listed read zero.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Description
   * - 0
     - AIS_L
     - AIS-L defect
   * - 1
     - RDI_L
     - RDI-L defect
   * - 2
     - TIM
     - TIM defect, as sent in the last RS record
   * - 3
     - FOP
     - Failure of protocol
   * - 4
     - J0_VALID
     - A trace has been accepted since reset
   * - 5
     - FOP_INCONS
     - Inconsistent K1 condition
   * - 6
     - FOP_CODE
     - Invalid K1 code (linear) or invalid K2 status (ring) condition
   * - 7
     - FOP_MODE
     - Mode mismatch condition (linear)
   * - 15:8
     - J0_BYTE
     - Entry 0 of the accepted trace
   * - 16
     - FOP_CHAN
     - Channel mismatch condition (bidirectional linear)

10.4 Interrupts
---------------

The IRQ_CHANGE bits are listed in the following table. A bit latches on any
change of its source, in the cycle after the source changes, and a write of one
clears it. A change in the same cycle as the clear wins. ``irq_o`` is the OR of
the change bits that are set in IRQ_MASK.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Source
   * - 0
     - AIS_L
   * - 1
     - RDI_L
   * - 2
     - TIM
   * - 3
     - FOP
   * - 4
     - Accepted K1 or K2 changed
   * - 5
     - Accepted S1 changed
   * - 6
     - A J0 message was accepted (the count of section 5.3 reached 3)

10.5 Access timing
------------------

The unit answers every request with ``ack`` in the cycle after it first sees
``req``, so the ack delay is exactly one cycle. ``rdata`` is valid with ``ack``
and shows the value of the cycle in which ``req`` was first seen. A write takes
effect in the cycle of ``ack``. After ``ack`` the unit takes no new request
for one cycle. While ``rst_n`` is low no request is acknowledged.

A B2_SLOT clear by the host and a violation count of the same slot in the same
cycle leave the counter at the violation count. A write to J0_EXP is used by
the TIM evaluation of the next record start at least two cycles later.

11 Latency and reset
====================

The latencies are listed in the following table, in cycles after the input
cycle of the word concerned.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Output
     - Cycles
   * - ``soh_hpi_word_o``
     - 4, every field
   * - ``soh_dcc_drop_o``, ``soh_ow_drop_o``
     - 2
   * - ``soh_aps_o``, AIS-L, RDI-L, FOP (after the K2 word)
     - 3
   * - RS and MS records (after the trigger word)
     - 2 and 3

A core reset clears every state, count, configuration and table. The output
word is all zero and no record, strobe or APS pulse is sent while ``rst_n`` is
low. The first input word after reset leaves 4 cycles later, and the processes
start with their counts at zero, so a defect needs its full persistence after
reset.

12 Verification
===============

The unit testbench (``dv/unit/soh``) drives the descrambled stream from its
own frame builder, with about 19% idle cycles in full frames. Tests of long
persistence send only columns 0 to 2 of each row, which keeps every overhead
byte and gives a B2 parity over those columns alone. A reference model written
from this specification predicts every record with its cycle, every APS pulse,
every drop strobe, the delayed stream word and, at checkpoints, every register
and table entry. The bound checker ``fzo_rx_soh_chk`` adds the window, record,
stream-delay and APS assertions. The tests are listed in the following table.
All run in the 48-slot build and, where marked, in the other builds.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Test
     - Builds
     - Covers
   * - ``soh_basic``
     - 48, 192
     - Error-free frames, record timing, drop ports, register readback
   * - ``soh_bip``
     - 48, 192
     - B1 and B2 errors at a set rate, per-slot and line counts
   * - ``soh_rei``
     - 12, 24, 48, 192
     - M1-only and M0/M1 coding, including 1536, 1537 and 65535, and M1 in
       the records of its own frame when the trigger word follows it by three
       words (12 slots) or seven (24 slots) with no idle cycle between
   * - ``soh_ais_sdh``, ``soh_ais_sonet``
     - 48
     - AIS-L and RDI-L with persistence - 1 runs that must not change the
       state, then random runs
   * - ``soh_aps_linear``, ``soh_aps_ring``
     - 48
     - K1/K2 acceptance, 2-frame glitches, inconsistent K1, invalid codes,
       mode mismatch, APS port pulses
   * - ``soh_s1``
     - 48
     - 7 and 8 frame runs, every code in both code sets
   * - ``soh_j0_1``, ``soh_j0_16``, ``soh_j0_64``
     - 48
     - Trace formats, CRC-7 error, misplaced start and CR/LF, TIM declare
       and clear after expected-trace writes
   * - ``soh_dcc``
     - 48
     - Every drop index in order, ``dcc_en`` toggled between frames
   * - ``soh_reset``
     - 48
     - Core reset in the middle of a frame, read in the first cycle after it
   * - ``soh_nostream``
     - 48
     - Records from ``sys_frame`` without a stream, LOS and LOF in records
   * - ``soh_oof``
     - 48
     - Short out-of-frame intervals during traffic
   * - ``soh_host``
     - 48
     - Unmapped offsets, read-only writes, counter clears, interrupts
   * - ``soh_random``
     - 48, 192
     - All processes at once with random configuration

The testbench ties ``tx_soh_aps_i`` to zero, so the channel mismatch condition
never runs there. It is tested by ``tx_toh_aps_chan`` in the transmit overhead
stage's testbench, which loops the transmitted frame into this unit.

The B2 slot file is proved in SymbiYosys (``dv/formal/soh``) for one slot of a
four-entry lane with the abc pdr engine, which gives an unbounded proof. The
properties compare the comparison result, its valid and last flags, and the
slot counter with a reference parity and counter kept in the harness. The
valid property is also checked in simulation for all lanes as a concurrent
assertion.
