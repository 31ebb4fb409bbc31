// =============================================================================
// fzo_tb_test_pkg.sv : top-level receive tests
// =============================================================================

package fzo_tb_test_pkg;

  import fzo_tb_pkg::*;
  import fzo_tb_model_pkg::*;
  import fzo_tb_env_pkg::*;
  import fzo_tb_lpm_pkg::*;

  // ===========================================================================
  // Base test
  // ===========================================================================

  class fzo_tb_test extends fzo_tb_plan;
    fzo_tb_env   env;
    string       name;
    bit          sdh;
    int unsigned offset;
    int          ppm;
    int unsigned frames;

    // checks made in every polled frame
    bit          chk_frm;
    bit          chk_soh;
    bit          chk_counts;
    int unsigned hpi_slots  [$];
    int unsigned hpm_heads  [$];
    int unsigned b2_slots   [$];

    function new(fzo_tb_env env, string name);
      this.env  = env;
      this.name = name;
      offset    = $urandom_range(0, 31);
      frames    = 20;
      chk_frm   = 1;
      void'($value$plusargs("sdh=%d", sdh));
      void'($value$plusargs("frames=%d", frames));
      void'($value$plusargs("offset=%d", offset));
      void'($value$plusargs("ppm=%d", ppm));
    endfunction

    // Resets both domains, waits for the sweep, sets the mode and starts the
    // line and the system timing together.
    virtual task bring_up();
      env.make_line(sdh, offset, ppm);
      bring_up_keep();
    endtask

    // Bring-up with a line the test has already made
    task bring_up_keep();
      env.src.plan = this;
      if (env.src.path.size() == 0) provision();
      env.vif.rst_n   = 0;
      env.vif.presetn = 0;
      env.wait_cycles(20);
      env.vif.presetn = 1;
      env.vif.rst_n   = 1;
      // the system timing runs from reset and ticks once before any sys_fp
      env.tick_q.push_back(env.vif.cycle + 2);
      // The longest sweep, 28 * STS_NUM cycles in the transmit low-order
      // stage, outlasts 500 reads of a fast pclk in the default build
      env.apb.wait_ready(4000);
      env.set_mode(sdh);
      configure();
      env.sys_phase = env.frame_cycles / 2;
      env.sys_on    = 1;
      env.line_on   = 1;
    endtask

    // Source structure before the first frame
    virtual function void provision();
      env.src.add_all_sts1(100);
    endfunction

    // Register setup after the sweep
    virtual task configure();
    endtask

    virtual task run();
    endtask

    // Every enabled check against the model, once per frame
    task automatic poll_frames(int unsigned first, int unsigned last);
      for (int unsigned f = first; f <= last; f++) begin
        string where = $sformatf("frame %0d", f);
        env.wait_frame(f);
        if (chk_frm) env.check_frm(where);
        if (chk_soh) env.check_soh(where);
        if (chk_counts) env.check_soh_counts(where);
        foreach (b2_slots[i]) env.check_b2_slot(b2_slots[i], where);
        foreach (hpi_slots[i]) env.check_hpi(hpi_slots[i], where);
        foreach (hpm_heads[i]) env.check_hpm(hpm_heads[i], where);
        per_frame(f);
      end
    endtask

    virtual task per_frame(int unsigned number);
    endtask

    // First failure of a check that should not stop the others, reported at
    // the end of the test
    string deferred;

    function void defer(string msg);
      if (deferred == "") begin
        $display("DEFERRED FAILURE: %s", msg);
        deferred = msg;
      end
    endfunction

    function void end_deferred();
      if (deferred == "" && env.ais_problem != "") deferred = env.ais_problem;
      if (deferred != "") env.fail(deferred);
    endfunction
  endclass

  // ===========================================================================
  // Register access
  // ===========================================================================

  class test_reg_access extends fzo_tb_test;
    function new(fzo_tb_env env);
      super.new(env, "reg_access");
    endfunction

    task run();
      bit [31:0] rdata;
      bit        err;
      bit [31:0] build_expect;
      bring_up();
      env.apb.read(U_GLOB, G_ID, rdata);
      if (rdata != ID_VALUE) env.fail($sformatf("ID %08h", rdata));
      env.apb.read(U_GLOB, G_VERSION, rdata);
      if (rdata != VERSION_VALUE) env.fail($sformatf("VERSION %08h", rdata));
      build_expect = 32'(env.sts_num) | 32'h300;
      env.apb.read(U_GLOB, G_BUILD, rdata);
      if (rdata != build_expect)
        env.fail($sformatf("BUILD %08h, expected %08h", rdata, build_expect));
      env.apb.read(U_GLOB, G_SEC_LEN, rdata);
      if (rdata != 32'h1F40) env.fail($sformatf("SEC_LEN reset %08h", rdata));

      // scratch and mode round trips
      for (int i = 0; i < 8; i++) begin
        bit [31:0] value = $urandom;
        env.apb.write(U_GLOB, G_SCRATCH, value);
        env.apb.read(U_GLOB, G_SCRATCH, rdata);
        if (rdata != value) env.fail($sformatf("SCRATCH wrote %08h read %08h", value, rdata));
      end
      env.apb.read(U_GLOB, G_MODE, rdata);
      if (rdata != {31'b0, sdh}) env.fail($sformatf("MODE %08h", rdata));
      env.apb.write(U_GLOB, G_ID, 32'h0);
      env.apb.read(U_GLOB, G_ID, rdata);
      if (rdata != ID_VALUE) env.fail("ID changed by a write");

      // unmapped global offset and unit numbers above 9
      env.apb.access(0, reg_addr(U_GLOB, 'h0FF), '0, rdata, err);
      if (!err || rdata != 0)
        env.fail("unmapped global offset did not end with PSLVERR and zero data");
      env.apb.read(U_GLOB, G_ERR_STATUS, rdata);
      if (rdata[1] != 1) env.fail($sformatf("ERR_STATUS %08h lacks DECODE", rdata));
      env.apb.read(U_GLOB, G_ERR_ADDR, rdata);
      if (rdata != {8'h0, reg_addr(U_GLOB, 'h0FF)}) env.fail($sformatf("ERR_ADDR %08h", rdata));
      env.apb.write(U_GLOB, G_ERR_STATUS, 32'hF);
      env.apb.access(1, {4'd12, 20'h00010}, 32'h1234, rdata, err);
      if (!err) env.fail("unit 12 did not end with PSLVERR");
      env.apb.write(U_GLOB, G_ERR_STATUS, 32'hF);
      env.apb.read(U_GLOB, G_ERR_STATUS, rdata);
      if (rdata != 0) env.fail($sformatf("ERR_STATUS %08h after clear", rdata));

      // framer and section monitor windows
      env.apb.read(U_FRM, FRM_IRQ_MASK, rdata);
      if (rdata != 0) env.fail($sformatf("framer IRQ_MASK reset %08h", rdata));
      env.apb.write(U_FRM, FRM_IRQ_MASK, 32'h7);
      env.apb.read(U_FRM, FRM_IRQ_MASK, rdata);
      if (rdata != 32'h7) env.fail($sformatf("framer IRQ_MASK %08h", rdata));
      env.apb.access(0, reg_addr(U_FRM, 'h0F0), '0, rdata, err);
      if (!err) env.fail("unmapped framer offset did not end with PSLVERR");
      env.apb.read(U_SOH, SOH_CFG, rdata);
      if (rdata != 0) env.fail($sformatf("SOH CFG reset %08h", rdata));
      env.apb.write(U_SOH, SOH_CFG, 32'h7F);
      env.apb.read(U_SOH, SOH_CFG, rdata);
      if (rdata != 32'h7F) env.fail($sformatf("SOH CFG %08h", rdata));
      env.apb.write(U_SOH, SOH_CFG, 32'h0);
      env.apb.read(U_ES, ES_STATUS, rdata);
      if (rdata[1] != 0) env.fail($sformatf("ES STATUS %08h shows INIT after the sweep", rdata));

      poll_frames(0, frames);
    endtask
  endclass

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
  // High-order pointer interpreter
  // ===========================================================================

  class fzo_tb_path_test extends fzo_tb_test;
    function new(fzo_tb_env env, string name);
      super.new(env, name);
    endfunction

    // Writes the fixed structure of every concatenated group
    task configure();
      foreach (env.src.path[h]) begin
        fzo_tb_path       p = env.src.path[h];
        bit         [2:0] code;
        if (p.size == 1) continue;
        code = (p.size == 3) ? 3'd1 : (p.size == 12) ? 3'd2 : (p.size == 48) ? 3'd3 : 3'd4;
        for (int unsigned g = 0; g < env.sts_num / 3; g++) begin
          foreach (p.slot[m])
          if (p.slot[m] == g) env.apb.write(U_HPI, HPI_CONC + g, {28'b0, 1'b1, code});
        end
      end
      config_paths();
    endtask

    virtual task config_paths();
    endtask

    // Path configuration word of a model path, AIS choices included
    static function bit [31:0] path_cfg_word(fzo_tb_path_model p);
      bit [31:0] word = '0;
      word[0]                   = p.nim;
      word[1]                   = p.j1_64;
      word[2]                   = p.tim_en;
      word[3]                   = p.erdi_en;
      word[15:8]                = p.exp_c2;
      word[HPM_CFG_TIM_AIS+:2]  = 2'(p.tim_ais);
      word[HPM_CFG_UNEQ_AIS+:2] = 2'(p.uneq_ais);
      word[HPM_CFG_PLM_AIS+:2]  = 2'(p.plm_ais);
      return word;
    endfunction

    task write_path_cfg(fzo_tb_path_model p);
      env.apb.write(U_HPM, HPM_CFG + p.record, path_cfg_word(p));
    endtask

    task write_path_trace(fzo_tb_path_model p, const ref byte_t q[$]);
      for (int w = 0; w < q.size() / 4; w++)
        env.apb.write(U_HPM, HPM_EXP + 16 * p.record + w, {q[4*w], q[4*w+1], q[4*w+2], q[4*w+3]});
      foreach (q[i]) p.exp_trace[i] = q[i];
    endtask

    // Accepted trace of a path against the model, undefined before the first
    // acceptance
    task check_accepted_trace(fzo_tb_path_model p, string where);
      int unsigned len = p.j1_64 ? 64 : 16;
      if (!p.j1_valid) env.fail($sformatf("%s: plan has no accepted trace to compare", where));
      for (int w = 0; w < len / 4; w++) begin
        bit [31:0] value;
        bit [31:0] model_value;
        env.apb.read(U_HPM, HPM_ACC + 16 * p.record + w, value);
        model_value = {p.j1_acc[4*w], p.j1_acc[4*w+1], p.j1_acc[4*w+2], p.j1_acc[4*w+3]};
        if (value != model_value)
          env.fail($sformatf(
                   "%s: path %0d accepted trace word %0d reads %08h, model %08h",
                   where,
                   p.record,
                   w,
                   value,
                   model_value
                   ));
      end
    endtask

    // A 16-byte trace with its CRC-7, or a 64-byte trace ending in CR/LF
    static function void make_path_trace(string text, bit long_trace, ref byte_t q[$]);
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

    // Line, paths and models first, so that configure sees the path models
    task start(bit with_sink, int line_ppm);
      env.make_line(sdh, offset, line_ppm);
      provision();
      env.provision_models(with_sink);
      bring_up_keep();
    endtask
  endclass

  // Pointer moves on every STS-1: increments, decrements and NDF
  class test_hpi_moves extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpi_moves");
    endfunction

    function void provision();
      for (int unsigned s = 0; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 20 + 3 * s));
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        if (number < 5) continue;
        if ((number + h) % 6 == 0) p.just_next = (h % 2) ? JUST_INC : JUST_DEC;
        if (number == 20 + h % 8) p.ndf_next = 40 + h;
      end
    endfunction

    task per_frame(int unsigned number);
      hpi_slots = '{number % env.sts_num, (number + 7) % env.sts_num, (number + 21) % env.sts_num};
    endtask

    task run();
      start(0, ppm);
      hpi_slots = '{0, 1, 2};
      poll_frames(0, frames);
      if (env.hpi.slot[0].inc_count + env.hpi.slot[0].dec_count == 0)
        env.fail("no justification reached slot 0");
    endtask
  endclass

  // AIS, invalid pointers, LOP and recovery by three new pointers
  class test_hpi_states extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpi_states");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path p0 = src.path[0];
      fzo_tb_path p1 = src.path[1];
      fzo_tb_path p2 = src.path[2];
      // slot 0: two AIS frames, then five, then NDF recovery
      p0.ais = (number >= 6 && number < 8) || (number >= 12 && number < 17);
      if (number == 17) p0.ndf_next = 150;
      // slot 1: seven invalid pointers, then eight, then three new pointers
      if ((number >= 6 && number < 13) || (number >= 16 && number < 24))
        p1.word_override = 16'h0000;
      if (number == 28) p1.ptr = 60;
      // slot 2: NDF with an out-of-range offset, once and then eight times
      if (number == 6 || (number >= 10 && number < 18))
        p2.word_override = {NDF_ON, src.ss_bits(), 10'd800};
      if (number >= 22 && number < 25) p2.word_override = {NDF_OFF, src.ss_bits(), 10'd100};
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0, 1, 2, 3};
      poll_frames(0, frames);
    endtask
  endclass

  // Alternating AIS and normal pointers: LOP in SONET, NORM kept in SDH
  class test_hpi_alt extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "hpi_alt");
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      src.path[0].ais = (number >= 6 && number < 26 && number % 2 == 0);
      src.path[4].ais = (number >= 6 && number < 9);
      if (number == 26) src.path[0].ndf_next = 100;
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0, 4};
      poll_frames(0, frames);
      if (!sdh && env.hpi.slot[0].state == P_NORM && frames < 30)
        env.fail("plan did not reach LOP in SONET mode");
    endtask
  endclass

  // Two and three bit errors in an increment or decrement word
  class test_hpi_vote extends fzo_tb_path_test;
    bit vote8;
    function new(fzo_tb_env env);
      super.new(env, "hpi_vote");
      void'($value$plusargs("vote8=%d", vote8));
    endfunction

    task config_paths();
      env.hpi.vote8 = vote8;
      env.apb.write(U_HPI, HPI_CTRL, {31'b0, vote8});
    endtask

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path       p = src.path[0];
      bit         [9:0] v = 10'(p.ptr);
      case (number)
        // increment, two D bits hit
        8: begin
          p.just_next     = JUST_INC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ I_MASK ^ 10'b01_0000_0100};
        end
        // decrement, one I and one D bit hit
        14: begin
          p.just_next     = JUST_DEC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ D_MASK ^ 10'b10_0100_0000};
        end
        // increment with two I bits missing and one D bit hit: majority yes, 8 of 10 no
        20: begin
          p.just_next     = JUST_INC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ I_MASK ^ 10'b10_1000_0001};
        end
        // decrement, two I bits hit
        30: begin
          p.just_next     = JUST_DEC;
          p.word_override = {NDF_OFF, src.ss_bits(), v ^ D_MASK ^ 10'b00_1000_1000};
        end
        default: ;
      endcase
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0};
      poll_frames(0, frames);
      if (env.hpi.slot[0].inc_count == 0 || env.hpi.slot[0].dec_count == 0)
        env.fail("model saw no justification from the voted words");
    endtask
  endclass

  // Concatenation indicator lost on one member of the largest group
  class test_hpi_conc extends fzo_tb_path_test;
    int unsigned victim;
    function new(fzo_tb_env env);
      super.new(env, "hpi_conc");
    endfunction

    function void provision();
      int unsigned size = env.sts_num == 48 ? 48 : 48;
      void'(env.src.add_path(0, size, 120));
      if (env.sts_num == 192) begin
        for (int unsigned s = 0; s < 192; s++)
        if (s % 4 != 0) void'(env.src.add_path(s, 1, 30 + s));
      end
      victim = env.src.path[0].slot[17];
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      fzo_tb_path p = src.path[0];
      if (number == 10) begin
        p.member_word[victim]      = {NDF_OFF, src.ss_bits(), 10'd120};
        p.member_word_left[victim] = 12;
      end
      if (number == 30) begin
        p.member_word[victim]      = 16'hFFFF;
        p.member_word_left[victim] = 4;
      end
      if (number >= 8 && number % 5 == 0) p.just_next = JUST_INC;
    endfunction

    task run();
      start(0, ppm);
      hpi_slots = '{0, victim, env.src.path[0].slot[1]};
      poll_frames(0, frames);
    endtask
  endclass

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
  // Elastic store and drop bus
  // ===========================================================================

  // Mixed structure with moving pointers; the sink checks every payload byte
  class test_es_drop extends fzo_tb_path_test;
    int unsigned every;
    function new(fzo_tb_env env);
      super.new(env, "es_drop");
      every = 8;
      void'($value$plusargs("every=%d", every));
    endfunction

    function void provision();
      int unsigned g = env.sts_num / 3;
      void'(env.src.add_path(1, 3, 200));
      void'(env.src.add_path(2, 12, 300));
      for (int unsigned s = 0; s < env.sts_num; s++)
      if (s % g != 1 && (s % g) % (g / 4) != 2) void'(env.src.add_path(s, 1, 10 + 5 * s));
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number < 6) return;
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        if ((number + h) % every == 0) begin
          if (p.ptr < 30) p.just_next = JUST_INC;
          else if (p.ptr > 750) p.just_next = JUST_DEC;
          else p.just_next = ((number / every + h) % 2) ? JUST_INC : JUST_DEC;
        end
      end
    endfunction

    task run();
      start(1, ppm);
      hpi_slots = '{1, 2, 0};
      poll_frames(0, frames);
      report();
    endtask

    function void report();
      int unsigned bytes = 0;
      int unsigned j1 = 0;
      int unsigned adj = 0;
      int unsigned lost = 0;
      int unsigned duplicated = 0;
      int unsigned mismatched = 0;
      foreach (env.sink.head[h]) begin
        lost += env.sink.head[h].lost;
        duplicated += env.sink.head[h].duplicated;
        mismatched += env.sink.head[h].mismatched;
        bytes += env.sink.head[h].bytes_checked;
        j1 += env.sink.head[h].j1_checked;
        adj += env.sink.head[h].inc_seen + env.sink.head[h].dec_seen;
        if (env.sink.head[h].bytes_checked == 0)
          env.fail($sformatf("no drop payload checked for head %0d", h));
        if (env.sink.head[h].late_ndf != 0)
          env.fail($sformatf(
                   "head %0d sent %0d NDF after the first %0d frames with no new pointer upstream",
                   h,
                   env.sink.head[h].late_ndf,
                   env.sink.settle_frames
                   ));
      end
      $display("FIGURE top_%s_bytes_checked %0d", name, bytes);
      $display("FIGURE top_%s_j1_checked %0d", name, j1);
      $display("FIGURE top_%s_drop_adjustments %0d", name, adj);
      $display("FIGURE top_%s_bytes_lost_or_duplicated %0d", name, lost + duplicated);
      $display("FIGURE top_%s_bytes_lost %0d", name, lost);
      $display("FIGURE top_%s_bytes_duplicated %0d", name, duplicated);
      $display("FIGURE top_%s_bytes_mismatched %0d", name, mismatched);
      if (lost + duplicated + mismatched != 0)
        env.fail($sformatf(
                 "%0d bytes lost, %0d duplicated and %0d other payload bytes wrong on the drop bus",
                 lost,
                 duplicated,
                 mismatched
                 ));
    endfunction
  endclass

  // Every pointer justifies once every four frames on the full line
  class test_fullline extends test_es_drop;
    function new(fzo_tb_env env);
      super.new(env);
      name  = "fullline";
      every = 4;
    endfunction

    function void provision();
      for (int unsigned s = 0; s < env.sts_num; s++) void'(env.src.add_path(s, 1, 100 + 2 * s));
    endfunction

    // Odd slots always increment and even slots always decrement, so every
    // generator has to follow at its own maximum rate.
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      if (number < 6) return;
      foreach (src.path[h])
      if ((number + h) % 4 == 0) src.path[h].just_next = (h % 2) ? JUST_INC : JUST_DEC;
    endfunction

    // The sink counts every fault to the end instead of stopping at the first,
    // so the report gives the real number of bytes lost or duplicated.
    task run();
      start(1, 0);
      env.sink.tally = 1;
      hpi_slots      = '{0};
      chk_frm        = 1;
      poll_frames(0, frames);
      report();
    endtask
  endclass

  // ===========================================================================
  // Low-order layer
  // ===========================================================================

  // Every STS-1 carries 28 VT1.5 and justifies once every four frames, and
  // every VT pointer moves. The sink follows each tributary by the VT pointers
  // it sees on the drop bus and counts its bytes against the source.
  class test_lo_fullline extends test_fullline;
    int unsigned vt_every;

    function new(fzo_tb_env env);
      super.new(env);
      name     = "lo_fullline";
      vt_every = 4;
      void'($value$plusargs("vt_every=%d", vt_every));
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
      if (number < 24 || number % 4 != 0) return;
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        foreach (p.trib[k]) begin
          if ((number / 4 + h + k / 4) % vt_every != 0) continue;
          p.trib[k].just_next = (k % 2) ? JUST_INC : JUST_DEC;
        end
      end
    endfunction

    task run();
      start(1, 0);
      env.sink.tally = 1;
      hpi_slots      = '{0};
      chk_frm        = 1;
      poll_frames(0, frames);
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
        watch = '{0, 476, TRIBS_PER_SLOT * p.slot[1], TRIBS_PER_SLOT * p.slot[2],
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
    function void vc3_byte(fzo_tb_lo_event e);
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
          ne_of[t][e.frame] += (sdh ? m.b3_blocks : m.b3_viol) - b3_seen[t];
          fe_of[t][e.frame] += m.rei_sum - rei_seen[t];
          b3_seen[t]  = sdh ? m.b3_blocks : m.b3_viol;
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

    // AIS action of the record, with the default choices of a PT tributary
    // whose label, trace and RDI stay clean
    function void on_record(lpm_report_t report);
      bit     act = report.defect[fzo_pkg::DEF_LP_AIS] || report.defect[fzo_pkg::DEF_LP_LOP] ||
                    report.defect[fzo_pkg::DEF_LP_SRV] || report.defect[fzo_pkg::DEF_LP_INIT];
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
      if (report.bip_valid) begin
        s.ne += sdh ? int'(report.bip_err != 0) : report.bip_err;
        s.fe += sdh ? int'(report.rei != 0) : report.rei;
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
  // Receive latency
  // ===========================================================================

  // The fill of slot 0 read at many instants fixes the cycle in which a byte
  // that entered the line is written into the elastic store. The latency
  // excluding the fill adds the store's own write, read and output cycles.
  class test_latency extends fzo_tb_path_test;
    longint sample_t   [$];
    int     sample_fill[$];
    function new(fzo_tb_env env);
      super.new(env, "latency");
    endfunction

    longint in_sorted [$];
    longint out_sorted[$];

    // Number of values not above a limit in an ascending list
    static function int unsigned count_upto(const ref longint list[$], input longint limit);
      int lo = 0;
      int hi = list.size();
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (list[mid] <= limit) lo = mid + 1;
        else hi = mid;
      end
      return lo;
    endfunction

    task run();
      longint min_total = -1;
      int     best_d = -1;
      int     best_cost = 1 << 30;
      int     cost                [400];
      int     best_list           [  $];
      env.make_line(sdh, offset, 0);
      env.src.probe_head = 0;
      provision();
      env.provision_models(1);
      bring_up_keep();
      poll_frames(0, 6);
      for (int k = 0; k < 200; k++) begin
        bit     [31:0] value;
        longint        t0;
        env.wait_cycles($urandom_range(3, 97));
        t0 = env.vif.cycle;
        env.apb.read(U_ES, ES_SLOT + 0, value);
        sample_t.push_back((t0 + env.vif.cycle) / 2);
        sample_fill.push_back(int'(value[14:10]));
      end
      poll_frames(env.src.frame_count, env.src.frame_count + 1);
      foreach (env.sink.out_time[i]) begin
        if (env.src.in_time.exists(
                i
            ) && (min_total < 0 || env.sink.out_time[i] - env.src.in_time[i] < min_total))
          min_total = env.sink.out_time[i] - env.src.in_time[i];
      end
      if (min_total < 0) env.fail("no probed byte reached the drop bus");
      foreach (env.src.in_time[i]) in_sorted.push_back(env.src.in_time[i]);
      foreach (env.sink.out_time[i]) out_sorted.push_back(env.sink.out_time[i] - 2);
      in_sorted.sort();
      out_sorted.sort();
      // The cost of a candidate is the number of samples off the most common
      // constant. The true delay sits in the middle of the cheapest run,
      // because only samples close to a write disagree there.
      for (int d = 0; d < 400; d++) begin
        int c              [$];
        int mode_value = 0;
        int mode_count = 0;
        int run = 0;
        foreach (sample_t[j])
        c.push_back(sample_fill[j] - int'(count_upto(in_sorted, sample_t[j] - d - 1
                    )) + int'(count_upto(out_sorted, sample_t[j])));
        c.sort();
        foreach (c[j]) begin
          run = (j > 0 && c[j] == c[j-1]) ? run + 1 : 1;
          if (run > mode_count) begin
            mode_count = run;
            mode_value = c[j];
          end
        end
        cost[d] = c.size() - mode_count;
      end
      foreach (cost[d]) if (cost[d] < best_cost) best_cost = cost[d];
      foreach (cost[d]) if (cost[d] == best_cost) best_list.push_back(d);
      best_d = best_list[best_list.size()/2];
      $display("FIGURE top_rx_latency_total_min_cycles %0d", min_total);
      $display("FIGURE top_rx_latency_fit_outliers %0d of %0d", best_cost, sample_t.size());
      $display("FIGURE top_rx_latency_fit_range %0d to %0d", best_list[0] + 4, best_list[$] + 4);
      $display("FIGURE top_rx_latency_cycles %0d", best_d + 4);
      if (best_list[$] - best_list[0] > 16 || best_cost > sample_t.size() / 10)
        env.fail($sformatf(
                 "fill samples fit no single latency (delays %0d to %0d, %0d outliers)",
                 best_list[0],
                 best_list[$],
                 best_cost
                 ));
      if (best_d + 4 > 96) env.fail($sformatf("receive latency %0d cycles exceeds 96", best_d + 4));

      // The fit is counted on the clock, so it is given one more cycle
      if (best_list[$] - best_list[0] <= 16 && best_cost <= sample_t.size() / 10) begin
        fzo_tb_cov_pkg::latency_fits++;
        env.wait_cycles(1);
      end
    endtask
  endclass

  // ===========================================================================
  // Resets of one clock domain in mid-traffic
  // ===========================================================================

  // Core reset alone: PSLVERR while in reset and sweeping, idle outputs, an
  // access in the first pclk cycle after the release, then a fresh start
  class test_reset_core extends fzo_tb_test;
    function new(fzo_tb_env env);
      super.new(env, "reset_core");
      chk_soh    = 1;
      chk_counts = 1;
    endfunction

    task run();
      bit          [31:0] rdata;
      bit                 err;
      longint             release_cycle;
      int unsigned        busy_reads = 0;
      bring_up();
      env.src.ber = 5.0e-6;
      env.apb.write(U_GLOB, G_SCRATCH, 32'hA5A5_0001);
      poll_frames(0, 8);

      env.wait_frame(9, 40);
      env.vif.rst_n = 0;
      env.apb.access(0, reg_addr(U_GLOB, G_ID), '0, rdata, err);
      if (!err || rdata != 0)
        env.fail($sformatf("read during core reset: PSLVERR %0d data %08h", err, rdata));
      repeat (200) begin
        @(negedge env.vif.clk);
        if (env.vif.drop_valid !== 1'b0 || env.vif.irq !== 1'b0 || env.vif.add_req !== 1'b0)
          env.fail("drop bus, add request or irq active during core reset");
      end

      // release, then an access in the first pclk cycle
      @(negedge env.vif.clk);
      env.vif.rst_n = 1;
      release_cycle = env.vif.cycle;
      env.reset_models();
      env.tick_q.push_back(env.vif.cycle + 2);
      env.apb.access(0, reg_addr(U_GLOB, G_SCRATCH), '0, rdata, err);
      if (!err && rdata != 0) env.fail($sformatf("SCRATCH %08h after core reset", rdata));
      while (1) begin
        env.apb.access(0, reg_addr(U_GLOB, G_ID), '0, rdata, err);
        if (!err) break;
        busy_reads++;
        if (env.vif.drop_valid === 1'b1)
          env.fail("drop bus active while the core still answers PSLVERR");
        if (busy_reads > 2000) env.fail("core never left its sweep");
      end
      $display("FIGURE top_reset_core_busy_reads %0d", busy_reads);
      $display("FIGURE top_reset_core_ready_cycles %0d", env.vif.cycle - release_cycle);
      env.apb.read(U_GLOB, G_MODE, rdata);
      if (rdata != 0) env.fail($sformatf("MODE %08h after core reset", rdata));
      env.apb.read(U_FRM, FRM_OOF_COUNT, rdata);
      if (rdata != 0) env.fail($sformatf("OOF_COUNT %0d after core reset", rdata));
      env.set_mode(sdh);
      poll_frames(env.src.frame_count + 1, env.src.frame_count + frames);
    endtask
  endclass

  // Host reset alone: the transfer in flight is aborted, traffic goes on and
  // the first access after the release is served
  class test_reset_host extends fzo_tb_path_test;
    function new(fzo_tb_env env);
      super.new(env, "reset_host");
      chk_soh    = 1;
      chk_counts = 1;
    endfunction

    task run();
      bit [31:0] rdata;
      bit        err;
      start(1, 0);
      // errors only in the transport overhead, so the drop payload stays exact
      env.src.protect_payload = 1;
      env.src.ber             = 1.0e-4;
      hpi_slots               = '{0};
      env.apb.write(U_GLOB, G_SCRATCH, 32'h5A5A_0002);
      poll_frames(0, 8);

      env.wait_frame(9, 30);
      fork
        begin
          env.apb.access(0, reg_addr(U_HPI, HPI_SLOT + 0), '0, rdata, err);
        end
        begin
          repeat (2) @(negedge env.vif.pclk);
          env.vif.presetn = 0;
        end
      join
      if (env.apb.aborted != 1) env.fail("transfer in flight was not aborted by the host reset");
      repeat (10) @(negedge env.vif.pclk);
      if (env.vif.pready !== 1'b0) env.fail("PREADY high during host reset");
      env.vif.presetn = 1;
      env.apb.access(0, reg_addr(U_GLOB, G_SCRATCH), '0, rdata, err, 0);
      if (err || rdata != 32'h5A5A_0002)
        env.fail($sformatf("first access after host reset: PSLVERR %0d data %08h", err, rdata));
      poll_frames(10, frames);
      report();
    endtask

    function void report();
      int unsigned bytes = 0;
      foreach (env.sink.head[h]) bytes += env.sink.head[h].bytes_checked;
      if (bytes == 0) env.fail("no drop payload checked");
      $display("FIGURE top_reset_host_bytes_checked %0d", bytes);
    endfunction
  endclass

  // ===========================================================================
  // Receive-path rework: reprovisioning, LOS and LOF, traces, provisioning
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

    function new(fzo_tb_env env);
      super.new(env, "reprov");
      split_at = 56;
      join_at  = 112;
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
        p          = src.add_path(0, 1, 20);
        p.ndf_next = 20;
        void'(src.add_path(member_1, 1, 60));
        void'(src.add_path(member_2, 1, 140));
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

  // ===========================================================================
  // Environment self-check, no design involved
  // ===========================================================================

  // Runs the source straight into the model: clean frames must give no parity
  // error and every pointer must follow the source.
  class test_env_selfcheck extends fzo_tb_test;
    int prev_j1[int unsigned];

    function new(fzo_tb_env env);
      super.new(env, "env_selfcheck");
    endfunction

    // Presents a line frame to the drop sink with the marks the source knows,
    // which checks the sink's own rules (SS = 10 needs SDH mode).
    function void feed_sink(fzo_tb_frame fr);
      int unsigned n = env.sts_num;
      for (int unsigned w = 0; w < n * 810 / 4; w++) begin
        int unsigned        row = w / (n * 90 / 4);
        int unsigned        col = (w / (n / 4)) % 90;
        bit          [31:0] data;
        bit          [ 3:0] spe;
        bit          [ 3:0] j1;
        for (int b = 0; b < 4; b++) begin
          int unsigned at = 4 * w + b;
          int unsigned slot = at % n;
          int unsigned h = env.sink.head_of[slot];
          int          q;
          int          j1_here;
          data[31-8*b-:8] = fr.plain[at];
          spe[3-b]        = 0;
          j1[3-b]         = 0;
          if (h == 'hFFFF) continue;
          if (col < 3) spe[3-b] = (row == 3 && col == 2 && fr.just[h] == JUST_DEC);
          else spe[3-b] = !(row == 3 && col == 3 && fr.just[h] == JUST_INC);
          q       = (col == 2) ? -1 : ((row + 6) % 9) * 87 + col - 3;
          j1_here = (row < 3 && col >= 3) ? (prev_j1.exists(h) ? prev_j1[h] : -2) : fr.j1_pos[h];
          j1[3-b] = spe[3-b] && slot == h && q == j1_here;
        end
        env.sink.sample(w == 0, data, spe, j1, 0);
        if (env.sink.error != "") env.fail({"selfcheck sink: ", env.sink.error});
      end
      foreach (fr.j1_pos[h]) prev_j1[h] = fr.j1_pos[h];
    endfunction

    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      foreach (src.path[h]) begin
        if (h == 0 && number > 24) continue;
        if (number >= 6 && (number + h) % 4 == 0)
          src.path[h].just_next = ((h / 3) % 2) ? JUST_INC : JUST_DEC;
      end
      if (number == 30) src.path[0].ndf_next = 300;
    endfunction

    task run();
      int unsigned b3;
      fzo_tb_path  p;
      env.make_line(sdh, 0, 0);
      env.src.plan = this;
      for (int unsigned s = 0; s < env.sts_num; s++)
        if (s % 16 != 1 && s % 4 != 2) void'(env.src.add_path(s, 1, 50 + s));
      p    = env.src.add_path(1, 3, 90);
      p.c2 = 8'h13;
      p    = env.src.add_path(2, 12, 120);
      env.provision_models(1);
      env.sink.adopt_first = 1;
      for (int unsigned f = 0; f < frames; f++) begin
        fzo_tb_frame fr = new();
        fr.number = f;
        env.src.plan.frame_plan(env.src, f);
        env.src.build(fr);
        if (sdh) feed_sink(fr);
        env.frm.check(fr, 0);
        env.soh.frame(fr, env.frm);
        env.hpm.frame(fr);
        if (f < 3) continue;
        foreach (env.src.path[h]) begin
          fzo_tb_slot_model m = env.hpi.slot[h];
          if (m.state != P_NORM || m.offset != env.src.path[h].ptr)
            env.fail($sformatf(
                     "selfcheck frame %0d head %0d: model state %0d offset %0d, source %0d",
                     f,
                     h,
                     m.state,
                     m.offset,
                     env.src.path[h].ptr
                     ));
          foreach (env.src.path[h].slot[k])
          if (k > 0 && env.hpi.slot[env.src.path[h].slot[k]].state != P_CONC)
            env.fail($sformatf(
                     "selfcheck member %0d state %0d",
                     env.src.path[h].slot[k],
                     env.hpi.slot[env.src.path[h].slot[k]].state
                     ));
          if (f > 8 && (!env.hpm.path[h].c2_valid || env.hpm.path[h].c2_acc != env.src.path[h].c2))
            env.fail($sformatf("selfcheck head %0d C2 %02h", h, env.hpm.path[h].c2_acc));
          if (f == 8) env.hpm.path[h].b3_viol = 0;
          if (f > 8 && f < 30 && env.hpm.path[h].b3_viol != 0)
            env.fail($sformatf("selfcheck frame %0d head %0d B3 errors", f, h));
        end
      end
      if (env.soh.b1_viol != 0 || env.soh.b2_viol != 0)
        env.fail("selfcheck B1 or B2 errors on clean frames");
      if (env.hpm.path[0].b3_checks < frames - 6) env.fail("selfcheck B3 not checked");
      if (env.hpi.slot[0].inc_count + env.hpi.slot[0].dec_count == 0)
        env.fail("selfcheck no justification seen");
      if (sdh) begin
        foreach (env.sink.head[h])
        if (env.sink.head[h].bytes_checked == 0)
          env.fail($sformatf("selfcheck sink checked nothing on %0d", h));
        $display("FIGURE top_env_selfcheck_sink_bytes %0d", env.sink.head[0].bytes_checked);
      end

      // line errors must now show in every parity
      env.src.ber = 2.0e-5;
      for (int unsigned f = frames; f < frames + 10; f++) begin
        fzo_tb_frame fr = new();
        fr.number = f;
        env.src.build(fr);
        env.frm.check(fr, 0);
        env.soh.frame(fr, env.frm);
        env.hpm.frame(fr);
      end
      b3 = 0;
      foreach (env.hpm.path[h]) b3 += env.hpm.path[h].b3_viol;
      if (env.soh.b1_viol == 0 || env.soh.b2_viol == 0 || b3 == 0)
        env.fail($sformatf(
                 "selfcheck errors not seen by the model: %0d %0d %0d",
                 env.soh.b1_viol,
                 env.soh.b2_viol,
                 b3
                 ));
      $display("FIGURE top_env_selfcheck_b1_b2_b3 %0d %0d %0d", env.soh.b1_viol, env.soh.b2_viol,
               b3);
    endtask
  endclass

  // ===========================================================================
  // Register header against the unit windows
  // ===========================================================================

  import "DPI-C" function int tb_top_reg_count();
  import "DPI-C" function void tb_top_reg_info(
    input  int index,
    output int address,
    output int access,
    output int has_reset,
    output int reset,
    output int wmask
  );

  localparam int unsigned ACCESS_RO = 0;
  localparam int unsigned ACCESS_RW = 1;
  localparam int unsigned ACCESS_WC = 3;

  class test_regs_header extends fzo_tb_test;
    int unsigned mismatches;

    function new(fzo_tb_env env);
      super.new(env, "regs_header");
    endfunction

    function void mismatch(bit [23:0] address, string what, bit [31:0] expected, bit [31:0] seen);
      $display("MISMATCH %06h %s: expected %08h, seen %08h", address, what, expected, seen);
      mismatches++;
    endfunction

    // The line and the system timing stay off, so every status register
    // still holds its reset value when it is read.
    task run();
      int unsigned checked = 0;
      env.vif.rst_n   = 0;
      env.vif.presetn = 0;
      env.wait_cycles(20);
      env.vif.presetn = 1;
      env.vif.rst_n   = 1;
      env.apb.wait_ready(4000);

      for (int index = 0; index < tb_top_reg_count(); index++) begin
        int        address;
        int        access;
        int        has_reset;
        int        reset;
        int        wmask;
        bit [31:0] rdata;
        bit [31:0] value;
        bit        err;

        tb_top_reg_info(index, address, access, has_reset, reset, wmask);

        // CONC of a group the build does not have
        if (address[23:20] == U_HPI && address[19:2] >= 'h040 && address[19:2] < 'h080 &&
            address[19:2] - 'h040 >= env.sts_num / 3)
          continue;

        // change bits and write-only words are not compared
        if (access != ACCESS_RO && access != ACCESS_RW && access != ACCESS_WC) continue;

        env.apb.access(0, address[23:0], '0, rdata, err);
        if (err) begin
          mismatch(address[23:0], "read answered PSLVERR", 0, rdata);
          continue;
        end
        if (has_reset && rdata != reset) mismatch(address[23:0], "reset", reset, rdata);
        checked++;

        if (access == ACCESS_RW) begin
          bit [31:0] original = rdata;
          value = wmask;
          repeat (2) begin
            env.apb.access(1, address[23:0], value, rdata, err);
            if (err) mismatch(address[23:0], "write answered PSLVERR", 0, 0);
            env.apb.access(0, address[23:0], '0, rdata, err);
            if (rdata != (value & wmask))
              mismatch(address[23:0], $sformatf("write %08h", value), value & wmask, rdata);
            value = ~value;
          end
          env.apb.access(1, address[23:0], original, rdata, err);
        end
      end

      $display("FIGURE top_regs_header_checked %0d", checked);
      if (checked == 0) env.fail("no register checked");
      if (mismatches != 0) env.fail($sformatf("%0d register mismatches", mismatches));
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================

  function automatic fzo_tb_test make_test(string name, fzo_tb_env env);
    case (name)
      "regs_header": begin
        test_regs_header t = new(env);
        return t;
      end
      "reg_access": begin
        test_reg_access t = new(env);
        return t;
      end
      "frm_acquire": begin
        test_frm_acquire t = new(env);
        return t;
      end
      "frm_oof": begin
        test_frm_oof t = new(env);
        return t;
      end
      "frm_lof": begin
        test_frm_lof t = new(env);
        return t;
      end
      "frm_los": begin
        test_frm_los t = new(env);
        return t;
      end
      "frm_slip": begin
        test_frm_slip t = new(env);
        return t;
      end
      "env_selfcheck": begin
        test_env_selfcheck t = new(env);
        return t;
      end
      "soh_bip": begin
        test_soh_bip t = new(env);
        return t;
      end
      "soh_rei": begin
        test_soh_rei t = new(env);
        return t;
      end
      "soh_kbytes": begin
        test_soh_kbytes t = new(env);
        return t;
      end
      "soh_j0": begin
        test_soh_j0 t = new(env);
        return t;
      end
      "hpi_moves": begin
        test_hpi_moves t = new(env);
        return t;
      end
      "hpi_states": begin
        test_hpi_states t = new(env);
        return t;
      end
      "hpi_alt": begin
        test_hpi_alt t = new(env);
        return t;
      end
      "hpi_vote": begin
        test_hpi_vote t = new(env);
        return t;
      end
      "hpi_conc": begin
        test_hpi_conc t = new(env);
        return t;
      end
      "hpm_c2": begin
        test_hpm_c2 t = new(env);
        return t;
      end
      "hpm_j1": begin
        test_hpm_j1 t = new(env);
        return t;
      end
      "hpm_g1": begin
        test_hpm_g1 t = new(env);
        return t;
      end
      "es_drop": begin
        test_es_drop t = new(env);
        return t;
      end
      "fullline": begin
        test_fullline t = new(env);
        return t;
      end
      "lo_fullline": begin
        test_lo_fullline t = new(env);
        return t;
      end
      "lo_tu3": begin
        test_lo_tu3 t = new(env);
        return t;
      end
      "lo_tu3_defects": begin
        test_lo_tu3_defects t = new(env);
        return t;
      end
      "lo_tu3_reprov": begin
        test_lo_tu3_reprov t = new(env);
        return t;
      end
      "lo_tu3_vc3": begin
        test_lo_tu3_vc3 t = new(env);
        return t;
      end
      "lo_deg": begin
        test_lo_deg t = new(env);
        return t;
      end
      "lo_exc": begin
        test_lo_exc t = new(env);
        return t;
      end
      "lo_tim": begin
        test_lo_tim t = new(env);
        return t;
      end
      "lo_sink_selfcheck": begin
        test_lo_sink_selfcheck t = new(env);
        return t;
      end
      "lo_ptr": begin
        test_lo_ptr t = new(env);
        return t;
      end
      "lo_defects": begin
        test_lo_defects t = new(env);
        return t;
      end
      "lo_pm": begin
        test_lo_pm t = new(env);
        return t;
      end
      "lo_ais": begin
        test_lo_ais t = new(env);
        return t;
      end
      "lo_reprov": begin
        test_lo_reprov t = new(env);
        return t;
      end
      "lo_ber": begin
        test_lo_ber t = new(env);
        return t;
      end
      "lo_irq": begin
        test_lo_irq t = new(env);
        return t;
      end
      "reset_core": begin
        test_reset_core t = new(env);
        return t;
      end
      "pm_bip": begin
        test_pm_bip t = new(env);
        return t;
      end
      "latency": begin
        test_latency t = new(env);
        return t;
      end
      "reset_host": begin
        test_reset_host t = new(env);
        return t;
      end
      "reprov": begin
        test_reprov t = new(env);
        return t;
      end
      "los_lof": begin
        test_los_lof t = new(env);
        return t;
      end
      "hpm_trace": begin
        test_hpm_trace t = new(env);
        return t;
      end
      "prov": begin
        test_prov t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
