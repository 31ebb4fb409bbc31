// =============================================================================
// fzo_tb_test_erdi.svh : B3 results of SONET paths with ERDI
// =============================================================================

  // ===========================================================================
  // REI-P of paths with ERDI
  // ===========================================================================

  // Every receive path is PT with ERDI and every transmit path terminated.
  // Every other VC of every path arrives with three B3 bits wrong, and in the
  // last errored VC path h has h mod 8 + 1 bits wrong. Two errored VCs are two
  // frames apart, so each falls into a transmit period of its own and must
  // come back as exactly one G1 whose REI-P is its BIP violation number.
  class test_tx_rei_erdi extends fzo_tb_tx_test;
    localparam int unsigned ERRORED_VCS = 8;
    localparam int unsigned TAIL_FRAMES = 8;

    bit          armed;
    int unsigned error_first;
    int unsigned last_viol[int unsigned];
    int unsigned rei_model[int unsigned] [$];
    int unsigned rei_sent[int unsigned]  [$];

    function new(fzo_tb_env env);
      super.new(env, "tx_rei_erdi");
    endfunction

    task config_paths();
      foreach (env.hpm.path[h]) begin
        env.hpm.path[h].erdi_en = 1;
        write_path_cfg(env.hpm.path[h]);
      end
    endtask

    // The B3 of the SPE made in this frame checks the previous one
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      int unsigned vc;
      if (!armed || number < error_first || (number - error_first) % 2 != 0) return;
      vc = (number - error_first) / 2;
      if (vc >= ERRORED_VCS) return;
      foreach (src.path[h]) begin
        int unsigned count = (vc == ERRORED_VCS - 1) ? h % 8 + 1 : 3;
        src.path[h].bip_prev ^= wrong_bits(count, h);
      end
    endfunction

    // Every non-zero REI-P field that the far end receives
    task automatic watch_g1();
      int unsigned last[int unsigned];
      foreach (far_end.path[h]) last[h] = far_end.path[h].spe_count;
      forever begin
        @(negedge env.vif.clk);
        foreach (far_end.path[h]) begin
          fzo_tb_far_path p = far_end.path[h];
          if (p.spe_count == last[h]) continue;
          last[h] = p.spe_count;
          if (p.g1_last[7:4] != 0) rei_sent[h].push_back(p.g1_last[7:4]);
        end
      end
    endtask

    task run();
      int unsigned first;
      int unsigned last;
      int unsigned total = 0;
      tx_bring_up();
      env.src.protect_ptr = 1;
      foreach (far_end.path[h]) tx_terminate(h, 8'h01, "FZO");
      wait_far_frames(6);

      // the model's violations of every receive VC from here on
      env.advance(env.vif.cycle);
      foreach (env.hpm.path[h]) last_viol[h] = env.hpm.path[h].b3_viol;
      fork
        watch_g1();
      join_none
      first       = env.src.frame_count;
      error_first = first + 1;
      armed       = 1;
      last        = error_first + 2 * (ERRORED_VCS - 1) + 2;
      for (int unsigned f = first; f <= last; f++) begin
        env.wait_frame(f);
        env.advance(env.vif.cycle);
        foreach (env.hpm.path[h]) begin
          int unsigned viol = env.hpm.path[h].b3_viol - last_viol[h];
          last_viol[h] = env.hpm.path[h].b3_viol;
          if (viol != 0) rei_model[h].push_back((viol > 8) ? 8 : viol);
        end
      end
      wait_far_frames(TAIL_FRAMES);

      foreach (env.hpm.path[h]) begin
        bit same = rei_sent.exists(h) && rei_sent[h].size() == rei_model[h].size();
        if (!rei_sent.exists(h)) rei_sent[h] = {};
        if (rei_model[h].size() != ERRORED_VCS)
          defer($sformatf(
                "path %0d: the model received %0d errored VCs, the plan sends %0d",
                h,
                rei_model[h].size(),
                ERRORED_VCS
                ));
        foreach (rei_model[h][i]) begin
          if (same && rei_sent[h][i] != rei_model[h][i]) same = 0;
          total += rei_model[h][i];
        end
        if (!same) begin
          string sent = show(rei_sent[h]);
          string model = show(rei_model[h]);
          defer($sformatf(
                "path %0d: non-zero REI-P sent %s, BIP violations of the errored VCs %s",
                h,
                sent,
                model
                ));
        end
      end
      $display("FIGURE top_%s_errored_vcs %0d", name, ERRORED_VCS * rei_model.size());
      $display("FIGURE top_%s_rei_p %0d", name, total);
      finish_tx();
    endtask
  endclass

  // ===========================================================================
  // Path dEXC of paths with ERDI
  // ===========================================================================

  // BER_HP at its reset value (dEXC x = 3, B3 rule 3 / 37 / 18), every path
  // PT and eight of twelve with ERDI. Every B3 bit of every VC is inverted
  // for nine frames, which gives 8 violations a VC. The window detectors
  // count violations in every mode, so dEXC and SF rise and fall on every
  // path in the frames of the model. The block timer starts at reset, a tick
  // or two from the model's count, so the model runs all three block phases
  // and keeps those that agree in every frame. The one-second NE counts
  // (4-frame seconds) are errored blocks on a path with ERDI and violations
  // on the others.
  class test_path_exc_erdi extends fzo_tb_path_test;
    localparam int unsigned PHASES = 3;
    localparam int unsigned BLOCK = 3;
    localparam int unsigned SET = 37;
    localparam int unsigned CLR = 18;
    localparam int unsigned COUNT_MAX = 1023;
    localparam int unsigned FIRST_CHECK = 6;
    localparam int unsigned SEC_FRAME = 4;

    int unsigned error_first;
    int unsigned error_last;
    int unsigned ticks_done;
    int unsigned last_viol[int unsigned];
    int unsigned last_blocks[int unsigned];

    // window detectors by phase and path
    int unsigned count[int unsigned];
    int unsigned sum[int unsigned];
    bit          exc[int unsigned];
    int          declared[int unsigned];
    int          cleared[int unsigned];
    bit          alive                     [PHASES];
    string       first_miss                [PHASES];
    int unsigned miss_frame                [PHASES];
    int unsigned compared;

    // frames in which the design's dEXC was first seen set and clear again
    int          seen_set[int unsigned];
    int          seen_clear[int unsigned];

    // last SF sent on the protection port per path
    bit          prot_sf[int unsigned];

    // one-second NE counts
    int unsigned open_ne[int unsigned];
    int unsigned done_ne[int unsigned];
    int unsigned seconds_seen;
    int unsigned closed;
    int unsigned seconds_checked;
    int unsigned ne_blocks;
    int unsigned ne_viol;

    function new(fzo_tb_env env);
      super.new(env, "path_exc_erdi");
      error_first = 8;
      error_last  = 16;
    endfunction

    static function int unsigned key(int unsigned phase, int unsigned record);
      return phase * 1024 + record;
    endfunction

    task config_paths();
      foreach (env.hpm.path[h]) begin
        env.hpm.path[h].erdi_en = (h % 3 != 0);
        write_path_cfg(env.hpm.path[h]);
      end
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number < error_first || number > error_last) return;
      foreach (src.path[h]) src.path[h].bip_prev ^= 8'hFF;
    endfunction

    task automatic watch_prot();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.prot_valid === 1'b1 && env.vif.prot_layer == fzo_pkg::LAYER_HP)
          prot_sf[int'(env.vif.prot_chan)] = env.vif.prot_sf;
      end
    endtask

    // ---- window model ------------------------------------------------------

    // Block ends at a tick since reset, under every phase
    function void close_blocks(int unsigned tick, int unsigned number);
      for (int unsigned c = 0; c < PHASES; c++) begin
        if ((tick + c) % BLOCK != 0) continue;
        foreach (env.hpm.path[h]) begin
          int unsigned k = key(c, env.hpm.path[h].record);
          sum[k]   = sum[k] - sum[k] / 8 + count[k];
          count[k] = 0;
          if (sum[k] >= SET && !exc[k]) begin
            exc[k]      = 1;
            declared[k] = number;
          end else if (sum[k] < CLR && exc[k]) begin
            exc[k]     = 0;
            cleared[k] = number;
          end
        end
      end
    endfunction

    function void miss(int unsigned phase, int unsigned number, string msg);
      if (first_miss[phase] == "") begin
        first_miss[phase] = msg;
        miss_frame[phase] = number;
      end
      alive[phase] = 0;
    endfunction

    // ---- per frame ---------------------------------------------------------

    // The G1 record of a VC (row 7 at pointer 100) leaves after the tick at
    // mid-frame, so the tick closes its block before the VC is counted.
    task per_frame(int unsigned number);
      bit [31:0] status        [int unsigned];
      bit [31:0] value;
      bit        any_alive = 0;
      env.advance(env.vif.cycle);
      while (ticks_done < env.ticks) begin
        ticks_done++;
        close_blocks(ticks_done, number);
      end

      if (env.seconds != seconds_seen) begin
        seconds_seen = env.seconds;
        done_ne      = open_ne;
        open_ne.delete();
        closed++;
        // the first second runs from reset in the design
        if (closed > 1) check_second(number);
      end

      foreach (env.hpm.path[h]) begin
        fzo_tb_path_model p = env.hpm.path[h];
        int unsigned      viol = p.b3_viol - last_viol[h];
        int unsigned      blocks = p.b3_blocks - last_blocks[h];
        last_viol[h]   = p.b3_viol;
        last_blocks[h] = p.b3_blocks;
        for (int unsigned c = 0; c < PHASES; c++) begin
          int unsigned k = key(c, p.record);
          count[k] = (count[k] + viol > COUNT_MAX) ? COUNT_MAX : count[k] + viol;
        end
        if (!open_ne.exists(p.record)) open_ne[p.record] = 0;
        open_ne[p.record] += p.erdi_en ? blocks : viol;
      end

      if (number == SEC_FRAME) begin
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
        seconds_seen  = env.seconds;
        closed        = 0;
        open_ne.delete();
      end

      if (number < FIRST_CHECK) return;
      foreach (env.hpm.path[h]) begin
        env.apb.read(U_DCPM, DCPM_PATH_STATUS + env.hpm.path[h].record, value);
        status[h] = value;
        if (value[16] && seen_set[h] < 0) seen_set[h] = number;
        if (!value[16] && seen_set[h] >= 0 && seen_clear[h] < 0) seen_clear[h] = number;
      end
      for (int unsigned c = 0; c < PHASES; c++) begin
        if (!alive[c]) continue;
        foreach (env.hpm.path[h]) begin
          int unsigned record = env.hpm.path[h].record;
          bit want = exc[key(c, record)];
          bit sent = prot_sf.exists(record) ? prot_sf[record] : 1'b0;
          string where = $sformatf(
              "frame %0d, block phase %0d, path %0d (ERDI %0d)",
              number,
              c,
              record,
              env.hpm.path[h].erdi_en
          );
          if (status[h][17:14] != {1'b0, want, 1'b0, want})
            miss(c, number, $sformatf(
                 "%s: PATH_STATUS %08h, model dEXC and SF %0d", where, status[h], want));
          if (sent != want)
            miss(c, number, $sformatf(
                 "%s: protection port last sent SF %0d, model %0d", where, sent, want));
        end
        any_alive |= alive[c];
      end
      compared += status.size();

      // the phase that agreed longest gives the report
      if (!any_alive && deferred == "") begin
        int unsigned best = 0;
        for (int unsigned c = 1; c < PHASES; c++) if (miss_frame[c] > miss_frame[best]) best = c;
        defer(first_miss[best]);
      end
    endtask

    // NE of the second that has just ended: errored blocks with ERDI,
    // violations without
    task check_second(int unsigned number);
      bit [31:0] value;
      seconds_checked++;
      foreach (env.hpm.path[h]) begin
        fzo_tb_path_model p = env.hpm.path[h];
        int unsigned      want = done_ne.exists(p.record) ? done_ne[p.record] : 0;
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * p.record, value);
        if (p.erdi_en) ne_blocks += want;
        else ne_viol += want;
        if (value[15:0] != 16'(want))
          defer($sformatf(
                "frame %0d, second %0d: path %0d (ERDI %0d) PATH_PM0 NE %0d, model %0d",
                number,
                closed,
                p.record,
                p.erdi_en,
                value[15:0],
                want
                ));
      end
    endtask

    task run();
      alive = '{default: 1};
      start(0, ppm);
      env.src.protect_ptr = 1;
      foreach (env.hpm.path[h]) begin
        last_viol[h]   = 0;
        last_blocks[h] = 0;
        seen_set[h]    = -1;
        seen_clear[h]  = -1;
        for (int unsigned c = 0; c < PHASES; c++) begin
          int unsigned k = key(c, env.hpm.path[h].record);
          count[k]    = 0;
          sum[k]      = 0;
          exc[k]      = 0;
          declared[k] = -1;
          cleared[k]  = -1;
        end
      end
      fork
        watch_prot();
      join_none
      poll_frames(0, frames);

      // every path declares and clears under every phase that is left
      for (int unsigned c = 0; c < PHASES; c++) begin
        if (!alive[c]) continue;
        $display("FIGURE top_%s_block_phase %0d", name, c);
        foreach (env.hpm.path[h]) begin
          int unsigned k = key(c, env.hpm.path[h].record);
          if (declared[k] < 0 || cleared[k] < 0)
            defer($sformatf(
                  "phase %0d, path %0d: model dEXC from frame %0d to %0d, run longer",
                  c,
                  h,
                  declared[k],
                  cleared[k]
                  ));
        end
        begin
          int unsigned first = key(c, 0);
          $display("FIGURE top_%s_declared_cleared %0d %0d", name, declared[first], cleared[first]);
        end
      end

      // the design against the phase that agreed longest
      if (deferred != "") begin
        int unsigned best = 0;
        for (int unsigned c = 0; c < PHASES; c++)
        if (alive[c] || (!alive[best] && miss_frame[c] > miss_frame[best])) best = c;
        foreach (env.hpm.path[h]) begin
          int unsigned k = key(best, env.hpm.path[h].record);
          $display(
              "path %0d (ERDI %0d): dEXC read from frame %0d to %0d, model (phase %0d) from %0d to %0d",
              h, env.hpm.path[h].erdi_en, seen_set[h], seen_clear[h], best, declared[k],
              cleared[k]);
        end
      end
      $display("FIGURE top_%s_status_words_compared %0d", name, compared);
      $display("FIGURE top_%s_seconds_checked %0d", name, seconds_checked);
      $display("FIGURE top_%s_ne_blocks_violations %0d %0d", name, ne_blocks, ne_viol);
      if (seconds_checked < 3 || ne_blocks == 0 || ne_viol == 0)
        defer("the errors reached no compared second");
      end_deferred();
    endtask
  endclass
