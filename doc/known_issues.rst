============
Known issues
============

The features not built yet, the weaknesses found and left, the targets not
met and the tests that fail are listed below, a line and a reason each. A
test listed in ``dv/known_failing.txt`` is run by ``make test`` and reported
as known failing, without failing the run.

1. Features not built yet
=========================

The following parts of the block are not built yet. Their outputs are held at
the idle values given in the table.

=====================================  ======================================================
Part                                   Outputs and registers meanwhile
=====================================  ======================================================
Low-order path monitor                 No low-order event records, PSLVERR
Transmit overhead generator            ``line_tx_valid`` low, ``line_tx_data`` zero, no
                                       ``add_req`` use, no ``dcc_add_req`` or ``ow_add_req``,
                                       PSLVERR
Back-reporting of RDI, ERDI and REI    No port from the correlator yet, rules fixed in the
                                       transmit specification
=====================================  ======================================================

2. Weaknesses found and left
============================

The weaknesses in the following table were found by the unit tests, by reading
the design against its specification, or by reasoning, and are not fixed yet.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Weakness
   * - Lane memory
     - Only the high-order path monitor runs a scrub so far. The correlator
       ages out paths after four frames without a record, so no stale AIS-P
       is applied.
   * - Lane memory
     - A bank read and written back in alternate cycles starves the host port
       (``common_lane_mem_adversarial`` shows it and does not check a bound).
       The bound holds only under the stated idle-cycle assumption. Such a
       bank is busy in every cycle, so no admission rule can serve the host
       there without an unbounded buffer.
   * - Lane memory
     - Inside a dense run of events, scrub and host progress rests on idle
       cycles that follow words of both banks. It is proved only as a bounded
       check (70 cycles from reset, writeback latency 4) and tested with
       random idle patterns. An idle pattern locked to one bank would hold a
       scrub or host access of that bank until the run ends.
   * - Lane memory
     - The host wait bound ``2K-2`` is proved at ``K = 4`` and ``K = 6``. At
       ``K = 8`` it was still undecided after 18 minutes of solver time, so
       that size is no longer part of ``make formal``.
   * - Lane memory
     - ``rd_ready_o`` is combinational from the in-flight address compare and
       from ``host_req_i``, and the read-select register of a tiled RAM
       wrapper has no reset. Registering ``rd_ready_o`` needs the scrub
       address a cycle early, which changes the port timing of every unit,
       and the wrapper reset needs a new port on ``fzo_ram_sp``.
   * - Section monitor
     - The K2 channel-mismatch part of failure of protocol is not checked,
       because it needs the transmitted K1.
   * - Section monitor
     - The M0 and M1 byte positions for STS-192/STM-64 (slots 129 and 130 of
       the Z2 column) follow G.707 and agree with a second published
       description of the STM-N section overhead. The GR-253-CORE text could
       not be read here, so the SONET positions rest on OC-192 and STM-64
       sharing their byte positions.
   * - HO pointer
     - Slot records are flops (about 20,500 in the default build) instead of
       lane memories, and no minimum spacing between two accepted
       adjustments is enforced.
   * - HO path
     - TIM is decided at message ends, so a rewrite of the expected J1 trace
       takes effect after one or two messages (up to 128 frames in the
       64-byte format), later than the next-frame re-evaluation of the other
       configuration changes.
   * - HO path
     - The trace memory, the scrub and the channel clears have no proof of
       their own. That every record is scrubbed in every frame is checked by
       the unit testbench only, and a stream with no idle cycles gets no
       scrub.
   * - HO path
     - The VC-3 carried in a TU-3 is not monitored yet. Its record ``s`` is
       cleared by CLR_TUG3, but the unit does not follow the ``lo_start`` mark
       of the low-order pointer interpreter to its path overhead.
   * - HO path
     - The message buffers are not swept after reset. An accepted trace read
       before the first acceptance, and words 4 to 15 of a 16-byte trace, are
       undefined.
   * - Correlator
     - In SDH mode an errored block is a record with a non-zero BIP count.
   * - Correlator
     - Path provisioning comes only from the ``prov`` field of the path
       records, so a path takes a provisioning change at its next record,
       within one frame.
   * - Count table
     - A word of four 16-bit counters and the two-bit tag is 66 bits wide, so
       at 1,344 entries per lane each bank takes two columns of 64-bit
       register-file tiles (22 tiles) where one column would do for 64 bits.
       The proof does not depend on the read's tag compare, which only guards
       seconds too short for a full sweep.
   * - Elastic store
     - In fixed mode, a concatenation whose STS-3 groups are provisioned with
       different structures is not re-centred when only a member group
       changes, because only a slot that is a group head takes its clear.
   * - Elastic store
     - The FIFO and the pointer generator have no proof. A 768 by 10 FIFO per
       lane tiles onto 128 by 64 macros and wastes most of their width.
   * - LO pointer
     - The top-level line source builds VT-structured STS-1s only, so the TU-3
       and TUG-2 structures of an AU-4 are tested in the unit testbench
       (``dv/unit/lpi``) alone.
   * - LO pointer
     - ``mf_valid`` passes unchanged (0) on slots that are not VT-structured
       and with ``LO_EN = 0``, so the path monitor cannot read LOM from it
       alone and must know which paths are structured.
   * - LO pointer
     - The H4 rule (the H4 of one SPE gives the phase of the next) and the LOM
       numbers (4 frames to regain, 8 frames out of multiframe to LOM, in both
       modes) follow one reading of G.783 and GR-253-CORE and are not checked
       against a second source.
   * - LO pointer
     - A change of the high-order concatenation is seen only at the slot's
       next boundary byte, so bytes of a slot whose ``conc`` changes in the
       middle of a multiframe are interpreted under the old structure until
       then.
   * - LO pointer
     - The unit runs no scrub. A record outside the structure keeps its last
       state under its pending clear, and the host reads it as cleared. The
       unit sends no records of its own, so nothing stale leaves it, but the
       pending bit is cleared only by a V2 of the new structure.
   * - LO pointer
     - A TRIB read waits while its lane reads a V2 byte in every cycle, up to
       1,344 valid words. The stated bound is measured at 81% and 100% valid
       cycles and is not proven for every valid pattern.
   * - Top level
     - Automatic concatenation detection is tested in the pointer unit bench
       only, the add bus answers with idle words only, coverage is not
       collected yet, and every test runs on one seed.
   * - Top level
     - AIS-P on the drop bus is checked with the allowances of the test plan,
       not in one exact frame.
   * - Top level
     - The top-level model of the low-order layer covers the pointers, the H4
       multiframe and the path monitor's status (label, RDI, RFI and ERDI, not
       J2). BIP-2 and REI-V counts, AIS-V and TU-3 AIS on the drop bus, the
       reprovisioning of a VT group, a TU-3 in an AU-4 and the full line at a
       BER of 1e-3 have no top-level test yet (planned tests in the
       verification plan, section 9).
   * - Top level
     - The tributary byte counts and V1 mark checks of the drop-bus sink have
       not been shown to fail on purpose.

3. Failing tests and open mutants
=================================

The tests that fail are listed in the following table.

=========================  ==============================================================
Test                       Reason
=========================  ==============================================================
``lpm_*`` (16 tests)       The unit is a shell on this branch: no event record, status
                           reads answer with ``err``. Against the built unit, merged into
                           a scratch copy, all but ``lpm_clear`` pass.
``top_lo_defects_sonet``,  The low-order path monitor is a shell on this branch, so its
``top_lo_defects_sdh``     status registers answer with PSLVERR. Against the built unit,
                           merged into a scratch copy, the tests pass.
``lpm_clear``              Against the built unit: after CLR_VTG of slot 0, group 1 at
                           the end of frame 20, the status of tributary 5 reads
                           0x0004_0000 (live) in rows 0 to 3 of frame 21, before any V3,
                           V5, J2 or K4 byte of it has entered. The specification gives
                           the initial state (0) until such a byte.
=========================  ==============================================================

The tests of the receive-path rework (reprovisioning,
LOS and LOF, trace X-Y-X and CRC-7, one provisioning register) pass against
the design with its clears, hold, CRC-7 and single provisioning register.

Of the 24 deliberate one-line faults in ``dv/mutants/mutants.tsv``, 18 are
caught by a test and 4 are proved equivalent. Mutant 6 is proved by eqy.
Mutants 12, 14 and 15 change reset
values or an OR of equal flags, which eqy's partitioning cannot match, so they
are proved by a Yosys miter closed by ABC's ``dprove`` instead
(``dv/mutants/eqy/prove.sh``). Mutant 20 is waived with its reason in the
table, because a SymbiYosys proof of it did not close in ten minutes. Mutant
21 lies in the correlator's count-table lane loop, which now only wires
ports, so its extra pass has no effect. It is waived with its reason in the
table, because neither eqy nor a Yosys equivalence induction closed in ten
minutes. The two waivers are the most the table allows.

4. Targets not met
==================

Two attempts at 384 MHz have been made. The first synthesis of the whole
design missed by 941 ps, all on the macro enables of the high-order path
monitor's record memory, which then held both 64-byte traces of every path.
The traces now sit in their own trace memory, and that unit alone meets the
clock with 978 ps to spare. In the second attempt the low-order pointer
interpreter alone misses by 484 ps at the slow corner before placement
(``make synth UNIT=fzo_rx_lpi``). Its failing paths start at the registered
tributary record address of a lane (``addr_q3``), which drives the 16-entry
in-flight compare of the lane memory, the stage-4 registers and the RAM
address pins with no buffering before placement. Registering the address
moved the figure from -510 ps to -484 ps. The remaining fix is to give the
in-flight compare its own copy of the address a cycle earlier.

The requirement figures and their state are given in the following table.

=================================================  ==========================  =================================
Target                                             State                       Measured by
=================================================  ==========================  =================================
Receive latency at most 96 cycles                  Met, 27 to 28 cycles        ``make test`` (``top_latency_48``,
                                                                               ``top_latency_192``)
Full line, no byte lost or duplicated              Met, STS-level payload and  ``make test``
                                                   28 VT1.5 in every STS-1     (``top_fullline_noloss``,
                                                                               ``top_lo_fullline_noloss``)
Every defect declared and cleared in the same      Met for the RS, MS and HO   ``make test`` (``top_*``)
frame as the reference model                       path layers, and LOP-V,
                                                   AIS-V and LOM in the
                                                   low-order pointers
384 MHz on ASAP7                                   Not met, -484 ps in the     ``make synth UNIT=fzo_rx_lpi``
                                                   low-order pointer unit at
                                                   the slow corner before
                                                   placement
CI suite near ten minutes                          Not met, 43 minutes         ``.ci/run``
=================================================  ==========================  =================================
