// =============================================================================
// fzo_tb_test_tx.svh : transmit tests and the add plan
// =============================================================================

  // ===========================================================================
  // Transmit tests
  // ===========================================================================

  typedef class fzo_tb_tx_test;

  // Hands the add source's frame plan to the test
  class fzo_tb_add_plan extends fzo_tb_plan;
    fzo_tb_tx_test test;

    function new(fzo_tb_tx_test test);
      this.test = test;
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      test.add_plan(src, number);
    endfunction
  endclass

  class fzo_tb_tx_test extends fzo_tb_path_test;
    localparam int unsigned LPG_J2_MSG = 'h004;
    localparam int unsigned LPG_J2_COMMIT = 'h008;

    fzo_tb_add_src           add;
    fzo_tb_far_end           far_end;
    fzo_tb_add_plan          add_hook;
    virtual fzo_tb_if        bus;
    bit                      drivers_on;
    bit                      line_loop;
    int unsigned             loop_error_word;
    bit               [31:0] loop_error_mask;
    longint                  loop_words;

    function new(fzo_tb_env env, string name);
      super.new(env, name);
      void'($value$plusargs("tx_loop=%d", line_loop));
    endfunction

    // Transmit-side objects, made before bring-up so the first request is answered
    function void make_tx();
      far_end      = new(env.sts_num, sdh);
      add          = new(env.sts_num, sdh, far_end);
      add_hook     = new(this);
      add.gen.plan = add_hook;
    endfunction

    // Structure of the add stream
    virtual function void add_provision();
      for (int unsigned s = 0; s < env.sts_num; s++) void'(add.add_path(s, 1, 20 + (37 * s) % 740));
    endfunction

    virtual function void add_plan(fzo_tb_line_src src, int unsigned number);
    endfunction

    // Mixed structure: STS-1s, one STS-3c (AU-4 in SDH) and one STS-12c
    function void add_mixed();
      fzo_tb_path p;
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (s % 16 != 1 && s % 4 != 2) void'(add.add_path(s, 1, $urandom_range(20, 760)));
      p = add.add_path(1, 3, $urandom_range(20, 760));
      p = add.add_path(2, 12, $urandom_range(20, 760));
    endfunction

    // VT-structured STS-1 on the add bus, with a J2 trace and a fixed K4 in
    // every tributary. None justifies, so the far end takes each tributary's
    // first pointer after AIS-V and compares every VC with the add side's.
    function void add_vt(int unsigned head, const ref int unsigned types[VT_GROUPS]);
      fzo_tb_path p = add.gen.path[head];
      p.set_vt(types, head % 8);
      far_end.path[head].set_vt(p);
      far_end.path[head].compare_on = 0;
      foreach (p.trib[k]) begin
        fzo_tb_far_trib t = far_end.path[head].trib[k];
        byte_t          trace[16];
        make_trace16($sformatf("ADD %0d.%0d", head, k), trace);
        p.trib[k].j2_trace.delete();
        foreach (trace[i]) p.trib[k].j2_trace.push_back(trace[i]);
        p.trib[k].k4         = 8'h5B;
        p.trib[k].keep_bytes = 1;
        t.source             = p.trib[k];
        t.quick              = 1;
        t.exp_label          = p.trib[k].label;
      end
    endfunction

    // One justification per path every four frames, in a random phase, and
    // away from the ends of the pointer range
    function void justify_all(fzo_tb_line_src src, int unsigned number, int unsigned first);
      if (number < first) return;
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        if (p.ais || (number + h) % 4 != 0) continue;
        if (p.ptr < 10) p.just_next = JUST_INC;
        else if (p.ptr > SPE_POS - 10) p.just_next = JUST_DEC;
        else p.just_next = $urandom_range(0, 1) ? JUST_INC : JUST_DEC;
      end
    endfunction

    // ---- drivers -------------------------------------------------------------------

    task automatic drive_add();
      bit       req_q[$];
      bit       fs_q [$];
      bit [5:0] dcc_q[$];
      bit [2:0] ow_q [$];
      repeat (ADD_LAT) begin
        req_q.push_back(0);
        fs_q.push_back(0);
        dcc_q.push_back('0);
        ow_q.push_back('0);
      end
      forever begin
        bit [31:0] data;
        bit [ 3:0] spe;
        bit [ 3:0] j1;
        bit [ 3:0] v1;
        bit        req;
        bit        fs;
        bit [ 5:0] dcc;
        bit [ 2:0] ow;
        @(negedge env.vif.clk);
        if (add.from_drop && env.vif.drop_valid === 1'b1)
          add.drop_sample(env.vif.drop_fs, env.vif.drop_data, env.vif.drop_spe, env.vif.drop_j1,
                          env.vif.drop_v1);
        req_q.push_back(env.vif.add_req === 1'b1);
        fs_q.push_back(env.vif.add_fs_req === 1'b1 && env.vif.add_req === 1'b1);
        dcc_q.push_back({env.vif.dcc_add_req === 1'b1, 1'b0, env.vif.dcc_add_index});
        ow_q.push_back({env.vif.ow_add_req === 1'b1, env.vif.ow_add_index});
        req           = req_q.pop_front();
        fs            = fs_q.pop_front();
        dcc           = dcc_q.pop_front();
        ow            = ow_q.pop_front();
        bus.add_valid = req;
        if (req) begin
          add.next_word(fs, data, spe, j1, v1);
          bus.add_data = data;
          bus.add_spe  = spe;
          bus.add_j1   = j1;
          bus.add_v1   = v1;
        end
        if (dcc[5]) bus.dcc_add_data = add.dcc_byte(dcc[3:0]);
        if (ow[2]) bus.ow_add_data = add.ow_byte(ow[1:0]);
      end
    endtask

    // Far end on line_tx, and the bit errors of the loopback
    task automatic watch_line();
      forever begin
        @(negedge env.vif.clk);
        bus.line_rx_data = '0;
        if (env.vif.rst_n !== 1'b1) continue;
        if (env.vif.line_tx_valid === 1'b1) begin
          if (loop_error_mask != 0 && loop_words == loop_error_word) begin
            bus.line_rx_data = loop_error_mask;
            loop_error_mask  = '0;
          end
          loop_words++;
          far_end.sample(env.vif.line_tx_data, env.vif.cycle);
          if (far_end.error != "") defer(far_end.error);
        end else if (env.vif.line_tx_valid !== 1'b0) begin
          defer("line_tx_valid unknown out of reset");
        end
      end
    endtask

    // Checks the pointer of every head against the one the add side sent
    int returned_after[int unsigned];
    int last_ais[int unsigned];

    task automatic watch_pointers();
      int unsigned last = 0;
      forever begin
        @(negedge env.vif.clk);
        if (far_end.frames_checked == last) continue;
        last = far_end.frames_checked;
        // H1 and H2 of a line AIS frame are all ones (transmit specification,
        // section 10.5)
        if (far_end.ais_l_now) continue;
        foreach (far_end.path[h]) begin
          fzo_tb_far_path        p = far_end.path[h];
          int unsigned           f = far_end.frame_number - 1;
          int                    a;
          bit             [15:0] sent;
          bit             [15:0] got;
          if (!p.offset_known || !p.compare_on) continue;
          a = int'(f) + p.frame_offset;
          if (a < 0 || !add.sent_ptr.exists(a) || !add.sent_ptr[a].exists(h)) continue;
          sent = add.sent_ptr[a][h];
          if (p.ais_from >= 0 && a >= p.ais_from && a <= p.ais_to) sent = AIS_WORD;
          got = far_end.pointer_of(far_end.prev, h);
          // The generator holds AIS-P until its interpreter has accepted the
          // returning source pointer, three frames or a few more when the
          // source justifies meanwhile (transmit specification, section 6.1)
          if (sent == AIS_WORD) begin
            last_ais[h] = a;
          end else if (last_ais.exists(h) && a <= last_ais[h] + 6 &&
                       !(returned_after.exists(h) && returned_after[h] == last_ais[h])) begin
            if (got == AIS_WORD) continue;
            returned_after[h] = last_ais[h];
          end
          if (sent != got)
            defer($sformatf(
                  "far-end frame %0d path %0d: pointer %04h, add side sent %04h", f, h, got, sent));
        end
      end
    endtask

    task start_tx();
      if (drivers_on) return;
      drivers_on = 1;
      if (tx_vif == null) @(negedge env.vif.clk);
      bus = tx_vif;
      fork
        drive_add();
        watch_line();
        watch_pointers();
      join_none
    endtask

    // Receive line, transmit objects and both timings, in the order the
    // first add request needs them
    task tx_bring_up(bit rx_paths = 1);
      int unsigned seed;
      if ($value$plusargs("tx_seed=%d", seed)) process::self().srandom(seed);
      make_tx();
      add_provision();
      far_end.dcc_on = 1;
      start_tx();
      if (rx_paths) start(0, ppm);
      else bring_up();
    endtask

    // Waits for a number of transmitted frames
    task wait_far_frames(int unsigned count, int unsigned limit_frames = 0);
      int unsigned target = far_end.frames_checked + count;
      longint      limit = env.vif.cycle + longint'(env.frame_cycles) * (count + 4 + limit_frames);
      while (far_end.frames_checked < target) begin
        @(negedge env.vif.clk);
        if (env.vif.cycle > limit)
          env.fail($sformatf(
                   "far end framed %0d of %0d transmitted frames", far_end.frames_checked, target));
      end
    endtask

    // Results every transmit test asks for
    function void check_clean(string where, bit payload = 1);
      if (far_end.b1_viol != 0 || far_end.b2_viol != 0)
        defer(
            $sformatf(
            "%s: far end counted B1 %0d and B2 %0d errors", where, far_end.b1_viol, far_end.b2_viol
            ));
      if (far_end.illegal_ptr != 0)
        defer($sformatf("%s: %0d illegal pointers", where, far_end.illegal_ptr));
      foreach (far_end.path[h]) begin
        fzo_tb_far_path p = far_end.path[h];
        if (p.b3_viol != 0) defer($sformatf("%s: path %0d B3 errors %0d", where, h, p.b3_viol));
        if (payload && p.compare_on && p.spe_matched == 0)
          defer($sformatf("%s: path %0d no SPE compared", where, h));
      end
    endfunction

    // ---- transmit registers ------------------------------------------------------

    task tx_write(int unsigned offset, bit [31:0] data);
      env.apb.write(U_TX, offset, data);
    endtask

    task tx_read(int unsigned offset, output bit [31:0] data);
      env.apb.read(U_TX, offset, data);
    endtask

    // Path record of a head, as in the receive path monitor
    function int unsigned record_of(int unsigned head, int unsigned size);
      return (size == 1) ? head : env.sts_num + head;
    endfunction

    // Concatenation of the add stream for the interpreter instance
    task tx_conc();
      foreach (add.gen.path[h]) begin
        fzo_tb_path       p = add.gen.path[h];
        bit         [2:0] code;
        if (p.size == 1) continue;
        code = (p.size == 3) ? 3'd1 : (p.size == 12) ? 3'd2 : (p.size == 48) ? 3'd3 : 3'd4;
        for (int unsigned g = 0; g < env.sts_num / 3; g++)
        foreach (p.slot[m])
        if (p.slot[m] == g) tx_write(TX_HPI + HPI_CONC + g, {28'b0, 1'b1, code});
      end
    endtask

    // Terminated path with its label and a 16-byte trace
    task tx_terminate(int unsigned head, byte_t c2, string text);
      int unsigned record = record_of(head, far_end.path[head].size);
      byte_t       trace                                             [16];
      make_trace16(text, trace);
      for (int w = 0; w < 4; w++)
        tx_write(TX_HPOH + HPOH_TRACE + 16 * record + w, {
                 trace[4*w], trace[4*w+1], trace[4*w+2], trace[4*w+3]});
      tx_write(TX_HPOH + HPOH_CFG + record, {16'b0, c2, 8'h01});
      far_end.path[head].exp_c2 = c2;
      far_end.path[head].exp_j1.delete();
      foreach (trace[i]) far_end.path[head].exp_j1.push_back(trace[i]);
    endtask

    // Terminated tributary with its label, ERDI choice, extended label and
    // J2 trace, and the overhead the far end expects of it
    task tx_lo_terminate(int unsigned head, int unsigned key, bit [2:0] label, bit erdi,
                         byte_t ext_label, string text);
      fzo_tb_trib_poh poh = new(sdh, label, erdi, ext_label, text);
      int unsigned    t = 32 * head + key;
      for (int w = 0; w < 4; w++)
        tx_write(TX_LPG + LPG_J2_MSG + w, {poh.j2[4*w], poh.j2[4*w+1], poh.j2[4*w+2], poh.j2[4*w+3]});
      tx_write(TX_LPG + LPG_J2_COMMIT, t);
      tx_write(TX_LPG + LPG_TRIB + t, {16'b0, ext_label, 1'b0, erdi, label, 3'b001});
      far_end.path[head].trib[key].model     = poh;
      far_end.path[head].trib[key].exp_label = -1;
    endtask

    // Sets or clears a force bit of a path record
    task tx_force(int unsigned base, int unsigned record, bit value);
      bit [31:0] word;
      tx_read(TX_HPTR + base + record / 32, word);
      word[record%32] = value;
      tx_write(TX_HPTR + base + record / 32, word);
    endtask

    // Waits until the middle of an add frame, so that a force written then
    // applies from the next frame
    task wait_add_frame(int unsigned number);
      while (add.frames < number) @(negedge env.vif.clk);
      env.wait_cycles(env.frame_cycles / 3);
    endtask

    // Far-end state of the first paths and the transmit status, for the
    // failure report
    task report_paths();
      int unsigned        shown = 0;
      bit          [31:0] value;
      foreach (far_end.path[h]) begin
        fzo_tb_far_path p = far_end.path[h];
        if (shown++ == 4) break;
        $display(
            "far-end path %0d: state %s pointer %0d word %04h, %0d SPEs, %0d matched, AIS %0d frames, accepted %0d times, %0d B3 errors",
            h, p.state.name(), p.ptr, far_end.pointer_of(far_end.prev, h), p.spe_count,
            p.spe_matched, p.ais_frames, p.accept_count, p.b3_viol);
        tx_read(TX_HPTR + 'h1000 + h, value);
        $display("  transmit SLOT %0d: %08h", h, value);
        tx_read(TX_HPI + HPI_SLOT + h, value);
        $display("  transmit interpreter slot %0d: %08h", h, value);
      end
      $display("far-end: %0d frames, B1 and B2 running totals %p, K2 %02h, add side %0d frames",
               far_end.frames_checked, far_end.bip_history, far_end.prev[far_end.idx(4, 2, 0)],
               add.frames);
      for (int i = 0; i < 6; i++) begin
        tx_read(TX_HPTR + i, value);
        $display("  transmit register %03h: %08h", i, value);
      end
    endtask

    function void figures();
      int unsigned spes = 0;
      foreach (far_end.path[h]) spes += far_end.path[h].spe_matched;
      $display("FIGURE top_%s_far_frames %0d", name, far_end.frames_checked);
      $display("FIGURE top_%s_spe_matched %0d", name, spes);
    endfunction

    // Every failed check is shown, the first one fails the test at the end
    function void check_fail(string msg);
      $display("CHECK FAILED: %s", msg);
      defer(msg);
    endfunction

    task finish_tx();
      figures();
      if (deferred != "") report_paths();
      if (deferred != "") report_lo();
      end_deferred();
    endtask

    // Multiframe and tributary states of the first VT-structured slots, and
    // the far end's tributaries in NORM per slot
    task report_lo();
      int unsigned shown = 0;
      string       counts = "";
      foreach (far_end.path[h]) begin
        int unsigned norm = 0;
        foreach (far_end.path[h].trib[k]) norm += (far_end.path[h].trib[k].state == FAR_NORM);
        if (far_end.path[h].lo_vt) counts = {counts, $sformatf(" %0d:%0d", h, norm)};
      end
      if (counts != "") $display("far-end tributaries in NORM per slot:%s", counts);
      foreach (far_end.path[h]) begin
        bit    [31:0] value;
        string        states = "";
        if (!far_end.path[h].lo_vt) continue;
        if (shown++ == 4) break;
        tx_read(TX_LPI + LPI_PATH + h, value);
        $display("slot %0d: transmit interpreter PATH %08h", h, value);
        env.apb.read(U_LPI, LPI_PATH + h, value);
        $display("slot %0d: receive interpreter PATH %08h", h, value);
        foreach (far_end.path[h].trib[k]) begin
          tx_read(TX_LPI + LPI_TRIB + 32 * h + k, value);
          states = {states, $sformatf(" %0d:%0d/%08h", k, far_end.path[h].trib[k].state, value)};
        end
        $display("  far-end state / transmit TRIB:%s", states);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Every transmitted byte against the add stream and the overhead rules
  // ---------------------------------------------------------------------------

  class test_tx_model extends fzo_tb_tx_test;
    // VT1.5 only, and VT1.5, VT2 and VT6 groups mixed
    localparam int unsigned VT_HEAD = 8;
    localparam int unsigned MIXED_HEAD = 13;

    function new(fzo_tb_env env);
      super.new(env, "tx_model");
    endfunction

    function void add_provision();
      int unsigned types[VT_GROUPS] = '{default: 0};
      add_mixed();
      add_vt(VT_HEAD, types);
      types = '{0, 1, 2, 1, 0, 2, 1};
      add_vt(MIXED_HEAD, types);
    endfunction

    // Every other tributary terminated, with labels 010, 101, 100 and 011 in
    // turn, ERDI on every third and an extended label of its own
    task configure_lo();
      bit [2:0] labels[4] = '{3'b010, 3'b101, 3'b100, 3'b011};
      foreach (add.gen.path[h]) begin
        if (!add.gen.path[h].lo_vt) continue;
        tx_terminate(h, 8'h02, $sformatf("FZO VT %0d", h));
        foreach (add.gen.path[h].trib[k])
        if ((h + k) % 2 == 0)
          tx_lo_terminate(h, k, labels[(k/2)%4], k % 3 == 0, byte_t'(8'h40 + k),
                          $sformatf("FZO J2 %0d.%0d", h, k));
      end

      // Tributaries are taken over only after the slot mode is written, so
      // every terminated VC sent carries its trace from byte 0.
      foreach (add.gen.path[h])
      if (add.gen.path[h].lo_vt) tx_write(TX_LPI + LPI_SLOT + h, add.gen.path[h].slot_word());
    endtask

    // V5, J2 and K4 against the model, and every VC against the add side
    function void check_lo();
      int unsigned count[8];
      foreach (far_end.path[h])
      foreach (far_end.path[h].trib[k]) begin
        fzo_tb_far_trib t = far_end.path[h].trib[k];
        count[0] += t.v5_compared;
        count[1] += t.v5_wrong;
        count[2] += t.j2_compared;
        count[3] += t.j2_wrong;
        count[4] += t.k4_compared;
        count[5] += t.k4_wrong;
        count[6] += t.vc_matched;
        count[7] += t.payload_errors;
        if (t.bip_viol + t.illegal + t.label_errors != 0)
          defer($sformatf(
                "path %0d tributary %0d: %0d BIP-2 errors, %0d illegal pointers, %0d wrong labels",
                h, k, t.bip_viol, t.illegal, t.label_errors));
        if (t.model != null && (t.v5_compared == 0 || t.j2_compared == 0 || t.k4_compared == 0))
          defer($sformatf("path %0d tributary %0d: terminated, but no V5, J2 or K4 compared", h, k));
        if (t.model == null && t.vc_matched == 0)
          defer($sformatf("path %0d tributary %0d: no VC matched", h, k));
      end
      $display("FIGURE top_%s_lo_poh compared V5 %0d J2 %0d K4 %0d, mismatched V5 %0d J2 %0d K4 %0d",
               name, count[0], count[2], count[4], count[1], count[3], count[5]);
      $display("FIGURE top_%s_vc_matched %0d of %0d", name, count[6], count[6] + count[7]);
      if (count[1] + count[3] + count[5] + count[7] != 0)
        defer($sformatf(
              "far end: %0d V5, %0d J2 and %0d K4 bytes differ from the model, %0d VCs from the add side",
              count[1], count[3], count[5], count[7]));
    endfunction

    function void add_plan(fzo_tb_line_src src, int unsigned number);
      justify_all(src, number, 6);
      if (number == 12) src.path[0].ndf_next = 400;
    endfunction

    // Overhead content of its own, and three terminated paths
    task configure_tx();
      bit [31:0] value;
      far_end.toh_check = 0;
      tx_conc();
      tx_write(TX_TOH + TOH_CFG, 32'h0000_5A00);
      tx_write(TX_TOH + TOH_J0, 32'h0000_0041);
      tx_write(TX_TOH + TOH_APS, 32'h0000_4812);
      tx_write(TX_TOH + TOH_S1, 32'h0000_0004);
      far_end.exp_z0 = 8'h5A;
      far_end.exp_j0 = 8'h41;
      far_end.exp_k1 = 8'h12;
      far_end.exp_k2 = 8'h48;
      far_end.exp_s1 = 8'h04;
      tx_terminate(2, 8'h13, "FZO STS-12C");
      tx_terminate(4, 8'h04, "FZO SLOT 4");
      tx_terminate(5, 8'h02, "FZO SLOT 5");
      configure_lo();
      for (int i = 0; i < 3; i++) tx_write(TX_HPTR + TX_ADD_MISS + i, '0);
      tx_write(TX_LPG + LPG_MARK_COUNT, '0);
      wait_far_frames(2);
      far_end.toh_check = 1;
    endtask

    task run();
      bit [31:0] value;
      tx_bring_up();
      configure_tx();

      // RDI from the start-up of the receive side lasts past its minimum
      wait_far_frames(28);
      far_end.rei_l_sum    = 0;
      far_end.rdi_l_frames = 0;
      foreach (far_end.path[h]) begin
        far_end.path[h].rei_sum    = 0;
        far_end.path[h].rdi_frames = 0;
      end
      wait_far_frames(frames);
      check_clean("end");
      if (far_end.rei_l_sum != 0 || far_end.rdi_l_frames != 0)
        defer($sformatf(
              "clean receive line: REI-L %0d, RDI-L in %0d frames",
              far_end.rei_l_sum,
              far_end.rdi_l_frames
              ));
      foreach (far_end.path[h]) begin
        fzo_tb_far_path p = far_end.path[h];
        if (p.rei_sum != 0 || p.rdi_frames != 0)
          defer($sformatf(
                "path %0d: REI-P %0d, RDI-P in %0d SPEs on a clean receive line",
                h,
                p.rei_sum,
                p.rdi_frames
                ));
        if (p.inc_count + p.dec_count == 0)
          defer($sformatf("path %0d: no justification crossed the transmitter", h));
        if (p.exp_j1.size() != 0 && !p.j1_message_ok(32))
          defer($sformatf("path %0d: J1 bytes %p are not the trace written", h, p.j1_seen));
      end
      if (far_end.path[0].ndf_count != 1)
        defer($sformatf("path 0: %0d NDF seen, the add side sent one", far_end.path[0].ndf_count));
      if (far_end.dcc_checked == 0) defer("no DCC or order-wire byte checked");
      for (int i = 0; i < 3; i++) begin
        tx_read(TX_HPTR + TX_ADD_MISS + i, value);
        if (value != 0)
          defer($sformatf(
                "add front counter %03h is %0d after configuration", TX_ADD_MISS + i, value));
      end
      tx_read(TX_LPG + LPG_MARK_COUNT, value);
      if (value != 0) defer($sformatf("%0d tributary bytes with a V1 mark mismatch", value));
      check_lo();
      finish_tx();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // line_tx looped into line_rx
  // ---------------------------------------------------------------------------

  class test_tx_loop extends fzo_tb_tx_test;
    int unsigned clean_base;
    int unsigned clean_end;
    int unsigned phase_start;
    string       loop_phase;

    // Paths of the path phase, and the stride of the receiver reads
    int unsigned add_ais_path;
    int unsigned add_uneq_path;
    int unsigned force_ais_path;
    int unsigned force_uneq_path;
    int unsigned read_stride;

    // The counts are read at clean_base and must not move until clean_end.
    // The default build checks at add frame 11, the first in which a path
    // that justifies in frame 5 has been accepted and read whole at the far
    // end.
    function new(fzo_tb_env env);
      super.new(env, "tx_loop");
      loop_phase = "clean";
      clean_base = 6;
      clean_end  = 12;
      void'($value$plusargs("loop_phase=%s", loop_phase));
      void'($value$plusargs("clean_base=%d", clean_base));
      void'($value$plusargs("clean_end=%d", clean_end));
      phase_start = clean_end + 1;

      // A 12-slot line has no path 12, so its forced unequipped path is 8,
      // which justifies in the same frames. Its receiver reads one slot of
      // each lane and leaves out slot 5, which takes the bit error.
      add_ais_path    = 7;
      add_uneq_path   = 9;
      force_ais_path  = 11;
      force_uneq_path = (env.sts_num > 12) ? 12 : 8;
      read_stride     = (env.sts_num > 12) ? 13 : 3;
    endfunction

    // AIS-P for four frames and unequipped for twelve from the add bus, in
    // the path phase only
    function void add_plan(fzo_tb_line_src src, int unsigned number);
      bit         path_phase = (loop_phase == "path");
      fzo_tb_path ais_path = src.path[add_ais_path];
      fzo_tb_path uneq_path = src.path[add_uneq_path];
      justify_all(src, number, 4);
      ais_path.ais         = path_phase && number >= phase_start + 1 && number < phase_start + 5;
      uneq_path.unequipped = path_phase && number >= phase_start + 1 && number < phase_start + 13;
      uneq_path.c2         = uneq_path.unequipped ? 8'h00 : 8'h02;
    endfunction

    // Receive counters read back through the host port
    task read_counts(output int unsigned count[3]);
      bit [31:0] value;
      env.apb.read(U_SOH, SOH_B1_VIOL, value);
      count[0] = value;
      env.apb.read(U_SOH, SOH_B2_VIOL, value);
      count[1] = value;
      env.apb.read(U_SOH, SOH_REI_VIOL, value);
      count[2] = value;
    endtask

    task check_receiver(string where, const ref int unsigned base[3], input int unsigned added);
      bit          [31:0] value;
      int unsigned        count [3];
      env.apb.read(U_FRM, FRM_STATUS, value);
      if (value[2:0] != 0 || !value[3]) check_fail($sformatf("%s: framer STATUS %08h", where, value));
      env.apb.read(U_SOH, SOH_STATUS, value);
      if (value[1:0] != 0)
        check_fail($sformatf("%s: AIS-L or RDI-L received, STATUS %08h", where, value));
      read_counts(count);
      for (int i = 0; i < 3; i++)
        if (count[i] != base[i] + added)
          check_fail($sformatf(
                "%s: SOH counter %03h is %0d, expected %0d",
                where,
                SOH_B1_VIOL + 2 * i,
                count[i],
                base[i] + added
                ));
      for (int unsigned s = 0; s < env.sts_num; s += read_stride) begin
        env.apb.read(U_HPM, HPM_STATUS + s, value);
        if (value[31:16] != 0) check_fail($sformatf("%s: path %0d status %08h", where, s, value));
        env.apb.read(U_HPI, HPI_SLOT + s, value);
        if (value[12:10] != 3'(P_NORM))
          check_fail($sformatf("%s: slot %0d pointer record %08h", where, s, value));
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * s, value);
        if (value[15:0] != 0)
          check_fail($sformatf("%s: path %0d B3 count %0d in the last second", where, s, value[15:0]));
      end
    endtask

    task run();
      int unsigned base[3];
      if (!line_loop) env.fail("tx_loop needs +tx_loop=1");
      tx_bring_up(0);
      env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
      far_end.path[force_ais_path].compare_on  = 0;
      far_end.path[force_uneq_path].compare_on = 0;
      far_end.path[add_uneq_path].compare_on   = 0;
      wait_add_frame(clean_base);
      read_counts(base);
      wait_add_frame(clean_end);
      check_receiver("clean", base, 0);
      check_clean("clean");
      case (loop_phase)
        "clean":    ;
        "error":    run_error();
        "path":     run_path();
        "line_ais": run_line_ais();
        default:    env.fail($sformatf("unknown +loop_phase=%s", loop_phase));
      endcase
      finish_tx();
    endtask

    // One bit error in slot 5, row 7, column 41 of the next frame
    task run_error();
      int unsigned base[3];
      int unsigned frame_words = env.sts_num * 810 / 4;
      read_counts(base);
      loop_error_word = loop_words - far_end.words.size() + frame_words +
          (6 * 90 + 40) * env.sts_num / 4 + 1;
      loop_error_mask = 32'h0010_0000;
      wait_add_frame(phase_start + 4);
      check_receiver("one bit error", base, 1);
    endtask

    // AIS-P and unequipped from the add bus, then forced on two more paths,
    // then released
    task run_path();
      bit [31:0] value;
      wait_add_frame(phase_start);
      tx_force(TX_FORCE_AIS, force_ais_path, 1);
      tx_force(TX_FORCE_UNEQ, force_uneq_path, 1);
      wait_add_frame(phase_start + 4);
      env.apb.read(U_HPI, HPI_SLOT + add_ais_path, value);
      if (value[12:10] != 3'(P_AIS))
        check_fail($sformatf("add-side AIS: slot %0d record %08h", add_ais_path, value));
      wait_add_frame(phase_start + 11);
      env.apb.read(U_HPI, HPI_SLOT + force_ais_path, value);
      if (value[12:10] != 3'(P_AIS))
        check_fail($sformatf("forced AIS: slot %0d record %08h", force_ais_path, value));
      env.apb.read(U_HPM, HPM_STATUS + add_uneq_path, value);
      if (!value[16])
        check_fail($sformatf("add-side unequipped: path %0d status %08h", add_uneq_path, value));
      env.apb.read(U_HPM, HPM_STATUS + force_uneq_path, value);
      if (!value[16])
        check_fail($sformatf("forced unequipped: path %0d status %08h", force_uneq_path, value));
      tx_force(TX_FORCE_AIS, force_ais_path, 0);
      tx_force(TX_FORCE_UNEQ, force_uneq_path, 0);

      // The add-side AIS path justifies three frames after its AIS-P ends,
      // which restarts the receiver's count of equal pointers, so it is read
      // late.
      wait_add_frame(phase_start + 14);
      env.apb.read(U_HPI, HPI_SLOT + add_ais_path, value);
      if (value[12:10] != 3'(P_NORM))
        check_fail($sformatf("after add-side AIS: slot %0d record %08h", add_ais_path, value));
      wait_add_frame(phase_start + 21);
      env.apb.read(U_HPI, HPI_SLOT + force_ais_path, value);
      if (value[12:10] != 3'(P_NORM))
        check_fail($sformatf("after forced AIS: slot %0d record %08h", force_ais_path, value));
      env.apb.read(U_HPM, HPM_STATUS + add_uneq_path, value);
      if (value[16])
        check_fail($sformatf("after unequipped: path %0d status %08h", add_uneq_path, value));
      env.apb.read(U_HPM, HPM_STATUS + force_uneq_path, value);
      if (value[16])
        check_fail($sformatf("after unequipped: path %0d status %08h", force_uneq_path, value));
    endtask

    // Line AIS for six frames
    task run_line_ais();
      bit [31:0] value;
      far_end.expect_ais_l = 1;
      tx_write(TX_TOH + TOH_CFG, 32'(1 << TOH_CFG_AIS_L));
      wait_add_frame(phase_start + 6);
      env.apb.read(U_SOH, SOH_STATUS, value);
      if (!value[0]) check_fail($sformatf("forced line AIS: SOH STATUS %08h", value));
      tx_write(TX_TOH + TOH_CFG, 32'h0);
      wait_add_frame(phase_start + 13);
      env.apb.read(U_SOH, SOH_STATUS, value);
      if (value[0]) check_fail($sformatf("after line AIS: SOH STATUS %08h", value));
      if (far_end.ais_l_frames < 6)
        check_fail($sformatf("line AIS sent in %0d frames", far_end.ais_l_frames));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Drop bus looped into the add bus, every pointer justifying
  // ---------------------------------------------------------------------------

  class test_tx_just extends fzo_tb_tx_test;
    function new(fzo_tb_env env);
      super.new(env, "tx_just");
    endfunction

    function void provision();
      for (int unsigned s = 0; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 30 + 7 * s));
    endfunction

    // One direction per path, so the elastic store must follow at the same
    // rate and the add stream justifies about once in four frames too
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number < 4) return;
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        if ((number + h) % 4 != 0) continue;
        if (p.ptr < 10) p.just_next = JUST_INC;
        else if (p.ptr > SPE_POS - 10) p.just_next = JUST_DEC;
        else p.just_next = (h % 2) ? JUST_INC : JUST_DEC;
      end
    endfunction

    function void add_provision();
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        int unsigned slots[$] = '{s};
        add.collector.add_path(s, slots);
        void'(far_end.add_path(s, slots));
      end
      add.from_drop = 1;
    endfunction

    // Generated and received justification counts of the last second
    task check_pjc(ref int unsigned generated);
      for (int unsigned s = 0; s < env.sts_num; s += 5) begin
        bit [31:0] word[4];
        for (int k = 0; k < 4; k++) tx_read(TX_HPTR + TX_PJC + 4 * s + k, word[k]);
        if (word[0] != word[1] || word[3] != 0)
          defer($sformatf(
                "slot %0d justification counts %08h %08h %08h %08h",
                s,
                word[0],
                word[1],
                word[2],
                word[3]
                ));
        generated += word[0][11:0] + word[0][27:16];
      end
    endtask

    task run();
      int unsigned generated = 0;
      int unsigned moves = 0;
      tx_bring_up();
      env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
      wait_far_frames(frames / 2);
      check_pjc(generated);
      wait_far_frames(frames / 2);
      check_pjc(generated);
      if (generated == 0) defer("no generated justification counted");
      check_clean("end");
      $display("FIGURE top_%s_pjc_generated %0d", name, generated);
      foreach (far_end.path[h]) begin
        moves += far_end.path[h].inc_count + far_end.path[h].dec_count;
        if (far_end.path[h].inc_count + far_end.path[h].dec_count == 0)
          defer($sformatf("path %0d: no justification out of the transmitter", h));
      end
      if (moves < env.sts_num * frames / 16)
        defer($sformatf(
              "%0d justifications out of the transmitter on %0d paths in %0d frames",
              moves,
              env.sts_num,
              frames
              ));
      $display("FIGURE top_%s_justifications %0d", name, moves);
      finish_tx();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Release of add-side AIS while the source justifies in the release frame
  // ---------------------------------------------------------------------------

  class test_tx_release extends fzo_tb_tx_test;
    localparam int unsigned FORCE_FRAME = 8;
    localparam int unsigned RELEASE_FRAME = 14;

    function new(fzo_tb_env env);
      super.new(env, "tx_release");
    endfunction

    // Paths 3k+1 are forced to AIS-P and paths 3k+2 to unequipped. Both
    // justify in the release frame and again four frames later.
    function void add_plan(fzo_tb_line_src src, int unsigned number);
      foreach (src.path[h]) begin
        if (h % 3 == 0) continue;
        if (number == RELEASE_FRAME) src.path[h].just_next = (h % 2) ? JUST_INC : JUST_DEC;
        if (number == RELEASE_FRAME + 4) src.path[h].just_next = (h % 2) ? JUST_DEC : JUST_INC;
      end
    endfunction

    task force_all(bit value);
      bit [31:0] ais [2];
      bit [31:0] uneq[2];
      for (int unsigned h = 0; h < env.sts_num; h++) begin
        if (h % 3 == 1) ais[h/32][h%32] = value;
        if (h % 3 == 2) uneq[h/32][h%32] = value;
      end
      for (int i = 0; i < (env.sts_num + 31) / 32; i++) begin
        tx_write(TX_HPTR + TX_FORCE_AIS + i, ais[i]);
        tx_write(TX_HPTR + TX_FORCE_UNEQ + i, uneq[i]);
      end
    endtask

    task run();
      tx_bring_up();
      foreach (far_end.path[h]) begin
        tx_terminate(h, 8'h01, $sformatf("FZO PATH %0d", h));
        if (h % 3 == 1) begin
          far_end.path[h].ais_from = FORCE_FRAME;
          far_end.path[h].ais_to   = RELEASE_FRAME - 1;
        end
        if (h % 3 == 2) begin
          far_end.path[h].skip_from = FORCE_FRAME - 1;
          far_end.path[h].skip_to   = RELEASE_FRAME - 1;
          far_end.path[h].skip_zero = 1;
        end
      end
      wait_add_frame(FORCE_FRAME - 1);
      force_all(1);
      wait_add_frame(RELEASE_FRAME - 1);
      force_all(0);
      wait_far_frames(frames - RELEASE_FRAME);
      check_clean("end");
      foreach (far_end.path[h]) begin
        fzo_tb_far_path p = far_end.path[h];
        // the transmitter sends AIS-P once at start-up, until its interpreter
        // accepts the source pointer
        if (h % 3 == 1 && p.accept_count != 2)
          defer($sformatf(
                "path %0d: pointer accepted %0d times, expected again after forced AIS-P",
                h,
                p.accept_count
                ));
        if (h % 3 != 1 && p.accept_count != 1)
          defer($sformatf("path %0d: pointer accepted %0d times, expected once", h, p.accept_count
                ));
        if (h % 3 != 0 && p.inc_count + p.dec_count == 0)
          defer($sformatf("path %0d: no justification followed after the release", h));
      end
      finish_tx();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // REI reported once per error at unequal rates
  // ---------------------------------------------------------------------------

  class test_tx_rei extends fzo_tb_tx_test;
    function new(fzo_tb_env env);
      super.new(env, "tx_rei");
    endfunction

    task run();
      int unsigned b2_base;
      int unsigned b3_base [int unsigned];
      int unsigned seen_p;
      int unsigned model_p;
      tx_bring_up();
      env.src.protect_ptr = 1;
      foreach (far_end.path[h]) tx_terminate(h, 8'h01, "FZO");
      wait_far_frames(6);
      env.advance(env.vif.cycle);
      b2_base = env.soh.b2_viol;
      foreach (env.hpm.path[h]) b3_base[h] = env.hpm.path[h].b3_viol;
      far_end.rei_l_sum = 0;
      foreach (far_end.path[h]) far_end.path[h].rei_sum = 0;

      env.src.ber = sdh ? 3.0e-5 : 1.0e-5;
      wait_far_frames(frames);
      env.src.ber = 0.0;
      wait_far_frames(8);
      env.advance(env.vif.cycle);
      if (far_end.rei_l_sum != env.soh.b2_viol - b2_base)
        defer($sformatf(
              "REI-L sent %0d, B2 errors received %0d", far_end.rei_l_sum, env.soh.b2_viol - b2_base
              ));
      foreach (env.hpm.path[h]) begin
        seen_p += far_end.path[h].rei_sum;
        model_p += env.hpm.path[h].b3_viol - b3_base[h];
        if (far_end.path[h].rei_sum != env.hpm.path[h].b3_viol - b3_base[h])
          defer($sformatf(
                "path %0d: REI-P sent %0d, B3 errors received %0d",
                h,
                far_end.path[h].rei_sum,
                env.hpm.path[h].b3_viol - b3_base[h]
                ));
      end
      if (env.soh.b2_viol == b2_base || model_p == 0) defer("no B2 or B3 error received");
      $display("FIGURE top_%s_rei_l %0d", name, far_end.rei_l_sum);
      $display("FIGURE top_%s_rei_p %0d", name, seen_p);
      finish_tx();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RDI minimum durations after short defects
  // ---------------------------------------------------------------------------

  class test_tx_rdi extends fzo_tb_tx_test;
    int unsigned defect_frames;
    int unsigned path_frames;
    int unsigned rdi_p_runs[$];
    int unsigned rdi_p_run;

    function new(fzo_tb_env env);
      super.new(env, "tx_rdi");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      src.k2          = (number >= 36 && number < 42) ? 8'h07 : 8'h00;
      src.path[5].ais = (number >= 76 && number < 80);
    endfunction

    // Length of every run of RDI-P on path 5
    task automatic watch_rdi_p();
      int unsigned last = 0;
      forever begin
        @(negedge env.vif.clk);
        if (far_end.path[5].spe_count == last) continue;
        last = far_end.path[5].spe_count;
        if (far_end.path[5].g1_last[3]) rdi_p_run++;
        else if (rdi_p_run > 0) begin
          rdi_p_runs.push_back(rdi_p_run);
          rdi_p_run = 0;
        end
      end
    endtask

    task run();
      int unsigned minimum = sdh ? 1 : 20;
      int unsigned want;
      tx_bring_up();
      tx_terminate(5, 8'h01, "FZO SLOT 5");
      fork
        watch_rdi_p();
      join_none
      for (int unsigned f = 0; f < 110; f++) begin
        env.wait_frame(f);
        env.advance(env.vif.cycle);
        if (env.soh.ais_l) defect_frames++;
        if (f >= 60 && env.hpi.fail[5]) path_frames++;
      end
      wait_far_frames(4);
      // A run may gain or lose a frame to the phase of the receive frame
      // against the transmitted one, except that the minimum is never cut.
      want = (defect_frames > minimum) ? defect_frames : minimum;
      if (far_end.rdi_l_runs.size() == 0 || far_end.rdi_l_runs[$] + (want > minimum) < want ||
          far_end.rdi_l_runs[$] > want + 1)
        defer($sformatf(
              "RDI-L runs %p after an AIS-L of %0d frames, expected %0d",
              far_end.rdi_l_runs,
              defect_frames,
              want
              ));
      want = (path_frames > minimum) ? path_frames : minimum;
      if (rdi_p_runs.size() == 0 || rdi_p_runs[$] + (want > minimum) < want ||
          rdi_p_runs[$] > want + 1)
        defer($sformatf(
              "RDI-P runs %p on path 5 after a failure of %0d frames, expected %0d",
              rdi_p_runs,
              path_frames,
              want
              ));
      $display("FIGURE top_%s_ais_l_frames %0d", name, defect_frames);
      $display("FIGURE top_%s_path_fail_frames %0d", name, path_frames);
      finish_tx();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Core reset alone with the transmitter running
  // ---------------------------------------------------------------------------

  class test_tx_reset extends fzo_tb_tx_test;
    function new(fzo_tb_env env);
      super.new(env, "tx_reset");
    endfunction

    function void add_plan(fzo_tb_line_src src, int unsigned number);
      justify_all(src, number, 4);
    endfunction

    task run();
      bit          [31:0] rdata;
      bit                 err;
      int unsigned        busy = 0;
      tx_bring_up();
      wait_far_frames(14);
      check_clean("before reset");

      // reset in mid-frame, nothing requested or sent meanwhile
      env.wait_cycles(env.frame_cycles / 3);
      env.vif.rst_n = 0;
      repeat (300) begin
        @(negedge env.vif.clk);
        if (env.vif.add_req !== 1'b0 || env.vif.line_tx_valid !== 1'b0 ||
            env.vif.dcc_add_req !== 1'b0 || env.vif.ow_add_req !== 1'b0)
          env.fail("add request or line_tx_valid during core reset");
      end
      @(negedge env.vif.clk);
      env.vif.rst_n = 1;
      env.reset_models();
      env.tick_q.push_back(env.vif.cycle + 2);
      far_end.restart();

      // first access right after the release, then wait out the sweep
      while (1) begin
        env.apb.access(0, reg_addr(U_GLOB, G_ID), '0, rdata, err);
        if (!err) break;
        busy++;
        if (env.vif.add_req === 1'b1 || env.vif.line_tx_valid === 1'b1)
          env.fail("add request or line_tx_valid while the core still answers PSLVERR");
        if (busy > 2000) env.fail("core never left its sweep");
      end
      env.set_mode(sdh);
      foreach (far_end.path[h]) far_end.path[h].ref_q.delete();
      far_end.b1_viol = 0;
      far_end.b2_viol = 0;
      wait_far_frames(3);
      far_end.b1_viol = 0;
      far_end.b2_viol = 0;
      foreach (far_end.path[h]) far_end.path[h].b3_viol = 0;
      wait_far_frames(frames);
      check_clean("after reset");
      $display("FIGURE top_%s_busy_reads %0d", name, busy);
      finish_tx();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Silent add bus: the missing-word count saturates and restarts on a write
  // ---------------------------------------------------------------------------

  class test_tx_add_silent extends fzo_tb_test;
    function new(fzo_tb_env env);
      super.new(env, "tx_add_silent");
    endfunction

    task run();
      bit          [31:0] rdata;
      longint             words;
      int unsigned        wait_frames;
      env.add_silent = 1;
      bring_up();

      // Every word requested after the sweep is missing, 81 in every 100
      // cycles, so the wait holds more than the 16-bit maximum (8 frames at
      // 48 slots, 28 at 12).
      wait_frames = (65536 * 100 / 81) / env.frame_cycles + 2;
      env.wait_cycles(wait_frames * env.frame_cycles);
      words = wait_frames * longint'(env.frame_cycles) * 81 / 100;
      env.apb.read(U_TX, 'h003, rdata);
      if (rdata != 32'h0000_FFFF)
        defer($sformatf("ADD_MISS %0d after about %0d missing words, expected 65535", rdata,
                        words));

      // A write clears it, and one frame later it counts that frame's words
      env.apb.write(U_TX, 'h003, 32'h0);
      env.wait_cycles(env.frame_cycles);
      env.apb.read(U_TX, 'h003, rdata);
      if (rdata < env.frame_cycles * 81 / 100 - 200 || rdata > env.frame_cycles * 81 / 100 + 200)
        defer($sformatf("ADD_MISS %0d one frame after the clear, expected about %0d", rdata,
                        env.frame_cycles * 81 / 100));
      $display("FIGURE top_tx_add_silent_missing_words %0d", words);
      end_deferred();
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Far end and add source against each other, no design output used
  // ---------------------------------------------------------------------------

  class test_tx_selfcheck extends fzo_tb_tx_test;
    bit          lo_vt;
    int unsigned v1_marks;
    int unsigned v1_wrong;

    function new(fzo_tb_env env);
      super.new(env, "tx_selfcheck");
      void'($value$plusargs("lo_vt=%d", lo_vt));
    endfunction

    // With +lo_vt=1 every fourth STS-1 carries mixed VT groups. Path 16
    // stays without, because the source does not restart its tributaries
    // after AIS-P.
    function void add_provision();
      add_mixed();
      if (!lo_vt) return;
      foreach (add.gen.path[h]) begin
        int unsigned types[VT_GROUPS] = '{0, 1, 2, h % 3, 1, 0, 2};
        if (add.gen.path[h].size != 1 || h % 4 != 0 || h == 16) continue;
        add.gen.path[h].set_vt(types, h % 8);
        far_end.path[h].set_vt(add.gen.path[h]);
        foreach (far_end.path[h].trib[k]) far_end.path[h].trib[k].exp_label = 3'b010;
      end
    endfunction

    // A V1 byte is NDF_OFF or NDF_ON with the size bits of its tributary, or
    // all ones, whatever the pointer value.
    function void count_v1_marks();
      foreach (add.v1_mark[at]) begin
        byte_t value = add.frame[at];
        if (!add.v1_mark[at]) continue;
        v1_marks++;
        if (value != 8'hFF && value[7:4] != NDF_OFF && value[7:4] != NDF_ON) v1_wrong++;
      end
    endfunction

    function void add_plan(fzo_tb_line_src src, int unsigned number);
      if (lo_vt && number >= 8 && number % 4 == 0)
        foreach (src.path[h])
        foreach (src.path[h].trib[k])
        if ((number / 4 + h + k) % 4 == 0) src.path[h].trib[k].just_next = (k % 2) ? JUST_INC : JUST_DEC;
      justify_all(src, number, 3);
      if (number == 12) src.path[0].ndf_next = 400;
      if (number >= 20 && number < 24) src.path[16].ais = 1;
      if (number == 24) begin
        src.path[16].ais       = 0;
        src.path[16].just_next = JUST_INC;
      end
    endfunction

    // Payload byte of path 0 to flip. With VT groups it is in SPE column 10
    // and SPE row 1 or later, so that it lies in a VC.
    function int unsigned flip_at();
      int unsigned offset;
      if (!lo_vt) return add.gen.idx(5, 40, 0);
      for (int unsigned row = 1; row < ROWS; row++) begin
        offset = (add.gen.path[0].ptr + row * SPE_COLS + 10) % SPE_POS;
        if (offset < ROW3_POS) break;
      end
      return add.gen.idx(3 + offset / SPE_COLS, 3 + offset % SPE_COLS, 0);
    endfunction

    // The add frame, with B1 and B2 set and scrambled, is what a correct
    // transmitter with a straight pointer path would send.
    function void send_frame(int unsigned number, bit flip);
      add.frames = number;
      add.next_frame();
      count_v1_marks();
      for (int unsigned at = 0; at < add.frame_bytes; at++)
      add.collector.feed(add.frame[at], at % env.sts_num, add.spe_mark[at], add.j1_mark[at],
                         int'(number) - (at < 3 * add.row_bytes));
      if (flip) add.frame[flip_at()] ^= 8'h01;
      for (int unsigned w = 0; w < add.frame_bytes / 4; w++) begin
        bit [31:0] data;
        for (int b = 0; b < 4; b++) begin
          int unsigned at = 4 * w + b;
          data[31-8*b-:8] = (at < 3 * env.sts_num) ? add.frame[at] :
              add.frame[at] ^ scr_seq[(at-3*env.sts_num)%127];
        end
        far_end.sample(data, longint'(number) * env.frame_cycles + w);
      end
    endfunction

    task run();
      make_tx();
      add_provision();
      far_end.dcc_check = 0;
      far_end.toh_check = 0;
      for (int unsigned f = 0; f < frames; f++) begin
        send_frame(f, 0);
        if (far_end.error != "") env.fail(far_end.error);
      end
      if (far_end.frames_checked < frames - 1)
        env.fail($sformatf("far end framed %0d frames", far_end.frames_checked));
      foreach (far_end.path[h]) begin
        fzo_tb_far_path p = far_end.path[h];
        if (p.spe_matched < frames / 2 || p.b3_viol != 0 || p.inc_count + p.dec_count == 0)
          env.fail($sformatf(
                   "path %0d: %0d SPEs matched, B3 errors %0d, %0d justifications",
                   h,
                   p.spe_matched,
                   p.b3_viol,
                   p.inc_count + p.dec_count
                   ));
      end
      if (far_end.path[16].accept_count < 2) env.fail("path 16 not accepted again after AIS");
      if (far_end.illegal_ptr != 0) env.fail("illegal pointer in the source");
      if (lo_vt) check_tributaries();
      figures();

      // One flipped payload byte must be caught. A BIP-2 error shows only in
      // the V5 of the next VC, which for a VT6 is read about 11 frames later.
      for (int unsigned f = frames; f < frames + (lo_vt ? 16 : 3); f++) send_frame(f, f == frames);
      if (far_end.b2_viol != 1 || far_end.error == "")
        env.fail($sformatf(
                 "flipped byte: B2 errors %0d, far-end report '%s'", far_end.b2_viol, far_end.error
                 ));
      if (lo_vt) begin
        int unsigned bip = 0;
        foreach (far_end.path[0].trib[k]) bip += far_end.path[0].trib[k].bip_viol;
        if (bip != 1) env.fail($sformatf("flipped VC byte: %0d BIP-2 errors at the far end", bip));
      end
      $display("flipped byte reported: %s", far_end.error);
    endtask

    // Every tributary read with no fault, and one V1 mark per tributary and
    // superframe, each on a V1 byte
    function void check_tributaries();
      int unsigned tribs = 0;
      int unsigned vcs = 0;
      int unsigned moves = 0;
      foreach (far_end.path[h])
      foreach (far_end.path[h].trib[k]) begin
        fzo_tb_far_trib t = far_end.path[h].trib[k];
        tribs++;
        vcs += t.vc_count;
        moves += t.inc_count + t.dec_count;
        if (t.vc_count < 2 || t.bip_viol + t.illegal + t.label_errors != 0)
          env.fail($sformatf(
                   "path %0d tributary %0d: %0d VCs, %0d BIP-2 errors, %0d illegal pointers, %0d wrong labels",
                   h, k, t.vc_count, t.bip_viol, t.illegal, t.label_errors));
      end
      $display("FIGURE top_%s_tributaries %0d", name, tribs);
      $display("FIGURE top_%s_vc_checked %0d", name, vcs);
      $display("FIGURE top_%s_trib_moves %0d", name, moves);
      $display("FIGURE top_%s_v1_marks %0d", name, v1_marks);
      if (moves == 0) env.fail("no tributary justification seen at the far end");
      if (v1_wrong != 0) env.fail($sformatf("%0d of %0d V1 marks not on a V1 byte", v1_wrong, v1_marks));
      if (v1_marks < tribs * (frames / 4 - 2) || v1_marks > tribs * (frames / 4 + 1))
        env.fail($sformatf("%0d V1 marks for %0d tributaries in %0d frames", v1_marks, tribs, frames));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // line_tx looped into line_rx with VT-structured paths
  // ---------------------------------------------------------------------------

  class test_tx_lo_loop extends fzo_tb_tx_test;
    localparam int unsigned ERROR_SLOT = 2;

    // ---- timing rules --------------------------------------------------------------
    // SPE n of the add stream starts in add frame n or n + 1 and has multiframe
    // phase (n + 3) mod 4, so superframe s has its V1 in SPE 4s + 1, its V2 in
    // SPE 4s + 2 and its V3 in SPE 4s + 3.
    localparam int unsigned SF_FRAMES = 4;
    localparam int unsigned EQUAL_POINTERS = 3;
    localparam int unsigned H4_IN_SEQUENCE = 4;
    localparam int unsigned LABEL_V5 = 5;
    localparam int unsigned RDI_V5_SDH = 5;
    localparam int unsigned RDI_V5_SONET = 10;
    localparam int unsigned SEC_FRAMES = 4;
    localparam int unsigned RFI_CLEAR_SECONDS = 10;
    localparam int unsigned HO_JUST_FIRST = 4;
    localparam int unsigned LO_JUST_FIRST = 2;
    localparam int unsigned FAR_CLEAR_FRAMES = 8;
    // A byte of add frame f has reached the receiver and the far end a third
    // into add frame f + 1, where wait_add_frame returns.
    localparam int unsigned SEEN_LAG = 1;
    localparam bit [31:0] STATUS_RFI = 32'h0080_0000;

    int unsigned clean;
    int unsigned clean_min;
    int unsigned far_ready;
    int unsigned rfi_last;
    int unsigned error_at;
    int unsigned force_at;
    int unsigned release_at;
    int unsigned settled;

    bit           mixed;
    string        lo_phase;
    int unsigned  trib_ais      [$];
    int unsigned  trib_uneq     [$];
    // add frame up to which the receiver may still show RFI of a tributary
    int unsigned  rfi_until     [int unsigned];

    function new(fzo_tb_env env);
      super.new(env, "tx_lo_loop");
      lo_phase = "clean";
      void'($value$plusargs("lo_mix=%d", mixed));
      void'($value$plusargs("lo_phase=%s", lo_phase));
      // +lo_clean moves the clean check later than the computed window only
      void'($value$plusargs("lo_clean=%d", clean_min));
      release_at = '1;
      // AIS on a terminated (slot 0) and a passed (slot 1) tributary.
      // Unequipped only where terminated, because a passed V5 after the
      // release carries the source's parity over bytes that were not sent.
      trib_ais  = '{1, TRIBS_PER_SLOT + 3};
      trib_uneq = '{2, 4 * TRIBS_PER_SLOT + 5};
    endfunction

    // VT1.5 everywhere, or VT1.5, VT2 and VT6 groups mixed in every STS-1
    function void vt_types(int unsigned slot, output int unsigned types[VT_GROUPS]);
      types = '{default: 0};
      if (!mixed) return;
      types = '{0, 1, 2, slot % 3, 1, (slot + 1) % 3, 2};
    endfunction

    function bit terminated(int unsigned slot);
      return slot % 2 == 0;
    endfunction

    function void add_provision();
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        int unsigned types[VT_GROUPS];
        fzo_tb_path  p = add.add_path(s, 1, 20 + (37 * s) % 740);
        vt_types(s, types);
        p.set_vt(types, s % 8);
        far_end.path[s].set_vt(p);
        foreach (far_end.path[s].trib[k]) far_end.path[s].trib[k].exp_label = 3'b010;
        // the RDI-V tributary is read from its first pointer after AIS-V
        if (s == 0) far_end.path[s].trib[trib_ais[0]].quick = 1;
        foreach (trib_uneq[i])
        if (trib_uneq[i] / TRIBS_PER_SLOT == s)
          far_end.path[s].trib[trib_uneq[i]%TRIBS_PER_SLOT].exp_label = -1;
        // Payload is compared only once every tributary has left AIS-V, and
        // never where the tributaries are terminated, because V5 is rebuilt.
        far_end.path[s].compare_on = 0;
      end
    endfunction

    function fzo_tb_trib add_trib(int unsigned index);
      return add.gen.path[index/TRIBS_PER_SLOT].trib[index%TRIBS_PER_SLOT];
    endfunction

    function bit special(int unsigned index);
      return index inside {trib_ais, trib_uneq};
    endfunction

    // Each tributary justifies once in four superframes. The forced ones
    // justify in the release superframe instead.
    function void add_plan(fzo_tb_line_src src, int unsigned number);
      justify_all(src, number, 4);
      if (number >= 8 && number % 4 == 0)
        foreach (src.path[h]) begin
          fzo_tb_path p = src.path[h];
          foreach (p.trib[k]) begin
            if (special(TRIBS_PER_SLOT * h + k) || (number / 4 + h + k) % 4 != 0) continue;
            p.trib[k].just_next = (k % 2) ? JUST_INC : JUST_DEC;
          end
        end
      if (lo_phase == "force" && number == release_at) begin
        add_trib(trib_ais[1]).just_next = JUST_DEC;
        foreach (trib_uneq[i]) add_trib(trib_uneq[i]).just_next = i ? JUST_INC : JUST_DEC;
      end
    endfunction

    // ---- windows -------------------------------------------------------------------

    static function int unsigned later(int unsigned a, int unsigned b);
      return (a > b) ? a : b;
    endfunction

    // Latest add frames of the V2 and the V3 of superframe s
    function int unsigned v2_frame(int unsigned s);
      return SF_FRAMES * s + 3;
    endfunction

    function int unsigned v3_frame(int unsigned s);
      return SF_FRAMES * s + 4;
    endfunction

    // Justifications of the add stream, as justify_all and add_plan make them
    function bit ho_just(int unsigned head, int unsigned frame);
      return frame >= HO_JUST_FIRST && (frame + head) % 4 == 0;
    endfunction

    function bit lo_just(int unsigned index, int unsigned sf);
      if (special(index))
        return lo_phase == "force" && release_at % SF_FRAMES == 0 && sf == release_at / SF_FRAMES &&
            index != trib_ais[0];
      return sf >= LO_JUST_FIRST && (sf + index / TRIBS_PER_SLOT + index % TRIBS_PER_SLOT) % 4 == 0;
    endfunction

    // Reading of the third equal pointer from reading `first` on. A
    // justification word differs from the pointers around it, so the run
    // starts again after it (pointer interpreter, section 5.3).
    function int unsigned ho_accept(int unsigned head, int unsigned first);
      int unsigned at = first;
      for (int unsigned n = first; n < at + EQUAL_POINTERS; n++) if (ho_just(head, n)) at = n + 1;
      return at + EQUAL_POINTERS - 1;
    endfunction

    function int unsigned lo_accept(int unsigned index, int unsigned first);
      int unsigned at = first;
      for (int unsigned s = first; s < at + EQUAL_POINTERS; s++) if (lo_just(index, s)) at = s + 1;
      return at + EQUAL_POINTERS - 1;
    endfunction

    // First superframe read in multiframe by a machine started at SPE s0. It
    // is in IM after the H4 of SPE s0 + 3 (LO pointer, section 4.2), so the
    // first V1 read in IM is in SPE 4s + 1 >= s0 + 4.
    function int unsigned first_read(int unsigned s0);
      return (s0 + H4_IN_SEQUENCE - 1 + SF_FRAMES - 1) / SF_FRAMES;
    endfunction

    // Superframe of the V2 at which the receiver, and the far end, accept
    // tributary `index` after the add stream restarted in add frame `start`
    // with both SLOT registers written by add frame `configured`.
    //  - the transmit HO instance takes three equal pointers from `start`,
    //    the generator sends AIS-P until then, and the receiver takes three
    //    equal pointers after it (transmit specification, section 6.1)
    //  - a SLOT write applies at the first SPE start after it, and an SPE
    //    is marked from the H2 at which its path was accepted
    //  - the first V2 read in IM takes the pending clear of the new
    //    structure without interpreting it (LO pointer, section 8)
    //  - the transmit LO instance then takes three equal pointers, and the
    //    generator sends the source V1 and V2 from the next V1 (transmit
    //    specification, section 8.1)
    //  - the receiver takes three equal pointers from that V1 on
    function int unsigned rx_accept(int unsigned index, int unsigned start,
                                    int unsigned configured);
      int unsigned head = index / TRIBS_PER_SLOT;
      int unsigned tx_ho = ho_accept(head, start);
      int unsigned rx_ho = ho_accept(head, tx_ho + 1);
      int unsigned tx_first = first_read(later(configured + 1, tx_ho));
      int unsigned rx_first = first_read(later(configured + 1, rx_ho));
      int unsigned tx_lo = lo_accept(index, tx_first + 1);
      return lo_accept(index, later(tx_lo + 1, rx_first + 1));
    endfunction

    // The far end reads a pointer frame at the phase-0 SPE after it, and its
    // first whole VC ends at the V5 of the pointer frame after acceptance.
    function int unsigned far_window(int unsigned accept);
      return SF_FRAMES * (accept + 2) + 2 + SEEN_LAG;
    endfunction

    // Five equal labels in the V5 bytes of the pointer frames from `first`
    // on (LO path, section 7.1)
    function int unsigned label_window(int unsigned first);
      return v2_frame(first + LABEL_V5) + SEEN_LAG;
    endfunction

    // A defect of the receiver that gives RDI ends with the record of the V3
    // of superframe `last_bad` (LO path, section 9.1). In SDH the generator
    // holds RDI-V for no further V5 (transmit specification, section 8.5), so
    // the V5 bytes of the pointer frames from last_bad + 1 on carry none, and
    // the receiver clears RDI after five of them (LO path, section 7.3).
    function int unsigned rdi_window(int unsigned last_bad);
      return sdh ? v2_frame(last_bad + 1 + RDI_V5_SDH) + SEEN_LAG : 0;
    endfunction

    // RFI of a tributary is cleared at the close of the tenth second in a row
    // without RDI (correlator specification, section 11.2). The last bad
    // second closes at most one second after `last_bad`. The V5 bytes of the
    // pointer frames that start after the clear carry no RFI-V, and the
    // receiver's RFI filter clears after 5 (SDH) or 10 (SONET) of them.
    function int unsigned rfi_window(int unsigned last_bad);
      int unsigned off = v3_frame(last_bad) + SEC_FRAMES * (1 + RFI_CLEAR_SECONDS);
      int unsigned first = (off - 2) / SF_FRAMES + 1;
      return v2_frame(first + (sdh ? RDI_V5_SDH : RDI_V5_SONET)) + SEEN_LAG;
    endfunction

    // Only a terminated VT1.5 carries RFI-V
    function bit carries_rfi(int unsigned index);
      return terminated(index / TRIBS_PER_SLOT) && add_trib(index).kind == 0;
    endfunction

    // Windows of every tributary after a start. Sets clean (every receiver
    // check), far_ready (every far-end check) and rfi_until.
    function void startup_windows(int unsigned start, int unsigned configured);
      clean     = 0;
      far_ready = 0;
      rfi_last  = 0;
      foreach (add.gen.path[h])
      foreach (add.gen.path[h].trib[k]) begin
        int unsigned index = TRIBS_PER_SLOT * h + k;
        int unsigned accept = rx_accept(index, start, configured);
        far_ready = later(far_ready, far_window(accept));
        clean     = later(clean, later(far_window(accept), label_window(accept)));
        if (terminated(h)) clean = later(clean, rdi_window(accept));
        if (carries_rfi(index)) begin
          rfi_until[index] = rfi_window(accept);
          rfi_last = later(rfi_last, rfi_until[index]);
        end
      end
      clean = later(clean, clean_min);
      $display("FIGURE top_%s_windows start %0d configured %0d far %0d clean %0d rfi %0d", name,
               start, configured, far_ready, clean, rfi_last);
    endfunction

    // ---- registers -----------------------------------------------------------------

    function int unsigned trib_addr(int unsigned index);
      return 32 * (index / TRIBS_PER_SLOT) + index % TRIBS_PER_SLOT;
    endfunction

    // Every STS-1 is terminated, so that B3 covers the tributary bytes the
    // generator changes. Returns the add frame of the last write.
    task configure_lo(output int unsigned configured);
      foreach (add.gen.path[h]) begin
        fzo_tb_path p = add.gen.path[h];
        tx_write(TX_LPI + LPI_SLOT + h, p.slot_word());
        env.apb.write(U_LPI, LPI_SLOT + h, p.slot_word());
        tx_terminate(h, 8'h02, $sformatf("FZO VT %0d", h));
      end
      foreach (add.gen.path[h]) begin
        fzo_tb_path p = add.gen.path[h];
        foreach (p.trib[k]) begin
          int unsigned t = TRIBS_PER_SLOT * h + k;
          if (terminated(h)) tx_write(TX_LPG + LPG_TRIB + trib_addr(t), LPG_TERM | (3'b010 << 3));
          env.apb.write(U_LPM, LPM_CFG + trib_addr(t), 3'b010 << 4);
        end
      end
      configured = add.frames;
    endtask

    task force_trib(int unsigned index, bit [31:0] bits);
      bit [31:0] word = terminated(index / TRIBS_PER_SLOT) ? (LPG_TERM | (3'b010 << 3)) : '0;
      tx_write(TX_LPG + LPG_TRIB + trib_addr(index), word | bits);
    endtask

    // ---- receiver checks -----------------------------------------------------------

    // Pointer state, label and defects of one tributary at the receiver. RDI
    // is left out in SONET, where start-up RDI-V lasts 20 V5 bytes, and RFI
    // until the tributary's RFI window has passed.
    task check_rx_trib(string where, int unsigned index, int unsigned state, bit uneq);
      bit [31:0] value;
      bit [31:0] defects;
      env.apb.read(U_LPI, LPI_TRIB + trib_addr(index), value);
      if (value[12:10] != 3'(state))
        check_fail($sformatf("%s: tributary %0d pointer record %08h, expected state %0d", where, index,
                        value, state));
      if (state != P_NORM) return;
      env.apb.read(U_LPM, LPM_STATUS + trib_addr(index), value);
      defects = value & 32'h0FF8_0000;
      if (!sdh) defects &= ~32'h0F00_0000;
      if (rfi_until.exists(index) && add.frames < rfi_until[index]) defects &= ~STATUS_RFI;
      if (uneq) begin
        if (!value[19]) check_fail($sformatf("%s: tributary %0d status %08h without UNEQ", where, index,
                                        value));
      end else if (defects != 0 || !value[3] || value[2:0] != 3'b010)
        check_fail($sformatf("%s: tributary %0d status %08h", where, index, value));
    endtask

    task check_rx_all(string where);
      for (int unsigned t = 0; t < env.sts_num * TRIBS_PER_SLOT; t += 7) begin
        if (!add.gen.path[t/TRIBS_PER_SLOT].trib.exists(t % TRIBS_PER_SLOT)) continue;
        if (special(t)) continue;
        check_rx_trib(where, t, P_NORM, 0);
      end
    endtask

    // Near-end and far-end block counts of the last second
    task read_trib_pm(int unsigned index, output int unsigned ne, output int unsigned fe);
      bit [31:0] value;
      env.apb.read(U_DCPM, DCPM_TRIB_PM0 + 4 * index, value);
      ne = value[15:0];
      fe = value[31:16];
    endtask

    // ---- far-end checks ------------------------------------------------------------

    function void far_totals(output int unsigned vc, output int unsigned bip,
                             output int unsigned illegal, output int unsigned label,
                             output int unsigned silent);
      vc      = 0;
      bip     = 0;
      illegal = 0;
      label   = 0;
      silent  = 0;
      foreach (far_end.path[h])
      foreach (far_end.path[h].trib[k]) begin
        fzo_tb_far_trib t = far_end.path[h].trib[k];
        vc += t.vc_count;
        bip += t.bip_viol;
        illegal += t.illegal;
        label += t.label_errors;
        if (t.vc_count == 0) silent++;
      end
    endfunction

    function void far_clear();
      foreach (far_end.path[h])
      foreach (far_end.path[h].trib[k]) begin
        fzo_tb_far_trib t = far_end.path[h].trib[k];
        t.vc_count     = 0;
        t.bip_viol     = 0;
        t.illegal      = 0;
        t.label_errors = 0;
        t.rei_sum      = 0;
        t.rdi_run      = 0;
        t.rdi_runs.delete();
      end
    endfunction

    function void compare_passed();
      foreach (far_end.path[h]) begin
        far_end.path[h].compare_on = !terminated(h);
        far_end.path[h].ref_synced = 0;
      end
    endfunction

    function void check_far(string where);
      int unsigned vc, bip, illegal, label, silent;
      int unsigned state_count[far_state_e];
      far_totals(vc, bip, illegal, label, silent);
      foreach (far_end.path[h])
      foreach (far_end.path[h].trib[k]) state_count[far_end.path[h].trib[k].state]++;
      $display("FIGURE top_%s_%s_vc_checked %0d", name, where, vc);
      $display("far-end tributary states at %s: %p", where, state_count);
      if (bip + illegal + label + silent != 0)
        check_fail($sformatf(
              "%s: far end saw %0d BIP-2 errors, %0d illegal VT pointers, %0d wrong labels, %0d silent tributaries",
              where, bip, illegal, label, silent));
    endfunction

    // Windows of the forced tributaries after a release at the V1 of
    // superframe `released`, the frame by which every check after it holds
    //  - a forced AIS tributary is accepted after three equal pointers. The
    //    receiver keeps its accepted label through AIS-V, and in SDH a
    //    terminated one clears the RDI-V of its AIS-V as at start-up
    //  - a forced unequipped tributary needs five V5 bytes of its label. In
    //    SDH its UNEQ gives RDI until then (correlator specification, section
    //    11.2)
    function int unsigned release_windows(int unsigned released);
      int unsigned done = 0;
      foreach (trib_ais[i]) begin
        int unsigned index = trib_ais[i];
        int unsigned accept = lo_accept(index, released);
        done = later(done, later(v2_frame(accept) + SEEN_LAG, far_window(accept)));
        if (terminated(index / TRIBS_PER_SLOT)) done = later(done, rdi_window(accept));
        if (carries_rfi(index)) rfi_until[index] = rfi_window(accept);
      end
      foreach (trib_uneq[i]) begin
        int unsigned index = trib_uneq[i];
        done = later(done, label_window(released));
        if (sdh) begin
          done = later(done, rdi_window(released + LABEL_V5));
          if (carries_rfi(index)) rfi_until[index] = rfi_window(released + LABEL_V5);
        end
      end
      return done;
    endfunction

    // ---- phases --------------------------------------------------------------------

    task run();
      bit          [31:0] value;
      int unsigned        configured;
      if (!line_loop) env.fail("tx_lo_loop needs +tx_loop=1");
      tx_bring_up(0);
      env.apb.write(U_GLOB, G_SEC_LEN, 32'(SEC_FRAMES));
      configure_lo(configured);
      startup_windows(0, configured);
      if (lo_phase == "reset_core" || lo_phase == "reset_host") begin
        wait_add_frame(far_ready - FAR_CLEAR_FRAMES);
        far_clear();
        compare_passed();
        wait_add_frame(far_ready);
        check_far("running");
        check_clean("running");
        if (lo_phase == "reset_core") run_reset_core();
        else run_reset_host();
        finish_tx();
        return;
      end
      wait_add_frame(clean - FAR_CLEAR_FRAMES);
      far_clear();
      compare_passed();
      wait_add_frame(clean);
      check_rx_all("clean");
      check_far("clean");
      check_clean("clean");
      case (lo_phase)
        "clean": ;
        "error": run_error();
        "force": run_force();
        default: env.fail($sformatf("unknown +lo_phase=%s", lo_phase));
      endcase
      tx_read(TX_LPG + LPG_MARK_COUNT, value);
      if (value != 0) check_fail($sformatf("low-order MARK_COUNT %0d with V1 marks on every V1", value));
      finish_tx();
    endtask

    // One bit error in a VC byte of slot 2, placed from the far end's pointer
    // at SPE column 10 in the first SPE row that lies in rows 3 to 8. A
    // justification can move it to a neighbouring tributary, so the counts
    // are summed over the slot.
    task run_error();
      int unsigned    ne_sum = 0;
      int unsigned    fe_sum = 0;
      int unsigned    rei_sum = 0;
      int unsigned    offset;
      int unsigned    at;
      fzo_tb_far_path p = far_end.path[ERROR_SLOT];
      int unsigned    frame_words = env.sts_num * 810 / 4;
      error_at = clean + 1;
      wait_add_frame(error_at);
      for (int unsigned row = 1; row < ROWS; row++) begin
        offset = (p.ptr + row * SPE_COLS + 10) % SPE_POS;
        if (offset < ROW3_POS) break;
      end
      at = (3 + offset / SPE_COLS) * COLS * env.sts_num + (3 + offset % SPE_COLS) * env.sts_num +
          ERROR_SLOT;
      foreach (p.trib[k]) p.trib[k].rei_sum = 0;
      loop_error_word = loop_words - far_end.words.size() + frame_words + at / 4;
      loop_error_mask = 32'h0000_0010 << (8 * (3 - at % 4));
      for (int unsigned f = error_at + 2; f <= error_at + 18; f += 4) begin
        wait_add_frame(f);
        foreach (p.trib[k]) begin
          int unsigned ne, fe;
          read_trib_pm(TRIBS_PER_SLOT * ERROR_SLOT + k, ne, fe);
          ne_sum += ne;
          fe_sum += fe;
        end
      end
      foreach (p.trib[k]) rei_sum += p.trib[k].rei_sum;
      $display("FIGURE top_%s_one_error_ne_fe_rei %0d %0d %0d", name, ne_sum, fe_sum, rei_sum);
      if (ne_sum != 1 || fe_sum != 1 || rei_sum != 1)
        check_fail($sformatf(
              "one bit error in slot %0d: %0d errored blocks, %0d REI-V received, %0d REI-V sent, expected 1 each",
              ERROR_SLOT, ne_sum, fe_sum, rei_sum));
      check_far("error");

      // start-up RFI-V cleared at the receiver
      wait_add_frame(later(rfi_last, add.frames + 1));
      check_rx_all("after the RFI window");
    endtask

    // ---- resets of one domain ------------------------------------------------------

    // Core reset in mid-frame. Nothing is requested or sent and every APB
    // transfer ends in PSLVERR until the sweep is over.
    task run_reset_core();
      bit          [31:0] rdata;
      bit                 err;
      int unsigned        busy = 0;
      int unsigned        restart;
      int unsigned        configured;
      env.wait_cycles(env.frame_cycles / 3);
      env.vif.rst_n = 0;
      fork
        repeat (300) begin
          @(negedge env.vif.clk);
          if (env.vif.add_req !== 1'b0 || env.vif.line_tx_valid !== 1'b0 ||
              env.vif.dcc_add_req !== 1'b0 || env.vif.ow_add_req !== 1'b0 ||
              env.vif.irq !== 1'b0)
            check_fail("add request, line_tx_valid or irq during core reset");
        end
        begin
          env.apb.access(0, reg_addr(U_TX, TX_LPG + LPG_TRIB), '0, rdata, err);
          if (!err) check_fail("transmit register read accepted during core reset");
          env.apb.access(1, reg_addr(U_TX, TX_LPG + LPG_TRIB), LPG_FORCE_AIS, rdata, err);
          if (!err) check_fail("transmit register write accepted during core reset");
        end
      join
      @(negedge env.vif.clk);
      env.vif.rst_n = 1;
      restart = add.frames + 1;
      env.reset_models();
      env.tick_q.push_back(env.vif.cycle + 2);
      far_end.restart();
      // The restarted generator sends AIS-V until its instance accepts the
      // source pointers again, so the passed payload is compared from the
      // far-end window on.
      foreach (far_end.path[h]) far_end.path[h].compare_on = 0;

      // first access in the first cycle after the release, then the sweep
      while (1) begin
        env.apb.access(0, reg_addr(U_TX, TX_LPG + LPG_TRIB), '0, rdata, err);
        if (!err) break;
        busy++;
        if (env.vif.add_req === 1'b1 || env.vif.line_tx_valid === 1'b1)
          check_fail("add request or line_tx_valid while the core still answers PSLVERR");
        if (busy > 2000) env.fail("core never left its sweep");
      end
      if (rdata != 0)
        check_fail($sformatf("TRIB 0 reads %08h after core reset, the write in reset took effect",
                        rdata));
      $display("FIGURE top_%s_busy_reads %0d", name, busy);

      // configuration again, and the far end back in step
      env.set_mode(sdh);
      configure_lo(configured);
      startup_windows(restart, configured);
      wait_far_frames(3);
      far_end.b1_viol = 0;
      far_end.b2_viol = 0;
      foreach (far_end.path[h]) far_end.path[h].b3_viol = 0;
      wait_add_frame(later(far_ready - FAR_CLEAR_FRAMES, add.frames));
      far_clear();
      compare_passed();
      wait_add_frame(far_ready);
      check_far("after core reset");
      check_clean("after core reset");
    endtask

    // Host reset over a transmit read in flight, then a read of the same
    // register in the first pclk cycle after the release
    task run_reset_host();
      bit [31:0] rdata;
      bit        err;
      force_trib(trib_uneq[0], 0);
      fork
        env.apb.access(0, reg_addr(U_TX, TX_LPG + LPG_TRIB + trib_addr(trib_uneq[0])), '0, rdata,
                       err);
        begin
          repeat (2) @(negedge env.vif.pclk);
          env.vif.presetn = 0;
        end
      join
      if (env.apb.aborted != 1) check_fail("transmit read in flight not aborted by the host reset");
      repeat (10) begin
        @(negedge env.vif.pclk);
        if (env.vif.pready !== 1'b0) check_fail("PREADY high during host reset");
      end
      env.vif.presetn = 1;
      env.apb.access(0, reg_addr(U_TX, TX_LPG + LPG_TRIB + trib_addr(trib_uneq[0])), '0, rdata,
                     err, 0);
      if (err || rdata != (LPG_TERM | (3'b010 << 3)))
        check_fail($sformatf("first access after host reset: PSLVERR %0d TRIB %08h", err, rdata));
      far_clear();
      wait_far_frames(12);
      check_far("after host reset");
      check_clean("after host reset");
    endtask

    // Forced AIS and unequipped, released while the source justifies. The
    // quick tributary does not justify, so its first pointer is safe to take.
    task run_force();
      int unsigned accepted[int unsigned];
      int unsigned moves   [int unsigned];
      int unsigned forced;
      int unsigned released;
      int unsigned forced_check;
      foreach (trib_ais[i]) begin
        fzo_tb_far_trib t = far_end.path[trib_ais[i]/TRIBS_PER_SLOT].trib[trib_ais[i]%TRIBS_PER_SLOT];
        accepted[trib_ais[i]] = t.accept_count;
      end
      force_at = clean + 4;
      wait_add_frame(force_at - 1);
      foreach (trib_ais[i]) force_trib(trib_ais[i], LPG_FORCE_AIS);
      foreach (trib_uneq[i]) force_trib(trib_uneq[i], LPG_FORCE_UNEQ);

      // The force applies from the first V1 after the writes (transmit
      // specification, section 8.1). AIS-V needs three AIS pointers at the
      // receiver and the unequipped label five V5 bytes.
      forced = (add.frames + SF_FRAMES - 1) / SF_FRAMES;
      forced_check = later(v2_frame(forced + EQUAL_POINTERS - 1) + SEEN_LAG, label_window(forced));

      // The release is written in the frame before a superframe whose V1 carries
      // the source justification of the forced tributaries.
      release_at = (forced_check + 2 + SF_FRAMES - 1) / SF_FRAMES * SF_FRAMES;
      released   = release_at / SF_FRAMES;
      settled    = release_windows(released);

      // A passed SPE carries the AIS-V bytes of its forced tributary from the
      // SPE of the first forced V1 to the SPE before the V1 of the release.
      foreach (trib_ais[i])
      if (!terminated(trib_ais[i] / TRIBS_PER_SLOT)) begin
        fzo_tb_far_path p = far_end.path[trib_ais[i]/TRIBS_PER_SLOT];
        p.skip_from = SF_FRAMES * forced + 1;
        p.skip_to   = SF_FRAMES * released;
        p.skip_zero = 0;
      end
      $display("FIGURE top_%s_force_windows force %0d check %0d release %0d settled %0d", name,
               forced, forced_check, release_at, settled);
      wait_add_frame(forced_check);
      foreach (trib_ais[i]) check_rx_trib("forced AIS", trib_ais[i], P_AIS, 0);
      foreach (trib_uneq[i]) check_rx_trib("forced unequipped", trib_uneq[i], P_NORM, 1);
      wait_add_frame(release_at - 1);
      foreach (trib_ais[i]) force_trib(trib_ais[i], 0);
      foreach (trib_uneq[i]) force_trib(trib_uneq[i], 0);
      if (add.frames > release_at)
        env.fail($sformatf("release written in add frame %0d", add.frames));
      far_clear();
      foreach (trib_uneq[i]) begin
        fzo_tb_far_trib t = far_end.path[trib_uneq[i]/TRIBS_PER_SLOT].trib[trib_uneq[i]%TRIBS_PER_SLOT];
        moves[trib_uneq[i]] = t.inc_count + t.dec_count;
      end
      wait_add_frame(settled);
      foreach (trib_ais[i]) check_rx_trib("after forced AIS", trib_ais[i], P_NORM, 0);
      foreach (trib_uneq[i]) check_rx_trib("after forced unequipped", trib_uneq[i], P_NORM, 0);
      check_rx_all("after release");
      check_far("release");
      foreach (trib_uneq[i]) begin
        fzo_tb_far_trib t = far_end.path[trib_uneq[i]/TRIBS_PER_SLOT].trib[trib_uneq[i]%TRIBS_PER_SLOT];
        if (t.inc_count + t.dec_count == moves[trib_uneq[i]])
          check_fail($sformatf("tributary %0d: the release justification was not sent",
                               trib_uneq[i]));
      end
      foreach (trib_ais[i]) begin
        fzo_tb_far_trib t = far_end.path[trib_ais[i]/TRIBS_PER_SLOT].trib[trib_ais[i]%TRIBS_PER_SLOT];
        if (t.accept_count != accepted[trib_ais[i]] + 1 || t.ais_frames == 0)
          check_fail($sformatf("tributary %0d: AIS-V in %0d superframes, pointer accepted %0d times",
                          trib_ais[i], t.ais_frames, t.accept_count));
      end

      // The terminated tributary comes back with RDI-V for the receiver's
      // AIS-V. In SONET the run outlasts the test, so it must still be open.
      begin
        fzo_tb_far_trib t = far_end.path[0].trib[trib_ais[0]];
        $display("FIGURE top_%s_rdi_v_runs %p open %0d", name, t.rdi_runs, t.rdi_run);
        if (!sdh && (t.rdi_runs.size() != 0 || t.rdi_run == 0))
          check_fail($sformatf(
                     "tributary %0d: RDI-V runs %p and %0d open after AIS-V, expected one open run",
                     trib_ais[0], t.rdi_runs, t.rdi_run));
        if (sdh && t.rdi_run == 0 && (t.rdi_runs.size() != 1 || t.rdi_runs[0] > 6))
          check_fail($sformatf(
                     "tributary %0d: RDI-V runs %p after AIS-V, expected one of 1 to 6 V5 bytes",
                     trib_ais[0], t.rdi_runs));
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TU-3s and TUG-2s in AU-4s, and forced TU-3 AIS and unequipped
  // ---------------------------------------------------------------------------

  class test_tx_tu3 extends fzo_tb_tx_test;
    localparam int unsigned HEAD_A = 1;
    localparam int unsigned HEAD_B = 2;
    localparam int unsigned FORCE_FRAME = 14;
    localparam int unsigned RELEASE_FRAME = 22;
    localparam int unsigned NDF_FRAME = 14;

    string         tu3_phase;
    fzo_tb_au4_src au4_a;
    fzo_tb_au4_src au4_b;
    fzo_tb_tu3_src sources[$];
    fzo_tb_trib     tug2[int unsigned];
    fzo_tb_far_trib far_tug2[int unsigned];
    int unsigned   matched_at_release;
    int unsigned   ais_at_force;

    function new(fzo_tb_env env);
      super.new(env, "tx_tu3");
      tu3_phase = "clean";
      void'($value$plusargs("tu3_phase=%s", tu3_phase));
    endfunction

    // AU-4 A carries a passed TU-3, a terminated TU-3 and a TUG-3 of
    // TUG-2s. AU-4 B carries three TU-3s, the first two of which are forced.
    function void add_provision();
      int unsigned    types[VT_GROUPS] = '{0, 0, 1, 0, 2, 1, 0};
      int unsigned    kinds[int unsigned];
      int unsigned    third = env.sts_num / 3;
      fzo_tb_path     p;
      fzo_tb_far_path f;
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (s % third != HEAD_A && s % third != HEAD_B) void'(add.add_path(s, 1, 20 + (37 * s) % 740));

      p     = add.add_path(HEAD_A, 3, 100);
      f     = far_end.path[HEAD_A];
      au4_a = new(env.sts_num, p);
      sources.push_back(au4_a.set_tu3(0, 40, f.set_tu3(0)));
      sources.push_back(au4_a.set_tu3(1, 700, f.set_tu3(1)));
      au4_a.set_tug2(2, types, 5);
      tug2 = au4_a.trib[2];
      foreach (tug2[k]) kinds[k] = tug2[k].kind;
      f.set_tug2(2, au4_a.col_trib[2], au4_a.col_v[2], kinds);
      far_tug2 = f.tug_trib[2];
      foreach (far_tug2[k]) far_tug2[k].exp_label = 3'b010;
      f.compare_on = 0;

      p     = add.add_path(HEAD_B, 3, 300);
      f     = far_end.path[HEAD_B];
      au4_b = new(env.sts_num, p);
      for (int unsigned m = 0; m < 3; m++) sources.push_back(au4_b.set_tu3(m, 200 + 150 * m, f.set_tu3(m)));
      f.compare_on = 0;

      add.au4[HEAD_A] = au4_a;
      add.au4[HEAD_B] = au4_b;
    endfunction

    // Every TU-3 justifies once in four frames and TU-3 0 takes one NDF. The
    // TUG-2 tributaries stay still, because the transmitter and then the far
    // end each need three equal pointers a superframe apart. The
    // forced TU-3s stay still until the force, so that the far end has
    // matched them, move once during it (the AIS one decrements) and in the
    // release frame.
    function void add_plan(fzo_tb_line_src src, int unsigned number);
      foreach (sources[i]) begin
        fzo_tb_tu3_src t = sources[i];
        bit            forced = (tu3_phase != "clean") && (i == 2 || i == 3);
        if (number < 4) continue;
        if (i == 0 && number == NDF_FRAME) begin
          t.ndf_next = (t.ptr + 300) % TU3_POS;
          continue;
        end
        if (i == 0 && number + 4 > NDF_FRAME && number < NDF_FRAME + 4) continue;
        if (forced) begin
          if (i == 2 && number == FORCE_FRAME + 3) t.just_next = JUST_DEC;
          if (number == RELEASE_FRAME) t.just_next = (i == 2) ? JUST_INC : JUST_DEC;
          if (number < RELEASE_FRAME + 4) continue;
        end
        if ((number + i) % 4 != 0) continue;
        if (t.ptr < 10) t.just_next = JUST_INC;
        else if (t.ptr > TU3_POS - 10) t.just_next = JUST_DEC;
        else t.just_next = ((number / 4 + i) % 2) ? JUST_INC : JUST_DEC;
      end
    endfunction

    // Terminated VC-3 of a TU-3 in the path record of its slot
    task tx_terminate_tu3(fzo_tb_far_tu3 far, byte_t c2);
      byte_t trace[16];
      make_trace16($sformatf("FZO VC-3 %0d", far.slot), trace);
      for (int w = 0; w < 4; w++)
        tx_write(TX_HPOH + HPOH_TRACE + 16 * far.slot + w, {
                 trace[4*w], trace[4*w+1], trace[4*w+2], trace[4*w+3]});
      tx_write(TX_HPOH + HPOH_CFG + far.slot, {16'b0, c2, 8'h01});
      far.exp_c2 = c2;
    endtask

    task configure_tu3();
      tx_conc();
      foreach (add.au4[h])
      for (int unsigned m = 0; m < 3; m++)
      tx_write(TX_LPI + LPI_SLOT + add.au4[h].path.slot[m], add.au4[h].slot_word(m));
      tx_terminate(HEAD_A, 8'h02, "FZO AU-4 A");
      tx_terminate(HEAD_B, 8'h02, "FZO AU-4 B");
      foreach (far_end.path[h])
      for (int unsigned m = 0; m < 3; m++)
      if (far_end.path[h].tug3_kind[m] == 1) far_end.path[h].tu3[m].exp_c2 = 8'h02;
      tx_terminate_tu3(far_end.path[HEAD_A].tu3[1], 8'h04);
      tx_terminate_tu3(far_end.path[HEAD_B].tu3[0], 8'h04);
      tx_terminate_tu3(far_end.path[HEAD_B].tu3[1], 8'h04);
    endtask

    task force_tu3(fzo_tb_far_tu3 far, bit [31:0] bits);
      tx_write(TX_LPG + LPG_TRIB + 32 * far.slot, bits);
    endtask

    // Looped receiver: the AU-4s fixed and their TUG-3s provisioned alike
    task configure_rx_tu3();
      foreach (add.au4[h]) begin
        env.apb.write(U_HPI, HPI_CONC + h, {28'b0, 1'b1, 3'd1});
        for (int unsigned m = 0; m < 3; m++)
        env.apb.write(U_LPI, LPI_SLOT + add.au4[h].path.slot[m], add.au4[h].slot_word(m));
      end
    endtask

    // Every looped TU-3 and TUG-2 tributary in NORM at the receiver, and
    // every VC-3 with no defect and no B3 count in the last second
    task check_rx_tu3();
      bit [31:0] value;
      foreach (add.au4[h])
      for (int unsigned m = 0; m < 3; m++) begin
        int unsigned s = add.au4[h].path.slot[m];
        if (add.au4[h].kind[m] == 1) begin
          env.apb.read(U_LPI, LPI_TRIB + 32 * s, value);
          if (value[12:10] != 3'(P_NORM))
            check_fail($sformatf("looped TU-3 of slot %0d: pointer record %08h", s, value));
          env.apb.read(U_HPM, HPM_STATUS + s, value);
          if (value[31:16] != 0) check_fail($sformatf("looped VC-3 %0d: status %08h", s, value));
          env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * s, value);
          if (value[15:0] != 0)
            check_fail($sformatf("looped VC-3 %0d: B3 count %0d in the last second", s, value[15:0]));
        end
        if (add.au4[h].kind[m] == 2)
          foreach (tug2[k]) begin
            env.apb.read(U_LPI, LPI_TRIB + 32 * s + k, value);
            if (value[12:10] != 3'(P_NORM))
              check_fail($sformatf("looped TUG-2 tributary %0d of slot %0d: pointer record %08h", k,
                                   s, value));
          end
      end
    endtask

    // A force written in add frame F - 1 acts from the next H3, so the VC-3
    // that starts in frame F - 2 is the first one cut. The pointer that
    // announces AIS leaves one frame after its first all-ones bytes.
    task run();
      fzo_tb_far_tu3 target;
      if (line_loop) begin
        tx_bring_up(0);
        env.apb.write(U_GLOB, G_SEC_LEN, 32'd4);
      end else begin
        tx_bring_up();
      end
      configure_tu3();
      if (line_loop) configure_rx_tu3();
      case (tu3_phase)
        "clean": ;
        "ais": begin
          target           = far_end.path[HEAD_B].tu3[0];
          target.skip_from = FORCE_FRAME - 2;
          target.skip_to   = RELEASE_FRAME + 1;
        end
        "uneq": begin
          target           = far_end.path[HEAD_B].tu3[1];
          target.skip_from = FORCE_FRAME - 2;
          target.skip_to   = RELEASE_FRAME + 1;
          target.skip_b3   = 0;
          target.zero_from = FORCE_FRAME;
          target.zero_to   = RELEASE_FRAME - 4;
        end
        default: env.fail($sformatf("unknown +tu3_phase=%s", tu3_phase));
      endcase
      if (target != null) begin
        wait_add_frame(FORCE_FRAME - 1);
        if (!target.offset_known) check_fail("forced TU-3 not matched before the force");
        force_tu3(target, (tu3_phase == "ais") ? LPG_FORCE_AIS : LPG_FORCE_UNEQ);
        ais_at_force = target.ais_frames;
        wait_add_frame(RELEASE_FRAME - 1);
        force_tu3(target, '0);
        matched_at_release = target.vc_matched;
      end
      wait_add_frame(frames);
      check_clean("end");
      check_tu3s(target);
      if (target != null) check_target(target);
      if (line_loop) check_rx_tu3();
      finish_tx();
    endtask

    // Every TU-3 read with its VC-3s in order and a clean B3, and every
    // TUG-2 tributary with no fault
    function void check_tu3s(fzo_tb_far_tu3 target);
      int unsigned vcs = 0;
      int unsigned moves = 0;
      foreach (far_end.path[h])
      for (int unsigned m = 0; m < 3; m++) begin
        fzo_tb_far_tu3 t;
        if (far_end.path[h].tug3_kind[m] != 1) continue;
        t = far_end.path[h].tu3[m];
        vcs += t.vc_matched;
        moves += t.inc_count + t.dec_count + t.ndf_count;
        $display("far-end TU-3 slot %0d: state %s, %0d VC-3s, %0d matched, B3 %0d of %0d wrong, accepted %0d times, AIS %0d frames, moves %0d/%0d/%0d",
                 t.slot, t.state.name(), t.vc_count, t.vc_matched, t.b3_viol, t.b3_checked,
                 t.accept_count, t.ais_frames, t.inc_count, t.dec_count, t.ndf_count);
        if (t.b3_viol != 0 || t.payload_errors != 0 || t.illegal != 0)
          check_fail($sformatf("TU-3 slot %0d: %0d B3 errors, %0d payload errors, %0d illegal pointers",
                               t.slot, t.b3_viol, t.payload_errors, t.illegal));
        if (t == target) continue;
        if (t.vc_matched < 4 || t.b3_checked < 4 || t.accept_count != 1 || t.state != FAR_NORM)
          check_fail($sformatf("TU-3 slot %0d: %0d VC-3s matched, %0d B3 checked, accepted %0d times",
                               t.slot, t.vc_matched, t.b3_checked, t.accept_count));
      end
      if (tu3_phase == "clean")
      foreach (far_tug2[k]) begin
        fzo_tb_far_trib t = far_tug2[k];
        if (t.vc_count < 1 || t.bip_viol + t.illegal + t.label_errors != 0)
          check_fail($sformatf("TUG-2 tributary %0d: %0d VCs, %0d BIP-2 errors, %0d illegal pointers, %0d wrong labels",
                               k, t.vc_count, t.bip_viol, t.illegal, t.label_errors));
      end
      $display("FIGURE top_%s_%s_vc3_matched %0d", name, tu3_phase, vcs);
      $display("FIGURE top_%s_%s_tu3_moves %0d", name, tu3_phase, moves);
      if (far_end.path[HEAD_A].tu3[0].ndf_count != 1)
        check_fail($sformatf("TU-3 slot %0d: %0d NDF seen, the add side sent one", HEAD_A,
                             far_end.path[HEAD_A].tu3[0].ndf_count));
    endfunction

    // The forced TU-3: AIS all ones or the VC-3 unequipped, and after the
    // release the source pointer accepted with every byte in place
    function void check_target(fzo_tb_far_tu3 t);
      $display("FIGURE top_%s_%s_checked %0d %0d", name, tu3_phase, t.ais_checked, t.zero_checked);
      if (tu3_phase == "ais") begin
        if (t.ais_frames < 5 || t.ais_checked < 4 || t.ais_not_ones != 0)
          check_fail($sformatf("forced AIS: %0d frames sent as AIS, %0d checked, %0d not all ones",
                               t.ais_frames, t.ais_checked, t.ais_not_ones));
        if (t.accept_count != 2)
          check_fail($sformatf("forced AIS: pointer accepted %0d times, expected again after the release",
                               t.accept_count));
      end else begin
        if (t.zero_checked < 4 || t.zero_bad != 0)
          check_fail($sformatf("forced unequipped: %0d VC-3s checked, %0d not all zeros",
                               t.zero_checked, t.zero_bad));
        if (t.accept_count != 1 || t.ais_frames != ais_at_force)
          check_fail($sformatf("forced unequipped: pointer accepted %0d times, AIS in %0d frames",
                               t.accept_count, t.ais_frames - ais_at_force));
        if (t.dec_count == 0)
          check_fail("forced unequipped: the release decrement was not followed");
      end
      if (t.vc_matched < matched_at_release + 2 || t.state != FAR_NORM)
        check_fail($sformatf("after the release: %0d VC-3s matched, %0d at the release, state %s",
                             t.vc_matched, matched_at_release, t.state.name()));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REI-V and RDI-V back-reported from VT1.5s on the receive line
  // ---------------------------------------------------------------------------

  class test_tx_lo_back extends fzo_tb_tx_test;
    localparam int unsigned ALL_SLOT = 4;
    localparam int unsigned HALF_SLOT = 7;
    localparam int unsigned CLEAR_AT = 24;
    localparam int unsigned FIRST_ERROR = 28;
    localparam int unsigned ERROR_SFS = 6;
    localparam int unsigned TERMINATE_AT = 20;
    localparam int unsigned AIS_FRAME = 29;
    localparam int unsigned RDI_KEY = 5;

    string       back;
    int unsigned flips[int unsigned];
    int unsigned ais_pointers;
    bit          ais_ndf;

    function new(fzo_tb_env env);
      super.new(env, "tx_lo_back");
      back         = "rei";
      ais_pointers = 1;
      void'($value$plusargs("lo_back=%s", back));
      void'($value$plusargs("lo_ais=%d", ais_pointers));
      void'($value$plusargs("lo_ndf=%d", ais_ndf));
    endfunction

    function bit vt_slot(int unsigned slot);
      return slot == ALL_SLOT || slot == HALF_SLOT;
    endfunction

    // Receive line: STS-1s at pointer 100, two of them with 28 VT1.5 that
    // never move
    function void provision();
      int unsigned vt15[VT_GROUPS] = '{default: 0};
      for (int unsigned s = 0; s < env.sts_num; s++) begin
        fzo_tb_path p = env.src.add_path(s, 1, 100);
        if (vt_slot(s)) p.set_vt(vt15, s % 8);
      end
    endfunction

    task config_paths();
      foreach (env.src.path[s]) begin
        if (!vt_slot(s)) continue;
        env.apb.write(U_LPI, LPI_SLOT + s, env.src.path[s].slot_word());
        for (int unsigned k = 0; k < TRIBS_PER_SLOT; k++)
        env.apb.write(U_LPM, LPM_CFG + 32 * s + k, 3'b010 << 4);
      end
    endtask

    // Add side: the same two STS-1s with 28 VT1.5 each, terminated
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

    // Errored blocks by a flipped BIP-2 bit, one flip a superframe at most:
    // every block of the first slot, about half of the second's. A run of
    // AIS pointers on the RDI tributary, ended by an NDF pointer with
    // +lo_ndf=1 or else by the normal pointer.
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (back == "rei" && number >= FIRST_ERROR && number < FIRST_ERROR + 4 * ERROR_SFS &&
          (number - FIRST_ERROR) % 4 == 0)
        foreach (src.path[s]) begin
          if (!vt_slot(s)) continue;
          foreach (src.path[s].trib[k]) begin
            if (s == HALF_SLOT && $urandom_range(1, 0) == 0) continue;
            src.path[s].trib[k].bip_flip = 1;
            flips[TRIBS_PER_SLOT*s+k]++;
          end
        end
      if (back == "rdi" && src.path.exists(ALL_SLOT)) begin
        fzo_tb_trib t = src.path[ALL_SLOT].trib[RDI_KEY];
        t.ais = number >= AIS_FRAME && number < AIS_FRAME + 4 * ais_pointers;
        if (ais_ndf && number == AIS_FRAME + 4 * ais_pointers) t.ndf_next = t.ptr;
      end
    endfunction

    // Superframes in which the receiver's records of the RDI tributary carry
    // server failure. SONET fails every superframe of an AIS pointer at once.
    // The AIS state runs from the third AIS pointer up to the NDF pointer, or
    // up to the third normal pointer, because no offset is active in AIS.
    function int unsigned failed_superframes();
      int unsigned in_ais;
      if (ais_pointers < 3) return sdh ? 0 : ais_pointers;
      in_ais = ais_pointers - 2 + (ais_ndf ? 0 : 2);
      return sdh ? in_ais : 2 + in_ais;
    endfunction

    task terminate_all();
      foreach (add.gen.path[s])
      if (vt_slot(s))
        for (int unsigned k = 0; k < TRIBS_PER_SLOT; k++)
        tx_write(TX_LPG + LPG_TRIB + 32 * s + k, LPG_TERM | (3'b010 << 3));
    endtask

    function void far_clear();
      foreach (far_end.path[s])
      foreach (far_end.path[s].trib[k]) begin
        fzo_tb_far_trib t = far_end.path[s].trib[k];
        t.rei_sum   = 0;
        t.rdi_count = 0;
        t.rdi_run   = 0;
        t.rdi_runs.delete();
        t.vc_count  = 0;
      end
    endfunction

    task run();
      tx_bring_up();
      foreach (add.gen.path[s]) begin
        if (!vt_slot(s)) continue;
        tx_write(TX_LPI + LPI_SLOT + s, add.gen.path[s].slot_word());
        tx_terminate(s, 8'h02, $sformatf("FZO VT %0d", s));
      end
      if (back == "rei") begin
        terminate_all();
        wait_add_frame(CLEAR_AT);
      end else begin
        wait_add_frame(TERMINATE_AT);
        terminate_all();
      end
      far_clear();
      if (back == "rei") run_rei();
      else run_rdi();
      check_clean("end");
      finish_tx();
    endtask

    // Every flipped block sent back once, and nothing after the errors stop
    task run_rei();
      int unsigned sent[int unsigned];
      int unsigned total = 0;
      int unsigned wrong = 0;
      wait_add_frame(FIRST_ERROR + 4 * ERROR_SFS + 12);
      foreach (far_end.path[s])
      foreach (far_end.path[s].trib[k]) begin
        int unsigned index = TRIBS_PER_SLOT * s + k;
        int unsigned want = flips.exists(index) ? flips[index] : 0;
        sent[index] = far_end.path[s].trib[k].rei_sum;
        total += sent[index];
        if (sent[index] != want) begin
          wrong++;
          check_fail($sformatf("tributary %0d: REI-V sent %0d times for %0d errored blocks",
                               index, sent[index], want));
        end
      end
      wait_add_frame(FIRST_ERROR + 4 * ERROR_SFS + 20);
      foreach (far_end.path[s])
      foreach (far_end.path[s].trib[k]) begin
        fzo_tb_far_trib t = far_end.path[s].trib[k];
        int unsigned    index = TRIBS_PER_SLOT * s + k;
        if (t.rei_sum != sent[index])
          check_fail($sformatf("tributary %0d: %0d REI-V sent after the errors stopped", index,
                               t.rei_sum - sent[index]));
        if (t.vc_count < ERROR_SFS + 2 || t.bip_viol + t.illegal + t.label_errors != 0)
          check_fail($sformatf("tributary %0d: %0d VCs, %0d BIP-2 errors, %0d illegal pointers, %0d wrong labels",
                               index, t.vc_count, t.bip_viol, t.illegal, t.label_errors));
      end
      $display("FIGURE top_%s_rei_v %0d", name, total);
      $display("FIGURE top_%s_rei_v_wrong %0d", name, wrong);
      if (total == 0) check_fail("no REI-V sent");
    endtask

    // RDI-V is sent in the V5 bytes answered during the failure and, in
    // SONET, held for 19 more, so the far end sees one run of that length.
    // No other tributary sends RDI-V.
    task run_rdi();
      fzo_tb_far_trib t = far_end.path[ALL_SLOT].trib[RDI_KEY];
      int unsigned    failed = failed_superframes();
      int unsigned    expected = (failed == 0) ? 0 : failed + (sdh ? 0 : 19);
      int unsigned    first = (sdh && ais_pointers >= 3) ? 2 : 0;
      int unsigned    last_frame = AIS_FRAME + 4 * (first + expected) + 16;
      int unsigned    least_vcs = (last_frame - TERMINATE_AT) / 4 - 6;
      wait_add_frame(last_frame);
      $display("FIGURE top_%s_rdi_v_runs %p open %0d expected %0d", name, t.rdi_runs, t.rdi_run,
               expected);
      if (expected == 0 ? t.rdi_count != 0 :
          t.rdi_runs.size() != 1 || t.rdi_runs[0] != expected || t.rdi_run != 0)
        check_fail($sformatf("tributary %0d: RDI-V runs %p and %0d open, expected %0d V5 bytes in one run",
                             TRIBS_PER_SLOT * ALL_SLOT + RDI_KEY, t.rdi_runs, t.rdi_run, expected));
      foreach (far_end.path[s])
      foreach (far_end.path[s].trib[k]) begin
        fzo_tb_far_trib other = far_end.path[s].trib[k];
        if (other == t) continue;
        if (other.rdi_count != 0 || other.vc_count < least_vcs || other.bip_viol + other.illegal != 0)
          check_fail($sformatf("tributary %0d: RDI-V in %0d of %0d VCs, %0d BIP-2 errors, %0d illegal pointers",
                               TRIBS_PER_SLOT * s + k, other.rdi_count, other.vc_count,
                               other.bip_viol, other.illegal));
      end
    endtask
  endclass
