// =============================================================================
// fzo_tb_test_counts.svh : one-second counts, dDEG and error-rate tests
// =============================================================================

  // ===========================================================================
  // One-second BIP counts in the correlator
  // ===========================================================================

  // B1, B2, M1 and B3 at set error rates, compared second by second with the
  // correlator's snapshot counters (seconds of a few frames)
  class test_pm_bip extends fzo_tb_path_test;
    int unsigned paths[$];
    function new(fzo_tb_env env);
      super.new(env, "pm_bip");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      src.rei_l = (number % 3 == 0) ? $urandom_range(1, 30) : 0;
    endfunction

    task per_frame(int unsigned number);
      bit          [31:0] value;
      int unsigned        done;
      env.advance(env.vif.cycle);
      if (env.seconds == checked) return;
      checked = env.seconds;
      done    = env.sec_done.exists(-3) ? env.sec_done[-3] : 0;
      env.apb.read(U_DCPM, DCPM_RS_PM0, value);
      if (value[15:0] != 16'(done))
        env.fail($sformatf("second %0d: RS_PM0 NE %0d, model %0d", checked, value[15:0], done));
      env.apb.read(U_DCPM, DCPM_MS_PM0, value);
      if (value[15:0] != 16'(env.sec_done.exists(
              -2
          ) ? env.sec_done[-2] : 0) || value[31:16] != 16'(env.sec_done.exists(
              -1
          ) ? env.sec_done[-1] : 0))
        env.fail($sformatf(
                 "second %0d: MS_PM0 %08h, model NE %0d FE %0d",
                 checked,
                 value,
                 env.sec_done.exists(
                     -2
                 ) ? env.sec_done[-2] : 0,
                 env.sec_done.exists(
                     -1
                 ) ? env.sec_done[-1] : 0
                 ));
      foreach (paths[i]) begin
        int unsigned p = paths[i];
        done = env.sec_done.exists(p) ? env.sec_done[p] : 0;
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * p, value);
        if (value[15:0] != 16'(done))
          env.fail($sformatf(
                   "second %0d: path %0d PM0 NE %0d, model %0d", checked, p, value[15:0], done));
        total_b3 += done;
      end
    endtask

    int unsigned checked;
    int unsigned total_b3;

    task run();
      start(0, ppm);
      paths = '{0, 1, 5, env.sts_num - 1};
      poll_frames(0, 4);
      env.src.protect_ptr = 1;
      env.src.ber         = 3.0e-5;
      env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
      env.sec_start = env.vif.cycle;
      env.sec_len   = 4;
      checked       = env.seconds;
      poll_frames(5, frames);
      if (env.seconds < 3) env.fail("fewer than three seconds compared");
      if (total_b3 == 0) env.fail("no B3 error reached a compared second");
      $display("FIGURE top_pm_bip_seconds_compared %0d", env.seconds);
      $display("FIGURE top_pm_bip_b3_counted %0d", total_b3);
    endtask
  endclass

  // ===========================================================================
  // Low-order counts and error rates
  // ===========================================================================

  // Counts of one tributary in one second, with the defect-second
  // conditions of its records
  typedef struct {
    int unsigned ne;
    int unsigned fe;
    int unsigned pji;
    int unsigned pjd;
    int unsigned records;
    bit          nds_any;
    bit          nds_all;
    bit          fds_any;
  } lo_second_t;

  // BIP-2, REI-V and justification counts and defect seconds of every
  // tributary of two STS-1s, second by second through TRIB_PM0 to TRIB_PM2,
  // with the RS, MS and path counts of the same seconds. V5 BIP-2 is
  // corrupted at the source in a set share of VCs, so the monitor model sees
  // exactly the bytes the design gets. STS-1 1 goes to AIS-P for the last
  // seconds, in which every one of its tributaries must count a near-end
  // defect second and nothing else.
  class test_lo_pm extends test_lo_defects;
    int unsigned ais_p_frame;
    int unsigned bip_percent;
    int unsigned rei_percent;
    int unsigned sec_frame;
    lo_second_t  open_sec   [int unsigned];
    lo_second_t  done_sec   [int unsigned];
    bit          prior_nds  [int unsigned];
    bit          stored_fds [int unsigned];
    bit          may_fds    [int unsigned];
    bit          done_may   [int unsigned];
    int          traced     = -1;
    int unsigned tribs      [$];
    int unsigned closed;
    int unsigned seconds_checked;
    int unsigned words_checked;
    int unsigned total_ne;
    int unsigned total_fe;
    int unsigned total_pj;
    int unsigned total_nds;
    int unsigned total_fds;
    int unsigned ais_p_words;
    int unsigned seconds_seen;

    function new(fzo_tb_env env);
      super.new(env);
      name        = "lo_pm";
      first_check = 40;
      sec_frame   = 26;
      ais_p_frame = 46;
      bip_percent = 30;
      rei_percent = 15;
      void'($value$plusargs("bip_percent=%d", bip_percent));
      void'($value$plusargs("trace_trib=%d", traced));
    endfunction

    function void provision();
      super.provision();
      foreach (env.src.path[h])
      if (env.src.path[h].lo_vt) foreach (env.src.path[h].trib[k]) tribs.push_back(env.src.path[h].trib[k].index);
      watch = '{0, 1, 2, 3, 4, 5};
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      // RDI-V on tributary 2 throughout, which SDH declares after 5 V5s and
      // SONET after 10, and tributary 4 in LOP-V from the start
      trib(2).rdi           = 1;
      trib(4).word_override = 16'h0000;
      if (number == ais_p_frame) src.path[1].ais = 1;

      // Tributaries outside the status watch list move up and back down
      if (number >= 28 && number % 16 == 12) begin
        bit up = (number / 16) % 2;
        trib(8).just_next  = up ? JUST_INC : JUST_DEC;
        trib(9).just_next  = up ? JUST_DEC : JUST_INC;
        trib(33).just_next = up ? JUST_INC : JUST_DEC;
        trib(44).just_next = up ? JUST_DEC : JUST_INC;
      end

      foreach (src.path[h])
      if (src.path[h].lo_vt)
      foreach (src.path[h].trib[k]) begin
        fzo_tb_trib t = src.path[h].trib[k];
        if (number < 20) continue;
        t.bip_flip = ($urandom_range(99, 0) < bip_percent);
        t.rei      = ($urandom_range(99, 0) < rei_percent);
      end
    endfunction

    // A record adds to the second that is open when it leaves. Every V3
    // lies in row 3 of its frame, well before the mid-frame system tick.
    function void on_record(lpm_report_t report);
      int unsigned t = report.chan;
      lo_second_t  s;
      bit          nds;
      bit          fds;
      if (!open_sec.exists(t)) begin
        s         = '{default: 0};
        s.nds_all = 1;
      end else s = open_sec[t];
      nds = report.defect[fzo_pkg::DEF_LP_AIS] || report.defect[fzo_pkg::DEF_LP_LOP] ||
            report.defect[fzo_pkg::DEF_LP_SRV];
      if (sdh)
        nds |= report.defect[fzo_pkg::DEF_LP_UNEQ] || report.defect[fzo_pkg::DEF_LP_TIM] ||
               (report.prov[0] && report.defect[fzo_pkg::DEF_LP_VCAIS]);
      fds = report.defect[fzo_pkg::DEF_LP_RDI] || report.defect[fzo_pkg::DEF_LP_RDIS] ||
            report.defect[fzo_pkg::DEF_LP_RDIC];
      // errored blocks in SDH and with ERDI (prov bit 7)
      if (report.bip_valid) begin
        s.ne += (sdh || report.prov[7]) ? int'(report.bip_err != 0) : report.bip_err;
        s.fe += (sdh || report.prov[7]) ? int'(report.rei != 0) : report.rei;
      end
      s.pji += report.pj_inc;
      s.pjd += report.pj_dec;
      s.records++;
      s.nds_any |= nds;
      s.nds_all &= nds;
      s.fds_any |= fds;
      open_sec[t] = s;
      if (int'(t) == traced)
        $display("frame %0d: tributary %0d record, defects %04h, FDS condition %0d", record_frame,
                 t, report.defect, fds);
    endfunction

    // A scrub record carries the stored defects at a time the model does not
    // know, so the stored far-end condition after every byte of the second
    // may count as well.
    function void on_byte(int unsigned t);
      lpm_rec r = lpm.rec_of(t);
      bit     fds = r.rdi_bit() || r.rdis_bit() || r.rdic_bit();
      if (int'(t) == traced && (!stored_fds.exists(t) || stored_fds[t] != fds))
        $display("frame %0d: tributary %0d stored FDS condition %0d", record_frame, t, fds);
      stored_fds[t] = fds;
      may_fds[t]    = (may_fds.exists(t) && may_fds[t]) || fds;
    endfunction

    // The framer check of the poll has already brought the model up to the
    // poll, so a second that ends here ended at this frame's tick.
    task per_frame(int unsigned number);
      feed(number);
      env.advance(env.vif.cycle);
      if (number >= first_check) check_status(number);
      if (number == sec_frame) begin
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
        open_sec.delete();
        may_fds = stored_fds;
      end
      if (env.seconds == seconds_seen) return;
      seconds_seen = env.seconds;
      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        prior_nds[t] = done_sec.exists(t) ? done_sec[t].nds_all : 0;
      end
      done_sec = open_sec;
      done_may = may_fds;
      open_sec.delete();
      may_fds = stored_fds;
      closed++;
      // The first second runs from reset in the design and from the SEC_LEN
      // write in this model, so it is not compared.
      if (closed > 1) check_second(number);
    endtask

    virtual task check_second(int unsigned number);
      bit [31:0] pm0;
      bit [31:0] pm1;
      bit [31:0] pm2;
      bit [31:0] value;
      seconds_checked++;
      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        lo_second_t  s = '{default: 0};
        bit          may;
        string       where = $sformatf("frame %0d, second %0d, tributary %0d", number, closed, t);
        if (done_sec.exists(t)) s = done_sec[t];
        env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * t, pm0);
        env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * t + 1, pm1);
        env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * t + 2, pm2);
        words_checked += 3;

        // A second that starts three frames into AIS-P must count NDS. The
        // seconds around its start are not compared, because a SONET
        // all-ones pointer acts in its own frame. The counts are not
        // compared either, because in SDH the all-ones V5s sent before AIS-P
        // is declared are taken and the model does not see them.
        if (t >= TRIBS_PER_SLOT && number >= ais_p_frame) begin
          if (number < ais_p_frame + 6) continue;
          ais_p_words++;
          total_nds += pm2[0];
          if (!pm2[0]) defer($sformatf("%s in AIS-P: PM2 %08h without NDS", where, pm2));
          continue;
        end
        total_ne += s.ne;
        total_fe += s.fe;
        total_pj += s.pji + s.pjd;
        if (s.records == 0) defer($sformatf("%s: no record in the model", where));
        if (pm0 != {16'(s.fe), 16'(s.ne)})
          defer($sformatf("%s: TRIB_PM0 %08h, model NE %0d FE %0d", where, pm0, s.ne, s.fe));
        if (pm1 != {16'(s.pjd), 16'(s.pji)})
          defer($sformatf("%s: TRIB_PM1 %08h, model PJI %0d PJD %0d", where, pm1, s.pji, s.pjd));
        // A defect second is compared only when the condition held or was
        // absent in every record of the second and the one before, because
        // scrub records repeat the state at times the model does not know.
        if (s.nds_any == s.nds_all && prior_nds[t] == s.nds_all && pm2[0] != s.nds_all)
          defer($sformatf("%s: TRIB_PM2 NDS %0d, model %0d", where, pm2[0], s.nds_all));
        // FDS must be set when a report of the second carried RDI, and must
        // be clear when the stored state never met the condition in it.
        may = s.fds_any || (done_may.exists(t) && done_may[t]);
        if (int'(t) == traced)
          $display("%s: FDS %0d, reports %0d, stored state %0d", where, pm2[1], s.fds_any, may);
        if (s.fds_any && !pm2[1])
          defer($sformatf("%s: TRIB_PM2 FDS 0, a report of the second carried RDI", where));
        if (!may && pm2[1])
          defer($sformatf("%s: TRIB_PM2 FDS 1, RDI never held in the second", where));
        total_nds += s.nds_any;
        total_fds += s.fds_any;
      end

      // the other layers of the same second
      env.apb.read(U_DCPM, DCPM_RS_PM0, value);
      if (value[15:0] != 16'(env.sec_done.exists(-3) ? env.sec_done[-3] : 0))
        defer($sformatf("second %0d: RS_PM0 %08h, model NE %0d", closed, value,
                        env.sec_done.exists(-3) ? env.sec_done[-3] : 0));
      env.apb.read(U_DCPM, DCPM_MS_PM0, value);
      if (value != {16'(env.sec_done.exists(-1) ? env.sec_done[-1] : 0),
                    16'(env.sec_done.exists(-2) ? env.sec_done[-2] : 0)})
        defer($sformatf("second %0d: MS_PM0 %08h, model NE %0d FE %0d", closed, value,
                        env.sec_done.exists(-2) ? env.sec_done[-2] : 0,
                        env.sec_done.exists(-1) ? env.sec_done[-1] : 0));
      for (int unsigned p = 0; p < 3; p += 2) begin
        int unsigned done = env.sec_done.exists(p) ? env.sec_done[p] : 0;
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * p, value);
        if (value[15:0] != 16'(done))
          defer($sformatf("second %0d: path %0d PATH_PM0 NE %0d, model %0d", closed, p,
                          value[15:0], done));
      end
    endtask

    task run();
      start(0, 0);
      env.src.protect_ptr     = 1;
      env.src.protect_payload = 1;
      env.src.ber             = sdh ? 3.0e-5 : 1.0e-5;
      poll_frames(0, frames);
      $display("FIGURE top_%s_seconds_checked %0d", name, seconds_checked);
      $display("FIGURE top_%s_pm_words_checked %0d", name, words_checked);
      $display("FIGURE top_%s_trib_ne_fe_pj %0d %0d %0d", name, total_ne, total_fe, total_pj);
      $display("FIGURE top_%s_trib_nds_fds_seconds %0d %0d", name, total_nds, total_fds);
      $display("FIGURE top_%s_status_words_compared %0d", name, compared);
      $display("FIGURE top_%s_trib_seconds_in_ais_p %0d", name, ais_p_words);
      if (seconds_checked < 4 || total_ne == 0 || total_fe == 0 || total_pj == 0 ||
          total_nds == 0 || (sdh && total_fds == 0) || ais_p_words == 0)
        defer("the plan did not give counts and defect seconds in every counter");
      end_deferred();
    endtask
  endclass

  // SDH dDEG and SD of every tributary of STS-1 0 from the one-second counts
  // of the same plan, with DEGTHR 1 and DEGM 2: a second is bad when its VC
  // had a BIP-2 error. The model's dDEG is compared once two equal seconds
  // have fixed it, because the first second runs from reset in the design.
  class test_lo_deg extends test_lo_pm;
    localparam int unsigned DCPM_DEG_LP = 'h01A;
    localparam int unsigned DEGM = 2;
    int unsigned run_len [int unsigned];
    bit          run_bad [int unsigned];
    bit          deg     [int unsigned];
    bit          known   [int unsigned];
    int unsigned deg_checked;
    int unsigned deg_seconds;

    function new(fzo_tb_env env);
      super.new(env);
      name = "lo_deg";
    endfunction

    task per_frame(int unsigned number);
      if (number == sec_frame) env.apb.write(U_DCPM, DCPM_DEG_LP, {12'b0, 4'(DEGM), 16'd1});
      super.per_frame(number);
    endtask

    virtual task check_second(int unsigned number);
      super.check_second(number);
      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        bit          bad;
        bit   [31:0] value;
        if (t >= TRIBS_PER_SLOT) continue;
        bad = done_sec.exists(t) && done_sec[t].ne >= 1;
        if (run_len.exists(t) && run_bad[t] == bad) run_len[t]++;
        else begin
          run_len[t] = 1;
          run_bad[t] = bad;
        end
        if (run_len[t] >= DEGM) begin
          deg[t]   = bad;
          known[t] = 1;
        end
        if (!known.exists(t)) continue;
        env.apb.read(U_DCPM, DCPM_TRIB_STATUS + t, value);
        deg_checked++;
        deg_seconds += deg[t];
        if (env.verbose)
          $display("frame %0d: tributary %0d TRIB_STATUS %08h, model dDEG %0d", number, t, value, deg[t]);
        if (value[17] != deg[t] || value[15] != deg[t])
          defer($sformatf("frame %0d, second %0d, tributary %0d: TRIB_STATUS %08h, model dDEG and SD %0d",
                          number, closed, t, value, deg[t]));
      end
    endtask

    task run();
      super.run();
      $display("FIGURE top_%s_ddeg_compared %0d", name, deg_checked);
      $display("FIGURE top_%s_ddeg_set %0d", name, deg_seconds);
      if (deg_checked == 0 || deg_seconds == 0 || deg_seconds == deg_checked)
        defer("dDEG was not compared both set and clear");
      end_deferred();
    endtask
  endclass

  // The full line of 28 VT1.5 per STS-1, every STS and VT pointer equal so
  // that the records of every lane arrive together, at a bit error rate of
  // 1e-3 with framing and STS pointers spared. The models of two STS-1s
  // take the bytes as received and predict their tributary counts, defect
  // seconds and monitor status, and the RS, MS and path counts.
  class test_lo_ber extends test_lo_pm;
    int unsigned ber_frame;
    int unsigned modelled[$];

    function new(fzo_tb_env env);
      super.new(env);
      name        = "lo_ber";
      ber_frame   = 24;
      ais_p_frame = '1;
    endfunction

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      modelled = '{0, env.sts_num - 1};
      lpi.sdh  = sdh;
      lpm.sdh  = sdh;
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        fzo_tb_path p = env.src.add_path(s, 1, 0);
        p.set_vt(vt15, 0);
        foreach (p.trib[k]) begin
          p.trib[k].ptr     = 0;
          p.trib[k].ptr_old = 0;
          p.trib[k].label   = 3'b010;
        end
      end
      foreach (modelled[i]) begin
        fzo_tb_path p = env.src.path[modelled[i]];
        lpi.add(p);
        p.lo_log_all = 1;
        foreach (p.trib[k]) begin
          tribs.push_back(p.trib[k].index);
          lpm.cfg_of(p.trib[k].index).exp_label = 3'b010;
        end
      end
      watch = '{0, 1, 2, 3, 28 * (env.sts_num - 1) + 5};
    endfunction

    task config_paths();
      foreach (env.src.path[s]) env.apb.write(U_LPI, LPI_SLOT + s, env.src.path[s].slot_word());
      foreach (lpi.path[s])
      foreach (env.src.path[s].trib[k])
      env.apb.write(U_LPM, LPM_CFG + 32 * s + k, lpm.cfg_of(env.src.path[s].trib[k].index).word());
    endtask

    // REI-V is sent by the far end in a share of VCs, so FE counts too
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number == ber_frame) src.ber = 1.0e-3;
      if (number < ber_frame) return;
      foreach (modelled[i])
      foreach (src.path[modelled[i]].trib[k]) src.path[modelled[i]].trib[k].rei = ($urandom_range(99, 0) < rei_percent);
    endfunction

    task run();
      env.keep_frames = 1;
      start(0, 0);
      env.src.protect_frame   = 1;
      env.src.protect_ptr     = 1;
      env.src.protect_payload = 0;
      poll_frames(0, frames);
      $display("FIGURE top_%s_seconds_checked %0d", name, seconds_checked);
      $display("FIGURE top_%s_pm_words_checked %0d", name, words_checked);
      $display("FIGURE top_%s_trib_ne_fe_pj %0d %0d %0d", name, total_ne, total_fe, total_pj);
      $display("FIGURE top_%s_trib_nds_fds_seconds %0d %0d", name, total_nds, total_fds);
      $display("FIGURE top_%s_status_words_compared %0d", name, compared);
      if (seconds_checked < 3 || total_ne == 0 || total_fe == 0)
        defer("the errors gave no BIP-2 or REI-V count to compare");
      end_deferred();
    endtask
  endclass

  // Window detector state of one tributary under one block phase
  class lo_window;
    int unsigned kind;
    int unsigned count  [2];
    int unsigned sum    [2];
    bit          defect [2];
    bit          sf_defect;
    bit    [3:0] change;
  endclass

  // Tributary SF and SD from the BIP-2 error rate. In SONET the two window
  // detectors of every VT size (VT1.5, VT2 and VT6 in one STS-1) run with
  // the exponents of BER_LP, so SF follows dEXC and SD follows dDEG; in SDH
  // SD follows the dDEG of the one-second counts and SF stays clear. The
  // status bits, the change bits under IRQ_MASK_LP with irq and TRIB_NEXT,
  // and the last SF and SD sent on the protection port are compared in every
  // frame. The design's block timers start at reset, a tick or two from the
  // model's own count, so the model runs every phase from -2 to +2 ticks and
  // keeps those that have agreed in every frame.
  class test_lo_exc extends test_lo_pm;
    localparam int unsigned DCPM_BER_LP = 'h019;
    localparam int unsigned DCPM_DEG_LP = 'h01A;
    localparam int unsigned PHASES = 5;
    localparam int unsigned EXC = 0;
    localparam int unsigned DEG = 1;
    localparam int unsigned WATCH_MASK = 32'h0003_C000;

    bit          [ 7:0] ber_lp;
    int unsigned        degm;
    int unsigned        mask_frame;
    int unsigned        error_first;
    int unsigned        error_last [int unsigned];
    int unsigned        random_tribs [$];
    int unsigned        random_percent;
    int unsigned        ticks_done;
    bit                 enough [int unsigned];

    lo_window           window [int unsigned];
    bit                 alive [PHASES];
    string              first_miss [PHASES];

    // SDH one-second dDEG
    int unsigned        run_len [int unsigned];
    bit                 run_bad [int unsigned];
    bit                 sec_deg [int unsigned];
    bit                 known [int unsigned];
    bit                 trusted [int unsigned];
    bit          [ 3:0] sec_change [int unsigned];

    // last SF and SD sent on the protection port, and the events per tributary
    bit                 prot_sf [int unsigned];
    bit                 prot_sd [int unsigned];
    int unsigned        prot_events [int unsigned];
    int unsigned        prot_total;

    int unsigned        status_checked;
    int unsigned        change_checked;
    int unsigned        irq_walks;
    bit          [ 3:0] seen_set [int unsigned];
    bit          [ 3:0] seen_clear [int unsigned];

    function new(fzo_tb_env env);
      int unsigned value;
      super.new(env);
      name           = "lo_exc";
      ais_p_frame    = '1;
      first_check    = 40;
      degm           = 3;
      ber_lp         = 8'h33;
      random_percent = 60;
      if ($value$plusargs("ber_lp=%h", value)) ber_lp = 8'(value);
      void'($value$plusargs("random_percent=%d", random_percent));
    endfunction

    // ---- structure and plan ------------------------------------------------

    // STS-1 0 carries every VT size. Tributaries 0, 4 and 8 (VT1.5, VT2, VT6)
    // take both BIP-2 bits in error in every VC of their window, tributaries
    // 12, 16 and 20 one or two bits in a random share of VCs, the rest none.
    // The window closes at the frame given here or, in SONET, earlier.
    function void provision();
      fzo_tb_path p;
      p = provision_mixed_sts(this);
      foreach (p.trib[k]) begin
        fzo_tb_trib t = p.trib[k];
        tribs.push_back(t.index);
        for (int unsigned c = 0; c < PHASES; c++) begin
          lo_window w = new();
          w.kind = t.kind;
          window[key(c, t.index)] = w;
        end
      end

      // SONET needs about three blocks to declare and three more for a VT6
      // to clear. SDH needs DEGM seconds each way.
      if (sdh) begin
        error_first   = 48;
        error_last[0] = 96;
        error_last[4] = 96;
        error_last[8] = 96;
        mask_frame    = 44;
      end else begin
        error_first   = 0;
        error_last[0] = 112;
        error_last[4] = 96;
        error_last[8] = 96;
        mask_frame    = 36;
      end
      random_tribs = '{12, 16, 20};
      foreach (random_tribs[i]) error_last[random_tribs[i]] = error_last[0];
      watch = '{0, 4, 8, 20};
    endfunction

    task config_paths();
      super.config_paths();
      env.apb.write(U_DCPM, DCPM_BER_LP, {24'b0, ber_lp});
      env.apb.write(U_DCPM, DCPM_DEG_LP, {12'b0, 4'(degm), 16'd1});
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      foreach (error_last[t]) begin
        fzo_tb_trib tr = trib(t);
        bit         on = number >= error_first && number < error_last[t] && !enough.exists(t);
        tr.bip_flip     = 0;
        tr.bip_flip_low = 0;
        if (!on) continue;
        if (t == 0 || t == 4 || t == 8) begin
          tr.bip_flip     = 1;
          tr.bip_flip_low = 1;
        end else if ($urandom_range(99, 0) < random_percent) begin
          tr.bip_flip     = $urandom_range(1, 0);
          tr.bip_flip_low = !tr.bip_flip || $urandom_range(1, 0);
        end
      end
    endfunction

    // ---- window model ------------------------------------------------------

    static function int unsigned key(int unsigned phase, int unsigned t);
      return phase * 8192 + t;
    endfunction

    // Block length in frames, SET and CLR of a tributary size (correlator
    // specification, section 6.1)
    static function void rule(int unsigned kind, int unsigned x, output int unsigned blocks,
                              output int unsigned set, output int unsigned clr);
      int unsigned vt15[7] = '{56, 400, 3864, 38476, 384632, 3846168, 38461552};
      int unsigned vt2 [7] = '{48, 300, 2872, 28588, 285732, 2857160, 28571444};
      int unsigned vt6 [7] = '{32, 112, 952, 9360, 93472, 934596, 9345812};
      int unsigned row = (x < 3) ? 0 : (x > 9) ? 6 : x - 3;
      blocks = (kind == 0) ? vt15[row] : (kind == 1) ? vt2[row] : vt6[row];
      set    = 32;
      clr    = (kind == 2 && row == 0) ? 24 : 16;
    endfunction

    // Status bits 17:14 of a tributary under one phase: dDEG, dEXC, SD, SF
    function bit [3:0] expected(int unsigned phase, int unsigned t);
      lo_window w = window[key(phase, t)];
      if (sdh) begin
        bit deg = sec_deg.exists(t) && sec_deg[t];
        return {deg, 1'b0, deg, w.sf_defect};
      end
      return {w.defect[DEG], w.defect[EXC], w.defect[DEG], w.sf_defect || w.defect[EXC]};
    endfunction

    function void note_change(int unsigned phase, int unsigned t, bit [3:0] prior);
      lo_window w   = window[key(phase, t)];
      bit [3:0] now = expected(phase, t);
      w.change |= now ^ prior;
      if (phase == PHASES / 2) begin
        seen_set[t]   |= now & ~prior;
        seen_clear[t] |= prior & ~now;
      end
    endfunction

    // SF from the defects of a record (correlator specification, section 5)
    function bit record_sf(lpm_report_t report);
      bit sf = report.defect[fzo_pkg::DEF_LP_AIS] || report.defect[fzo_pkg::DEF_LP_LOP] ||
               report.defect[fzo_pkg::DEF_LP_SRV] || report.defect[fzo_pkg::DEF_LP_INIT];
      bit nim = report.prov[0];
      if (sdh)
        sf |= report.defect[fzo_pkg::DEF_LP_UNEQ] || report.defect[fzo_pkg::DEF_LP_TIM] ||
              (nim ? report.defect[fzo_pkg::DEF_LP_VCAIS] : report.defect[fzo_pkg::DEF_LP_PLM]);
      else sf |= nim ? report.defect[fzo_pkg::DEF_LP_UNEQ] : report.defect[fzo_pkg::DEF_LP_PLM];
      return sf;
    endfunction

    function void on_record(lpm_report_t report);
      super.on_record(report);
      for (int unsigned c = 0; c < PHASES; c++) begin
        lo_window w;
        bit [3:0] prior;
        if (!window.exists(key(c, report.chan))) break;
        w           = window[key(c, report.chan)];
        prior      = expected(c, report.chan);
        w.sf_defect = record_sf(report);
        if (report.bip_valid)
          foreach (w.count[d]) w.count[d] = (w.count[d] + report.bip_err > 511) ? 511 : w.count[d] + report.bip_err;
        note_change(c, report.chan, prior);
      end
    endfunction

    // Block ends at the ticks since reset, under every phase
    function void close_blocks(int unsigned tick);
      for (int unsigned c = 0; c < PHASES; c++) begin
        int n = int'(tick) + int'(c) - int'(PHASES / 2);
        if (n <= 0) continue;
        foreach (tribs[i]) begin
          int unsigned t = tribs[i];
          lo_window    w = window[key(c, t)];
          bit    [3:0] prior = expected(c, t);
          for (int unsigned d = 0; d < 2; d++) begin
            int unsigned blocks, set, clr;
            rule(w.kind, (d == EXC) ? ber_lp[3:0] : ber_lp[7:4], blocks, set, clr);
            if (n % blocks != 0) continue;
            w.sum[d]   = w.sum[d] - w.sum[d] / 8 + w.count[d];
            w.count[d] = 0;
            if (w.sum[d] >= set) w.defect[d] = 1;
            else if (w.sum[d] < clr) w.defect[d] = 0;
          end
          note_change(c, t, prior);
        end
      end
    endfunction

    // SDH dDEG from the seconds, known once DEGM equal seconds have fixed it
    virtual task check_second(int unsigned number);
      super.check_second(number);
      if (!sdh) return;
      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        bit          bad = done_sec.exists(t) && done_sec[t].ne >= 1;
        bit    [3:0] prior[PHASES];
        for (int unsigned c = 0; c < PHASES; c++) prior[c] = expected(c, t);
        if (run_len.exists(t) && run_bad[t] == bad) run_len[t]++;
        else begin
          run_len[t] = 1;
          run_bad[t] = bad;
        end
        if (run_len[t] >= degm) begin
          sec_deg[t] = bad;
          known[t]   = 1;
        end
        for (int unsigned c = 0; c < PHASES; c++) note_change(c, t, prior[c]);
      end
    endtask

    // ---- protection port ---------------------------------------------------

    task automatic watch_prot();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.prot_valid === 1'b1 && env.vif.prot_layer == fzo_pkg::LAYER_LP) begin
          int unsigned t = env.vif.prot_chan;
          prot_sf[t] = env.vif.prot_sf;
          prot_sd[t] = env.vif.prot_sd;
          prot_events[t]++;
          prot_total++;
        end
      end
    endtask

    // ---- checks ------------------------------------------------------------

    function void miss(int unsigned phase, string msg);
      if (first_miss[phase] == "") first_miss[phase] = msg;
      alive[phase] = 0;
    endfunction

    // A tributary is compared when its state is exact in the model: always
    // in SONET, after DEGM equal seconds in SDH.
    function bit exact(int unsigned t);
      return !sdh || (known.exists(t) && known[t]);
    endfunction

    task check_windows(int unsigned number);
      bit [31:0] status [int unsigned];
      bit [31:0] change [int unsigned];
      bit [31:0] value;
      bit        any_alive = 0;
      bit        irq_now = env.vif.irq;

      foreach (tribs[i]) begin
        int unsigned t = tribs[i];
        env.apb.read(U_DCPM, DCPM_TRIB_STATUS + t, value);
        status[t] = value;
        if (number <= mask_frame) continue;
        env.apb.read(U_DCPM, DCPM_TRIB_CHANGE + t, value);
        change[t] = value;
      end
      if (number > mask_frame) env.apb.read(U_DCPM, DCPM_TRIB_NEXT, value);

      for (int unsigned c = 0; c < PHASES; c++) begin
        int lowest = -1;
        if (!alive[c]) continue;
        foreach (tribs[i]) begin
          int unsigned t = tribs[i];
          bit    [3:0] want = expected(c, t);
          lo_window    w = window[key(c, t)];
          string       where = $sformatf("frame %0d, phase %0d, tributary %0d", number,
                                         int'(c) - int'(PHASES / 2), t);
          if (!exact(t)) continue;
          if (status[t][17:14] != want)
            miss(c, $sformatf("%s: TRIB_STATUS %08h, model dDEG %0d dEXC %0d SD %0d SF %0d",
                              where, status[t], want[3], want[2], want[1], want[0]));
          if ((prot_sf.exists(t) ? prot_sf[t] : 1'b0) != want[0] ||
              (prot_sd.exists(t) ? prot_sd[t] : 1'b0) != want[1])
            miss(c, $sformatf("%s: protection port last sent SF %0d SD %0d, model SF %0d SD %0d",
                              where, prot_sf.exists(t) && prot_sf[t],
                              prot_sd.exists(t) && prot_sd[t], want[0], want[1]));
          if (number <= mask_frame || !trusted.exists(t)) continue;
          if (change[t][17:14] != w.change)
            miss(c, $sformatf("%s: TRIB_CHANGE %08h, model changes %04b in bits 17:14", where,
                              change[t], w.change));
          if (w.change != 0 && lowest < 0) lowest = t;
        end
        if (number > mask_frame) begin
          if (irq_now != (lowest >= 0))
            miss(c, $sformatf("frame %0d, phase %0d: irq %0d, model change on tributary %0d",
                              number, int'(c) - int'(PHASES / 2), irq_now, lowest));
          if (value[31] != (lowest >= 0) || (lowest >= 0 && value[12:0] != 13'(lowest)))
            miss(c, $sformatf("frame %0d, phase %0d: TRIB_NEXT %08h, model lowest %0d", number,
                              int'(c) - int'(PHASES / 2), value, lowest));
        end
        any_alive |= alive[c];
      end
      status_checked += tribs.size();

      if (!any_alive) begin
        string msg = first_miss[PHASES/2];
        for (int unsigned c = 0; c < PHASES; c++) if (msg == "") msg = first_miss[c];
        defer(msg);
      end

      // The read change bits are written back and leave every model
      if (number > mask_frame) begin
        foreach (change[t]) begin
          if (change[t][17:0] == 0) continue;
          env.apb.write(U_DCPM, DCPM_TRIB_CHANGE + t, change[t]);
          for (int unsigned c = 0; c < PHASES; c++) window[key(c, t)].change &= ~change[t][17:14];
          if (change[t][17:14] != 0) irq_walks++;
        end
        change_checked += change.size();
      end
    endtask

    task per_frame(int unsigned number);
      super.per_frame(number);
      while (ticks_done < env.ticks) begin
        ticks_done++;
        close_blocks(ticks_done);
      end

      // In SONET the steady errors stop once the open block will take the
      // sum of the nominal phase past SET, so that the VT6 can clear within
      // the run
      if (!sdh)
        foreach (error_last[t]) begin
          lo_window    w = window[key(PHASES / 2, t)];
          int unsigned d = (ber_lp[3:0] == 3) ? EXC : DEG;
          if (t != 0 && t != 4 && t != 8) continue;
          if (w.defect[d] || w.sum[d] - w.sum[d] / 8 + w.count[d] > 32) enough[t] = 1;
        end

      // Changes of acquisition are cleared prior the change bits are compared
      if (number == mask_frame) begin
        env.apb.write(U_DCPM, DCPM_IRQ_MASK_LP, WATCH_MASK);
        env.apb.write(U_GLOB, G_IRQ_MASK, 32'(1) << U_DCPM);
        foreach (tribs[i]) begin
          int unsigned t = tribs[i];
          env.apb.write(U_DCPM, DCPM_TRIB_CHANGE + t, 32'h3FFFF);
          if (exact(t)) trusted[t] = 1;
          for (int unsigned c = 0; c < PHASES; c++) window[key(c, tribs[i])].change = 0;
        end
      end
      if (number >= first_check && deferred == "") check_windows(number);
    endtask

    task run();
      int unsigned phases_left = 0;
      alive = '{default: 1};
      start(0, 0);
      env.src.protect_ptr     = 1;
      env.src.protect_payload = 1;
      fork
        watch_prot();
      join_none
      poll_frames(0, frames);
      for (int unsigned c = 0; c < PHASES; c++) begin
        if (alive[c]) $display("FIGURE top_%s_block_phase %0d", name, int'(c) - int'(PHASES / 2));
        phases_left += alive[c];
      end
      $display("FIGURE top_%s_phases_left %0d", name, phases_left);
      $display("FIGURE top_%s_status_words_compared %0d", name, status_checked);
      $display("FIGURE top_%s_change_words_compared %0d", name, change_checked);
      $display("FIGURE top_%s_change_write_backs %0d", name, irq_walks);
      $display("FIGURE top_%s_prot_events %0d", name, prot_total);
      foreach (watch[i])
      $display("FIGURE top_%s_trib_%0d_set_clear %04b %04b prot_events %0d", name, watch[i],
               seen_set[watch[i]], seen_clear[watch[i]],
               prot_events.exists(watch[i]) ? prot_events[watch[i]] : 0);
      plan_reached();
      end_deferred();
    endtask

    // Every size declares under each exponent of 3, and the VT6 also clears
    function void plan_reached();
      bit [3:0] need = 0;
      if (sdh) need = 4'b1010;
      else begin
        if (ber_lp[3:0] == 3) need |= 4'b0101;
        if (ber_lp[7:4] == 3) need |= 4'b1010;
      end
      foreach (watch[i])
      if (watch[i] != 20 && (seen_set[watch[i]] & need) != need)
        defer($sformatf("tributary %0d never set %04b in the model", watch[i], need));
      if ((seen_clear[8] & need) != need) defer($sformatf("tributary 8 never cleared %04b in the model", need));
      if (sdh && ((seen_clear[0] & need) != need))
        defer($sformatf("tributary 0 never cleared %04b in the model", need));
    endfunction
  endclass
