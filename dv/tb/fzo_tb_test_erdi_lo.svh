// =============================================================================
// fzo_tb_test_erdi_lo.svh : BIP-2 results of SONET tributaries with ERDI
// =============================================================================

  // ===========================================================================
  // Tributary dEXC with ERDI
  // ===========================================================================

  // STS-1 0 carries 28 VT1.5, the odd ones with ERDI, under BER_LP 63h
  // (dEXC x = 3, dDEG x = 6). Both BIP-2 bits are wrong in every VC made
  // before frame ERROR_END. The window detectors count BIP-2 violations in
  // every mode, so the window model of test_lo_exc takes two violations per
  // errored VC on every tributary, and dEXC and SF must rise on all 28.
  //
  // The VT1.5 rule for x = 3 is B = 56 frames (14 multiframes, so 14
  // records a block), SET 32 and CLR 16. With e errored records counted in
  // the first block and f in the second, the sums after the second block
  // end are
  //   violations   2e - floor(2e / 8) + 2f
  //   blocks        e - floor(e / 8)  +  f
  // The monitor counts from its first whole VC near frame 16, and the last
  // errored VC is reported near frame 98, so e is about 10 and f about 11.
  // That gives 40 in violations, at least SET, and 20 in blocks, below SET.
  // Because floor(2S / 8) is at least 2 floor(S / 8), a violation sum never
  // exceeds twice the block sum of the same errors, so a violation sum at
  // SET always comes with a block sum of at least CLR. The plan therefore
  // keeps the block sum below SET, and the run checks that in every
  // tributary from the model's own records.
  class test_lo_exc_erdi extends test_lo_exc;
    localparam int unsigned ERROR_END = 96;
    localparam int unsigned VT15_BLOCK = 56;
    localparam int unsigned VT15_SET = 32;

    int unsigned errored     [int unsigned];
    int          declared_at [int unsigned];

    // block-count sums of the nominal phase, for the plan check
    int unsigned block_count [int unsigned];
    int unsigned block_sum   [int unsigned];
    int unsigned block_peak  [int unsigned];
    int unsigned viol_peak   [int unsigned];
    int unsigned own_ticks;

    function new(fzo_tb_env env);
      super.new(env);
      name      = "lo_exc_erdi";
      ber_lp    = 8'h63;
      sec_frame = '1;
    endfunction

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      fzo_tb_path  p;
      p = env.src.add_path(0, 1, 0);
      p.set_vt(vt15, 0);
      for (int unsigned s = 1; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      lpm.sdh = sdh;
      monitor_vt_path(p);

      foreach (p.trib[k]) begin
        int unsigned t = p.trib[k].index;
        lpm.cfg_of(t).erdi_en = k % 2;
        tribs.push_back(t);
        errored[t]     = 0;
        declared_at[t] = -1;
        block_count[t] = 0;
        block_sum[t]   = 0;
        block_peak[t]  = 0;
        viol_peak[t]   = 0;
        for (int unsigned c = 0; c < PHASES; c++) begin
          lo_window w = new();
          w.kind = p.trib[k].kind;
          window[key(c, t)] = w;
        end
      end
      mask_frame = 36;
      watch      = '{0, 1, 2, 3};
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      foreach (src.path[0].trib[k]) begin
        src.path[0].trib[k].bip_flip     = number < ERROR_END;
        src.path[0].trib[k].bip_flip_low = number < ERROR_END;
      end
    endfunction

    // The monitor model may reduce an errored VC of an ERDI tributary to
    // one block, so the windows take the two violations the plan sends.
    function void on_record(lpm_report_t report);
      lpm_report_t counted = report;
      int unsigned t = report.chan;
      if (report.bip_valid && report.bip_err != 0) begin
        if (!report.prov[7] && report.bip_err != 2)
          defer($sformatf(
                "tributary %0d: the monitor model counts %0d BIP-2 violations in a VC sent with 2",
                t,
                report.bip_err
                ));
        counted.bip_err = 2;
        errored[t]++;
        block_count[t]++;
      end
      super.on_record(counted);
    endfunction

    task per_frame(int unsigned number);
      super.per_frame(number);

      // block sums on the nominal phase's block ends
      while (own_ticks < env.ticks) begin
        own_ticks++;
        if (own_ticks % VT15_BLOCK != 0) continue;
        foreach (tribs[i]) begin
          int unsigned t = tribs[i];
          block_sum[t]   = block_sum[t] - block_sum[t] / 8 + block_count[t];
          block_count[t] = 0;
          if (block_sum[t] > block_peak[t]) block_peak[t] = block_sum[t];
        end
      end

      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        lo_window    w = window[key(PHASES / 2, t)];
        if (w.sum[EXC] > viol_peak[t]) viol_peak[t] = w.sum[EXC];
        if (w.defect[EXC] && declared_at[t] < 0) declared_at[t] = number;
      end
    endtask

    task run();
      int unsigned phases_left = 0;
      int unsigned raised      [2] = '{0, 0};
      int unsigned least_viol = '1;
      int unsigned most_blocks = 0;
      alive = '{default: 1};
      start(0, 0);
      fork
        watch_prot();
      join_none
      poll_frames(0, frames);
      for (int unsigned c = 0; c < PHASES; c++) begin
        if (alive[c]) $display("FIGURE top_%s_block_phase %0d", name, int'(c) - int'(PHASES / 2));
        phases_left += alive[c];
      end

      // the plan against the rule, then the design's dEXC and provisioning
      // at the end, with the model's frame of declaration
      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        bit          erdi = lpm.cfg_of(t).erdi_en;
        bit   [31:0] value;
        if (viol_peak[t] < least_viol) least_viol = viol_peak[t];
        if (block_peak[t] > most_blocks) most_blocks = block_peak[t];
        if (viol_peak[t] < VT15_SET || block_peak[t] >= VT15_SET)
          defer($sformatf(
                "plan: tributary %0d peaks at %0d in violations and %0d in blocks, SET is %0d",
                t,
                viol_peak[t],
                block_peak[t],
                VT15_SET
                ));
        env.apb.read(U_DCPM, DCPM_TRIB_STATUS + t, value);
        raised[erdi] += value[16];
        if (value[27] != erdi)
          defer($sformatf("tributary %0d: TRIB_STATUS %08h, ERDI provisioned %0d", t, value, erdi));
        if (!value[16] || !value[14])
          $display(
              "tributary %0d (ERDI %0d): TRIB_STATUS %08h at frame %0d, %0d errored VCs, model dEXC from frame %0d",
              t, erdi, value, frames, errored[t], declared_at[t]);
      end
      $display("FIGURE top_%s_phases_left %0d", name, phases_left);
      $display("FIGURE top_%s_status_words_compared %0d", name, status_checked);
      $display("FIGURE top_%s_least_violation_sum %0d", name, least_viol);
      $display("FIGURE top_%s_most_block_sum %0d", name, most_blocks);
      $display("FIGURE top_%s_dexc_erdi_plain %0d %0d", name, raised[1], raised[0]);
      if (raised[0] + raised[1] != tribs.size())
        defer($sformatf(
              "dEXC set at the end on %0d of 14 ERDI and %0d of 14 other tributaries",
              raised[1],
              raised[0]
              ));
      end_deferred();
    endtask
  endclass

  // ===========================================================================
  // Tributary one-second counts and REI-V with ERDI
  // ===========================================================================

  typedef class test_lo_counts_erdi;

  // The receive models of test_lo_defects for a transmit test, which hand
  // every record of the monitor model to that test
  class lo_record_feed extends test_lo_defects;
    test_lo_counts_erdi owner;

    function new(fzo_tb_env env, test_lo_counts_erdi owner);
      super.new(env);
      this.owner = owner;
    endfunction

    function void on_record(lpm_report_t report);
      owner.take_record(report);
    endfunction
  endclass

  // Slots 1 and 6 carry 28 VT1.5 each on both sides, the odd receive
  // tributaries with ERDI, and every transmit tributary is terminated. In
  // multiframe m of ERROR_MFS from frame FIRST_ERROR on, both BIP-2 bits
  // are wrong in the VC of tributary k when (k + m) mod 3 is not 0. In
  // seconds of 4 frames, TRIB_PM0 NE must count errored blocks with ERDI
  // and BIP-2 violations, two per errored VC, without, and FE nothing. The
  // far end must receive one REI-V per errored VC on every tributary.
  class test_lo_counts_erdi extends fzo_tb_tx_test;
    localparam int unsigned SEC_FRAME = 20;
    localparam int unsigned CLEAR_AT = 24;
    localparam int unsigned FIRST_ERROR = 28;
    localparam int unsigned ERROR_MFS = 8;
    localparam int unsigned TAIL_FRAMES = 24;

    lo_record_feed receive;
    int unsigned   vt_slots        [$];
    int unsigned   tribs           [$];
    int unsigned   flips           [int unsigned];
    int unsigned   errored_records [int unsigned];

    // one-second counts by tributary
    int unsigned   open_ne         [int unsigned];
    int unsigned   open_fe         [int unsigned];
    int unsigned   done_ne         [int unsigned];
    int unsigned   done_fe         [int unsigned];
    int unsigned   seconds_seen;
    int unsigned   closed;
    int unsigned   seconds_checked;
    int unsigned   ne_blocks;
    int unsigned   ne_viol;

    function new(fzo_tb_env env);
      super.new(env, "lo_counts_erdi");
      vt_slots = '{1, 6};
      receive  = new(env, this);
      if (frames < FIRST_ERROR + 4 * ERROR_MFS + TAIL_FRAMES)
        frames = FIRST_ERROR + 4 * ERROR_MFS + TAIL_FRAMES;
    endfunction

    function bit vt_slot(int unsigned slot);
      foreach (vt_slots[i]) if (vt_slots[i] == slot) return 1;
      return 0;
    endfunction

    // ---- structure ---------------------------------------------------------

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      receive.lpi.sdh = sdh;
      receive.lpm.sdh = sdh;
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        fzo_tb_path p = env.src.add_path(s, 1, vt_slot(s) ? 0 : 40 + s);
        if (!vt_slot(s)) continue;
        p.set_vt(vt15, 0);
        receive.monitor_vt_path(p);
        foreach (p.trib[k]) begin
          int unsigned t = p.trib[k].index;
          receive.lpm.cfg_of(t).erdi_en = k % 2;
          tribs.push_back(t);
          flips[t]           = 0;
          errored_records[t] = 0;
        end
      end
    endfunction

    task config_paths();
      receive.config_paths();
    endtask

    function void add_provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        fzo_tb_path p = add.add_path(s, 1, 20 + (37 * s) % 740);
        if (!vt_slot(s)) continue;
        p.set_vt(vt15, (s + 3) % 8);
        far_end.path[s].set_vt(p);
        foreach (far_end.path[s].trib[k]) far_end.path[s].trib[k].exp_label = 3'b010;
        far_end.path[s].compare_on = 0;
      end
    endfunction

    // The flags set at the start of a multiframe are taken by the one V5
    // made in it, because no VT pointer moves.
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      int unsigned m;
      if (number < FIRST_ERROR || (number - FIRST_ERROR) % 4 != 0) return;
      m = (number - FIRST_ERROR) / 4;
      if (m >= ERROR_MFS) return;
      foreach (src.path[s]) begin
        if (!vt_slot(s)) continue;
        foreach (src.path[s].trib[k]) begin
          fzo_tb_trib t = src.path[s].trib[k];
          if ((k + m) % 3 == 0) continue;
          t.bip_flip     = 1;
          t.bip_flip_low = 1;
          flips[t.index]++;
        end
      end
    endfunction

    // ---- receive counts ----------------------------------------------------

    // NE of one record: an errored block with ERDI, the violations without
    function void take_record(lpm_report_t report);
      int unsigned t = report.chan;
      bit          erdi = receive.lpm.cfg_of(t).erdi_en;
      bit          hit = report.bip_valid && report.bip_err != 0;
      if (!open_ne.exists(t)) begin
        open_ne[t] = 0;
        open_fe[t] = 0;
      end
      if (!report.bip_valid) return;
      if (hit && !erdi && report.bip_err != 2)
        defer($sformatf(
              "tributary %0d: the monitor model counts %0d BIP-2 violations in a VC sent with 2",
              t,
              report.bip_err
              ));
      errored_records[t] += hit;
      open_ne[t] += erdi ? int'(hit) : report.bip_err;
      open_fe[t] += report.rei;
    endfunction

    task per_frame(int unsigned number);
      receive.feed(number);
      env.advance(env.vif.cycle);
      if (number == CLEAR_AT) clear_far();
      if (number == SEC_FRAME) begin
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
        seconds_seen  = env.seconds;
        closed        = 0;
        open_ne.delete();
        open_fe.delete();
      end
      if (env.seconds == seconds_seen) return;
      seconds_seen = env.seconds;
      done_ne      = open_ne;
      done_fe      = open_fe;
      open_ne.delete();
      open_fe.delete();
      closed++;
      // the first second runs from reset in the design
      if (closed > 1) check_second(number);
    endtask

    task check_second(int unsigned number);
      seconds_checked++;
      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        bit          erdi = receive.lpm.cfg_of(t).erdi_en;
        int unsigned ne = done_ne.exists(t) ? done_ne[t] : 0;
        int unsigned fe = done_fe.exists(t) ? done_fe[t] : 0;
        bit   [31:0] value;
        env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * t, value);
        if (erdi) ne_blocks += ne;
        else ne_viol += ne;
        if (value != {16'(fe), 16'(ne)})
          defer($sformatf(
                "frame %0d, second %0d: tributary %0d (ERDI %0d) TRIB_PM0 %08h, model NE %0d FE %0d",
                number,
                closed,
                t,
                erdi,
                value,
                ne,
                fe
                ));
      end
    endtask

    // ---- far end -----------------------------------------------------------

    function void clear_far();
      foreach (far_end.path[s])
      foreach (far_end.path[s].trib[k]) begin
        far_end.path[s].trib[k].rei_sum  = 0;
        far_end.path[s].trib[k].vc_count = 0;
      end
    endfunction

    // One REI-V per errored VC, which the monitor model must have seen too
    function void check_rei();
      int unsigned total = 0;
      foreach (vt_slots[i]) begin
        int unsigned s = vt_slots[i];
        foreach (far_end.path[s].trib[k]) begin
          fzo_tb_far_trib far = far_end.path[s].trib[k];
          int unsigned    t = TRIBS_PER_SLOT * s + k;
          bit             erdi = receive.lpm.cfg_of(t).erdi_en;
          total += far.rei_sum;
          if (errored_records[t] != flips[t])
            defer($sformatf(
                  "tributary %0d: %0d errored VCs sent, %0d in the monitor model's records",
                  t,
                  flips[t],
                  errored_records[t]
                  ));
          if (far.rei_sum != flips[t])
            check_fail($sformatf(
                       "tributary %0d (ERDI %0d): REI-V sent %0d times for %0d errored VCs",
                       t,
                       erdi,
                       far.rei_sum,
                       flips[t]
                       ));
          if (far.vc_count < ERROR_MFS + 2 || far.bip_viol + far.illegal + far.label_errors != 0)
            check_fail($sformatf(
                       "tributary %0d: %0d VCs, %0d BIP-2 errors, %0d illegal pointers, %0d wrong labels",
                       t,
                       far.vc_count,
                       far.bip_viol,
                       far.illegal,
                       far.label_errors
                       ));
        end
      end
      $display("FIGURE top_%s_rei_v %0d", name, total);
    endfunction

    task run();
      int unsigned first;
      tx_bring_up();
      foreach (vt_slots[i]) begin
        int unsigned s = vt_slots[i];
        tx_write(TX_LPI + LPI_SLOT + s, add.gen.path[s].slot_word());
        tx_terminate(s, 8'h02, $sformatf("FZO VT %0d", s));
        for (int unsigned k = 0; k < TRIBS_PER_SLOT; k++)
        tx_write(TX_LPG + LPG_TRIB + 32 * s + k, LPG_TERM | (3'b010 << 3));
      end
      first = env.src.frame_count;
      if (first >= SEC_FRAME)
        env.fail($sformatf("bring-up took until frame %0d, the seconds start at %0d", first, SEC_FRAME));
      poll_frames(first, frames);
      check_rei();
      $display("FIGURE top_%s_seconds_checked %0d", name, seconds_checked);
      $display("FIGURE top_%s_ne_blocks_violations %0d %0d", name, ne_blocks, ne_viol);
      if (seconds_checked < ERROR_MFS || ne_blocks == 0 || ne_viol == 0)
        defer("the errors reached no compared second");
      check_clean("end");
      finish_tx();
    endtask
  endclass
