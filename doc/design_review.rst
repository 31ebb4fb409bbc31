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
finding whose covering test does not exist yet says so.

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
     - ``es_lo_marks`` (elastic store unit test), ``top_lo_fullline_noloss``
       and ``top_lo_fullline_48`` (28 VT1.5 in every STS-1: V1 marks on the
       V1 bytes only, no NDF after settling, every tributary byte out equals
       in). AU-4s with TU-3s at the top level are not built yet.
   * - R2
     - Transmit pointers taken from add-bus marks. A VT decrement shows on V3
       two frames after V1/V2 were sent, and an STS justification shows well
       after H1, so every add-side justification is lost or turns into NDF.
     - high
     - The add bus carries source-coded pointers. The transmit generators
       interpret them at H2 or V2, repeat the source's justifications in the
       same frame, and use their own pointer only for AIS, unequipped, an
       invalid source pointer and recovery, with NDF.
     - ``top_tx_just_sonet`` and ``top_tx_just_sdh`` (drop bus looped to the
       add bus with every STS pointer justifying once in four frames: legal
       pointers, no byte lost or repeated, generated counts equal to the add
       counts), ``top_tx_model_*`` (every head pointer equal to the add
       side's in the same frame), and at unit level ``tx_pass``,
       ``tx_pass_192`` and ``tx_ais``. The tributary part is covered by the
       unit test ``tx_lpg_pass`` and at the top level by
       ``top_tx_lo_loop_sonet`` and ``top_tx_lo_loop_mixed_sdh`` (every
       tributary justifying once in four superframes through the transmitter,
       each justification legal at the far end, no BIP-2 error, the looped
       receiver in NORM).
   * - R3
     - Transmitted B1 computed before scrambling. The scrambling sequence
       leaves a fixed BIP over the scrambled part, so the far end sees B1
       errors in every frame.
     - high
     - B1 is computed over the scrambler output and inserted in the next
       frame.
     - ``top_tx_loop_sonet``, ``top_tx_loop_sdh`` and their 48-slot forms
       (``line_tx`` looped to ``line_rx``, no B1, B2 or B3 count),
       ``top_tx_loop_error_sonet`` and ``top_tx_loop_error_sdh`` (one bit
       error counted once),
       the far-end B1 check of every ``top_tx_*`` test in the 24- and
       48-slot builds,
       and at unit level ``tx_toh_basic``, ``tx_toh_basic_192`` and
       ``tx_toh_random`` (transport overhead stage looped into the receive
       framer and section monitor).
   * - R4
     - Generated justification counts have no path into the one-second banks,
       because the elastic store sits after every monitor.
     - medium
     - The elastic store and the transmit generators keep their own per-path
       counters, which join the one-second swap. Event records carry the
       detected justifications.
     - ``es_pjc`` (generated counts and the swap), ``dcpm_pm_swap`` and
       ``top_pm_bip_sonet`` (detected counts through the records).
   * - R5
     - Posted channel commands wait for an event byte that never comes. A
       tributary removed by reprovisioning keeps its defect, SF and interrupt
       for good, and tributaries under a failed STS count no defect seconds.
     - high
     - A scrub per lane sends every record through its pipeline as a
       pseudo-event at least once per superframe in idle cycles. Records
       outside the provisioned structure report nothing.
     - Lane memory scrub rules in ``common_*`` tests. ``top_reprov_sonet`` and
       ``top_reprov_sdh`` split an STS-3c in TIM and UNEQ into STS-1s and back,
       and check that every record left behind reads its initial state.
       ``lpm_clear`` clears a VT group in the low-order path monitor and
       reads the initial state of its records. The top-level case of a VT group changed while
       a member is in LOP-V, and of tributaries under AIS-P, is planned
       (``top_lo_reprov``) and not built yet.
   * - R6
     - FIFOs of a concatenated group never aligned. Turning three STS-1s with
       different fills into an STS-3c leaves members behind the head for good,
       and re-centring per FIFO splits an STS-48c.
     - high
     - One shared fill (read and write pointer) per group. Re-centre, clear and
       structure change act on the whole group at one column boundary, with
       NDF on the head.
     - ``es_conc_change``, ``es_conc_change_192``, ``es_overflow`` and
       ``es_overflow_192`` (elastic store unit tests).
   * - R7
     - Every configuration change clears the channel. Rewriting the expected
       J1 of a path in TIM drops its accepted trace and lifts its AIS for at
       least 192 frames.
     - medium
     - Only structure changes clear a channel. Other changes keep accepted
       values and re-evaluate the affected defects at the next frame.
     - ``hpm_j1_tim_rewrite`` (high-order path monitor unit test),
       ``top_prov_sdh`` and ``top_prov_sonet`` (PT to NIM and back on a path
       in TIM with no AIS-P and no NDF).
   * - R8
     - One misplaced ``sys_fp`` restarts the system frame, which cuts the
       transmitted frame and sends NDF on every path.
     - medium
     - The system timing free-runs, counts misplaced pulses and re-phases only
       after three consecutive pulses agree.
     - ``es_sysfp_spurious``, ``es_sysfp_rephase`` and ``es_sysfp_missing``
       (elastic store unit tests).
   * - R9
     - With 48,000 cycles a frame in every build, the long trace, label and
       persistence tests alone need about 92 million cycles.
     - medium
     - The frame period scales with ``STS_NUM`` (6,000 cycles in the 24-slot
       build). Long tests run in that build, and the trace, label and
       persistence machines also in unit benches. Each test has a frame budget.
     - The run time printed by ``make test``.
   * - R10
     - A 16-byte store overflows when every pointer justifies every four
       frames and the line is also fast in the same direction, because no
       generator follows more than one adjustment in four frames.
     - medium
     - The elastic store specification gives the depth budget at the worst
       phase. The maximum justification rate is tested with the line at the
       system rate, and offsets only with lower incoming rates.
     - ``es_full_mixed``, ``es_full_192c`` and ``top_fullline_noloss`` at the
       system rate, ``es_ppm_fast_48``, ``es_ppm_slow_48``, ``top_es_ppm_fast``
       and ``top_es_ppm_slow`` with lower justification rates.
   * - R11
     - Correlator inputs collide. With every STS pointer at 782, the B3 records
       of all paths arrive in one burst that overlaps the section monitor's
       row-4 records and a V5 burst, so a record is dropped.
     - medium
     - The section and line monitor and each path monitor have their own
       correlator inputs. Generated justification counts live in their own
       tables.
     - ``dcpm_burst`` and ``dcpm_burst_192`` (every correlator input loaded
       in every cycle of a frame, checked by assertion that no record is
       lost).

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
     - ``common_lane_mem_races``, ``common_lane_mem_races_small`` and the
       lane memory proofs (``make formal``).
   * - S2
     - Loss of pointer reaches the correlator too late for the AIS limit. The
       path monitor reads a path's record only on its path overhead bytes,
       which a path in LOP does not have, so the defect waits for the scrub.
     - high
     - Every path sends a record once per frame at its first payload position
       after H3, whatever the pointer state, so pointer defects are reported
       right after the H2 decision. The same rule will apply to tributaries at
       V3.
     - ``hpm_h3_pointer`` and ``dcpm_ais_timing``, and at the top level
       ``top_reprov_*`` and ``top_los_lof_*`` (AIS-P on the drop bus against
       the model's pointer states). The tributary case is not built yet.
   * - S3
     - A host reset turns a pending write into a corrupt core write. The
       request has passed the synchronizer when ``presetn`` is asserted, and
       the address and data change under the core's sampling.
     - high
     - The request's address, data and control sit in host-side flops that
       ``presetn`` does not clear, and they are loaded only after the core has
       seen the request low and the acknowledge has returned low.
     - ``host_host_reset``, ``host_host_reset_fast`` and
       ``host_host_reset_slow`` (host unit tests) and the handshake proof. At
       the top level ``top_reset_host`` and, with the transmit and low-order
       paths running, ``top_tx_lo_reset_host`` (a transmit read aborted by the
       reset, a read in the first cycle after it answered, no far-end error).
   * - S4
     - REI counts are lost or repeated when line and system rates differ,
       because the transmit generator reads a REI level once per transmitted
       frame.
     - medium
     - REI is kept as a pending count per channel. Each received result adds
       to it and each transmitted REI field takes away what it sends, carrying
       any excess forward.
     - ``top_tx_rei_fast_sonet`` and ``top_tx_rei_slow_sdh`` for the line and
       the high-order paths. For tributaries, ``top_tx_lo_loop_sonet`` sends
       one errored block round the loop and requires exactly one REI-V sent
       and counted. ``top_tx_rei_v_fast_sonet`` and ``top_tx_rei_v_slow_sdh``
       send one REI-V per errored block with the line 20 ppm fast and slow.
   * - S5
     - Low-order RDI minimums counted in frames, while V5 is sent once every
       four frames. A short defect sends no RDI-V in SDH, and too few in SONET.
     - medium
     - Low-order RDI minimums count transmitted V5 bytes of the tributary (one
       in SDH, 20 in SONET). Line, high-order and TU-3 paths keep frame counts.
     - ``tx_lpg_rdi`` (unit test, RDI-V in exactly 20 V5 bytes in SONET),
       ``top_tx_lo_loop_mixed_sdh`` (a tributary back from forced AIS sends
       RDI-V in at least one V5 for the receiver's AIS-V) and
       ``top_tx_lo_force_sonet`` (the same run still open after 6 V5 bytes,
       because the whole 20-byte run needs about 90 frames),
       ``top_tx_rdi_v_sonet`` (one superframe of server failure gives one
       run of exactly 20 RDI-V bits at the far end), ``top_tx_rdi_v_sdh``
       (one superframe in AIS-V gives a run of exactly one RDI-V bit) and
       ``top_tx_rdi_v_long_sonet`` (six failed superframes give a run of
       exactly 25).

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
     - The lane memory proofs (``make formal``, ``lane_mem`` and
       ``lane_mem_k6`` unbounded with scrubs offered in any cycle,
       ``lane_mem_dense`` bounded at 70 cycles on a run with a read and a
       writeback in every valid word), ``common_lane_mem_dense``,
       ``common_lane_mem_dense_odd`` and ``common_lane_mem_dense_small``, and
       ``lpi_full_lane``, ``lpi_full_lane_full_rate`` and
       ``lpi_full_lane_192`` (28 VT1.5 on every slot with equal pointers and
       host reads running, no pointer update lost), ``lpm_full_lane*`` (the
       same for the path monitor, with status reads running).
       ``top_lo_fullline_noloss`` carries 28 VT1.5 in every STS-1 with every
       STS and VT pointer moving and loses no tributary byte. ``top_lo_ber_*``
       (48 slots) runs the full line with every STS and VT pointer equal, so
       that every lane carries a V byte in every valid word of the run, reads
       monitor status words in every frame and tributary counts in every
       second, and compares them with the models.
   * - T2
     - The correlator cannot take four records a cycle. With equal VT
       pointers the fixed-position records of 5,376 tributaries arrive at four
       a valid cycle for 1,344 words, and a single-port count table serves one
       access a cycle, so the backlog grows on a stream that cannot stall.
     - high
     - Per-channel correlator tables are split by lane and banked like the
       lane memories, one read-modify-write per lane per valid cycle.
     - Correlator side: ``dcpm_trib_full`` and ``dcpm_trib_full_192`` send four
       records a cycle for 1,344 cycles and check every tributary's actions,
       REI and one-second counts against the model. ``lpm_full_lane*`` show
       the path monitor sending a record in every valid cycle of a full lane.
       At the top level ``top_lo_ber_*`` (48 slots) runs the full line of
       VT1.5 with equal pointers at a BER of 1e-3 and compares the one-second
       counts of every tributary of three STS-1s with the model, second by
       second. The default build with equal pointers is not run at the top
       level.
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
     - ``top_tx_rei_fast_sonet`` and ``top_tx_rei_slow_sdh`` (REI-L and
       REI-P summed at the far end equal to the received B2 and B3 violations,
       line 20 ppm fast and slow, nothing left after the errors stop), at unit
       level ``tx_toh_rei``, ``tx_toh_rei_m0m1_192`` and ``tx_lpg_rei`` (one
       REI-V per errored block), and on the correlator side ``dcpm_back_line``,
       ``dcpm_back_path`` and ``dcpm_trib_actions`` (increments, takes, a take
       meeting an increment, saturation). At the top level
       ``top_tx_lo_loop_sonet`` loops one errored VT1.5 block and requires one
       REI-V sent and one counted, and ``top_tx_rei_v_fast_sonet`` and
       ``top_tx_rei_v_slow_sdh`` make every block of 28 tributaries and about
       half of another 28 errored for six superframes with the line 20 ppm
       fast and slow: one REI-V per errored block and none after.
   * - T4
     - The trace buffer swap leaves a stale candidate. With trace X accepted,
       Y arrives three times and is accepted and the buffers swap, so the
       candidate buffer holds X. When the far end returns to X every byte
       matches the stale candidate, and X is accepted one or two messages
       early.
     - medium
     - After a swap the next message is compared with the accepted buffer,
       which holds the message just received.
     - ``top_hpm_trace_xyx_sdh`` (16-byte J1 and J0) and
       ``top_hpm_trace_xyx_sonet`` (64-byte J1), acceptance and TIM in the
       model's frame. The bench of the low-order path monitor tests J2
       acceptance and TIM (``lpm_j2_*``). ``top_lo_tim_sdh`` and
       ``top_lo_tim_sonet`` return J2 from Y to X on a VT1.5, a VT2 and a
       VT6 (612 frames): TIM-V set on Y, cleared on X, and the accepted J2
       words in the model's frame.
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
       through, and the far end accepts them as three equal new pointers.
     - ``top_tx_release_sonet`` and ``top_tx_release_sdh`` (forced AIS-P and
       forced unequipped released while the source justifies in the release
       frame: the far end accepts three equal pointers and no byte is
       misaligned after acceptance), ``top_tx_lo_loop_mixed_sdh`` and
       ``top_tx_lo_force_sonet`` (forced AIS and forced unequipped tributaries
       released while the source justifies in the release superframe, the
       pointer accepted again with no BIP-2 error at the far end and the
       looped receiver back in NORM), and at unit level ``tx_ais``,
       ``tx_uneq``, ``tx_lpg_ais`` and ``tx_lpg_uneq`` (tributary and TU-3
       releases). ``top_tx_tu3_ais_sdh`` releases a forced TU-3 AIS while
       the source increments: the pointer is accepted again and every VC-3
       is in place, but the test fails on the VC-3 J1 written into the AIS
       of the frame in which the source decrements (known issues).
       ``top_tx_tu3_uneq_sdh`` fails because forced unequipped of a TU-3 is
       not built. A
       return from the own pointer is bridged by three AIS-P frames, because a
       far end in NORM can read the new offset as a justification.
