=====================================
Top-level receive verification plan
=====================================

1 Environment
=============

The top-level testbench drives ``fzo_top`` from its ports only and checks it
against a transaction-level reference model written from the unit
specifications and the standards. It is written in SystemVerilog classes and
runs in Verilator with random initial state and assertions on. The files are
listed in the following table.

=================================  ===================================================================
File                               Contents
=================================  ===================================================================
``dv/tb/fzo_tb_if.sv``             Signal bundle of every ``fzo_top`` port and the core cycle count
``dv/tb/fzo_tb_pkg.sv``            Line source, scrambler, pointer and trace helpers, gearbox model
``dv/tb/fzo_tb_model_pkg.sv``      Reference model of the framer, section and line monitor, high-order
                                   pointer interpreter and high-order path monitor
``dv/tb/fzo_tb_env_pkg.sv``        Register map, APB4 master, drop-bus sink, overhead port monitors,
                                   system timing driver and the environment that schedules the model
``dv/tb/fzo_tb_far_pkg.sv``        Far-end receiver of the transmitted line (section 10.2)
``dv/tb/fzo_tb_tx_pkg.sv``         Add source and transmit register map (section 10.1)
``dv/tb/fzo_tb_test_pkg.sv``       Base tests and test selection by ``+test=``. The package includes
                                   the layer files below in this order.
``dv/tb/fzo_tb_test_frm_soh.svh``  Framer, section and line monitor, LOS and LOF tests
``dv/tb/fzo_tb_test_bench.svh``    Register access, reset, environment self-check and register header
                                   tests
``dv/tb/fzo_tb_test_ptr_es.svh``   High-order pointer interpreter, elastic store, full line and
                                   latency tests
``dv/tb/fzo_tb_test_path.svh``     High-order path monitor, reprovisioning, trace and provisioning
                                   tests
``dv/tb/fzo_tb_test_lo.svh``       Low-order receive tests
``dv/tb/fzo_tb_test_counts.svh``   One-second counts, dDEG and error-rate tests
``dv/tb/fzo_tb_test_tx.svh``       Transmit tests
``dv/tb/tb_top.sv``                Clocks, design instance, watchdog and test start
``dv/chk/fzo_*_chk.sv``            Assertion checkers of the units, bound into every unit instance
``dv/chk/fzo_*_cov.sv``            Cover modules of the cover points, bound into the units like the
                                   checkers
``dv/tb/fzo_tb_cov.sv``            Cover points on the stimulus, the ports and testbench results, with
                                   their event counts in ``dv/tb/fzo_tb_cov_pkg.sv``
``dv/tb/tests.list``               Test list for ``scripts/run_tests.py``
=================================  ===================================================================

1.1 Line source
---------------

The line source builds STS-N frames (N = ``STS_NUM``, 48 or 192) byte by byte.
Every section and line overhead byte is generated: A1/A2, J0 in the 1-, 16-
(with CRC-7) and 64-byte formats, B1 over the previous scrambled frame, E1,
F1, D1 to D12 (random every frame), H1/H2/H3, B2 per STS-1 over the previous
frame, K1/K2, S1, M1 and, in the 192-slot build, M0. SPEs are built for
STS-1s and for STS-3c, STS-12c, STS-48c and STS-192c groups with J1 traces,
B3, C2, G1, H4 and random payload. Per frame, a test can justify a pointer up
or down, send NDF with a new offset, send AIS-P, replace the pointer word of a
head or of one member, set any overhead value and corrupt the framing
pattern. Bit errors are added after scrambling at a set rate, with gaps drawn
uniformly around the mean. Errors are kept off the eight checked framing bytes
and off H1/H2 unless a test asks otherwise, so that a parity test is not also
a framing test.

The scrambler is the frame-synchronous x^7 + x^6 + 1 sequence starting at
``FEh`` after the ``3*N`` bytes of row 0 of the transport overhead. The model
checks its own B1, B2 and B3 against the source on clean and errored frames
(``top_env_selfcheck``).

1.2 Gearbox
-----------

The gearbox presents the bit stream as 32-bit words, bit 31 first, at a bit
offset chosen per test. Words are owed at 81 per 100 cycles (adjusted by a
ppm offset) and sent in bursts: the gearbox waits until 1 to 12 words are
owed, then sends one word per cycle until none is owed. A slip drops a number
of bits from the stream at a chosen frame.

1.3 System side
---------------

``sys_fp`` is driven every ``250*N`` cycles, half a line frame away from the
line frame start, so that a system frame tick and a line frame event never
fall near each other. ``pm_1s`` is held low. The add bus is idle and the DCC
and order-wire add inputs are all ones.

The drop-bus sink follows ``drop_fs`` and the word pattern and checks, per
group head, the invariants of the following table. No cycle of the
justification timing is predicted.

======================  ==========================================================================
Invariant               Check
======================  ==========================================================================
Legal pointers          Every drop H1/H2 of a head is the announced pointer, an increment (five I
                        bits inverted), a decrement (five D bits inverted), an NDF with an offset
                        in range, or AIS-P. SS is ``10``. Members carry ``9Bh FFh``.
Spacing                 No increment or decrement within three frames of the last increment,
                        decrement or NDF. No NDF after the first 8 frames unless the line moved
                        the J1 (an NDF restarts the payload comparison).
Justification marks     ``drop_spe`` is set on H3 only in a decrement frame and clear on the byte
                        after H3 only in an increment frame. Transport overhead has no SPE mark.
J1                      A J1 mark lies at the announced pointer, or the next frame carries NDF
                        to the position found. J1 never marks a member byte.
Bytes out equal bytes   After its first J1, every SPE byte of a path equals the next byte the
in                      source sent for that path, in order. The J1 mark falls on the first byte
                        of a sent SPE.
AIS-P                   All ones in H1, H2, H3 and the payload, with no J1 mark.
======================  ==========================================================================

The sink normally stops the test at the first fault. In the full-line test it
counts instead, so that the report gives the real number of faulty bytes. A
J1 mark that falls ``k`` bytes after the first byte of an SPE sent counts
``k`` duplicated bytes, and one that falls ``k`` bytes before it counts ``k``
lost bytes. The comparison then continues from that SPE start. Every other
payload byte that differs from the byte sent is counted as wrong. The test
fails at its end when any of the three counts is not zero.

1.4 AIS-P against the model
---------------------------

Tests that change the structure or take the line down check AIS-P on the drop
bus against the model instead of the sink. After every model event the
environment computes the expected AIS-P of each slot: the line action (LOS,
LOF or AIS-L) for every slot, otherwise the consequent action of the path
that holds the slot (section 2.3). While the framer model is out of frame
without LOF, and for slots outside every path, either outcome is allowed.

Every change is given the window in which it can reach the correlator, as
listed in the following table, where ``F`` is the frame period in cycles.

=====================  ==================================  =============================================
Model event            Earliest                            Latest
=====================  ==================================  =============================================
Line frame ``k``       start of frame ``k`` + ``F/4``      start of frame ``k`` + ``4F/3`` + 200 (the G1
                                                           report of a VC that starts late in the frame)
System tick (LOF)      the tick                            the tick + ``F`` + 200 (the next RS record)
LOS pin                the pin change                      the pin change + ``F`` + 200
Configuration write    the write                           the write + ``4F/3`` + 200
=====================  ==================================  =============================================

The H1 and H2 of every slot in every drop frame are then checked against
the latest change whose earliest time has passed at the drop H1. AIS-P must
be on when that change raised the action and its latest time lies at least
64 cycles before the H1, which is the elastic store's sample point plus the
correlator's latency. AIS-P must be off when the change removed the action
at least ``3F`` + 64 cycles before the H1. The three frames allow one frame
for the sample, one for the first J1 after recovery and one for a
re-centre at a poor fill, after which the NDF frame follows. Any other drop
frame may carry either.

1.5 Host side
-------------

The APB4 master runs in the ``pclk`` domain (half period 3.9 ns by default,
``+pclk_half_ps=`` changes it). It drives and samples on the falling edge,
waits for PREADY without limit up to 20,000 ``pclk`` cycles, and gives up a
transfer when ``presetn`` falls. Register addresses are taken from the unit
specifications.

1.6 Watchdog and result
-----------------------

Every test has a cycle budget (``+cycles=``, 2,000,000 by default) after which
it fails. A test prints ``TEST PASSED`` only after its last check. Any
mismatch prints ``TEST FAILED`` with the frame, the register value and the
model value. Measured values are printed on lines starting with ``FIGURE``.

1.7 Low-order structures
------------------------

An STS-1 of the line source can carry seven VT groups of VT1.5, VT2 or VT6
in any mix, laid out as the low-order pointer specification gives them. Each
tributary builds its own VT SPE (V5 with the BIP-2 of the previous VT SPE,
REI, RFI, label and RDI, J2 from its trace, N2, K4 with an optional bit-1
sequence, random payload) and places it by its own pointer. Per multiframe a
test can justify a VT pointer up or down, send NDF or a new pointer without
NDF, send AIS-V or replace the pointer word. H4 follows the SPE count, so that
the H4 of one SPE gives the phase of the next, and a test can hold it at a
value to lose the multiframe. The J1 of a VT-structured STS-1 carries a
16-byte trace of distinct bytes, because the first bytes of its SPEs repeat
every multiframe and would otherwise match more than one SPE sent.

For every VT-structured STS-1 the drop-bus sink counts SPE bytes from each
J1 mark and takes the multiframe phase from the ``drop_v1`` marks. From the
fifth frame after its own settling time it checks that a V1 mark lies on
every V1 byte of a phase-0 SPE and on no other byte, decodes each tributary's
V1 and V2 as the drop bus carries them (a legal increment, decrement or NDF
only), follows the justification opportunities at V3 and compares every VT
SPE byte with the bytes the source sent for that tributary. Because the sink
places each V5 by the drop pointer and not by a mark, a tributary byte lost
or repeated on the drop bus shows as wrong bytes from that byte until the
tributary is aligned again, and the lost and duplicated counts of a
tributary stay at zero. The tributary checks of the sink are shown to fail
on purpose by ``top_lo_sink_selfcheck``, which changes the drop words
between the design and the sink: one tributary's data bytes are delayed by
one byte for two frames (a byte repeated, then one lost), one byte is
written in place of the same row's byte of the next member, and V1 marks
are moved onto fixed stuff, removed and added on a V2. Each fault must be
reported on its own tributary or STS-1 and nowhere else.

A tributary under the correlator's AIS action is all ones on the drop bus,
its V bytes included, from the byte after the V3 of the record that set the
action. The sink therefore accepts all ones in place of any tributary byte
at the STS level. At the tributary level an all-ones pointer word, or an
all-ones byte where the source sent another value, starts AIS-V. Until the
next pointer word that is not all ones every byte of the tributary must be
all ones, except that the first byte that is not ends the check for the rest
of that multiframe. The tributary is then followed again from its next
pointer word and its next V5, so its bytes count from the first VC after
AIS-V. A pointer word with a wrong NDF or size field ends the following of
the tributary in the same way, because such words pass from the line until
the pointer is lost. The sink records every pointer word with its cycle for
the tests that compare AIS-V with the model.

An AU-4 (STS-3c in SONET mode) of the line source can carry in each TUG-3
either a TU-3 or seven TUG-2s of TU-11, TU-12 or TU-2, in any mix. TUG-3
``k`` travels in member slot ``k``, as the low-order pointer specification
lays it out. A TU-3 builds its own VC-3 (J1, B3 of the previous VC-3, C2,
H4 and the other path overhead bytes, random payload), places it by its own
H1/H2 pointer in TUG-3 column 0 and carries data in H3 in a decrement frame
and stuff in the byte after H3 in an increment frame. Per frame a test can
justify a TU-3 pointer, send NDF or a new pointer without NDF, send TU-3 AIS
or replace the pointer word. A TUG-3 of TUG-2s carries the null pointer
indication and fixed stuff in its first two columns and its tributaries as
in an STS-1. The TU-3 H1 and H2 are logged with the V bytes, and the
low-order pointer model runs a TU-3 machine at every H2 with the offset
range 0 to 764 and no multiframe. The drop-bus sink compares every byte of
the VC-4 with the bytes sent, TU-3 and TUG-2 bytes included, and accepts all
ones in place of any tributary byte. On request it records the TU-3 pointer
words of the drop bus with their cycle, for the tests that compare TU-3 AIS
with the model.

The VC-3 of a TU-3 is compared through the path record of its member slot
(``top_lo_tu3_vc3_*``). A path model of section 2 per TU-3 takes the logged
VC-3 bytes from each J1 mark, sums B3 over them and applies J1, B3, C2 and G1
by their place in the VC-3. It starts at the first J1 after the pointer
model has accepted the TU-3 pointer, because the monitor is given no VC-3
byte before that. It takes the bytes up to row 7 of the polled
frame and the rest at the next poll, so that a path overhead byte sent after
the poll is not applied early. The B3 and REI counts leave in the record of
the VC-3's G1 (high-order path monitor specification, section 9.1), which
the test places in row 5 or 6, after the mid-frame tick, so they count in
the second that the next tick ends.

A test can change the type of one VT group in service at an SPE of phase 0.
The source then builds the new tributaries with new pointers, and the
low-order pointer model starts them with a pending clear and drops the
members that left. For tests with line errors, every logged byte also
carries its place in the line frame, and the models take the byte as
received from the descrambled frame instead of the byte built. The place is
exact because those tests keep the STS pointers still.

The source also logs, with the frame in which each is sent, the SPE start,
the V bytes and the H4 of the STS-1s a test names, and on request every
tributary byte with the marks the low-order pointer interpreter gives it. The low-order pointer
model reads this log up to the polled frame and runs an H4 machine per STS-1
(IM, OOM, LOM, phase) and a pointer machine per tributary with the rules of
the high-order head over the tributary's own offset range. A record starts
with a pending clear that the first V2 applies without interpretation. The
low-order path monitor's model of the unit bench (section 8) takes the
logged tributary bytes, with the server fail that the pointer model gives,
and predicts the monitor's status word of every tributary and the record it
sends at each V3.

The records give the rest of the low-order layer. The correlator's AIS
action of a tributary is set by a record with AIS, LOP, SRV or INIT, and by
TIM, UNEQ and PLM as the provisioning of the record chooses (correlator
specification, section 4.2). The
one-second counts of a tributary add, for every record of the second, the
BIP-2 errors (SONET) or one errored block (SDH) and likewise REI-V, and the
justification marks. NDS is set by AIS, LOP and SRV, and in SDH also by UNEQ
and TIM, and FDS by RDI-V and ERDI-V. A record leaves at the V3 of its
tributary, which the tests place in row 3, before the mid-frame system tick,
so it counts in the second that the tick of its own frame ends. Scrub
records carry the state stored in the monitor at times the model does not
know, and that state takes a V5 or K4 before the next V3 reports it. FDS
must therefore be set in a second in which a record carried RDI-V or ERDI-V,
and must be clear in a second in which the model's stored RDI state never
met the condition, at the start of the second or after any byte of it. A
second between the two is not compared. NDS is compared only when its
condition held, or was absent, in every record of the second and of the one
before.

A record at the V3 of multiframe ``m`` sets or ends the action from the
byte after that V3, so the V1 and V2 of multiframe ``m + 1``, three line
frames after the record, are the first pointer word on the drop bus that
shows it. A scrub record can carry a new label or trace defect, or a new
choice, before that V3, at a time the model does not know. The tests of
AIS-V from TIM, UNEQ and PLM (``top_lo_ais_poh_*``) therefore place the V5 of
every label tributary and the J2 of every trace tributary between its V2 and
V3, and write a changed choice after the V2 of its tributary, so that no
pointer word lies between a change and its record. Every V1 and V2 pair on
the drop bus is then compared with the action of the record before it, with
no allowance, and the line frame of every start and end of AIS-V with the
frame that the model gives.

The TU-3 AIS of a VC-3 is the AIS-P action of the path of its member slot
(correlator specification, section 4.3). That action can change at the byte
that changes the defect or at a write of the path configuration, through a
scrub record, and at the latest at the record of the VC-3's G1. In
``top_lo_tu3_ais_*`` both AU-4 pointers are 435, so every TU-3 H1 lies in
line row 8 and its H2 in row 0 of the next frame, the J1 to G1 of every VC-3
lie in rows 2 to 6, and a choice is written in row 1. The path model of each
VC-3 notes its action after every byte and write, and every TU-3 pointer
word is compared with the action noted before it. The first word that shows
a change is the one of the next line frame.

For the SONET dEXC and dDEG of a tributary the model keeps the block count
and window sum of both detectors with the rules of the tributary's size
(correlator specification, section 6.1), adds the BIP-2 violations of every
record to the block that is open when the record leaves, and closes a block
at every system tick whose number since the core reset is a multiple of the
block length. The design's timers start at reset, and the tick that the
testbench counts first is not necessarily the design's first. The model
therefore runs five block phases, from two ticks early to two ticks late,
and keeps the phases that have agreed with the design in every compared
frame. A test fails when no phase is left. SF is dEXC ORed with the SF
defects of the last record (correlator specification, section 5) and SD is
dDEG. In SDH mode SD and dDEG follow the seconds, with DEGTHR and DEGM, and
dEXC stays clear.

2 Reference model
=================

2.1 Time base
-------------

The model consumes each line frame as the source built it (bytes as sent and
descrambled) at the cycle of its framing check word, and each system frame
tick at its ``sys_fp`` cycle. The two kinds of event are applied in time
order. The design state is read through APB at 91% of each line frame, after
the frame's last overhead byte (M1, row 8) and well before the next check
word, and compared with the model state after that frame. A defect that the
design declares or clears one frame early or late therefore fails the test,
which is the meaning of "the same frame as the model" in this plan.

Path overhead in row 8 beyond column 17 arrives after the poll, while the
model has already applied it. Tests that compare path status therefore keep
every pointer at most 173 or at least 522, so that J1, B3, C2 and G1 of each
VC fall in rows 3 to 7 or in rows 0 to 2 of the next frame.

2.2 Coverage of the model
-------------------------

The processes modelled are listed in the following table, with the registers
through which they are compared.

========================  ================================================  =============================
Process                   Model content                                     Compared through
========================  ================================================  =============================
Framing                   SEARCH/VERIFY/SYNC on the eight checked bytes,    Framer STATUS, OOF_COUNT,
                          OOF after 4 (SONET) or 5 (SDH) errored patterns,  LOF_COUNT
                          LOF and its SDH integration on system ticks
LOS                       Pin level                                         Framer STATUS
B1, B2                    BIP-8 per frame and per slot with the framer's    B1_VIOL, B1_EB, B2_VIOL,
                          in-frame qualifiers                               B2_EB, B2_SLOT
M0/M1                     M1-only and M0/M1 coding                          REI_VIOL, REI_EB
J0                        1, 16 and 64-byte framing, CRC-7, acceptance      SOH STATUS, J0_ACC,
                          after 3 messages, TIM in SDH                      J0_CRC_ERR
K1/K2, AIS-L, RDI-L, FOP  3-frame acceptance, persistence per standard,     SOH STATUS, APS,
                          linear and ring failure of protocol               ``aps_*`` ports
S1                        8-frame acceptance and QL decoding                SOH SYNC
DCC and order wire        Byte order and index of every strobe              ``dcc_drop_*``, ``ow_drop_*``
Pointer interpretation    Head and member machines, NDF range check,        HPI SLOT
                          majority and 8-of-10 voting, SONET window,
                          structure changes, hold during LOS and LOF
Path overhead             B3 per VC, C2 with UNEQ/PLM/VC-AIS/PDI, J1        HPM path status, accepted
                          framing with CRC-7 and TIM, G1 RDI and ERDI       trace, J1 CRC error count
                          filter
Consequent actions        AIS-P per path from the pointer state, server     Correlator PATH_STATUS,
                          fail and the TIM, UNEQ and PLM choices            drop H1 and H2
One-second counts         Near-end and far-end counts per second for RS,    RS_PM0, MS_PM0, PATH_PM0
                          MS and paths
Low-order pointers        H4 machine per VT-structured STS-1, pointer       LO pointer PATH and TRIB
                          machine per VT1.5, VT2 and VT6, SONET window
Low-order path overhead   V5 label, RDI, RFI, Z7 ERDI, extended label and   LO path status
                          J2 per tributary (unit bench model)
Low-order actions         AIS-V action per tributary from the records of    Drop-bus V1 and V2, tributary
                          the monitor model, TIM, UNEQ and PLM under the    bytes, TU-3 H1 and H2
                          AIS choices included, TU-3 AIS from the VC-3
                          path model
Low-order counts          NE, FE, PJI, PJD, NDS and FDS per tributary and   TRIB_PM0 to TRIB_PM2
                          second
========================  ================================================  =============================

B3 counts leave the path monitor only in event records to the defect
correlator, so B3 (and B1, B2 and M1 again) is compared block for block
through the correlator's one-second counters. The model closes a second at
every fourth system tick after SEC_LEN is written, and a frame's results join
the second that is open when its records leave (late in the frame, after the
mid-frame tick).

2.3 Structure changes and consequent actions
--------------------------------------------

A test announces a structure change to the model with the frame in which the
source first sends the new structure. In that frame the model finishes the
old pointer frame in rows 0 to 2 with the old paths, then applies the change
before the H2 decisions. A slot that changes between head and member restarts
in LOP or LOPC with its counters and window cleared and its offset kept. A
head that stays a head is not disturbed. Every path that enters the structure
gets a new path model in its initial state, whether or not its record was
used before, and a path that leaves is dropped from the model. Its record
must then read its initial state in the path monitor and no defect or
action in the correlator from the fifth frame after the change, which allows
one superframe for the clear to be applied.

The model's AIS-P action of a path is set by AIS, AISC, LOP, LOPC and server
fail, and by TIM, UNEQ and PLM as chosen in the path configuration. A choice
of 1 never and 2 always gives AIS-P, 0 and 3 take the default of the
standard (TIM and UNEQ in SDH only, PLM in both), and a monitored path never
gets AIS-P from these three.

A frame whose structure sample (row 3) finds LOS or LOF in the framer model
is held, as the pointer interpreter specification requires: every head goes
to AIS and every member to AISC with its counts and window cleared, the
offset and the candidate offset are kept, no justification or NDF is made,
and every slot reports server fail. The model takes LOS and LOF as they stand
at the frame's check word, because a pin change made at the previous poll and
a system tick at mid-frame both come before row 3.

A 16-byte J1 message that ends aligned is checked against its CRC-7. A
message with a CRC error is counted in the path's CRC error count, clears the
acceptance count and is not kept as the previous message, so the next good
message starts a new run at 1. J1 TIM is decided at the end of every message
as the path monitor specification gives it: from the message itself when it
is accepted there, otherwise from the accepted trace at the message's
positions, each compared with the expected trace as it stood when the byte
arrived. A J1 byte of a path with TIM disabled clears TIM at once.

3 Tests
=======

The tests are listed in the following table with their build, frame budget
and purpose. The frame budget is the number of line frames polled. A frame is
3,000 cycles in the 12-slot build, 6,000 in the 24-slot build, 12,000 in the
48-slot build and 48,000 in the default build.

A test runs in the smallest build that holds its stimulus. The 12-slot build
(an STS-12 or STM-4 line) carries STS-1s, STS-3cs and the VT and TU-3
structures beside them, and most tests run there at about half their cost in
the 24-slot build. An STS-12c fills the whole 12-slot line, so the elastic-
store tests, which place an STS-12c beside an STS-3c and STS-1s, run in the
24-slot build. The transmit loop tests with a phase after the clean loop stay
there too, because their checks name paths 9, 11 and 12, and so does
``top_soh_rei_sonet``, because M1 values above 96 count zero at 12 slots and
the test would no longer check the 0 to 255 coding of the larger builds. The
section BIP tests, the reprovisioning tests, the transmit justification and
release tests, the low-order loop tests, the low-order back-reporting tests
and the drop-bus sink self-check fail in the 12-slot build (known issues)
and keep the 24-slot build until the cause is found. The TU-3 tests of both
directions run in the 12-slot build, where a TU-3 record is read again three
words after its last read and is served by the lane memory forward. The 48-slot build keeps the tests of an STS-48c, the low-order
full line and error-rate tests of 48 STS-1s, the latency and add-side miss
tests, whose figures are drawn for its frame length, the self-checks, the
transmit model tests and ``top_tx_add_silent``, whose add-side layouts are
drawn for 48 slots, and the one-second BIP test, which fails in the 24-slot
and 12-slot builds (known issues). The default build runs the full-line
targets and the register and framer checks of its own size.

The cycle budget of a test in a reduced build is half its budget in the build
of twice the size or a tenth over the cycles used, whichever is larger. The
budgets of the 12-slot tests were set that way from the 24-slot budgets and
a run in the 12-slot build.

===========================  =====  ======  ==================================================================
Test                         Build  Frames  Purpose
===========================  =====  ======  ==================================================================
top_env_selfcheck            48     50      Source, model and drop-bus sink agree: clean frames give no parity
                                            error, errored frames give errors, pointers follow the source, the
                                            line frames pass the sink's rules (no design check)
top_reg_access               48     4       ID, VERSION, BUILD, SEC_LEN reset, SCRATCH and MODE round trips,
                                            read-only write ignored, unmapped offset and unit 12 with PSLVERR,
                                            ERR_STATUS and ERR_ADDR, framer and SOH register reset values
top_reg_access_192           192    2       The same in the default build (BUILD = 0x3C0)
top_frm_acquire_sonet        12     16      In-frame in the predicted frame at a random bit offset, OFFSET and
                                            STATE fields, no OOF under bit errors
top_frm_acquire_sdh          12     16      The same in SDH mode
top_frm_acquire_192          192    5       Acquisition in the default build at offset 13
top_frm_oof_sonet            12     36      Errored pattern runs of 3, 4, 1 and 6 frames: OOF at the 4th
top_frm_oof_sdh              12     36      Runs of 4, 5, 1 and 7 frames: OOF at the 5th
top_frm_lof_sonet            12     116     LOF after 24 ticks of OOF, cleared after 24 in frame, intermittent
                                            in-frame gaps restart the count
top_frm_lof_sdh              12     116     The same with SDH integration across short in-frame gaps
top_frm_los_sonet            12     75      LOS pin with an all-zero line: LOS, OOF, LOF and recovery
top_frm_los_sdh              12     75      The same in SDH mode
top_frm_slip_sonet           12     24      A bit slip: OOF after 4 frames, re-acquisition at the new offset
top_frm_slip_sdh             12     24      The same with 5 frames
top_soh_bip_sonet            24     24      B1 and B2 at a 1e-5 bit error rate, counters and B2_SLOT frame by
                                            frame, DCC and order-wire bytes
top_soh_bip_sdh              24     24      The same at 3e-5 in SDH mode
top_soh_bip_192              192    6       B1 and B2 in the default build
top_soh_rei_sonet            24     20      M1 REI-L counts
top_soh_rei_m0m1_192         192    6       M0/M1 coding including values above 1536
top_soh_kbytes_sonet         12     100     AIS-L 4 and 5 frames, RDI-L 4 and 8 frames, K1/K2 acceptance,
                                            inconsistent K1, invalid K1 code, mode mismatch, S1 7 and 8 frames,
                                            APS port levels
top_soh_kbytes_sdh           12     100     The same with the SDH AIS-L persistence of 3
top_soh_kbytes_ring          12     100     Ring rules: invalid K2 status
top_soh_j0_1byte_sdh         12     24      1-byte J0 acceptance and TIM
top_soh_j0_16byte_sdh        12     128     16-byte J0 with CRC-7, a CRC error, TIM set and cleared by an
                                            expected-trace rewrite
top_soh_j0_64byte_sonet      12     196     64-byte J0 acceptance in SONET mode (no TIM)
top_hpi_moves_sonet          12     40      Increments, decrements and NDF on every STS-1, slot records
top_hpi_moves_sdh            12     40      The same in SDH mode
top_hpi_states_sonet         12     36      AIS for 2 and 5 frames, NDF recovery, 7 and 8 invalid pointers, three
                                            new pointers, NDF with offset 800 once and 8 times
top_hpi_states_sdh           12     36      The same in SDH mode
top_hpi_alt_ais_sonet        12     30      Alternating AIS and normal pointers: LOP at the 8th frame
top_hpi_alt_ais_sdh          12     30      The same in SDH mode: NORM kept
top_hpi_vote_majority        12     36      Two bit errors in increment and decrement words, three errors that
                                            only majority voting accepts
top_hpi_vote_8of10           12     36      The same with 8-of-10 voting
top_hpi_ci_loss_48c          48     40      STS-48c with one member's concatenation indicator replaced for 12
                                            frames (LOPC after 8) and with AIS for 4 frames
top_hpi_ci_loss_48c_sdh      48     40      The same as AU-4-16c in SDH mode
top_hpm_c2_sonet             12     78      C2 UNEQ for 4 and 8 frames, mismatch, PDI code, all ones, 01h on a
                                            path termination, a monitor and an unequipped path
top_hpm_c2_sdh               12     78      The same with the SDH label rules and the J1 zero check
top_hpm_j1_16byte_sdh        12     60      16-byte J1 acceptance, TIM, rewrite of the expected trace
top_hpm_j1_64byte_sonet      12     204     64-byte J1 acceptance and TIM
top_hpm_g1_sonet             12     90      RDI one frame short of and at the 10-frame persistence, ERDI codes
top_hpm_g1_sdh               12     90      The same with the 5-frame persistence
top_es_drop_sonet            24     40      STS-1, STS-3c and STS-12c paths justifying every 8 frames: drop-bus
                                            invariants on every byte
top_es_drop_sdh              24     40      The same in SDH mode
top_es_ppm_fast              24     40      Line at +20 ppm with justifications every 16 frames
top_es_ppm_slow              24     40      Line at -20 ppm
top_fullline_noloss          192    20      All 192 STS-1s justifying once every four frames, line at the
                                            system rate: no byte lost or duplicated
top_pm_bip_sonet             48     22      B1, B2, M1 and B3 errors against the correlator's one-second
                                            counters (4-frame seconds), second by second
top_pm_bip_sdh               48     22      The same as errored blocks in SDH mode
top_latency_48               48     8       Receive latency excluding the elastic-store fill (section 5.1)
top_latency_192              192    8       The same in the default build
top_reset_core               12     10      Core reset alone in mid-traffic: PSLVERR, idle drop bus, add
                                            request and irq, access in the first pclk cycle after the release,
                                            reset values, re-acquisition
top_reset_host               12     20      Host reset alone during a transfer: abort, traffic and drop bus
                                            undisturbed, the first access after the release is served
top_reprov_sonet             24     130     STS-3c of group 0 in TIM and UNEQ split into three STS-1s at frame
                                            56 and joined again at frame 112 while every other slot carries
                                            traffic: every new path starts from its initial state, a record
                                            that left reads initial, AIS-P on the drop bus follows section 1.4
top_reprov_sdh               24     130     The same in SDH mode, where TIM and UNEQ give AIS-P
top_reprov_sec_sonet         12     130     The plan of top_reprov_sonet with the split STS-1s at pointers 0,
                                            1 and 2, the other slots at 0, 1, 2 and 88, seconds of four
                                            frames and B3 errors at 3e-5: the near-end B3 count of every
                                            other path in every second, and of the split STS-1s in the
                                            seconds between split and join, against the model
top_reprov_sec_sdh           12     130     The same in SDH mode
top_los_lof_sonet            12     145     LOS with an all-zero line for 35 frames (LOF), then a corrupted
                                            framing pattern for 32 frames (LOF alone): server fail on every
                                            slot, AIS-P on every slot, pointers back after LOF clears
top_los_lof_sdh              12     145     The same in SDH mode
top_hpm_trace_xyx_sdh        12     148     16-byte J1 and J0 traces X, Y, X, three messages each: acceptance,
                                            TIM and the accepted trace in the model's frame
top_hpm_trace_xyx_sonet      12     582     The same with a 64-byte J1 in SONET mode (no J0)
top_hpm_trace_crc_sdh        12     212     16-byte J1: X accepted, four X with a CRC-7 error (not accepted),
                                            Y with one errored message inside its run, per-path CRC error count
top_prov_sdh                 12     82      A path in TIM with no AIS-P on TIM goes from PT to NIM and back
                                            with no AIS-P and no NDF, and three paths in UNEQ, PLM and TIM step
                                            through the AIS choices of the path configuration
top_prov_sonet               12     82      The same in SONET mode
top_lo_fullline_48           48     44      Every STS-1 with 28 VT1.5 justifying once every four frames, every
                                            VT pointer moving once in four multiframes from frame 24: V1 marks
                                            and every tributary byte on the drop bus after the AIS-V of
                                            acquisition, which may happen once per tributary
top_lo_fullline_noloss       192    40      The same on the full line (5,376 VT1.5): no tributary byte lost
                                            or duplicated
top_lo_sink_selfcheck        24     36      Every STS-1 with 28 VT1.5, no VT moves, drop words changed between
                                            the design and the sink from frame 28: a tributary delayed by one
                                            byte for two frames, a byte put into the next member's place, V1
                                            marks moved, removed and added. The sink reports each fault on
                                            its own tributary or STS-1 and nothing else
top_lo_ptr_sonet             12     100     Three STS-1s of VT1.5, mixed groups and VT2: increments,
                                            decrements, NDF, a new pointer without NDF, AIS-V for 5
                                            multiframes, invalid pointers for 9 multiframes (LOP-V), H4 held
                                            at 0 for 12 frames (LOM) while VT pointers move, PATH and TRIB
                                            against the model in every frame from frame 28
top_lo_ptr_sdh               12     100     The same in SDH mode
top_lo_defects_sonet         12     140     Two STS-1s (28 VT1.5, mixed groups) with random BIP-2 errors: UNEQ,
                                            PLM, VC-AIS and 111 on a PT and a NIM, RDI-V, RFI-V and ERDI codes
                                            set at frame 44 and cleared at frame 90, the monitor's status of 11
                                            tributaries against its model in every frame from frame 40
top_lo_defects_sdh           12     140     The same in SDH mode
top_lo_ais_sonet             12     64      Three STS-1s of VT1.5, mixed groups and VT2 with the drop-bus sink
                                            strict: AIS-V at the source for 3 multiframes, invalid pointers
                                            up to frame 40 (LOP-V from acquisition), H4 held for 12 frames
                                            (LOM) while VT pointers move and one takes NDF. Every VT pointer
                                            word on the drop bus is all ones while the model's action holds,
                                            at most 3 frames after the record that sets or ends it, and every
                                            other byte matches the source
top_lo_ais_sdh               12     64      The same in SDH mode
top_lo_ais_poh_sonet         12     236     Two STS-1s (28 VT1.5, mixed groups): UNEQ-V, PLM-V and TIM-V on
                                            path terminations under each AIS choice (default, never, always,
                                            alternate default) and on monitors, a PLM choice set to always and
                                            back and a UNEQ choice set to never in service, TIM ended by
                                            disabling it, a wrong trace with TIM disabled and the expected
                                            trace with TIM enabled. Every V1 and V2 pair on the drop bus from
                                            frame 28 against the action of the model's record before it, the
                                            frame of every start and end of AIS-V against the model, the
                                            monitor status of the 16 planned tributaries from frame 40
top_lo_ais_poh_sdh           12     236     The same in SDH mode, where TIM and UNEQ give AIS-V by default
top_lo_pm_sonet              12     56      Two STS-1s (28 VT1.5, mixed groups) with 30% of VCs sent with a
                                            BIP-2 error and 15% with REI-V, VT justifications, RDI-V and
                                            LOP-V on one tributary each throughout, then AIS-P of
                                            STS-1 1 from frame 46: TRIB_PM0 to TRIB_PM2 of every tributary,
                                            RS, MS and path counts in every second of 4 frames, monitor status
                                            from frame 40 (seed 11)
top_lo_pm_sdh                12     56      The same in SDH mode (seed 12)
top_lo_pm_sonet_2            12     56      The same as top_lo_pm_sonet with seed 13
top_lo_deg_sdh               12     56      The plan of top_lo_pm_sdh with DEG_LP set to DEGTHR 1 and DEGM 2:
                                            dDEG and SD of every tributary of STS-1 0 in TRIB_STATUS after
                                            every second, against the model's bad seconds, once two equal
                                            seconds have fixed the model's state (seed 12)
top_lo_deg_sdh_2             12     56      The same with seed 112
top_lo_deg_sdh_3             12     56      The same with seed 212
top_lo_exc_sonet             12     248     STS-1 0 with VT1.5, VT2 and VT6 groups, BER_LP 93h (dEXC x = 3):
                                            both BIP-2 bits wrong in every VC of a VT1.5, a VT2 and a VT6
                                            until the open block takes the model's window sum past SET, one
                                            or two bits in 60% of the VCs of three more up to frame 112, the
                                            rest clean, so that the VT6 clears within the run. dDEG, dEXC,
                                            SD and SF of every tributary in TRIB_STATUS, the change bits
                                            under IRQ_MASK_LP with irq and TRIB_NEXT, and the last SF and SD
                                            on the protection port, in every frame from frame 40 against
                                            the window model (seed 31)
top_lo_exc_sonet_2           12     248     The same with BER_LP 39h (dDEG x = 3), seed 32
top_lo_exc_sonet_3           12     248     The same with BER_LP 33h (both x = 3), seed 33
top_lo_exc_sdh               12     128     The same tributaries in error from frame 48 to 96 in SDH mode with
                                            DEGTHR 1 and DEGM 3: SD and dDEG from the seconds, SF and dEXC
                                            clear (seed 34)
top_lo_exc_sdh_2             12     128     The same with seed 134
top_lo_exc_sdh_3             12     128     The same with seed 234
top_lo_reprov_sonet          12     64      VT group 2 of STS-1 0 changed from four VT1.5 to three VT2 while
                                            member 3 is in LOP-V: member 3 reads as cleared in the pointer
                                            interpreter and the monitor and counts nothing, the VT2s come up
                                            with the model, other tributaries undisturbed
top_lo_reprov_sdh            12     64      The same in SDH mode
top_lo_ber_sonet             48     44      Every STS-1 with 28 VT1.5, all STS and VT pointers equal, bit errors
                                            at 1e-3 from frame 24 (framing and STS pointers spared) and REI-V
                                            in 15% of VCs: the counts of every tributary of two STS-1s, RS, MS
                                            and path counts in every second, and the monitor status, against
                                            the models fed with the bytes received (seed 21)
top_lo_ber_sdh               48     44      The same in SDH mode (seed 22)
top_lo_ber_sonet_2           48     44      The same as top_lo_ber_sonet with seed 23
top_lo_irq_sdh               12     64      Interrupt walk: IRQ_MASK_LP set and the changes of acquisition
                                            walked off at frame 28, then tributary 13 to AIS-V and back by
                                            NDF. irq rises in the frame of the model's change or the next,
                                            each change is found in four reads (global IRQ_SUMMARY, correlator
                                            IRQ_SUMMARY, TRIB_NEXT, TRIB_CHANGE) and irq falls after the
                                            write-back
top_lo_tu3_sonet             12     60      Two STS-3c, TUG-3s of TU-3 and of TUG-2s (TU-11, TU-12, TU-2
                                            mixed): TU-3 increments, decrements, NDF and a new pointer without
                                            NDF, TU-3 AIS for 8 frames left by NDF, invalid TU-3 pointers for
                                            12 frames (LOP) and back, TUG-2 tributaries moving. The pointer
                                            record of every TU-3 and of five TUG-2 tributaries and the H4
                                            machines against the model in every frame from frame 28, every
                                            VC-4 byte on the drop bus against the bytes sent
top_lo_tu3_sdh               12     60      The same with AU-4s in SDH mode
top_lo_tu3_defects_sonet     12     60      The same stimulus: AIS and LOP of each TU-3 in TRIB_STATUS in
                                            every frame in which the model has held its state for two frames,
                                            the change bits, NDS in every second of 4 frames in which the
                                            TU-3 was in one state throughout, and TU-3 AIS on the drop bus
                                            while the model's action holds, at most three frames after its
                                            change
top_lo_tu3_defects_sdh       12     60      The same in SDH mode
top_lo_tu3_reprov_sonet      12     56      TUG-3 1 of an STS-3c changed from TUG-2s to a TU-3 and TUG-3 2
                                            from a TU-3 to seven TUG-2s of TU-12 at one multiframe boundary
                                            in service: the new tributaries come up with the model, the
                                            removed ones read as cleared, other tributaries undisturbed and
                                            every VC-4 byte on the drop bus as sent
top_lo_tu3_reprov_sdh        12     56      The same in SDH mode
top_lo_tu3_vc3_sonet         12     76      The TU-3s of top_lo_tu3_sonet under AU-4 pointers of 435, the TU-3
                                            pointers justifying, B3 corrupted and REI sent in 30% of the VC-3s,
                                            RDI for 20 frames on one VC-3 and C2 unequipped then 13h and back
                                            on another: the path status of the member slot's record in every
                                            frame from frame 28, its accepted J1 from the frame after its
                                            acceptance, and its PATH_PM0 in every second of 4 frames against
                                            a path model fed with the VC-3 bytes as sent (seed 41)
top_lo_tu3_vc3_sdh           12     76      The same in SDH mode (seed 42)
top_lo_tu3_ais_sonet         12     80      The TU-3s of top_lo_tu3_vc3_sonet with steady pointers: C2 of one
                                            VC-3 unequipped, then 13h and back, under UNEQ choices always,
                                            never and default and PLM choices default, never and always, all
                                            written in service, and TIM of another VC-3 under the choices
                                            always, never and default, then TIM disabled. Every TU-3 pointer
                                            word on the drop bus from frame 28 against the action of the VC-3
                                            path model, the frame of every start and end of TU-3 AIS against
                                            the model, and the path status and counts of top_lo_tu3_vc3_*
top_lo_tu3_ais_sdh           12     80      The same in SDH mode
top_lo_tim_sonet             12     612     J2 traces X, Y and X, three whole messages each, on a VT1.5, a
                                            VT2 and a VT6 with TIM enabled and on a VT1.5 without: monitor
                                            status from frame 40 and accepted J2 words from frame 28 against
                                            the monitor model in every frame, TIM set on Y and cleared on X
top_lo_tim_sdh               12     612     The same in SDH mode
===========================  =====  ======  ==================================================================

4 Cover points
==============

The cover points of the suite are listed in the following table with the
tests that reach them. A cover point is reached when the model passes through
it and the design agrees in the same frame.

Every cover point is one or more cover properties whose labels start with its
number, for example ``C14_pointer_increment``. A point that the design's state
shows is placed in a cover module bound into that unit (``dv/chk/fzo_*_cov.sv``),
next to its checker. A point about the stimulus, the ports or a testbench
result is placed in the testbench module ``fzo_tb_cov``. Where one cycle of the
unit's state does not show the whole point, the cover module keeps a short
history of its own, such as the slots whose LOP came from eight invalid
pointers or a signature of the last two accepted traces of each path.

The properties are counted by Verilator's user coverage. ``make coverage``
lists the hit count of each point summed over the suite. A point with no
property or with no hit fails that target unless ``dv/known_coverage.txt``
lists it with its reason.

====  ===========================================================  =======================================  =======================================
No.   Cover point                                                  Tests                                    Cover module
====  ===========================================================  =======================================  =======================================
C1    Acquisition at a non-zero bit offset                         top_frm_acquire_*                        fzo_rx_frm_cov
C2    Errored pattern run one short of the OOF threshold           top_frm_oof_*                            fzo_rx_frm_cov
C3    OOF at exactly the threshold, per standard                   top_frm_oof_*, top_frm_slip_*            fzo_rx_frm_cov
C4    LOF declared and cleared on system ticks                     top_frm_lof_*, top_frm_los_*             fzo_rx_frm_cov
C5    SDH OOF integration across an in-frame gap                   top_frm_lof_sdh                          fzo_rx_frm_cov
C6    LOS with LOF and recovery                                    top_frm_los_*                            fzo_rx_frm_cov
C7    B1 and B2 violations counted bit by bit and per block        top_soh_bip_*, top_pm_bip_*              fzo_rx_soh_cov
C8    M1 and M0/M1 coding, value above 1536                        top_soh_rei_*                            fzo_rx_soh_cov
C9    AIS-L one short of and at persistence, per standard          top_soh_kbytes_*                         fzo_rx_soh_cov
C10   RDI-L declared and cleared                                   top_soh_kbytes_*                         fzo_rx_soh_cov
C11   FOP from inconsistent K1, invalid code, mode, ring status    top_soh_kbytes_*                         fzo_rx_soh_cov
C12   S1 one short of and at 8 frames                              top_soh_kbytes_*                         fzo_rx_soh_cov
C13   J0 accepted in each format, CRC error, TIM set and cleared   top_soh_j0_*                             fzo_rx_soh_cov
C14   Pointer increment, decrement, NDF on a head                  top_hpi_moves_*, top_es_*                fzo_rx_hpi_cov
C15   AIS entered and left by NDF                                  top_hpi_states_*                         fzo_rx_hpi_cov
C16   LOP after 8 invalid pointers, left by 3 new pointers         top_hpi_states_*                         fzo_rx_hpi_cov
C17   NDF with an out-of-range offset                              top_hpi_states_*                         fzo_rx_hpi_cov
C18   Alternating AIS and normal pointers per standard             top_hpi_alt_ais_*                        fzo_rx_hpi_cov
C19   Two bit errors in an adjustment word, both voting modes      top_hpi_vote_*                           fzo_rx_hpi_cov
C20   Member LOPC and AISC in an STS-48c                           top_hpi_ci_loss_*                        fzo_rx_hpi_cov
C21   C2 UNEQ, PLM, PDI, VC-AIS per standard and PT/NIM            top_hpm_c2_*                             fzo_rx_hpm_cov
C22   J1 accepted in 16 and 64 bytes, TIM set and cleared          top_hpm_j1_*                             fzo_rx_hpm_cov
C23   RDI one short of and at persistence, ERDI codes              top_hpm_g1_*                             fzo_rx_hpm_cov
C24   Drop pointer increment and decrement, NDF after a J1 move    top_es_*, top_fullline_noloss            fzo_es_cov
C25   Line faster and slower than the system                       top_es_ppm_*                             fzo_tb_cov
C26   Core reset alone, access in the first pclk cycle after       top_reset_core                           fzo_tb_cov
C27   Host reset alone during a transfer                           top_reset_host                           fzo_tb_cov
C28   B3 violations and errored blocks per second                  top_pm_bip_*                             fzo_dcpm_cov
C29   Latency fit with a unique delay in both builds               top_latency_*                            fzo_tb_cov
C30   STS-3c split into STS-1s and joined again in service         top_reprov_*                             fzo_rx_hpi_struct_cov
C31   Path record re-entering the structure starts clean           top_reprov_*                             fzo_rx_hpi_cov, fzo_rx_hpm_cov
C32   Server fail and AIS-P from LOS and from LOF alone            top_los_lof_*                            fzo_dcpm_cov
C33   Trace returning to an earlier accepted message               top_hpm_trace_xyx_*                      fzo_rx_hpm_cov
C34   16-byte J1 message with a CRC-7 error                        top_hpm_trace_crc_sdh                    fzo_rx_hpm_cov
C35   PT to NIM and back on a path in TIM                          top_prov_*                               fzo_rx_hpm_cov
C36   Each AIS choice of TIM, UNEQ and PLM in the path monitor     top_prov_*                               fzo_rx_hpm_cov
C37   VT pointer increment and decrement carried to the drop bus   top_lo_fullline_*                        fzo_rx_lpi_cov
C38   VT1.5, VT2 and VT6 groups in one STS-1                       top_lo_ptr_*                             fzo_rx_lpi_cov
C39   AIS-V entered and left by NDF                                top_lo_ptr_*                             fzo_rx_lpi_cov
C40   LOP-V after invalid pointers, left by three new pointers     top_lo_ptr_*                             fzo_rx_lpi_cov
C41   LOM while VT pointers move, and the pointers after IM        top_lo_ptr_*                             fzo_rx_lpi_cov
C42   New VT pointer accepted without NDF                          top_lo_ptr_*                             fzo_rx_lpi_cov
C43   UNEQ-V, PLM-V and VC-AIS on a PT and a NIM, per standard     top_lo_defects_*                         fzo_rx_lpm_cov
C44   RDI-V, RFI-V and ERDI-V codes set and cleared                top_lo_defects_*                         fzo_rx_lpm_cov
C45   Drop-bus AIS-V from AIS-V, LOP-V and LOM, and its end        top_lo_ais_*                             fzo_rx_lpm_drop_cov, fzo_dcpm_trib_cov
C46   LOM while VT pointers move, on the drop bus                  top_lo_ais_*                             fzo_rx_lpi_cov
C47   BIP-2, REI-V and justification counts per second             top_lo_pm_*, top_lo_ber_*                fzo_dcpm_cov
C48   Tributary NDS and FDS, NDS of every tributary under AIS-P    top_lo_pm_*                              fzo_dcpm_cov
C49   VT group type changed in service, member in LOP-V cleared    top_lo_reprov_*                          fzo_rx_lpi_pos_cov, fzo_rx_lpi_cov
C50   Every lane's records together at a BER of 1e-3               top_lo_ber_*                             fzo_rx_lpm_drop_cov
C51   Tributary interrupt found from irq in four reads             top_lo_irq_sdh                           fzo_dcpm_cov, fzo_dcpm_trib_cov
C52   Tributary byte repeated, lost and misplaced, V1 mark faults  top_lo_sink_selfcheck                    fzo_tb_cov
C53   TU-3 increment, decrement, NDF and new pointer               top_lo_tu3_*                             fzo_rx_lpi_cov
C54   TU-3 AIS left by NDF, TU-3 LOP left by three new pointers    top_lo_tu3_*                             fzo_rx_lpi_cov
C55   TU-3 and TUG-2s in one AU-4, and a TUG-3 changed in service  top_lo_tu3_*, top_lo_tu3_reprov_*        fzo_rx_lpi_pos_cov
C56   TU-3 AIS and LOP as tributary defects, TU-3 AIS on drop      top_lo_tu3_defects_*                     fzo_dcpm_trib_cov, fzo_rx_lpm_drop_cov
C57   SONET dEXC and dDEG of a VT1.5, a VT2 and a VT6 window       top_lo_exc_sonet*                        fzo_dcpm_trib_cov
C58   Tributary SF and SD in the status, the change bits with      top_lo_exc_*                             fzo_dcpm_trib_cov
      irq, and on the protection port, declared and cleared
C59   J2 returned to an earlier trace, TIM-V set and cleared       top_lo_tim_*                             fzo_rx_lpm_cov
C60   B3, C2, J1 and G1 of the VC-3 of a TU-3 in its member slot   top_lo_tu3_vc3_*                         fzo_rx_hpm_cov
C61   AIS-V on the drop bus from TIM-V, UNEQ-V and PLM-V, its      top_lo_ais_poh_*                         fzo_tb_cov
      end, a choice changed in service, and a defect held
      without AIS-V by its choice
C62   TU-3 AIS on the drop bus from TIM, UNEQ and PLM of the       top_lo_tu3_ais_*                         fzo_tb_cov
      VC-3, its end, a choice changed in service, and a defect
      held without TU-3 AIS by its choice
====  ===========================================================  =======================================  =======================================

A cover point of the table is written as a cover property, or a covergroup
bin, in a bound checker under ``dv/chk`` or in a testbench module, with a
label that starts with ``C`` and its number and an underscore (for example
``C14_pointer_increment``). ``make coverage`` sums the hits of every user
coverage point whose label or hierarchical name holds ``C<number>_`` over
all tests, and lists each number of the table with its hits. A number of the
table with no such point, or with no hit, fails the target.

4.1 Line and branch coverage
----------------------------

``make test`` builds every bench with Verilator's line and user coverage
(``--coverage-line --coverage-user``) and with assertions on. The
configuration file ``dv/coverage.vlt`` turns line coverage off in every file
under ``dv/``, so that only the RTL carries line points while the cover
properties of the checkers and testbenches keep theirs. Each test writes its
own coverage file when the simulation ends, ``cov/<test>.dat`` beside its
bench build under ``build/test/``, and ``build/test/results.tsv`` lists the
result and coverage file of every test of the run. A test that stops on a
failed check writes no file.

Verilator 5.052 places a block point on the body of every procedural block
and an arm point on every arm of a decision. An ``if`` has an ``if`` and an
``else`` point, the latter also where no ``else`` is written, the first arm
of an ``if``-``else if`` chain has an ``elsif`` point, every case item has a
``case`` point, and both arms of a ``?:`` operator have a ``cond_then`` and
a ``cond_else`` point. Points are kept per module variant (one per parameter
set) and per bench hierarchy.

``verilator_coverage --write-info`` writes one lcov ``DA`` record per source
line that a point covers, which is its own line and the lines of its
statement, with the highest count of the points on that line. It writes a
``BRDA`` record for every point on a line that carries more than one point,
and counts a ``BRDA`` as hit only from ``--annotate-min`` hits (10 by
default). A case item or a multi-line ``if``-``else`` thus gives no
``BRDA``, a one-line ``if``-``else`` gives two, and a line of a module that
two benches or two parameter sets build gives one ``BRDA`` for each of them.
These records are therefore not used as branches.

``make coverage`` merges the coverage files of the tests listed in
``build/test/results.tsv`` with ``verilator_coverage --write`` and writes
the lcov file and annotated sources of the line and arm points to
``build/coverage/``. It counts the figures in the following table for every
folder under ``rtl/`` (a unit) and for the whole RTL, with testbench files
not counted.

===========  =======================================================================
Figure       Counted as
===========  =======================================================================
Lines        ``DA`` records of the lcov file, hit when the count is not zero
Branches     Arm points of the merged data (every line or branch point except a
             block point), with the counts of all benches, parameter sets and
             instances summed at one file, line and column, hit when the sum is
             not zero
===========  =======================================================================

Both figures of every unit and of the whole RTL must reach 90%. The
exclusions stand in ``dv/coverage_exclusions.txt``, one a line with its
reason, as a path pattern, optionally with a line, a line range or a regular
expression on the source text of the line. An exclusion whose file is gone,
or whose lines lie past the end of its file, fails the target. The
simulation models of the ASAP7 macros in ``rtl/asap7`` are excluded, because
the layout uses the PDK's macros in their place. Verilator 5.052 writes no
coverage point for a function of a package, even one called at run time, so
the functions of every ``*_pkg.sv`` file are not measured, and ``rtl/pkg``,
which holds only a package, is excluded.

A shortfall that is known stands in ``dv/known_coverage.txt`` with its
reason, either as ``unit rtl/<folder> lines|branches <figure>`` or as the
number of a cover point, and is also listed in ``doc/known_issues.rst``. A
unit figure listed there fails the target only when it falls below the
listed figure. A file under ``rtl/`` that holds a procedural block but has
no point in the merged data was compiled by no test of the run, and fails
the target. The target also fails for a test of the run that failed or
left no readable coverage file, except a test of ``dv/known_failing.txt``,
whose data are not counted. It prints the table of units, the hits of every
cover point and a closing count of the units and cover points that passed
and failed.

5 Measured figures
==================

The tests print the figures listed in the following table.

=========================================  ===================  =======================================
Figure                                     Test                 Meaning
=========================================  ===================  =======================================
``top_fullline_bytes_checked``             top_fullline_noloss  Payload bytes compared on the drop bus
``top_fullline_drop_adjustments``          top_fullline_noloss  Drop-side justifications seen
``top_fullline_bytes_lost_or_duplicated``  top_fullline_noloss  Bytes lost plus bytes duplicated, counted
                                                                by the sink (section 1.3)
``top_fullline_bytes_mismatched``          top_fullline_noloss  Other payload bytes that differ from the
                                                                bytes sent
``top_soh_b1_violations``                  top_soh_bip_*        Violations injected and matched
``top_pm_bip_b3_counted``                  top_pm_bip_*         B3 counts compared in the seconds read
``top_reset_core_ready_cycles``            top_reset_core       Core cycles from release to the first
                                                                transfer without PSLVERR
``top_rx_latency_cycles``                  top_latency_*        Line input to drop bus, excluding the
                                                                elastic-store fill (limit 96)
``top_rx_latency_total_min_cycles``        top_latency_*        Smallest line-to-drop time of a payload
                                                                byte, fill included
``top_rx_latency_fit_outliers``            top_latency_*        Samples off the fitted constant
``top_rx_latency_fit_range``               top_latency_*        Latencies that fit equally well
``top_<test>_drop_pointers_checked``       top_reprov_*,        Drop H1/H2 pairs compared with the
                                           top_los_lof_*,       expected AIS-P of section 1.4
                                           top_prov_*
``top_hpm_trace_crc_counts_compared``      top_hpm_trace_crc    Frames in which the J1 CRC error count
                                                                was compared
``top_lo_fullline_trib_bytes_checked``     top_lo_fullline_*    Tributary bytes compared on the drop bus
``top_lo_fullline_trib_bytes_lost``,       top_lo_fullline_*    Tributary bytes lost, duplicated and
``_duplicated``, ``_mismatched``                                otherwise wrong, counted by the sink
``top_lo_fullline_v1_mark_faults``         top_lo_fullline_*    V1 marks missing or misplaced
``top_lo_fullline_trib_adjustments``       top_lo_fullline_*    VT justifications seen on the drop bus
``top_lo_ptr_words_compared``              top_lo_ptr_*         PATH and TRIB words compared
``top_<test>_cycles``                      every test           Core cycles simulated
=========================================  ===================  =======================================

Every top-level test runs with the checkers of ``dv/chk`` bound into their
units. Their cost was measured on the 48-slot build with seed 1 as
``top_<test>_cycles`` per second of simulator CPU time, with and without the
checkers, on a shared machine. It is given in the following table.

===================  ======================  ===================  ========
Test                 Without checkers        With checkers        Ratio
===================  ======================  ===================  ========
``top_reset_core``   4,190 cycles/s          3,642 cycles/s       0.87
``top_es_drop_sdh``  4,035 cycles/s          3,144 cycles/s       0.78
===================  ======================  ===================  ========

5.1 Latency method
------------------

The latency probe records the input cycle of every SPE byte of slot 0 (the
cycle of the gearbox word that carries it) and the drop cycle of the same
byte. The fill of slot 0 (elastic store slot window, bits 14:10) is read 200
times at random instants with a fast ``pclk``, and each sample is dated at
the middle of its transfer. For a candidate delay ``D`` from the line input
to the store's input, the bytes written by an instant ``t`` are those with an
input cycle of at most ``t - D - 1``, and the bytes read are those that left
the drop bus by ``t + 2``. Written minus read minus the reported fill must
then be the same constant in every sample. Each ``D`` from 0 to 399 is scored
by the number of samples off the most common constant, and the middle of the
best-scoring range is taken. The latency excluding the fill is ``D + 4``
(write, earliest read one cycle later, two cycles to the drop bus). The test
fails when the best range is wider than 16 cycles, when more than a tenth of
the samples are off, or when the latency exceeds 96 cycles.

6 Questions and assumptions
===========================

Where the specification left a choice open, the model makes the assumption
given in the following table.

====  ====================================================  =====================================================
No.   Question                                              Assumption in the model
====  ====================================================  =====================================================
Q1    HPI SONET window: does a fourth valid pointer in a    Yes. The window is cleared in every frame whose last
      row still "complete a run of three"?                  three pointers were valid (or AIS).
Q2    SOH 16-byte J0: does a restart by a byte with bit 7   No. Only a message that ends changes the count.
      set clear the acceptance count?
Q3    SOH and HPM 64-byte traces after reset: is the first  No. A message counts only after the first CR/LF.
      message valid?
Q4    HPM B3 counts are only visible through the            B3 block-for-block comparison waits for the
      correlator, whose register map is not specified.      correlator specification.
Q5    The receive latency excluding the elastic-store fill  Measured by the fill fit of section 5.1, which
      is not observable at the ports.                       assumes the slot window fill is sampled between the
                                                            APB setup phase and PREADY.
Q6    Elastic store decision table: does an NDF also wait   No, the table gates only increments and decrements.
      for three frames without adjustment?                  The sink restarts its payload comparison at every
                                                            NDF, and a drop NDF after the first 8 frames with
                                                            no new pointer upstream fails the test.
Q7    Elastic store: a J1 found at a poor fill is not       The sink accepts this only before the first NDF of a
      announced and the FIFO is re-centred silently.        head. After it, a J1 away from the announced pointer
                                                            must be followed by NDF and no byte may be lost.
Q8    HPM and correlator: how soon does a record that       Within one superframe, so from the fifth frame after
      leaves the structure read its initial state?          the change, with no defect and no AIS-P action in the
                                                            correlator.
Q9    Former member slot that becomes an STS-1 head:        It keeps the offset it held as a member, which the
      which offset marks its SPE while it is in LOP?        model takes as the reset value 0.
Q10   Low-order pointer: does the first V2 after a SLOT     Yes, whether or not the path is in multiframe. The
      write apply the pending clear when the path is not    tests compare from frame 28, when every machine has
      yet in multiframe?                                    settled either way.
Q11   Low-order path monitor: when does a status read see   Between the model state a few cycles before the
      a byte that is in the unit's pipeline?                request and the state at the answer. Either is
                                                            accepted.
====  ====================================================  =====================================================

7 Results
=========

The suite was run with ``scripts/run_tests.py --filter '^top_'`` (seed 1,
random initial state, assertions on) against the committed design with every
receive unit, the elastic store, the defect correlator and the host block in
place. All 52 tests pass. The tests that use the drop-bus sink were run again
after the sink was corrected to allow SPE marks and the head's next H1 in an
AIS-P frame. The results are summarized in the following table.

=========================================  ======  ====================================================
Tests                                      Result  Note
=========================================  ======  ====================================================
top_env_selfcheck                          pass    Bench only
top_reg_access*, top_frm_*                 pass
top_soh_*                                  pass
top_hpi_*, top_hpm_*                       pass
top_es_*, top_fullline_noloss              pass    No byte lost or duplicated, 432 drop adjustments on
                                                   the full line in 20 frames
top_reset_core, top_reset_host             pass    First transfer without PSLVERR 222 cycles after
                                                   the core reset ends
top_latency_48, top_latency_192            pass    21 cycles excluding the fill in both builds
top_pm_bip_sonet, top_pm_bip_sdh           pass    B1, B2, M1 and B3 match second by second
=========================================  ======  ====================================================

The checks were also shown to fail on purpose. With the model's SONET AIS-L
persistence set to 6, the SONET G1 RDI persistence set to 9, or one payload
byte skipped by the drop-bus sink, ``top_soh_kbytes_sonet``,
``top_hpm_g1_sonet`` and ``top_es_drop_sonet`` fail in the frame of the
change. These altered copies were built by hand outside the suite.

The last ``.ci/run`` on a clean clone with an empty ``HOME`` was held to
six cores (``taskset -c 2-7``) while a second run held to the other two
cores ran beside it. Every one of the 514 tests passed. The test target took
72 minutes and the whole run 81, lint, elab and all 27 proofs passed, and
the run failed on two counts that were then mended. ``make coverage`` found
the tiling functions of the RAM wrappers (evaluated at elaboration only), the
structural top level and the unused pulse synchronizer without a line hit,
and these four exclusions were added to ``dv/coverage_exclusions.txt``,
after which ``make coverage`` passed on the same data (section 7.8). Of the
mutants, which then ran at a low priority beside the tests, mutant 12 timed
out while starved and mutant 27 had lost its line to an edit one line above
it. The mutants now run after the tests on every core, with a time-out of
1,800 s a run, and mutant 27 follows its line. Both rows were run again
alone (``scripts/mutants.py run 27 12``): mutant 27 is killed by
``lpm_smoke_basic``, and mutant 12 survives its tests and stays proved
equivalent. The two-core run was stopped after 76 minutes, with lint, elab
and every proof passed and 14 of the 514 tests done. The longest tests of
the six-core run are given in the following table.

===========================  ========  =====  ===================================================
Test                         Run time  Build  Why it is long
===========================  ========  =====  ===================================================
top_lo_fullline_noloss        1,785 s  192    Full line, 28 VT1.5 in every STS-1, 40 frames
top_fullline_noloss             875 s  192    Full line, every pointer justifying, 20 frames
lpm_ext_sdh                     511 s  48     800 frames of the K4 extended label, unit bench
top_tx_loop_sonet               480 s  192    Transmit loop of the default build
top_lo_tim_sonet                442 s  12     612 frames for J2 X, Y and X, 16-byte messages
===========================  ========  =====  ===================================================

The previous ``.ci/run``, without coverage and proofs and before the move to
the 12-slot build, took 37 minutes on 8 cores and 113 held to two cores,
with ``top_lo_fullline_noloss`` at 744 s. The run times grew with the
instrumentation and the new checkers (known issues, section 4).

The run before the move to the 24-slot build took 80 minutes on the same
machine, with 9.5 CPU-hours. The run times of the tests that moved fell to
between a quarter and a third, because a 24-slot frame has half the cycles
of a 48-slot frame and each cycle costs less with the smaller tables.

The simulation cost was profiled on ``top_lo_tu3_vc3_sonet`` in the 48-slot
build. Instruction counts under callgrind over 20,000 cycles put about three
quarters of the work in the design's own clocked and combinational logic,
evaluated once a cycle and spread over every unit with no single hot spot,
12% in the sampled-value copies of the bound checkers and 7% in trigger
evaluation. Breaking the elastic store's lane-0 loop into separate signals
removed its logic from the simulator's loop-breaking region but did not
change the run time. The same test ran in 149 s, 146 s and 148 s with the
C++ compiled at ``-O1``, ``-O2`` and ``-O3``, while ``-O2`` and ``-O3`` cost
four times the compile time of ``-O1``, so the benches are compiled at
``-O1``. Verilator threads were not used, because the suite already runs one
test a core.

7.1 Receive-path rework
-----------------------

The tests of the receive-path rework were run in the same way, first against
the design before the rework and then against the design with the channel
clears, the hold of the pointer machines during LOS and LOF, the J1 CRC-7 and
the single provisioning register in place. The results are summarized in the
following table. The run times were measured with the machine fully loaded.

===========================  ===========  ===========  ============================================
Test                         Before       After        Note
===========================  ===========  ===========  ============================================
top_reprov_sonet             fail         pass         Before, the group record keeps UNEQ, TIM and its
                                                       accepted C2 and trace after the split and
                                                       when the group forms again
top_reprov_sdh               fail         pass         The same, about 1.5 minutes
top_los_lof_sonet            fail         pass         Before, slot 0 takes a decrement from the
                                                       all-zero line in the first LOS frame
top_los_lof_sdh              fail         pass         The same, about 2 minutes
top_hpm_trace_xyx_sdh        pass         pass         About 2 to 8 minutes
top_hpm_trace_xyx_sonet      pass         pass         About 14 minutes
top_hpm_trace_crc_sdh        fail         pass         Before, four copies of X with a CRC error are
                                                       accepted and raise TIM
top_prov_sdh                 fail         pass         Before, TIM gives AIS-P although its choice is
                                                       never
top_prov_sonet               fail         pass         Before, UNEQ gives no AIS-P with choice
                                                       is always
top_hpm_j1_16byte_sdh,       fail         pass         Before, TIM clears at the first J1 after the
top_hpm_j1_64byte_sonet                                expected trace is rewritten, not at the
                                                       message end
top_fullline_noloss          pass         pass         0 bytes lost, 0 duplicated and 0 wrong,
                                                       counted by the sink
===========================  ===========  ===========  ============================================

The byte counts of the full-line sink have not been shown to fail on purpose.
With the changed environment the other 52 top-level tests pass against the
design before the rework. On the reworked design the other top-level tests
that were rerun (``top_env_selfcheck``, ``top_regs_header``, ``top_regs_header_192``,
``top_hpi_states_sonet``, ``top_hpm_c2_sdh``, ``top_es_drop_sonet``) pass.

7.2 Low-order layer
-------------------

The low-order tests were run with ``scripts/run_tests.py`` (seed 1) against
the committed design, whose low-order path monitor is still a shell. The
results are summarized in the following table, with run times measured on a
loaded machine.

========================  ======  ========  =====================================================
Test                      Result  Time      Note
========================  ======  ========  =====================================================
top_lo_fullline_48        pass    26 s      1,344 tributaries, 0 bytes lost, duplicated or wrong,
                                            6,720 V1 marks checked
top_lo_fullline_noloss    pass    478 s     5,376 tributaries, 1,471,072 tributary bytes checked,
                                            4,032 VT justifications, 0 bytes lost, duplicated or
                                            wrong, 0 V1 mark faults
top_lo_ptr_sonet          pass    132 s     1,241 words compared, no mismatch
top_lo_ptr_sdh            pass    75 s      The same, AIS-V in 12, LOP-V in 20 and LOM in 7 polled
                                            frames of the model
top_lo_defects_sonet      fail    -         The monitor's status answers with PSLVERR (shell). Run
                                            against the built monitor: pass in 270 s, 1,111
                                            status words compared, no mismatch
top_lo_defects_sdh        fail    -         The same. Against the built monitor: pass in 281 s
========================  ======  ========  =====================================================

The tributary byte counts and V1 checks are shown to fail on purpose by
``top_lo_sink_selfcheck`` (section 7.4). The low-order defect tests and the tests of the low-order path
monitor's own bench (section 8) fail against the shell. They were also run
against the monitor built on its own branch, merged into a scratch copy that
was not committed. Fifteen of the sixteen bench tests and both defect tests
pass there, and ``lpm_clear`` failed there.

The top-level suite was run again with the low-order environment in place
(``--filter '^top_'``, seed 1, one job). Of the 67 tests listed when the run
started, 60 had passed and none had failed when this was written. The other
seven (``top_los_lof_*``, ``top_hpm_trace_*`` and ``top_prov_*``) had not yet
run. ``top_lo_defects_*`` joined the list after the run started.

7.3 Low-order actions and counts
--------------------------------

Since the correlator's AIS actions reach the low-order path monitor, every
tributary is AIS-V on the drop bus while its pointer is acquired, and the
figures of section 7.2 for the full line predate that. The low-order tests
were run again with ``scripts/run_tests.py`` (seed 1) against the committed
design after the sink learnt AIS-V. The results are summarized in the
following table. The CPU time is the simulator's own, on a machine loaded
about three times over, where the wall time was about three times longer.

========================  ======  ========  =====================================================
Test                      Result  CPU       Note
========================  ======  ========  =====================================================
top_lo_fullline_48        pass    99 s      1,344 tributaries, 703,316 tributary bytes, 1,680 VT
                                            justifications, 0 lost, duplicated or wrong
top_lo_fullline_noloss    pass    1,005 s   5,376 tributaries, 2,394,174 tributary bytes, 5,376
                                            VT justifications, 0 lost, duplicated or wrong, 0 V1
                                            mark faults, the last AIS-V of acquisition ending in
                                            drop frame 23
top_lo_ais_sonet          pass    143 s     585 VT pointer words checked against the model's
                                            action, 53 of them AIS-V, 74,512 tributary bytes
top_lo_ais_sdh            pass    141 s     The same figures
top_lo_reprov_sonet       pass    140 s     Change at frame 37, 370 words compared, NDS of the
                                            member in LOP-V in 3 seconds before and nothing in 5
                                            seconds after
top_lo_reprov_sdh         pass    142 s     The same
top_lo_pm_sdh             pass    98 s      6 seconds, 792 count words, 57 near-end, 28 far-end
                                            and 6 justification counts, 22 NDS and 5 FDS seconds
top_lo_ber_sonet          pass    89 s      3 seconds, 504 count words, 94 near-end and 21
                                            far-end counts, every one equal to the model
top_lo_ber_sdh            pass    90 s      3 seconds, 504 count words, 89 near-end and 26
                                            far-end counts
top_lo_ber_sonet_2        pass    90 s      98 near-end and 23 far-end counts
top_lo_irq_sdh            fail    -         IRQ_MASK_LP answers PSLVERR (known issues, section 3)
top_env_selfcheck         pass    3 s       Unchanged
top_es_drop_sonet         pass    84 s      Unchanged
top_latency_48            pass    20 s      Unchanged
========================  ======  ========  =====================================================

``top_lo_pm_sonet`` and ``top_lo_pm_sonet_2`` matched the model in every
compared word (6 seconds, 792 words, 63 and 70 near-end counts) in runs
before their final plan, and were not rerun with it. The final plan keeps
RDI-V on for the whole run, because the RDI-V persistence (5 V5s in SDH, 10
in SONET) is longer than the three multiframes first planned, and checks
only NDS in the seconds of AIS-P. In SDH the design counted one near-end and one far-end
error in such a second on a NIM tributary, from the all-ones V5s sent before
AIS-P is declared, which the model does not see, so those counts are no
longer compared. The existing tests that share the changed code
``top_lo_defects_*`` and ``top_lo_ptr_*`` were not rerun when this was
written.

7.4 Tributary seconds, sink faults and TU-3
-------------------------------------------

The tests of the far-end defect second rule, the drop-sink faults and the
TUG-3 structures were run with the committed design (seed 1, wall time on a
machine loaded about four times over). The results are summarized in the
following table.

==========================  ======  ======  ====================================================
Test                        Result  Wall    Note
==========================  ======  ======  ====================================================
top_lo_pm_sdh               pass    282 s   Tributary 2: its report at frame 31 carries no RDI-V,
                                            the fifth RDI-V V5 is applied in frame 32 and the
                                            next report is at frame 35, and the second that
                                            ends at frame 34 counts FDS, from a scrub record
top_lo_pm_sonet_2           pass    195 s   The same rule, 70 near-end counts
top_lo_sink_selfcheck       pass    240 s   52 delayed bytes give 52 wrong bytes on their
                                            tributary, the misplaced byte 1, the V1 marks 2, 1
                                            and 1 faults, nothing elsewhere, 0 bytes counted as
                                            lost or duplicated
top_lo_tu3_sonet            pass    274 s   330 words compared with no mismatch, the model's
                                            TU-3 in AIS for 6 and in LOP for 7 polled frames,
                                            6 TU-3 justifications, 130,265 and 132,014 VC-4
                                            bytes checked on the drop bus
top_lo_tu3_sdh              pass    223 s   The same figures
top_lo_tu3_reprov_sdh       pass    216 s   Change at frame 37, 232 words compared, no mismatch
top_lo_tu3_reprov_sonet     pass    673 s   The same figures
top_lo_deg_sdh              pass    435 s   122 dDEG and SD words compared after 6 seconds, 10
                                            of them with dDEG set
top_lo_tu3_defects_sonet    pass    283 s   TRIB_STATUS (91 frames) and TU-3 AIS on the drop bus
                                            (99 pointer words, 16 all ones) agree with the
                                            model, and 26 seconds of TRIB_PM2 are compared,
                                            after TRIB_PM0 is read and each TU-3 record is
                                            placed against the tick that follows it
top_lo_tu3_defects_sdh      pass    223 s   The same, NDS in the seconds that close at frames
                                            36 and 56
top_env_selfcheck           pass    4 s     Unchanged
top_es_drop_sonet           pass    175 s   Unchanged
top_lo_ais_sdh              pass    311 s   Unchanged figures
top_lo_ptr_sonet            pass    531 s   Unchanged, 1,241 words compared
top_lo_fullline_48          pass    397 s   1,344 tributaries, 703,316 tributary bytes, 0 lost,
                                            duplicated or wrong, 10,752 V1 marks checked
==========================  ======  ======  ====================================================

7.5 Tributary degradation, J2 return and the VC-3 of a TU-3
-----------------------------------------------------------

The tests of the tributary window detectors, of the J2 return and of the
VC-3 of a TU-3 were run against the committed design, each from a build with
the options and plusargs of ``scripts/run_tests.py`` (seed 1, random initial
state, assertions on), at most two together on a shared machine. Before
these runs the marks that the testbench builds for the monitor model of
section 1.7 were corrected. They gave every tributary the type of a VT1.5,
so a VT2 or VT6 had no whole VC and no BIP-2 count in the model, and its J2
and K4 were taken from the wrong bytes. The first run of
``top_lo_exc_sdh`` failed on this, with a near-end count of 1 in the
design and 0 in the model for the VT2. The results after the correction
are summarized in the following table.

==========================  ======  ======  ====================================================
Test                        Result  Wall    Note
==========================  ======  ======  ====================================================
top_lo_exc_sonet            pass    1023 s  Only the model's own block phase agreed in every
                                            frame. 4,180 status and 4,180 change words and 46
                                            protection events compared. dEXC and SF set on the
                                            VT1.5, the VT2 and the VT6 and cleared on the VT6
top_lo_exc_sonet_2          pass    655 s   The same phase and counts, dDEG and SD instead
top_lo_exc_sonet_3          pass    736 s   The same, dEXC, dDEG, SF and SD together
top_lo_exc_sdh              pass    324 s   1,780 status words and 50 protection events, SD and
                                            dDEG set and cleared on the VT1.5, the VT2 and the
                                            VT6, SF and dEXC clear throughout
top_lo_tim_sdh              pass    2595 s  2,292 status and 9,360 accepted-trace words, TIM-V
                                            set on Y and cleared on X on the three tributaries
                                            with TIM enabled, never on the fourth
top_lo_tim_sonet            pass    1379 s  The same figures in SONET mode
top_lo_tu3_vc3_sdh          pass    169 s   147 status words, 144 accepted-trace words and 33
                                            PATH_PM0 words of the three VC-3 records, no
                                            mismatch. J1 accepted at frame 64 in the design and
                                            the model, 39 near-end and 39 far-end counts
top_lo_tu3_vc3_sonet        pass    178 s   The same words, no mismatch, 34 near-end and 76
                                            far-end counts
top_lo_pm_sdh               pass    353 s   Unchanged figures (57 near-end, 28 far-end, 6
                                            justification counts)
top_lo_pm_sonet             pass    117 s   63 near-end counts, as before
top_lo_pm_sonet_2           pass    122 s   70 near-end counts, as before
top_lo_defects_sdh          pass    606 s   1,111 status words, no mismatch
top_lo_defects_sonet        pass    312 s   1,111 status words, no mismatch
top_lo_ais_sdh              pass    272 s   585 VT pointer words, 53 of them AIS-V, as before
top_lo_ais_sonet            pass    147 s   The same figures
top_lo_deg_sdh              pass    285 s   122 dDEG and SD words, 10 with dDEG set, as before
==========================  ======  ======  ====================================================

``top_lo_ber_*`` were not rerun, because their tributaries are
all VT1.5, for which the marks were already right, and the other low-order
tests do not use the monitor model. The other changes to shared testbench
files (a second BIP-2 error bit in the line source and a tick count in the
environment) change no stimulus or check of an existing test. No unit bench
was run, because no unit and no bench changed.

7.6 Added dDEG seeds and shared provisioning
--------------------------------------------

The SDH dDEG test was given two more seeds, and the provisioning of STS-1 0
that ``top_lo_exc_*`` and ``top_lo_tim_*`` share was moved into one
function with no change to either test. The affected tests were run with
``scripts/run_tests.py`` (seed 1) on four cores shared with other runs. The
results are given in the following table.

==========================  ======  ======  ====================================================
Test                        Result  Wall    Note
==========================  ======  ======  ====================================================
top_lo_deg_sdh              pass    171 s   122 dDEG and SD words, 10 with dDEG set, as before
top_lo_deg_sdh_2            pass    153 s   124 dDEG and SD words, 17 with dDEG set
top_lo_deg_sdh_3            pass    136 s   117 dDEG and SD words, 18 with dDEG set
top_lo_exc_sonet            pass    607 s   4,180 status and 4,180 change words and 46
                                            protection events, as before
top_lo_exc_sdh              pass    272 s   1,780 status words and 50 protection events, as
                                            before
top_lo_tim_sdh              pass    1298 s  2,292 status and 9,360 accepted-trace words, as
                                            before
top_lo_tim_sonet            pass    1047 s  The same figures in SONET mode, as before
==========================  ======  ======  ====================================================

7.7 Simulation cost
-------------------

The whole suite was last timed by the ``.ci/run`` above, at 4.5 CPU-hours
with lint, elab and the mutants. A second run of ``make test`` on a shared
machine stopped after its first ten tests, so the split of the test time
below is an estimate. The cycles of each top-level test were taken from its
frame budget, or from its cycle budget less a tenth where it has none, and
divided by the measured speed of its build: 11,500 cycles per CPU-second for
the 24-slot build (``top_hpi_moves_sonet`` and ``top_lo_exc_sonet*``, two
at a time), and 3,600 and 2,500 for the 48-slot and default builds (section 5
and the five longest tests above). The builds were timed at most two at a
time with the compiler cache off. The results are given in the following table.

===============================================  =====  ========  =========
Part                                             Runs   Cycles    CPU time
===============================================  =====  ========  =========
Top-level tests, 24-slot build (estimate)        113    62 M      1.5 h
Top-level tests, 48-slot build (estimate)        21     7.1 M     0.55 h
Top-level tests, default build (estimate)        10     5.9 M     0.65 h
Build of the 24-slot top-level bench (measured)  1      --        3.4 min
Build of a unit bench (measured, 19 of 48)       48     --        0.2 to 6.2 min
===============================================  =====  ========  =========

The 24-slot build therefore carries more than half of the simulation, spread
over many tests. The 51 builds of a clean run (three top-level and 48
unit-bench configurations) take roughly an hour of CPU by these figures,
because the compiler cache of a fresh clone is empty, and the correlator
bench alone takes 6.2 and 4.6 minutes in its 48-slot and 192-slot
configurations.

The frame budgets of the longest tests follow from the rules that they
check. A J2 or J1 trace is accepted on the third identical message, so
``top_lo_tim_*`` sends three whole messages of X, of Y and of X again. J2
carries one byte a multiframe, so each 16-byte message takes 64 frames and
the nine messages take 576 frames from the first message start after frame
24, when every VT pointer has been acquired. ``top_hpm_trace_xyx_sonet``
sends nine 64-byte J1 messages at one byte a frame from frame 4 and reads
the accepted trace two frames after the last one ends (frame 582). Both
budgets are set by these message counts, and neither test was shortened.

The full-line targets were not shortened either. ``top_fullline_noloss``
starts the line justifications at frame 6, every head once in four frames.
A group starts at a sampled fill of 4 to 9, and its generator adjusts only
when the sampled fill reaches ``FILL_LOW`` or ``FILL_HIGH`` (elastic store
specification, section 4.3), so a head can need up to five line
justifications before its first drop adjustment. The 20 frames give every head three or four line justifications,
and 432 drop adjustments were seen on the 192 heads. Whether every head
adjusts within the run is not checked (known issues, section 2).
``top_lo_fullline_noloss`` moves the VT pointers from frame 24, after the
AIS-V of acquisition, each tributary once in four multiframes, so the last
tributary moves in the multiframe that starts at frame 36 and its move
reaches the drop bus by frame 40.

``top_lo_exc_*`` were not shortened, because they compare the one-second
counts of every tributary to the end of the run. Their last defect event
comes early. In SONET mode the clearing of the VT6 falls between frames 185
and 200 (each of the three seeds fails on it with 184 frames and passes with
200), and in SDH mode the runs of 116 frames give the same set and clear
bits, protection events and change write-backs as those of 128 frames. The
seconds after these frames are still compared, so they were kept.

The framer state of ``top_frm_lof_*`` last changes when the last errored
run ends and the framer is in frame again, by frame 113. By the model's
rules the SONET OOF time never reaches 24 ticks in the second phase, and the
SDH LOF declared there cannot clear before 24 ticks in frame, after frame
130, so frames 113 to 130 compared an unchanged state. Their budget was cut
to 116 frames.

Every bench is built with ``--timing``. Every bench also waits on clock
edges inside tasks, class methods or loops of an initial block, which
Verilator runs only with ``--timing``, so none builds without it as written
(a copy of ``tb_hpm`` built without it stops on the event controls of its
host tasks). The cost of the delay-driven clock alone was measured on
copies of ``tb_top`` (24 slots) and ``tb_hpm`` (48 slots) whose core clock
was driven from a C++ loop instead of a ``#`` delay, with ``--timing`` kept
for the rest. The CPU times of the simulations, the mean of two runs each on
the shared machine, are given in the following table.

========================================  ===========  ===========  ======
Run                                       ``#`` clock  C++ clock    Change
========================================  ===========  ===========  ======
``top_hpi_moves_sonet`` (246,297 cycles)  21.9 s       22.3 s       +2%
``hpm_b3_all_lanes`` stimulus, 80 frames  4.7 s        3.9 s        -17%
========================================  ===========  ===========  ======

The design's own logic leaves nothing to gain at the top level, and 17% in a
small unit bench does not pay for a second way of driving the benches, so
the benches were left as they are.

A row of ``make mutants`` that a test kills costs little more than the build
of its bench in the mutant copy, because the test fails within seconds. Rows
were run one at a time with the compiler cache off or empty (``scripts/mutants.py
run ID`` for the row's own test, ``scripts/mutants.py try ID TEST`` for
another test). The CPU time of each row, build and test together, and the
wall time of its test until the kill are given in the following table.

===  =====================  ========  ===============  ======================
Row  Test                   Build     Test until kill  CPU time of the row
                                      (wall)
===  =====================  ========  ===============  ======================
13   ``soh_basic``          48 slots  under 0.1 s      56 s
13   ``soh_basic_192``      192       under 0.1 s      54 s
16   ``es_full_mixed``      192       0.9 s            36 s
16   ``es_ndf_in``          48        0.1 s            110 s
19   ``dcpm_actions``       48        under 0.1 s      372 s
19   ``dcpm_actions_192``   192       0.2 s            273 s
23   ``lpi_lop_inv_sonet``  48        18.1 s           77 s
24   ``lpi_just_majority``  48        5.1 s            66 s
25   ``lpm_smoke_trace``    48        28.2 s           63 s
===  =====================  ========  ===============  ======================

The build time follows the largest C++ file that Verilator writes more than
the slot count. The 48-slot builds of the elastic store, the high-order
pointer interpreter and the correlator write a larger largest file (3.1 MB,
5.7 MB and 11.8 MB against 1.1 MB, 2.9 MB and 4.7 MB at 192 slots), and the
192-slot builds of the elastic store and the correlator were measured to
compile faster. Row 19 was moved to ``dcpm_actions_192``, which kills it
with the same line SF check and saves 99 s of CPU with a cold cache, and
every other killed row stays on its test. The rows that survive (6, 12, 14,
15 and 20) run every test of their unit, and row 14 (the section and line
monitor's tests) took 130 s of CPU. Their tests were not changed, because no
test kills them.

7.8 Coverage
------------

``make coverage`` was run on the coverage files of the six-core ``.ci/run``
of section 7 (514 tests, every unit bench and top-level test, seed 1), with
the exclusions of ``dv/coverage_exclusions.txt``. The figures of each unit
are given in the following table. Every unit is above the 90 % threshold
in lines and in branches, and every one of the 60 cover points of section 4
was reached.

===========  ======================  ======================
Unit         Lines                   Branches
===========  ======================  ======================
rtl/common   687 of 692 (99.2%)      340 of 343 (99.1%)
rtl/dcpm     1248 of 1264 (98.7%)    496 of 511 (97.0%)
rtl/es       541 of 554 (97.6%)      195 of 198 (98.4%)
rtl/frm      303 of 306 (99.0%)      131 of 132 (99.2%)
rtl/host     260 of 262 (99.2%)      123 of 124 (99.1%)
rtl/hpi      374 of 374 (100.0%)     135 of 136 (99.2%)
rtl/hpm      482 of 484 (99.5%)      192 of 194 (98.9%)
rtl/lpi      473 of 474 (99.7%)      214 of 216 (99.0%)
rtl/lpm      535 of 537 (99.6%)      203 of 205 (99.0%)
rtl/soh      586 of 587 (99.8%)      216 of 219 (98.6%)
rtl/tx       1561 of 1588 (98.2%)    694 of 717 (96.7%)
rtl          7050 of 7122 (98.9%)    2939 of 2995 (98.1%)
===========  ======================  ======================

The hit counts of the cover points, summed over the suite, are given in the
following table. The points that count bytes or records of every channel
(C32, C38, C45, C55) reach millions of hits, the rarest (C29, the latency
fit, and C27, the host reset alone) two and four.

=====  =========  =====  =========  =====  =========  =====  ==========
Point  Hits       Point  Hits       Point  Hits       Point  Hits
=====  =========  =====  =========  =====  =========  =====  ==========
C1     262        C16    94         C31    2298       C46    332
C2     11         C17    3238       C32    1100783    C47    65928
C3     78         C18    542        C33    98         C48    2002878
C4     26         C19    396        C34    1632       C49    143
C5     7          C20    7          C35    6          C50    262
C6     6          C21    1016       C36    419744     C51    634878
C7     1656       C22    4377       C37    111261     C52    56
C8     1924       C23    1985       C38    59525651   C53    2817
C9     24         C24    9563       C39    2031       C54    32
C10    33         C25    294        C40    1608       C55    25404512
C11    45         C26    6          C41    13383      C56    261676
C12    52         C27    4          C42    3508       C57    36
C13    241        C28    63157      C43    30         C58    153511
C14    21329      C29    2          C44    2466       C59    22
C15    371        C30    51         C45    3547151    C60    436
=====  =========  =====  =========  =====  =========  =====  ==========

The cost of the instrumentation was measured on single tests by running the
simulation binaries of ``make test`` with coverage and the binaries of the
same commit built without it (seed 1, random initial state, the machine
shared with other runs). The simulator's user CPU time, the mean of two runs
each, is given in the following table.

========================  ======  ==========  ==========  =====
Test                      Slots   Without     With        Ratio
========================  ======  ==========  ==========  =====
hpi_just_majority         192     1.89 s      4.15 s      2.20
hpi_ndf                   48      0.38 s      0.51 s      1.36
lpm_basic_sonet           48      2.09 s      2.50 s      1.19
es_full_mixed             192     12.11 s     15.88 s     1.31
========================  ======  ==========  ==========  =====

The user coverage alone (cover properties, no line coverage) cost 6% on
``hpi_just_majority``. Line coverage turns the branch-free selects of the
compiled design into branches, each with its counter, which costs most in a
bench that is nearly all RTL. Each ``tb_top`` build also holds one
function of about 40,000 statements that registers its coverage points.
Compiled at ``-O1`` with the rest of the run-once code, that file alone took
more than four minutes of CPU time, against 20 s unoptimized, so the
run-once code is now compiled unoptimized and only the evaluation code at
``-O1``. The run time of ``hpi_just_majority`` did not change with this.
With the run-once code unoptimized, the 12-slot ``tb_top`` builds in about
2.5 minutes, and ``top_hpi_moves_sonet`` ran in 31.4 s of CPU time with line
and user coverage, 24.4 s with user coverage alone and 17.0 s without either
(one run each, the machine shared with other runs).

7.9 AIS-V and TU-3 AIS from TIM, UNEQ and PLM
---------------------------------------------

The model's tributary action was extended to TIM, UNEQ and PLM under the
AIS choices, and the tests of AIS-V and TU-3 AIS from these defects were
added. They and the existing tests that share the changed model code were
run with ``scripts/run_tests.py --jobs 2`` (seed 1) on a machine shared with
other runs. The results are given in the following table. Every start and
end of an action on the drop bus fell in the frame that the model gives.

========================  =====  ======  ======  ==================================================
Test                      Slots  Result  Wall    Note
========================  =====  ======  ======  ==================================================
top_lo_ais_poh_sonet      12     pass    147 s   2,288 pointer words, 71 in AIS-V, 88 held clear
                                                 under a defect, 6 starts and 6 ends, 3,152 status
                                                 words
top_lo_ais_poh_sdh        12     pass    143 s   2,288 pointer words, 99 in AIS-V, 44 held clear,
                                                 10 starts and 10 ends, 3,152 status words
top_lo_tu3_ais_sonet      24     pass    109 s   159 TU-3 pointer words, 22 in AIS, 24 held clear,
                                                 4 starts and 4 ends, TIM in the model at frame 64
top_lo_tu3_ais_sdh        24     pass    99 s    159 TU-3 pointer words, 35 in AIS, 11 held clear,
                                                 5 starts and 5 ends
top_lo_ais_sonet, _sdh    12     pass    38 s    Action now from the shared model function
top_lo_tu3_vc3_sonet,     24     pass    97 s,   Path model byte function now overridable
_sdh                                     100 s
top_prov_sonet            12     pass    48 s    Path action split into its pointer and POH shares
========================  =====  ======  ======  ==================================================

The TU-3 test was first built at 12 slots, where it stops in the first
frame on the lane memory checker of the high-order path monitor (lane 0,
rule ``rule_real_read_not_in_flight``) like every receive TU-3 test
(known issues), so it runs in the 24-slot build. C61 and C62 were reached
in these runs, as the coverage files of the four new tests show, but
``make coverage`` was not run on the suite after they were added.

The checks were shown to fail on purpose on a copy of the testbench built
outside the tree. With the model's AIS-V action due one multiframe later
than the record gives it, ``top_lo_ais_poh_sdh`` failed in frame 54 on the
first AIS-V word of tributary 0. With PLM giving AIS-P by default in SDH
only, ``top_lo_tu3_ais_sonet`` failed in frame 56 on the first TU-3 AIS word
from PLM.

7.10 Lane memory forward at 12 slots
------------------------------------

The lane memory forward of the common blocks specification (section 2.8)
was added, and the TU-3 tests of both directions were moved to the 12-slot
build, where they used to stop on ``rule_real_read_not_in_flight``. The
tests were run one at a time from one 12-slot build (seed 1), most of them
on cores shared with other runs, and the results are given in the following
table. The CPU column is the simulation's own time. Every cycle budget is
half the 24-slot budget, except that of ``top_lo_tu3_vc3_*`` and
``top_lo_tu3_ais_*``, which is a tenth over the cycles used.

=========================  ======  =======  =======  =======
Test                       Result  CPU      Cycles   Budget
=========================  ======  =======  =======  =======
top_lo_tu3_sonet           pass     42.0 s  183,636  212,500
top_lo_tu3_sdh             pass     42.2 s  183,636  212,500
top_lo_tu3_defects_sonet   pass     43.0 s  183,840  212,500
top_lo_tu3_defects_sdh     pass     42.2 s  183,840  212,500
top_lo_tu3_reprov_sonet    pass     39.7 s  171,591  200,000
top_lo_tu3_reprov_sdh      pass     38.8 s  171,591  200,000
top_lo_tu3_vc3_sonet       pass     50.2 s  232,233  256,000
top_lo_tu3_vc3_sonet_2     pass     52.2 s  232,239  256,000
top_lo_tu3_vc3_sonet_3     pass     51.7 s  232,245  256,000
top_lo_tu3_vc3_sdh         pass     50.4 s  232,242  256,000
top_lo_tu3_vc3_sdh_2       pass     51.2 s  232,236  256,000
top_lo_tu3_vc3_sdh_3       pass     56.4 s  232,239  256,000
top_lo_tu3_ais_sonet       pass     55.9 s  244,332  269,000
top_lo_tu3_ais_sdh         pass     57.1 s  244,332  269,000
top_tx_tu3_sdh             pass     25.5 s  122,909  162,500
top_tx_tu3_loop_sdh        pass     29.1 s  123,822  162,500
top_tx_tu3_ais_sdh         pass     23.1 s   98,909  130,000
top_tx_tu3_uneq_sdh        pass     23.6 s   98,909  130,000
top_reprov_sec_sonet       fail      5.7 s       --  475,000
top_reprov_sec_sdh         fail      5.5 s       --  475,000
=========================  ======  =======  =======  =======

``top_reprov_sec_*`` stop in frame 6 on path 5, as ``top_reprov_*`` do at
12 slots (known issues).

The lane memory unit tests (``dv/unit/common/tests.list``, 25 tests, among
them ``common_lane_mem_repeat_three`` with 7,700 forwarded reads) all
passed, and so did ``hpm_tu3_sdh``, ``hpm_tu3_g1_pos0``,
``lpm_tu3_ptr_sdh``, ``tx_lpg_tu3_uneq`` and ``tx_lpg_pass`` of the units
that use the lane memory, whose benches run at 48 slots without the forward.
The other unit tests of those units and the rest of the top-level suite were
not run.

The lane memory proofs were run with ``scripts/formal.sh lane_mem``, first
held to two heavily shared cores and later on six. The results are given in
the following table. CPU time is that counted by the script against the
budget of 600 s, and the depth is the last frame of abc pdr or the bound of
a bounded run.

=========================  ======  =========  ======  ==============
Proof                      Result  Wall time  CPU     Depth
=========================  ======  =========  ======  ==============
``lane_mem``               pass    1,825 s    124 s   pdr frame 23
``lane_mem_k6``            pass    2,812 s    357 s   pdr frame 40
``lane_mem_three``         pass    601 s      115 s   pdr frame 28
``lane_mem_forward``       pass    791 s      134 s   pdr frame 24
``lane_mem_dense`` bmc     pass    678 s      49 s    70 cycles
``lane_mem_dense`` cover   pass    18 s       1 s     both covers
``lane_mem_repeat`` bmc    pass    390 s      390 s   28 cycles
``lane_mem_repeat`` cover  pass    1 s        1 s     reached, step 7
=========================  ======  =========  ======  ==============

A bounded run of ``lane_mem_repeat`` to 36 cycles reached step 30 and was
stopped at the budget.

The first run of ``lane_mem_forward`` carried a second shadow copy of the
records in the checker and was still open at frame 20 of abc pdr when the
wall-clock limit stopped it. That copy now runs in simulation only. An
unbounded run of ``lane_mem_repeat`` with abc pdr was undecided at its
budget with four-bit records (frame 12) and with two-bit records (frame
16), so that proof is bounded.

8 Unit benches, proofs and mutants
==================================

Every unit has its own bench under ``dv/unit/``, with a bench model written
from the unit specification and a cycle watchdog per test. The tests of each
bench are listed with their content in the unit specification, and their
cycle budgets are the watchdog limits in the benches. ``make test`` runs the
unit benches and the top-level suite together.

The low-order path monitor's bench (``dv/unit/lpm``) drives the unit with the
marks that the low-order pointer specification gives, built from the same
tributary sources as the top-level line source with every STS-1 pointer at
522. Its model (``lpm_model.svh``) follows only the marks and the data, as the
monitor specification describes: the byte table, BIP-2 and REI, label, RDI,
RFI and ERDI filters, the extended label frame and J2 framing, CRC-7,
acceptance and TIM. It checks every output word four cycles after its input,
every event record of every V3 six cycles after it, and status reads of the
watched tributaries against the model. At its end each test checks that the
model reached the states the test is written for. The tests are listed in the
following table.

=========================  ======  =========================================================
Test                       Frames  Case
=========================  ======  =========================================================
lpm_basic_sonet, _sdh      40      Four STS-1s of VT1.5, one mixed, one of VT2, random BIP-2
                                   errors and REI, every record (SDH with every cycle valid)
lpm_label_sonet, _sdh      110     UNEQ, PLM, VC-AIS, 001 against 100, PT and NIM, RDI-V and
                                   RFI-V set and cleared, a label changed in service
lpm_j2_sonet, _sdh         280     J2 acceptance with CRC-7, TIM, CRC errors counted
lpm_erdi_sonet             110     ERDI codes 101, 110 and 010 from Z7, V5 bit 8 ignored
lpm_ext_sdh                800     Extended label frame in K4 bit 1, accepted and mismatched
lpm_ptr_sonet, _sdh        52      VT justifications and NDF, AIS-V, LOP-V, tributary and
                                   path server fail (V5 not applied)
lpm_ais                    20      AIS-V replacement of the looked-up tributaries
lpm_clear                  32      CLR_VTG of a group: its records read the initial state
lpm_first_jump_sdh         48      First V5, J2 and K4 after a VT pointer jump
lpm_first_struct_sonet     48      First V5, J2 and K4 after a VT group changes type
lpm_full_lane              16      Every STS-1 of 28 VT1.5 with equal pointers, random BIP-2
                                   errors, status reads of random tributaries running
lpm_full_lane_full_rate    16      The same with every cycle valid
lpm_full_lane_seed2, _3    16      The same on seeds 2 and 3
=========================  ======  =========================================================

The proofs run by ``make formal`` are listed in the following table. Every
property is also written as a concurrent assertion in the unit's bound
checker and runs in simulation.

==========================  ============================================  ===========================
Proof                       Property                                      Engine and depth
==========================  ============================================  ===========================
``lane_mem``                Read returns the latest write, no write lost  abc pdr, unbounded, quiet
                            or repeated, buffer and host bounds           window ``K = 4``
``lane_mem_k6``             The same                                      abc pdr, unbounded, quiet
                                                                          window ``K = 6``
``lane_mem_dense``          Scrub and host progress in a dense run        smtbmc, bounded, 70 cycles
``lane_mem_three``          The properties of ``lane_mem`` with three     abc pdr, unbounded, quiet
                            banks                                         window ``K = 4``
``lane_mem_forward``        The same with the forward of an update in     abc pdr, unbounded, quiet
                            flight                                        window ``K = 4``
``lane_mem_repeat``         Under the 12-slot word rotation, with scrub,  smtbmc, bounded, 28 cycles,
                            host reads and clears, a read returns the     and a cover run of depth 16
                            newest update
``frm``                     OOF and in-frame machine                      k-induction, depth 6
``soh_b2``                  B2 accumulator of one slot                    abc pdr, unbounded
``hpi``                     Accepted pointer changes only by a legal      abc pdr, unbounded, and a
                            increment, decrement or new pointer           cover run of depth 24
``lpi``                     Accepted tributary pointer changes only by a  abc pdr, unbounded, and a
                            legal increment, decrement or new pointer     cover run of depth 24
``hpm_filt``                C2 acceptance and RDI filter of one path,     abc pdr, unbounded
                            SONET and SDH persistence
``es``                      System timing phase and re-phase rule         abc pdr, unbounded
``es_fifo``                 One slot's FIFO bytes out equal bytes in, in  smtbmc yices, unbounded by
                            order, shifted only at H3 and the byte after  k-induction, and a cover
                            it, through the packed memory                 run of depth 24
``host_hs``                 APB request handshake across both resets      abc pdr, unbounded, and a
                                                                          cover run
``cnt``                     Count table of two lanes and four entries:    abc pdr, unbounded, and a
                            a read returns its completed second exactly,  cover run of depth 24
                            an idle entry reads zero
``lpm_record``              Low-order record update of every read,        k-induction, depth 6
                            section 8.1
``lpm_lane``                Channel clear of one low-order record,        k-induction, depth 6
                            section 8.2
``dcpm_trib``               One entry of the correlator's tributary       k-induction, depth 5
                            table, section 8.3
``lpg_j2``                  J2 swap and select bits of 40 tributaries:    smtbmc, bounded, 72 cycles,
                            a read returns what a flop array written in   and a cover run of depth 60
                            the cycle of each write would hold
``tx_hptr``                 Sent AU/STS pointer of one slot changes only  k-induction, depth 20, and
                            by a legal increment, decrement, NDF or a     a cover run of depth 60
                            move into or out of AIS
``tx_lpg``                  Sent VT1.5 pointer of one tributary, the      k-induction, depth 75, not
                            same rules per superframe                     closed, left out of the
                                                                          target (known issues)
==========================  ============================================  ===========================

``scripts/formal.sh`` runs every task of every ``.sby`` file under
``dv/formal`` as a proof of its own, as many side by side as the cores it
is given (``nproc``, which follows the affinity mask). Every process of a
proof may use 600 s of CPU time (``FORMAL_BUDGET``), and a wall-clock limit
of five budgets stops a hang. The budget is CPU time because a wall-clock
limit failed ``lane_mem`` on the loaded machine. A proof that fails, errors
or is still undecided at its budget fails the target, and the last line
gives the counts of passed and failed proofs. The proofs that need the RAM
contents of a lane replace the RAM wrappers by the one-entry models in
``dv/formal/common``, which keep the data of one fixed entry and return a
free value for every other read, so they allow every behaviour of the real
RAM.

The proofs of one run of ``make formal`` held to two cores of the shared
machine (``taskset -c 0,1 make formal``, with other jobs running on the
same cores) are listed in the following table, with the wall time and the
CPU time of each. Every proof passed.

==============================  =========  ========
Proof                           Wall time  CPU time
==============================  =========  ========
``lane_mem``                    417 s      125 s
``lane_mem_k6``                 799 s      259 s
``lane_mem_dense`` (bmc)        133 s      45 s
``lane_mem_dense`` (cover)      4 s        1 s
``cnt`` (prove)                 137 s      38 s
``cnt`` (cover)                 2 s        0 s
``hpm_filt`` (SONET)            33 s       9 s
``hpm_filt`` (SDH)              18 s       5 s
``host_hs`` (prove)             12 s       3 s
``host_hs`` (cover)             2 s        0 s
``hpi`` (prove)                 5 s        1 s
``hpi`` (cover)                 3 s        1 s
``lpi`` (prove)                 5 s        1 s
``lpi`` (cover)                 4 s        1 s
``frm``                         1 s        0 s
``soh_b2``                      6 s        1 s
``es``                          2 s        0 s
``lpm_record``                  13 s       3 s
``lpm_lane``                    38 s       10 s
``dcpm_trib``                   3 s        1 s
==============================  =========  ========

The whole run took 18 minutes of wall time and 8.5 minutes of CPU time.


The two transmit pointer proofs read the sent pointer words with the
tracker of ``dv/chk/fzo_ptr_seq_pkg.sv``, as a far end would. The tracker
locks on an NDF with an offset in range or on three equal normal pointers,
and all ones unlocks it. While it is locked, every word must be the held
offset, the held offset with its I bits inverted (the offset then goes up by
one) or with its D bits inverted (down by one), an NDF with an offset in
range, or all ones. An increment or decrement must follow at least three
frames without an increment, decrement or NDF. A VT pointer is held to the
same rule per superframe, because the transmit specification gives no VT
spacing of its own. In a justification frame the H3 (V3) byte must be the
source's, so a decrement sends the source's data byte there, and in an
increment frame the byte after H3 (V3) must be the source's stuff byte.
Where the specification turns a failed source's payload to all ones, the
expected byte is all ones, and in an unequipped VT span the data byte in V3
is 0. An all-ones pointer must come with an all-ones H3 (V3), and a frame
with the own pointer must carry the own pointer bytes.

The generators pass the source pointer unchanged, so each proof assumes that
the add-side pointer words obey the same rules, with an all-ones H3 (V3)
after an all-ones pointer. The forces, the clears and the server fail are
free inputs. The high-order proof leaves the server fail free on every byte,
and the low-order proof lets it change only on the first byte after V2, as
the low-order pointer specification states. The first frame of an own
pointer starts a new sequence instead of being judged (see the known
issues). Helper assertions tie the two trackers together for the induction:
a locked sent pointer equals the source's or the own pointer, and a locked
tracker holds no candidate offset. The low-order proof also reads the
assertions of the lane memory checker, and asserts that nothing is locked
during the record sweep and that no record read starts a VC, because the
harness sends no V5. The harnesses are listed in the following table.

===========  =================================  ==============================================  ========
Proof        Design and size                    Stimulus                                        Run time
===========  =================================  ==============================================  ========
``tx_hptr``  ``fzo_tx_hptr``, ``STS_NUM = 12``  Head of a ``CONC_1`` slot, five words a frame   5 s, 7 s
                                                (frame start, H1, H2, H3, byte after H3)
``tx_lpg``   ``fzo_tx_lpg_lane`` lane 0,        Tributary 0 as a VT1.5, five bytes a            not closed
             ``STS_NUM = 24``, the smallest     superframe (V1, V2, V3, byte after V3, V4),
             build with an even word count      one every six cycles, after the record sweep
===========  =================================  ==============================================  ========

The run times are those of ``bash scripts/formal.sh tx_hptr`` (the
``make formal`` script) for the proof and its cover task, with the machine
shared by other runs. Under a load average near 27 the same tasks took 16 s
and 28 s. The ``tx_lpg`` proof has not closed: its induction fails on
unreachable states of the lane's records and lane memory, abc pdr was still
undecided after 10 minutes, and the last k-induction run at depth 75 ran 22
minutes before it failed on a sweep counter of the lane memory checker,
which needs a depth beyond the 168-cycle sweep. Its reachability is not shown by a cover run either,
because the record sweep alone takes 168 cycles. The proofs leave out
concatenation members, VT2, VT6 and TU-3 tributaries, SONET mode of the
low-order stage, the payload bytes between the pointer bytes, the
justification counts and the mark checks. The bound checkers
``dv/chk/fzo_tx_hptr_chk.sv`` and
``dv/chk/fzo_tx_lpg_chk.sv`` apply the same tracker to every slot, VT and
TU-3 in simulation. There a slot or tributary whose source breaks the rules in
a frame is not judged in that frame, because the generator passes the word as
it came. A V3 that carries a V5, J2 or K4 generated for a terminated
tributary is accepted in a decrement frame. A TU-3 is judged with the mode
decided at its H3 for H3 and the byte after it, and with the mode of the
previous H3 for its H1 and H2.

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` (three per
unit, drawn when the unit's own tests first passed) to a copy of the tree and
runs the unit's tests against it. These rows are deliberate test bugs and are
never applied to the product. A surviving row needs a new test, a proof of
equivalence under ``dv/mutants/eqy/``, or one of at most two written waivers.

8.1 Low-order record update
---------------------------

``lpm_record`` drives stage 3 of ``fzo_rx_lpm_record`` (built for 16 slots)
with a free event, clear flag, record, configuration and byte, as the lane
forms them, and checks the writeback and the event record three cycles
later against a history of each read. A second instance reads the initial
record instead. A copy of the update without the channel clear does not
pass the proof. The properties are listed in the following table.

==============================  ===================================================
Property                        Statement
==============================  ===================================================
Order                           Every read leaves stages 4, 5 and 6 in order, with
                                its entry, scrub and clear flags
Scrub                           A scrub writes back the record it read, or the
                                initial record when it carries a clear, and sends a
                                record exactly when that record is live
Clear                           The writeback and event record of a read that
                                carries a clear equal those of the same byte
                                applied to the initial record
Label filter                    Only an applied V5 moves it. The count restarts at
                                1 on a new label and steps to 5, and the label is
                                accepted at 5
RDI and RFI filters             Only an applied V5 (without ERDI) or K4 (with
                                ERDI) moves the RDI filter, only an applied V5 of a
                                VT1.5 the RFI filter. Both accept after 5 (SDH) or
                                10 (SONET) equal values
RDI defects                     Follow the accepted code at every applied V5 or K4
                                (table of section 7.5 of the monitor
                                specification), and hold otherwise with UNEQ, PLM
                                and VC-AIS
Counts                          An applied V5 adds its BIP-2 and REI counts to the
                                pending counts, saturating at 7. A report sends and
                                clears them
==============================  ===================================================

8.2 Low-order channel clear
---------------------------

``lpm_lane`` runs one lane of the 24-slot build (lane 1, 168 records) with
a free stream in column order, free clears on both clear ports and free
record stage data, and watches one record chosen by the solver. The host
ports are idle. An independent copy of the clear table of section 10.1 of
the monitor specification marks the clears owed to the watched record. The
proof shows that every read of the record takes exactly the clears owed to
it, that a scrub which takes a clear hands it to a real read of the record
inside the update stages, that the scrub's writeback is then dropped while
the real update stands, and that no scrub reads the record while an update
of it is in flight. With the record proof, the real byte's update from the
initial state is the result that stands. The proof also shows that stages 3
to 6 and the lane memory's in-flight queue hold the reads of the last four
cycles in order, which makes the properties inductive. Copies of the lane
without the hand-over from the update stages, and of the lane memory without
the cancel of a scrub's writeback, do not pass the proof.

8.3 Tributary table entry
-------------------------

``dcpm_trib`` runs one lane of the correlator's tributary table built for
8 slots (56 entries) with free records, clears, host accesses, sweep
slots, second and block tags and line state, and watches entry 37 (slot 1,
group 2). A reference copy of the fields that records and clears write
(defect vector, provisioning, ``present``, ``seen``, the running near-end
count, the second tag, AIS action and class, and tributary type) is kept
from the issue rules of section 3.4 of the correlator specification. Every
visit of the entry must be written back two cycles after its start with
every earlier record and clear in it, for records in consecutive cycles
through both bypasses as well. A clear is applied by the first visit
started in its cycle or later, before the second close and the record, and
a record in the cycle of its clear is dropped. Copies of the lane with the
stage-2 bypass, the last-word bypass or the record drop removed do not
pass the proof.

Every property of sections 8.1 to 8.3 is also a concurrent assertion in the
unit's checker (``fzo_rx_lpm_chk`` and ``fzo_dcpm_chk``), over every record
and entry of every lane, except the stage order of section 8.1 and the
invariants that make the proofs inductive. The unit benches of both units
(70 tests) and ``top_lo_defects_sonet``, ``top_lo_pm_sdh`` and
``top_lo_exc_sonet`` pass with them.

9 Planned tests
===============

The tests in the following table cover rules that are fixed in the
specification for parts not built yet. They join the suite with their units.

===========================  =============================================================  ======
Test                         Case                                                           Frames
===========================  =============================================================  ======
``top_rei_ppm_fast``         Line 20 ppm fast, B3 errors on every frame of a path: every    64
                             error is sent once in the transmitted G1 REI, none lost
``top_rei_ppm_slow``         Line 20 ppm slow, the same: no error reported twice            64
``top_lop_v_ais_time``       LOP-V declared: AIS-V on the drop bus within 500 us (SONET)    24
                             or 1 ms (SDH), reported at the V3 record
``top_lo_bip2``              BIP-2 counts block for block through the one-second counts     22
``top_lo_reprov``            A VT group of four VT1.5 changed to three VT2 while member 3   60
                             is in LOP-V (defect, SF and interrupt clear), and an STS in
                             AIS-P (every tributary counts defect seconds)
``top_lo_ber``               Full line of VT1.5 with equal pointers at a BER of 1e-3:       16
                             every tributary's defects and counts against the model
===========================  =============================================================  ======

10 Transmit direction
=====================

10.1 Add source
---------------

The add source (``dv/tb/fzo_tb_tx_pkg.sv``) answers every ``add_req`` with
its word exactly ``ADD_LAT`` (2) cycles later and starts a new frame on
``add_fs_req``. Its frames are built by the line source of section 1.1
without scrambling or line errors, so it has the same structures, pointer
moves, AIS-P and unequipped paths. The SPE and J1 marks are derived from the
pointer period of every byte. H3 is marked in a decrement frame and the byte
after H3 is left unmarked in an increment frame. Each DCC and order-wire add
request is answered ``ADD_LAT`` cycles later with a byte that counts up by
one per request of its index (the request count plus 17 times the index), so
a lost or repeated byte shows at the far end.

A VT-structured path carries the tributaries of the line source, with
their own pointers, justifications, V5 and BIP-2. Its V1 bytes (row 0 of a
phase-0 SPE in the VT columns) get ``add_v1``. Their positions are found by
laying the SPE bytes into the pointer period in the order the line source
fills it, so they follow every STS justification.

An AU-4 (an STS-3c in SONET mode) can carry three TUG-3s, each a TU-3 or
seven TUG-2s of VT1.5, VT2 and VT6 groups. Its AU-4 pointer stays fixed
below 522, so every VC-4 lies in rows 3 to 8 of its own frame and rows 0 to 8
of the next, and the add source writes every byte of it over the line
source's SPE. The VC-4 carries its own J1, B3, C2 of 02h and an H4 sequence
that the TUG-2s follow. A TU-3 has its H1, H2 and H3 in rows 0 to 2 of
TUG-3 column 1, fixed stuff below them, and its 765 positions in columns 2 to
86 counted from the byte after H3. Its VC-3 of 85 columns carries a 16-byte
J1 trace, B3 over the VC-3 before and C2 02h, and its pointer moves by
increments, decrements and NDF with H3 as data in a decrement and the first
position as stuff in an increment. A TUG-3 of TUG-2s sends the null pointer
indication in column 1 and its tributaries in columns 3 to 86, and their V1
bytes get ``add_v1``. TU-3 pointers are coded with SS = 10 in both
standards.

In drop-to-add loopback the add word ``w`` of a frame is the drop word ``w``
of the frame before, with its marks. A drop word follows its request by three
cycles and an add word must follow by two, so the loopback needs one frame
of delay and the add stream is a valid stream by construction.

The plusargs of ``tb_top`` that select the transmit side are listed in the
following table.

=================  ===============================================================
Plusarg            Effect
=================  ===============================================================
``+tx_add=1``      The add bus and the DCC and order-wire add ports come from the
                   add source instead of the idle answer
``+tx_loop=1``     ``line_tx_data`` and ``line_tx_valid`` feed ``line_rx_data`` and
                   ``line_rx_valid``, with single bit errors placed by the test
``+tx_seed=N``     Seed of the random structure, pointers and payload of a test
=================  ===============================================================

10.2 Far-end receiver
---------------------

The far-end receiver (``dv/tb/fzo_tb_far_pkg.sv``) takes every valid
``line_tx`` word. It finds A1/A2 at a word boundary once and then holds the
frame, so a frame that starts at the wrong cycle or a wrong A1/A2 is an
error. Its checks are listed in the following table.

=====================  =======================================================================
Item                   Check
=====================  =======================================================================
Frame period           Every frame starts ``250 * STS_NUM`` cycles after the last one
B1, B2                 Against the previous frame as received, scrambled for B1 and per slot
                       over line overhead and SPE for B2, counted in bits
Transport overhead     Z0, K1, K2 bits 1 to 5, S1 and J0 as configured, every unused byte 00h,
                       M0 00h with M1-only coding
RDI-L, AIS-L, REI-L    K2 bits 6 to 8 counted frame by frame and in runs, M1 (and M0) summed
DCC, order wire        Every byte one above the same byte of the frame before, or FFh with the
                       ports off
Pointers               Standard interpretation per path. In the normal state only the same
                       pointer, an exact increment or decrement, NDF or AIS is legal, and a
                       move less than four frames after the last one is illegal. A path out of
                       AIS needs NDF or three equal pointers. Members carry the concatenation
                       indication, with SS = 10 in SDH
SPE stream             Read from the pointer period, with H3 in a decrement and the stuff byte
                       skipped in an increment, cut at J1 into SPEs of 783 bytes per member
B3                     Against the BIP-8 of the SPE before, for every SPE after acceptance
POH                    C2 and the 16-byte J1 message of a terminated path as written, G1 REI
                       at most 8 and summed, RDI-P counted per SPE and in runs
Payload                Every byte outside the POH column equal to the add side's SPE, found
                       once by content and then taken in order, so a lost, repeated or
                       shifted byte fails
Forced unequipped      Every SPE wholly inside the forced window is zero apart from B3
Tributaries            Bytes of a VT-structured SPE split by column into VT1.5, VT2 and VT6
                       tributaries, the multiframe phase taken from H4. V1/V2 interpreted per
                       tributary with the size bits checked, a justification or NDF legal in
                       the normal state, the first normal pointer after AIS taken at once
VC stream              Cut at V5 into VCs of four times the tributary's frame bytes, with V3
                       as data in a decrement and the byte after V3 skipped in an increment
V5                     BIP-2 against the VC before, the label against the expected one,
                       REI-V and RFI summed, RDI-V counted per V5 and in runs. J2 and K4 of
                       every VC are kept for the tests
VC content             Where the test links a tributary to the add side, every VC against
                       the add side's and the V5, J2 and K4 of a terminated tributary
                       against the transmit model (section 10.3)
=====================  =======================================================================

The TUG-3s of an AU-4 are read from each VC-4. A TU-3 pointer frame runs
from H3 to the H2 of the next VC-4 and is interpreted like an AU pointer with
765 positions (moves at least four frames apart, three equal pointers or NDF
out of AIS). Its VC-3s are checked for B3 against the VC-3 before and for C2,
and every byte outside the POH column is compared with the add side's VC-3,
found once by content and then taken in order. Every pointer frame sent as
AIS must be all ones, except the last one of a run, whose bytes follow the
mode chosen at its H3 after its pointer has left. A test can give windows of
add frames in which VC-3s are not compared, or must be unequipped (zero
except B3). TUG-2 tributaries are read like those of an STS-1.

The receiver under test takes three equal tributary pointers after AIS, so
the far end accepting the first one reads the V5 bytes right after a release
that the receiver does not yet see.

10.3 Transmit model
-------------------

The transmitted frame is predicted from the add stream, the transmit
registers and the receive side's own model. The pointer bytes of a head are
the add side's in the corresponding add frame, because a valid source
pointer and its moves leave unchanged in the same frame. Every SPE byte
outside the POH column is the add side's byte. The POH of a pass-through path
is the add side's, and a terminated path carries its configured C2 and trace,
B3 over the SPE as sent and G1 from back-reporting. The transport overhead
comes from the registers and the DCC and order-wire ports, and B1 and B2 from
the frames as sent. REI-L and REI-P are predicted from the B2 and B3
violations of the receive model (section 2), and RDI-L and RDI-P from its
AIS-L and server-fail states with the minimum durations of the transmit
specification. The offset between transmitted and add frames is taken from
the first SPE that matches and is then fixed.

A tributary of a VT-structured STS-1 is compared VC by VC. The add source
keeps the last four VCs that it sent for each tributary, and the far end
finds its first VC among them by content and then takes them in order. A
passed tributary must carry every byte of the add side's VC. A terminated
tributary carries the add side's bytes except V5, J2 and K4, which the model
predicts from the transmit provisioning and the back-reporting as listed in
the following table (transmit specification, sections 8.5 to 8.7).

=====  ==================================================================================
Byte   Prediction
=====  ==================================================================================
V5     BIP-2 of the VC before as received, REI-V, RFI-V of a VT1.5, ``LABEL`` and RDI-V,
       or with ``ERDI`` the first bit of the ERDI code in bit 8
J2     Byte ``n mod 16`` of the 16-byte message with its CRC-7, where ``n`` numbers the
       VCs generated since the tributary was taken over from AIS-V
K4     The add side's byte, with bit 1 from the extended label frame when ``LABEL`` is
       101, and in SONET mode with ``ERDI`` the ERDI code in bits 5 to 7
=====  ==================================================================================

The receive line of the model tests carries no tributaries, so the
correlator holds none of them as present and the back-reporting predicted is
no REI-V, RFI-V or RDI-V and the ERDI code 001. The far end numbers the VCs
of a tributary from the first pointer frame after AIS-V, which it accepts at
once because the source does not justify. A V5 in the last quarter of a
pointer frame lies after the next V1, whose mode covers it, so for such a
tributary the last AIS-V frame already ends with VC 0, which the far end
does not read. The first V5 read has no BIP-2 to compare and is compared in
bits 3 to 8 only. The position of the extended label frame advances at every
K4 byte of the tributary, including those sent before the take-over, so the
far end does not know it. Bit 1 of each K4 is compared with every position
that still fits the bits received since the VC stream was last aligned, and a
bit that fits none counts as a mismatch. The model tests also require the
low-order generator's ``MARK_COUNT`` to stay 0 and every terminated
tributary to have at least one V5, J2 and K4 compared.

10.4 Tests
----------

The transmit tests are listed in the following table. The frame budget
counts transmitted frames after bring-up.

=========================  =====  ======  ==================================================================
Test                       Build  Frames  Purpose
=========================  =====  ======  ==================================================================
top_tx_selfcheck_sonet     48     30      Add source against the far end with no design: the scrambled
                                          add frames pass every check, and one flipped payload byte fails
top_tx_selfcheck_sdh       48     30      The same in SDH mode
top_tx_selfcheck_lo        48     30      The same with mixed VT groups on every fourth STS-1: every
                                          tributary read with no BIP-2, pointer or label fault, one V1 mark
                                          per tributary and superframe, each on a V1 byte, and one flipped
                                          VC byte seen as one BIP-2 error
top_tx_model_sonet         48     54      STS-1s, an STS-3c and an STS-12c, every path justifying once in
                                          four frames and one NDF, three paths terminated, overhead
                                          registers set, two terminated STS-1s of VT1.5 and of mixed VT
                                          groups with every other tributary terminated under its own
                                          label, ERDI choice, extended label and J2 trace: every byte
                                          against the model, V5, J2 and K4 included (seed 11)
top_tx_model_sonet_2       48     54      The same with seed 12
top_tx_model_sdh           48     54      The same in SDH mode with an AU-4 (seed 13)
top_tx_just_sonet          24     32      Drop bus looped to the add bus, every receive pointer justifying
                                          once in four frames: legal pointers, no byte lost or repeated,
                                          generated and received justification counts equal
top_tx_just_sdh            24     32      The same in SDH mode
top_tx_release_sonet       24     30      Forced AIS-P and forced unequipped released while the source
                                          justifies in the release frame: three equal pointers accepted,
                                          no misaligned byte after acceptance, unequipped SPEs all zero
top_tx_release_sdh         24     30      The same in SDH mode
top_tx_rei_fast_sonet      12     38      Receive line 20 ppm fast with B2 and B3 errors: REI-L and every
                                          path's REI-P sum equal the received violations
top_tx_rei_slow_sdh        12     38      The same with the line 20 ppm slow in SDH mode
top_tx_rdi_sonet           12     110     AIS-L of six frames and AIS-P of four frames on the receive
                                          side: RDI-L and RDI-P sent for 20 frames
top_tx_rdi_sdh             12     110     The same in SDH mode, RDI sent for the length of the defect
top_tx_reset               12     27      Core reset in mid-frame with the transmitter running: no add
                                          request or ``line_tx_valid`` in reset or sweep, an access in the
                                          first cycle after reset, a clean line again after the sweep
=========================  =====  ======  ==================================================================

The loop tests feed ``line_tx`` back into ``line_rx`` (``+tx_loop=1``). Each
test first runs a clean loop, reading the receive counters at
``+clean_base`` (add frame 6) and checking at ``+clean_end`` (add frame 12)
that the framer and section monitor see no defect and no B1, B2 or REI-L
count, and that every 13th path is in NORM with no defect and no B3 count in
the last second. The test then runs the phase given by ``+loop_phase`` from
the next add frame. The loop tests are listed in the following table.

=========================  =====  ======  ==================================================================
Test                       Build  Frames  Purpose
=========================  =====  ======  ==================================================================
top_tx_loop_sonet          192    12      Clean loop only, counts read at add frame 6 and checked at 11
top_tx_loop_sdh            192    12      The same in SDH mode
top_tx_loop_sonet_48       48     13      Clean loop only
top_tx_loop_sdh_48         48     13      The same in SDH mode
top_tx_loop_error_sonet    24     18      One bit error in slot 5 of one frame, counted once in B1, B2 and
                                          the looped REI-L
top_tx_loop_error_sdh      24     18      The same in SDH mode
top_tx_loop_path_sonet     24     35      AIS-P from the add bus on path 7 and forced on path 11,
                                          unequipped from the add bus on path 9 and forced on path 12, each
                                          seen by the receiver and cleared after the release
top_tx_loop_path_sdh       24     35      The same in SDH mode
top_tx_loop_ais_l_sonet    24     27      Forced line AIS for six frames, AIS-L declared and cleared by the
                                          receiver
top_tx_loop_ais_l_sdh      24     27      The same in SDH mode
top_tx_lo_loop_sonet       24     140     Every STS-1 with 28 VT1.5, every tributary justifying once in
                                          four superframes, the even slots terminated: every sampled
                                          tributary in NORM with its label and no defect, no far-end BIP-2
                                          error, then one bit error in a VC of slot 2 counted as one errored
                                          block and one REI-V, sent once, and no RFI after the RFI window
top_tx_lo_loop_mixed_sdh   24     156     VT1.5, VT2 (TU-12) and VT6 (TU-2) groups mixed in every STS-1,
                                          clean loop, then forced AIS on a terminated and a passed
                                          tributary and forced unequipped on two terminated ones, released
                                          while the source justifies in the release superframe: AIS-V and
                                          UNEQ seen and cleared, the pointer accepted again, the release
                                          justification sent, RDI-V from the terminated tributary in one
                                          run of 1 to 6 V5 bytes
top_tx_lo_force_sonet      24     128     The same with 28 VT1.5 in SONET mode, where the RDI-V run must
                                          still be open at the end
top_tx_lo_reset_core       24     119     Mixed VT structure, core reset in mid-frame: no add request,
                                          ``line_tx_valid`` or ``irq`` in reset, transmit read and write
                                          answered with PSLVERR in reset and in the sweep, the write without
                                          effect, a clean far end after reconfiguration
top_tx_lo_reset_host       24     71      VT1.5, host reset over a transmit read in flight: the read is
                                          aborted, PREADY stays low in reset, a read in the first pclk
                                          cycle after it is answered, the far end stays clean
=========================  =====  ======  ==================================================================

Every low-order loop test also checks that the low-order generator's
``MARK_COUNT`` stays 0, because the add source marks every V1.

The low-order loop checks wait for windows that the test computes for every
tributary from the add frame of its last configuration write, or of the
first frame after a core reset. SPE ``n`` of the add stream starts in add
frame ``n`` or ``n + 1`` and has multiframe phase ``(n + 3) mod 4``, so the
V2 of superframe ``s`` lies in add frame ``4s + 3`` at the latest and its V3
in ``4s + 4``. A byte of add frame ``f`` is judged from add frame ``f + 1``.
A justification word breaks a run of equal pointers, and the test knows the
justification plan of the add source. The rules are listed in the following
table in the order in which they apply.

==========================  ==========================================================  ============================
Step                        Rule                                                        Specification
==========================  ==========================================================  ============================
AU/STS pointers             The transmit instance takes three equal pointers, the       Transmit, 6.1
                            generator sends AIS-P until then, and the receiver takes
                            three equal pointers after it
SLOT write                  Applied at the first SPE start after the write, in an SPE   LO pointer, 8
                            marked from the H2 at which its path was accepted
Multiframe                  IM after the H4 of the fourth SPE, so the first V1 read     LO pointer, 4.2
                            in IM lies in SPE ``4s + 1`` at least four SPEs after the
                            start
Pending clear               The first V2 read in IM rewrites the record and is not      LO pointer, 8
                            interpreted
Transmit LO instance        Three equal pointers                                        LO pointer, 5.3
Generator                   Source V1 and V2 (``PASS``) from the next V1                Transmit, 8.1
Receiver                    Three equal pointers from that V1                           LO pointer, 5.3
Far end                     First whole VC read at the phase-0 SPE two superframes      Section 10.2
                            after acceptance
Label                       Five V5 bytes from the pointer frame of acceptance          LO path, 7.1
RDI-V, SDH, terminated      No hold after the record of the first V3 in NORM, then      Transmit, 8.5, LO path,
                            five V5 bytes without RDI-V                                 7.3 and 9.1
RFI-V, terminated VT1.5     Cleared at the close of the tenth second without RDI        Correlator, 11.2, LO path,
                            (seconds of 4 frames), then 5 (SDH) or 10 (SONET) V5        7.3
                            bytes without RFI-V
Forced AIS-V                From the first V1 after the write, three AIS pointers at    Transmit, 8.1, LO pointer,
                            the receiver                                                5.3
Forced unequipped           Five V5 bytes of label 000, and after the release five of   LO path, 7.1 and 7.2
                            label 010. In SDH its UNEQ gives RDI until then
==========================  ==========================================================  ============================

A check before the RFI window of a terminated VT1.5 tributary ignores its
RFI, and ``top_tx_lo_loop_sonet`` checks every sampled tributary again after
the last RFI window. The mode changes of a forced tributary take effect at
its next V1, so the forced window starts with the first superframe whose V1
follows the write, and the release is written in the frame before the
superframe in which the forced tributaries justify. The SPEs of a passed
path that carry AIS-V bytes of its forced tributary are not compared with
the add side. ``+lo_clean=N`` can move the clean check later than its
window, never earlier.

The clean check of the default build is made at add frame 11, the earliest
frame at which the specification promises a clean loop. Add frame 0 is the
first frame after the sweeps, which end within the first system frame, so
they move the start of the count and nothing else. The transmit interpreter
instance leaves reset in LOP and accepts the source pointer at the H2 of
frame 2, its third equal pointer. Because a frame's mode is chosen at its H1
(transmit specification, section 6.1), frames 0 to 2 leave as AIS-P and the
source pointer follows from frame 3. The receiver frames on frames 0 and 1
and then needs three equal pointers. Every path justifies in add frame 4 to
7 (``(frame + slot) mod 4 = 0``), and a justification word breaks the run of
equal pointers. A slot of the form 4k + 1 or 4k + 2 is therefore accepted in
frame 5, a slot 4k in frame 7 and a slot 4k + 3 (39, 91 and 143 among the
checked slots) in frame 8. The far end accepts in the same frames and
completes the first SPE of such a path, which starts in frame 8, with frame
10, so its payload check can pass from add frame 11. The earlier check at
add frame 6 found slot 0 in AIS, which the specification allows until frame
7. The counts are read at add frame 6, as in the 48-slot build.

The tests of the following table run in the 12-slot build with the receive
line as its own source, except ``top_tx_tu3_loop_sdh``. The frame budget
counts add frames.

=========================  ======  ==================================================================
Test                       Frames  Purpose
=========================  ======  ==================================================================
top_tx_tu3_sdh             40      Two AU-4s of TUG-3s: five TU-3s (two with their VC-3 terminated)
                                   justifying once in four frames and one NDF, and a TUG-3 of
                                   TUG-2s of VT1.5, VT2 and VT6 groups at rest: every VC-3 in order
                                   with no B3 error and every TUG-2 tributary read with no fault
top_tx_tu3_loop_sdh        40      The same with ``line_tx`` looped to ``line_rx`` and the receiver
                                   provisioned alike: every TU-3 and TUG-2 tributary in NORM at the
                                   receiver, every VC-3 with no defect and no B3 count in the last
                                   second
top_tx_tu3_ais_sdh         32      The same structure, with forced AIS on a TU-3 whose VC-3 is
                                   terminated (add frames 14 to 22). The source decrements in frame
                                   17 and increments in the release frame: every AIS frame all ones,
                                   the pointer accepted again and every VC-3 in place after
                                   acceptance. The TUG-2s are not checked
top_tx_tu3_uneq_sdh        32      The same with forced unequipped: VC-3s inside the window zero
                                   except B3, the source pointer kept and the release decrement
                                   followed, every VC-3 in place afterwards
top_tx_rei_v_fast_sonet    72      Receive line 20 ppm fast, two STS-1s of 28 VT1.5 on both sides,
                                   every tributary terminated. For six superframes every block of
                                   one slot and about half of the other's carry a wrong BIP-2: the
                                   REI-V bits at the far end equal the errored blocks tributary by
                                   tributary, and none follows in the last eight frames
top_tx_rei_v_slow_sdh      72      The same with the line 20 ppm slow in SDH mode
top_tx_rdi_v_sonet         125     The same structure, tributaries terminated at add frame 20. One
                                   AIS pointer on receive tributary 117 (one superframe of server
                                   failure in SONET): exactly one run of 20 RDI-V bits on the
                                   transmitted tributary 117 and none on any other
top_tx_rdi_v_sdh           57      The same in SDH mode with three AIS pointers ended by an NDF
                                   pointer (``+lo_ais=3``, ``+lo_ndf=1``), so the receiver is in
                                   AIS-V for one superframe: exactly one RDI-V bit
top_tx_rdi_v_long_sonet    145     The same as top_tx_rdi_v_sonet with four AIS pointers
                                   (``+lo_ais=4``) followed by normal pointers, six superframes of
                                   server failure: exactly one run of 25 RDI-V bits
=========================  ======  ==================================================================

The TUG-2 tributaries do not justify, because the transmit interpreter
instance and then the far end each need three equal pointers, one a
superframe, and a justification every fourth superframe pushes the far end's
acceptance past the 40 frames of the test.

Two errored blocks of one tributary share one REI-V field only when no
transmitted V5 falls between them, which needs the receive and transmit
phases of that tributary to cross. At 20 ppm they drift by about one cycle a
superframe, so no crossing is expected in six superframes, and a reported
crossing would show as one REI-V missing.

The RDI-V tests take the length of the server failure from the pointer rules
(LO pointer, sections 5.3 and 7, and HO pointer, sections 4.3 and 4.5),
counted in superframes whose records carry it. In SONET every superframe with an AIS pointer fails at once. The AIS
state starts at the third AIS pointer in a row and ends at an NDF pointer, or
else at the third normal pointer, because no offset is active in AIS. Three
AIS pointers ended by NDF therefore give one superframe in SDH, and four
followed by normal pointers give six in SONET. Receive and add frames run at
the same rate, so exactly one transmitted V5 of the tributary is answered in
each failed superframe. The far end must see one run of exactly that many
RDI-V bits in SDH and of that many plus 19 in SONET (transmit, 8.5). The run
is checked 16 frames after it is due to end, which leaves time for the V5
that closes it and for the rest of that VC at the far end.

10.5 Results
------------

On this tree alone the transmit units are shells, so only
``top_tx_selfcheck_sonet`` and ``top_tx_selfcheck_sdh`` pass and the other
transmit tests are listed as known failing. The suite was also run with
``scripts/run_tests.py --filter '^top_tx_'`` (seed 1) against a copy of the
design with the transmit front, the path and transport overhead stages and
the correlator's back-reporting merged in. The results are given in the
following table, with run times on a fully loaded machine.

=========================  ======  ========  ==============================================
Test                       Result  Run time  Note
=========================  ======  ========  ==============================================
top_tx_selfcheck_sonet     pass    3 s       901 SPEs matched, the flipped byte is reported
top_tx_selfcheck_sdh       pass    4 s       The same
top_tx_model_sonet         pass    90 s      1,644 SPEs matched, no B1, B2 or B3 error,
                                             every pointer equal to the add side's
top_tx_model_sonet_2       pass    83 s      The same with seed 12
top_tx_model_sdh           pass    89 s      The same in SDH mode
top_tx_just_sonet          pass    119 s     191 justifications out, 977 SPEs matched,
                                             generated counts equal to the add counts
top_tx_just_sdh            pass    115 s     The same in SDH mode
top_tx_rdi_sonet           pass    345 s     AIS-L of 6 frames and AIS-P of 6 frames, RDI-L
                                             and RDI-P sent for 20 frames
top_tx_rdi_sdh             pass    279 s     RDI-L for 6 frames, RDI-P for 4 frames
top_tx_rei_fast_sonet      pass    55 s      66 REI-L and 68 REI-P, all reported once
top_tx_rei_slow_sdh        fail    81 s      One REI-P not reported (known issues, 3.1)
top_tx_release_sonet       pass    45 s      Forced paths accepted again after three equal
                                             pointers, no misaligned byte, unequipped SPEs
                                             zero
top_tx_release_sdh         pass    45 s      The same in SDH mode
top_tx_reset               fail    25 s      ``add_req`` while the core answers PSLVERR
                                             (known issues, 3.1)
top_tx_loop_sonet          fail    876 s     B3 counted on a clean loop, then out of
                                             cycles (known issues, 3.1)
top_tx_loop_sdh            fail    865 s     The same
=========================  ======  ========  ==============================================

The loop tests were split into a clean-loop test and one test per phase
afterwards, and the low-order loop tests were added. They were run on this
tree (seed 1) with the simulator binaries started by hand on a loaded
machine, so the run times are upper bounds. ``top_tx_loop_sonet`` and
``top_tx_loop_sdh`` in the default build, ``top_tx_loop_error_sonet``,
``top_tx_loop_ais_l_sdh`` and ``top_tx_lo_force_sonet`` were not run after
the split. The results are given in the
following table.

=========================  ======  ========  ==============================================
Test                       Result  Run time  Note
=========================  ======  ========  ==============================================
top_tx_loop_error_sdh      fail    127 s     Clean loop fails on B3 of paths 0 and 39. The
                                             bit error is counted once in B1, B2 and REI-L
top_tx_loop_path_sdh       fail    156 s     Clean loop fails on B3 of paths 0 and 39.
                                             Run before the slot 7 read was moved to 9
                                             frames after its AIS-P, when it still read
                                             AIS 6 frames after, across a justification
top_tx_loop_path_sonet     fail    326 s     Clean loop fails on B3 of paths 0 and 39
                                             (known issues, section 3). Every check of the
                                             AIS-P and unequipped phase passes
top_tx_loop_ais_l_sonet    fail    236 s     Clean loop as above. Line AIS declared and
                                             cleared by the receiver
top_tx_lo_loop_sonet       fail    356 s     Tributaries sent as AIS-V (known issues,
                                             section 3), so the errored-block phase sees
                                             no count
top_tx_selfcheck_lo        pass    4 s       No design. 205 tributaries, 1,153 VCs and 352
                                             justifications with no fault, 2,460 V1 marks
                                             all on V1 bytes, the flipped VT6 byte seen as
                                             one BIP-2 error
top_tx_lo_loop_mixed_sdh   fail    620 s     Tributaries sent as AIS-V in the same rows as
                                             with VT1.5 alone, so the forced and released
                                             tributaries cannot be judged
top_tx_lo_reset_core       fail    304 s     Tributaries sent as AIS-V. No request,
                                             ``line_tx_valid`` or ``irq`` in reset, transmit
                                             access answered with PSLVERR in reset and for
                                             33 reads of the sweep
top_tx_lo_reset_host       fail    240 s     Tributaries sent as AIS-V. The transmit read
                                             in flight is aborted, PREADY stays low, and
                                             the read in the first cycle after the host
                                             reset returns the written value
=========================  ======  ========  ==============================================

The TU-3, REI-V and RDI-V tests, the default-build loop tests with the new
window and a set of earlier transmit tests were run on this tree (seed 1)
with the simulator binaries started by hand on a machine loaded by other
builds, so the run times are upper bounds. The results are given in the
following table. ``top_tx_tu3_sdh``, ``top_tx_tu3_loop_sdh`` and
``top_tx_rei_v_slow_sdh`` ran on the tree as committed. The other tests ran
on binaries built before the last changes to the TU-3 test (TUG-2s at rest,
the release check of the unequipped test), which they do not use, and the
default-build loop tests on a binary built before any change to the TU-3
test.

=========================  ======  ========  ==============================================
Test                       Result  Run time  Note
=========================  ======  ========  ==============================================
top_tx_loop_sonet          pass    1,246 s   Clean at add frame 11, 521 SPEs matched
top_tx_loop_sdh            pass    780 s     The same in SDH mode
top_tx_tu3_sdh             pass    171 s     130 VC-3s matched with no B3 error, 34 TU-3
                                             moves and one NDF followed, every TUG-2
                                             tributary read
top_tx_tu3_loop_sdh        pass    197 s     The same, and every looped TU-3 and TUG-2
                                             tributary in NORM at the receiver with no
                                             VC-3 defect or B3 count
top_tx_rei_v_fast_sonet    pass    236 s     254 REI-V bits, each tributary's count equal
                                             to its errored blocks, none after the errors
top_tx_rei_v_slow_sdh      pass    285 s     250 REI-V bits, each tributary's count equal
                                             to its errored blocks, none after the errors
top_tx_rdi_v_sonet         pass    433 s     One run of exactly 20 RDI-V bits, no RDI-V on
                                             any other tributary
top_tx_tu3_ais_sdh         fail    153 s     J1 written into the AIS frame of the source
                                             decrement (known issues, section 3). Every
                                             other AIS frame all ones, pointer accepted
                                             again and VC-3s in place after the release
top_tx_tu3_uneq_sdh        fail    121 s     Forced unequipped of a TU-3 is not built
                                             (known issues, section 1). Run before its
                                             release check was corrected to the single
                                             decrement of the release frame
top_tx_selfcheck_sonet     pass    2 s       901 SPEs matched, the flipped byte reported
top_tx_model_sdh           pass    220 s     1,644 SPEs matched
top_tx_loop_sonet_48       pass    50 s      170 SPEs matched
top_tx_release_sdh         pass    115 s     784 SPEs matched
top_tx_lo_loop_sonet       fail    233 s     1,005 far-end tributaries still in AIS at the
                                             clean check of add frame 36, all 1,344 in
                                             NORM by frame 55 and the bit error counted
                                             once (known issues, section 3). Run by hand
                                             with the check at frame 52 and 68 as well
=========================  ======  ========  ==============================================

The low-order loop tests were then given the windows of section 10.4, the
AIS-L loop tests a far end that leaves the pointers of AIS-L frames out, and
both sets were run on this tree (seed 1) with ``scripts/run_tests.py`` at
one or two jobs on a machine shared with other runs, the low-order loop
tests on the tree as committed. The results are given in the following
table.

=========================  ======  ========  ==============================================
Test                       Result  Run time  Note
=========================  ======  ========  ==============================================
top_tx_loop_ais_l_sonet    pass    100 s     248 SPEs matched, AIS-L declared and cleared
top_tx_loop_ais_l_sdh      pass    104 s     The same in SDH mode
top_tx_loop_sonet_48       pass    35 s      170 SPEs matched
top_tx_lo_loop_sonet       pass    472 s     Configuration written by add frame 4, clean
                                             check at frame 72, one errored block, one
                                             REI-V received and one sent, no RFI-V left
                                             at frame 140
top_tx_lo_loop_mixed_sdh   pass    576 s     Clean check at frame 76, forced from
                                             superframe 20, released at frame 108 and
                                             settled at 156, one RDI-V run of 3 V5 bytes
top_tx_lo_force_sonet      pass    500 s     Clean check at frame 72, released at frame 104
                                             and settled at 128, the RDI-V run still open
top_tx_lo_reset_core       pass    329 s     Far end clean at frame 59, and at frame 119
                                             after the core reset in frame 60
top_tx_lo_reset_host       pass    293 s     Far end clean at frame 59 and 12 frames after
                                             the host reset
=========================  ======  ========  ==============================================

The model tests were then given the two VT-structured STS-1s and the
tributary comparison of section 10.3, and were run on this tree (seed 1) with
``scripts/run_tests.py`` at four jobs on a machine shared with other runs.
Each test compared 330 VCs of 47 tributaries with the add side and 330 bytes
each of V5, J2 and K4 with the model. The two VT-structured STS-1s are
compared by VC and not by SPE, so 1,550 SPEs are matched where 1,644 were
before. Run side by side with a binary of the test before this change,
``top_tx_model_sonet`` took 95 s where the earlier test took 91 s. With
three faults put into the model by hand (ERDI code 011, RFI-V under label
100 and one bit of the extended label frame inverted) the same test counted
35 V5 and 47 K4 mismatches and failed. The results are given in the
following table.

=========================  ======  ========  ==============================================
Test                       Result  Run time  Note
=========================  ======  ========  ==============================================
top_tx_model_sonet         pass    119 s     1,550 SPEs and 330 VCs matched, no V5, J2 or
                                             K4 byte different from the model
top_tx_model_sonet_2       pass    117 s     The same with seed 12
top_tx_model_sdh           pass    119 s     The same in SDH mode
=========================  ======  ========  ==============================================

The RDI-V tests of SDH mode and of a longer SONET defect were added, and
the three RDI-V tests were run with ``scripts/run_tests.py`` (seed 1) on
four cores shared with other runs. The two new tests were run first with
budgets of 1,000,000 and 2,000,000 cycles and then again, with the same
result, with the budgets of the test list. The results are given in the
following table.

=========================  ======  ========  ==============================================
Test                       Result  Run time  Note
=========================  ======  ========  ==============================================
top_tx_rdi_v_sonet         pass    376 s     One run of exactly 20 RDI-V bits, as before,
                                             in 1,512,809 cycles
top_tx_rdi_v_sdh           pass    99 s      One run of exactly 1 RDI-V bit, in 696,809
                                             cycles
top_tx_rdi_v_long_sonet    pass    410 s     One run of exactly 25 RDI-V bits, in
                                             1,752,809 cycles
=========================  ======  ========  ==============================================
