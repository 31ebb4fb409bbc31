=================
Verification plan
=================

1 Environment
=============

The top-level testbench drives ``fzo_top`` from its ports only and checks it
against a transaction-level reference model written from the unit
specifications and the standards. It is written in SystemVerilog classes and
runs in Verilator with random initial state and assertions on. The files are
listed in the following table.

=====================================  ===================================================================
File                                   Contents
=====================================  ===================================================================
``dv/tb/fzo_tb_if.sv``                 Signal bundle of every ``fzo_top`` port and the core cycle count
``dv/tb/fzo_tb_pkg.sv``                Line source, scrambler, pointer and trace helpers, gearbox model
``dv/tb/fzo_tb_model_pkg.sv``          Reference model of the framer, section and line monitor, high-order
                                       pointer interpreter and high-order path monitor
``dv/tb/fzo_tb_env_pkg.sv``            Register map, APB4 master, drop-bus sink, overhead port monitors,
                                       system timing driver and the environment that schedules the model
``dv/tb/fzo_tb_far_pkg.sv``            Far-end receiver of the transmitted line (section 1.9)
``dv/tb/fzo_tb_tx_pkg.sv``             Add source and transmit register map (section 1.8)
``dv/tb/fzo_tb_test_pkg.sv``           Base tests and test selection by ``+test=``. The package includes
                                       the layer files below in this order.
``dv/tb/fzo_tb_test_frm_soh.svh``      Framer, section and line monitor, LOS and LOF tests
``dv/tb/fzo_tb_test_bench.svh``        Register access, reset, environment self-check and register header
                                       tests
``dv/tb/fzo_tb_test_ptr_es.svh``       High-order pointer interpreter, elastic store, full line and
                                       latency tests
``dv/tb/fzo_tb_test_path.svh``         High-order path monitor, reprovisioning, trace and provisioning
                                       tests
``dv/tb/fzo_tb_test_lo.svh``           Low-order receive tests
``dv/tb/fzo_tb_test_tu3_mix.svh``      TU-3 and VT tributaries in one AU-4
``dv/tb/fzo_tb_test_counts.svh``       One-second counts, dDEG and error-rate tests
``dv/tb/fzo_tb_test_ms_exc.svh``       MS dEXC and dDEG
``dv/tb/fzo_tb_test_tx.svh``           Transmit tests
``dv/tb/fzo_tb_test_erdi.svh``         REI-P and path dEXC of SONET paths with ERDI
``dv/tb/fzo_tb_test_erdi_counts.svh``  One-second path counts of SONET paths with ERDI
``dv/tb/fzo_tb_test_erdi_lo.svh``      Tributary dEXC, counts and REI-V of SONET tributaries with ERDI
``dv/tb/tb_top.sv``                    Clocks, design instance, watchdog and test start
``dv/chk/fzo_*_chk.sv``                Assertion checkers of the units, bound into every unit instance
``dv/chk/fzo_*_cov.sv``                Cover modules of the cover points, bound into the units like the
                                       checkers
``dv/tb/fzo_tb_cov.sv``                Cover points on the stimulus, the ports and testbench results, with
                                       their event counts in ``dv/tb/fzo_tb_cov_pkg.sv``
``dv/tb/tests.list``                   Top-level tests of the CI list (section 3)
``dv/tb/regress.list``                 Top-level tests of the full regression only
=====================================  ===================================================================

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
fails at its end when any of the three counts is not zero. No self-check
makes these three counts fail on purpose.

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
low-order path monitor's model of the unit bench (section 1.10) takes the
logged tributary bytes, with the server fail that the pointer model gives,
and predicts the monitor's status word of every tributary and the record it
sends at each V3.

The records give the rest of the low-order layer. The correlator's AIS
action of a tributary is set by a record with AIS, LOP, SRV or INIT, and by
TIM, UNEQ and PLM as the provisioning of the record chooses (correlator
specification, section 4.2). The one-second counts of a tributary add, for
every record of the second, the BIP-2 errors (SONET without ERDI) or one
errored block (SDH, or SONET with ERDI) and likewise REI-V, and the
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

1.8 Add source
--------------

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

1.9 Far-end receiver
--------------------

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
                       against the transmit model (section 2.4)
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

1.10 Unit benches
-----------------

Every unit has its own bench under ``dv/unit/``, with a bench model written
from the unit specification and a cycle watchdog per test. The tests of each
bench are listed with their content in the unit specification, and their
cycle budgets are the watchdog limits in the benches. ``make test`` runs the
unit benches and the top-level tests of its tier together.

The low-order path monitor's bench (``dv/unit/lpm``) drives the unit with the
marks that the low-order pointer specification gives, built from the same
tributary sources as the top-level line source with every STS-1 pointer at
522. Its model (``lpm_model.svh``) follows only the marks and the data, as the
monitor specification describes: the byte table, BIP-2 and REI, label, RDI,
RFI and ERDI filters, the extended label frame and J2 framing, CRC-7,
acceptance and TIM. It checks every output word four cycles after its input,
every event record of every V3 six cycles after it, and status reads of the
watched tributaries against the model. At its end each test checks that the
model reached the states the test is written for. Its tests are listed in
section 4.3.

Every bench is built by ``scripts/run_tests.py`` with ``--timing``, because
every bench waits on clock edges inside tasks, class methods or loops of an
initial block. The evaluation code of a bench is compiled at ``-O1`` and the
run-once code unoptimized, because the function that registers the coverage
points of a top-level bench holds about 40,000 statements and compiles for
minutes with optimization. The unit benches whose tests run for seconds are
compiled without C++ optimization (``-CFLAGS -O0`` in their lists).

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
                          MS and paths, errored blocks in SDH and on a
                          SONET path with ERDI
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

2.4 Transmit model
------------------

The transmitted frame is predicted from the add stream, the transmit
registers and the receive side's own model. The pointer bytes of a head are
the add side's in the corresponding add frame, because a valid source
pointer and its moves leave unchanged in the same frame. Every SPE byte
outside the POH column is the add side's byte. The POH of a pass-through path
is the add side's, and a terminated path carries its configured C2 and trace,
B3 over the SPE as sent and G1 from back-reporting. The transport overhead
comes from the registers and the DCC and order-wire ports, and B1 and B2 from
the frames as sent. REI-L and REI-P are predicted from the B2 and B3
violations of the receive model (sections 2.1 to 2.3), and RDI-L and RDI-P from its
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

3 Test tiers
============

The suite runs in two tiers. ``make ci`` runs at every landing, and
``make regress`` runs the whole suite outside it. Both run the same targets
through ``scripts/ci.sh``, which differ between the tiers as listed in the
following table.

========  ===============================================  ===============================================
Target    ``make ci``                                      ``make regress``
========  ===============================================  ===============================================
lint      Verilator ``-Wall`` and slang on every shipped   The same
          build
elab      Yosys elaboration of every shipped build         The same
test      Every test of the CI list                        Every test of the CI list and of every
                                                           ``regress.list``
coverage  From the instrumented runs of the CI list        From the instrumented runs of every list
formal    Every proof of ``make formal`` (section 7)       The same
mutants   Every row against its killing test, a row        Every row against its test (section 8)
          marked equivalent decided by its proof alone,
          a waived row not run (section 8)
========  ===============================================  ===============================================

3.1 Test lists
--------------

Every bench folder holds a ``tests.list`` and can hold a ``regress.list``.
The CI list is every ``dv/**/tests.list``, and every ``dv/**/regress.list``
holds the rest of the suite. A test stands in exactly one list. Both kinds
of list have five fields a line: name, file list, top module, build options
(``-GSTS_NUM=N`` for a reduced build, ``-`` for the default build of 192
slots) and plusargs, with ``#`` starting a comment. ``make test`` runs the
CI list and ``make test TIER=regress`` runs every list. One test of a
``regress.list`` runs with
``scripts/run_tests.py --tier regress --filter '^name$'``. The Tier column
of the test tables of section 4 names the list of each test.

The CI list is made of the following tests:

* unit-bench tests of one build of each bench, among them the lane memory
  tests of two and of three banks and the forward
* top-level tests of the 12-slot build, with one SONET and one SDH test of
  each layer among them, the 12-slot runs of tests whose larger-build
  lines are in ``make regress``, and ``top_regs_header_12``, the walk of the
  register header, which writes and reads back the read-write registers it
  takes at the ports of ``fzo_top`` in 2 s of CPU
* ``top_lo_fullline_24``, the VT1.5 full line of the 24-slot build, which
  runs dense V2 runs with the scrub and host reads going, because the lane
  memories of the 12-slot build have three banks and those of the shipped
  sizes two parity banks, so the two-bank admission of scrubs and host
  accesses is exercised only in the larger builds
* one test of the default build, ``top_lo_fullline_192``, which runs the full
  line with 28 VT1.5 in every STS-1 and every pointer justifying once every
  four frames over 28 frames, and measures the receive latency. Every
  tributary leaves its AIS-V of acquisition by frame 23, the VT pointers
  start to move in frame 24, and the tributaries that move in frame 24
  show their justifications on the drop bus within the run. Its bench is
  built without coverage (build option ``nocov``), because coverage would
  add two thirds to the longest run of the list and its data adds nothing
  that the other tests of the list do not reach but cover point C29
* the killing test of every mutant row
* further tests, taken in the order of the coverage points that each adds
  per CPU second of its run, while the list keeps to the budget below

3.2 Budget and coverage
-----------------------

``make ci`` must finish within 60 minutes held to two cores, measured as
``taskset -c 0,1 bash .ci/run`` on a clean clone with an empty ``HOME``.
``make regress`` has no time budget. The current run times are given in
section 9.2.

Both tiers require 90 % of lines and of branches in every unit and every
cover point of section 5, counted as section 6 describes. A unit figure or
cover point that the CI list alone does not reach is a known shortfall of
tier ``ci``, listed with its reason in ``dv/known_coverage.txt`` and in
``doc/known_issues.rst``, and ``make ci`` accepts it. ``make regress`` must
meet 90 % in every unit.

4 Tests
=======

The top-level receive tests are listed in the following table with their
build, frame budget, tier and purpose. The frame budget is the number of
line frames polled, and the tier names the list that holds the test
(section 3). A frame is 3,000 cycles in the 12-slot build, 6,000 in the
24-slot build, 12,000 in the 48-slot build and 48,000 in the default build.

A test runs in the smallest build that holds its stimulus. The 12-slot build
(an STS-12 or STM-4 line) carries STS-1s, STS-3cs and the VT and TU-3
structures beside them, and most tests run there at about half their cost in
the 24-slot build. An STS-12c fills the whole 12-slot line, so the elastic-
store tests, which place an STS-12c beside an STS-3c and STS-1s, run in the
24-slot build. The transmit loop tests name paths 9, 11 and 12 at 24 slots
and run at 12 slots as copies with the suffix ``_12`` whose forced
unequipped path is 8, and ``top_soh_rei_sonet`` stays at 24 slots because M1
values above 96 count zero at 12 slots and the test would no longer check
the 0 to 255 coding of the larger builds. The TU-3 tests of both directions
and ``top_reprov_sec_*`` run at 12 slots, where a record can be read again
three words after its last read. The section BIP, one-second BIP,
reprovisioning, transmit justification and release, low-order loop and
back-reporting tests and the drop-bus sink self-check keep their larger
builds in ``make regress`` and run at 12 slots as copies with the suffix
``_12``, those of the section BIP tests with the host clock at the core
clock rate so that the reads of a frame end before the next frame's check
word. The 48-slot build keeps the tests of an STS-48c, the low-order full
line and error-rate tests of 48 STS-1s, the latency and add-side miss
tests, whose figures are drawn for its frame length, the self-checks, the
transmit model tests and ``top_tx_add_silent``, whose add-side layouts are
drawn for 48 slots. The default build runs the full-line targets and the
register and framer checks of its own size, and the register walk also runs
at 12 slots.

The cycle budget of a test in a reduced build is half its budget in the build
of twice the size or a tenth over the cycles used, whichever is larger.

===========================  =====  ======  =======  ==================================================================
Test                         Build  Frames  Tier     Purpose
===========================  =====  ======  =======  ==================================================================
top_env_selfcheck            48     50      regress  Source, model and drop-bus sink agree: clean frames give no parity
                                                     error, errored frames give errors, pointers follow the source, the
                                                     line frames pass the sink's rules (no design check)
top_reg_access               48     4       regress  ID, VERSION, BUILD, SEC_LEN reset, SCRATCH and MODE round trips,
                                                     read-only write ignored, unmapped offset and unit 12 with PSLVERR,
                                                     ERR_STATUS and ERR_ADDR, framer and SOH register reset values
top_reg_access_192           192    2       regress  The same in the default build (BUILD = 0x3C0)
top_regs_header              48     -       regress  Every register of the FRM, SOH, HPI, LPI, HPM, ES, DCPM and TX
                                                     units of the register header with the line off: reset value, and
                                                     two patterns written and read back under the write mask of every
                                                     read-write register. W1C and write-only words are not compared.
                                                     Path bits of FORCE_AIS and FORCE_UNEQ above the build's paths read
                                                     0. Once ``add_fs_req`` has been seen, TX STATUS.SYNC is expected
                                                     set and TOH_STATUS bits 7:0 (AIS_L, RDI_L, J0_INDEX) are not
                                                     compared
top_regs_header_12           12     -       ci       The same at 12 slots
top_regs_header_192          192    -       regress  The same in the default build
top_frm_acquire_sonet        12     16      regress  In-frame in the predicted frame at a random bit offset, OFFSET and
                                                     STATE fields, no OOF under bit errors
top_frm_acquire_sdh          12     16      regress  The same in SDH mode
top_frm_acquire_192          192    5       regress  Acquisition in the default build at offset 13
top_frm_oof_sonet            12     36      regress  Errored pattern runs of 3, 4, 1 and 6 frames: OOF at the 4th
top_frm_oof_sdh              12     36      regress  Runs of 4, 5, 1 and 7 frames: OOF at the 5th
top_frm_lof_sonet            12     116     regress  LOF after 24 ticks of OOF, cleared after 24 in frame, intermittent
                                                     in-frame gaps restart the count
top_frm_lof_sdh              12     116     regress  The same with SDH integration across short in-frame gaps
top_frm_los_sonet            12     75      regress  LOS pin with an all-zero line: LOS, OOF, LOF and recovery
top_frm_los_sdh              12     75      regress  The same in SDH mode
top_frm_slip_sonet           12     24      regress  A bit slip: OOF after 4 frames, re-acquisition at the new offset
top_frm_slip_sdh             12     24      regress  The same with 5 frames
top_soh_bip_sonet            24     24      regress  B1 and B2 at a 1e-5 bit error rate, counters and B2_SLOT frame by
                                                     frame, DCC and order-wire bytes
top_soh_bip_sdh              24     24      regress  The same at 3e-5 in SDH mode
top_soh_bip_sonet_12         12     24      ci       The same at 12 slots, the host clock at the core clock rate so
                                                     that a frame's reads end before the next check word
top_soh_bip_sdh_12           12     24      ci       The same in SDH mode
top_soh_bip_192              192    6       regress  B1 and B2 in the default build
top_soh_rei_sonet            24     20      regress  M1 REI-L counts
top_soh_rei_m0m1_192         192    6       regress  M0/M1 coding including values above 1536
top_soh_kbytes_sonet         12     100     regress  AIS-L 4 and 5 frames, RDI-L 4 and 8 frames, K1/K2 acceptance,
                                                     inconsistent K1, invalid K1 code, mode mismatch, S1 7 and 8 frames,
                                                     APS port levels
top_soh_kbytes_sdh           12     100     regress  The same with the SDH AIS-L persistence of 3
top_soh_kbytes_ring          12     100     regress  Ring rules: invalid K2 status
top_soh_j0_1byte_sdh         12     24      regress  1-byte J0 acceptance and TIM
top_soh_j0_16byte_sdh        12     128     regress  16-byte J0 with CRC-7, a CRC error, TIM set and cleared by an
                                                     expected-trace rewrite
top_soh_j0_64byte_sonet      12     196     regress  64-byte J0 acceptance in SONET mode (no TIM)
top_hpi_moves_sonet          12     40      ci       Increments, decrements and NDF on every STS-1, slot records
top_hpi_moves_sdh            12     40      ci       The same in SDH mode
top_hpi_states_sonet         12     36      regress  AIS for 2 and 5 frames, NDF recovery, 7 and 8 invalid pointers, three
                                                     new pointers, NDF with offset 800 once and 8 times
top_hpi_states_sdh           12     36      regress  The same in SDH mode
top_hpi_alt_ais_sonet        12     30      regress  Alternating AIS and normal pointers: LOP at the 8th frame
top_hpi_alt_ais_sdh          12     30      regress  The same in SDH mode: NORM kept
top_hpi_vote_majority        12     36      regress  Two bit errors in increment and decrement words, three errors that
                                                     only majority voting accepts
top_hpi_vote_8of10           12     36      regress  The same with 8-of-10 voting
top_hpi_ci_loss_48c          48     40      regress  STS-48c with one member's concatenation indicator replaced for 12
                                                     frames (LOPC after 8) and with AIS for 4 frames
top_hpi_ci_loss_48c_sdh      48     40      regress  The same as AU-4-16c in SDH mode
top_hpm_c2_sonet             12     78      regress  C2 UNEQ for 4 and 8 frames, mismatch, PDI code, all ones, 01h on a
                                                     path termination, a monitor and an unequipped path
top_hpm_c2_sdh               12     78      regress  The same with the SDH label rules and the J1 zero check
top_hpm_j1_16byte_sdh        12     60      regress  16-byte J1 acceptance, TIM, rewrite of the expected trace
top_hpm_j1_64byte_sonet      12     204     regress  64-byte J1 acceptance and TIM
top_hpm_g1_sonet             12     90      regress  RDI one frame short of and at the 10-frame persistence, ERDI codes
top_hpm_g1_sdh               12     90      regress  The same with the 5-frame persistence
top_es_drop_sonet            24     40      regress  STS-1, STS-3c and STS-12c paths justifying every 8 frames: drop-bus
                                                     invariants on every byte
top_es_drop_sdh              24     40      regress  The same in SDH mode
top_es_ppm_fast              24     40      regress  Line at +20 ppm with justifications every 16 frames
top_es_ppm_slow              24     40      regress  Line at -20 ppm
top_conc_lanes_sonet_24      24     30      regress  An STS-12c on the even slots (lanes 0 and 2) beside STS-3cs in
                                                     lanes 1 and 3 and STS-1s, the same structure terminated on the
                                                     transmit side, 1 to 8 B3 bits wrong in six VCs of every path and
                                                     one justification of the STS-12c each way: pointers, C2 and path
                                                     status against the models, correlator status of every record,
                                                     one-second NE against the model, one REI-P per errored VC equal
                                                     to its wrong bits, no far-end B3 error, the drop bus (known
                                                     failing)
top_conc_lanes_sdh_24        24     30      regress  The same in SDH mode with the AU-4-4c on the odd slots (lanes 1
                                                     and 3) and the AU-4s in lanes 0 and 2 (known failing)
top_fullline_noloss          192    20      regress  All 192 STS-1s justifying once every four frames, line at the
                                                     system rate: no byte lost or duplicated
top_pm_bip_sonet             48     22      regress  B1, B2, M1 and B3 errors against the correlator's one-second
                                                     counters (4-frame seconds), second by second
top_pm_bip_sdh               48     22      regress  The same as errored blocks in SDH mode
top_pm_bip_sonet_24          24     22      regress  The same as top_pm_bip_sonet at 24 slots
top_pm_bip_sdh_24            24     22      regress  The same in SDH mode
top_pm_bip_sonet_12          12     22      ci       The same as top_pm_bip_sonet at 12 slots
top_pm_bip_sdh_12            12     22      ci       The same in SDH mode
top_path_counts_erdi_sonet   12     36      regress  Every STS-1 PT and the odd ones with ERDI, three B3 bits wrong in
                                                     two VCs of five and REI-P 3 in one G1 of three from frame 8 to
                                                     27: PATH_PM0 NE and FE of every path in every second of 4 frames
                                                     against the model, errored blocks with ERDI and violations
                                                     without, and the ERDI bit of PATH_STATUS
top_path_counts_erdi_sdh     12     36      regress  The same in SDH mode, errored blocks on every path
top_latency_48               48     8       regress  Receive latency excluding the elastic-store fill (section 9.1)
top_latency_192              192    8       regress  The same in the default build
top_reset_core               12     10      ci       Core reset alone in mid-traffic: PSLVERR, idle drop bus, add
                                                     request and irq, access in the first pclk cycle after the release,
                                                     reset values, re-acquisition
top_reset_host               12     20      ci       Host reset alone during a transfer: abort, traffic and drop bus
                                                     undisturbed, the first access after the release is served
top_reprov_sonet             24     130     regress  STS-3c of group 0 in TIM and UNEQ split into three STS-1s at frame
                                                     56 and joined again at frame 112 while every other slot carries
                                                     traffic: every new path starts from its initial state, a record
                                                     that left reads initial, AIS-P on the drop bus follows section 1.4
top_reprov_sdh               24     130     regress  The same in SDH mode, where TIM and UNEQ give AIS-P
top_reprov_sonet_12          12     130     ci       The same as top_reprov_sonet at 12 slots
top_reprov_sdh_12            12     130     regress  The same in SDH mode
top_reprov_sec_sonet         12     130     regress  Split STS-1s at pointers 0, 1 and 2 beside paths at 0, 1, 2 and 88,
                                                     with channel clears and seconds of four frames: one-second B3
                                                     counts against the model
top_reprov_sec_sdh           12     130     regress  The same in SDH mode
top_los_lof_sonet            12     145     regress  LOS with an all-zero line for 35 frames (LOF), then a corrupted
                                                     framing pattern for 32 frames (LOF alone): server fail on every
                                                     slot, AIS-P on every slot, pointers back after LOF clears
top_los_lof_sdh              12     145     regress  The same in SDH mode
top_hpm_trace_xyx_sdh        12     148     regress  16-byte J1 and J0 traces X, Y, X, three messages each: acceptance,
                                                     TIM and the accepted trace in the model's frame
top_hpm_trace_xyx_sonet      12     582     regress  The same with a 64-byte J1 in SONET mode (no J0)
top_hpm_trace_crc_sdh        12     212     regress  16-byte J1: X accepted, four X with a CRC-7 error (not accepted),
                                                     Y with one errored message inside its run, per-path CRC error count
top_prov_sdh                 12     82      regress  A path in TIM with no AIS-P on TIM goes from PT to NIM and back
                                                     with no AIS-P and no NDF, and three paths in UNEQ, PLM and TIM step
                                                     through the AIS choices of the path configuration
top_prov_sonet               12     82      regress  The same in SONET mode
top_lo_fullline_48           48     44      regress  Every STS-1 with 28 VT1.5 justifying once every four frames, every
                                                     VT pointer moving once in four multiframes from frame 24: V1 marks
                                                     and every tributary byte on the drop bus after the AIS-V of
                                                     acquisition, which may happen once per tributary
top_lo_fullline_24           24     44      ci       The same in the 24-slot build, whose lane memories have two parity
                                                     banks as in the shipped sizes
top_lo_fullline_noloss       192    40      regress  The same on the full line (5,376 VT1.5): no tributary byte lost
                                                     or duplicated
top_lo_fullline_192          192    28      ci       The line of top_lo_fullline_noloss over
                                                     28 frames: no tributary byte lost
                                                     or duplicated, and the receive latency printed
top_lo_sink_selfcheck        24     36      regress  Every STS-1 with 28 VT1.5, no VT moves, drop words changed between
                                                     the design and the sink from frame 28: a tributary delayed by one
                                                     byte for two frames, a byte put into the next member's place, V1
                                                     marks moved, removed and added. The sink reports each fault on
                                                     its own tributary or STS-1 and nothing else
top_lo_sink_selfcheck_12     12     36      ci       The same at 12 slots
top_lo_ptr_sonet             12     100     regress  Three STS-1s of VT1.5, mixed groups and VT2: increments,
                                                     decrements, NDF, a new pointer without NDF, AIS-V for 5
                                                     multiframes, invalid pointers for 9 multiframes (LOP-V), H4 held
                                                     at 0 for 12 frames (LOM) while VT pointers move, PATH and TRIB
                                                     against the model in every frame from frame 28
top_lo_ptr_sdh               12     100     regress  The same in SDH mode
top_lo_defects_sonet         12     140     regress  Two STS-1s (28 VT1.5, mixed groups) with random BIP-2 errors: UNEQ,
                                                     PLM, VC-AIS and 111 on a PT and a NIM, RDI-V, RFI-V and ERDI codes
                                                     set at frame 44 and cleared at frame 90, the monitor's status of 11
                                                     tributaries against its model in every frame from frame 40
top_lo_defects_sdh           12     140     regress  The same in SDH mode
top_lo_ais_sonet             12     64      ci       Three STS-1s of VT1.5, mixed groups and VT2 with the drop-bus sink
                                                     strict: AIS-V at the source for 3 multiframes, invalid pointers
                                                     up to frame 40 (LOP-V from acquisition), H4 held for 12 frames
                                                     (LOM) while VT pointers move and one takes NDF. Every VT pointer
                                                     word on the drop bus is all ones while the model's action holds,
                                                     at most 3 frames after the record that sets or ends it, and every
                                                     other byte matches the source
top_lo_ais_sdh               12     64      ci       The same in SDH mode
top_lo_ais_poh_sonet         12     236     ci       Two STS-1s (28 VT1.5, mixed groups): UNEQ-V, PLM-V and TIM-V on
                                                     path terminations under each AIS choice (default, never, always,
                                                     alternate default) and on monitors, a PLM choice set to always and
                                                     back and a UNEQ choice set to never in service, TIM ended by
                                                     disabling it, a wrong trace with TIM disabled and the expected
                                                     trace with TIM enabled. Every V1 and V2 pair on the drop bus from
                                                     frame 28 against the action of the model's record before it, the
                                                     frame of every start and end of AIS-V against the model, the
                                                     monitor status of the 16 planned tributaries from frame 40
top_lo_ais_poh_sdh           12     236     regress  The same in SDH mode, where TIM and UNEQ give AIS-V by default
top_lo_pm_sonet              12     56      regress  Two STS-1s (28 VT1.5, mixed groups) with 30% of VCs sent with a
                                                     BIP-2 error and 15% with REI-V, VT justifications, RDI-V and
                                                     LOP-V on one tributary each throughout, then AIS-P of
                                                     STS-1 1 from frame 46: TRIB_PM0 to TRIB_PM2 of every tributary,
                                                     RS, MS and path counts in every second of 4 frames, monitor status
                                                     from frame 40 (seed 11)
top_lo_pm_sdh                12     56      regress  The same in SDH mode (seed 12)
top_lo_pm_sonet_2            12     56      regress  The same as top_lo_pm_sonet with seed 13
top_lo_deg_sdh               12     56      regress  The plan of top_lo_pm_sdh with DEG_LP set to DEGTHR 1 and DEGM 2:
                                                     dDEG and SD of every tributary of STS-1 0 in TRIB_STATUS after
                                                     every second, against the model's bad seconds, once two equal
                                                     seconds have fixed the model's state (seed 12)
top_lo_deg_sdh_2             12     56      regress  The same with seed 112
top_lo_deg_sdh_3             12     56      regress  The same with seed 212
top_lo_exc_sonet             12     248     regress  STS-1 0 with VT1.5, VT2 and VT6 groups, BER_LP 93h (dEXC x = 3):
                                                     both BIP-2 bits wrong in every VC of a VT1.5, a VT2 and a VT6
                                                     until the open block takes the model's window sum past SET, one
                                                     or two bits in 60% of the VCs of three more up to frame 112, the
                                                     rest clean, so that the VT6 clears within the run. dDEG, dEXC,
                                                     SD and SF of every tributary in TRIB_STATUS, the change bits
                                                     under IRQ_MASK_LP with irq and TRIB_NEXT, and the last SF and SD
                                                     on the protection port, in every frame from frame 40 against
                                                     the window model (seed 31)
top_lo_exc_sonet_2           12     248     regress  The same with BER_LP 39h (dDEG x = 3), seed 32
top_lo_exc_sonet_3           12     248     regress  The same with BER_LP 33h (both x = 3), seed 33
top_lo_exc_sdh               12     128     regress  The same tributaries in error from frame 48 to 96 in SDH mode with
                                                     DEGTHR 1 and DEGM 3: SD and dDEG from the seconds, SF and dEXC
                                                     clear (seed 34)
top_lo_exc_sdh_2             12     128     regress  The same with seed 134
top_lo_exc_sdh_3             12     128     regress  The same with seed 234
top_lo_exc_erdi_sonet        12     120     regress  STS-1 0 with 28 VT1.5, the odd ones with ERDI, BER_LP 63h (dEXC
                                                     x = 3), both BIP-2 bits wrong in every VC made before frame 96.
                                                     The window model of top_lo_exc_sonet takes two violations per
                                                     errored VC on every tributary, so dEXC and SF rise on all 28,
                                                     while a sum of errored blocks would stay below SET. Checked as
                                                     in top_lo_exc_sonet, with dEXC and bit 27 of every TRIB_STATUS
                                                     read at the end
top_lo_reprov_sonet          12     64      regress  VT group 2 of STS-1 0 changed from four VT1.5 to three VT2 while
                                                     member 3 is in LOP-V: member 3 reads as cleared in the pointer
                                                     interpreter and the monitor and counts nothing, the VT2s come up
                                                     with the model, other tributaries undisturbed
top_lo_reprov_sdh            12     64      regress  The same in SDH mode
top_lo_ber_sonet             48     44      regress  Every STS-1 with 28 VT1.5, all STS and VT pointers equal, bit errors
                                                     at 1e-3 from frame 24 (framing and STS pointers spared) and REI-V
                                                     in 15% of VCs: the counts of every tributary of two STS-1s, RS, MS
                                                     and path counts in every second, and the monitor status, against
                                                     the models fed with the bytes received (seed 21)
top_lo_ber_sdh               48     44      regress  The same in SDH mode (seed 22)
top_lo_ber_sonet_2           48     44      regress  The same as top_lo_ber_sonet with seed 23
top_lo_irq_sdh               12     64      regress  Interrupt walk: IRQ_MASK_LP set and the changes of acquisition
                                                     walked off at frame 28, then tributary 13 to AIS-V and back by
                                                     NDF. irq rises in the frame of the model's change or the next,
                                                     each change is found in four reads (global IRQ_SUMMARY, correlator
                                                     IRQ_SUMMARY, TRIB_NEXT, TRIB_CHANGE) and irq falls after the
                                                     write-back
top_lo_tu3_sonet             12     60      regress  Two STS-3c, TUG-3s of TU-3 and of TUG-2s (TU-11, TU-12, TU-2
                                                     mixed): TU-3 increments, decrements, NDF and a new pointer without
                                                     NDF, TU-3 AIS for 8 frames left by NDF, invalid TU-3 pointers for
                                                     12 frames (LOP) and back, TUG-2 tributaries moving. The pointer
                                                     record of every TU-3 and of five TUG-2 tributaries and the H4
                                                     machines against the model in every frame from frame 28, every
                                                     VC-4 byte on the drop bus against the bytes sent
top_lo_tu3_sdh               12     60      regress  The same with AU-4s in SDH mode
top_lo_tu3_defects_sonet     12     60      regress  The same stimulus: AIS and LOP of each TU-3 in TRIB_STATUS in
                                                     every frame in which the model has held its state for two frames,
                                                     the change bits, NDS in every second of 4 frames in which the
                                                     TU-3 was in one state throughout, and TU-3 AIS on the drop bus
                                                     while the model's action holds, at most three frames after its
                                                     change
top_lo_tu3_defects_sdh       12     60      regress  The same in SDH mode
top_lo_tu3_reprov_sonet      12     56      regress  TUG-3 1 of an STS-3c changed from TUG-2s to a TU-3 and TUG-3 2
                                                     from a TU-3 to seven TUG-2s of TU-12 at one multiframe boundary
                                                     in service: the new tributaries come up with the model, the
                                                     removed ones read as cleared, other tributaries undisturbed and
                                                     every VC-4 byte on the drop bus as sent
top_lo_tu3_reprov_sdh        12     56      regress  The same in SDH mode
top_lo_tu3_vc3_sonet         12     76      regress  The TU-3s of top_lo_tu3_sonet under AU-4 pointers of 435, the TU-3
                                                     pointers justifying, B3 corrupted and REI sent in 30% of the VC-3s,
                                                     RDI for 20 frames on one VC-3 and C2 unequipped then 13h and back
                                                     on another: the path status of the member slot's record in every
                                                     frame from frame 28, its accepted J1 from the frame after its
                                                     acceptance, and its PATH_PM0 in every second of 4 frames against
                                                     a path model fed with the VC-3 bytes as sent (seed 41)
top_lo_tu3_vc3_sonet_2       12     76      regress  The same as top_lo_tu3_vc3_sonet with seed 141
top_lo_tu3_vc3_sonet_3       12     76      regress  The same with seed 241
top_lo_tu3_vc3_sdh           12     76      regress  The same in SDH mode (seed 42)
top_lo_tu3_vc3_sdh_2         12     76      regress  The same as top_lo_tu3_vc3_sdh with seed 142
top_lo_tu3_vc3_sdh_3         12     76      regress  The same with seed 242
top_lo_tu3_ais_sonet         12     80      ci       The TU-3s of top_lo_tu3_vc3_sonet with steady pointers: C2 of one
                                                     VC-3 unequipped, then 13h and back, under UNEQ choices always,
                                                     never and default and PLM choices default, never and always, all
                                                     written in service, and TIM of another VC-3 under the choices
                                                     always, never and default, then TIM disabled. Every TU-3 pointer
                                                     word on the drop bus from frame 28 against the action of the VC-3
                                                     path model, the frame of every start and end of TU-3 AIS against
                                                     the model, and the path status and counts of top_lo_tu3_vc3_*
top_lo_tu3_ais_sdh           12     80      regress  The same in SDH mode
top_tu3_mix_plm_sonet        12     40      regress  An AU-4 on slots 3, 7 and 11 with a TU-3 in TUG-3 0 and 2 and seven
                                                     VT1.5 groups in TUG-3 1, the VC-3 of TUG-3 0 sent with C2 13h: on
                                                     the drop bus no AU-4 AIS-P, TU-3 AIS on TUG-3 0 only and every
                                                     byte of TUG-3 1 and 2 equal to the byte sent, path and tributary
                                                     status against the models in every frame
top_tu3_mix_plm_sdh          12     40      regress  The same in SDH mode
top_tu3_mix_ais_sonet        12     40      regress  The same AU-4 with the TU-3 of TUG-3 0 all ones from frame 8
top_tu3_mix_ais_sdh          12     40      regress  The same in SDH mode
top_ms_exc_sonet             12     48      regress  Every B2 bit inverted in frames 6 to 21 under BER_MS 63h: dEXC,
                                                     dDEG, SF and SD of MS_STATUS, line_sf, line_sd and the protection
                                                     port against the window model of section 6.1 of the correlator
                                                     specification in every frame
top_ms_exc_sdh               12     48      regress  The same in SDH mode with seconds of 4 frames, DEGTHR 1 and
                                                     DEGM 2: SD and dDEG from the seconds, SF and dEXC clear
top_path_exc_erdi_sonet      12     56      regress  Every path PT, eight of twelve with ERDI, BER_HP at reset, every
                                                     B3 bit inverted for nine frames: dEXC and SF of every path
                                                     against the window model in every frame, NE of every second in
                                                     errored blocks with ERDI and in violations without
top_lo_tim_sonet             12     612     regress  J2 traces X, Y and X, three whole messages each, on a VT1.5, a
                                                     VT2 and a VT6 with TIM enabled and on a VT1.5 without: monitor
                                                     status from frame 40 and accepted J2 words from frame 28 against
                                                     the monitor model in every frame, TIM set on Y and cleared on X
top_lo_tim_sdh               12     612     regress  The same in SDH mode
===========================  =====  ======  =======  ==================================================================

4.1 Transmit tests
------------------

The transmit tests are listed in the following table with their build,
frame budget, tier and purpose. The frame budget counts transmitted frames
after bring-up.

=========================  =====  ======  =======  ==================================================================
Test                       Build  Frames  Tier     Purpose
=========================  =====  ======  =======  ==================================================================
top_tx_selfcheck_sonet     48     30      regress  Add source against the far end with no design: the scrambled
                                                   add frames pass every check, and one flipped payload byte fails
top_tx_selfcheck_sdh       48     30      regress  The same in SDH mode
top_tx_selfcheck_lo        48     30      regress  The same with mixed VT groups on every fourth STS-1: every
                                                   tributary read with no BIP-2, pointer or label fault, one V1 mark
                                                   per tributary and superframe, each on a V1 byte, and one flipped
                                                   VC byte seen as one BIP-2 error
top_tx_model_sonet         48     54      regress  STS-1s, an STS-3c and an STS-12c, every path justifying once in
                                                   four frames and one NDF, three paths terminated, overhead
                                                   registers set, two terminated STS-1s of VT1.5 and of mixed VT
                                                   groups with every other tributary terminated under its own
                                                   label, ERDI choice, extended label and J2 trace: every byte
                                                   against the model, V5, J2 and K4 included (seed 11)
top_tx_model_sonet_2       48     54      regress  The same with seed 12
top_tx_model_sdh           48     54      regress  The same in SDH mode with an AU-4 (seed 13)
top_tx_just_sonet          24     32      regress  Drop bus looped to the add bus, every receive pointer justifying
                                                   once in four frames: legal pointers, no byte lost or repeated,
                                                   generated and received justification counts equal
top_tx_just_sdh            24     32      regress  The same in SDH mode
top_tx_just_sonet_12       12     32      ci       The same as top_tx_just_sonet at 12 slots
top_tx_just_sdh_12         12     32      regress  The same in SDH mode
top_tx_release_sonet       24     30      regress  Forced AIS-P and forced unequipped released while the source
                                                   justifies in the release frame: three equal pointers accepted,
                                                   no misaligned byte after acceptance, unequipped SPEs all zero
top_tx_release_sdh         24     30      regress  The same in SDH mode
top_tx_release_sonet_12    12     30      regress  The same as top_tx_release_sonet at 12 slots
top_tx_release_sdh_12      12     30      ci       The same in SDH mode
top_tx_rei_fast_sonet      12     38      ci       Receive line 20 ppm fast with B2 and B3 errors: REI-L and every
                                                   path's REI-P sum equal the received violations
top_tx_rei_slow_sdh        12     38      ci       The same with the line 20 ppm slow in SDH mode
top_tx_rei_erdi_sonet      12     32      regress  Every receive path PT with ERDI, three B3 bits wrong in every
                                                   other VC for eight VCs: one G1 at the far end per errored VC,
                                                   its REI-P the BIP violation number of that VC
top_tx_rdi_sonet           12     110     regress  AIS-L of six frames and AIS-P of four frames on the receive
                                                   side: RDI-L and RDI-P sent for 20 frames
top_tx_rdi_sdh             12     110     regress  The same in SDH mode, RDI sent for the length of the defect
top_tx_reset               12     27      regress  Core reset in mid-frame with the transmitter running: no add
                                                   request or ``line_tx_valid`` in reset or sweep, an access in the
                                                   first cycle after reset, a clean line again after the sweep
top_tx_add_silent          48     10      regress  Add bus silent: ADD_MISS saturates at 65,535 within eight frames,
                                                   and one frame after a write that clears it, it holds about that
                                                   frame's number of requested words
top_tx_add_silent_12       12     29      ci       The same at 12 slots, where the count saturates within 28 frames
=========================  =====  ======  =======  ==================================================================

The loop tests feed ``line_tx`` back into ``line_rx`` (``+tx_loop=1``). Each
test first runs a clean loop, reading the receive counters at
``+clean_base`` (add frame 6) and checking at ``+clean_end`` (add frame 12)
that the framer and section monitor see no defect and no B1, B2 or REI-L
count, and that every 13th path is in NORM with no defect and no B3 count in
the last second. The test then runs the phase given by ``+loop_phase`` from
the next add frame. The loop tests are listed in the following table.

===========================  =====  ======  =======  ==================================================================
Test                         Build  Frames  Tier     Purpose
===========================  =====  ======  =======  ==================================================================
top_tx_loop_sonet            192    12      regress  Clean loop only, counts read at add frame 6 and checked at 11
top_tx_loop_sdh              192    12      regress  The same in SDH mode
top_tx_loop_sonet_48         48     13      regress  Clean loop only
top_tx_loop_sdh_48           48     13      regress  The same in SDH mode
top_tx_loop_error_sonet      24     18      regress  One bit error in slot 5 of one frame, counted once in B1, B2 and
                                                     the looped REI-L
top_tx_loop_error_sdh        24     18      regress  The same in SDH mode
top_tx_loop_path_sonet       24     35      regress  AIS-P from the add bus on path 7 and forced on path 11,
                                                     unequipped from the add bus on path 9 and forced on path 12, each
                                                     seen by the receiver and cleared after the release
top_tx_loop_path_sdh         24     35      regress  The same in SDH mode
top_tx_loop_ais_l_sonet      24     27      regress  Forced line AIS for six frames, AIS-L declared and cleared by the
                                                     receiver
top_tx_loop_ais_l_sdh        24     27      regress  The same in SDH mode
top_tx_loop_error_sonet_12   12     18      ci       Error phase at 12 slots
top_tx_loop_error_sdh_12     12     18      ci       Error phase in SDH mode at 12 slots
top_tx_loop_path_sonet_12    12     35      regress  Path phase, the forced unequipped path 8 at 12 slots
top_tx_loop_path_sdh_12      12     35      regress  Path phase in SDH mode, the forced unequipped path 8 at 12 slots
top_tx_loop_ais_l_sonet_12   12     27      regress  Line AIS phase at 12 slots
top_tx_loop_ais_l_sdh_12     12     27      regress  Line AIS phase in SDH mode at 12 slots
top_tx_lo_loop_sonet         24     140     regress  Every STS-1 with 28 VT1.5, every tributary justifying once in
                                                     four superframes, the even slots terminated: every sampled
                                                     tributary in NORM with its label and no defect, no far-end BIP-2
                                                     error, then one bit error in a VC of slot 2 counted as one errored
                                                     block and one REI-V, sent once, and no RFI after the RFI window
top_tx_lo_loop_mixed_sdh     24     156     regress  VT1.5, VT2 (TU-12) and VT6 (TU-2) groups mixed in every STS-1,
                                                     clean loop, then forced AIS on a terminated and a passed
                                                     tributary and forced unequipped on two terminated ones, released
                                                     while the source justifies in the release superframe: AIS-V and
                                                     UNEQ seen and cleared, the pointer accepted again, the release
                                                     justification sent, RDI-V from the terminated tributary in one
                                                     run of 1 to 6 V5 bytes
top_tx_lo_force_sonet        24     128     regress  The same with 28 VT1.5 in SONET mode, where the RDI-V run must
                                                     still be open at the end
top_tx_lo_loop_sonet_12      12     128     regress  top_tx_lo_loop_sonet at 12 slots
top_tx_lo_loop_mixed_sdh_12  12     128     regress  top_tx_lo_loop_mixed_sdh at 12 slots
top_tx_lo_force_sonet_12     12     128     regress  top_tx_lo_force_sonet at 12 slots
top_tx_lo_reset_core         24     119     regress  Mixed VT structure, core reset in mid-frame: no add request,
                                                     ``line_tx_valid`` or ``irq`` in reset, transmit read and write
                                                     answered with PSLVERR in reset and in the sweep, the write without
                                                     effect, a clean far end after reconfiguration
top_tx_lo_reset_host         24     71      regress  VT1.5, host reset over a transmit read in flight: the read is
                                                     aborted, PREADY stays low in reset, a read in the first pclk
                                                     cycle after it is answered, the far end stays clean
===========================  =====  ======  =======  ==================================================================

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
Far end                     First whole VC read at the phase-0 SPE two superframes      Section 1.9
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
10, so its payload check can pass from add frame 11. The counts are read at
add frame 6, as in the 48-slot build.

The tests of the following table run with the receive
line as its own source, except ``top_tx_tu3_loop_sdh``. The frame budget
counts add frames.

===========================  =====  ======  =======  ==================================================================
Test                         Build  Frames  Tier     Purpose
===========================  =====  ======  =======  ==================================================================
top_tx_tu3_sdh               12     40      ci       Two AU-4s of TUG-3s: five TU-3s (two with their VC-3 terminated)
                                                     justifying once in four frames and one NDF, and a TUG-3 of
                                                     TUG-2s of VT1.5, VT2 and VT6 groups at rest: every VC-3 in order
                                                     with no B3 error and every TUG-2 tributary read with no fault
top_tx_tu3_loop_sdh          12     40      regress  The same with ``line_tx`` looped to ``line_rx`` and the receiver
                                                     provisioned alike: every TU-3 and TUG-2 tributary in NORM at the
                                                     receiver, every VC-3 with no defect and no B3 count in the last
                                                     second
top_tx_tu3_ais_sdh           12     32      regress  The same structure, with forced AIS on a TU-3 whose VC-3 is
                                                     terminated (add frames 14 to 22). The source decrements in frame
                                                     17 and increments in the release frame: every AIS frame all ones,
                                                     the pointer accepted again and every VC-3 in place after
                                                     acceptance. The TUG-2s are not checked
top_tx_tu3_uneq_sdh          12     32      regress  The same with forced unequipped: VC-3s inside the window zero
                                                     except B3, the source pointer kept and the release decrement
                                                     followed, every VC-3 in place afterwards
top_tx_rei_v_fast_sonet      24     72      regress  Receive line 20 ppm fast, two STS-1s of 28 VT1.5 on both sides,
                                                     every tributary terminated. For six superframes every block of
                                                     one slot and about half of the other's carry a wrong BIP-2: the
                                                     REI-V bits at the far end equal the errored blocks tributary by
                                                     tributary, and none follows in the last eight frames
top_tx_rei_v_fast_sonet_12   12     72      regress  The same at 12 slots (known failing)
top_tx_rei_v_slow_sdh        24     72      regress  The same with the line 20 ppm slow in SDH mode
top_tx_rei_v_slow_sdh_12     12     72      regress  The same at 12 slots (known failing)
top_tx_rdi_v_sonet           24     125     regress  The same structure, tributaries terminated at add frame 20. One
                                                     AIS pointer on receive tributary 117 (one superframe of server
                                                     failure in SONET): exactly one run of 20 RDI-V bits on the
                                                     transmitted tributary 117 and none on any other
top_tx_rdi_v_sonet_12        12     125     regress  The same at 12 slots
top_tx_rdi_v_sdh             24     57      regress  The same in SDH mode with three AIS pointers ended by an NDF
                                                     pointer (``+lo_ais=3``, ``+lo_ndf=1``), so the receiver is in
                                                     AIS-V for one superframe: exactly one RDI-V bit
top_tx_rdi_v_sdh_12          12     57      regress  The same at 12 slots
top_tx_rdi_v_long_sonet      24     145     regress  The same as top_tx_rdi_v_sonet with four AIS pointers
                                                     (``+lo_ais=4``) followed by normal pointers, six superframes of
                                                     server failure: exactly one run of 25 RDI-V bits
top_tx_rdi_v_long_sonet_12   12     145     regress  The same at 12 slots
top_lo_counts_erdi_sonet     12     84      regress  Two STS-1s of 28 VT1.5 on both sides, the odd receive tributaries
                                                     with ERDI, every transmit tributary terminated. For eight
                                                     superframes from frame 28 both BIP-2 bits are wrong in two VCs
                                                     of three: TRIB_PM0 of every tributary in every second of 4
                                                     frames, NE in errored blocks with ERDI and in violations
                                                     without, and one REI-V at the far end per errored VC on every
                                                     tributary
===========================  =====  ======  =======  ==================================================================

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

4.2 Frame budgets
-----------------

The frame budgets of the longest tests follow from the rules that they
check. A J2 or J1 trace is accepted on the third identical message, so
``top_lo_tim_*`` sends three whole messages of X, of Y and of X again. J2
carries one byte a multiframe, so each 16-byte message takes 64 frames and
the nine messages take 576 frames from the first message start after frame
24, when every VT pointer has been acquired. ``top_hpm_trace_xyx_sonet``
sends nine 64-byte J1 messages at one byte a frame from frame 4 and reads
the accepted trace two frames after the last one ends (frame 582).

``top_fullline_noloss`` starts the line justifications at frame 6, every
head once in four frames. A group starts at a sampled fill of 4 to 9, and
its generator adjusts only when the sampled fill reaches ``FILL_LOW`` or
``FILL_HIGH`` (elastic store specification, section 4.3), so a head can need
up to five line justifications before its first drop adjustment. The 20
frames give every head three or four line justifications. Whether every
head adjusts within the run is not checked (known issues, section 2).
``top_lo_fullline_noloss`` moves the VT pointers from frame 24, after the
AIS-V of acquisition, each tributary once in four multiframes, so the last
tributary moves in the multiframe that starts at frame 36 and its move
reaches the drop bus by frame 40.

``top_lo_exc_*`` compare the one-second counts of every tributary to the end
of the run, after their last defect event. In SONET mode that event is the
clearing of the VT6, between frames 185 and 200. The framer state of
``top_frm_lof_*`` last changes by frame 113, when the last errored run ends
and the framer is in frame again, and their budget is 116 frames.

4.3 Low-order path monitor bench
--------------------------------

The tests of the low-order path monitor's bench (section 1.10) are listed in
the following table with their frame budget and tier.

=========================  ======  =======  =========================================================
Test                       Frames  Tier     Case
=========================  ======  =======  =========================================================
lpm_basic_sonet            40      regress  Four STS-1s of VT1.5, one mixed, one of VT2, random BIP-2
                                            errors and REI, every record
lpm_basic_sdh              40      regress  The same in SDH mode with every cycle valid
lpm_label_sonet            110     ci       UNEQ, PLM, VC-AIS, 001 against 100, PT and NIM, RDI-V and
                                            RFI-V set and cleared, a label changed in service
lpm_label_sdh              110     regress  The same in SDH mode
lpm_j2_sonet               280     ci       J2 acceptance with CRC-7, TIM, CRC errors counted
lpm_j2_sdh                 280     regress  The same in SDH mode
lpm_erdi_sonet             110     regress  ERDI codes 101, 110 and 010 from Z7, V5 bit 8 ignored, one and
                                            two BIP-2 errors with and without ERDI
lpm_ext_sdh                800     regress  Extended label frame in K4 bit 1, accepted and mismatched
lpm_ptr_sonet              52      regress  VT justifications and NDF, AIS-V, LOP-V, tributary and
                                            path server fail (V5 not applied)
lpm_ptr_sdh                52      regress  The same in SDH mode
lpm_ais                    20      regress  AIS-V replacement of the looked-up tributaries
lpm_clear                  32      regress  CLR_VTG of a group: its records read the initial state
lpm_clear_both             32      regress  CLR_VTG of one group and CLR_STS3 of another in the same
                                            lane in one cycle: the other groups keep their records
lpm_first_jump_sdh         48      ci       First V5, J2 and K4 after a VT pointer jump
lpm_first_struct_sonet     48      regress  First V5, J2 and K4 after a VT group changes type
lpm_first_v5_sonet         28      regress  Tributaries whose V5 lies between V1 and V2 from the first
                                            frame, every V5 with REI: the first record carries it
lpm_first_v5_sdh           28      regress  The same in SDH mode with every cycle valid
lpm_full_lane              16      regress  Every STS-1 of 28 VT1.5 with equal pointers, random BIP-2
                                            errors, status reads of random tributaries running
lpm_full_lane_full_rate    16      regress  The same with every cycle valid
lpm_full_lane_seed2        16      regress  The same on seed 2
lpm_full_lane_seed3        16      regress  The same on seed 3
lpm_tu3_ptr_sonet          40      regress  Two TU-3s among the VT slots: AIS, LOP, justifications,
                                            server fail and TU-3 AIS, one record a frame at each H3
lpm_tu3_ptr_sdh            40      regress  The same in SDH mode
=========================  ======  =======  =========================================================

4.4 Unit benches
----------------

The test lists of the unit benches are given in the following table with
the specification that lists their tests and the number of tests in each
tier.

========================  ===============================================  ====  =======
Bench                     Unit specification                               ci    regress
========================  ===============================================  ====  =======
``dv/unit/common``        Common memory, synchronizer and interrupt        9     23
                          blocks
``dv/unit/dcpm``          Defect correlator and performance monitor        8     26
``dv/unit/es``            Elastic store and pointer generator              3     24
``dv/unit/frm``           Receive framer                                   4     16
``dv/unit/host``          Host block                                       2     26
``dv/unit/hpi``           High-order pointer interpreter                   6     29
``dv/unit/hpm``           High-order path monitor                          6     32
``dv/unit/lpi``           Low-order pointer interpreter                    5     28
``dv/unit/lpi/smoke``     Low-order pointer interpreter                    0     11
``dv/unit/lpm``           Low-order path monitor (section 4.3)             3     20
``dv/unit/lpm/smoke``     Low-order path monitor                           3     10
``dv/unit/soh``           Section and line monitor                         5     18
``dv/unit/tx``            Transmit overhead generator                      3     14
``dv/unit/tx_hpoh``       Transmit overhead generator                      2     24
``dv/unit/tx_lpg``        Transmit overhead generator                      3     7
``dv/unit/tx_toh``        Transmit overhead generator                      4     17
========================  ===============================================  ====  =======

5 Cover points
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

The properties are counted by Verilator's user coverage, and a covergroup
bin counts like a property. ``make coverage`` sums the hits of every user
coverage point whose label or hierarchical name holds ``C<number>_`` over the
tests of the last run, and lists each number of the table with its hits. A
number with no such point, or with no hit, fails the target unless
``dv/known_coverage.txt`` lists it for the tier of the run with its reason
(section 3.2).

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

6 Line and branch coverage
==========================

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
which holds only a package, is excluded. The macro choice functions of the
RAM wrappers, which run at elaboration only, the structural top level
``rtl/top/fzo_top.sv`` and the pulse synchronizer that no unit instantiates
are excluded as well.

A shortfall that is known stands in ``dv/known_coverage.txt`` with its tier
and reason, either as ``ci unit rtl/<folder> lines|branches <figure>`` or as
``ci C<number>`` for a cover point, and is also listed in
``doc/known_issues.rst`` (section 3.2). ``make coverage`` takes the tier from
the results of the last test run and accepts only the shortfalls of that
tier. A unit figure listed there fails the target only when it falls below
the listed figure. A file under ``rtl/`` that holds a procedural block but has
no point in the merged data was compiled by no test of the run, and fails
the target. The target also fails for a test of the run that failed or
left no readable coverage file, except a test of ``dv/known_failing.txt``,
whose data are not counted. It prints the table of units, the hits of every
cover point and a closing count of the units and cover points that passed
and failed.

7 Proofs
========

SymbiYosys proves at small sizes what simulation reaches least easily: the
read-modify-write hazard logic of the lane memories, one slot of each
time-multiplexed machine and the tables that records and clears share.
``make formal`` (``scripts/formal.sh``) runs every task of every ``.sby``
file under ``dv/formal`` as a proof of its own, named
``<folder>_<file>_<task>``, as many side by side as the cores it is given
(``nproc``, which follows the affinity mask, or ``FORMAL_JOBS``). Every
process of a proof may use 600 s of CPU time (``FORMAL_BUDGET``), so that a
proof decides the same on a loaded machine, and a wall-clock limit of five
budgets stops a hang. A proof that fails, errors or is still undecided at
its budget fails the target, and the last line gives the counts of passed
and failed proofs. Every property is also written as a concurrent assertion
in the unit's bound checker and runs in simulation.

The proofs are listed in the following table with the task, engine, mode
and depth given in their files, each within the budget of 600 CPU-s. A
``prove`` task of abc pdr is unbounded and takes no depth. A ``prove`` task
of smtbmc is a k-induction of the depth given, which is unbounded once its
induction step passes. A ``bmc`` task is bounded at its depth, and a
``cover`` task must reach every cover property of its harness within its
depth.

=========================  ===========  ===============  =====  =====  ============================================
Proof file                 Task         Engine           Mode   Depth  Property
=========================  ===========  ===============  =====  =====  ============================================
lane_mem/lane_mem          -            abc pdr          prove  -      Every guarantee of the lane memory checker,
                                                                       two banks, quiet window ``K = 4``
lane_mem/lane_mem_k6       -            abc pdr          prove  -      The same with ``K = 6``
lane_mem/lane_mem_three    -            abc pdr          prove  -      The same with three banks, ``K = 4``
lane_mem/lane_mem_forward  -            abc pdr          prove  -      The same with three banks and the forward
                                                                       of the 12-slot build
lane_mem/lane_mem_repeat   bmc          smtbmc bitwuzla  bmc    28     12-slot rotation: one record read every
                                                                       third cycle with scrubs, host accesses and
                                                                       clears, every read returning the newest
                                                                       update of a model applied in read order
lane_mem/lane_mem_repeat   cover        smtbmc yices     cover  16     Covers of the rotation harness
lane_mem/lane_mem_dense    bmc          smtbmc bitwuzla  bmc    70     Scrub and host progress in a dense run of
                                                                       two banks
lane_mem/lane_mem_dense    cover        smtbmc bitwuzla  cover  24     Covers of the dense-run harness
cnt/cnt                    prove        abc pdr          prove  -      Count table of two lanes and four entries:
                                                                       a read returns its completed second
                                                                       exactly, an idle entry reads zero
cnt/cnt                    cover        smtbmc yices     cover  24     Covers of the count table harness
frm/frm                    -            smtbmc yices     prove  6      OOF and in-frame machine
soh/soh_b2                 -            abc pdr          prove  -      B2 accumulator of one slot
hpi/hpi                    prove        abc pdr          prove  -      Accepted pointer changes only by a legal
                                                                       increment, decrement or new pointer
hpi/hpi                    cover_bmc    smtbmc yices     cover  24     Covers of the pointer slot harness
lpi/lpi                    prove        abc pdr          prove  -      Accepted tributary pointer changes only by
                                                                       a legal increment, decrement or new pointer
lpi/lpi                    cover_bmc    smtbmc yices     cover  24     Covers of the tributary harness
hpm/hpm_filt               prove_sonet  abc pdr          prove  -      C2 acceptance and RDI filter of one path,
                                                                       SONET persistence
hpm/hpm_filt               prove_sdh    abc pdr          prove  -      The same with SDH persistence
es/es                      -            abc pdr          prove  -      System timing phase and re-phase rule, four
                                                                       slots
es_fifo/fifo               prove        smtbmc yices     prove  12     One FIFO of the 12-slot build at a depth of
                                                                       4: bytes out equal bytes in, in order,
                                                                       shifted only at H3 and the byte after it,
                                                                       through the packed memory
es_fifo/fifo               cover        smtbmc yices     cover  24     Covers of the FIFO harness
host/host_hs               prove        abc pdr          prove  -      APB request handshake across both resets,
                                                                       both clocks free
host/host_hs               cover        smtbmc yices     cover  40     Covers of the handshake harness
lpm/lpm_record             -            smtbmc yices     prove  6      Low-order record update of every read
                                                                       (section 7.3)
lpm/lpm_lane               -            smtbmc yices     prove  6      Channel clear of one low-order record
                                                                       (section 7.4)
dcpm/dcpm_trib             -            smtbmc yices     prove  5      One entry of the correlator's tributary
                                                                       table (section 7.5)
lpg_j2/lpg_j2              bmc          smtbmc yices     bmc    72     J2 swap and select bits of 40 tributaries:
                                                                       a read returns what a flop array written in
                                                                       the cycle of each write would hold
lpg_j2/lpg_j2              cover        smtbmc yices     cover  60     Covers of the J2 state harness
tx_hptr/tx_hptr            prove        smtbmc yices     prove  20     Sent AU/STS pointer of one slot changes only
                                                                       by a legal increment, decrement, NDF or a
                                                                       move into or out of AIS (section 7.2)
tx_hptr/tx_hptr            cover_bmc    smtbmc yices     cover  60     Covers of the slot harness
tx_lpg/tx_lpg              -            smtbmc yices     prove  75     Sent VT1.5 pointer of one tributary, the
                                                                       same rules per superframe (section 7.2),
                                                                       left out
=========================  ===========  ===============  =====  =====  ============================================

A proof that does not close within its budget is named in
``dv/formal/left_out.txt`` with its reason and in the known issues. It is
left out of ``make formal`` and runs only when a filter names it (for
example ``bash scripts/formal.sh tx_lpg``). The proofs left out are listed
in the following table.

=============  ==========================================================================
Proof file     Reason
=============  ==========================================================================
tx_lpg/tx_lpg  The k-induction at depth 75 fails on unreachable states of the lane's
               records and lane memory, and abc pdr is undecided after 10 minutes. The
               sweep counter of the lane memory checker needs a depth beyond the
               168-cycle record sweep, which also keeps a cover run from showing
               reachability
=============  ==========================================================================

The proofs that need the RAM contents of a lane replace the RAM wrappers by
the one-entry models in ``dv/formal/common``, which keep the data of one
fixed entry and return a free value for every other read, so they allow
every behaviour of the real RAM.

7.1 Lane memory
---------------

``lane_mem``, ``lane_mem_k6`` and ``lane_mem_three`` check every guarantee
of ``fzo_lane_mem_chk`` (common blocks specification, section 6) with its
caller rules as assumptions, at eight records of four bits and four reads
in flight. Scrubs may be offered in any cycle on any bank, and host accesses
and resets are free, so every dense run of events with scrubs and host
accesses in its idle cycles is among the traces covered. ``lane_mem`` and
``lane_mem_k6`` prove the two-bank memory of the shipped builds,
``lane_mem_three`` the three-bank memory without the forward, and
``lane_mem_forward`` the three-bank memory with the forward of the 12-slot
build, in which a real read of a record whose writeback is in flight takes
that writeback as its data.
``lane_mem_dense`` drives a two-bank memory of eight records with a read
and a writeback of the next bank in every valid word, at the writeback
latency of 4 cycles of the path monitor, and checks that a scrub is
admitted and a host request acknowledged within 30 cycles. Its harness
assumes that within every 10 cycles an idle cycle follows a word of each
bank.

``lane_mem_repeat`` drives the word rotation of the 12-slot build, a read
of one record every third cycle with scrubs, host accesses and clears
between, and checks that every read returns the newest update of a model
that applies the updates in read order. It is bounded at 28 cycles,
because its unbounded runs were undecided at the budget (known issues).
The caller rule ``rule_real_read_not_in_flight`` stays on for every read
that the forward does not serve.

7.2 Transmit pointer proofs
---------------------------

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

===========  =================================  ==============================================
Proof        Design and size                    Stimulus
===========  =================================  ==============================================
``tx_hptr``  ``fzo_tx_hptr``, ``STS_NUM = 12``  Head of a ``CONC_1`` slot, five words a frame
                                                (frame start, H1, H2, H3, byte after H3)
``tx_lpg``   ``fzo_tx_lpg_lane`` lane 0,        Tributary 0 as a VT1.5, five bytes a
             ``STS_NUM = 24``, the smallest     superframe (V1, V2, V3, byte after V3, V4),
             build with an even word count      one every six cycles, after the record sweep
===========  =================================  ==============================================

The proofs leave out concatenation members, VT2, VT6 and TU-3 tributaries,
SONET mode of the low-order stage, the payload bytes between the pointer
bytes, the justification counts and the mark checks. The bound checkers
``dv/chk/fzo_tx_hptr_chk.sv`` and ``dv/chk/fzo_tx_lpg_chk.sv`` apply the
same tracker to every slot, VT and TU-3 in simulation. There a slot or
tributary whose source breaks the rules in a frame is not judged in that
frame, because the generator passes the word as it came. A V3 that carries
a V5, J2 or K4 generated for a terminated tributary is accepted in a
decrement frame. A TU-3 is judged with the mode decided at its H3 for H3
and the byte after it, and with the mode of the previous H3 for its H1 and
H2.

7.3 Low-order record update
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

7.4 Low-order channel clear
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

7.5 Tributary table entry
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

Every property of sections 7.3 to 7.5 is also a concurrent assertion in the
unit's checker (``fzo_rx_lpm_chk`` and ``fzo_dcpm_chk``), over every record
and entry of every lane, except the stage order of section 7.3 and the
invariants that make the proofs inductive.

8 Mutants
=========

The deliberate faults stand in ``dv/mutants/mutants.tsv``, one a row. They
are test bugs, each applied by ``make mutants`` to its own copy of the tree
and never to the product. The table holds 30 rows, three for each of ten
units and half of them in control logic, drawn with ``shuf`` by
``scripts/mutants.py draw`` when the unit's own tests first passed. A row
whose line is gone is replaced by ``scripts/mutants.py redraw`` with a row of
the same unit and kind. The fields of a row are listed in the following
table.

======  ============================================================================
Field   Content
======  ============================================================================
id      Row number. A row leaves the table only when it does not build or its line
        is gone, and a later draw only adds rows
unit    Unit of the draw
file    RTL file of the line
line    Line number, moved with its statement when an edit moves it
kind    ``control`` or ``data``
old     Text of the line as drawn
new     The line with the fault of the first operator of the fixed list of
        ``scripts/mutants.py`` that applies to it
test    Killing test, or a unit prefix (``hpm_``) that stands for every test of
        the unit
waiver  ``equivalent`` with the proof that shows it, or the reason of a waiver
======  ============================================================================

The tiers decide the rows as follows. In the ci tier a row marked
``equivalent`` is not simulated and is decided by its proof alone, and a
waived row is not run, but both fail when their old text no longer stands
on their line. Every other row is applied to its copy and run
against its killing test, which must fail. In the regress tier every row is
run against its test, and a row that names a unit prefix against every test
of that unit in both lists. A row that survives there counts only when it is
waived or its equivalence proof closes again. In both tiers a run stopped
only by its time-out is no kill, and at most two rows may be waived.

The equivalence proofs run with ``dv/mutants/eqy/prove.sh``, beside the
mutant runs. A recorded proof is reused only when the SHA-256 hash of every
file it reads equals the hash in ``dv/mutants/eqy/proved.sha256``, and any
other proof is run again. The rows that no test kills are listed in the
following table with the way they are decided.

===  ======  ===============================================================
Row  Unit    Decided by
===  ======  ===============================================================
6    host    Equivalence proof with eqy (``m6_host_link.eqy``)
12   hpm     Yosys miter closed by ABC's ``dprove`` (``m12_hpm.ys``)
14   soh     Yosys miter closed by ABC's ``dprove`` (``m14_soh_j0.ys``)
15   soh     Yosys miter closed by ABC's ``dprove`` (``m15_soh.ys``)
20   dcpm    Waiver: the changed reset value is never seen
21   dcpm    Waiver: the extra loop pass has no effect in simulation or
             synthesis
===  ======  ===============================================================

9 Measured figures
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

9.1 Latency method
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

9.2 Current figures
-------------------

The figures of the last runs of both tiers are given in the following
table. The CI figures come from ``.ci/run`` on a clean clone with an empty
``HOME`` at commit 06d4d81, held to two cores beside a ``make regress`` on
five others for its first 49 minutes, unless the row says otherwise. The
regress figures come from ``make regress`` at 2f4bdeb, held to five cores,
before ``top_regs_header_12`` was added. The budget of ``make ci`` is that
of section 3.2.

=================================================  ==================================================
Figure                                             Value
=================================================  ==================================================
Tests of the CI list                               92 tests
Tests of the regress lists                         588 tests with the CI list, 4 known failing
``make ci``, ``taskset -c 0,1 bash .ci/run``       55 minutes, test target 40 minutes
``make ci``, 8 cores                               24 minutes at 4c18ee4, test target 19 minutes
``make regress``, ``taskset -c 3-7``               99 minutes, 76 at ebb2f78 on six cores, 109 at
                                                   e0d7f66 on 8 cores
CPU time of the CI list                            1,721 s of tests, 2,256 s of 22 builds
Longest tests of the CI list                       ``top_lo_fullline_192`` 1,007 s, ``top_lo_ais_poh_sonet`` 147 s
Lines and branches, CI list                        97.9 % and 95.7 %, every unit at 92.9 % or more
Lines and branches, every list                     99.0 % and 98.2 %, every unit at 97.0 % or more
Cover points reached, CI list                      61 of 62, C29 listed (section 6)
Cover points reached, every list                   62 of 62
Proofs of ``make formal`` passed                   28 of 28 in both tiers, 3 tasks left out
Mutant rows killed, equivalent and waived          24 killed, 4 proved equivalent, 2 waived, in both tiers
=================================================  ==================================================

10 Questions and assumptions
============================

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
Q4    The receive latency excluding the elastic-store fill  Measured by the fill fit of section 9.1, which
      is not observable at the ports.                       assumes the slot window fill is sampled between the
                                                            APB setup phase and PREADY.
Q5    Elastic store decision table: does an NDF also wait   No, the table gates only increments and decrements.
      for three frames without adjustment?                  The sink restarts its payload comparison at every
                                                            NDF, and a drop NDF after the first 8 frames with
                                                            no new pointer upstream fails the test.
Q6    Elastic store: a J1 found at a poor fill is not       The sink accepts this only before the first NDF of a
      announced and the FIFO is re-centred silently.        head. After it, a J1 away from the announced pointer
                                                            must be followed by NDF and no byte may be lost.
Q7    HPM and correlator: how soon does a record that       Within one superframe, so from the fifth frame after
      leaves the structure read its initial state?          the change, with no defect and no AIS-P action in the
                                                            correlator.
Q8    Former member slot that becomes an STS-1 head:        It keeps the offset it held as a member, which the
      which offset marks its SPE while it is in LOP?        model takes as the reset value 0.
Q9    Low-order pointer: does the first V2 after a SLOT     Yes, whether or not the path is in multiframe. The
      write apply the pending clear when the path is not    tests compare from frame 28, when every machine has
      yet in multiframe?                                    settled either way.
Q10   Low-order path monitor: when does a status read see   Between the model state a few cycles before the
      a byte that is in the unit's pipeline?                request and the state at the answer. Either is
                                                            accepted.
====  ====================================================  =====================================================
