// =============================================================================
// fzo_tb_test_tu3_mix.svh : TU-3 AIS inside a mixed AU-4
// =============================================================================

  // ===========================================================================
  // Drop-bus probe of one AU-4
  // ===========================================================================

  // Sorts the AU-4 bytes that the sink compares by TUG-3. In the 12-slot
  // build a drop word carries at most one byte of an AU-4, so the byte handed
  // to the sink is the one its count and position describe when the next
  // word arrives.
  class tu3_mix_probe extends fzo_tb_drop_fault;
    fzo_tb_drop_sink sink;
    fzo_tb_drop_head head;
    bit              on;
    bit              held;
    byte_t           held_value;
    int unsigned     held_member;
    int unsigned     held_checked;
    // per TUG-3: bytes compared, bytes wrong (TUG-3 0 not all ones, TUG-3 1
    // and 2 not the byte sent) and payload bytes of its slot under AIS-P
    int unsigned     compared     [3];
    int unsigned     wrong        [3];
    int unsigned     ais_p_bytes  [3];
    string           problem;

    function new(fzo_tb_drop_sink sink, int unsigned head);
      this.sink = sink;
      this.head = sink.head[head];
    endfunction

    function void apply(bit fs, ref bit [31:0] data, ref bit [3:0] spe, ref bit [3:0] j1,
                        ref bit [3:0] v1);
      longint      word;
      int unsigned col;
      int unsigned wi;
      if (held) settle();
      held = 0;
      if (!fs && !sink.framed) return;
      word = fs ? 0 : sink.word;
      col  = (word / sink.words_per_col) % COLS;
      wi   = word % sink.words_per_col;
      for (int b = 0; b < 4; b++) begin
        foreach (head.path.slot[m]) begin
          if (head.path.slot[m] != 4 * wi + b) continue;
          if (on && head.ais && col >= TOH_COLS) ais_p_bytes[m]++;
          held         = 1;
          held_value   = data[31-8*b-:8];
          held_member  = m;
          held_checked = head.bytes_checked;
        end
      end
    endfunction

    // The byte held, if the sink compared it
    function void settle();
      fzo_tb_path  p = head.path;
      longint      at = head.pos - 1;
      longint      offset = at - head.spe_base;
      int unsigned i;
      int unsigned m;
      if (!on || head.bytes_checked != held_checked + 1) return;
      i = offset % (3 * SPE_COLS);
      m = i % 3;
      if (m != held_member && problem == "")
        problem = $sformatf(
            "probe: VC-4 byte %0d of member %0d seen on member %0d", offset, m, held_member
        );
      // VC-4 POH and fixed stuff
      if (i < 3) return;

      // TUG-3 column 0 of the TU-3 is left to the TU-3 pointer word check
      if (m == 0) begin
        if (i / 3 == 1) return;
        compared[0]++;
        if (held_value != 8'hFF) wrong[0]++;
        return;
      end
      if (at < p.sent_base || at >= p.sent_base + p.sent.size()) begin
        if (problem == "") problem = $sformatf("probe: byte %0d outside the source window", at);
        return;
      end
      compared[m]++;
      if (held_value != p.sent[at-p.sent_base]) wrong[m]++;
    endfunction
  endclass

  // ===========================================================================
  // TU-3 AIS in an AU-4 of TU-3s and TUG-2s
  // ===========================================================================

  // One AU-4 on slots 3, 7 and 11 carries a TU-3 in TUG-3 0, seven TUG-2s of
  // VT1.5 in TUG-3 1 and a TU-3 in TUG-3 2, every pointer steady. Case plm
  // sends the VC-3 of TUG-3 0 with C2 13h against an expected 05h, case ais
  // sends its TU-3 as all ones from line frame 8. From first_check on, the
  // TU-3 of TUG-3 0 must be in TU-3 AIS on the drop bus, the AU-4 must keep
  // its pointer and every byte of TUG-3 1 and 2 must equal the byte sent.
  // The path status of both VC-3s, of the AU-4 and of the TU-3 tributaries
  // is compared with the models in every frame of that window.
  class test_tu3_mix extends test_lo_tu3_vc3;
    localparam int unsigned HEAD = 3;
    localparam int unsigned AIS_FRAME = 8;
    // frames a tributary holds its state before the window opens
    localparam int unsigned SETTLED = 8;

    string        mix_case;
    tu3_mix_probe probe;
    int           plm_at;
    int unsigned  ais_p_before;
    int unsigned  drop_before;
    int unsigned  words_checked[int unsigned];
    int unsigned  words_ais[int unsigned];
    int unsigned  path_checked;
    int unsigned  path_mismatches;
    int unsigned  latest_settle;

    function new(fzo_tb_env env);
      super.new(env);
      name        = "tu3_mix";
      mix_case    = "plm";
      first_check = 28;
      plm_at      = -1;
      void'($value$plusargs("mix_case=%s", mix_case));
    endfunction

    function fzo_tb_path au4();
      return env.src.path[HEAD];
    endfunction

    function void provision();
      int unsigned modes[3] = '{TUG3_TU3, TUG3_TUG2, TUG3_TU3};
      int unsigned types[3][VT_GROUPS] = '{'{default: 3}, '{default: 0}, '{default: 3}};
      fzo_tb_path p;
      p = env.src.add_path(HEAD, 3, $urandom_range(SPE_POS - 1, 0));
      p.set_au4(modes, types, $urandom_range(TU3_POS - 1, 0));
      p.lo_log_all = 1;
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (env.src.slot_head[s] == 'hFFFF) void'(env.src.add_path(s, 1, 40 + 13 * s));
      $display("FIGURE top_%s_au4_and_tu3_pointers %0d %0d %0d", name, p.ptr, tug(HEAD, 0).ptr,
               tug(HEAD, 2).ptr);

      lpi.sdh       = sdh;
      poh_model     = new(env.sts_num, null);
      poh_model.sdh = sdh;
      lpi.add(p);
      foreach (p.trib[k]) begin
        fzo_tb_trib       t = p.trib[k];
        fzo_tb_path_model m;
        if (t.kind != KIND_TU3) continue;
        tu3s.push_back(t.index);
        record_of[t.index] = t.index / TRIBS_PER_SLOT;
        m                  = new(record_of[t.index], 1, record_of[t.index]);
        m.exp_c2           = 8'h05;
        vc3[t.index]       = m;
        vc3_run[t.index]   = 0;
        t.vc3_poh[2]       = 8'h05;
      end
      if (mix_case == "plm") begin
        fzo_tb_trib a = tug(HEAD, 0);
        a.vc3_poh[2] = 8'h13;
      end
    endfunction

    task config_paths();
      fzo_tb_path p = au4();
      foreach (p.slot[k]) env.apb.write(U_LPI, LPI_SLOT + p.slot[k], p.member_slot_word(k));
      foreach (vc3[t]) write_path_cfg(vc3[t]);
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_trib a = tug(HEAD, 0);
      if (mix_case == "ais" && number == AIS_FRAME) a.ais = 1;
    endfunction

    task per_frame(int unsigned number);
      fzo_tb_path p = au4();

      // TU-3 bytes are taken before the pointer model consumes the log
      foreach (p.lo_log[i]) begin
        fzo_tb_lo_event e = p.lo_log[i];
        if (e.frame > int'(number)) break;
        if (e.key >= 0 && vc3.exists(e.index)) vc3_q[e.index].push_back(e);
      end
      lpi.frame(number);
      foreach (vc3[t])
        if (lpi.trib[t].state == P_NORM && !norm_since.exists(t)) norm_since[t] = number;
      foreach (vc3_q[t])
        while (vc3_q[t].size() > 0 && (vc3_q[t][0].frame < int'(number) || row_of(
            vc3_q[t][0]
        ) <= CUT_ROW))
          vc3_byte(vc3_q[t].pop_front());
      if (plm_at < 0 && vc3[tug(HEAD, 0).index].plm) plm_at = number;

      if (number == first_check) open_window(number);
      if (number >= first_check) check_window(number);
    endtask

    // ---- window ------------------------------------------------------------

    // Every tributary must have held its state for SETTLED frames, so that no
    // start-up AIS remains on the drop bus.
    task open_window(int unsigned number);
      fzo_tb_path p = au4();
      foreach (p.trib[k]) begin
        int unsigned t = p.trib[k].index;
        ptr_state_e  want = (k < TRIBS_PER_SLOT && mix_case == "ais") ? P_AIS : P_NORM;
        int unsigned since = lpi.changed_at.exists(t) ? lpi.changed_at[t] : number;
        if (lpi.trib[t].state != want || since + SETTLED > number)
          defer($sformatf(
                "frame %0d: model tributary %0d in state %0d since frame %0d, plan wants %0d by frame %0d",
                number,
                t,
                lpi.trib[t].state,
                since,
                want,
                number - SETTLED
                ));
        if (since > latest_settle) latest_settle = since;
      end
      if (mix_case == "plm" && (plm_at < 0 || plm_at + SETTLED > number))
        defer($sformatf("frame %0d: model VC-3 of TUG-3 0 has PLM since frame %0d", number, plm_at
              ));
      if (mix_case != "plm" && plm_at >= 0) defer("model VC-3 of TUG-3 0 has PLM in case ais");

      // earlier TU-3 pointer words belong to the start-up
      env.sink.tu3_words.delete();
      ais_p_before = env.sink.head[HEAD].ais_frames;
      drop_before  = env.sink.frames;
      probe.on     = 1;
    endtask

    task check_window(int unsigned number);
      fzo_tb_path_model a = vc3[tug(HEAD, 0).index];
      fzo_tb_path_model c = vc3[tug(HEAD, 2).index];
      fzo_tb_path_model g = env.hpm.path[HEAD];

      // path monitor of both VC-3s
      if (mix_case == "plm") check_vc3(a, number);
      check_vc3(c, number);

      // correlator paths: VC-3 of TUG-3 0, VC-3 of TUG-3 2, AU-4
      if (mix_case == "plm") check_path(number, a.record, {3'b0, a.defects(), 2'b00}, '1, 1);
      else check_path(number, a.record, 14'b01, 14'b11, 1);
      check_path(number, c.record, {3'b0, c.defects(), 2'b00}, '1, poh_model.poh_action(c));
      env.advance(env.vif.cycle);
      check_path(number, env.sts_num + HEAD, {3'b0, g.defects(), 2'b00}, '1, env.hpm.action(g));

      // TU-3 pointer defects as tributary defects
      foreach (tu3s[i]) begin
        int unsigned        t = tu3s[i];
        bit          [31:0] value;
        bit          [ 1:0] model_value = {lpi.trib[t].state == P_LOP, lpi.trib[t].state == P_AIS};
        env.apb.read(U_DCPM, DCPM_TRIB_STATUS + t, value);
        path_checked++;
        if (value[1:0] != model_value) begin
          path_mismatches++;
          defer($sformatf(
                "frame %0d: TU-3 %0d TRIB_STATUS %08h, model LOP and AIS %02b",
                number,
                t,
                value,
                model_value
                ));
        end
      end

      // TU-3 pointer words on the drop bus
      while (env.sink.tu3_words.size() > 0 && env.sink.tu3_words[0].cycle <= env.vif.cycle) begin
        fzo_tb_lo_word w = env.sink.tu3_words.pop_front();
        bit            want = (w.trib == tug(HEAD, 0).index);
        words_checked[w.trib] = words_checked.exists(w.trib) ? words_checked[w.trib] + 1 : 1;
        if (w.ais) words_ais[w.trib] = words_ais.exists(w.trib) ? words_ais[w.trib] + 1 : 1;
        if (w.ais != want)
          defer($sformatf(
                "frame %0d: TU-3 %0d pointer word AIS %0d at cycle %0d, expected %0d",
                number,
                w.trib,
                w.ais,
                w.cycle,
                want
                ));
      end
    endtask

    // Defect bits 13:0 under a mask, the AIS-P action in bit 18 and present
    // in bit 19 of a correlator PATH_STATUS
    task check_path(int unsigned number, int unsigned record, bit [13:0] defects, bit [13:0] mask,
                    bit action);
      bit [31:0] value;
      env.apb.read(U_DCPM, DCPM_PATH_STATUS + record, value);
      path_checked++;
      if ((value[13:0] & mask) == (defects & mask) && value[18] == action && value[19]) return;
      path_mismatches++;
      defer($sformatf(
            "frame %0d: correlator PATH_STATUS %0d %08h, model defects %04h (mask %04h) action %0d",
            number,
            record,
            value,
            defects,
            mask,
            action
            ));
    endtask

    // ---- run ---------------------------------------------------------------

    task run();
      if (mix_case != "plm" && mix_case != "ais")
        env.fail($sformatf("unknown +mix_case=%s", mix_case));
      start(1, 0);
      probe             = new(env.sink, HEAD);
      env.drop_fault    = probe;
      env.sink.keep_tu3 = 1;
      env.ais_check     = 1;
      hpi_slots         = '{HEAD};
      hpm_heads         = '{HEAD};
      poll_frames(0, frames);
      report_mix();
      end_deferred();
    endtask

    function void report_mix();
      int unsigned a = tug(HEAD, 0).index;
      int unsigned c = tug(HEAD, 2).index;
      int unsigned ais_p = env.sink.head[HEAD].ais_frames - ais_p_before;
      int unsigned drop = env.sink.frames - drop_before;
      int unsigned words_a = words_checked.exists(a) ? words_checked[a] : 0;
      int unsigned words_c = words_checked.exists(c) ? words_checked[c] : 0;
      int unsigned ais_a = words_ais.exists(a) ? words_ais[a] : 0;
      int unsigned ais_c = words_ais.exists(c) ? words_ais[c] : 0;
      $display("FIGURE top_%s_%s_window_frames %0d %0d", name, mix_case, first_check, frames);
      $display("FIGURE top_%s_%s_latest_tributary_change %0d", name, mix_case, latest_settle);
      $display("FIGURE top_%s_%s_au4_ais_p_drop_frames %0d %0d", name, mix_case, ais_p, drop);
      $display("FIGURE top_%s_%s_tug3_bytes_compared %0d %0d %0d", name, mix_case,
               probe.compared[0], probe.compared[1], probe.compared[2]);
      $display("FIGURE top_%s_%s_tug3_bytes_wrong %0d %0d %0d", name, mix_case, probe.wrong[0],
               probe.wrong[1], probe.wrong[2]);
      $display("FIGURE top_%s_%s_slot_bytes_in_ais_p %0d %0d %0d", name, mix_case,
               probe.ais_p_bytes[0], probe.ais_p_bytes[1], probe.ais_p_bytes[2]);
      $display("FIGURE top_%s_%s_tu3_words_ais %0d/%0d %0d/%0d", name, mix_case, ais_a, words_a,
               ais_c, words_c);
      $display("FIGURE top_%s_%s_status_words_compared_wrong %0d %0d", name, mix_case,
               path_checked + status_compared, path_mismatches + status_mismatches);

      if (probe.problem != "") defer(probe.problem);
      if (ais_p != 0)
        defer($sformatf(
              "AU-4 %0d: all-ones H1 and H2 in %0d of %0d drop frames from frame %0d",
              HEAD,
              ais_p,
              drop,
              first_check
              ));
      if (probe.compared[1] == 0 || probe.compared[2] == 0 || probe.wrong[1] + probe.wrong[2] != 0)
        defer($sformatf(
              "TUG-3 1 and 2: %0d and %0d of %0d and %0d bytes differ from the bytes sent, %0d and %0d payload bytes of their slots in AIS-P",
              probe.wrong[1],
              probe.wrong[2],
              probe.compared[1],
              probe.compared[2],
              probe.ais_p_bytes[1],
              probe.ais_p_bytes[2]
              ));
      if (probe.compared[0] == 0 || probe.wrong[0] != 0)
        defer($sformatf(
              "TUG-3 0: %0d of %0d TU-3 bytes not all ones", probe.wrong[0], probe.compared[0]));
      if (words_a == 0 || ais_a != words_a || words_c == 0 || ais_c != 0)
        defer($sformatf(
              "TU-3 pointer words in AIS: %0d of %0d of TUG-3 0, %0d of %0d of TUG-3 2",
              ais_a,
              words_a,
              ais_c,
              words_c
              ));
      if (env.sink.head[HEAD].late_ndf != 0)
        defer("the AU-4 sent NDF on the drop bus with no new pointer upstream");
      if (env.ais_checked == 0) defer("no drop pointer compared with the model");
    endfunction
  endclass
