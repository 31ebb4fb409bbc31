=====================================
Faizabad-OHP interface specification
=====================================

1. Overview
===========

Faizabad-OHP terminates one STS-192 or STM-64 line (or STS-48/STM-16 in the
48-slot build and STS-12/STM-4 in the 12-slot build). The receive direction takes a 32-bit word stream from the SERDES
gearbox, finds the frame, monitors every overhead layer and retimes every STS-1
time slot onto the drop telecom bus. The transmit direction takes the add
telecom bus and builds the line signal. An APB4 port gives access to
configuration, status, counters and trace memories.

SONET or SDH rules are chosen at run time by the ``SDH`` bit of the global mode
register. Where the two standards differ, both behaviours are built and the bit
selects between them.

The unit specifications hold the behaviour of each part of the block:

.. toctree::
   :maxdepth: 1

   units/common
   units/rx_frm
   units/rx_soh
   units/rx_hpi
   units/rx_lpi
   units/rx_hpm
   units/rx_lpm
   units/es
   units/tx
   units/host

2. Build parameters
===================

The parameters of ``fzo_top`` are listed in the following table. Each shipped
build has its own file list in ``rtl/``.

============  ========  =======  ==================  ===========================================
Parameter     Values    Default  File list           Effect
============  ========  =======  ==================  ===========================================
``STS_NUM``   12, 24,   192      ``fzo_sts48.f``,    STS-1 time slots on the line
              48, 192            ``fzo_sts24.f``,
                                 ``fzo_sts12.f``
``LO_EN``     0, 1      1        ``fzo_lo0.f``       Low-order pointer and path units present
``DCC_EN``    0, 1      1        ``fzo_dcc0.f``      DCC and order-wire ports active
============  ========  =======  ==================  ===========================================

The 12-slot and 48-slot builds terminate the standard STS-12/STM-4 and
STS-48/STM-16 rates. The 24-slot build is a simulation size with no line rate
of its own. It carries STS-1, STS-3c (AU-4) and VT structures at half the
frame length of the 48-slot build, so the top-level tests that need no full
line run in it. An STS-12c (AU-4-4c) there lies in two lanes, and its B3 is
computed over one lane's bytes only, in both directions, so the 24-slot build
does not carry an STS-12c correctly (known issues, section 3). In the 12-slot
build an STS-12c (AU-4-4c) spans all four
lanes and is the largest group, as the STS-192c is in the default build. Its
M1 byte carries a REI-L count of 0 to 96, and a received value above 96 counts
as no error, as the standards set for STS-12 and STM-4. The larger builds use
the whole 8-bit range, and the default build can also use M0 and M1 together.

With ``LO_EN = 0`` the low-order registers answer with PSLVERR, low-order
provisioning has no effect and ``drop_v1`` stays low. With ``DCC_EN = 0`` the
drop strobes stay low and the transmitted DCC and order-wire bytes are all
ones.

3. Clocks and resets
====================

The block has two clock domains. ``clk`` (384 MHz nominal) runs the whole
datapath, every register and every memory. ``pclk`` runs the APB4 slave only.
The core clock is frequency-locked to the system timing reference, so
``sys_fp`` arrives every ``250 * STS_NUM`` cycles (48,000 in the default build,
12,000 in the 48-slot build, 6,000 in the 24-slot build and 3,000 in the
12-slot build). The line is
plesiochronous to it, and the difference is carried by the gearbox valid
pattern.

Each domain has an active-low asynchronous reset that is synchronized for
release inside the block. The effect of a reset of one domain alone is given
in the following table.

===================  ==========================================================================
Reset                Effect
===================  ==========================================================================
``rst_n`` alone      Clears every datapath state, configuration register and counter, then
                     sweeps every state memory to its initial value. While the core is in
                     reset or sweeping, APB transfers complete with PSLVERR and have no
                     effect, the drop bus and line transmit outputs are idle, and no add or
                     overhead-add word is requested. ``irq`` is low. The drop bus and the
                     add requests start with word 0 of the first system frame after every
                     unit has finished its sweep.
``presetn`` alone    Aborts the APB transfer in flight. A request the core has not yet taken
                     is dropped. A request the core has taken completes in the core and its
                     answer is discarded. Datapath traffic and interrupts continue.
===================  ==========================================================================

The first APB transfer after either reset ends is accepted normally once the
core has left reset and finished its sweep (``host`` unit specification).

4. Ports
========

4.1 Clocks, resets and host
---------------------------

The host ports are listed in the following table. Every APB signal is sampled
on the rising edge of ``pclk``.

=============  =========  =====  ========================================================
Port           Direction  Width  Description
=============  =========  =====  ========================================================
``clk``        in         1      Core clock
``rst_n``      in         1      Core reset, active low, asynchronous
``pclk``       in         1      APB clock up to 961.5 MHz (period 1.04 ns), any frequency
                                 relation to ``clk``
``presetn``    in         1      APB reset, active low, asynchronous
``psel``       in         1      APB4 select
``penable``    in         1      APB4 enable
``pwrite``     in         1      APB4 write
``paddr``      in         24     Byte address, bits 1:0 ignored
``pwdata``     in         32     Write data
``pstrb``      in         4      Byte strobes
``pprot``      in         3      Protection, recorded but not checked
``pready``     out        1      Transfer complete, low for wait states
``prdata``     out        32     Read data, valid with ``pready``
``pslverr``    out        1      Error response, valid with ``pready``
``irq``        out        1      Level interrupt, ``clk`` domain
=============  =========  =====  ========================================================

4.2 Line ports
--------------

The line ports are listed in the following table. They are synchronous to
``clk``.

=================  =========  =====  ==================================================================
Port               Direction  Width  Description
=================  =========  =====  ==================================================================
``line_rx_data``   in         32     Received bits, bit 31 first, at any bit offset from the frame
``line_rx_valid``  in         1      Word qualifier from the gearbox, about 81% of cycles
``line_rx_los``    in         1      Loss of signal from the optics
``line_tx_data``   out        32     Transmitted bits, bit 31 first, aligned to the frame
``line_tx_valid``  out        1      Word qualifier on the system word pattern
=================  =========  =====  ==================================================================

4.3 System timing and telecom buses
-----------------------------------

The system-side ports are listed in the following table. They are synchronous
to ``clk``. Byte 0 of a word (bits 31:24) belongs to lane 0, and the per-byte
marks are indexed by byte, bit 3 for byte 0.

================  =========  =====  =============================================================
Port              Direction  Width  Description
================  =========  =====  =============================================================
``sys_fp``        in         1      System frame pulse, one cycle, every ``250 * STS_NUM`` cycles
``pm_1s``         in         1      One-second pulse, one cycle, when selected as the second source
``drop_data``     out        32     Drop bus data
``drop_valid``    out        1      Drop word qualifier, 81 words in every 100 cycles
``drop_fs``       out        1      First word of the system frame
``drop_spe``      out        4      Byte is SPE
``drop_j1``       out        4      Byte is the high-order J1 of a path
``drop_v1``       out        4      Byte is a V1 of a tributary
``add_req``       out        1      Add word request, the add word follows a fixed latency later
``add_fs_req``    out        1      Request of the first word of the system frame
``add_data``      in         32     Add bus data
``add_valid``     in         1      Add word qualifier
``add_spe``       in         4      Add byte is SPE
``add_j1``        in         4      Add byte is J1
``add_v1``        in         4      Add byte is V1
================  =========  =====  =============================================================

The drop bus timing, the outgoing pointers and the request timing are given in
the elastic store specification.

4.4 Add bus
-----------

The add bus is slaved to the system timing. ``add_req`` is high for one cycle
for every system word of the transmitted frame, in the system word pattern
(81 words in every 100 cycles), and ``add_fs_req`` is high with the request of
word 0 of the frame. The source answers every request with its word exactly
``ADD_LAT`` = 2 cycles later: ``add_valid`` high with ``add_data`` and the
marks ``add_spe``, ``add_j1`` and ``add_v1``. A request in cycle ``t`` is
therefore answered in cycle ``t + 2``, and ``add_valid`` must be low in every
cycle that answers no request. No word is requested while the core is in
reset or while any unit sweeps its memories, and requests resume with word 0
of the next system frame.
``line_tx_valid`` follows the requests, so the line carries one word for each
requested word, 22 cycles (11 with ``LO_EN = 0``) plus the latency of the
path and transport overhead stages after its request.

Word ``w`` of the frame has the position of the drop bus word ``w`` (elastic
store specification, section 3.1). The source codes its pointers in the
standard way, as the drop bus does, so a drop bus looped back to the add bus
is a valid add stream. The content expected in each position is given in
the following table.

==================================  =============================================================
Position                            Add bus content
==================================  =============================================================
H1, H2 of a head or STS-1           AU/STS pointer with NDF, increments and decrements coded as
                                    in ITU-T G.707 clause 8.1, or all ones for AIS-P
H1, H2 of a member                  Concatenation indication ``1001 SS 11 1111 1111``
H3                                  A data byte with ``add_spe`` set in a decrement frame,
                                    otherwise any value with ``add_spe`` clear
Byte after H3                       Stuff with ``add_spe`` clear in an increment frame
Other transport overhead            Any value, replaced by the transmitter, marks clear
SPE bytes                           Data with ``add_spe`` set, ``add_j1`` on the J1 of a head
                                    or STS-1 only, ``add_v1`` on the V1 bytes of tributaries
TU-3 H1/H2, V1/V2 in the payload    Coded as in ITU-T G.707 clause 8.2
==================================  =============================================================

A requested word with ``add_valid`` low is taken as all ones with no marks
and counted, and a word with ``add_valid`` high that answers no request is
ignored and counted (``tx`` unit specification, section 4.2). The ``add_spe``
and ``add_j1`` marks are checked against the pointer interpreted from H1/H2,
and every mismatch is reported (section 6.4 there). ``add_v1`` aligns the H4
multiframe of every VT-structured path (section 5 there).

4.5 Overhead and protection ports
---------------------------------

The overhead byte and protection ports are listed in the following table. They
are synchronous to ``clk``. A drop strobe lasts one cycle and carries one byte.

===================  =========  =====  ===============================================================
Port                 Direction  Width  Description
===================  =========  =====  ===============================================================
``dcc_drop_strobe``  out        1      DCC byte valid
``dcc_drop_index``   out        4      0 to 2 for D1 to D3, 3 to 11 for D4 to D12
``dcc_drop_data``    out        8      DCC byte
``ow_drop_strobe``   out        1      Order-wire byte valid
``ow_drop_index``    out        2      0 for E1, 1 for F1, 2 for E2
``ow_drop_data``     out        8      Order-wire byte
``dcc_add_req``      out        1      DCC add byte request
``dcc_add_index``    out        4      Requested DCC byte, coded as the drop index
``dcc_add_data``     in         8      DCC add byte
``ow_add_req``       out        1      Order-wire add byte request
``ow_add_index``     out        2      Requested order-wire byte, coded as the drop index
``ow_add_data``      in         8      Order-wire add byte
``aps_valid``        out        1      Accepted K1/K2 or failure of protocol changed
``aps_k1``           out        8      Accepted K1
``aps_k2``           out        8      Accepted K2
``aps_fop``          out        1      Failure of protocol
``prot_valid``       out        1      SF or SD of a channel changed
``prot_layer``       out        3      Layer of the channel, coded as in section 6
``prot_chan``        out        13     Channel index within the layer
``prot_sf``          out        1      Signal fail of the channel
``prot_sd``          out        1      Signal degrade of the channel
``line_sf``          out        1      Line signal fail
``line_sd``          out        1      Line signal degrade
===================  =========  =====  ===============================================================

The DCC and order-wire add ports follow the add bus timing. A byte is requested
with ``dcc_add_req`` or ``ow_add_req`` in the same cycle as the ``add_req`` of
the word that carries it (word 0 of its transport overhead column), and the
byte must be on ``dcc_add_data`` or ``ow_add_data`` exactly 2 cycles later,
the latency of the add bus. The index is coded as on the drop ports. A frame
gives 12 DCC requests (D1 to D3 in row 2, D4 to D12 in rows 5 to 7, counting
rows from 0) and 3 order-wire requests (E1 and F1 in row 1, E2 in row 8), and
no two requests fall in one cycle. No request is made while the core is in
reset. A build with ``DCC_EN = 0`` makes no request and sends the bytes as all
ones.

5. Address map
==============

The APB address selects a unit by ``paddr[23:20]``. The unit sees
``paddr[19:2]`` as the word address of its own space. Every unit keeps its
registers at word offsets ``0x000`` to ``0x0FF`` and its tables and trace
memories from ``0x1000`` up. The unit selects are listed in the following
table.

=============  ============  ===================================================
``paddr``      Unit          Contents
=============  ============  ===================================================
``0x0xxxxx``   Global        Identification, build options, mode, interrupt summary
``0x1xxxxx``   Framer        Frame state, counters
``0x2xxxxx``   SOH monitor   Section and line overhead, J0 traces, B2 counts
``0x3xxxxx``   HO pointer    Concatenation provisioning, pointer state per slot
``0x4xxxxx``   LO pointer    Low-order provisioning and state
``0x5xxxxx``   HO path       Path provisioning, status, J1 traces and CRC counts
``0x6xxxxx``   LO path       Tributary provisioning, status, J2 traces
``0x7xxxxx``   Elastic st.   System timing, fills, generated pointers and counts
``0x8xxxxx``   Correlator    Defects, actions, one-second counts
``0x9xxxxx``   Transmit      Transmit overhead configuration
=============  ============  ===================================================

An access to an unmapped address, to a unit not present in the build, or to a
unit that does not answer within the bound given in the host specification
completes with PSLVERR and has no effect. The register tables of each unit are
in its own specification, and ``sw/fzo_regs.h`` gives them to software.

Every word of the J1 and J2 trace memories (expected and accepted traces)
reads 0 after a core reset until it is written, so an accepted trace read
before the first acceptance of its channel returns 0. Words 4 to 15 of a
16-byte J1 trace read 0 unless a 64-byte message has been stored for the
path since the reset (``rx_hpm`` unit specification).

Every interrupt source is reached in at most four reads. The correlator's
sources, the largest group, are found with the reads of the following table
(correlator specification, section 7.2). Offsets are word offsets in the
correlator's window.

=====  =======================================  ==========================================
Read   Register                                 Result
=====  =======================================  ==========================================
1      Global IRQ_SUMMARY                       Bit 8 set for the correlator
2      Correlator IRQ_SUMMARY (``0x000``)       Bit 0 RS, bit 1 MS, bit 2 a tributary, bit
                                                ``8 + g`` the path leaf word ``g``
3      IRQ_LEAF ``g`` (``0x010 + g``)           Bit ``i`` for path ``32 g + i``
3      TRIB_NEXT (``0x01B``)                    Bit 31 set, tributary ``t`` in bits 12:0
4      PATH_CHANGE (``0x1400 + p``) or          Change bits, written back to clear them
       TRIB_CHANGE (``0xC000 + t``)
=====  =======================================  ==========================================

TRIB_NEXT gives the lowest tributary with a change bit enabled in
IRQ_MASK_LP. After the write that clears it, the next read of TRIB_NEXT
gives the next one. A read of RS_CHANGE or MS_CHANGE follows read 2
directly.

6. Event layers
===============

Channels on the protection port and in the correlator tables are numbered per
layer as listed in the following table.

=====  ================  ====================================================
Code   Layer             Channel index
=====  ================  ====================================================
0      RS                0
1      MS                0
2      HO path           Path record, slot for STS-1 and AU-3, ``STS_NUM`` plus
                         the head's STS-3 group for a concatenated path
3      LO path           Tributary, ``slot * 28 + group * 4 + member``. A
                         TU-3 uses ``slot * 28``, the slot being the member
                         slot of the AU-4 that carries its TUG-3
=====  ================  ====================================================

Every low-order record carries the provisioned tributary type in
``lo_type`` (``TRIB_VT15``, ``TRIB_VT2``, ``TRIB_VT6`` or ``TRIB_TU3``), also
in a scrub record. A VT sends its record at its V3 byte, once per multiframe.
A TU-3 sends its record with ``lo_type`` ``TRIB_TU3`` at its H3 byte, once
per frame and whatever its pointer state, with ``DEF_LP_LOP``,
``DEF_LP_AIS``, ``DEF_LP_SRV`` and ``DEF_LP_INIT`` from its pointer state as
for a VT, the justification of its pointer in ``pj_inc`` and ``pj_dec``, no
BIP or REI count and no path overhead defect. The decision taken at the H2 of
a frame is in the record of that frame's H3, so a TU-LOP or TU-AIS reaches
the correlator in the frame in which it is declared (``rx_lpm`` unit
specification, section 9.4). The VC-3 of the TU-3 reports in the HO path
layer on record ``slot``.

7. Requests that meet on one resource
=====================================

Several requests can meet on one record or register. The outcome of each case
is given in the following table.

==============================================  ===============================================================
Case                                            Outcome
==============================================  ===============================================================
Host read of a state record while a datapath    The read returns the record as it was before the update.
read-modify-write of it is in flight            A read that meets the buffered writeback waits until it is
                                                in the RAM and returns the updated record.
Host write of a state record                    Not offered. State changes from the host are posted
                                                commands (below), so no host write can be lost under a
                                                writeback.
Host write of a configuration record in the     The datapath reads either the old or the new record. The new
cycle its event byte passes                     value is used from the next event at the latest.
Scrub of a record whose real update is still    The scrub is refused and retried later, so the real update is
in the pipeline                                 never overwritten.
Real event on a record whose scrub is in        The scrub's writeback is dropped and the scrub retried. The
flight                                          real update is written.
Scrub or host access on a lane-memory bank      The scrub waits until the bank's writeback buffer is empty and
during a dense run of events                    no other scrub or host access of that bank is outstanding. The
                                                host waits for a spare cycle of its bank, and scrubs of that
                                                bank are refused meanwhile. No writeback is lost.
Structure change of an STS-3 group and the      The pointer interpreter posts one clear per changed STS-3
records of its slots and paths                  group before the first H3 of the frame with the new structure.
                                                The elastic store re-centres each new group once, at the
                                                first byte with the new marks.
Posted command (channel clear) and a scrub or   The command is applied by the first read-modify-write that
event of the same record                        writes back. A dropped scrub writeback leaves it pending.
One-second swap during a counter read           A count-table read issued in the swap cycle returns the second
                                                before the one that ends, and a later read returns the second
                                                that ended, never a mix (common blocks specification, 8.4).
Host write of an expected J1 trace word and     The J1 byte uses the new word when its trace
the J1 byte of the same path                    access, three cycles after the byte is at the
                                                unit's input, is in the acknowledge cycle of
                                                the write or later, and the old word
                                                otherwise (``rx_hpm`` unit specification).
Host read of an accepted J1 trace and the       The read returns the trace accepted before the
acceptance of a new trace in the same cycle     new one.
Interrupt change bit set in the cycle of its    The bit stays set, so no change is lost.
write-one-to-clear
REI increment and a take of the same channel    The take sends and clears the count of the records before it.
in one cycle                                    The increment is kept for the next field (correlator
                                                specification, section 11.1).
Channel clear and a take or a record of the     The clear wins. The count is 0 and the record adds nothing.
same channel in one cycle
Low-order SLOT write and the boundary byte of   A write acknowledged before the byte reaches the unit is
its slot                                        applied there. Otherwise the new value is applied at the
                                                next boundary byte of the slot.
Low-order TRIB read during a run of V2 bytes    The read waits for idle cycles of the lane, within the bound
in its lane                                     of the low-order pointer specification.
Low-order path status read or J2 trace access   The access waits for a cycle free of events in its lane,
during a run of V3, V5, J2 or K4 bytes          within the bound of the low-order path monitor
                                                specification.
Host write of an expected J2 trace word and     The J2 byte uses the new word when its trace access, four
the J2 byte of the same tributary               cycles after the byte is at the unit's input, is in the
                                                acknowledge cycle of the write or later, and the old word
                                                otherwise (``rx_lpm`` unit specification).
Low-order path status or CRC count read and a   The read returns 0, the initial state, when the clear was on
channel clear of the same tributary             the unit's input at least 3 cycles before the acknowledge, and
                                                the record before the clear otherwise (``rx_lpm`` unit
                                                specification).
AIS-V lookup and the byte it replaces           The answer read ``BACK_LAT`` cycles after the lookup is
                                                applied to exactly the byte that was looked up.
Transmit J2 commit and byte 0 of a message      The byte sends the committed message when it is on the
of the same tributary                           low-order generator's input no earlier than 2 cycles before
                                                the commit's acknowledge. Otherwise it sends a message
                                                committed before, and the new one waits for the next
                                                message. Every message sent is whole, with its own CRC-7
                                                (transmit specification, section 8.6).
Correlator TRIB_STATUS or TRIB_CHANGE access    The access waits for a cycle without a record in the
during a run of low-order records in its lane   tributary's lane, and is acknowledged 3 cycles after the
                                                first such cycle (correlator specification, section 9.4).
Tributary record and a TRIB_CHANGE write of     Both are applied in order in the tributary's table entry. A
the same tributary                              change set by the record stays set.
==============================================  ===============================================================
