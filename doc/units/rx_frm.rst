===========================
Receive framer (fzo_rx_frm)
===========================

1 Function
==========

The receive framer takes the 32-bit line word stream from the SERDES gearbox,
finds the frame on any of the 32 bit offsets, aligns the stream with a barrel
shifter, removes the frame-synchronous scrambling and marks the frame position
of every word. It declares OOF, LOF and in-frame, reports LOS, and computes the
B1 parity of every received frame. It holds no per-channel state and no memory.

The stream has no backpressure. Every valid input word produces exactly one
valid output word, a fixed number of cycles later, whether the framer is in
frame or not.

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
     - Only ``sdh`` is used (0 SONET rules, 1 SDH rules)
   * - ``tick_i``
     - in
     - ``fzo_tick_t``
     - Only ``sys_frame`` is used, one pulse per 125 us system frame
   * - ``line_rx_data_i``
     - in
     - 32 bits
     - Line word, bit 31 received first
   * - ``line_rx_valid_i``
     - in
     - logic
     - Qualifies ``line_rx_data_i``
   * - ``line_rx_los_i``
     - in
     - logic
     - Loss of signal from the optics, already synchronous to ``clk``
   * - ``frm_soh_word_o``
     - out
     - ``fzo_rx_word_t``
     - Aligned, descrambled stream word with frame position and marks
   * - ``frm_soh_sts_o``
     - out
     - ``fzo_frm_sts_t``
     - Framer status and B1 result
   * - ``win_req_i``
     - in
     - ``fzo_win_req_t``
     - Host register request
   * - ``win_rsp_o``
     - out
     - ``fzo_win_rsp_t``
     - Host register response
   * - ``init_busy_o``
     - out
     - logic
     - Always 0, because the unit holds no memory to sweep
   * - ``irq_o``
     - out
     - logic
     - Interrupt, OR of the unmasked change bits

The only parameter is ``STS_NUM`` (48 or 192). A row holds ``STS_NUM*90/4``
words and a frame nine rows.

3 Bit alignment and frame search
================================

3.1 Alignment
-------------

The framer keeps the previous valid input word ``P`` beside the current valid
input word ``C``. At offset ``k`` (0 to 31) the aligned word is bits
``31+k`` down to ``k`` of the 64-bit value ``{P, C}``. It is made of the last
``k`` bits of ``P`` followed by the first ``32-k`` bits of ``C``, and offset 0
takes ``C`` whole. An aligned word is formed, and one output word produced, for
every valid input word. The locked offset selects which of the 32 candidate
words leaves the framer.

3.2 Framing pattern
-------------------

The framing pattern is eight bytes long: the last four A1 bytes of row 0 and
the first four A2 bytes. With A1 = F6h and A2 = 28h it is the aligned word
``F6F6F6F6h`` followed by the aligned word ``28282828h``, that is the last word
of column 0 and the first word of column 1 of row 0. The second of the two
words (row 0, column 1, word 0) is called the check word. A framing pattern is
correct when both words match exactly and errored when any of its 64 bits
differs. The other A1 and A2 bytes are not checked.

Both words are compared on all 32 offsets in every valid cycle. A pattern found
at some offset is called a hit at that offset. Because both words are whole
words of one byte value, a hit fixes the word boundary as well as the bit
offset.

3.3 Framing states
------------------

The framing machine has the three states listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - State
     - Code
     - Behaviour
   * - SEARCH
     - 0
     - OOF. Every check word on every offset is examined. The first hit loads
       the offset and the frame position and moves to VERIFY. If several
       offsets hit in one word the lowest offset is taken.
   * - VERIFY
     - 1
     - OOF. Only the check word at the locked offset and position is examined.
       A correct pattern moves to SYNC, an errored one back to SEARCH.
   * - SYNC
     - 2
     - In frame. Only the check word at the locked position is examined. A
       correct pattern clears the errored-pattern count. An errored pattern
       increments it, and when the count reaches the threshold the machine
       declares OOF and moves to SEARCH.

In-frame is therefore declared on the second consecutive correct pattern, one
frame after the hit. The errored-pattern count is cleared on entry to SYNC.

The OOF thresholds are given in the following table. The threshold is read
from ``cfg_glob_i.sdh`` at each check word, and OOF is declared when the count
reaches at least the threshold.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Rule
     - SONET (``sdh`` = 0)
     - SDH (``sdh`` = 1)
   * - Consecutive errored patterns to declare OOF
     - 4
     - 5
   * - Consecutive correct patterns to declare in-frame
     - 2
     - 2

The search starts with the word after the check word that declared OOF or that
failed verification, so a hit in that same check word is not taken. The
machine starts in SEARCH after reset.

3.4 Output while out of frame
-----------------------------

The position counters, the marks and the descrambler keep running at the last
locked offset and position during OOF and LOF, so the stream never stops.
When SEARCH finds a hit, the hit word leaves as the check word (row 0,
column 1, word 0) at the new offset and the counters continue from there. The
frame in progress is cut short, and the next ``fs`` marks the first word of the
next frame. Words already past the decision stage keep their old positions, and
no word is dropped or repeated at the switch.

A hit at the offset and position already in use leaves the counters and the B1
accumulation undisturbed and is not a position jump. Any other hit is a
position jump.

4 Descrambling and B1
=====================

The frame-synchronous scrambler uses the generator x^7 + x^6 + 1. Its state is
set to all ones at the first bit of row 0, column 3, word 0 (the first bit after
the ``3*STS_NUM`` bytes of A1, A2, J0 and Z0). Its first output byte is FEh. It
advances by 32 bits on every valid word from there to the end of the frame. The
words of row 0, columns 0 to 2 leave unchanged, and every other word leaves
XORed with the sequence.

The B1 parity is the BIP-8 over every byte of a frame as received, before
descrambling, from row 0, column 0, word 0 to the last word of row 8. It is
computed at the locked alignment whether in frame or not. The result of frame
``n`` is presented on ``frm_soh_sts_o.b1_calc`` in the cycle of the ``fs`` word
of frame ``n+1`` and held until the next ``fs`` word, so the section and line
monitor can compare it with the B1 byte of frame ``n+1``.

``b1_valid`` is set with ``b1_calc`` when frame ``n`` was accumulated from its
``fs`` word to its last word without a position jump. It is clear for a frame
cut short by a position jump, which includes the first frame after reset
unless the first valid word is word 0 of a line frame at bit offset 0.

5 Frame position and marks
==========================

Each output word carries its position in the frame as listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``valid``
     - Set for every word produced, one per valid input word
   * - ``fs``
     - Set on row 0, column 0, word 0 only
   * - ``row``
     - 0 to 8
   * - ``col``
     - STS-1 column 0 to 89. Word ``w`` of a row is in column
       ``w div (STS_NUM/4)``
   * - ``word_idx``
     - 0 to ``STS_NUM/4 - 1``. Byte ``b`` (``b`` = 0 for bits 31:24) of the
       word is in slot ``4*word_idx + b``
   * - ``data``
     - Aligned, descrambled data

The framer drives only the marks in the following table, and the same value on
all four lanes of a word. Every other mark field is zero.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mark
     - Set on
   * - ``soh``
     - Rows 0 to 2, columns 0 to 2
   * - ``loh``
     - Rows 3 to 8, columns 0 to 2
   * - ``hptr``
     - Row 3, columns 0 to 2
   * - ``hptr_idx``
     - Column number in row 3 (0 for H1, 1 for H2, 2 for H3), zero elsewhere

Fields other than ``valid`` are meaningful only when ``valid`` is set. ``fs``
and the marks are zero in words with ``valid`` clear.

6 Loss of frame and loss of signal
==================================

6.1 LOF integration
-------------------

LOF timing counts frames of the internal system timing on ``tick_i.sys_frame``
and never counts received frames. In the cycle of each pulse the framer samples
``frm_soh_sts_o.oof`` of that cycle and updates two counters, each saturating at
24 (3 ms). ``lof`` on ``frm_soh_sts_o`` changes in the cycle after the pulse.
The rules are given in the following table, where ``oof_time`` and ``if_time``
are the counters before the update. The rule set is selected by
``cfg_glob_i.sdh`` in the cycle of the pulse.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Sample
     - SONET (``sdh`` = 0)
     - SDH (``sdh`` = 1)
   * - OOF
     - ``if_time`` = 0, ``oof_time`` + 1. LOF is declared when ``oof_time``
       reaches 24.
     - ``if_time`` = 0, ``oof_time`` + 1. LOF is declared when ``oof_time``
       reaches 24.
   * - In frame
     - ``oof_time`` = 0, ``if_time`` + 1. LOF is cleared when ``if_time``
       reaches 24.
     - ``oof_time`` kept, ``if_time`` + 1. When ``if_time`` reaches 24, LOF is
       cleared and ``oof_time`` is set to 0.

In SONET mode LOF is thus declared at the 24th consecutive pulse that samples
OOF. In SDH mode OOF samples are integrated, and an in-frame interval shorter
than 24 pulses neither clears the integration nor adds to it. In both modes LOF
is cleared at the 24th consecutive pulse that samples in frame. Reset clears
both counters and LOF, so LOF is first declared 24 pulses after reset if no
frame is found.

6.2 LOS
-------

``line_rx_los_i`` is registered once and reported as ``los``. LOS does not
force OOF or LOF. The framer keeps framing on whatever data the gearbox
delivers, which during LOS normally loses the pattern and leads to OOF and LOF
by the rules above. The consequent actions of LOS belong to the defect
correlator.

7 Status outputs
================

The fields of ``frm_soh_sts_o`` and the cycle in which each changes are listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning and update
   * - ``los``
     - ``line_rx_los_i`` delayed by one cycle
   * - ``oof``
     - Set in SEARCH and VERIFY. Changes in the cycle in which the check word
       that decided the change is on ``frm_soh_word_o``. Set after reset.
   * - ``in_frame``
     - Always the inverse of ``oof``
   * - ``oof_event``
     - One-cycle pulse in the cycle in which ``oof`` rises. Reset does not
       produce a pulse.
   * - ``lof``
     - Changes in the cycle after a ``sys_frame`` pulse (section 6.1)
   * - ``b1_calc``
     - Updated in the cycle of each ``fs`` word (section 4)
   * - ``b1_valid``
     - Updated with ``b1_calc``

8 Reset
=======

``rst_n`` clears every flop of the unit. While it is low, ``frm_soh_word_o``
carries no valid word, ``oof`` is set, ``lof``, ``los`` and ``b1_valid`` are
clear, and no host request is acknowledged. Words inside the pipeline when
reset is asserted are lost. After reset the machine is in SEARCH at offset 0,
the first valid word is given row 0, column 0, word 0, and both LOF counters
and both event counters are zero. A request present in the first cycle after
reset is answered normally.

9 Latency
=========

A word leaves ``frm_soh_word_o`` exactly 6 cycles after the input cycle that
carries its last bit. For offset 0 that is the input word itself, and for any
other offset the second of the two input words it is made of.

10 Registers
============

The unit's window is selected by PADDR[23:20] = 1. Its registers are listed in
the following table as word offsets within the window. Any other offset answers
with ``err`` set and has no effect. Writes to read-only registers are ignored
without error.

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 60

   * - Offset
     - Name
     - Access
     - Description
   * - 000h
     - STATUS
     - RO
     - Current state (table below)
   * - 001h
     - OOF_COUNT
     - RO, WC
     - Number of OOF declarations (``oof_event`` pulses), 32 bits, wraps.
       Any write clears it.
   * - 002h
     - LOF_COUNT
     - RO, WC
     - Number of LOF declarations (rising edges of ``lof``), 32 bits, wraps.
       Any write clears it.
   * - 003h
     - IRQ_CHANGE
     - W1C
     - Change bits: bit 0 LOS, bit 1 OOF, bit 2 LOF
   * - 004h
     - IRQ_MASK
     - RW
     - Interrupt enables in the IRQ_CHANGE layout

The STATUS fields are listed in the following table. Reserved bits read zero.
LOS, OOF, LOF and IN_FRAME are the values on ``frm_soh_sts_o``. OFFSET, STATE
and ERRORED are read from the framing machine itself, whose registers change
2 cycles before the deciding check word reaches ``frm_soh_word_o``, so they
lead OOF by 2 cycles.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 0
     - LOS
     - ``los``
   * - 1
     - OOF
     - ``oof``
   * - 2
     - LOF
     - ``lof``
   * - 3
     - IN_FRAME
     - ``in_frame``
   * - 12:8
     - OFFSET
     - Locked bit offset (section 3.1)
   * - 17:16
     - STATE
     - Framing state code (section 3.3)
   * - 22:20
     - ERRORED
     - Consecutive errored framing patterns counted in SYNC, zero in the
       other states

All registers reset to zero except STATUS, which reads 0000_0002h after reset
(OOF set, state SEARCH) when LOS is low. A change bit latches in the cycle
after either edge of its status bit on ``frm_soh_sts_o``, and a write of one
clears it. An edge in the same cycle as the clear wins. Leaving reset out of
frame sets no change bit. If a counter clear meets an increment in the same
cycle the counter becomes 1. The byte strobes are ignored, so every write
writes the whole register.

The unit answers every request with ``ack`` in the cycle after it first sees
``req``, so the ack delay is exactly one cycle. ``rdata`` is valid with ``ack``
and shows the register value of the cycle in which ``req`` was first seen. A
write takes effect in the cycle of ``ack``. After ``ack`` the unit takes no new
request for one cycle, so a request still held in that cycle is not answered
twice. While ``rst_n`` is low no request is acknowledged.
