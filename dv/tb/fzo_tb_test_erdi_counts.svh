// =============================================================================
// fzo_tb_test_erdi_counts.svh : one-second path counts with ERDI
// =============================================================================

  // ===========================================================================
  // Near-end and far-end path counts with ERDI
  // ===========================================================================

  // Every path is PT and the odd paths have ERDI. From frame ERROR_FIRST to
  // ERROR_LAST some VCs of each path arrive with exactly three B3 bits wrong
  // and others with REI-P 3 in G1, in patterns that differ from path to
  // path. After every second of 4 frames PATH_PM0 of every path is read
  // against the model. In SONET a path with ERDI counts errored blocks and
  // the others count violations, and in SDH every path counts errored blocks.
  // PATH_STATUS must show the ERDI enable of every path at the end.
  class test_path_counts_erdi extends fzo_tb_path_test;
    localparam int unsigned SEC_FRAME = 4;
    localparam int unsigned SEC_FRAMES = 4;
    localparam int unsigned ERROR_FIRST = 8;
    localparam int unsigned ERROR_LAST = 27;
    localparam int unsigned B3_BITS = 3;
    localparam int unsigned REI_VALUE = 3;

    int unsigned seconds_seen;
    int unsigned seconds_checked;
    int unsigned mismatches;

    // what the source sent, and the model's counts before the errors
    int unsigned b3_planned[int unsigned];
    int unsigned rei_planned[int unsigned];
    int unsigned base_blocks[int unsigned];
    int unsigned base_viol[int unsigned];
    int unsigned base_rei[int unsigned];

    // compared counts by kind
    int unsigned ne_blocks;
    int unsigned ne_viol;
    int unsigned fe_blocks;
    int unsigned fe_viol;

    function new(fzo_tb_env env);
      super.new(env, "path_counts_erdi");
    endfunction

    static function bit b3_errored(int unsigned head, int unsigned number);
      return (3 * number + head) % 5 < 2;
    endfunction

    static function bit rei_errored(int unsigned head, int unsigned number);
      return (number + 2 * head) % 3 == 0;
    endfunction

    task config_paths();
      foreach (env.hpm.path[h]) begin
        env.hpm.path[h].erdi_en = h % 2;
        write_path_cfg(env.hpm.path[h]);
      end
    endtask

    // The B3 of the SPE made in this frame checks the previous one
    function void frame_plan(fzo_tb_line_src src, int unsigned number);
      bit active = number >= ERROR_FIRST && number <= ERROR_LAST;
      foreach (src.path[h]) begin
        bit b3 = active && b3_errored(h, number);
        bit rei = active && rei_errored(h, number);
        src.path[h].g1 = rei ? byte_t'(REI_VALUE << 4) : 8'h00;
        if (b3) src.path[h].bip_prev ^= byte_t'(8'h07 << (h % 6));
        if (!b3_planned.exists(h)) b3_planned[h] = 0;
        if (!rei_planned.exists(h)) rei_planned[h] = 0;
        b3_planned[h] += b3;
        rei_planned[h] += rei;
      end
    endfunction

    // ---- per second --------------------------------------------------------

    function void compare(string where, string counter, bit erdi, int unsigned seen,
                          int unsigned want);
      if (seen == want) return;
      mismatches++;
      $display("MISMATCH %s: %s %0d, model %0d (ERDI %0d)", where, counter, seen, want, erdi);
      defer($sformatf("%s: %s %0d, model %0d (ERDI %0d)", where, counter, seen, want, erdi));
    endfunction

    task check_second(int unsigned number);
      bit    [31:0] value;
      string        line = "";
      seconds_checked++;
      foreach (env.hpm.path[h]) begin
        fzo_tb_path_model p = env.hpm.path[h];
        int               far_end = env.far_key(p.record);
        int unsigned      ne = env.sec_done.exists(p.record) ? env.sec_done[p.record] : 0;
        int unsigned      fe = env.sec_done.exists(far_end) ? env.sec_done[far_end] : 0;
        string            where = $sformatf("frame %0d, second %0d, path %0d", number,
                                            env.seconds, p.record);
        bit               blocks = sdh || p.erdi_en;
        env.apb.read(U_DCPM, DCPM_PATH_PM0 + 4 * p.record, value);
        compare(where, "PATH_PM0 NE", p.erdi_en, value[15:0], 16'(ne));
        compare(where, "PATH_PM0 FE", p.erdi_en, value[31:16], 16'(fe));
        line = {line, $sformatf(" %0d/%0d", value[15:0], value[31:16])};
        if (blocks) begin
          ne_blocks += ne;
          fe_blocks += fe;
        end else begin
          ne_viol += ne;
          fe_viol += fe;
        end
      end
      $display("frame %0d, second %0d, NE/FE by path:%s", number, env.seconds, line);
    endtask

    task per_frame(int unsigned number);
      env.advance(env.vif.cycle);
      if (number == SEC_FRAME) begin
        foreach (env.hpm.path[h]) begin
          base_blocks[h] = env.hpm.path[h].b3_blocks;
          base_viol[h]   = env.hpm.path[h].b3_viol;
          base_rei[h]    = env.hpm.path[h].rei_sum;
        end
        env.apb.write(U_GLOB, G_SEC_LEN, 32'(SEC_FRAMES));
        env.sec_start = env.vif.cycle;
        env.sec_len   = SEC_FRAMES;
        seconds_seen  = env.seconds;
        return;
      end
      if (env.seconds == seconds_seen) return;
      seconds_seen = env.seconds;
      check_second(number);
    endtask

    // ---- run ---------------------------------------------------------------

    // The plan against the model's own count of what it received, so that a
    // wrong model cannot hide a missing error. The counts are taken from
    // frame SEC_FRAME on, because the model can take another byte for G1
    // before the first pointer is accepted.
    function void check_plan();
      foreach (env.hpm.path[h]) begin
        fzo_tb_path_model p = env.hpm.path[h];
        int unsigned      blocks = p.b3_blocks - base_blocks[h];
        int unsigned      viol = p.b3_viol - base_viol[h];
        int unsigned      rei = p.rei_sum - base_rei[h];
        if (!sdh && !p.erdi_en) rei /= REI_VALUE;
        if (blocks != b3_planned[h] || viol != B3_BITS * b3_planned[h] || rei != rei_planned[h])
          defer($sformatf(
                "path %0d: model got %0d errored VCs, %0d violations, %0d REI-P, plan %0d, %0d bits, %0d",
                h,
                blocks,
                viol,
                rei,
                b3_planned[h],
                B3_BITS,
                rei_planned[h]
                ));
      end
    endfunction

    // The ERDI enable of every path as the correlator stores it
    task check_prov();
      bit [31:0] value;
      foreach (env.hpm.path[h]) begin
        fzo_tb_path_model p = env.hpm.path[h];
        env.apb.read(U_DCPM, DCPM_PATH_STATUS + p.record, value);
        if (value[27] != p.erdi_en || value[20] != p.nim)
          defer($sformatf(
                "path %0d: PATH_STATUS %08h, provisioned ERDI %0d NIM %0d",
                p.record,
                value,
                p.erdi_en,
                p.nim
                ));
      end
    endtask

    task run();
      start(0, ppm);
      env.src.protect_ptr = 1;
      poll_frames(0, frames);
      check_prov();
      check_plan();
      $display("FIGURE top_%s_seconds_checked %0d", name, seconds_checked);
      $display("FIGURE top_%s_ne_blocks_violations %0d %0d", name, ne_blocks, ne_viol);
      $display("FIGURE top_%s_fe_blocks_violations %0d %0d", name, fe_blocks, fe_viol);
      $display("FIGURE top_%s_mismatches %0d", name, mismatches);
      if (seconds_checked < 6 || ne_blocks == 0 || fe_blocks == 0 ||
          (!sdh && (ne_viol == 0 || fe_viol == 0)))
        defer("the errors reached too few compared seconds");
      end_deferred();
    endtask
  endclass
