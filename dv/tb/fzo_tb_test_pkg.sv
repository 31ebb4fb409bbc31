// =============================================================================
// fzo_tb_test_pkg.sv : top-level tests of every layer
// =============================================================================

package fzo_tb_test_pkg;

  import fzo_tb_pkg::*;
  import fzo_tb_model_pkg::*;
  import fzo_tb_env_pkg::*;
  import fzo_tb_lpm_pkg::*;
  import fzo_tb_far_pkg::*;
  import fzo_tb_tx_pkg::*;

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
  // Base test with paths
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

  // ===========================================================================
  // Helpers of the layer files
  // ===========================================================================

  // A byte with count bits set, starting at bit shift
  function automatic byte_t wrong_bits(int unsigned count, int unsigned shift);
    byte_t mask = '0;
    for (int unsigned i = 0; i < count; i++) mask[(i+shift)%8] = 1'b1;
    return mask;
  endfunction

  function automatic string show(int unsigned values[$]);
    string text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return (text == "") ? "none" : text;
  endfunction

  // ===========================================================================
  // Tests by layer
  // ===========================================================================

  `include "fzo_tb_test_frm_soh.svh"
  `include "fzo_tb_test_bench.svh"
  `include "fzo_tb_test_ptr_es.svh"
  `include "fzo_tb_test_path.svh"
  `include "fzo_tb_test_lo.svh"
  `include "fzo_tb_test_tu3_mix.svh"
  `include "fzo_tb_test_counts.svh"
  `include "fzo_tb_test_ms_exc.svh"
  `include "fzo_tb_test_tx.svh"
  `include "fzo_tb_test_erdi.svh"
  `include "fzo_tb_test_erdi_counts.svh"
  `include "fzo_tb_test_erdi_lo.svh"
  `include "fzo_tb_test_conc_lanes.svh"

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
      "lo_tu3_ais": begin
        test_lo_tu3_ais t = new(env);
        return t;
      end
      "tu3_mix": begin
        test_tu3_mix t = new(env);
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
      "ms_exc": begin
        test_ms_exc t = new(env);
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
      "lo_ais_poh": begin
        test_lo_ais_poh t = new(env);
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
      "reprov_sec": begin
        test_reprov_sec t = new(env);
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
      "path_exc_erdi": begin
        test_path_exc_erdi t = new(env);
        return t;
      end
      "path_counts_erdi": begin
        test_path_counts_erdi t = new(env);
        return t;
      end
      "lo_exc_erdi": begin
        test_lo_exc_erdi t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

  function automatic fzo_tb_test make_tx_test(string name, fzo_tb_env env);
    case (name)
      "tx_selfcheck": begin
        test_tx_selfcheck t = new(env);
        return t;
      end
      "tx_model": begin
        test_tx_model t = new(env);
        return t;
      end
      "tx_loop": begin
        test_tx_loop t = new(env);
        return t;
      end
      "tx_just": begin
        test_tx_just t = new(env);
        return t;
      end
      "tx_release": begin
        test_tx_release t = new(env);
        return t;
      end
      "tx_rei": begin
        test_tx_rei t = new(env);
        return t;
      end
      "tx_rdi": begin
        test_tx_rdi t = new(env);
        return t;
      end
      "tx_reset": begin
        test_tx_reset t = new(env);
        return t;
      end
      "tx_add_silent": begin
        test_tx_add_silent t = new(env);
        return t;
      end
      "tx_lo_loop": begin
        test_tx_lo_loop t = new(env);
        return t;
      end
      "tx_tu3": begin
        test_tx_tu3 t = new(env);
        return t;
      end
      "tx_lo_back": begin
        test_tx_lo_back t = new(env);
        return t;
      end
      "tx_rei_erdi": begin
        test_tx_rei_erdi t = new(env);
        return t;
      end
      "lo_counts_erdi": begin
        test_lo_counts_erdi t = new(env);
        return t;
      end
      "conc_lanes": begin
        test_conc_lanes t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
