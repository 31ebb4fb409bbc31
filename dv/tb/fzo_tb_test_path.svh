// =============================================================================
// fzo_tb_test_path.svh : high-order path monitor and provisioning tests
// =============================================================================

  // ===========================================================================
  // High-order path monitor
  // ===========================================================================

  // C2 acceptance and label defects on a path termination and a monitor
  class test_hpm_c2 extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpm_c2");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      byte_t c2 = 8'h02;
      if (number >= 10 && number < 14) c2 = 8'h00;
      if (number >= 18 && number < 26) c2 = 8'h00;
      if (number >= 30 && number < 38) c2 = 8'h13;
      if (number >= 42 && number < 50) c2 = 8'hE5;
      if (number >= 54 && number < 62) c2 = 8'hFF;
      if (number >= 66 && number < 74) c2 = 8'h01;
      src.path[0].c2         = c2;
      src.path[1].c2         = c2;
      src.path[2].c2         = c2;
      src.path[2].unequipped = (number >= 18 && number < 26);
    endfunction

    task config_paths();
      for (int h = 0; h < 3; h++) begin
        bit nim = (h == 1);
        env.hpm.path[h].nim    = nim;
        env.hpm.path[h].exp_c2 = 8'h02;
        env.apb.write(U_HPM, HPM_CFG + h, {16'b0, 8'h02, 7'b0, nim});
      end
    endtask

    task run();
      start(0, ppm);
      hpm_heads = '{0, 1, 2};
      poll_frames(0, frames);
    endtask
  endclass

  // J1 trace acceptance and TIM, 16 bytes in SDH and 64 bytes in SONET
  class test_hpm_j1 extends fzo_tb_path_test;
    byte_t trace_a[$];
    byte_t trace_b[$];
    bit    long_trace;
    function new(fzo_tb_env env);
      super.new(env, "hpm_j1");
    endfunction

    function void make(string text, ref byte_t q[$]);
      q.delete();
      if (!long_trace) begin
        byte_t t16[16];
        make_trace16(text, t16);
        foreach (t16[i]) q.push_back(t16[i]);
      end else begin
        for (int i = 0; i < 62; i++) q.push_back((i < text.len()) ? byte_t'(text[i]) : 8'h20);
        q.push_back(8'h0D);
        q.push_back(8'h0A);
      end
    endfunction

    task write_exp(int unsigned record, const ref byte_t q[$]);
      for (int w = 0; w < q.size() / 4; w++)
        env.apb.write(U_HPM, HPM_EXP + 16 * record + w, {q[4*w], q[4*w+1], q[4*w+2], q[4*w+3]});
      foreach (q[i]) env.hpm.path[record].exp_trace[i] = q[i];
    endtask

    task config_paths();
      for (int h = 0; h < 2; h++) begin
        env.hpm.path[h].j1_64  = long_trace;
        env.hpm.path[h].tim_en = 1;
        env.apb.write(U_HPM, HPM_CFG + h, {16'b0, 8'h01, 5'b0, 1'b1, long_trace, 1'b0});
      end
      write_exp(0, trace_a);
      write_exp(1, trace_b);
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      // The pointer is accepted in frame 2, so the traces start two bytes
      // before a message boundary and the first message after it counts.
      if (number == 0) begin
        src.path[0].set_trace(trace_a);
        src.path[1].set_trace(trace_a);
        src.path[0].j1_index = trace_a.size() - 2;
        src.path[1].j1_index = trace_a.size() - 2;
        if (long_trace) begin
          src.path[0].j1_index = 60;
          src.path[1].j1_index = 60;
        end
      end
    endfunction

    // Path 0 expects its own trace, path 1 another one until it is rewritten
    task run();
      int unsigned len;
      long_trace = !sdh;
      make("PATH-TRACE-A", trace_a);
      make("PATH-TRACE-B", trace_b);
      len = trace_a.size();
      start(0, ppm);
      hpm_heads = '{0, 1};
      poll_frames(0, 3 * len + 6);
      write_exp(1, trace_a);
      poll_frames(3 * len + 7, 3 * len + 12);
      if (!env.hpm.path[1].j1_valid) env.fail("plan did not reach trace acceptance");
    endtask
  endclass

  // G1 RDI persistence and ERDI codes
  class test_hpm_g1 extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpm_g1");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      int unsigned need = sdh ? 5 : 10;
      byte_t       g1 = {4'(number % 9), 4'b0000};
      if (number >= 6 && number < 6 + need - 1) g1[3] = 1;
      if (number >= 6 + need + 2 && number < 6 + 2 * need + 3) g1[3] = 1;
      if (number >= 40 && number < 52) g1[3:1] = 3'b110;
      if (number >= 56 && number < 68) g1[3:1] = 3'b010;
      if (number >= 72 && number < 84) g1[3:1] = 3'b101;
      src.path[0].g1 = g1;
      src.path[1].g1 = g1;
    endfunction

    task config_paths();
      env.hpm.path[1].erdi_en = 1;
      env.apb.write(U_HPM, HPM_CFG + 1, {16'b0, 8'h01, 4'b0, 1'b1, 3'b0});
    endtask

    task run();
      start(0, ppm);
      hpm_heads = '{0, 1};
      poll_frames(0, frames);
    endtask
  endclass

  // ===========================================================================
  // Reprovisioning, path traces and provisioning
  // ===========================================================================

  // STS-3c of group 0 in TIM and UNEQ, split into three STS-1s and joined
  // again while the other slots carry traffic. Every pointer is at most 173
  // or at least 522, which keeps J1, B3, C2 and G1 out of row 8, whose later
  // bytes arrive after the poll.
  class test_reprov extends fzo_tb_path_test;
    int unsigned       split_at;
    int unsigned       join_at;
    int unsigned       member_1;
    int unsigned       member_2;
    byte_t             trace_own  [$];
    byte_t             trace_other[$];
    fzo_tb_restructure split;
    fzo_tb_restructure rejoin;
    int unsigned       gone       [$];
    int unsigned       gone_from;
    int unsigned       split_ptr  [3];

    function new(fzo_tb_env env);
      super.new(env, "reprov");
      split_at  = 56;
      join_at   = 112;
      split_ptr = '{20, 60, 140};
    endfunction

    function void provision();
      fzo_tb_path p;
      member_1 = env.sts_num / 3;
      member_2 = 2 * env.sts_num / 3;
      p        = env.src.add_path(0, 3, 100);
      p.c2     = 8'h00;
      for (int unsigned s = 1; s < env.sts_num; s++)
      if (s != member_1 && s != member_2) void'(env.src.add_path(s, 1, 10 + 3 * s));
    endfunction

    function fzo_tb_path_model new_path(int unsigned head, const ref int unsigned slots[$]);
      fzo_tb_path_model p = env.hpm.make(head, slots);
      p.tim_en = 1;
      foreach (trace_own[i]) p.exp_trace[i] = trace_own[i];
      return p;
    endfunction

    // Model changes at the two H2 decisions where the structure changes
    function void plan_models();
      int unsigned group [$];
      int unsigned single[$];
      group        = '{0, member_1, member_2};
      split        = new();
      rejoin       = new();
      split.number = split_at;
      split.gone.push_back(0);
      foreach (group[i]) begin
        single = '{group[i]};
        split.added.push_back(new_path(group[i], single));
        rejoin.gone.push_back(group[i]);
      end
      rejoin.number = join_at;
      rejoin.added.push_back(new_path(0, group));
      env.hpm.change_q.push_back(split);
      env.hpm.change_q.push_back(rejoin);
    endfunction

    task config_paths();
      fzo_tb_path_model p = env.hpm.path[0];
      p.tim_en = 1;
      write_path_cfg(p);
      write_path_trace(p, trace_own);
      foreach (split.added[i]) begin
        write_path_cfg(split.added[i]);
        write_path_trace(split.added[i], trace_own);
      end
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path p;
      if (number == 0) begin
        src.path[0].set_trace(trace_other);
        src.path[0].j1_index = trace_other.size() - 2;
      end
      // three STS-1s, the old head restarting by NDF
      if (number == split_at) begin
        src.remove_path(0);
        p          = src.add_path(0, 1, split_ptr[0]);
        p.ndf_next = split_ptr[0];
        void'(src.add_path(member_1, 1, split_ptr[1]));
        void'(src.add_path(member_2, 1, split_ptr[2]));
        src.path[0].set_trace(trace_own);
        src.path[member_1].set_trace(trace_own);
        src.path[member_2].set_trace(trace_own);
        src.path[0].j1_index        = trace_own.size() - 2;
        src.path[member_1].j1_index = trace_own.size() - 2;
        src.path[member_2].j1_index = trace_own.size() - 2;
      end
      // an equipped STS-3c again, with the expected trace
      if (number == join_at) begin
        src.remove_path(0);
        src.remove_path(member_1);
        src.remove_path(member_2);
        p          = src.add_path(0, 3, 600);
        p.ndf_next = 600;
        p.set_trace(trace_own);
        p.j1_index = trace_own.size() - 2;
      end
    endfunction

    // A path record that left the structure reads its initial state after
    // at most one superframe, in the path monitor and in the correlator. A
    // stale record is reported at the end, so the new paths are still checked.
    task check_gone(int unsigned number);
      bit [31:0] status;
      if (number < gone_from) return;
      foreach (gone[i]) begin
        env.apb.read(U_HPM, HPM_STATUS + gone[i], status);
        if ((status & 32'hFFFF_1FFF) != 0)
          defer($sformatf(
                "frame %0d: path %0d left the structure, HPM status %08h is not initial",
                number,
                gone[i],
                status
                ));
        env.apb.read(U_DCPM, DCPM_PATH_STATUS + gone[i], status);
        if (status[18] || status[13:0] != 0)
          defer($sformatf(
                "frame %0d: path %0d left the structure, correlator PATH_STATUS %08h",
                number,
                gone[i],
                status
                ));
      end
    endtask

    // The structure registers are written after the checks of the frame
    // before the change, well ahead of the next row 3.
    task per_frame(int unsigned number);
      check_gone(number);
      if (number == split_at - 1) begin
        if (!env.hpm.path[0].tim || !env.hpm.path[0].uneq)
          env.fail("plan did not bring the STS-3c into TIM and UNEQ before the split");
        env.apb.write(U_HPI, HPI_CONC + 0, 32'h8);
        hpm_heads = '{0, member_1, member_2, 5};
        gone      = '{env.sts_num};
        gone_from = split_at + 5;
      end
      if (number == join_at - 1) begin
        if (!env.hpm.path[member_1].j1_valid)
          env.fail("plan did not bring the STS-1s to an accepted trace before the join");
        env.apb.write(U_HPI, HPI_CONC + 0, 32'h9);
        hpm_heads = '{0, 5};
        gone      = '{0, member_1, member_2};
        gone_from = join_at + 5;
      end
    endtask

    task run();
      make_path_trace("FZO-PATH-OWN", 0, trace_own);
      make_path_trace("FZO-PATH-OTHER", 0, trace_other);
      env.make_line(sdh, offset, 0);
      provision();
      env.provision_models(0);
      plan_models();
      env.ais_check = 1;
      bring_up_keep();
      hpm_heads = '{0, 5};
      hpi_slots = '{0, member_1, member_2, 5};
      poll_frames(0, frames);

      // every state the plan is meant to reach
      if (!env.hpm.path[0].j1_valid && frames >= join_at + 60)
        env.fail("joined path never accepted its trace");
      if (env.ais_checked == 0) env.fail("no drop pointer compared with the model");
      $display("FIGURE top_reprov_drop_pointers_checked %0d", env.ais_checked);
      end_deferred();
    endtask
  endclass

  // The reprovisioning plan at 12 slots with paths whose records come back
  // three words after their last read: the split STS-1s at pointers 0, 1
  // and 2, and the other slots at 0, 1, 2 and 88, whose POH byte or fixed
  // read follows the other by one byte of the slot. Seconds of four frames
  // run throughout, with B3 errors, and the near-end B3 counts of the paths
  // outside the reprovisioned group are compared second by second.
  class test_reprov_sec extends test_reprov;
    int unsigned others[$];
    int unsigned checked;
    int unsigned total_b3;

    function new(fzo_tb_env env);
      super.new(env);
      name      = "reprov_sec";
      split_ptr = '{0, 1, 2};
    endfunction

    function void provision();
      int unsigned ptr[4] = '{1, 2, 88, 0};
      fzo_tb_path  p;
      member_1 = env.sts_num / 3;
      member_2 = 2 * env.sts_num / 3;
      p        = env.src.add_path(0, 3, 100);
      p.c2     = 8'h00;
      others.delete();
      for (int unsigned s = 1; s < env.sts_num; s++) begin
        if (s == member_1 || s == member_2) continue;
        void'(env.src.add_path(s, 1, ptr[others.size()%4]));
        others.push_back(s);
      end
    endfunction

    // The model's count of a record restarts with its path, so the split
    // STS-1s are compared only in seconds that lie between split and join.
    task check_seconds(int unsigned number);
      bit          [31:0] value;
      int unsigned        paths[$];
      env.advance(env.vif.cycle);
      if (env.seconds == checked) return;
      checked = env.seconds;
      paths   = others;
      if (number >= split_at + 8 && number < join_at) begin
        paths.push_back(0);
        paths.push_back(member_1);
        paths.push_back(member_2);
      end
      foreach (paths[i]) begin
        int unsigned path = paths[i];
        int unsigned done = env.sec_done.exists(path) ? env.sec_done[path] : 0;
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * path, value);
        if (value[15:0] != 16'(done))
          defer($sformatf(
                "second %0d: path %0d PM0 NE %0d, model %0d", checked, path, value[15:0], done));
        total_b3 += done;
      end
    endtask

    task per_frame(int unsigned number);
      super.per_frame(number);
      foreach (others[i]) begin
        if (others[i] inside {hpm_heads}) continue;
        hpm_heads.push_back(others[i]);
      end
      if (number == 4) begin
        env.src.ber = 3.0e-5;
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
        checked       = env.seconds;
      end
      if (number > 4) check_seconds(number);
    endtask

    task run();
      super.run();
      if (env.seconds < 3) env.fail("fewer than three seconds compared");
      if (total_b3 == 0) env.fail("no B3 error reached a compared second");
      $display("FIGURE top_reprov_sec_seconds_compared %0d", env.seconds);
      $display("FIGURE top_reprov_sec_b3_counted %0d", total_b3);
    endtask
  endclass

  // Path trace X, then Y, then X again (format by +long=), or CRC-7 errors
  // in 16-byte messages (+crc=1). In the 16-byte X-Y-X run J0 follows the
  // same plan in the section monitor.
  class test_hpm_trace extends fzo_tb_path_test;
    bit          long_trace;
    bit          crc_plan;
    int unsigned len;
    int unsigned first;
    byte_t       trace_x      [$];
    byte_t       trace_y      [$];
    byte_t       trace_x_bad  [$];
    byte_t       trace_y_bad  [$];
    byte_t       j0_x         [$];
    byte_t       j0_y         [$];
    string       crc_problem;
    int unsigned crc_compared;

    function new(fzo_tb_env env);
      super.new(env, "hpm_trace");
      void'($value$plusargs("long=%d", long_trace));
      void'($value$plusargs("crc=%d", crc_plan));
    endfunction

    // first frame of message number n
    function int unsigned message(int unsigned n);
      return first + n * len;
    endfunction

    function bit with_j0();
      return !long_trace && !crc_plan;
    endfunction

    task config_paths();
      fzo_tb_path_model p = env.hpm.path[0];
      p.j1_64  = long_trace;
      p.tim_en = 1;
      write_path_cfg(p);
      write_path_trace(p, trace_x);
      if (with_j0()) begin
        env.soh.j0_mode = 1;
        env.soh.tim_en  = 1;
        for (int i = 0; i < 16; i++) begin
          env.soh.j0_exp[i] = j0_x[i];
          env.apb.write(U_SOH, SOH_J0_EXP + i, {24'b0, j0_x[i]});
        end
        env.apb.write(U_SOH, SOH_CFG, 32'h9);
      end
    endtask

    // The pointer is accepted in frame 2, so the first message starts there
    // (16 bytes) or after the CR/LF of frames 2 and 3 (64 bytes).
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path p = src.path[0];
      if (number == 0) begin
        p.set_trace(trace_x);
        p.j1_index = long_trace ? 60 : len - 2;
        if (with_j0()) begin
          src.j0_trace = j0_x;
          src.j0_index = 14;
        end
      end
      if (!crc_plan) begin
        if (number == message(3)) begin
          p.set_trace(trace_y);
          if (with_j0()) begin
            src.j0_trace = j0_y;
            src.j0_index = 0;
          end
        end
        if (number == message(6)) begin
          p.set_trace(trace_x);
          if (with_j0()) begin
            src.j0_trace = j0_x;
            src.j0_index = 0;
          end
        end
      end else begin
        // X accepted, four X with a CRC error, then Y with one error
        // between its second and third good message
        if (number == message(3)) p.set_trace(trace_x_bad);
        if (number == message(7)) p.set_trace(trace_y);
        if (number == message(9)) p.set_trace(trace_y_bad);
        if (number == message(10)) p.set_trace(trace_y);
      end
    endfunction

    // The count is compared in every frame but a missing register or a wrong
    // count fails the test only at the end, so the acceptance checks still run.
    task check_crc_count(int unsigned number);
      bit [31:0] value;
      bit        err;
      env.apb.access(0, reg_addr(U_HPM, HPM_J1_CRC_ERR + env.hpm.path[0].record), '0, value, err);
      env.advance(env.vif.cycle);
      crc_compared++;
      if (crc_problem != "") return;
      if (err)
        crc_problem = $sformatf("frame %0d: J1 CRC error count read ended with PSLVERR", number);
      else if (value[15:0] != 16'(env.hpm.path[0].j1_crc_err))
        crc_problem = $sformatf(
            "frame %0d: J1 CRC error count %0d, model %0d",
            number,
            value[15:0],
            env.hpm.path[0].j1_crc_err
        );
    endtask

    task per_frame(int unsigned number);
      if (crc_plan) check_crc_count(number);
      if (number == message(6) + 1) check_accepted_trace(env.hpm.path[0], "after Y");
    endtask

    task run();
      int unsigned last;
      len   = long_trace ? 64 : 16;
      first = long_trace ? 4 : 2;
      make_path_trace("FZO-TRACE-X", long_trace, trace_x);
      make_path_trace("FZO-TRACE-Y", long_trace, trace_y);
      trace_x_bad = trace_x;
      trace_x_bad[5] ^= 8'h01;
      trace_y_bad = trace_y;
      trace_y_bad[9] ^= 8'h40;
      make_path_trace("FZO-J0-X", 0, j0_x);
      make_path_trace("FZO-J0-Y", 0, j0_y);
      last = crc_plan ? message(13) + 2 : message(9) + 2;
      start(0, ppm);
      hpm_heads = '{0};
      chk_soh   = with_j0();
      poll_frames(0, last);
      check_accepted_trace(env.hpm.path[0], "end");

      // the plan must have passed through every acceptance
      if (!env.hpm.path[0].j1_valid || env.hpm.path[0].tim != crc_plan)
        env.fail("plan did not end with the expected acceptance");
      if (crc_plan && env.hpm.path[0].j1_crc_err != 5)
        env.fail($sformatf("model counted %0d CRC errors, plan has 5", env.hpm.path[0].j1_crc_err));
      if (with_j0() && (!env.soh.j0_valid || env.soh.tim))
        env.fail("J0 plan did not end with X accepted");
      if (crc_problem != "") env.fail(crc_problem);
      $display("FIGURE top_hpm_trace_frames %0d", last + 1);
      if (crc_plan) $display("FIGURE top_hpm_trace_crc_counts_compared %0d", crc_compared);
    endtask
  endclass

  // Provisioning held once, in the path monitor's path configuration. Path 0
  // is in TIM with no AIS-P on TIM and goes from PT to NIM and back. Paths 1
  // to 3 are in UNEQ, PLM and TIM and step through the AIS choices, which the
  // correlator must apply without a register of its own.
  class test_prov extends fzo_tb_path_test;
    byte_t       trace_exp      [$];
    byte_t       trace_sent     [$];
    int unsigned steps          [$];
    int unsigned status_checked;

    function new(fzo_tb_env env);
      super.new(env, "prov");
      steps = '{52, 62, 72};
    endfunction

    function void provision();
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        fzo_tb_path p = env.src.add_path(s, 1, 60 + 13 * s);
        if (s == 1) p.c2 = 8'h00;
        if (s == 2) p.c2 = 8'h13;
      end
    endfunction

    task config_paths();
      for (int unsigned h = 0; h < 4; h++) begin
        fzo_tb_path_model p = env.hpm.path[h];
        p.exp_c2 = 8'h02;
        p.tim_en = (h == 0 || h == 3);
        if (h == 0) p.tim_ais = 1;
        write_path_cfg(p);
        write_path_trace(p, trace_exp);
      end
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number == 0) begin
        src.path[0].set_trace(trace_sent);
        src.path[3].set_trace(trace_sent);
        src.path[0].j1_index = trace_sent.size() - 2;
        src.path[3].j1_index = trace_sent.size() - 2;
      end
    endfunction

    // AIS-P action of the correlator, one status word per path
    task check_actions(int unsigned number);
      for (int unsigned h = 0; h < 4; h++) begin
        bit [31:0] status;
        bit        model_action;
        env.apb.read(U_DCPM, DCPM_PATH_STATUS + h, status);
        env.advance(env.vif.cycle);
        model_action = env.hpm.action(env.hpm.path[h]);
        status_checked++;
        if (status[18] != model_action)
          defer($sformatf(
                "frame %0d: correlator PATH_STATUS %0d %08h, model AIS-P action %0d",
                number,
                h,
                status,
                model_action
                ));
      end
    endtask

    // New choices take effect at the path's next record. The model changes
    // with the write, and the drop check allows the change from now on.
    task step(int unsigned index);
      fzo_tb_path_model p[4];
      foreach (p[h]) p[h] = env.hpm.path[h];
      case (index)
        0: begin
          p[0].nim      = 1;
          p[1].uneq_ais = 2;
          p[2].plm_ais  = 1;
          p[3].tim_ais  = 2;
        end
        1: begin
          p[0].nim      = 0;
          p[1].uneq_ais = 1;
          p[2].plm_ais  = 2;
          p[3].tim_ais  = 1;
        end
        default: begin
          p[1].uneq_ais = 0;
          p[2].plm_ais  = 0;
          p[3].tim_ais  = 0;
        end
      endcase
      env.advance(env.vif.cycle);
      foreach (p[h]) write_path_cfg(p[h]);
      env.note_ais(env.vif.cycle, env.vif.cycle + longint'(env.frame_cycles) * 4 / 3 + 200);
    endtask

    task per_frame(int unsigned number);
      check_actions(number);
      foreach (steps[i]) if (number == steps[i]) step(i);
    endtask

    task run();
      make_path_trace("FZO-EXPECTED", 0, trace_exp);
      make_path_trace("FZO-RECEIVED", 0, trace_sent);
      start(1, 0);
      env.ais_check = 1;
      hpm_heads     = '{0, 1, 2, 3};
      hpi_slots     = '{0};
      poll_frames(0, frames);

      if (!env.hpm.path[0].tim || !env.hpm.path[3].tim || !env.hpm.path[1].uneq || !env.hpm.path[2].plm)
        env.fail("plan did not hold TIM, UNEQ and PLM to the end");
      foreach (env.sink.head[h])
        if (env.sink.head[h].late_ndf != 0)
          env.fail($sformatf(
                   "head %0d: %0d NDF after the first %0d frames with no new pointer upstream",
                   h,
                   env.sink.head[h].late_ndf,
                   env.sink.settle_frames
                   ));
      $display("FIGURE top_prov_drop_pointers_checked %0d", env.ais_checked);
      $display("FIGURE top_prov_actions_checked %0d", status_checked);
      end_deferred();
    endtask
  endclass
