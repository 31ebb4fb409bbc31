=============================
Transmit overhead generator
=============================

The transmit overhead generator is not built yet. Its outputs are held idle
(``line_tx_valid`` low, no add or overhead-add requests). This section fixes
the back-reporting rules that the correlator, the generator and the reference
model must share, so that the receive side can be built against them.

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

8. Transport overhead and scrambling
====================================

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

8.1 Ports
---------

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

8.2 Overhead bytes
------------------

The bytes written in columns 0 to 2 are listed in the following table. Every
position not listed, in rows 0 to 2 and 4 to 8, is sent as 00h (fixed stuff
of the unused, national use, Z1 and Z2 bytes, as in the SDH/SONET comparison
table, section on the regenerator and multiplex section overhead).

============  ===  ===  ===================  ===================================================
Byte          Row  Col  Slot                 Value
============  ===  ===  ===================  ===================================================
A1            0    0    every slot           F6h
A2            0    1    every slot           28h
J0            0    2    0                    Trace byte (section 8.4)
Z0            0    2    1 to N-1             TOH_CFG.Z0
B1            1    0    0                    BIP-8 of the previous frame (section 8.3)
E1, F1        1    1,2  0                    Order-wire add bytes 0 and 1
D1 to D3      2    0-2  0                    DCC add bytes 0 to 2
H1, H2, H3    3    0-2  every slot           Input byte, unchanged
B2            4    0    every slot           BIP-8 of the slot in the previous frame (section 8.3)
K1            4    1    0                    TOH_APS.K1 (section 8.5)
K2            4    2    0                    TOH_APS.K2 with bits 6 to 8 replaced (section 8.5)
D4 to D12     5-7  0-2  0                    DCC add bytes ``3 + 3*(row-5) + col``
S1            8    0    0                    TOH_S1.S1
M0            8    1    2N/3+1 (129 or 33)   REI-L high bits, M0/M1 coding only (section 8.6)
M1            8    1    2N/3+2 (130 or 34)   REI-L (section 8.6)
E2            8    2    0                    Order-wire add byte 2
============  ===  ===  ===================  ===================================================

When the build has ``DCC_EN = 0`` or ``cfg_glob_i.dcc_en`` is 0, E1, F1, E2
and D1 to D12 are sent as FFh and no add byte is requested.

8.3 Parity
----------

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

8.4 Section trace J0
--------------------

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

8.5 K1, K2, RDI-L and line AIS
------------------------------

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

8.6 REI-L in M0 and M1
----------------------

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
M0/M1 (N = 192)        1536                  M0 = ``V[10:8]``, M1 = ``V[7:0]``
=====================  ====================  =========================================

Under line AIS the take pulse and the sample are made as usual and the bytes
are sent as FFh, so the count taken in that frame is not reported.

8.7 DCC and order-wire add
--------------------------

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

8.8 Scrambling
--------------

The frame-synchronous scrambler uses the generator x^7 + x^6 + 1. Its state is
set to all ones at the first bit of row 0, column 3, word 0, so its first
byte is FEh, and it advances by 32 bits on every valid word from there to the
end of the frame. Every byte except those of row 0, columns 0 to 2 (A1, A2,
J0, Z0) is XORed with the sequence. TOH_CFG.SCR_OFF leaves every byte
unscrambled for test, and B1 is then computed over the unscrambled output.

8.9 Registers
-------------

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

8.10 Reset
----------

A core reset clears every register, parity, counter and the trace table.
``line_tx_valid_o`` stays low, and no take pulse, APS pulse or add request is
made while ``rst_n`` is low. The first valid input word after reset leaves 3
cycles later. An M1 word in the first cycle after reset is not sampled and
gives no take pulse.

8.11 Verification
-----------------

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
