// =============================================================================
// fzo_tb_test_ms_exc.svh : line dEXC, dDEG, SF and SD under B2 errors
// =============================================================================

  // ===========================================================================
  // Line window detector
  // ===========================================================================

  // State of the two B2 detectors under one block phase
  class ms_window;
    int unsigned count  [2];
    int unsigned sum    [2];
    bit          defect [2];

    // B2 block length, SET and CLR (correlator specification, section 6.1).
    // The block is never shorter than one frame. SET and CLR are kept at 32
    // and 16 or more, which is what the published 48- and 192-slot columns
    // show where the settled sum falls just below 64.
    static function void b2_rule(int unsigned sts_num, int unsigned x, output int unsigned blocks,
                                 output int unsigned set, output int unsigned clr);
      int unsigned exponent = (x < 3) ? 3 : (x > 9) ? 9 : x;
      real         ratio = 10.0 ** (-real'(exponent));
      real         per_frame = 8.0 * real'(sts_num) * (1.0 - (1.0 - 2.0 * ratio) ** 801.0) / 2.0;
      real         settled;
      blocks  = $rtoi(8.0 / per_frame + 0.5);
      if (blocks < 1) blocks = 1;
      settled = 8.0 * real'(blocks) * per_frame;
      set     = $rtoi(settled / 2.0);
      clr     = $rtoi(settled / 4.0);
      if (set < 32) set = 32;
      if (clr < 16) clr = 16;
    endfunction

    // One block end of one detector
    function void close(int unsigned detector, int unsigned set, int unsigned clr);
      sum[detector]   = sum[detector] - sum[detector] / 8 + count[detector];
      count[detector] = 0;
      if (sum[detector] >= set) defect[detector] = 1;
      else if (sum[detector] < clr) defect[detector] = 0;
    endfunction

    function void add(int unsigned violations);
      foreach (count[d]) count[d] = (count[d] + violations > 1023) ? 1023 : count[d] + violations;
    endfunction
  endclass

  // ===========================================================================
  // Line dEXC and dDEG
  // ===========================================================================

  // Every bit of every B2 byte is inverted over a run of frames, so each of
  // them carries 8 * STS_NUM violations. In SONET dEXC and dDEG come from the
  // window detectors with the exponents of BER_MS, SF follows dEXC and SD
  // follows dDEG. In SDH there is no dEXC, SD follows the dDEG of short
  // one-second counts and SF stays clear. MS_STATUS bits 17:14, line_sf,
  // line_sd and the last MS values on the protection port are compared in
  // every frame. The design's block timer starts at reset, a tick or two
  // from the model's own count, so the model runs every phase from -2 to +2
  // ticks and keeps those that have agreed in every frame.
  class test_ms_exc extends fzo_tb_test;
    localparam int unsigned DCPM_MS_STATUS = 'h005;
    localparam int unsigned DCPM_BER_MS = 'h008;
    localparam int unsigned DCPM_DEG_MS = 'h00A;
    localparam int unsigned PHASES = 5;
    localparam int unsigned EXC = 0;
    localparam int unsigned DEG = 1;

    // published rules as B / SET / CLR for x = 3 to 9
    localparam int unsigned RULE_48[7][3] = '{
        '{1, 613, 306},
        '{1, 113, 56},
        '{3, 36, 18},
        '{26, 32, 16},
        '{260, 32, 16},
        '{2601, 32, 16},
        '{26009, 32, 16}
    };
    localparam int unsigned RULE_192[7][3] = '{
        '{1, 2454, 1227},
        '{1, 454, 227},
        '{1, 48, 24},
        '{7, 34, 17},
        '{65, 32, 16},
        '{650, 32, 16},
        '{6502, 32, 16}
    };

    bit          [7:0] ber_ms;
    bit                ber_written;
    int unsigned       error_first;
    int unsigned       error_last;
    int unsigned       first_check;
    int unsigned       blocks      [2];
    int unsigned       set         [2];
    int unsigned       clr         [2];

    // B2 bytes as built and as sent in the previous frame
    byte_t             b2_built    [];
    byte_t             b2_sent     [];
    bit                b2_forced;

    // model B2 violations of every frame, taken before the next frame's
    // check word
    int unsigned       violations  [int unsigned];
    int unsigned       ticks_done;
    longint            pulses      [$];
    ms_window          window      [PHASES];
    bit                alive       [PHASES];
    string             first_miss  [PHASES];

    // SDH one-second dDEG
    int unsigned       sec_frames;
    int unsigned       degthr;
    int unsigned       degm;
    int unsigned       seconds_done;
    int unsigned       run_len;
    bit                run_bad;
    bit                sec_deg;

    // last MS values sent on the protection port
    bit                prot_sf;
    bit                prot_sd;
    int unsigned       prot_events;

    bit          [3:0] last_status;
    bit          [3:0] seen_set;
    bit          [3:0] seen_clear;
    int unsigned       compared;

    function new(fzo_tb_env env);
      int unsigned value;
      super.new(env, "ms_exc");
      ber_ms      = 8'h63;
      error_first = 6;
      error_last  = 21;
      first_check = 4;
      sec_frames  = 4;
      degthr      = 1;
      degm        = 2;
      frames      = 48;
      chk_soh     = 1;
      chk_counts  = 1;
      if ($value$plusargs("ber_ms=%h", value)) begin
        ber_ms      = 8'(value);
        ber_written = 1;
      end
      void'($value$plusargs("frames=%d", frames));
      void'($value$plusargs("error_first=%d", error_first));
      void'($value$plusargs("error_last=%d", error_last));
      b2_built = new[env.sts_num];
      b2_sent  = new[env.sts_num];
      foreach (window[c]) window[c] = new();
      alive = '{default: 1};
    endfunction

    // ---- rules -------------------------------------------------------------

    // The calculation against the published columns, then the rules of
    // this build
    function void take_rules();
      for (int unsigned x = 3; x <= 9; x++) begin
        int unsigned b, s, c;
        ms_window::b2_rule(48, x, b, s, c);
        if ({b, s, c} != {RULE_48[x-3][0], RULE_48[x-3][1], RULE_48[x-3][2]})
          env.fail($sformatf("B2 rule at 48 slots, x = %0d, gives %0d / %0d / %0d, published %0d / %0d / %0d",
                             x, b, s, c, RULE_48[x-3][0], RULE_48[x-3][1], RULE_48[x-3][2]));
        ms_window::b2_rule(192, x, b, s, c);
        if ({b, s, c} != {RULE_192[x-3][0], RULE_192[x-3][1], RULE_192[x-3][2]})
          env.fail($sformatf("B2 rule at 192 slots, x = %0d, gives %0d / %0d / %0d, published %0d / %0d / %0d",
                             x, b, s, c, RULE_192[x-3][0], RULE_192[x-3][1], RULE_192[x-3][2]));
      end
      ms_window::b2_rule(env.sts_num, ber_ms[3:0], blocks[EXC], set[EXC], clr[EXC]);
      ms_window::b2_rule(env.sts_num, ber_ms[7:4], blocks[DEG], set[DEG], clr[DEG]);
      $display("FIGURE top_ms_exc_dexc_rule x %0d B %0d SET %0d CLR %0d", ber_ms[3:0], blocks[EXC],
               set[EXC], clr[EXC]);
      $display("FIGURE top_ms_exc_ddeg_rule x %0d B %0d SET %0d CLR %0d", ber_ms[7:4], blocks[DEG],
               set[DEG], clr[DEG]);
    endfunction

    // ---- stimulus ----------------------------------------------------------

    // The source computes B2 before forced bytes land, so the parity of a
    // frame sent with forced B2 bytes is corrected by what the force changed.
    // Each forced byte is then the complement of the parity of the previous
    // frame as sent.
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      bit on = number >= error_first && number <= error_last;
      src.force_byte.delete();
      src.force_frames = 0;
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        byte_t parity = src.b2_prev[s];
        if (b2_forced) parity ^= b2_built[s] ^ b2_sent[s];
        b2_built[s] = src.b2_prev[s];
        b2_sent[s]  = on ? ~parity : src.b2_prev[s];
        if (on) src.force_byte[src.idx(4, 0, s)] = b2_sent[s];
      end
      b2_forced = on;
      if (on) src.force_frames = 1;
    endfunction

    task configure();
      if (ber_written) env.apb.write(U_DCPM, DCPM_BER_MS, {24'b0, ber_ms});
      if (sdh) env.apb.write(U_DCPM, DCPM_DEG_MS, {12'b0, 4'(degm), 16'(degthr)});
    endtask

    // ---- model -------------------------------------------------------------

    // The B2 count of frame f, read just before the check word of frame
    // f + 1, so that the polling reads cannot let the next frame in
    task automatic take_violations();
      int unsigned total = 0;
      for (int unsigned f = 1;; f++) begin
        while (!env.start_of.exists(f)) @(negedge env.vif.clk);
        env.wait_until(env.start_of[f] + env.check_offset - 1);
        env.advance(env.vif.cycle);
        violations[f-1] = env.soh.b2_viol - total;
        total           = env.soh.b2_viol;
      end
    endtask

    task automatic watch_pulses();
      forever begin
        @(negedge env.vif.clk);
        if (env.vif.sys_fp === 1'b1) pulses.push_back(env.vif.cycle);
      end
    endtask

    task automatic watch_prot();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.prot_valid === 1'b1 && env.vif.prot_layer == fzo_pkg::LAYER_MS) begin
          prot_sf = env.vif.prot_sf;
          prot_sd = env.vif.prot_sd;
          prot_events++;
        end
      end
    endtask

    // The records of a frame leave late in it, after the mid-frame pulse, so
    // the block that ends at the pulse of frame f holds the B2 count of
    // frame f - 1. Every pulse from frame 1 on must fall inside the middle
    // half of its frame, or that count would be taken for the wrong block.
    function void close_blocks(int unsigned number);
      int unsigned count = violations.exists(number - 1) ? violations[number-1] : 0;
      int unsigned fresh = env.ticks - ticks_done;
      longint      start = env.start_of[number];
      if (number >= 1) begin
        if (fresh != 1 || pulses.size() != 1)
          env.fail($sformatf("frame %0d: %0d ticks and %0d frame pulses, the model needs one", number,
                             fresh, pulses.size()));
        if (pulses[0] < start + env.frame_cycles / 4 || pulses[0] > start + env.frame_cycles * 3 / 4)
          env.fail($sformatf("frame %0d: frame pulse at cycle %0d, frame start %0d", number,
                             pulses[0], start));
      end
      pulses.delete();
      while (ticks_done < env.ticks) begin
        ticks_done++;
        for (int unsigned c = 0; c < PHASES; c++) begin
          int n = int'(ticks_done) + int'(c) - int'(PHASES / 2);
          if (ticks_done == env.ticks) window[c].add(count);
          if (n <= 0) continue;
          for (int unsigned d = 0; d < 2; d++)
          if (n % blocks[d] == 0) window[c].close(d, set[d], clr[d]);
        end
      end
    endfunction

    function void close_seconds();
      while (seconds_done < env.seconds) begin
        bit bad = env.sec_done.exists(-2) && env.sec_done[-2] >= degthr;
        seconds_done++;
        if (run_len > 0 && run_bad == bad) run_len++;
        else begin
          run_len = 1;
          run_bad = bad;
        end
        if (run_len >= degm) sec_deg = bad;
      end
    endfunction

    // MS_STATUS bits 17:14 under one phase: dDEG, dEXC, SD, SF
    function bit [3:0] expected(int unsigned phase);
      bit line_fail = env.frm.los || env.frm.lof || env.soh.ais_l;
      if (sdh) return {sec_deg, 1'b0, sec_deg, line_fail};
      return {window[phase].defect[DEG], window[phase].defect[EXC], window[phase].defect[DEG],
              line_fail || window[phase].defect[EXC]};
    endfunction

    // ---- checks ------------------------------------------------------------

    function void miss(int unsigned phase, string msg);
      if (first_miss[phase] == "") first_miss[phase] = msg;
      alive[phase] = 0;
    endfunction

    task check_status(int unsigned number);
      bit [31:0] status;
      bit        sf_pin;
      bit        sd_pin;
      bit        any_alive = 0;
      env.apb.read(U_DCPM, DCPM_MS_STATUS, status);
      sf_pin = env.vif.line_sf;
      sd_pin = env.vif.line_sd;
      compared++;

      for (int unsigned c = 0; c < PHASES; c++) begin
        bit    [3:0] want = expected(c);
        string       where = $sformatf("frame %0d, phase %0d", number, int'(c) - int'(PHASES / 2));
        if (!alive[c]) continue;
        if (status[17:14] != want)
          miss(c, $sformatf("%s: MS_STATUS %08h, model dDEG %0d dEXC %0d SD %0d SF %0d, sum %0d", where,
                            status, want[3], want[2], want[1], want[0], window[c].sum[EXC]));
        if (sf_pin != want[0] || sd_pin != want[1])
          miss(c, $sformatf("%s: line_sf %0d line_sd %0d, model SF %0d SD %0d", where, sf_pin, sd_pin,
                            want[0], want[1]));
        if (prot_sf != want[0] || prot_sd != want[1])
          miss(c, $sformatf("%s: protection port last sent SF %0d SD %0d, model SF %0d SD %0d", where,
                            prot_sf, prot_sd, want[0], want[1]));
        any_alive |= alive[c];
      end

      if (status[17:14] != last_status || number == first_check)
        $display("frame %0d: B2 violations %0d, MS_STATUS %08h, line_sf %0d line_sd %0d, model %04b sum %0d",
                 number, violations.exists(number - 1) ? violations[number-1] : 0, status, sf_pin, sd_pin,
                 expected(PHASES / 2), window[PHASES/2].sum[EXC]);
      last_status = status[17:14];

      if (!any_alive && deferred == "") begin
        string msg = first_miss[PHASES/2];
        for (int unsigned c = 0; c < PHASES; c++) if (msg == "") msg = first_miss[c];
        defer(msg);
      end
    endtask

    task per_frame(int unsigned number);
      bit [3:0] prior = expected(PHASES / 2);
      bit [3:0] now;
      env.advance(env.vif.cycle);
      close_blocks(number);
      close_seconds();
      now = expected(PHASES / 2);
      seen_set   |= now & ~prior;
      seen_clear |= prior & ~now;
      if (number >= first_check) check_status(number);
    endtask

    // ---- run ---------------------------------------------------------------

    task run();
      bit [3:0] need;
      take_rules();
      bring_up();
      fork
        take_violations();
        watch_pulses();
        watch_prot();
      join_none
      if (sdh) begin
        poll_frames(0, 3);
        env.apb.write(U_GLOB, G_SEC_LEN, 32'(sec_frames));
        env.sec_start = env.vif.cycle;
        env.sec_len   = sec_frames;
        poll_frames(4, frames);
      end else begin
        poll_frames(0, frames);
      end

      // the model declares and clears what the run is for
      need = sdh ? 4'b1010 : 4'b0101;
      if ((seen_set & need) != need || (seen_clear & need) != need)
        defer($sformatf("model set %04b and cleared %04b of dDEG, dEXC, SD, SF, the run needs %04b",
                        seen_set, seen_clear, need));
      for (int unsigned c = 0; c < PHASES; c++)
      if (alive[c]) $display("FIGURE top_ms_exc_block_phase %0d", int'(c) - int'(PHASES / 2));
      $display("FIGURE top_ms_exc_b2_violations %0d", env.soh.b2_viol);
      $display("FIGURE top_ms_exc_status_words_compared %0d", compared);
      $display("FIGURE top_ms_exc_prot_events %0d", prot_events);
      $display("FIGURE top_ms_exc_set_clear %04b %04b", seen_set, seen_clear);
      end_deferred();
    endtask
  endclass
