// =============================================================================
// fzo_tb_test_frm_soh.svh : framer, section monitor, LOS and LOF tests
// =============================================================================

  // ===========================================================================
  // Framer
  // ===========================================================================

  // Acquisition at the test's bit offset, then frames with bit errors outside
  // the framing pattern
  class test_frm_acquire extends fzo_tb_test;
    function new(fzo_tb_env env);
      super.new(env, "frm_acquire");
    endfunction

    task run();
      bit [31:0] status;
      bring_up();
      poll_frames(0, 3);
      env.apb.read(U_FRM, FRM_STATUS, status);
      if (status[12:8] != 5'(offset))
        env.fail($sformatf("OFFSET %0d, expected %0d", status[12:8], offset));
      if (status[17:16] != 2) env.fail($sformatf("STATE %0d in frame", status[17:16]));
      env.src.ber = 1.0e-5;
      poll_frames(4, frames);
      env.check_frm_counts("end");
    endtask
  endclass

  // Errored framing patterns in runs one short of and at the OOF threshold
  class test_frm_oof extends fzo_tb_test;
    int unsigned threshold;
    function new(fzo_tb_env env);
      super.new(env, "frm_oof");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      // runs: frames 6.. (threshold-1), gap, threshold, gap, single errors
      int unsigned t = threshold;
      if (number == 6) src.corrupt_frames = t - 1;
      if (number == 6 + t + 3) src.corrupt_frames = t;
      if (number == 6 + 2 * t + 10) src.corrupt_frames = 1;
      if (number == 6 + 2 * t + 12) src.corrupt_frames = t + 2;
    endfunction

    task configure();
      env.apb.write(U_FRM, FRM_IRQ_MASK, 32'h2);
      env.apb.write(U_GLOB, G_IRQ_MASK, 32'h2);
    endtask

    task run();
      bit [31:0] value;
      threshold = sdh ? 5 : 4;
      bring_up();
      poll_frames(0, frames);
      env.check_frm_counts("end");

      // the OOF edges are latched and reach irq through the summary
      env.apb.read(U_FRM, FRM_IRQ_CHANGE, value);
      if (value[1] != 1) env.fail($sformatf("framer IRQ_CHANGE %08h lacks OOF", value));
      env.apb.read(U_GLOB, G_IRQ_SUMMARY, value);
      if (value[1] != 1 || env.vif.irq !== 1'b1)
        env.fail($sformatf("IRQ_SUMMARY %08h, irq %0b", value, env.vif.irq));
      env.apb.write(U_FRM, FRM_IRQ_CHANGE, 32'h7);
      env.apb.read(U_FRM, FRM_IRQ_CHANGE, value);
      if (value != 0) env.fail($sformatf("framer IRQ_CHANGE %08h after clear", value));
      env.wait_cycles(8);
      if (env.vif.irq !== 1'b0)
        env.fail("irq still high after the framer change bits were cleared");
      if (env.frm.oof_count != 2)
        env.fail($sformatf("model OOF count %0d, plan expects 2", env.frm.oof_count));
    endtask
  endclass

  // OOF long enough for LOF, then intermittent in-frame intervals that the
  // SDH integration keeps counting
  class test_frm_lof extends fzo_tb_test;
    function new(fzo_tb_env env);
      super.new(env, "frm_lof");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number == 5) src.corrupt_frames = 32;
      // recovery for 10 frames, then errored runs with short in-frame gaps
      if (number == 5 + 32 + 30) src.corrupt_frames = 12;
      if (number == 5 + 32 + 30 + 12 + 4) src.corrupt_frames = 12;
      if (number == 5 + 32 + 30 + 12 + 4 + 12 + 4) src.corrupt_frames = 12;
    endfunction

    task run();
      bring_up();
      poll_frames(0, frames);
      env.check_frm_counts("end");
      if (env.frm.lof_count < 1) env.fail("plan did not reach LOF in the model");
    endtask
  endclass

  // LOS from the optics with an all-zero line
  class test_frm_los extends fzo_tb_test;
    function new(fzo_tb_env env);
      super.new(env, "frm_los");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      src.los_pattern = (number >= 5 && number < 40);
    endfunction

    task per_frame(int unsigned number);
      // the pin follows the all-zero frames; the model samples it as a level
      bit los = (number + 1 >= 5 && number + 1 < 40);
      env.los_pin = los;
      env.frm.los = los;
    endtask

    task run();
      bring_up();
      poll_frames(0, frames);
      env.check_frm_counts("end");
    endtask
  endclass

  // A bit slip moves the frame against the locked offset
  class test_frm_slip extends fzo_tb_test;
    function new(fzo_tb_env env);
      super.new(env, "frm_slip");
    endfunction

    task run();
      bring_up();
      env.slip_at_frame = 8;
      env.slip_bits     = 5 + $urandom_range(0, 20);
      env.slip_armed    = 1;
      poll_frames(0, frames);
      env.check_frm_counts("end");
    endtask
  endclass

  // ===========================================================================
  // Section and line monitor
  // ===========================================================================

  // B1 and B2 at a set bit error rate, counts compared frame by frame
  class test_soh_bip extends fzo_tb_test;
    int unsigned ber_e9;
    function new(fzo_tb_env env);
      super.new(env, "soh_bip");
      ber_e9 = 10000;
      void'($value$plusargs("ber_e9=%d", ber_e9));
      chk_soh    = 1;
      chk_counts = 1;
    endfunction

    task run();
      bring_up();
      env.oh_check = 1;
      b2_slots     = '{0, 1, env.sts_num - 1};
      poll_frames(0, 2);
      env.src.ber = real'(ber_e9) * 1.0e-9;
      poll_frames(3, frames);
      if (env.soh.b1_eb == 0 || env.soh.b2_eb == 0)
        env.fail("error rate too low to exercise B1 and B2");
      $display("FIGURE top_soh_b1_violations %0d", env.soh.b1_viol);
      $display("FIGURE top_soh_b2_violations %0d", env.soh.b2_viol);
    endtask
  endclass

  // M1 (and M0/M1 in the 192-slot build) remote error counts
  class test_soh_rei extends fzo_tb_test;
    bit m0m1;
    function new(fzo_tb_env env);
      super.new(env, "soh_rei");
      void'($value$plusargs("m0m1=%d", m0m1));
      chk_counts = 1;
      chk_soh    = 1;
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (m0m1)
        src.rei_l = (number % 7 == 3) ? 1537 + $urandom_range(0, 3000) : $urandom_range(0, 1536);
      else src.rei_l = (number % 5 == 0) ? 0 : $urandom_range(0, 255);
    endfunction

    task configure();
      env.src.m0_used = m0m1;
      env.soh.m0m1_en = m0m1;
      env.apb.write(U_SOH, SOH_CFG, {29'b0, m0m1, 2'b00});
    endtask

    task run();
      bring_up();
      poll_frames(0, frames);
    endtask
  endclass

  // K1/K2 acceptance, AIS-L, RDI-L, failure of protocol and S1
  class test_soh_kbytes extends fzo_tb_test;
    bit ring;
    function new(fzo_tb_env env);
      super.new(env, "soh_kbytes");
      void'($value$plusargs("ring=%d", ring));
      chk_soh = 1;
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      int unsigned ais = sdh ? 3 : 5;
      int unsigned n = number;
      byte_t       k2 = 8'h00;
      // AIS-L: one short, then declared, a one-frame gap, then cleared
      if (n >= 4 && n < 4 + ais - 1) k2 = 8'h07;
      if (n >= 10 && n < 10 + ais) k2 = 8'h07;
      if (n >= 10 + ais + 2 && n < 10 + 2 * ais + 2) k2 = 8'h07;
      // RDI-L: four frames, then eight
      if (n >= 30 && n < 34) k2 = 8'h06;
      if (n >= 36 && n < 44) k2 = 8'h06;
      // accepted K1/K2 and FOP
      if (n >= 50 && n < 52) src.k1 = 8'h21;
      if (n >= 52) src.k1 = 8'h12;
      if (n >= 58 && n < 72) src.k1 = byte_t'($urandom);
      if (n >= 72) src.k1 = ring ? 8'h35 : 8'h35;
      if (n >= 80) src.k1 = 8'h12;
      if (n >= 84 && n < 90) k2 = ring ? 8'h14 : 8'h18;
      if (n >= 90) k2 = ring ? 8'h15 : 8'h10;
      src.k2 = k2;
      // S1: seven frames, then eight
      if (n >= 20 && n < 27) src.s1 = 8'h04;
      else if (n >= 27 && n < 40) src.s1 = 8'h0F;
      else if (n >= 40) src.s1 = 8'h0A;
      else src.s1 = 8'h00;
    endfunction

    task configure();
      env.soh.aps_ring = ring;
      env.apb.write(U_SOH, SOH_CFG, {26'b0, ring, 5'b0});
    endtask

    task per_frame(int unsigned number);
      env.advance(env.vif.cycle);
      if (env.vif.aps_k1 !== env.soh.k1_acc || env.vif.aps_k2 !== env.soh.k2_acc || env.vif.aps_fop !== env.soh.fop())
        env.fail($sformatf(
                 "frame %0d: APS port K1 %02h K2 %02h FOP %0d, model %02h %02h %0d",
                 number,
                 env.vif.aps_k1,
                 env.vif.aps_k2,
                 env.vif.aps_fop,
                 env.soh.k1_acc,
                 env.soh.k2_acc,
                 env.soh.fop()
                 ));
    endtask

    task run();
      bring_up();
      env.oh_check = 1;
      poll_frames(0, frames);
    endtask
  endclass

  // J0 trace in 1-, 16- and 64-byte formats with TIM in SDH mode
  class test_soh_j0 extends fzo_tb_test;
    int unsigned mode;
    byte_t       trace_a      [$];
    byte_t       trace_b      [$];
    int unsigned len;
    int unsigned switch_frame;
    function new(fzo_tb_env env);
      super.new(env, "soh_j0");
      void'($value$plusargs("j0_mode=%d", mode));
      chk_soh    = 1;
      chk_counts = 1;
    endfunction

    function void make_trace(string text, ref byte_t q[$]);
      q.delete();
      if (mode == 1) begin
        byte_t t16[16];
        make_trace16(text, t16);
        foreach (t16[i]) q.push_back(t16[i]);
      end else if (mode == 2) begin
        for (int i = 0; i < 62; i++) q.push_back((i < text.len()) ? byte_t'(text[i]) : 8'h20);
        q.push_back(8'h0D);
        q.push_back(8'h0A);
      end else q.push_back(byte_t'(text[0]));
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number == switch_frame) begin
        src.j0_trace = trace_b;
        src.j0_index = 0;
      end
      // one message with a corrupted CRC
      if (mode == 1 && number == switch_frame + 3 * len + 6) src.j0_trace[3] ^= 8'h01;
      if (mode == 1 && number == switch_frame + 4 * len + 6) src.j0_trace[3] ^= 8'h01;
    endfunction

    task configure();
      env.soh.j0_mode = mode;
      env.soh.tim_en  = 1;
      for (int i = 0; i < 64; i++) begin
        byte_t value = (i < trace_a.size()) ? trace_a[i] : 8'h00;
        env.soh.j0_exp[i] = value;
        env.apb.write(U_SOH, SOH_J0_EXP + i, {24'b0, value});
      end
      env.apb.write(U_SOH, SOH_CFG, {28'b0, 1'b1, 1'b0, 2'(mode)});
    endtask

    task run();
      bit [31:0] value;
      make_trace("FAIZABAD-A", trace_a);
      make_trace("FAIZABAD-B", trace_b);
      len          = trace_a.size();
      switch_frame = 3 * len + 4;
      bring_up();
      env.src.j0_trace = trace_a;
      env.src.j0_index = (mode == 2) ? 62 : 0;
      if (frames < switch_frame + 3 * len + 4) begin
        poll_frames(0, frames);
        return;
      end
      poll_frames(0, switch_frame + 3 * len + 4);
      // the expected trace follows the new one, so TIM clears
      for (int i = 0; i < len; i++) begin
        env.apb.write(U_SOH, SOH_J0_EXP + i, {24'b0, trace_b[i]});
        env.soh.j0_exp[i] = trace_b[i];
      end
      poll_frames(switch_frame + 3 * len + 5, frames);
      for (int i = 0; i < len; i++) begin
        env.apb.read(U_SOH, SOH_J0_ACC + i, value);
        if (value != {24'b0, env.soh.j0_acc[i]})
          env.fail($sformatf("J0_ACC %0d reads %02h, model %02h", i, value, env.soh.j0_acc[i]));
      end
    endtask
  endclass

  // ===========================================================================
  // Loss of signal and frame
  // ===========================================================================

  // LOS with an all-zero line long enough for LOF, then LOF alone from a
  // corrupted framing pattern. Every pointer machine is held in AIS with
  // server fail while either lasts, the drop bus carries AIS-P, and the
  // pointers return after recovery.
  class test_los_lof extends fzo_tb_path_test;
    int unsigned los_from;
    int unsigned los_until;
    int unsigned lof_from;
    int unsigned lof_frames;
    int unsigned held_frames;
    int unsigned watch       [$];

    function new(fzo_tb_env env);
      super.new(env, "los_lof");
      los_from   = 6;
      los_until  = 41;
      lof_from   = 80;
      lof_frames = 32;
    endfunction

    function void provision();
      int unsigned g = env.sts_num / 3;
      void'(env.src.add_path(1, 3, 210));
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (s % g != 1) void'(env.src.add_path(s, 1, 30 + 11 * s));
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      src.los_pattern = (number >= los_from && number < los_until);
      if (number == lof_from) src.corrupt_frames = lof_frames;
    endfunction

    // Slot records against the model. A mismatch is reported at the end, so
    // the drop bus is still checked through both events.
    task check_slot(int unsigned slot, int unsigned number);
      bit               [31:0] rec;
      fzo_tb_slot_model        m = env.hpi.slot[slot];
      bit                      fail_bit;
      env.apb.read(U_HPI, HPI_SLOT + slot, rec);
      env.advance(env.vif.cycle);
      fail_bit = env.hpi.fail[env.hpi.head_of[slot]];
      if (rec[12:10] != 3'(m.state) || (!m.member && rec[9:0] != 10'(m.offset)) || rec[18] != fail_bit)
        defer($sformatf(
              "frame %0d: HPI slot %0d record %08h, model state %0d offset %0d fail %0d (LOS %0d LOF %0d)",
              number,
              slot,
              rec,
              m.state,
              m.offset,
              fail_bit,
              env.frm.los,
              env.frm.lof
              ));
    endtask

    task per_frame(int unsigned number);
      bit los = (number + 1 >= los_from && number + 1 < los_until);
      foreach (watch[i]) check_slot(watch[i], number);
      if (env.hpi.line_fail) held_frames++;
      if (los != env.los_pin) env.set_los(los);
    endtask

    task run();
      int unsigned g;
      start(0, 0);
      g             = env.sts_num / 3;
      env.ais_check = 1;
      watch         = '{0, 1, g + 1, 2 * g + 1, env.sts_num - 1};
      poll_frames(0, frames);
      if (env.frm.lof_count < 2) env.fail("plan did not reach LOF twice in the model");
      if (held_frames == 0) env.fail("no frame held for LOS or LOF");
      if (env.frm.lof) env.fail("plan ended before LOF cleared");
      $display("FIGURE top_los_lof_drop_pointers_checked %0d", env.ais_checked);
      end_deferred();
    endtask
  endclass
