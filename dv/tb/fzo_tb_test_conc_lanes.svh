// =============================================================================
// fzo_tb_test_conc_lanes.svh : concatenated paths across lanes at 24 slots
// =============================================================================

  // ===========================================================================
  // STS-12c over two lanes
  // ===========================================================================

  // B3 bytes of one concatenated path against the VC before, whole and lane
  // by lane, to show which bytes a wrong B3 left out
  class conc_lane_b3;
    int unsigned whole [$];
    int unsigned lane  [4] [$];
    byte_t       sums  [4];
    bit          known;

    // One SPE in transmit order, member m in slot slots[m]
    function void add(const ref byte_t spe[], input int unsigned slots[$]);
      int unsigned n = slots.size();
      byte_t       b3 = spe[SPE_COLS*n];
      if (known) begin
        whole.push_back(popcount8(b3 ^ sums[0] ^ sums[1] ^ sums[2] ^ sums[3]));
        for (int l = 0; l < 4; l++) lane[l].push_back(popcount8(b3 ^ sums[l]));
      end
      sums = '{default: 8'h00};
      foreach (spe[i]) sums[slots[i%n]%4] ^= spe[i];
      known = 1;
    endfunction
  endclass

  // In the 24-slot build an STS-12c takes every slot of one parity, so it
  // always lies in two lanes (its head's lane and the lane two above). The
  // STS-3cs of the other parity, each in one lane, are the controls, with
  // STS-1s in the slots left over. The head of the STS-12c is slot 0 in
  // SONET mode and slot 1 in SDH mode. The transmit side carries the same
  // structure with every path terminated, so the REI-P of each received path
  // returns in the G1 of its own transmitted path.
  //
  // From frame ERROR_FIRST on, every other VC of every path arrives with a
  // set number of B3 bits wrong, (i + h) mod 8 + 1 in errored VC i of head h.
  // Each such VC must give exactly that many violations in the model, one
  // non-zero REI-P field of that value at the far end, and its share of the
  // one-second NE count (violations in SONET, blocks in SDH). The STS-12c
  // and one STS-3c justify once each meanwhile.
  //
  // Reduced runs take +span_head (0 or 1), +controls=0 (STS-1s in place of
  // the STS-3cs), +errored_vcs and +drop=0 (no drop-bus checks, which then
  // fails the test at its end).
  class test_conc_lanes extends fzo_tb_tx_test;
    localparam int unsigned ERROR_FIRST = 12;
    localparam int unsigned SEC_FRAME = 4;
    localparam int unsigned STATUS_FIRST = 8;
    localparam int unsigned STATUS_PER_FRAME = 8;
    localparam int unsigned HPI_PER_FRAME = 4;
    localparam bit [31:0] PRESENT = 32'h0008_0000;
    localparam int unsigned DCPM_BER_HP = 'h009;

    int unsigned span_head;
    int unsigned errored_vcs;
    bit          drop;
    bit          controls;
    int unsigned heads                   [$];
    int unsigned records                 [$];
    int unsigned absent                  [$];
    byte_t       label[int unsigned];

    // plan and results of the errored VCs, by head
    int unsigned plan_rei[int unsigned]      [$];
    int unsigned model_rei[int unsigned]     [$];
    int unsigned sent_rei[int unsigned]      [$];
    int unsigned last_viol[int unsigned];

    // every REI-P field of the STS-12c, and its B3 bytes against the lanes
    // of the VC before, received and transmitted
    int unsigned span_rei                [$];
    conc_lane_b3 span_rx;
    conc_lane_b3 span_tx;
    longint      span_last;

    // one-second counts by record
    int unsigned seconds_seen;
    int unsigned seconds_checked;
    int unsigned ne_design[int unsigned];
    int unsigned ne_model[int unsigned];
    int unsigned status_next;
    int unsigned status_compared;

    function new(fzo_tb_env env);
      super.new(env, "conc_lanes");
      span_head   = sdh;
      errored_vcs = 6;
      drop        = 1;
      controls    = 1;
      span_rx     = new();
      span_tx     = new();
      span_last   = -1;
      void'($value$plusargs("drop=%d", drop));
      void'($value$plusargs("controls=%d", controls));
      void'($value$plusargs("span_head=%d", span_head));
      void'($value$plusargs("errored_vcs=%d", errored_vcs));
      frames = 30;
      void'($value$plusargs("frames=%d", frames));
    endfunction

    // ---- structure ---------------------------------------------------------------

    // The same layout on the receive line and on the add bus, pointers apart
    function void layout(int unsigned base, output int unsigned head[$],
                         output int unsigned size[$], output int unsigned ptr[$],
                         output byte_t c2[$]);
      int unsigned other = 1 - span_head;
      head = '{span_head};
      size = '{12};
      ptr  = '{base + 120};
      c2   = '{8'h13};
      if (controls) begin
        head = '{span_head, other, other + 2};
        size = '{12, 3, 3};
        ptr  = '{base + 120, base + 60, base + 200};
        c2   = '{8'h13, 8'h12, 8'h16};
      end
      for (int unsigned s = other; s < env.sts_num; s += 2) begin
        if (controls && (s % 8 == other || s % 8 == other + 2)) continue;
        head.push_back(s);
        size.push_back(1);
        ptr.push_back(base + 20 + 10 * s);
        c2.push_back(8'h02);
      end
    endfunction

    // Receive pointers keep every G1 in rows 6 to 8, after the mid-frame
    // tick, so each VC's B3 result falls into the second of the model.
    function void provision();
      int unsigned size[$];
      int unsigned ptr [$];
      byte_t       c2  [$];
      layout(0, heads, size, ptr, c2);
      records.delete();
      label.delete();
      foreach (heads[i]) begin
        fzo_tb_path p = env.src.add_path(heads[i], size[i], ptr[i]);
        p.c2 = c2[i];
        if (heads[i] == span_head) p.keep_bytes = 1;
        records.push_back((size[i] == 1) ? heads[i] : env.sts_num + heads[i]);
        label[heads[i]] = c2[i];
      end
      absent.delete();
      for (int unsigned r = 0; r < env.sts_num * 4 / 3; r++)
      if (!carries_path(r)) absent.push_back(r);
    endfunction

    function bit carries_path(int unsigned record);
      foreach (records[i]) if (records[i] == record) return 1;
      return 0;
    endfunction

    function void add_provision();
      int unsigned head[$];
      int unsigned size[$];
      int unsigned ptr [$];
      byte_t       c2  [$];
      layout(300, head, size, ptr, c2);
      foreach (head[i]) void'(add.add_path(head[i], size[i], ptr[i]));
    endfunction

    // The path dEXC and dDEG windows are set to 10^-9, whose blocks outlast
    // the run, so the B3 errors of the plan never raise SF or SD.
    task config_paths();
      env.apb.write(U_DCPM, DCPM_BER_HP, 32'h99);
      foreach (env.hpm.path[h]) begin
        env.hpm.path[h].exp_c2 = label[h];
        write_path_cfg(env.hpm.path[h]);
      end
    endtask

    // ---- errors and justifications -----------------------------------------------

    function int unsigned wrong_count(int unsigned vc, int unsigned h);
      return (vc + h) % 8 + 1;
    endfunction

    // The B3 of the SPE made in this frame checks the previous one
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      int unsigned other = 1 - span_head;
      if (number == 15) src.path[span_head].just_next = JUST_INC;
      if (number == 19) src.path[span_head].just_next = JUST_DEC;
      if (number == 17 && controls) src.path[other].just_next = JUST_INC;
      if (number < ERROR_FIRST || (number - ERROR_FIRST) % 2 != 0) return;
      if ((number - ERROR_FIRST) / 2 >= errored_vcs) return;
      foreach (src.path[h]) begin
        int unsigned count = wrong_count((number - ERROR_FIRST) / 2, h);
        src.path[h].bip_prev ^= wrong_bits(count, h);
      end
    endfunction

    // Every non-zero REI-P field that the far end receives, and every G1 and
    // SPE of the STS-12c
    task automatic watch_g1();
      int unsigned last[int unsigned];
      foreach (far_end.path[h]) last[h] = far_end.path[h].spe_count;
      forever begin
        @(negedge env.vif.clk);
        foreach (far_end.path[h]) begin
          fzo_tb_far_path p = far_end.path[h];
          if (p.spe_count == last[h]) continue;
          last[h] = p.spe_count;
          if (h == span_head) begin
            span_rei.push_back(p.g1_last[7:4]);
            span_tx.add(p.prev_spe, p.slot);
          end
          if (p.g1_last[7:4] != 0) sent_rei[h].push_back(p.g1_last[7:4]);
        end
      end
    endtask

    // Each complete SPE of the STS-12c as the source sent it
    function void span_vcs();
      fzo_tb_path  p = env.src.path[span_head];
      int unsigned n = p.size;
      for (int i = 0; i + 1 < p.spe_start.size(); i++) begin
        longint start = p.spe_start[i];
        byte_t  spe                    [];
        if (start <= span_last || start < p.sent_base) continue;
        if (p.spe_start[i+1] - p.sent_base > p.sent.size()) continue;
        spe = new[SPE_POS * n];
        foreach (spe[k]) spe[k] = p.sent[start+k-p.sent_base];
        span_rx.add(spe, p.slot);
        span_last = start;
      end
    endfunction

    // ---- per frame -----------------------------------------------------------------

    task per_frame(int unsigned number);
      bit [31:0] value;
      env.advance(env.vif.cycle);
      span_vcs();

      // violations of every VC in the model
      foreach (env.hpm.path[h]) begin
        int unsigned viol = env.hpm.path[h].b3_viol - last_viol[h];
        last_viol[h] = env.hpm.path[h].b3_viol;
        if (viol != 0) model_rei[h].push_back(viol);
      end

      // every slot of the line in turn
      hpi_slots.delete();
      for (int unsigned i = 0; i < HPI_PER_FRAME; i++)
        hpi_slots.push_back((HPI_PER_FRAME * (number + 1) + i) % env.sts_num);

      if (number == SEC_FRAME) begin
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
        seconds_seen  = env.seconds;
      end
      if (number > SEC_FRAME && env.seconds != seconds_seen) begin
        seconds_seen = env.seconds;
        check_second(number);
      end

      // correlator status of a share of the records, present or not
      if (number < STATUS_FIRST) return;
      for (int unsigned i = 0; i < STATUS_PER_FRAME; i++) begin
        int unsigned        record = status_next;
        bit          [31:0] want = carries_path(record) ? PRESENT : 32'h0;
        status_next = (status_next + 1) % (env.sts_num * 4 / 3);
        env.apb.read(U_DCPM, DCPM_PATH_STATUS + record, value);
        status_compared++;
        if (value != want)
          check_fail($sformatf(
                     "frame %0d: correlator PATH_STATUS of record %0d reads %08h, expected %08h",
                     number,
                     record,
                     value,
                     want
                     ));
      end
    endtask

    // NE of the second that has just ended, against the model, and FE 0.
    // The first second runs from reset, so its FE also counts the G1 bytes
    // read at the held offset while the pointers were acquired, and only its
    // NE is compared.
    task check_second(int unsigned number);
      bit [31:0] value;
      seconds_checked++;
      foreach (heads[i]) begin
        int unsigned record = records[i];
        int unsigned want = env.sec_done.exists(record) ? env.sec_done[record] : 0;
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * record, value);
        if (!ne_design.exists(record)) begin
          ne_design[record] = 0;
          ne_model[record]  = 0;
        end
        ne_design[record] += value[15:0];
        if (heads[i] == span_head)
          $display(
              "frame %0d, second %0d: STS-12c path %0d NE %0d FE %0d, model NE %0d",
              number,
              seconds_checked,
              record,
              value[15:0],
              value[31:16],
              want
          );
        ne_model[record] += want;
        if (value[15:0] != 16'(want) || (seconds_checked > 1 && value[31:16] != 0))
          check_fail($sformatf(
                     "frame %0d, second %0d: path %0d PATH_PM0 %08h, model NE %0d and FE 0",
                     number,
                     seconds_checked,
                     record,
                     value,
                     want
                     ));
      end
    endtask

    // ---- final checks --------------------------------------------------------------

    static function bit same(int unsigned a[$], int unsigned b[$]);
      if (a.size() != b.size()) return 0;
      foreach (a[i]) if (a[i] != b[i]) return 0;
      return 1;
    endfunction

    // Structure fields of every slot and path record, and the records that
    // carry no path
    task check_structure();
      bit [31:0] value;
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        int unsigned       h = env.src.slot_head[s];
        int unsigned       size = env.src.path[h].size;
        bit          [2:0] code = (size == 12) ? 3'd2 : (size == 3) ? 3'd1 : 3'd0;
        env.apb.read(U_HPI, HPI_SLOT + s, value);
        if (value[12:10] != ((s == h) ? 3'd1 : 3'd4) || value[15:13] != code ||
            value[16] != (s != h) || value[18])
          check_fail($sformatf(
                     "slot %0d of head %0d: HPI SLOT %08h, expected state %0d, structure %0d, no fail",
                     s,
                     h,
                     value,
                     (s == h) ? 1 : 4,
                     code
                     ));
      end
      env.apb.read(U_HPI, HPI_STATUS, value);
      if (value[1:0] != 0)
        check_fail($sformatf("HPI STATUS %08h shows a slot in LOP or AIS", value));
      foreach (heads[i]) begin
        int unsigned       size = env.src.path[heads[i]].size;
        bit          [2:0] code = (size == 12) ? 3'd2 : (size == 3) ? 3'd1 : 3'd0;
        env.apb.read(U_HPM, HPM_STATUS + records[i], value);
        if (value[15:13] != code)
          check_fail(
              $sformatf(
              "path %0d: HPM status %08h, structure field %0d expected", records[i], value, code));
      end
      foreach (absent[i]) begin
        env.apb.read(U_HPM, HPM_STATUS + absent[i], value);
        if (value != 0)
          check_fail($sformatf("record %0d carries no path, HPM status %08h", absent[i], value));
      end
    endtask

    task check_results();
      int unsigned errored = 0;
      foreach (heads[i]) begin
        int unsigned h = heads[i];
        int unsigned record = records[i];
        int unsigned want_viol = 0;
        int unsigned want_ne;
        string       plan_text;
        string       model_text;
        string       sent_text;
        if (!model_rei.exists(h)) model_rei[h] = {};
        if (!sent_rei.exists(h)) sent_rei[h] = {};
        plan_text  = show(plan_rei[h]);
        model_text = show(model_rei[h]);
        sent_text  = show(sent_rei[h]);
        if (!ne_model.exists(record)) begin
          ne_model[record]  = 0;
          ne_design[record] = 0;
        end
        foreach (plan_rei[h][k]) want_viol += plan_rei[h][k];
        want_ne = sdh ? plan_rei[h].size() : want_viol;
        errored += plan_rei[h].size();

        // the model must see exactly the errors the plan sent
        if (!same(model_rei[h], plan_rei[h]))
          check_fail(
              $sformatf(
              "path %0d: model B3 violations per VC %s, plan %s", record, model_text, plan_text));
        if (!same(sent_rei[h], plan_rei[h]))
          check_fail($sformatf(
                     "path %0d: non-zero REI-P sent %s, B3 bits wrong per errored VC %s",
                     record,
                     sent_text,
                     plan_text
                     ));
        if (ne_model[record] != want_ne)
          check_fail($sformatf(
                     "path %0d: compared seconds hold %0d model NE, the plan sent %0d, run longer",
                     record,
                     ne_model[record],
                     want_ne
                     ));
        $display("path %0d (head %0d, STS-%0d%s): REI-P %s, NE %0d, model %0d", record, h,
                 env.src.path[h].size, (env.src.path[h].size > 1) ? "c" : "", sent_text,
                 ne_design[record], ne_model[record]);
      end
      $display("STS-12c REI-P of every G1 sent:           %s", show(span_rei));
      $display("STS-12c received B3 violations, whole VC: %s", show(span_rx.whole));
      for (int l = 0; l < 4; l++)
        $display("STS-12c received B3 violations, lane %0d:  %s", l, show(span_rx.lane[l]));
      $display("STS-12c sent B3 violations, whole VC:     %s", show(span_tx.whole));
      for (int l = 0; l < 4; l++)
        $display("STS-12c sent B3 violations, lane %0d:      %s", l, show(span_tx.lane[l]));
      $display("FIGURE top_%s_errored_vcs %0d", name, errored);
      $display("FIGURE top_%s_seconds_checked %0d", name, seconds_checked);
      $display("FIGURE top_%s_status_words_compared %0d", name, status_compared);
      $display("FIGURE top_%s_drop_pointers_checked %0d", name, env.ais_checked);
      if (seconds_checked < 4) check_fail("fewer than four seconds compared");
      if (!drop) begin
        check_fail("drop bus not checked (+drop=0)");
        return;
      end
      if (env.ais_checked == 0) check_fail("no drop pointer compared with the model");
      foreach (env.sink.head[h])
        if (env.sink.head[h].bytes_checked == 0)
          check_fail($sformatf("no drop payload checked for head %0d", h));
    endtask

    task run();
      make_tx();
      add_provision();
      far_end.dcc_on = 1;
      start_tx();
      env.make_line(sdh, offset, ppm);
      provision();
      env.provision_models(drop);
      env.ais_check = drop;
      bring_up_keep();
      env.src.protect_ptr = 1;
      tx_conc();
      foreach (far_end.path[h]) tx_terminate(h, label[h], $sformatf("FZO LANES %0d", h));
      foreach (heads[i]) begin
        int unsigned h = heads[i];
        last_viol[h] = 0;
        plan_rei[h]  = {};
        for (int unsigned vc = 0; vc < errored_vcs; vc++) plan_rei[h].push_back(wrong_count(vc, h));
      end
      fork
        watch_g1();
      join_none
      hpm_heads = heads;
      poll_frames(0, frames);
      wait_far_frames(8);
      check_structure();
      check_results();
      check_clean("end");
      finish_tx();
    endtask
  endclass
