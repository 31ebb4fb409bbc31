// =============================================================================
// fzo_tb_test_lo.svh : low-order receive tests
// =============================================================================

  // ===========================================================================
  // Low-order layer
  // ===========================================================================

  // Frame of the line whose start is the last one at or before a cycle
  function automatic int unsigned frame_at(fzo_tb_env env, longint cycle);
    int unsigned number = 0;
    foreach (env.start_of[n]) if (env.start_of[n] <= cycle) number = n;
    return number;
  endfunction

  // One action of a tributary as the model's record gives it, due on the
  // drop bus from cycle due
  typedef struct {
    int unsigned frame;
    longint      due;
    bit          act;
    bit    [2:0] cause;
    bit    [2:0] poh;
    bit    [6:0] prov;
  } fzo_tb_trib_act_t;

  // Every STS-1 carries 28 VT1.5 and justifies once every four frames, and
  // every VT pointer moves. The sink follows each tributary by the VT pointers
  // it sees on the drop bus and counts its bytes against the source.
  class test_lo_fullline extends test_fullline;
    int unsigned vt_every;
    int unsigned vt_start;
    bit          latency;

    function new(fzo_tb_env env);
      super.new(env);
      name     = "lo_fullline";
      vt_every = 4;
      vt_start = 24;
      latency  = 0;
      void'($value$plusargs("vt_every=%d", vt_every));
      void'($value$plusargs("vt_start=%d", vt_start));
      void'($value$plusargs("latency=%d", latency));
    endfunction

    function void provision();
      int unsigned types[VT_GROUPS] = '{default: 0};
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        fzo_tb_path p = env.src.add_path(s, 1, 100 + 2 * s);
        p.set_vt(types, 20 + s % 8);
      end
    endfunction

    task config_paths();
      foreach (env.src.path[h]) env.apb.write(U_LPI, LPI_SLOT + h, env.src.path[h].slot_word());
    endtask

    // A tributary moves once in vt_every multiframes, odd members up and even
    // members down, each STS-1 and group at its own phase. The moves start
    // once the VT pointers are acquired, because a move during acquisition
    // restarts it and holds AIS-V for four more multiframes.
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      super.frame_plan(src, number);
      if (number < vt_start || number % 4 != 0) return;
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        foreach (p.trib[k]) begin
          if ((number / 4 + h + k / 4) % vt_every != 0) continue;
          p.trib[k].just_next = (k % 2) ? JUST_INC : JUST_DEC;
        end
      end
    endfunction

    // The receive latency can be measured on the first frames, before the
    // first justification of slot 0 in frame 8.
    task run();
      latency_fit fit = new();
      env.make_line(sdh, offset, 0);
      if (latency) env.src.probe_head = 0;
      provision();
      env.provision_models(1);
      bring_up_keep();
      env.sink.tally = 1;
      hpi_slots      = '{0};
      chk_frm        = 1;
      poll_frames(0, latency ? 6 : frames);
      if (latency) begin
        fit.sample(env);
        poll_frames(env.src.frame_count, env.src.frame_count + 1);
        fit.fit(env);
        poll_frames(env.src.frame_count + 1, frames);
      end
      report();
      report_lo();
    endtask

    function void report_lo();
      int unsigned bytes = 0;
      int unsigned v5 = 0;
      int unsigned adj = 0;
      int unsigned lost = 0;
      int unsigned duplicated = 0;
      int unsigned mismatched = 0;
      int unsigned v1 = 0;
      int unsigned v1_faults = 0;
      int unsigned tribs = 0;
      int unsigned silent = 0;
      int unsigned ais_entries = 0;
      int unsigned ais_again = 0;
      int unsigned ais_left = 0;
      int unsigned ais_exit_last = 0;
      int unsigned invalid = 0;
      foreach (env.sink.head[h]) begin
        fzo_tb_drop_lo lo = env.sink.head[h].lo;
        if (lo == null) continue;
        v1 += lo.v1_checked;
        v1_faults += lo.v1_faults;
        foreach (lo.trib[k]) begin
          fzo_tb_drop_trib t = lo.trib[k];
          tribs++;
          bytes += t.bytes_checked;
          v5 += t.v5_checked;
          adj += t.inc_seen + t.dec_seen;
          lost += t.lost;
          duplicated += t.duplicated;
          mismatched += t.mismatched;
          if (t.bytes_checked == 0) silent++;
          ais_entries += t.ais_entries;
          if (t.ais_entries > 1) ais_again++;
          if (t.ais) ais_left++;
          invalid += t.invalid_words;
          if (t.ais_exit_frame > ais_exit_last) ais_exit_last = t.ais_exit_frame;
        end
      end
      $display("FIGURE top_%s_tributaries %0d", name, tribs);
      $display("FIGURE top_%s_trib_bytes_checked %0d", name, bytes);
      $display("FIGURE top_%s_trib_v5_checked %0d", name, v5);
      $display("FIGURE top_%s_trib_adjustments %0d", name, adj);
      $display("FIGURE top_%s_v1_marks_checked %0d", name, v1);
      $display("FIGURE top_%s_v1_mark_faults %0d", name, v1_faults);
      $display("FIGURE top_%s_trib_bytes_lost %0d", name, lost);
      $display("FIGURE top_%s_trib_bytes_duplicated %0d", name, duplicated);
      $display("FIGURE top_%s_trib_bytes_mismatched %0d", name, mismatched);
      $display("FIGURE top_%s_trib_ais_entries %0d", name, ais_entries);
      $display("FIGURE top_%s_trib_ais_last_exit_frame %0d", name, ais_exit_last);
      if (silent != 0) env.fail($sformatf("%0d tributaries had no byte checked", silent));
      // AIS-V is expected once per tributary, while its pointer is acquired
      if (invalid != 0) env.fail($sformatf("%0d invalid VT pointer words on the drop bus", invalid));
      if (ais_again + ais_left != 0)
        env.fail($sformatf(
                 "%0d tributaries entered AIS-V again after acquisition, %0d ended in AIS-V",
                 ais_again,
                 ais_left
                 ));
      if (adj == 0) env.fail("no VT pointer adjustment reached the drop bus");
      if (lost + duplicated + mismatched + v1_faults != 0)
        env.fail($sformatf(
                 "tributaries: %0d bytes lost, %0d duplicated, %0d wrong, %0d V1 marks misplaced",
                 lost,
                 duplicated,
                 mismatched,
                 v1_faults
                 ));
    endfunction
  endclass

  // Faults on the tributary bytes and V1 marks of the drop bus, made between
  // the design and the sink. SPE bytes are counted from each J1 mark as the
  // sink counts them.
  class lo_drop_fault extends fzo_tb_drop_fault;
    fzo_tb_line_src src;
    int unsigned    sts_num;
    int unsigned    frames;
    bit             framed;
    longint         word;
    int             spe_byte      [int unsigned];

    // one-byte delay of the data bytes of one tributary: its start repeats
    // a byte and its end loses one
    int unsigned    delay_head;
    int unsigned    delay_key;
    int unsigned    delay_from;
    int unsigned    delay_to;
    byte_t          held;
    int unsigned    delayed;
    int unsigned    delay_differ;

    // one byte of one tributary written in place of the same row's byte
    // of the next member
    int unsigned    move_head;
    int unsigned    move_key;
    int unsigned    move_frame;
    int unsigned    move_row;
    int             move_state;
    byte_t          moved;
    bit             move_differs;

    // V1 marks: one moved to the next byte, one removed, one added on a V2
    int unsigned    mark_frame;
    int unsigned    shift_head;
    int unsigned    drop_head;
    int unsigned    add_head;
    bit             shift_pending;
    int unsigned    marks_shifted;
    int unsigned    marks_dropped;
    int unsigned    marks_added;

    function new(fzo_tb_line_src src, int unsigned sts_num);
      this.src     = src;
      this.sts_num = sts_num;
      move_state   = -1;
    endfunction

    function void apply(bit fs, ref bit [31:0] data, ref bit [3:0] spe, ref bit [3:0] j1,
                        ref bit [3:0] v1);
      int unsigned wi;
      if (fs) begin
        framed = 1;
        word   = 0;
        frames++;
      end
      if (!framed) return;
      wi = word % (sts_num / 4);
      word++;
      for (int b = 0; b < 4; b++) begin
        int unsigned slot = 4 * wi + b;
        int unsigned n, r, c;
        int          key;
        bit          v_byte;
        fzo_tb_path  p;
        byte_t       value = data[31-8*b-:8];
        if (!src.path.exists(slot) || !src.path[slot].lo_vt || src.path[slot].size != 1) continue;
        p = src.path[slot];
        if (j1[3-b]) spe_byte[slot] = 0;
        if (shift_pending && slot == shift_head && spe[3-b]) begin
          v1[3-b]       = 1;
          shift_pending = 0;
          marks_shifted++;
          spe_byte[slot]++;
          continue;
        end
        if (!spe[3-b] || !spe_byte.exists(slot) || spe_byte[slot] < 0) continue;
        n = spe_byte[slot];
        spe_byte[slot]++;
        if (spe_byte[slot] >= int'(SPE_POS)) spe_byte[slot] = -1;
        r      = n / SPE_COLS;
        c      = n % SPE_COLS;
        key    = p.col_trib[c];
        v_byte = (key >= 0 && r == 0 && p.col_v[c] == 0);

        // V1 marks
        if (frames >= mark_frame && v1[3-b]) begin
          // the last V1 of the row, so the mark moves onto fixed stuff
          if (slot == shift_head && c == 28 && marks_shifted == 0 && !shift_pending) begin
            v1[3-b]       = 0;
            shift_pending = 1;
          end else if (slot == drop_head && marks_dropped == 0) begin
            v1[3-b] = 0;
            marks_dropped++;
          end
        end
        if (frames >= mark_frame + 1 && slot == add_head && marks_added == 0 && v_byte && !v1[3-b]) begin
          v1[3-b] = 1;
          marks_added++;
        end

        // tributary data bytes
        if (key < 0 || v_byte) continue;
        if (slot == delay_head && key == int'(delay_key)) begin
          byte_t in = value;
          if (frames >= delay_from && frames < delay_to) begin
            value = held;
            delayed++;
            if (value != in) delay_differ++;
          end
          held = in;
        end
        if (slot == move_head && frames >= move_frame && r == move_row) begin
          if (key == int'(move_key) && move_state < 0 && p.col_v[c] == 1) begin
            moved      = value;
            move_state = c;
          end else if (key == int'(move_key) + 1 && move_state >= 0 && move_state < 1000 &&
                       p.col_v[c] == 1) begin
            move_differs = (value != moved);
            value        = moved;
            move_state   = 1000;
          end
        end
        data[31-8*b-:8] = value;
      end
    endfunction
  endclass

  // The tributary checks of the drop sink against faults made on purpose:
  // a tributary byte repeated and later one lost, a byte misplaced into the
  // next tributary, and V1 marks moved, removed and added. Each must be
  // reported on its own tributary or STS-1 and nowhere else.
  class test_lo_sink_selfcheck extends test_lo_fullline;
    lo_drop_fault fault;

    function new(fzo_tb_env env);
      super.new(env);
      name     = "lo_sink_selfcheck";
      vt_every = 1000;
    endfunction

    task run();
      start(1, 0);
      env.sink.tally = 1;
      hpi_slots      = '{0};
      fault          = new(env.src, env.sts_num);
      fault.delay_head = 3;
      fault.delay_key  = 5;
      fault.delay_from = 28;
      fault.delay_to   = 30;
      fault.move_head  = 5;
      fault.move_key   = 8;
      fault.move_frame = 29;
      fault.move_row   = 4;
      fault.mark_frame = 30;
      fault.shift_head = 7;
      fault.drop_head  = 9;
      fault.add_head   = 11;
      env.drop_fault   = fault;
      poll_frames(0, frames);
      check_reports();
      end_deferred();
    endtask

    function void expect_count(string what, int unsigned seen, int unsigned low, int unsigned high);
      $display("FIGURE top_%s_%s %0d", name, what, seen);
      if (seen < low || seen > high)
        defer($sformatf("sink reported %0d for %s, expected %0d to %0d", seen, what, low, high));
    endfunction

    function void check_reports();
      int unsigned other_bytes = 0;
      int unsigned other_marks = 0;
      int unsigned lost = 0;
      int unsigned checked = 0;
      fzo_tb_drop_lo lo;
      if (fault.delayed == 0 || fault.move_state != 1000 || fault.marks_shifted != 1 ||
          fault.marks_dropped != 1 || fault.marks_added != 1)
        defer($sformatf("faults not all made: %0d delayed, move %0d, marks %0d %0d %0d", fault.delayed,
                        fault.move_state, fault.marks_shifted, fault.marks_dropped, fault.marks_added));
      foreach (env.sink.head[h]) begin
        lo = env.sink.head[h].lo;
        if (lo == null) continue;
        foreach (lo.trib[k]) begin
          fzo_tb_drop_trib t = lo.trib[k];
          checked += t.bytes_checked;
          lost += t.lost + t.duplicated;
          if (h == fault.delay_head && k == fault.delay_key) continue;
          if (h == fault.move_head && k == fault.move_key + 1) continue;
          other_bytes += t.mismatched;
        end
        if (h != fault.shift_head && h != fault.drop_head && h != fault.add_head)
          other_marks += lo.v1_faults;
      end
      $display("FIGURE top_%s_trib_bytes_checked %0d", name, checked);
      $display("FIGURE top_%s_bytes_delayed %0d", name, fault.delayed);
      $display("FIGURE top_%s_trib_bytes_lost_or_duplicated %0d", name, lost);
      // every delayed byte that differs from the one it replaced is wrong
      expect_count("delayed_tributary_mismatches",
                   env.sink.head[fault.delay_head].lo.trib[fault.delay_key].mismatched,
                   fault.delay_differ > 0 ? 1 : 0, fault.delay_differ);
      expect_count("misplaced_byte_mismatches",
                   env.sink.head[fault.move_head].lo.trib[fault.move_key+1].mismatched,
                   fault.move_differs, fault.move_differs);
      expect_count("shifted_v1_mark_faults", env.sink.head[fault.shift_head].lo.v1_faults, 2, 2);
      expect_count("removed_v1_mark_faults", env.sink.head[fault.drop_head].lo.v1_faults, 1, 1);
      expect_count("added_v1_mark_faults", env.sink.head[fault.add_head].lo.v1_faults, 1, 1);
      expect_count("faults_elsewhere", other_bytes + other_marks, 0, 0);
      if (fault.delay_differ == 0 || !fault.move_differs)
        defer("a fault replaced a byte by an equal one, so it shows nothing");
    endfunction
  endclass

  // VT pointer events on three STS-1s of mixed structure, compared with the
  // model's tributary records and H4 machines in every frame. STS-1 2 loses
  // its H4 multiframe while its VT pointers keep moving.
  class test_lo_ptr extends fzo_tb_path_test;
    fzo_tb_lpi_model lpi;
    int unsigned     watch    [$];
    int unsigned     first_check;
    int unsigned     mismatches;
    int unsigned     compared;
    // frames in which the model held each condition
    int unsigned     seen_ais;
    int unsigned     seen_lop;
    int unsigned     seen_lom;
    int unsigned     seen_moves;

    function new(fzo_tb_env env);
      super.new(env, "lo_ptr");
      lpi         = new();
      first_check = 28;
    endfunction

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      int unsigned mixed[VT_GROUPS] = '{0, 1, 2, 0, 1, 3, 2};
      int unsigned vt2[VT_GROUPS] = '{default: 1};
      fzo_tb_path  p;
      p = env.src.add_path(0, 1, 20);
      p.set_vt(vt15, 10);
      p = env.src.add_path(1, 1, 60);
      p.set_vt(mixed, 30);
      p = env.src.add_path(2, 1, 100);
      p.set_vt(vt2, 5);
      for (int unsigned s = 3; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      for (int unsigned s = 0; s < 3; s++) lpi.add(env.src.path[s]);
      watch = '{1, 2, 3, 5, 6, 9, 28 + 0, 28 + 4, 28 + 8, 28 + 12, 56 + 0, 56 + 1, 56 + 2, 56 + 4};
    endfunction

    task config_paths();
      for (int unsigned s = 0; s < 3; s++)
      env.apb.write(U_LPI, LPI_SLOT + s, env.src.path[s].slot_word());
    endtask

    function fzo_tb_trib trib(int unsigned index);
      return env.src.path[index/TRIBS_PER_SLOT].trib[index%TRIBS_PER_SLOT];
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      // justifications, a new pointer with NDF and one without
      case (number)
        28: begin
          trib(1).just_next  = JUST_INC;
          trib(2).just_next  = JUST_DEC;
          trib(32).just_next = JUST_INC;
          trib(36).just_next = JUST_DEC;
        end
        36: begin
          trib(3).ndf_next  = (trib(3).ptr + 20) % trib(3).range;
          trib(28).ndf_next = (trib(28).ptr + 7) % trib(28).range;
          trib(28).new_next = 1;
        end
        44: trib(5).ais = 1;
        64: begin
          trib(5).ais      = 0;
          trib(5).ndf_next = trib(5).ptr;
        end
        default: ;
      endcase

      // invalid pointers for nine multiframes, then normal ones again
      if (number >= 44 && number < 80) trib(6).word_override = 16'h0000;

      // H4 held at 0 for twelve frames while VT pointers keep moving
      if (number >= 48 && number < 60) src.path[2].h4_force = 0;
      else src.path[2].h4_force = -1;
      if (number >= 40 && number < 72 && number % 8 == 0) begin
        trib(56).just_next = JUST_INC;
        trib(57).just_next = JUST_DEC;
      end
      if (number == 52) trib(58).ndf_next = 40;
    endfunction

    task per_frame(int unsigned number);
      bit [31:0] value;
      bit [31:0] model_value;
      lpi.frame(number);
      if (number < first_check) return;
      if (number == first_check)
        foreach (lpi.trib[t])
        if (lpi.trib[t].state != P_NORM)
          env.fail($sformatf("model: tributary %0d not in NORM at frame %0d", t, number));
      for (int unsigned s = 0; s < 3; s++) begin
        env.apb.read(U_LPI, LPI_PATH + s, value);
        model_value = 32'(lpi.mf[s].path_word());
        // SEQ is compared only through IM and LOM
        value[7:5]       = 0;
        model_value[7:5] = 0;
        compare($sformatf("frame %0d: PATH %0d", number, s), value, model_value);
      end
      foreach (watch[i]) begin
        int unsigned t = watch[i];
        env.apb.read(U_LPI, LPI_TRIB + 32 * (t / TRIBS_PER_SLOT) + t % TRIBS_PER_SLOT, value);
        compare($sformatf("frame %0d: TRIB %0d", number, t), value, lpi.trib_word(t));
      end
      if (lpi.trib[5].state == P_AIS) seen_ais++;
      if (lpi.trib[6].state == P_LOP) seen_lop++;
      if (lpi.mf[2].lom) seen_lom++;
    endtask

    function void compare(string where, bit [31:0] value, bit [31:0] model_value);
      compared++;
      if (env.verbose) $display("%s reads %08h, model %08h", where, value, model_value);
      if (value == model_value) return;
      mismatches++;
      defer($sformatf("%s reads %08h, model %08h", where, value, model_value));
    endfunction

    task run();
      start(0, 0);
      poll_frames(0, frames);
      $display("FIGURE top_%s_words_compared %0d", name, compared);
      $display("FIGURE top_%s_mismatches %0d", name, mismatches);
      foreach (lpi.trib[t]) seen_moves += lpi.trib[t].inc_count + lpi.trib[t].dec_count;
      $display("FIGURE top_%s_model_frames_ais_lop_lom %0d %0d %0d", name, seen_ais, seen_lop,
               seen_lom);
      $display("FIGURE top_%s_model_moves %0d", name, seen_moves);
      if (seen_ais == 0 || seen_lop == 0 || seen_lom == 0 || seen_moves == 0)
        defer("the plan did not bring the model through AIS-V, LOP-V, LOM and justifications");
      end_deferred();
    endtask
  endclass

  // Two AU-4s (STS-3c in SONET) with a TU-3 or seven TUG-2s in each TUG-3.
  // TU-3 pointers justify, take NDF and a new pointer without NDF, go to
  // AIS and to LOP on invalid pointers and come back, while TU-12, TU-11 and
  // TU-2 pointers move in the TUG-2s. The pointer interpreter's record of
  // every TU-3 and of some TUG-2 tributaries is compared with the model in
  // every frame, and the drop-bus sink compares every VC-4 byte with the
  // bytes sent, so every TU-3 byte is checked through the moves.
  class test_lo_tu3 extends fzo_tb_path_test;
    fzo_tb_lpi_model lpi;
    int unsigned     watch     [$];
    int unsigned     tu3s      [$];
    int unsigned     first_check;
    int unsigned     compared;
    int unsigned     mismatches;
    int unsigned     seen_ais;
    int unsigned     seen_lop;
    int unsigned     seen_moves;

    function new(fzo_tb_env env);
      super.new(env, "lo_tu3");
      lpi         = new();
      first_check = 28;
    endfunction

    // TU-3 or tributary of a TUG-3 by AU-4 head, TUG-3 and key within it
    function fzo_tb_trib tug(int unsigned head, int unsigned k, int unsigned key = 0);
      return env.src.path[head].trib[TRIBS_PER_SLOT*k+key];
    endfunction

    function void provision();
      int unsigned modes_a[3] = '{TUG3_TU3, TUG3_TUG2, TUG3_TU3};
      int unsigned types_a[3][VT_GROUPS] = '{'{default: 3}, '{0, 1, 2, 0, 1, 3, 2}, '{default: 3}};
      int unsigned modes_b[3] = '{TUG3_TUG2, TUG3_TU3, TUG3_TUG2};
      int unsigned types_b[3][VT_GROUPS] = '{'{default: 1}, '{default: 3}, '{default: 0}};
      fzo_tb_path  p;
      p = env.src.add_path(0, 3, 100);
      p.set_au4(modes_a, types_a, 40);
      p = env.src.add_path(1, 3, 300);
      p.set_au4(modes_b, types_b, 200);
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (env.src.slot_head[s] == 'hFFFF) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      for (int unsigned h = 0; h < 2; h++) begin
        lpi.add(env.src.path[h]);
        foreach (env.src.path[h].trib[k])
        if (env.src.path[h].trib[k].kind == KIND_TU3) tu3s.push_back(env.src.path[h].trib[k].index);
      end
      watch = tu3s;
      watch.push_back(tug(0, 1, 1).index);
      watch.push_back(tug(0, 1, 4).index);
      watch.push_back(tug(0, 1, 8).index);
      watch.push_back(tug(1, 0, 0).index);
      watch.push_back(tug(1, 2, 5).index);
    endfunction

    task config_paths();
      for (int unsigned h = 0; h < 2; h++)
      foreach (env.src.path[h].slot[k])
      env.apb.write(U_LPI, LPI_SLOT + env.src.path[h].slot[k], env.src.path[h].member_slot_word(k));
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_trib a = tug(0, 0);
      fzo_tb_trib b = tug(1, 1);
      fzo_tb_trib c = tug(0, 2);
      case (number)
        24: a.just_next = JUST_INC;
        28: a.just_next = JUST_DEC;
        30: b.just_next = JUST_INC;
        32: a.just_next = JUST_INC;
        36: a.ndf_next = (a.ptr + 100) % TU3_POS;
        38: b.just_next = JUST_DEC;
        40: a.just_next = JUST_DEC;
        44: begin
          a.ndf_next = (a.ptr + 50) % TU3_POS;
          a.new_next = 1;
        end
        default: ;
      endcase
      if (number == 28) c.ais = 1;
      if (number == 36) begin
        c.ais      = 0;
        c.ndf_next = c.ptr;
      end
      // invalid TU-3 pointers for twelve frames, then the old one again
      if (number >= 44 && number < 56) c.word_override = 16'h0000;

      // TU-11, TU-12 and TU-2 moves in the TUG-2s
      if (number >= 28 && number < 52 && number % 8 == 4) begin
        tug(0, 1, 1).just_next = JUST_INC;
        tug(0, 1, 8).just_next = JUST_DEC;
        tug(1, 0, 0).just_next = JUST_DEC;
        tug(1, 2, 5).just_next = JUST_INC;
      end
    endfunction

    task per_frame(int unsigned number);
      bit [31:0] value;
      lpi.frame(number);
      if (number < first_check) return;
      if (number == first_check)
        foreach (lpi.trib[t])
        if (lpi.trib[t].state != P_NORM)
          env.fail($sformatf("model: tributary %0d not in NORM at frame %0d", t, number));
      for (int unsigned h = 0; h < 2; h++) begin
        bit [31:0] model_value = 32'(lpi.mf[h].path_word());
        env.apb.read(U_LPI, LPI_PATH + h, value);
        value[7:5]       = 0;
        model_value[7:5] = 0;
        compare($sformatf("frame %0d: PATH %0d", number, h), value, model_value);
      end
      foreach (watch[i]) begin
        int unsigned t = watch[i];
        env.apb.read(U_LPI, LPI_TRIB + 32 * (t / TRIBS_PER_SLOT) + t % TRIBS_PER_SLOT, value);
        compare($sformatf("frame %0d: TRIB %0d", number, t), value, lpi.trib_word(t));
      end
      if (lpi.trib[tug(0, 2).index].state == P_AIS) seen_ais++;
      if (lpi.trib[tug(0, 2).index].state == P_LOP) seen_lop++;
    endtask

    function void compare(string where, bit [31:0] value, bit [31:0] model_value);
      compared++;
      if (env.verbose) $display("%s reads %08h, model %08h", where, value, model_value);
      if (value == model_value) return;
      mismatches++;
      defer($sformatf("%s reads %08h, model %08h", where, value, model_value));
    endfunction

    task run();
      start(1, 0);
      hpi_slots = '{0, 1};
      poll_frames(0, frames);
      report_tu3();
      end_deferred();
    endtask

    function void report_tu3();
      int unsigned bytes = 0;
      foreach (env.sink.head[h]) bytes += env.sink.head[h].bytes_checked;
      foreach (tu3s[i]) seen_moves += lpi.trib[tu3s[i]].inc_count + lpi.trib[tu3s[i]].dec_count;
      $display("FIGURE top_%s_words_compared %0d", name, compared);
      $display("FIGURE top_%s_mismatches %0d", name, mismatches);
      $display("FIGURE top_%s_model_frames_ais_lop %0d %0d", name, seen_ais, seen_lop);
      $display("FIGURE top_%s_model_tu3_moves %0d", name, seen_moves);
      $display("FIGURE top_%s_au4_bytes_checked %0d %0d", name, env.sink.head[0].bytes_checked,
               env.sink.head[1].bytes_checked);
      if (seen_ais == 0 || seen_lop == 0 || seen_moves < 4)
        defer("the plan did not bring the model through TU-3 AIS, LOP and justifications");
      if (env.sink.head[0].bytes_checked == 0 || env.sink.head[1].bytes_checked == 0)
        defer("no AU-4 byte checked on the drop bus");
      if (env.sink.head[0].late_ndf + env.sink.head[1].late_ndf != 0)
        defer("an AU-4 sent NDF on the drop bus with no new pointer upstream");
    endfunction
  endclass

  // TU-3 record of one frame at the correlator
  typedef struct {
    longint cycle;
    bit     bad;
  } fzo_tb_tu3_record;

  // The TU-3 pointer defects as low-order defects of each TU-3: AIS and LOP
  // in the correlator's TRIB_STATUS of the TU-3 in every frame in which the
  // model has held them for two frames, their change bits, the near-end
  // defect seconds, and TU-3 AIS on the drop bus while the model's action
  // holds, at most three frames after the model's change.
  class test_lo_tu3_defects extends test_lo_tu3;
    // The TU-3 record is sent at the H3 of the frame and reaches the
    // correlator after the mid-frame system tick.
    localparam int unsigned RECORD_PERCENT = 69;

    fzo_tb_ais_track  act_track[int unsigned];
    fzo_tb_ais_track  src_track[int unsigned];
    int               state_of [int unsigned];
    int unsigned      stable   [int unsigned];
    fzo_tb_tu3_record records  [int unsigned][$];
    bit               carried  [int unsigned];
    longint           tick_at  [$];
    longint           last_tick;
    int unsigned      seconds_seen;
    int unsigned      closed;
    int unsigned      status_checked;
    int unsigned      changes_seen;
    int unsigned      seconds_checked;
    int unsigned      words_checked;
    int unsigned      ais_words;
    longint           lag;

    function new(fzo_tb_env env);
      super.new(env);
      name = "lo_tu3_defects";
    endfunction

    function void provision();
      super.provision();
      foreach (tu3s[i]) begin
        act_track[tu3s[i]] = new();
        src_track[tu3s[i]] = new();
      end
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      longint now = env.vif.cycle;
      super.frame_plan(src, number);
      foreach (src_track[t])
      src_track[t].note(t == tug(0, 2).index && tug(0, 2).ais, now, now + 6 * longint'(env.frame_cycles));
    endfunction

    task per_frame(int unsigned number);
      bit [31:0] value;
      super.per_frame(number);
      env.advance(env.vif.cycle);
      if (number == 16) begin
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
      end

      foreach (tu3s[i]) begin
        int unsigned t = tu3s[i];
        int          state = lpi.trib.exists(t) ? int'(lpi.trib[t].state) : -1;
        bit          bad = (state != int'(P_NORM));
        if (!state_of.exists(t) || state_of[t] != state) begin
          state_of[t] = state;
          stable[t]   = 0;
        end else stable[t]++;
        act_track[t].note(bad, env.start_of[number], env.start_of[number] + lag);
        records[t].push_back('{env.start_of[number] + longint'(env.frame_cycles) * RECORD_PERCENT / 100, bad});
        if (number < first_check || stable[t] < 2) continue;
        env.apb.read(U_DCPM, DCPM_TRIB_STATUS + t, value);
        status_checked++;
        if (value[1:0] != {state == int'(P_LOP), state == int'(P_AIS)})
          defer($sformatf("frame %0d: TU-3 %0d TRIB_STATUS %08h, model pointer state %0d",
                          number, t, value, state));
      end

      // TU-3 AIS on the drop bus
      while (env.sink.tu3_words.size() > 0 && env.sink.tu3_words[0].cycle <= env.vif.cycle) begin
        fzo_tb_lo_word w = env.sink.tu3_words.pop_front();
        int            act = act_track[w.trib].expect_at(w.cycle, 0, 0);
        int            src = src_track[w.trib].expect_at(w.cycle, 0, 0);
        if (number < first_check) continue;
        words_checked++;
        if (w.ais) ais_words++;
        if (act == 1 && !w.ais)
          defer($sformatf("frame %0d: TU-3 %0d H1 and H2 not all ones at cycle %0d, model action since cycle %0d",
                          number, w.trib, w.cycle, act_track[w.trib].late[$]));
        if (act == 0 && src == 0 && w.ais)
          defer($sformatf("frame %0d: TU-3 %0d all ones at cycle %0d, model action ended by cycle %0d",
                          number, w.trib, w.cycle, act_track[w.trib].late[$]));
      end

      // near-end defect seconds of the TU-3s
      while (tick_at.size() > 0 && tick_at[0] <= env.vif.cycle) last_tick = tick_at.pop_front();
      if (env.seconds != seconds_seen) begin
        seconds_seen = env.seconds;
        closed++;
        foreach (tu3s[i]) begin
          int unsigned t = tu3s[i];
          bit          any_bad = carried.exists(t) && carried[t];
          bit          all_bad = !carried.exists(t) || carried[t];
          int unsigned count = 0;
          bit   [31:0] pm0;
          bit   [31:0] pm2;
          while (records[t].size() > 0 && records[t][0].cycle <= last_tick) begin
            fzo_tb_tu3_record r = records[t].pop_front();
            any_bad |= r.bad;
            all_bad &= r.bad;
            carried[t] = r.bad;
            count++;
          end
          // A scrub record sent after the opening tick and before the first
          // TU-3 record can still carry the state of the frame before, so a
          // second is compared only when that state agrees with its records.
          if (closed < 2 || count == 0 || any_bad != all_bad) continue;
          env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * t, pm0);
          env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * t + 2, pm2);
          seconds_checked++;
          if (env.verbose)
            $display("frame %0d: TU-3 %0d TRIB_PM2 %08h, model NDS %0d", number, t, pm2, all_bad);
          if (pm2[0] != all_bad)
            defer($sformatf("frame %0d: TU-3 %0d TRIB_PM2 %08h, model NDS %0d", number, t, pm2, all_bad));
        end
      end
    endtask

    task run();
      lag = 3 * longint'(env.frame_cycles);
      start(1, 0);
      hpi_slots          = '{0, 1};
      env.sink.keep_tu3  = 1;
      fork
        watch_ticks();
      join_none
      poll_frames(0, frames);
      check_changes();
      report_tu3();
      $display("FIGURE top_%s_trib_status_checked %0d", name, status_checked);
      $display("FIGURE top_%s_tu3_words_checked %0d", name, words_checked);
      $display("FIGURE top_%s_tu3_words_ais %0d", name, ais_words);
      $display("FIGURE top_%s_seconds_checked %0d", name, seconds_checked);
      if (ais_words == 0 || status_checked == 0 || seconds_checked == 0)
        defer("no TU-3 AIS, status or second was compared");
      end_deferred();
    endtask

    // system ticks by the cycle the model applies them
    task watch_ticks();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.sys_fp) tick_at.push_back(env.vif.cycle + env.tick_delay);
      end
    endtask

    // The TU-3 that went through AIS and LOP has its change bits set
    task check_changes();
      bit [31:0] value;
      int unsigned t = tug(0, 2).index;
      env.apb.read(U_DCPM, DCPM_TRIB_CHANGE + t, value);
      $display("FIGURE top_%s_tu3_change_word %08h", name, value);
      if (value[1:0] != 2'b11)
        defer($sformatf("TU-3 %0d TRIB_CHANGE %08h, AIS and LOP were both entered", t, value));
    endtask
  endclass

  // TUG-3 1 of the first AU-4 changes from seven TUG-2s to a TU-3 and
  // TUG-3 2 from a TU-3 to seven TUG-2s of TU-12 at one multiframe boundary,
  // written while the design runs. The new tributaries come up with the
  // model, the others are undisturbed and no AU-4 byte is lost.
  class test_lo_tu3_reprov extends test_lo_tu3;
    int unsigned change_frame;

    function new(fzo_tb_env env);
      super.new(env);
      name        = "lo_tu3_reprov";
      first_check = 28;
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path  p = src.path[0];
      int unsigned none[VT_GROUPS] = '{default: 3};
      int unsigned vt2[VT_GROUPS] = '{default: 1};
      if (change_frame != 0 && number == change_frame) begin
        p.set_tug3(1, TUG3_TU3, none, 500);
        p.set_tug3(2, TUG3_TUG2, vt2, 20);
      end
      if (number >= 24 && number % 8 == 4) begin
        tug(0, 0).just_next = (number % 16 == 4) ? JUST_INC : JUST_DEC;
        tug(1, 0, 0).just_next = JUST_DEC;
      end
    endfunction

    // Tributaries that are not in the structure read as the reset value
    function bit [31:0] expected_trib(int unsigned t);
      if (!lpi.trib.exists(t) || lpi.trib[t].pend) return {19'b0, 3'(P_LOP), 10'd0};
      return lpi.trib_word(t);
    endfunction

    task per_frame(int unsigned number);
      bit [31:0] value;
      fzo_tb_path p = env.src.path[0];
      lpi.frame(number);
      env.advance(env.vif.cycle);
      if (change_frame == 0 && number >= 36 && (p.h4_count + 3) % 4 == 0) begin
        bit [31:0] word1 = 32'd2;
        bit [31:0] word2 = 32'd3;
        for (int unsigned g = 0; g < VT_GROUPS; g++) word2[2*g+2+:2] = 2'd1;
        env.apb.write(U_LPI, LPI_SLOT + p.slot[1], word1);
        env.apb.write(U_LPI, LPI_SLOT + p.slot[2], word2);
        change_frame = number + 1;
        watch = '{0, tug(1, 2).index, TRIBS_PER_SLOT * p.slot[1], TRIBS_PER_SLOT * p.slot[2],
                  TRIBS_PER_SLOT * p.slot[2] + 1, TRIBS_PER_SLOT * p.slot[2] + 26,
                  TRIBS_PER_SLOT * p.slot[1] + 1, TRIBS_PER_SLOT * 1};
        $display("FIGURE top_%s_change_frame %0d", name, change_frame);
      end
      if (number < first_check) return;
      foreach (watch[i]) begin
        int unsigned t = watch[i];
        bit   [31:0] model_value = expected_trib(t);
        env.apb.read(U_LPI, LPI_TRIB + 32 * (t / TRIBS_PER_SLOT) + t % TRIBS_PER_SLOT, value);
        if (!lpi.trib.exists(t) || lpi.trib[t].pend) value[13] = 0;
        compare($sformatf("frame %0d: TRIB %0d", number, t), value, model_value);
      end
    endtask

    task run();
      start(1, 0);
      hpi_slots = '{0, 1};
      poll_frames(0, frames);
      $display("FIGURE top_%s_words_compared %0d", name, compared);
      $display("FIGURE top_%s_mismatches %0d", name, mismatches);
      if (change_frame == 0) defer("the TUG-3s were not changed");
      foreach (lpi.trib[t])
      if (lpi.trib[t].state != P_NORM) defer($sformatf("model: tributary %0d not in NORM at the end", t));
      if (env.sink.head[0].bytes_checked == 0) defer("no AU-4 byte checked on the drop bus");
      end_deferred();
    endtask
  endclass

  // Path overhead of the VC-3 in each TU-3, monitored in the path record of
  // its member slot. The TU-3s justify while B3 is corrupted in a share of
  // VC-3s, REI and RDI are sent in G1, C2 goes to unequipped and to a wrong
  // label and back, and a 16-byte J1 is accepted. A path model per TU-3 is
  // fed with the VC-3 bytes as sent, up to row 7 of the polled frame, and
  // compared with the path status in every frame from frame 28, the
  // accepted J1 once it is accepted, and the near-end and far-end counts of
  // PATH_PM0 in every second of 4 frames. Both AU-4 pointers are 435 and the
  // TU-3 offsets put every VC-3 G1, whose record carries the B3 and REI
  // counts, in row 5 or 6 after the mid-frame tick, and every VC-3 path
  // overhead column past column 17.
  class test_lo_tu3_vc3 extends test_lo_tu3;
    localparam int unsigned CUT_ROW = 7;
    fzo_tb_hpm_model   poh_model;
    fzo_tb_path_model  vc3 [int unsigned];
    int unsigned       record_of [int unsigned];
    fzo_tb_lo_event    vc3_q [int unsigned][$];
    int unsigned       vc3_pos [int unsigned];
    bit                vc3_run [int unsigned];
    int unsigned       b3_seen [int unsigned];
    int unsigned       rei_seen [int unsigned];
    int unsigned       ne_of [int unsigned][int unsigned];
    int unsigned       fe_of [int unsigned][int unsigned];
    byte_t             trace [$];
    int unsigned       sec_frame;
    int unsigned       seconds_seen;
    int unsigned       closed;
    int unsigned       last_taken;
    int unsigned       status_compared;
    int unsigned       pm_compared;
    int unsigned       total_ne;
    int unsigned       total_fe;
    int unsigned       seen_uneq;
    int unsigned       seen_plm;
    int unsigned       seen_rdi;
    bit                acc_known [int unsigned];
    int unsigned       model_j1_at [int unsigned];
    int unsigned       norm_since [int unsigned];
    int unsigned       design_j1_at [int unsigned];
    int unsigned       status_mismatches;
    int unsigned       trace_mismatches;
    int unsigned       trace_compared;

    function new(fzo_tb_env env);
      byte_t t16[16];
      super.new(env);
      name      = "lo_tu3_vc3";
      sec_frame = 26;
      make_trace16("TU3 VC3 PATH", t16);
      foreach (t16[i]) trace.push_back(t16[i]);
    endfunction

    function void provision();
      int unsigned modes_a[3] = '{TUG3_TU3, TUG3_TUG2, TUG3_TU3};
      int unsigned types_a[3][VT_GROUPS] = '{'{default: 3}, '{0, 1, 2, 0, 1, 3, 2}, '{default: 3}};
      int unsigned modes_b[3] = '{TUG3_TUG2, TUG3_TU3, TUG3_TUG2};
      int unsigned types_b[3][VT_GROUPS] = '{'{default: 1}, '{default: 3}, '{default: 0}};
      fzo_tb_path  p;
      p = env.src.add_path(0, 3, 435);
      p.set_au4(modes_a, types_a, 110);
      p = env.src.add_path(1, 3, 435);
      p.set_au4(modes_b, types_b, 200);
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (env.src.slot_head[s] == 'hFFFF) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh       = sdh;
      poh_model     = new(env.sts_num, null);
      poh_model.sdh = sdh;
      for (int unsigned h = 0; h < 2; h++) begin
        lpi.add(env.src.path[h]);
        env.src.path[h].lo_log_all = 1;
        foreach (env.src.path[h].trib[k]) begin
          fzo_tb_trib t = env.src.path[h].trib[k];
          if (t.kind != KIND_TU3) continue;
          tu3s.push_back(t.index);
          record_of[t.index] = t.index / TRIBS_PER_SLOT;
          begin
            fzo_tb_path_model m = new(record_of[t.index], 1, record_of[t.index]);
            m.exp_c2 = 8'h04;
            m.tim_en = 1;
            foreach (trace[i]) m.exp_trace[i] = trace[i];
            vc3[t.index] = m;
          end
          t.j2_trace = trace;
          vc3_run[t.index] = 0;
        end
      end
      watch = tu3s;
    endfunction

    task config_paths();
      super.config_paths();
      foreach (vc3[t]) begin
        write_path_cfg(vc3[t]);
        for (int w = 0; w < 4; w++)
        env.apb.write(U_HPM, HPM_EXP + 16 * vc3[t].record + w, {trace[4*w], trace[4*w+1],
                                                                 trace[4*w+2], trace[4*w+3]});
      end
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_trib a = tug(0, 0);
      fzo_tb_trib b = tug(1, 1);
      fzo_tb_trib c = tug(0, 2);
      case (number)
        32: a.just_next = JUST_INC;
        36: b.just_next = JUST_DEC;
        44: a.just_next = JUST_DEC;
        52: b.just_next = JUST_INC;
        default: ;
      endcase

      // C2 unequipped, then a wrong label, then back
      if (number == 40) c.vc3_poh[2] = 8'h00;
      if (number == 48) c.vc3_poh[2] = 8'h13;
      if (number == 56) c.vc3_poh[2] = 8'h04;

      // RDI in G1 for 20 frames, REI in a share of VC-3s
      foreach (tu3s[i]) begin
        fzo_tb_trib t = trib_of(tu3s[i]);
        bit   [3:0] rei = 0;
        if (number >= 24 && $urandom_range(99, 0) < 30) rei = 4'($urandom_range(3, 1));
        t.vc3_poh[3] = {rei, (t == b && number >= 30 && number < 50), 3'b000};
        t.bip_flip   = number >= 24 && $urandom_range(99, 0) < 30;
      end
    endfunction

    function fzo_tb_trib trib_of(int unsigned index);
      int unsigned slot = index / TRIBS_PER_SLOT;
      int unsigned head = env.src.slot_head[slot];
      return env.src.path[head].trib[TRIBS_PER_SLOT*((slot - head) / (env.sts_num / 3))];
    endfunction

    // ---- VC-3 path overhead model ------------------------------------------

    function int unsigned row_of(fzo_tb_lo_event e);
      return e.pos / (COLS * env.sts_num);
    endfunction

    // One TU-3 byte in stream order. The counts leave in the record of the
    // G1 byte.
    virtual function void vc3_byte(fzo_tb_lo_event e);
      int unsigned      t = e.index;
      fzo_tb_path_model m = vc3[t];
      if (!e.spe) return;

      // The monitor sees the VC-3 only once the TU-3 pointer is accepted,
      // at an H2 in row 0, ahead of every J1 of the test
      if (e.start && (!norm_since.exists(t) || e.frame < int'(norm_since[t]))) begin
        vc3_run[t] = 0;
        return;
      end
      if (e.start) begin
        m.saved       = m.sum;
        m.saved_valid = m.sum_valid;
        m.sum         = '0;
        m.sum_valid   = 1;
        vc3_run[t]    = 1;
        vc3_pos[t]    = 0;
        poh_model.j1_byte(m, e.value);
      end else if (vc3_run[t]) begin
        vc3_pos[t]++;
        if (vc3_pos[t] % TU3_COLS == 0 && vc3_pos[t] < TU3_POS)
          poh_model.poh(m, vc3_pos[t] / TU3_COLS, e.value);
        if (vc3_pos[t] == 3 * TU3_COLS) begin
          if (!ne_of.exists(t) || !ne_of[t].exists(e.frame)) begin
            ne_of[t][e.frame] = 0;
            fe_of[t][e.frame] = 0;
          end
          ne_of[t][e.frame] += m.b3_sum - b3_seen[t];
          fe_of[t][e.frame] += m.rei_sum - rei_seen[t];
          b3_seen[t]  = m.b3_sum;
          rei_seen[t] = m.rei_sum;
        end
      end
      m.sum ^= e.value;
    endfunction

    task per_frame(int unsigned number);
      bit [31:0] value;

      // TU-3 bytes are taken before the pointer model consumes the log
      for (int unsigned h = 0; h < 2; h++) begin
        fzo_tb_path p = env.src.path[h];
        foreach (p.lo_log[i]) begin
          fzo_tb_lo_event e = p.lo_log[i];
          if (e.frame > int'(number)) break;
          if (e.key >= 0 && vc3.exists(e.index)) vc3_q[e.index].push_back(e);
        end
      end
      super.per_frame(number);
      foreach (vc3[t])
      if (lpi.trib[t].state == P_NORM && !norm_since.exists(t)) norm_since[t] = number;
      foreach (vc3_q[t])
      while (vc3_q[t].size() > 0 &&
             (vc3_q[t][0].frame < int'(number) || row_of(vc3_q[t][0]) <= CUT_ROW))
        vc3_byte(vc3_q[t].pop_front());

      if (number >= first_check) begin
        foreach (vc3[t]) check_vc3(vc3[t], number);
        if (vc3[tug(0, 2).index].uneq) seen_uneq++;
        if (vc3[tug(0, 2).index].plm) seen_plm++;
        if (vc3[tug(1, 1).index].rdi) seen_rdi++;
      end

      // seconds of 4 frames, as in the tributary count tests
      env.advance(env.vif.cycle);
      if (number == sec_frame) begin
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
        last_taken    = number;
      end
      if (env.seconds == seconds_seen) return;
      seconds_seen = env.seconds;
      closed++;
      if (closed > 1) check_second(number);
      last_taken = number;
    endtask

    task check_vc3(fzo_tb_path_model m, int unsigned number);
      bit [31:0] st;
      env.apb.read(U_HPM, HPM_STATUS + m.record, st);
      status_compared++;
      if (m.j1_valid && !model_j1_at.exists(m.record)) model_j1_at[m.record] = number;
      if (st[9] && !design_j1_at.exists(m.record)) design_j1_at[m.record] = number;
      if (st[31:16] != {7'b0, m.defects()} || st[8] != m.c2_valid ||
          (m.c2_valid && st[7:0] != m.c2_acc) || st[9] != m.j1_valid || st[12:10] != m.g1_acc) begin
        string msg = $sformatf(
            "frame %0d: VC-3 record %0d status %08h, model defects %03h C2 %0d/%02h J1 %0d G1 %03b",
            number, m.record, st, m.defects(), m.c2_valid, m.c2_acc, m.j1_valid, m.g1_acc);
        status_mismatches++;
        if (status_mismatches <= 40) $display("MISMATCH %s", msg);
        defer(msg);
      end
      if (m.j1_valid && acc_known.exists(m.record)) check_vc3_trace(m, number);
      if (m.j1_valid) acc_known[m.record] = 1;
    endtask

    // Accepted J1 from the frame after the model's acceptance on
    task check_vc3_trace(fzo_tb_path_model m, int unsigned number);
      for (int w = 0; w < 4; w++) begin
        bit [31:0] value;
        bit [31:0] model_value = {m.j1_acc[4*w], m.j1_acc[4*w+1], m.j1_acc[4*w+2], m.j1_acc[4*w+3]};
        env.apb.read(U_HPM, HPM_ACC + 16 * m.record + w, value);
        trace_compared++;
        if (value != model_value) begin
          string msg = $sformatf("frame %0d: VC-3 record %0d accepted J1 word %0d reads %08h, model %08h",
                                 number, m.record, w, value, model_value);
          trace_mismatches++;
          if (trace_mismatches <= 20) $display("MISMATCH %s", msg);
          defer(msg);
        end
      end
    endtask

    // A G1 record of frame g leaves after the tick of g, so the second that
    // this frame's tick ends holds the frames from the last close to the one
    // before this.
    task check_second(int unsigned number);
      foreach (vc3[t]) begin
        int unsigned ne = 0;
        int unsigned fe = 0;
        bit   [31:0] value;
        for (int unsigned g = last_taken; g < number; g++) begin
          if (ne_of.exists(t) && ne_of[t].exists(g)) ne += ne_of[t][g];
          if (fe_of.exists(t) && fe_of[t].exists(g)) fe += fe_of[t][g];
        end
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * vc3[t].record, value);
        pm_compared++;
        total_ne += ne;
        total_fe += fe;
        if (value != {16'(fe), 16'(ne)})
          defer($sformatf("frame %0d, second %0d: VC-3 record %0d PATH_PM0 %08h, model NE %0d FE %0d",
                          number, closed, vc3[t].record, value, ne, fe));
      end
    endtask

    task run();
      start(1, 0);
      hpi_slots = '{0, 1};
      poll_frames(0, frames);
      foreach (tu3s[i]) seen_moves += lpi.trib[tu3s[i]].inc_count + lpi.trib[tu3s[i]].dec_count;
      $display("FIGURE top_%s_words_compared %0d", name, compared);
      $display("FIGURE top_%s_model_tu3_moves %0d", name, seen_moves);
      $display("FIGURE top_%s_au4_bytes_checked %0d %0d", name, env.sink.head[0].bytes_checked,
               env.sink.head[1].bytes_checked);
      if (seen_moves < 4) defer("the plan did not bring the model through TU-3 justifications");
      if (env.sink.head[0].bytes_checked == 0 || env.sink.head[1].bytes_checked == 0)
        defer("no AU-4 byte checked on the drop bus");
      if (env.sink.head[0].late_ndf + env.sink.head[1].late_ndf != 0)
        defer("an AU-4 sent NDF on the drop bus with no new pointer upstream");
      $display("FIGURE top_%s_vc3_status_compared %0d", name, status_compared);
      $display("FIGURE top_%s_vc3_pm_compared %0d", name, pm_compared);
      $display("FIGURE top_%s_vc3_trace_words_compared %0d", name, trace_compared);
      $display("FIGURE top_%s_vc3_mismatches_status_trace %0d %0d", name, status_mismatches,
               trace_mismatches);
      foreach (vc3[t])
      $display("FIGURE top_%s_vc3_record_%0d_j1_accepted_model_design %0d %0d", name,
               vc3[t].record, model_j1_at.exists(vc3[t].record) ? model_j1_at[vc3[t].record] : 0,
               design_j1_at.exists(vc3[t].record) ? design_j1_at[vc3[t].record] : 0);
      $display("FIGURE top_%s_vc3_ne_fe %0d %0d", name, total_ne, total_fe);
      $display("FIGURE top_%s_vc3_frames_uneq_plm_rdi %0d %0d %0d", name, seen_uneq, seen_plm,
               seen_rdi);
      if (seen_uneq == 0 || seen_plm == 0 || seen_rdi == 0 || total_ne == 0 || total_fe == 0)
        defer("the plan did not bring the VC-3 models through UNEQ, PLM, RDI, B3 and REI");
      foreach (vc3[t]) if (!vc3[t].j1_valid) defer($sformatf("VC-3 of tributary %0d accepted no J1", t));
      end_deferred();
    endtask
  endclass

  // TU-3 AIS on the drop bus from TIM, UNEQ and PLM of the VC-3 in a TU-3,
  // which the path record of its member slot carries to the correlator, under
  // each AIS choice of the path configuration and with choices changed in
  // service. The path's action can change at the byte that changes the
  // defect or at the write of a choice, through a scrub record, and at the
  // latest at the record of its G1, and it then replaces every TU-3 byte.
  // Both AU-4 pointers are 435, so every TU-3 H1 lies in line row 8 and its
  // H2 in row 0 of the next frame, and every VC-3 has its J1 to G1 in rows 2
  // to 6. A choice is written in row 1. The first TU-3 pointer word that
  // shows a change is therefore the one of the next frame. Every TU-3
  // pointer word of the drop bus from frame 28 is compared with the model's
  // action, beside the path status and counts that test_lo_tu3_vc3 compares.
  class test_lo_tu3_ais extends test_lo_tu3_vc3;
    localparam int unsigned WORD_CHECK = 28;
    localparam int unsigned WRITE_PERCENT = 15;

    // Configuration changes: VC-3 by TU-3 index, frame of the write, field
    typedef struct {
      int unsigned trib;
      int unsigned frame;
      int unsigned field;
      int unsigned choice;
    } vc3_change_t;

    localparam int unsigned F_TIM_AIS = 0;
    localparam int unsigned F_UNEQ_AIS = 1;
    localparam int unsigned F_PLM_AIS = 2;
    localparam int unsigned F_TIM_OFF = 3;

    byte_t            other [$];
    vc3_change_t      change_q [$];
    int               tim_at;
    fzo_tb_trib_act_t act_q [int unsigned][$];
    fzo_tb_trib_act_t act_now [int unsigned];
    fzo_tb_trib_act_t act_prev [int unsigned];
    fzo_tb_trib_act_t noted [int unsigned];
    bit               drop_ais [int unsigned];
    int unsigned      starts [int unsigned];
    int unsigned      ends [int unsigned];
    int unsigned      ais_of [int unsigned];
    int unsigned      tu3_words_checked;
    int unsigned      tu3_ais_words;
    int unsigned      tu3_withheld;
    int unsigned      tu3_faults;

    function new(fzo_tb_env env);
      byte_t t16[16];
      super.new(env);
      name   = "lo_tu3_ais";
      tim_at = -1;
      make_trace16("TU3 VC3 OTHER", t16);
      foreach (t16[i]) other.push_back(t16[i]);
    endfunction

    // VC-3 A (TUG-3 2 of the first AU-4) goes through UNEQ and PLM, VC-3 B
    // (TUG-3 1 of the second) expects another trace and goes to TIM, and the
    // VC-3 of TUG-3 0 stays clean.
    function fzo_tb_path_model vc3_a();
      return vc3[tug(0, 2).index];
    endfunction

    function fzo_tb_path_model vc3_b();
      return vc3[tug(1, 1).index];
    endfunction

    function void provision();
      super.provision();
      vc3_a().uneq_ais = 2;
      vc3_b().tim_ais  = 2;
      change_q = '{
          '{tug(0, 2).index, 42, F_UNEQ_AIS, 1},
          '{tug(0, 2).index, 46, F_UNEQ_AIS, 0},
          '{tug(0, 2).index, 60, F_PLM_AIS, 1},
          '{tug(0, 2).index, 63, F_PLM_AIS, 2}
      };
    endfunction

    task config_paths();
      super.config_paths();
      write_path_trace(vc3_b(), other);
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_trib a = tug(0, 2);
      if (number == 32) a.vc3_poh[2] = 8'h00;
      if (number == 50) a.vc3_poh[2] = 8'h13;
      if (number == 66) a.vc3_poh[2] = 8'h04;
    endfunction

    // Action of a VC-3 after one of its bytes or a write, noted when it or
    // its defects or choices change
    function void note(int unsigned t, longint cycle, int unsigned number);
      fzo_tb_path_model m = vc3[t];
      fzo_tb_trib_act_t a;
      a.frame = number;
      a.due   = cycle;
      a.act   = poh_model.poh_action(m);
      a.poh   = {m.plm, m.uneq, m.tim};
      a.cause = {m.plm && fzo_tb_hpm_model::ais_enabled(m.nim, m.plm_ais, 1),
                 m.uneq && fzo_tb_hpm_model::ais_enabled(m.nim, m.uneq_ais, sdh),
                 m.tim && fzo_tb_hpm_model::ais_enabled(m.nim, m.tim_ais, sdh)};
      a.prov  = {2'(m.plm_ais), 2'(m.uneq_ais), 2'(m.tim_ais), m.nim};
      if (noted.exists(t) && noted[t].act == a.act && noted[t].poh == a.poh && noted[t].prov == a.prov)
        return;
      noted[t] = a;
      act_q[t].push_back(a);
    endfunction

    function void vc3_byte(fzo_tb_lo_event e);
      super.vc3_byte(e);
      if (vc3.exists(e.index))
        note(e.index, env.start_of[e.frame] + longint'(e.pos) * env.frame_cycles / (ROWS * COLS * env.sts_num),
             e.frame);
    endfunction

    task per_frame(int unsigned number);
      super.per_frame(number);
      check_tu3_words(number);
      if (tim_at < 0 && vc3_b().tim) begin
        tim_at = number;
        change_q.push_back('{tug(1, 1).index, number + 4, F_TIM_AIS, 1});
        change_q.push_back('{tug(1, 1).index, number + 8, F_TIM_AIS, 0});
        change_q.push_back('{tug(1, 1).index, number + 12, F_TIM_OFF, 0});
        $display("FIGURE top_%s_vc3_tim_model_frame %0d", name, number);
      end
      write_changes(number + 1);
    endtask

    // The writes of the next frame, in its row 1
    task write_changes(int unsigned number);
      vc3_change_t keep[$];
      bit          due = 0;
      foreach (change_q[i]) if (change_q[i].frame == number) due = 1;
      if (!due) return;
      env.wait_until(env.start_of[number-1] + longint'(env.frame_cycles) * (100 + WRITE_PERCENT) / 100);
      foreach (change_q[i]) begin
        vc3_change_t      c = change_q[i];
        fzo_tb_path_model m = vc3[c.trib];
        if (c.frame != number) begin
          keep.push_back(c);
          continue;
        end
        case (c.field)
          F_TIM_AIS:  m.tim_ais = c.choice;
          F_UNEQ_AIS: m.uneq_ais = c.choice;
          F_PLM_AIS:  m.plm_ais = c.choice;
          default:    m.tim_en = 0;
        endcase
        write_path_cfg(m);
        note(c.trib, env.vif.cycle, number);
        $display("top_%s: VC-3 record %0d configuration %08h written in frame %0d", name, m.record,
                 path_cfg_word(m), number);
      end
      change_q = keep;
      check_tu3_words(number);
    endtask

    // Every TU-3 pointer word against the action noted before it
    task check_tu3_words(int unsigned number);
      while (env.sink.tu3_words.size() > 0 && env.sink.tu3_words[0].cycle <= env.vif.cycle) begin
        fzo_tb_lo_word w = env.sink.tu3_words.pop_front();
        int unsigned   t = w.trib;
        if (act_q.exists(t))
          while (act_q[t].size() > 0 && act_q[t][0].due <= w.cycle) begin
            if (act_now.exists(t)) act_prev[t] = act_now[t];
            act_now[t] = act_q[t].pop_front();
          end
        if (number < WORD_CHECK) continue;
        if (!act_now.exists(t)) begin
          tu3_faults++;
          defer($sformatf("frame %0d: TU-3 %0d pointer word with no model action", number, t));
          continue;
        end
        compare_tu3_word(w, act_now[t], number);
      end
    endtask

    function void compare_tu3_word(fzo_tb_lo_word w, fzo_tb_trib_act_t a, int unsigned number);
      int unsigned t = w.trib;
      int unsigned seen_frame;
      tu3_words_checked++;
      if (w.ais) begin
        tu3_ais_words++;
        ais_of[t] = ais_of.exists(t) ? ais_of[t] + 1 : 1;
      end
      if (a.poh != 0 && a.cause == 0 && !w.ais) begin
        tu3_withheld++;
        fzo_tb_cov_pkg::tu3_ais_withheld++;
      end
      if (w.ais != a.act) begin
        tu3_faults++;
        defer($sformatf("frame %0d: TU-3 %0d pointer word AIS %0d at cycle %0d, model action %0d since cycle %0d of frame %0d (defects %03b, provisioning %02h)",
                        number, t, w.ais, w.cycle, a.act, a.due, a.frame, a.poh, a.prov));
      end
      if (drop_ais.exists(t) && drop_ais[t] != w.ais && w.ais == a.act) begin
        seen_frame = frame_at(env, w.cycle);
        $display("top_%s: TU-3 %0d AIS %s in frame %0d, model frame %0d", name, t,
                 w.ais ? "starts" : "ends", seen_frame, a.frame + 1);
        if (seen_frame != a.frame + 1)
          defer($sformatf("TU-3 %0d AIS %s in frame %0d, model frame %0d", t,
                          w.ais ? "starts" : "ends", seen_frame, a.frame + 1));
        if (w.ais) begin
          starts[t] = starts.exists(t) ? starts[t] + 1 : 1;
          if (a.cause[0]) fzo_tb_cov_pkg::tu3_ais_tim++;
          if (a.cause[1]) fzo_tb_cov_pkg::tu3_ais_uneq++;
          if (a.cause[2]) fzo_tb_cov_pkg::tu3_ais_plm++;
        end else begin
          ends[t] = ends.exists(t) ? ends[t] + 1 : 1;
          fzo_tb_cov_pkg::tu3_ais_poh_ends++;
        end
        if (a.poh != 0 && act_prev.exists(t) && act_prev[t].poh == a.poh && act_prev[t].prov != a.prov)
          fzo_tb_cov_pkg::tu3_ais_by_choice++;
      end
      drop_ais[t] = w.ais;
    endfunction

    // Starts and ends that the plan gives by the choices of each standard:
    // A under UNEQ always, never, default, then PLM default, never, always
    // and its end, B under TIM always, never, default and TIM disabled
    task run();
      int unsigned a;
      int unsigned b;
      int unsigned c;
      int unsigned want_a = 3;
      int unsigned want_b = sdh ? 2 : 1;
      start(1, 0);
      a = tug(0, 2).index;
      b = tug(1, 1).index;
      c = tug(0, 0).index;
      hpi_slots         = '{0, 1};
      env.sink.keep_tu3 = 1;
      poll_frames(0, frames);
      $display("FIGURE top_%s_vc3_status_compared %0d", name, status_compared);
      $display("FIGURE top_%s_vc3_mismatches_status_trace %0d %0d", name, status_mismatches,
               trace_mismatches);
      $display("FIGURE top_%s_tu3_words_checked %0d", name, tu3_words_checked);
      $display("FIGURE top_%s_tu3_words_ais %0d", name, tu3_ais_words);
      $display("FIGURE top_%s_tu3_words_withheld %0d", name, tu3_withheld);
      $display("FIGURE top_%s_tu3_faults %0d", name, tu3_faults);
      foreach (tu3s[i]) begin
        int unsigned t = tu3s[i];
        $display("FIGURE top_%s_tu3_%0d_drop_ais_starts_ends_words %0d %0d %0d", name, t,
                 starts.exists(t) ? starts[t] : 0, ends.exists(t) ? ends[t] : 0,
                 ais_of.exists(t) ? ais_of[t] : 0);
      end
      if (!starts.exists(a) || starts[a] != want_a || !ends.exists(a) || ends[a] != want_a)
        defer($sformatf("VC-3 of TU-3 %0d: TU-3 AIS should start and end %0d times", a, want_a));
      if (!starts.exists(b) || starts[b] != want_b || !ends.exists(b) || ends[b] != want_b)
        defer($sformatf("VC-3 of TU-3 %0d: TU-3 AIS should start and end %0d times", b, want_b));
      if (ais_of.exists(c)) defer($sformatf("TU-3 %0d of a clean VC-3 sent AIS", c));
      if (tim_at < 0 || change_q.size() != 0) defer("the plan did not reach TIM and every write");
      if (tu3_withheld == 0) defer("no VC-3 defect was held without its action");
      end_deferred();
    endtask
  endclass

  // The interrupt walk to one tributary. Once the changes of acquisition are
  // cleared, tributary 13 goes to AIS-V at the source and back by NDF. Each
  // change must raise irq in the frame of the model's change or the next,
  // and be found from irq in four reads: the global summary, the
  // correlator's summary, TRIB_NEXT and the tributary's change word.
  class test_lo_irq extends test_lo_ptr;
    localparam int unsigned TARGET = 13;
    localparam int unsigned LEAF_BIT = 2;
    int unsigned mask_frame;
    int unsigned walks;
    int unsigned drained;
    int unsigned ais_changes;
    int unsigned irq_frame[$];
    ptr_state_e  last_state;

    function new(fzo_tb_env env);
      super.new(env);
      name       = "lo_irq";
      mask_frame = 28;
    endfunction

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      fzo_tb_path  p;
      p = env.src.add_path(0, 1, 20);
      p.set_vt(vt15, 10);
      for (int unsigned s = 1; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      lpi.add(env.src.path[0]);
      watch = '{TARGET};
    endfunction

    task config_paths();
      env.apb.write(U_LPI, LPI_SLOT + 0, env.src.path[0].slot_word());
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_trib t = src.path[0].trib[TARGET];
      if (number == 36) t.ais = 1;
      if (number == 52) begin
        t.ais      = 0;
        t.ndf_next = t.ptr;
      end
    endfunction

    // One walk from irq. Returns the tributary found, or -1 when none is.
    task walk(int unsigned number, output int found, output bit [31:0] change);
      bit [31:0] value;
      found = -1;
      env.apb.read(U_GLOB, G_IRQ_SUMMARY, value);
      if (!value[U_DCPM]) begin
        defer($sformatf("frame %0d: global IRQ_SUMMARY %08h without the correlator", number,
                        value));
        return;
      end
      env.apb.read(U_DCPM, DCPM_IRQ_SUMMARY, value);
      if (!value[LEAF_BIT]) begin
        defer($sformatf("frame %0d: correlator IRQ_SUMMARY %08h without tributaries", number,
                        value));
        return;
      end
      env.apb.read(U_DCPM, DCPM_TRIB_NEXT, value);
      if (!value[31]) begin
        defer($sformatf("frame %0d: TRIB_NEXT %08h names no tributary", number, value));
        return;
      end
      found = value[12:0];
      env.apb.read(U_DCPM, DCPM_TRIB_CHANGE + found, change);
      if (change[17:0] == 0)
        defer($sformatf("frame %0d: tributary %0d found with change word %08h", number, found,
                        change));
      env.apb.write(U_DCPM, DCPM_TRIB_CHANGE + found, change);
      walks++;
    endtask

    task per_frame(int unsigned number);
      int        found;
      bit [31:0] change;
      bit [31:0] value;
      lpi.frame(number);

      // Changes of acquisition are cleared first, then irq must stay low.
      if (number == mask_frame) begin
        env.apb.write(U_DCPM, DCPM_IRQ_MASK_LP, 32'h3FFFF);
        env.apb.write(U_GLOB, G_IRQ_MASK, 32'(1) << U_DCPM);
        env.wait_cycles(64);
        for (int i = 0; i < 2 * TRIBS_PER_SLOT && env.vif.irq === 1'b1; i++) begin
          walk(number, found, change);
          if (found < 0) break;
          drained++;
          env.wait_cycles(16);
        end
        last_state = lpi.trib[TARGET].state;
        if (env.vif.irq !== 1'b0) defer($sformatf("frame %0d: irq stays high after the walk", number));
        return;
      end
      if (number < mask_frame) return;

      if (lpi.trib[TARGET].state != last_state) begin
        last_state = lpi.trib[TARGET].state;
        ais_changes++;
      end
      while (env.vif.irq === 1'b1) begin
        walk(number, found, change);
        if (found < 0) break;
        irq_frame.push_back(number);
        if (found != TARGET)
          defer($sformatf("frame %0d: walk found tributary %0d, only %0d changed", number, found,
                          TARGET));
        else if (lpi.changed_at[TARGET] + 1 < number)
          defer($sformatf("frame %0d: change word %08h, model changed in frame %0d", number,
                          change, lpi.changed_at[TARGET]));
        if (walks > drained + 12) begin
          defer($sformatf("frame %0d: irq does not fall", number));
          break;
        end
        env.wait_cycles(16);
      end
      if (ais_changes > irq_frame.size() && lpi.changed_at[TARGET] + 1 < number)
        defer($sformatf("frame %0d: tributary %0d changed in frame %0d and irq stayed low",
                        number, TARGET, lpi.changed_at[TARGET]));
      env.apb.read(U_DCPM, DCPM_TRIB_NEXT, value);
      if (value[31]) defer($sformatf("frame %0d: TRIB_NEXT %08h after the walk", number, value));
    endtask

    task run();
      start(0, 0);
      poll_frames(0, frames);
      $display("FIGURE top_%s_drained_at_mask %0d", name, drained);
      $display("FIGURE top_%s_walks %0d", name, walks);
      $display("FIGURE top_%s_model_changes %0d", name, ais_changes);
      if (ais_changes < 2 || irq_frame.size() < 2)
        defer("the plan did not bring the tributary into AIS-V and out of it with interrupts");
      end_deferred();
    endtask
  endclass

  // VT group 2 of STS-1 0 changes in service from four VT1.5 to three VT2
  // while its member 3 is in LOP-V. Member 3 must read as cleared in the
  // pointer interpreter and the path monitor and stop counting defect
  // seconds, the new VT2s must come up as the model does, and the other
  // tributaries of the STS-1 and of STS-1 1 must not be disturbed.
  class test_lo_reprov extends test_lo_ptr;
    localparam int unsigned GROUP = 2;
    localparam int unsigned GONE = 4 * GROUP + 3;
    int unsigned change_frame;
    int unsigned sec_frame;
    int unsigned closed;
    int unsigned nds_before;
    int unsigned clean_after;
    int unsigned seconds_seen;

    function new(fzo_tb_env env);
      super.new(env);
      name        = "lo_reprov";
      first_check = 28;
      sec_frame   = 16;
    endfunction

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      fzo_tb_path  p;
      p = env.src.add_path(0, 1, 20);
      p.set_vt(vt15, 10);
      p = env.src.add_path(1, 1, 60);
      p.set_vt(vt15, 30);
      for (int unsigned s = 2; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      for (int unsigned s = 0; s < 2; s++) lpi.add(env.src.path[s]);
      watch = '{4 * GROUP, 4 * GROUP + 1, 4 * GROUP + 2, GONE, 1, 13, 28 + 4 * GROUP + 3};
    endfunction

    task config_paths();
      for (int unsigned s = 0; s < 2; s++)
      env.apb.write(U_LPI, LPI_SLOT + s, env.src.path[s].slot_word());
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path p = src.path[0];
      if (change_frame == 0 && p.trib.exists(GONE)) p.trib[GONE].word_override = 16'h0000;
      if (change_frame != 0 && number == change_frame) p.set_group(GROUP, 1, 10);
      if (number >= 24 && number % 8 == 4) begin
        trib(1).just_next  = JUST_INC;
        trib(13).just_next = JUST_DEC;
        trib(31).just_next = JUST_INC;
      end
    endfunction

    // The pointer word of a tributary with a pending clear reads as the
    // reset value. PEND itself is not compared.
    function bit [31:0] expected_trib(int unsigned t);
      if (!lpi.trib.exists(t) || lpi.trib[t].pend) return {19'b0, 3'(P_LOP), 10'd0};
      return lpi.trib_word(t);
    endfunction

    task per_frame(int unsigned number);
      bit [31:0] value;
      lpi.frame(number);
      env.advance(env.vif.cycle);

      // The SLOT write is acknowledged before the next SPE, which is of
      // phase 0, so the design and the source change at the same boundary.
      if (change_frame == 0 && number >= 36 && (env.src.path[0].h4_count + 3) % 4 == 0) begin
        bit [31:0] word = env.src.path[0].slot_word();
        word[2*GROUP+2+:2] = 2'd1;
        env.apb.write(U_LPI, LPI_SLOT + 0, word);
        change_frame = number + 1;
        $display("FIGURE top_%s_change_frame %0d", name, change_frame);
      end
      if (number == sec_frame) begin
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
        env.sec_start = env.vif.cycle;
        env.sec_len   = 4;
      end

      if (number >= first_check) begin
        for (int unsigned s = 0; s < 2; s++) begin
          bit [31:0] model_value;
          env.apb.read(U_LPI, LPI_PATH + s, value);
          model_value      = 32'(lpi.mf[s].path_word());
          value[7:5]       = 0;
          model_value[7:5] = 0;
          compare($sformatf("frame %0d: PATH %0d", number, s), value, model_value);
        end
        foreach (watch[i]) begin
          int unsigned t = watch[i];
          bit   [31:0] model_value = expected_trib(t);
          env.apb.read(U_LPI, LPI_TRIB + 32 * (t / TRIBS_PER_SLOT) + t % TRIBS_PER_SLOT, value);
          if (!lpi.trib.exists(t) || lpi.trib[t].pend) value[13] = 0;
          compare($sformatf("frame %0d: TRIB %0d", number, t), value, model_value);
        end
        if (change_frame == 0 && lpi.trib[GONE].state == P_LOP) seen_lop++;
      end

      // the cleared member in the path monitor and in the counts
      if (change_frame != 0 && number >= change_frame + 4) begin
        env.apb.read(U_LPM, LPM_STATUS + GONE, value);
        compare($sformatf("frame %0d: monitor status of removed tributary %0d", number, GONE),
                value, 32'h0);
      end
      if (env.seconds != seconds_seen) begin
        bit [31:0] pm0;
        bit [31:0] pm2;
        seconds_seen = env.seconds;
        closed++;
        env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * GONE, pm0);
        env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * GONE + 2, pm2);
        if (change_frame == 0 && closed > 1) begin
          nds_before += pm2[0];
          compare($sformatf("frame %0d: TRIB_PM2 of tributary %0d in LOP-V", number, GONE), pm2,
                  32'h1);
        end
        if (change_frame != 0 && number >= change_frame + 8) begin
          clean_after++;
          compare($sformatf("frame %0d: TRIB_PM0 of removed tributary %0d", number, GONE), pm0,
                  32'h0);
          compare($sformatf("frame %0d: TRIB_PM2 of removed tributary %0d", number, GONE), pm2,
                  32'h0);
        end
      end
    endtask

    task run();
      start(0, 0);
      poll_frames(0, frames);
      $display("FIGURE top_%s_words_compared %0d", name, compared);
      $display("FIGURE top_%s_mismatches %0d", name, mismatches);
      $display("FIGURE top_%s_seconds_nds_before_clean_after %0d %0d", name, nds_before,
               clean_after);
      if (change_frame == 0 || seen_lop == 0 || nds_before == 0 || clean_after == 0)
        defer("the plan did not bring member 3 through LOP-V and the change");
      for (int unsigned m = 0; m < 3; m++)
      if (lpi.trib[4*GROUP+m].state != P_NORM)
        defer($sformatf("model: new VT2 %0d not in NORM at the end", 4 * GROUP + m));
      end_deferred();
    endtask
  endclass

  // Low-order path defects of two STS-1s against the monitor model, compared
  // in every frame from frame 40, once both models and the design have
  // settled. STS pointers are 0 and every V5 lies in tributary byte 0 to 13 of
  // its frame, so that no V5, J2 or K4 is sent after the poll in row 8.
  class test_lo_defects extends fzo_tb_path_test;
    fzo_tb_lpi_model lpi;
    lpm_model        lpm;
    int unsigned     watch   [$];
    int unsigned     first_check;
    int unsigned     compared;
    int unsigned     mismatches;

    function new(fzo_tb_env env);
      super.new(env, "lo_defects");
      lpi         = new();
      lpm         = new();
      first_check = 40;
    endfunction

    function fzo_tb_trib trib(int unsigned index);
      return env.src.path[index/TRIBS_PER_SLOT].trib[index%TRIBS_PER_SLOT];
    endfunction

    // VT-structured path in both models, its tributaries at spread VT
    // pointers with label 010
    function void monitor_vt_path(fzo_tb_path p);
      lpi.add(p);
      p.lo_log_all = 1;
      foreach (p.trib[k]) begin
        fzo_tb_trib t = p.trib[k];
        t.ptr     = (k % 4) * t.size + (5 * k) % 14;
        t.ptr_old = t.ptr;
        t.label   = 3'b010;
        lpm.cfg_of(t.index).exp_label = 3'b010;
      end
    endfunction

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      int unsigned mixed[VT_GROUPS] = '{0, 1, 2, 0, 1, 3, 2};
      fzo_tb_path  p;
      p = env.src.add_path(0, 1, 0);
      p.set_vt(vt15, 0);
      p = env.src.add_path(1, 1, 0);
      p.set_vt(mixed, 0);
      for (int unsigned s = 2; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      lpm.sdh = sdh;
      for (int unsigned s = 0; s < 2; s++) monitor_vt_path(env.src.path[s]);
      lpm.cfg_of(5).erdi_en  = 1;
      lpm.cfg_of(29).nim     = 1;
      lpm.cfg_of(30).nim     = 1;
      watch = '{0, 1, 2, 3, 4, 5, 28, 29, 30, 32, 36};
    endfunction

    task config_paths();
      foreach (lpi.path[s]) begin
        fzo_tb_path p = env.src.path[s];
        env.apb.write(U_LPI, LPI_SLOT + s, p.slot_word());
        foreach (p.trib[k])
        env.apb.write(U_LPM, LPM_CFG + 32 * s + k, lpm.cfg_of(p.trib[k].index).word());
      end
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      case (number)
        44: begin
          trib(0).label  = 3'b000;
          trib(1).label  = 3'b011;
          trib(2).rdi    = 1;
          trib(3).rfi    = 1;
          trib(4).k4     = 8'b0000_1100;
          trib(5).k4     = 8'b0000_1100;
          trib(28).label = 3'b111;
          trib(29).label = 3'b111;
          trib(30).label = 3'b000;
          trib(32).rdi   = 1;
        end
        90: begin
          trib(0).label = 3'b010;
          trib(2).rdi   = 0;
          trib(3).rfi   = 0;
          trib(5).k4    = 8'b0000_0000;
          trib(32).rdi  = 0;
        end
        default: ;
      endcase
      foreach (src.path[h])
      if (src.path[h].lo_vt) foreach (src.path[h].trib[k]) src.path[h].trib[k].bip_flip = ($urandom_range(99, 0) < 10);
    endfunction

    // Marks that the low-order pointer interpreter gives a tributary byte
    function fzo_pkg::fzo_lane_mark_t marks(int unsigned h, fzo_tb_lo_event e);
      fzo_pkg::fzo_lane_mark_t   m = '0;
      fzo_tb_trib_model t = lpi.trib[e.index];
      m.trib         = fzo_pkg::fzo_trib_t'(e.index);
      if (env.src.path[h].trib.exists(e.index % TRIBS_PER_SLOT)) begin
        int unsigned kind = env.src.path[h].trib[e.index%TRIBS_PER_SLOT].kind;
        m.lo_type = (kind == KIND_TU3) ? fzo_pkg::TRIB_TU3 : fzo_pkg::fzo_trib_type_e'(kind);
      end
      m.vbyte        = e.vbyte;
      m.vbyte_idx    = e.vbyte ? 2'(lpi.mf[h].cur_phase) : 2'd0;
      m.vt_spe       = e.spe;
      m.lo_start     = e.start;
      m.lo_inc       = e.inc;
      m.lo_dec       = e.dec;
      m.ptr_state    = fzo_pkg::PTR_NORM;
      m.lo_ptr_state = t.pend ? fzo_pkg::PTR_LOP : lpi.mf[h].lom ? fzo_pkg::PTR_AIS : fzo_pkg::fzo_ptr_state_e'(t.state);
      m.lo_srv_fail  = m.lo_ptr_state != fzo_pkg::PTR_NORM;
      return m;
    endfunction

    // Logged bytes of the frame through both models, records to on_record
    int unsigned record_frame;

    function void feed(int unsigned number);
      foreach (lpi.path[h]) begin
        fzo_tb_path p = env.src.path[h];
        while (p.lo_log.size() > 0 && p.lo_log[0].frame <= int'(number)) begin
          fzo_tb_lo_event e = p.lo_log.pop_front();
          // with line errors the models take the byte as received
          if (env.keep_frames && (e.key >= 0 || e.key == LO_EV_H4) && env.frame_of.exists(e.frame))
            e.value = env.frame_of[e.frame].plain[e.pos];
          if (e.key >= 0) begin
            lpm_report_t report;
            record_frame = e.frame;
            if (lpm.byte_in(marks(h, e), e.value, 0, report)) on_record(report);
            on_byte(e.index);
          end
          lpi.event_in(h, e, number);
        end
      end
    endfunction

    virtual function void on_record(lpm_report_t report);
    endfunction

    virtual function void on_byte(int unsigned t);
    endfunction

    task per_frame(int unsigned number);
      feed(number);
      if (number >= first_check) check_status(number);
    endtask

    task check_status(int unsigned number);
      foreach (watch[i]) begin
        int unsigned t = watch[i];
        bit   [31:0] value;
        bit   [31:0] model_value = lpm.rec_of(t).status();
        env.apb.read(U_LPM, LPM_STATUS + 32 * (t / TRIBS_PER_SLOT) + t % TRIBS_PER_SLOT, value);
        compared++;
        if (env.verbose) $display("frame %0d: tributary %0d status %08h, model %08h", number, t, value, model_value);
        if (value != model_value) begin
          mismatches++;
          defer($sformatf("frame %0d: tributary %0d status reads %08h, model %08h", number, t,
                          value, model_value));
        end
      end
    endtask

    task run();
      start(0, 0);
      poll_frames(0, frames);
      $display("FIGURE top_%s_words_compared %0d", name, compared);
      $display("FIGURE top_%s_mismatches %0d", name, mismatches);
      if (!lpm.rec_of(0).label_ok || !lpm.rec_of(1).plm || !lpm.rec_of(2).label_ok)
        defer("the model did not reach the states the test is written for");
      end_deferred();
    endtask
  endclass

  // AIS-V on the drop bus against the model's AIS actions. A tributary in
  // AIS-V at the source, one with invalid pointers until frame 40 (LOP-V
  // from acquisition) and an STS-1 whose H4 is held for twelve frames (LOM)
  // while its VT pointers keep moving. The
  // sink compares every tributary byte outside AIS-V strictly, and every V1
  // and V2 pair with the action of the model's records.
  class test_lo_ais extends test_lo_defects;
    fzo_tb_ais_track act_track[int unsigned];
    fzo_tb_ais_track src_track[int unsigned];
    longint          lag;
    int unsigned     words_checked;
    int unsigned     ais_words;
    int unsigned     faults;
    int unsigned     actions;

    function new(fzo_tb_env env);
      super.new(env);
      name        = "lo_ais";
      first_check = 28;
    endfunction

    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      int unsigned mixed[VT_GROUPS] = '{0, 1, 2, 0, 1, 3, 2};
      int unsigned vt2[VT_GROUPS] = '{default: 1};
      fzo_tb_path  p;
      p = env.src.add_path(0, 1, 20);
      p.set_vt(vt15, 10);
      p = env.src.add_path(1, 1, 60);
      p.set_vt(mixed, 30);
      p = env.src.add_path(2, 1, 100);
      p.set_vt(vt2, 5);
      for (int unsigned s = 3; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      lpm.sdh = sdh;
      for (int unsigned s = 0; s < 3; s++) begin
        lpi.add(env.src.path[s]);
        foreach (env.src.path[s].trib[k]) begin
          int unsigned t = env.src.path[s].trib[k].index;
          act_track[t] = new();
          src_track[t] = new();
        end
      end
      watch.delete();
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      longint now = env.vif.cycle;
      case (number)
        28: trib(5).ais = 1;
        40: begin
          trib(5).ais      = 0;
          trib(5).ndf_next = trib(5).ptr;
        end
        default: ;
      endcase
      // the source's own AIS-V reaches the drop bus without any action
      foreach (src_track[t])
      src_track[t].note(trib(t).ais, now, now + 6 * longint'(env.frame_cycles));

      if (number < 40) trib(6).word_override = 16'h0000;
      if (number >= 32 && number < 44) src.path[2].h4_force = 0;
      else src.path[2].h4_force = -1;
      if (number >= 32 && number < 56 && number % 8 == 0) begin
        trib(56).just_next = JUST_INC;
        trib(57).just_next = JUST_DEC;
      end
      if (number == 40) trib(58).ndf_next = 40;
      if (number >= 24 && number % 16 == 8) begin
        trib(1).just_next  = JUST_INC;
        trib(30).just_next = JUST_DEC;
      end
    endfunction

    // AIS action of the record
    function void on_record(lpm_report_t report);
      bit     act = trib_action(report.defect, report.prov, sdh);
      longint start = env.start_of[record_frame];
      if (act_track[report.chan].value != int'(act)) actions++;
      act_track[report.chan].note(act, start, start + lag);
    endfunction

    task per_frame(int unsigned number);
      fzo_tb_drop_lo lo[$];
      feed(number);
      foreach (env.sink.head[h]) if (env.sink.head[h].lo != null) lo.push_back(env.sink.head[h].lo);
      foreach (lo[i]) begin
        while (lo[i].words.size() > 0 && lo[i].words[0].cycle <= env.vif.cycle) begin
          fzo_tb_lo_word w = lo[i].words.pop_front();
          int            act = act_track[w.trib].expect_at(w.cycle, 0, 0);
          int            src = src_track[w.trib].expect_at(w.cycle, 0, 0);
          if (number < first_check) continue;
          words_checked++;
          if (w.ais) ais_words++;
          if (act == 1 && !w.ais) begin
            faults++;
            defer($sformatf("frame %0d: tributary %0d V1 and V2 not AIS-V at cycle %0d, model action since cycle %0d",
                            number, w.trib, w.cycle, act_track[w.trib].late[$]));
          end
          if (act == 0 && src == 0 && w.ais) begin
            faults++;
            defer($sformatf("frame %0d: tributary %0d AIS-V at cycle %0d, model action ended by cycle %0d",
                            number, w.trib, w.cycle, act_track[w.trib].late[$]));
          end
        end
      end
    endtask

    task run();
      lag = 3 * longint'(env.frame_cycles);
      start(1, 0);
      foreach (env.sink.head[h]) if (env.sink.head[h].lo != null) env.sink.head[h].lo.keep_words = 1;
      poll_frames(0, frames);
      report_ais();
      end_deferred();
    endtask

    function void report_ais();
      int unsigned bytes = 0;
      int unsigned ais_bytes = 0;
      int unsigned entries = 0;
      int unsigned silent = 0;
      int unsigned stuck = 0;
      foreach (env.sink.head[h]) begin
        fzo_tb_drop_lo lo = env.sink.head[h].lo;
        if (lo == null) continue;
        foreach (lo.trib[k]) begin
          fzo_tb_drop_trib t = lo.trib[k];
          bytes += t.bytes_checked;
          ais_bytes += t.ais_bytes;
          entries += t.ais_entries;
          if (t.bytes_checked == 0) silent++;
          if (t.ais || !t.sync) stuck++;
        end
      end
      $display("FIGURE top_%s_trib_bytes_checked %0d", name, bytes);
      $display("FIGURE top_%s_trib_ais_bytes %0d", name, ais_bytes);
      $display("FIGURE top_%s_trib_ais_entries %0d", name, entries);
      $display("FIGURE top_%s_pointer_words_checked %0d", name, words_checked);
      $display("FIGURE top_%s_pointer_words_ais %0d", name, ais_words);
      $display("FIGURE top_%s_model_action_changes %0d", name, actions);
      $display("FIGURE top_%s_faults %0d", name, faults);
      if (silent != 0) defer($sformatf("%0d tributaries had no byte checked", silent));
      if (stuck != 0) defer($sformatf("%0d tributaries not followed again at the end", stuck));
      if (ais_words == 0 || entries == 0) defer("no AIS-V reached the drop bus after settling");
    endfunction
  endclass


  // AIS-V on the drop bus from TIM-V, UNEQ-V and PLM-V under every AIS
  // choice of the tributary configuration, on path terminations and
  // monitors, and from choices changed in service. A record at the V3 of
  // multiframe m sets or ends the action from the byte after that V3, so the
  // V1 and V2 of multiframe m + 1, three frames later, are the first pointer
  // word that shows it. A scrub record can carry a new defect before the V3
  // does, so every label tributary has its V5 between V2 and V3 and every
  // trace tributary its J2, and a choice is written after the V2 of its
  // tributary. No pointer word then falls between the change and the V3
  // record. Every V1 and V2 pair on the drop bus from frame 28 is compared
  // with the record before it, and the monitor status of the planned
  // tributaries with the monitor model from frame 40.
  class test_lo_ais_poh extends test_lo_defects;
    localparam int unsigned LPM_EXP_J2 = 'h10000;
    localparam int unsigned WORD_CHECK = 28;
    localparam int unsigned LABEL_ON = 32;
    localparam int unsigned LABEL_OFF = 96;
    localparam int unsigned TRACE_START = 24;
    localparam int unsigned TIM_HOLD = 8;

    // Tributary plan: label or trace, NIM, AIS choice
    typedef struct {
      int unsigned trib;
      int unsigned defect;
      bit          nim;
      int unsigned choice;
    } plan_t;

    localparam int unsigned TIM = 0;
    localparam int unsigned UNEQ = 1;
    localparam int unsigned PLM = 2;

    plan_t       plan       [$];
    byte_t       trace_x    [$];
    byte_t       trace_y    [$];

    // Configuration changes in service: tributary, earliest frame, the
    // choice of one defect or TIM disabled
    typedef struct {
      int unsigned trib;
      int unsigned frame;
      int unsigned defect;
      int unsigned choice;
      bit          tim_off;
    } change_t;

    change_t          change_q   [$];
    int               tim_since;
    bit               tim_ended;

    fzo_tb_trib_act_t act_q      [int unsigned][$];
    fzo_tb_trib_act_t act_now    [int unsigned];
    fzo_tb_trib_act_t act_prev   [int unsigned];
    int unsigned      last_v3    [int unsigned];
    bit               drop_ais   [int unsigned];
    int unsigned      starts     [int unsigned];
    int unsigned      ends       [int unsigned];
    int unsigned      ais_of     [int unsigned];
    int unsigned      words_checked;
    int unsigned      ais_words;
    int unsigned      withheld;
    int unsigned      faults;
    int unsigned      late_changes;

    function new(fzo_tb_env env);
      byte_t t16[16];
      super.new(env);
      name        = "lo_ais_poh";
      first_check = 40;
      tim_since   = -1;
      make_trace16("VT TRACE X", t16);
      foreach (t16[i]) trace_x.push_back(t16[i]);
      make_trace16("VT TRACE Y", t16);
      foreach (t16[i]) trace_y.push_back(t16[i]);
    endfunction

    // Label tributaries have their V5 in bytes 0 to 13 after V2 (VT pointer
    // below 14), trace tributaries their J2 there (VT1.5 pointer 78 to 91),
    // as monitor_vt_path spreads the pointers. 32 is a VT2 and 36 a VT6.
    function void provision();
      int unsigned mixed[VT_GROUPS] = '{0, 1, 2, 0, 1, 3, 2};
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      fzo_tb_path  p;
      p = env.src.add_path(0, 1, 0);
      p.set_vt(vt15, 0);
      p = env.src.add_path(1, 1, 0);
      p.set_vt(mixed, 0);
      for (int unsigned s = 2; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 40 + s));
      lpi.sdh = sdh;
      lpm.sdh = sdh;
      for (int unsigned s = 0; s < 2; s++) monitor_vt_path(env.src.path[s]);

      plan = '{
          '{0, UNEQ, 0, 0},
          '{4, UNEQ, 0, 1},
          '{8, UNEQ, 0, 2},
          '{24, UNEQ, 0, 3},
          '{32, UNEQ, 0, 2},
          '{12, PLM, 0, 0},
          '{16, PLM, 0, 1},
          '{20, PLM, 1, 2},
          '{36, PLM, 0, 0},
          '{3, TIM, 0, 0},
          '{7, TIM, 0, 1},
          '{11, TIM, 0, 2},
          '{15, TIM, 0, 3},
          '{19, TIM, 1, 2},
          '{23, TIM, 0, 2},
          '{27, TIM, 0, 2}
      };
      foreach (plan[i]) begin
        lpm_cfg c = lpm.cfg_of(plan[i].trib);
        c.nim = plan[i].nim;
        case (plan[i].defect)
          TIM: begin
            c.tim_ais = 2'(plan[i].choice);
            // 23 sends a wrong trace with TIM disabled, 27 the expected one
            c.tim_en  = (plan[i].trib != 23);
            foreach (c.exp_trace[b]) c.exp_trace[b] = trace_x[b];
          end
          UNEQ: c.uneq_ais = 2'(plan[i].choice);
          default: c.plm_ais = 2'(plan[i].choice);
        endcase
        watch.push_back(plan[i].trib);
      end

      // in service: PLM of 16 from never to always and back, UNEQ of 24
      // from the default to never
      change_q = '{'{16, 64, PLM, 2, 0}, '{24, 72, UNEQ, 1, 0}, '{16, 80, PLM, 1, 0}};
    endfunction

    task config_paths();
      super.config_paths();
      foreach (plan[i]) begin
        int unsigned t = plan[i].trib;
        if (plan[i].defect != TIM) continue;
        for (int unsigned w = 0; w < 4; w++)
        env.apb.write(U_LPM, LPM_EXP_J2 + 4 * t + w, {trace_x[4*w], trace_x[4*w+1],
                                                       trace_x[4*w+2], trace_x[4*w+3]});
      end
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      foreach (plan[i]) begin
        fzo_tb_trib tr = trib(plan[i].trib);
        if (plan[i].defect == TIM) begin
          if (number != TRACE_START) continue;
          tr.j2_trace = (plan[i].trib == 27) ? trace_x : trace_y;
          tr.j2_index = 0;
        end else if (number == LABEL_ON) begin
          tr.label = (plan[i].defect == UNEQ) ? 3'b000 : 3'b011;
        end else if (number == LABEL_OFF) begin
          tr.label = 3'b010;
        end
      end
    endfunction

    // The design's AIS action must have been raised for exactly these
    // tributaries: UNEQ and TIM by default in SDH only, PLM by default in
    // both standards, never with choice 1 or on a monitor, always with 2
    function bit plan_ais(int unsigned t);
      case (t)
        8, 32, 12, 36, 16, 11: return 1;
        0, 24, 3, 15: return sdh;
        default: return 0;
      endcase
    endfunction

    function void on_record(lpm_report_t report);
      fzo_tb_trib_act_t a;
      a.frame = record_frame;
      a.due   = env.start_of[record_frame] + 2 * longint'(env.frame_cycles);
      a.act   = trib_action(report.defect, report.prov, sdh);
      a.cause = trib_poh_cause(report.defect, report.prov, sdh);
      a.poh   = {report.defect[fzo_pkg::DEF_LP_PLM], report.defect[fzo_pkg::DEF_LP_UNEQ],
                 report.defect[fzo_pkg::DEF_LP_TIM]};
      a.prov  = report.prov;
      act_q[report.chan].push_back(a);
      last_v3[report.chan] = record_frame;
    endfunction

    task per_frame(int unsigned number);
      super.per_frame(number);
      check_words(number);
      plan_tim_end(number);
      apply_changes(number);
    endtask

    // Every pointer word of the drop bus against the action of the record
    // before it
    task check_words(int unsigned number);
      foreach (env.sink.head[h]) begin
        fzo_tb_drop_lo lo = env.sink.head[h].lo;
        if (lo == null) continue;
        while (lo.words.size() > 0 && lo.words[0].cycle <= env.vif.cycle) begin
          fzo_tb_lo_word w = lo.words.pop_front();
          int unsigned   t = w.trib;
          if (act_q.exists(t))
            while (act_q[t].size() > 0 && act_q[t][0].due <= w.cycle) begin
              if (act_now.exists(t)) act_prev[t] = act_now[t];
              act_now[t] = act_q[t].pop_front();
            end
          if (number < WORD_CHECK || !act_now.exists(t)) continue;
          compare_word(w, act_now[t], number);
        end
      end
    endtask

    function void compare_word(fzo_tb_lo_word w, fzo_tb_trib_act_t a, int unsigned number);
      int unsigned t = w.trib;
      int unsigned seen_frame;
      words_checked++;
      if (w.ais) begin
        ais_words++;
        ais_of[t] = ais_of.exists(t) ? ais_of[t] + 1 : 1;
      end
      if (a.poh != 0 && a.cause == 0 && !w.ais) begin
        withheld++;
        fzo_tb_cov_pkg::trib_ais_withheld++;
      end
      if (w.ais != a.act) begin
        faults++;
        defer($sformatf("frame %0d: tributary %0d pointer word AIS-V %0d at cycle %0d, model action %0d from the V3 of frame %0d (defects %03b, provisioning %02h)",
                        number, t, w.ais, w.cycle, a.act, a.frame, a.poh, a.prov));
      end
      if (drop_ais.exists(t) && drop_ais[t] != w.ais && w.ais == a.act) begin
        // the first word of the new state lies three frames after the record
        seen_frame = frame_at(env, w.cycle);
        $display("top_%s: tributary %0d AIS-V %s in frame %0d, model frame %0d", name, t,
                 w.ais ? "starts" : "ends", seen_frame, a.frame + 3);
        if (seen_frame != a.frame + 3) begin
          late_changes++;
          defer($sformatf("tributary %0d AIS-V %s in frame %0d, model frame %0d", t,
                          w.ais ? "starts" : "ends", seen_frame, a.frame + 3));
        end
        if (w.ais) begin
          starts[t] = starts.exists(t) ? starts[t] + 1 : 1;
          if (a.cause[0]) fzo_tb_cov_pkg::trib_ais_tim++;
          if (a.cause[1]) fzo_tb_cov_pkg::trib_ais_uneq++;
          if (a.cause[2]) fzo_tb_cov_pkg::trib_ais_plm++;
        end else begin
          ends[t] = ends.exists(t) ? ends[t] + 1 : 1;
          fzo_tb_cov_pkg::trib_ais_poh_ends++;
        end
        // a change with the same defects as the record before came from the
        // choice written in service
        if (a.poh != 0 && act_prev.exists(t) && act_prev[t].poh == a.poh && act_prev[t].prov != a.prov)
          fzo_tb_cov_pkg::trib_ais_by_choice++;
      end
      drop_ais[t] = w.ais;
    endfunction

    // TIM is ended by disabling it, once the model has held it for a while
    task plan_tim_end(int unsigned number);
      if (tim_ended) return;
      if (tim_since < 0 && lpm.rec_of(11).tim) tim_since = number;
      if (tim_since < 0 || number < tim_since + TIM_HOLD) return;
      foreach (plan[i]) if (plan[i].defect == TIM && plan[i].trib != 23 && plan[i].trib != 27)
        change_q.push_back('{plan[i].trib, number, TIM, 0, 1});
      tim_ended = 1;
      $display("FIGURE top_%s_tim_model_frames %0d %0d", name, tim_since, number);
    endtask

    // A change is written after the V2 of its tributary, in the frame three
    // frames after its last V3
    task apply_changes(int unsigned number);
      change_t keep[$];
      foreach (change_q[i]) begin
        change_t c = change_q[i];
        lpm_cfg  cfg = lpm.cfg_of(c.trib);
        if (number < c.frame || !last_v3.exists(c.trib) || number != last_v3[c.trib] + 3) begin
          keep.push_back(c);
          continue;
        end
        if (c.tim_off) cfg.tim_en = 0;
        else if (c.defect == TIM) cfg.tim_ais = 2'(c.choice);
        else if (c.defect == UNEQ) cfg.uneq_ais = 2'(c.choice);
        else cfg.plm_ais = 2'(c.choice);
        env.apb.write(U_LPM, LPM_CFG + 32 * (c.trib / TRIBS_PER_SLOT) + c.trib % TRIBS_PER_SLOT,
                      cfg.word());
        $display("top_%s: tributary %0d configuration %08h written in frame %0d", name, c.trib,
                 cfg.word(), number);
      end
      change_q = keep;
    endtask

    task run();
      start(1, 0);
      foreach (env.sink.head[h]) if (env.sink.head[h].lo != null) env.sink.head[h].lo.keep_words = 1;
      poll_frames(0, frames);
      report_poh();
      end_deferred();
    endtask

    function void report_poh();
      $display("FIGURE top_%s_status_words_compared %0d", name, compared);
      $display("FIGURE top_%s_pointer_words_checked %0d", name, words_checked);
      $display("FIGURE top_%s_pointer_words_ais %0d", name, ais_words);
      $display("FIGURE top_%s_pointer_words_withheld %0d", name, withheld);
      $display("FIGURE top_%s_faults %0d %0d", name, faults, late_changes);
      foreach (plan[i]) begin
        int unsigned t = plan[i].trib;
        int unsigned s = starts.exists(t) ? starts[t] : 0;
        int unsigned e = ends.exists(t) ? ends[t] : 0;
        int unsigned n = ais_of.exists(t) ? ais_of[t] : 0;
        $display("FIGURE top_%s_trib_%0d_drop_ais_starts_ends_words %0d %0d %0d", name, t, s, e, n);
        if (plan_ais(t) && (s == 0 || e == 0))
          defer($sformatf("tributary %0d: AIS-V should start and end on the drop bus, seen %0d and %0d times",
                          t, s, e));
        if (!plan_ais(t) && n != 0)
          defer($sformatf("tributary %0d: %0d pointer words in AIS-V, none expected from its choices", t, n));
      end
      if (!tim_ended || change_q.size() != 0) defer("the choices and the TIM end were not all written");
      if (withheld == 0) defer("no defect was held without its action");
    endfunction
  endclass

  // STS-1 0 with VT1.5, VT2 and VT6 groups at fixed VT pointers, label 010
  // and its tributaries in both models, the other STS-1s unstructured
  function automatic fzo_tb_path provision_mixed_sts(test_lo_defects test);
    int unsigned types[VT_GROUPS] = '{0, 1, 2, 0, 1, 2, 0};
    fzo_tb_path  p;
    p = test.env.src.add_path(0, 1, 0);
    p.set_vt(types, 0);
    for (int unsigned s = 1; s < test.env.sts_num; s++) void'(test.env.src.add_path(s, 1, 40 + s));
    test.lpi.sdh = test.sdh;
    test.lpm.sdh = test.sdh;
    test.monitor_vt_path(p);
    return p;
  endfunction

  // J2 trace X, then Y, then X again on a VT1.5, a VT2 and a VT6 with TIM
  // enabled and on a VT1.5 without it. Each trace is sent for three whole
  // messages from the first message start after frame 24, when every
  // pointer has been acquired. The monitor status (j2_ok and TIM) is
  // compared with the monitor model in every frame from frame 40, and the
  // accepted trace words of every traced tributary in every frame from 28.
  class test_lo_tim extends test_lo_defects;
    localparam int unsigned LPM_EXP_J2 = 'h10000;
    localparam int unsigned LPM_ACC_J2 = 'h18000;
    localparam int unsigned MESSAGES = 3;

    int unsigned start_frame;
    int unsigned traced [$];
    byte_t       trace_x [$];
    byte_t       trace_y [$];
    int unsigned step [int unsigned];
    int unsigned sent [int unsigned];
    int unsigned last_index [int unsigned];
    bit          tim_seen [int unsigned];
    bit          tim_cleared [int unsigned];
    bit          y_accepted [int unsigned];
    bit          x_again [int unsigned];
    int unsigned trace_words;

    function new(fzo_tb_env env);
      byte_t t16[16];
      super.new(env);
      name        = "lo_tim";
      first_check = 40;
      start_frame = 24;
      make_trace16("VT TRACE X", t16);
      foreach (t16[i]) trace_x.push_back(t16[i]);
      make_trace16("VT TRACE Y", t16);
      foreach (t16[i]) trace_y.push_back(t16[i]);
    endfunction

    function void provision();
      void'(provision_mixed_sts(this));
      traced = '{0, 4, 8, 12};
      foreach (traced[i]) begin
        lpm_cfg c = lpm.cfg_of(traced[i]);
        c.tim_en = (traced[i] != 12);
        foreach (c.exp_trace[b]) c.exp_trace[b] = trace_x[b];
        step[traced[i]] = 0;
        sent[traced[i]] = 0;
        last_index[traced[i]] = 0;
      end
      watch = traced;
    endfunction

    task config_paths();
      super.config_paths();
      foreach (traced[i]) begin
        int unsigned t = traced[i];
        for (int unsigned w = 0; w < 4; w++)
        env.apb.write(U_LPM, LPM_EXP_J2 + 4 * t + w, {trace_x[4*w], trace_x[4*w+1],
                                                       trace_x[4*w+2], trace_x[4*w+3]});
      end
    endtask

    // A new trace starts with the next message once MESSAGES whole ones of
    // the current trace have been sent
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      foreach (traced[i]) begin
        int unsigned t = traced[i];
        fzo_tb_trib  tr = trib(t);
        if (step[t] > 0 && last_index[t] == 15 && tr.j2_index == 0) sent[t]++;
        last_index[t] = tr.j2_index;
        if (number < start_frame || tr.j2_index != 0 || step[t] == 3) continue;
        if (step[t] == 0 || sent[t] == MESSAGES) begin
          tr.j2_trace = (step[t] == 1) ? trace_y : trace_x;
          step[t]++;
          sent[t] = 0;
        end
      end
    endfunction

    task check_traces(int unsigned number);
      foreach (traced[i]) begin
        int unsigned t = traced[i];
        lpm_rec      r = lpm.rec_of(t);
        for (int unsigned w = 0; w < 4; w++) begin
          bit [31:0] value;
          bit [31:0] model_value = r.j2_ok ? {r.j2_acc[4*w], r.j2_acc[4*w+1], r.j2_acc[4*w+2],
                                              r.j2_acc[4*w+3]} : 32'h0;
          env.apb.read(U_LPM, LPM_ACC_J2 + 4 * t + w, value);
          trace_words++;
          if (value != model_value)
            defer($sformatf("frame %0d: tributary %0d accepted J2 word %0d reads %08h, model %08h",
                            number, t, w, value, model_value));
        end
        if (r.tim) tim_seen[t] = 1;
        if (tim_seen.exists(t) && !r.tim && r.j2_ok && r.j2_acc[1] == trace_x[1]) tim_cleared[t] = 1;
        if (r.j2_ok && r.j2_acc[1] == trace_y[1]) y_accepted[t] = 1;
        if (y_accepted.exists(t) && r.j2_acc[1] == trace_x[1]) x_again[t] = 1;
      end
    endtask

    task per_frame(int unsigned number);
      super.per_frame(number);
      if (number >= start_frame + 4) check_traces(number);
    endtask

    task run();
      start(0, 0);
      poll_frames(0, frames);
      $display("FIGURE top_%s_status_words_compared %0d", name, compared);
      $display("FIGURE top_%s_trace_words_compared %0d", name, trace_words);
      foreach (traced[i]) begin
        int unsigned t = traced[i];
        $display("FIGURE top_%s_trib_%0d_y_accepted %0d tim %0d x_again %0d tim_cleared %0d",
                 name, t, y_accepted.exists(t), tim_seen.exists(t), x_again.exists(t),
                 tim_cleared.exists(t));
        if (!y_accepted.exists(t) || !x_again.exists(t))
          defer($sformatf("tributary %0d did not go through X, Y and X in the model", t));
        if (t != 12 && (!tim_seen.exists(t) || !tim_cleared.exists(t)))
          defer($sformatf("tributary %0d did not raise and clear TIM in the model", t));
        if (t == 12 && tim_seen.exists(t)) defer("tributary 12 raised TIM with TIM disabled");
      end
      end_deferred();
    endtask
  endclass
