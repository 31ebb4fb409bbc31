=============
Design review
=============

1. Findings
===========

The architecture was reviewed before design work by working concrete cases
through it: operations meeting on the same state, full queues, errors and
resets in mid-operation, and the budgets. Every finding below was shown with
a failing case and the architecture was changed. The table gives each finding
with its severity, the change made and the test or run that covers it. A
finding whose covering test does not exist yet says so. Each test named is
followed by its tier (verification plan, section 3), ``ci`` for a test of
the CI list and ``regress`` for one of the full regression only. A proof of
``make formal`` runs in both tiers and is marked ``ci``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - R1
     - One J1 tag in the elastic store for both orders. With 28 VT1.5 in a
       slot, every V5 and the J1 of a TU-3's VC-3 leave the FIFO away from the
       announced pointer, so the drop side sends NDF almost every frame.
     - high
     - The stream and the FIFO carry the high-order J1 and the low-order start
       as separate marks. Only the high-order J1 drives the pointer generator,
       and ``drop_j1`` marks it alone.
     - ``es_lo_marks`` (regress) in the elastic store bench, and
       ``top_lo_fullline_noloss`` (regress) and ``top_lo_fullline_48``
       (regress) with 28 VT1.5 in every STS-1: V1 marks on the V1 bytes only,
       no NDF after settling, every tributary byte out equal to the byte in.
       ``top_lo_tu3_sonet`` (regress) and ``top_lo_tu3_sdh`` (regress) carry
       TU-3s in AU-4s and compare every VC-4 byte of the drop bus with the
       bytes sent.
   * - R2
     - Transmit pointers taken from add-bus marks. A VT decrement shows on V3
       two frames after V1/V2 were sent, and an STS justification shows well
       after H1, so every add-side justification is lost or turns into NDF.
     - high
     - The add bus carries source-coded pointers. The transmit generators
       interpret them at H2 or V2, repeat the source's justifications in the
       same frame, and use their own pointer only for AIS, unequipped, an
       invalid source pointer and recovery, with NDF.
     - ``top_tx_just_sonet`` (regress) and ``top_tx_just_sdh`` (regress) loop
       the drop bus to the add bus with every STS pointer justifying once in
       four frames: legal pointers, no byte lost or repeated, generated counts
       equal to the add counts. ``top_tx_model_sonet`` (regress),
       ``top_tx_model_sonet_2`` (regress) and ``top_tx_model_sdh`` (regress)
       require every head pointer to equal the add side's in the same frame,
       and at unit level ``tx_pass`` (regress), ``tx_pass_192`` (regress) and
       ``tx_ais`` (regress) cover the same. The tributary part is covered by
       the unit test ``tx_lpg_pass`` (regress) and at the top level by
       ``top_tx_lo_loop_sonet`` (regress) and ``top_tx_lo_loop_mixed_sdh``
       (regress), with every tributary justifying once in four superframes
       through the transmitter, each justification legal at the far end, no
       BIP-2 error and the looped receiver in NORM.
   * - R3
     - Transmitted B1 computed before scrambling. The scrambling sequence
       leaves a fixed BIP over the scrambled part, so the far end sees B1
       errors in every frame.
     - high
     - B1 is computed over the scrambler output and inserted in the next
       frame.
     - ``top_tx_loop_sonet`` (regress), ``top_tx_loop_sdh`` (regress),
       ``top_tx_loop_sonet_48`` (regress) and ``top_tx_loop_sdh_48`` (regress)
       loop ``line_tx`` to ``line_rx`` with no B1, B2 or B3 count, and
       ``top_tx_loop_error_sonet`` (regress) and ``top_tx_loop_error_sdh``
       (regress) count one bit error once. The far end checks B1 in every
       transmit test. At unit level ``tx_toh_basic`` (regress),
       ``tx_toh_basic_192`` (regress) and ``tx_toh_random`` (ci) loop the
       transport overhead stage into the receive framer and section monitor.
   * - R4
     - Generated justification counts have no path into the one-second banks,
       because the elastic store sits after every monitor.
     - medium
     - The elastic store and the transmit generators keep their own per-path
       counters, which join the one-second swap. Event records carry the
       detected justifications.
     - ``es_pjc`` (regress) for the generated counts and the swap,
       ``dcpm_pm_swap`` (regress), and ``top_pm_bip_sonet`` (regress) for the
       detected counts through the records.
   * - R5
     - Posted channel commands wait for an event byte that never comes. A
       tributary removed by reprovisioning keeps its defect, SF and interrupt
       for good, and tributaries under a failed STS count no defect seconds.
     - high
     - A scrub per lane sends every record through its pipeline as a
       pseudo-event at least once per superframe in idle cycles. Records
       outside the provisioned structure report nothing.
     - ``common_lane_mem_dense`` (regress) requires every record to be scrubbed
       during a dense run of events. ``top_reprov_sonet`` (regress) and
       ``top_reprov_sdh`` (regress) split an STS-3c in TIM and UNEQ into STS-1s
       and back, and check that every record left behind reads its initial
       state. ``lpm_clear`` (regress) clears a VT group in the low-order path
       monitor and reads the initial state of its records.
       ``top_lo_reprov_sonet`` (regress) and ``top_lo_reprov_sdh`` (regress)
       change a VT group of four VT1.5 into three VT2 while member 3 is in
       LOP-V, and the member reads as cleared and counts nothing.
       ``top_lo_pm_sonet`` (regress), ``top_lo_pm_sdh`` (regress) and
       ``top_lo_pm_sonet_2`` (regress) count the near-end defect seconds of
       every tributary of an STS-1 in AIS-P.
   * - R6
     - FIFOs of a concatenated group never aligned. Turning three STS-1s with
       different fills into an STS-3c leaves members behind the head for good,
       and re-centring per FIFO splits an STS-48c.
     - high
     - One shared fill (read and write pointer) per group. Re-centre, clear and
       structure change act on the whole group at one column boundary, with
       NDF on the head.
     - The elastic store unit tests ``es_conc_change`` (ci),
       ``es_conc_change_192`` (regress), ``es_overflow`` (regress) and
       ``es_overflow_192`` (regress).
   * - R7
     - Every configuration change clears the channel. Rewriting the expected
       J1 of a path in TIM drops its accepted trace and lifts its AIS for at
       least 192 frames.
     - medium
     - Only structure changes clear a channel. Other changes keep accepted
       values and re-evaluate the affected defects at the next frame.
     - ``hpm_j1_tim_rewrite`` (regress) in the high-order path monitor bench,
       and ``top_prov_sdh`` (regress) and ``top_prov_sonet`` (regress), which
       take a path in TIM from PT to NIM and back with no AIS-P and no NDF.
   * - R8
     - One misplaced ``sys_fp`` restarts the system frame, which cuts the
       transmitted frame and sends NDF on every path.
     - medium
     - The system timing free-runs, counts misplaced pulses and re-phases only
       after three consecutive pulses agree.
     - The elastic store unit tests ``es_sysfp_spurious`` (regress),
       ``es_sysfp_rephase`` (regress) and ``es_sysfp_missing`` (regress).
   * - R9
     - With 48,000 cycles a frame in every build, the long trace, label and
       persistence tests alone need about 92 million cycles.
     - medium
     - The frame period scales with ``STS_NUM`` (6,000 cycles in the 24-slot
       build). Long tests run in that build, and the trace, label and
       persistence machines also in unit benches. Each test has a frame budget.
     - The run time of ``make ci`` against its budget (verification plan,
       section 3.2), measured by ``.ci/run``.
   * - R10
     - A 16-byte store overflows when every pointer justifies every four
       frames and the line is also fast in the same direction, because no
       generator follows more than one adjustment in four frames.
     - medium
     - The elastic store specification gives the depth budget at the worst
       phase. The maximum justification rate is tested with the line at the
       system rate, and offsets only with lower incoming rates.
     - ``es_full_mixed`` (regress), ``es_full_192c`` (regress),
       ``top_fullline_noloss`` (regress), ``top_lo_fullline_noloss`` (regress)
       and ``top_lo_fullline_192`` (ci) at the system rate, and
       ``es_ppm_fast_48`` (regress), ``es_ppm_slow_48`` (regress),
       ``top_es_ppm_fast`` (regress) and ``top_es_ppm_slow`` (regress) with
       lower justification rates.
   * - R11
     - Correlator inputs collide. With every STS pointer at 782, the B3 records
       of all paths arrive in one burst that overlaps the section monitor's
       row-4 records and a V5 burst, so a record is dropped.
     - medium
     - The section and line monitor and each path monitor have their own
       correlator inputs. Generated justification counts live in their own
       tables.
     - ``dcpm_burst`` (ci) and ``dcpm_burst_192`` (regress) load every
       correlator input in every cycle of a frame, and an assertion checks that
       no record is lost.

2. Second review
================

A second reading of the architecture against the requirements gave the cases
below. Each was checked against the design as it stood and handled as the
table says.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - S1
     - A scrub just after a real event overwrites that event's update. The
       scrub avoids slots whose bytes are due soon, but a record read by a real
       event a cycle earlier is still in the unit's pipeline, so the scrub reads
       the old record and writes it back over the update.
     - high
     - The lane memory tracks every read-modify-write in flight. A scrub of a
       record in flight is refused, and a real read of a record under scrub
       drops the scrub's writeback and has it retried.
     - ``common_lane_mem_races`` (ci), ``common_lane_mem_races_small``
       (regress) and ``common_lane_mem_races_three`` (ci), and the lane memory
       proofs ``lane_mem`` (ci), ``lane_mem_k6`` (ci) and ``lane_mem_three``
       (ci).
   * - S2
     - Loss of pointer reaches the correlator too late for the AIS limit. The
       path monitor reads a path's record only on its path overhead bytes,
       which a path in LOP does not have, so the defect waits for the scrub.
     - high
     - Every path sends a record once per frame at its first payload position
       after H3, whatever the pointer state, so pointer defects are reported
       right after the H2 decision. The same rule applies to tributaries at
       V3.
     - ``hpm_h3_pointer`` (regress) and ``dcpm_ais_timing`` (regress), and at
       the top level ``top_reprov_sonet`` (regress), ``top_reprov_sdh``
       (regress), ``top_los_lof_sonet`` (regress) and ``top_los_lof_sdh``
       (regress), which compare AIS-P on the drop bus with the model's pointer
       states. For tributaries ``top_lo_ais_sonet`` (ci) and ``top_lo_ais_sdh``
       (ci) require the drop-bus AIS-V of LOP-V within three frames of the
       record that sets it.
   * - S3
     - A host reset turns a pending write into a corrupt core write. The
       request has passed the synchronizer when ``presetn`` is asserted, and
       the address and data change under the core's sampling.
     - high
     - The request's address, data and control sit in host-side flops that
       ``presetn`` does not clear, and they are loaded only after the core has
       seen the request low and the acknowledge has returned low.
     - The host unit tests ``host_host_reset`` (regress),
       ``host_host_reset_fast`` (regress) and ``host_host_reset_slow``
       (regress) and the handshake proof ``host_hs`` (ci). At the top level
       ``top_reset_host`` (ci), and ``top_tx_lo_reset_host`` (regress) with the
       transmit and low-order paths running: a transmit read aborted by the
       reset, a read in the first cycle after it answered, no far-end error.
   * - S4
     - REI counts are lost or repeated when line and system rates differ,
       because the transmit generator reads a REI level once per transmitted
       frame.
     - medium
     - REI is kept as a pending count per channel. Each received result adds
       to it and each transmitted REI field takes away what it sends, carrying
       any excess forward.
     - ``top_tx_rei_fast_sonet`` (ci) and ``top_tx_rei_slow_sdh`` (ci) for the
       line and the high-order paths. For tributaries ``top_tx_lo_loop_sonet``
       (regress) sends one errored block round the loop and requires exactly
       one REI-V sent and counted, and ``top_tx_rei_v_fast_sonet`` (regress)
       and ``top_tx_rei_v_slow_sdh`` (regress) require one REI-V per errored
       block with the line 20 ppm fast and slow.
   * - S5
     - Low-order RDI minimums counted in frames, while V5 is sent once every
       four frames. A short defect sends no RDI-V in SDH, and too few in SONET.
     - medium
     - Low-order RDI minimums count transmitted V5 bytes of the tributary (one
       in SDH, 20 in SONET). Line, high-order and TU-3 paths keep frame counts.
     - The unit test ``tx_lpg_rdi`` (regress) requires RDI-V in exactly 20 V5
       bytes in SONET. ``top_tx_lo_loop_mixed_sdh`` (regress) requires a
       tributary back from forced AIS to send RDI-V in at least one V5 for the
       receiver's AIS-V, and ``top_tx_lo_force_sonet`` (regress) the same run
       still open after 6 V5 bytes, because the whole 20-byte run needs about
       90 frames. At the far end ``top_tx_rdi_v_sonet`` (regress) requires one
       run of exactly 20 RDI-V bits for one superframe of server failure,
       ``top_tx_rdi_v_sdh`` (regress) a run of exactly one bit for one
       superframe in AIS-V, and ``top_tx_rdi_v_long_sonet`` (regress) a run of
       exactly 25 for six failed superframes.

3. Review of the changes for traces, count tables and back-reporting
====================================================================

The architecture changes for the trace memories, the count tables in RAM,
back-reporting and the units still to build were read against the
requirements in the same way. The findings are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - T1
     - Scrub writebacks overflow the two-entry bank buffer. In lane 0 with 48
       STS-1s of 28 VT1.5 and equal pointers, 1,344 consecutive V2 words each
       carry a read and a writeback. A scrub that reads bank X in the idle
       cycles of that run never finds a free X slot for its writeback, and
       the third scrub read overflows the buffer, so a pointer update is lost.
     - high
     - An idle-cycle access that writes back (scrub, host, sweep) starts only
       when its writeback is sure of a free slot.
     - The lane memory proofs ``lane_mem`` (ci) and ``lane_mem_k6`` (ci),
       unbounded with scrubs offered in any cycle, and ``lane_mem_dense`` (ci),
       bounded at 70 cycles on a run with a read and a writeback in every valid
       word. ``common_lane_mem_dense`` (regress), ``common_lane_mem_dense_odd``
       (regress) and ``common_lane_mem_dense_small`` (regress).
       ``lpi_full_lane`` (ci), ``lpi_full_lane_full_rate`` (regress) and
       ``lpi_full_lane_192`` (regress) carry 28 VT1.5 on every slot with equal
       pointers and host reads running, and lose no pointer update.
       ``lpm_full_lane`` (regress), ``lpm_full_lane_full_rate`` (regress),
       ``lpm_full_lane_seed2`` (regress) and ``lpm_full_lane_seed3`` (regress)
       do the same for the path monitor with status reads running.
       ``top_lo_fullline_noloss`` (regress) carries 28 VT1.5 in every STS-1
       with every STS and VT pointer moving and loses no tributary byte.
       ``top_lo_ber_sonet`` (regress), ``top_lo_ber_sdh`` (regress) and
       ``top_lo_ber_sonet_2`` (regress) run the full line of the 48-slot build
       with every STS and VT pointer equal, so that every lane carries a V byte
       in every valid word of the run, read monitor status words in every frame
       and tributary counts in every second, and compare them with the models.
   * - T2
     - The correlator cannot take four records a cycle. With equal VT
       pointers the fixed-position records of 5,376 tributaries arrive at four
       a valid cycle for 1,344 words, and a single-port count table serves one
       access a cycle, so the backlog grows on a stream that cannot stall.
     - high
     - Per-channel correlator tables are split by lane and banked like the
       lane memories, one read-modify-write per lane per valid cycle.
     - On the correlator side ``dcpm_trib_full`` (regress) and
       ``dcpm_trib_full_192`` (regress) send four records a cycle for 1,344
       cycles and check every tributary's actions, REI and one-second counts
       against the model. ``lpm_full_lane`` (regress),
       ``lpm_full_lane_full_rate`` (regress), ``lpm_full_lane_seed2`` (regress)
       and ``lpm_full_lane_seed3`` (regress) show the path monitor sending a
       record in every valid cycle of a full lane. At the top level
       ``top_lo_ber_sonet`` (regress), ``top_lo_ber_sdh`` (regress) and
       ``top_lo_ber_sonet_2`` (regress) run the full line of VT1.5 of the
       48-slot build with equal pointers at a BER of 1e-3 and compare the
       one-second counts of every tributary of two STS-1s with the model,
       second by second. The default build with equal pointers is not run at
       the top level.
   * - T3
     - REI pending counts report errors that never happened. A VT1.5 block
       with both BIP-2 bits wrong adds two and sends REI-V twice. With M1-only
       REI-L at a BER of 1e-3, 613 errors a frame against a field maximum of
       255 build a backlog that keeps reporting for seconds after the line is
       clean.
     - medium
     - Each received block adds its count (one per errored block for V5), each
       transmitted field sends the pending count and clears it, and the count
       saturates at the field maximum.
     - ``top_tx_rei_fast_sonet`` (ci) and ``top_tx_rei_slow_sdh`` (ci) require
       REI-L and REI-P summed at the far end to equal the received B2 and B3
       violations with the line 20 ppm fast and slow, and nothing left after
       the errors stop. At unit level ``tx_toh_rei`` (ci) and
       ``tx_toh_rei_m0m1_192`` (regress) cover the line REI and ``tx_lpg_rei``
       (regress) one REI-V per errored block, and on the correlator side
       ``dcpm_back_line`` (ci), ``dcpm_back_path`` (regress) and
       ``dcpm_trib_actions`` (regress) cover increments, takes, a take meeting
       an increment and saturation. At the top level ``top_tx_lo_loop_sonet``
       (regress) loops one errored VT1.5 block and requires one REI-V sent and
       one counted, and ``top_tx_rei_v_fast_sonet`` (regress) and
       ``top_tx_rei_v_slow_sdh`` (regress) make every block of 28 tributaries
       and about half of another 28 errored for six superframes with the line
       20 ppm fast and slow: one REI-V per errored block and none after.
   * - T4
     - The trace buffer swap leaves a stale candidate. With trace X accepted,
       Y arrives three times and is accepted and the buffers swap, so the
       candidate buffer holds X. When the far end returns to X every byte
       matches the stale candidate, and X is accepted one or two messages
       early.
     - medium
     - After a swap the next message is compared with the accepted buffer,
       which holds the message just received.
     - ``top_hpm_trace_xyx_sdh`` (regress) with 16-byte J1 and J0 and
       ``top_hpm_trace_xyx_sonet`` (regress) with 64-byte J1 require acceptance
       and TIM in the model's frame. The bench of the low-order path monitor
       tests J2 acceptance and TIM in ``lpm_j2_sonet`` (ci) and ``lpm_j2_sdh``
       (regress). ``top_lo_tim_sdh`` (regress) and ``top_lo_tim_sonet``
       (regress) return J2 from Y to X on a VT1.5, a VT2 and a VT6 over 612
       frames: TIM-V set on Y, cleared on X, and the accepted J2 words in the
       model's frame.
   * - T5
     - Transmit NDF on recovery needs V1 before V2 is known. A forced
       unequipped tributary released while the source increments in the same
       superframe gets NDF with copied bits, an out-of-range pointer, or a
       re-coded V2 that misaligns every byte for three superframes. A TU-3 H1
       has the same problem.
     - medium
     - The generators never send NDF or re-code a valid source pointer.
       Forced unequipped keeps the source pointer where it is valid. A return
       from AIS or from the generator's own pointer passes the source pointers
       through, and the far end accepts them as three equal new pointers. A
       return from the own pointer is bridged by three AIS-P frames, because a
       far end in NORM can read the new offset as a justification.
     - ``top_tx_release_sonet`` (regress) and ``top_tx_release_sdh`` (regress)
       release forced AIS-P and forced unequipped while the source justifies in
       the release frame: the far end accepts three equal pointers and no byte
       is misaligned after acceptance. ``top_tx_lo_loop_mixed_sdh`` (regress)
       and ``top_tx_lo_force_sonet`` (regress) release forced AIS and forced
       unequipped tributaries while the source justifies in the release
       superframe: the pointer is accepted again with no BIP-2 error at the far
       end, and the looped receiver is back in NORM. At unit level ``tx_ais``
       (regress), ``tx_uneq`` (ci), ``tx_lpg_ais`` (ci) and ``tx_lpg_uneq``
       (regress) cover tributary and TU-3 releases. ``top_tx_tu3_ais_sdh``
       (regress) releases a forced TU-3 AIS while the source increments, and
       the pointer is accepted again with every VC-3 in place.
       ``top_tx_tu3_uneq_sdh`` (regress) releases a forced unequipped TU-3.

4. Review of the 12-slot build and the two test tiers
=====================================================

The architecture changes for the 12-slot build and for the split of the
suite into a CI tier and a full regression were read against the
requirements in the same way. The findings are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Change
     - Covered by
   * - U1
     - A record of the 12-slot build is read again three words later, not
       only a TU-3 record. A lane of that build has three words a column, so
       an STS-1 at pointer 1 has its J1 three words after the fixed-position
       read of its path record. The record is read again while its update is
       in flight, and one of the two writebacks, a channel clear or the
       one-second mark, is lost.
     - high
     - Any record of the 12-slot build can be read again three words after
       its last read. The lane memory forwards the newest update in flight
       to such a read and drops a superseded writeback, and the update stages
       deliver the fields that the next read needs within that distance. The
       same holds for the slot-rotating files and the correlator's path
       tables.
     - ``top_reprov_sec_sonet`` (regress) and ``top_reprov_sec_sdh`` (regress)
       split an STS-3c into STS-1s at pointers 0, 1 and 2 beside paths at 0, 1,
       2 and 88 of the 12-slot build, with channel clears and seconds of four
       frames, and compare the one-second B3 counts with the model. Every
       receive and transmit TU-3 test runs at 12 slots, among them
       ``top_lo_tu3_ais_sonet`` (ci) and ``top_tx_tu3_sdh`` (ci), and
       ``common_lane_mem_repeat_three`` (ci) reads one record every third cycle
       through the forward. The checker rule ``rule_real_read_not_in_flight``
       stays on for every read that the forward does not serve. The
       correlator's defect table is updated in one cycle and the count table
       passes its last write on, so neither has the repeat.
   * - U2
     - No proof covers the forward. A record read at cycles t, t+3 and t+6
       while the writeback of the read at t waits in the bank buffer gets a
       stale record when the forward lets the buffer win.
     - medium
     - The lane memory proof covers the forward at the 12-slot size, with a
       read of one record every three cycles, scrubs, host accesses and
       clears, and shows that every read returns the newest update.
     - ``lane_mem_forward`` (ci) proves every guarantee of the lane memory
       checker with three banks and the forward, unbounded, at eight records.
       ``lane_mem_repeat`` (ci) reads one record every third cycle with scrubs,
       host accesses and clears and checks that every read returns the newest
       update, bounded at 28 cycles (known issues, section 2, 12-slot build).
   * - U3
     - The CI run tests lane memories that do not ship. The 12-slot build
       has three banks and the forward, the shipped sizes two banks by
       parity and the writeback buffer. With the dense V2 tests outside CI,
       a fault in the two-bank scrub admission of finding T1 lands unseen.
     - high
     - ``make ci`` also runs top-level tests of the 24- or 48-slot build with
       dense V2 runs and the scrub and host reads going, and the lane memory
       proofs at the two-bank size.
     - ``top_lo_fullline_24`` (ci) runs 28 VT1.5 in every STS-1 of the 24-slot
       build, whose lane memories have two parity banks, with equal VT pointers
       in each STS-1, so every lane carries dense V2 runs while the scrub runs
       and the test reads the framer and high-order pointer state through the
       host port in every frame. The two-bank lane memory proofs ``lane_mem``
       (ci) and ``lane_mem_k6`` (ci) are unbounded at eight records of four
       bits with quiet windows of 4 and 6 cycles, and ``lane_mem_dense`` (ci)
       is bounded at 70 cycles at eight records on a run with a read and a
       writeback in every valid word.
   * - U4
     - The CI run no longer measures the targets. With the full-line and
       latency tests in ``make regress`` only, ``make ci`` checks neither the
       no-loss target nor the receive latency.
     - medium
     - ``make ci`` runs one test of the default build: the full line with 28
       VT1.5 in every STS-1 and every pointer justifying once every four
       frames, over fewer frames, reporting the receive latency. Lint and
       elab of every shipped build stay in ``make ci``.
     - ``top_lo_fullline_192`` (ci) runs that line over 28 frames, counts the
       tributary bytes lost or duplicated and measures the receive latency. Its
       figures are given in the README.
