// =============================================================================
// fzo_tb_test_bench.svh : register access, reset and bench self-check tests
// =============================================================================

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

    // The line and sys_fp stay off, so every receive status register still
    // holds its reset value when it is read.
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
        int        frames;
        bit [31:0] rdata;
        bit [31:0] value;
        bit [31:0] present;
        bit [31:0] expected;
        bit [31:0] ignored;
        bit        err;

        tb_top_reg_info(index, address, access, has_reset, reset, wmask);

        // CONC of a group the build does not have
        if (address[23:20] == U_HPI && address[19:2] >= 'h040 && address[19:2] < 'h080 &&
            address[19:2] - 'h040 >= env.sts_num / 3)
          continue;

        // Transmit FORCE_AIS and FORCE_UNEQ bits of paths at STS_NUM * 4 / 3
        // or above read 0 and ignore writes, so they are expected as 0.
        present = '1;
        if (address[23:20] == U_TX && address[19:2] >= TX_FORCE_AIS &&
            address[19:2] < TX_FORCE_UNEQ + 8) begin
          int unsigned first = 32 * ((address[19:2] - TX_FORCE_AIS) % 8);
          int unsigned paths = env.sts_num * 4 / 3;
          for (int unsigned bit_index = 0; bit_index < 32; bit_index++)
            present[bit_index] = first + bit_index < paths;
        end

        // W1C and write-only words are not compared
        if (access != ACCESS_RO && access != ACCESS_RW && access != ACCESS_WC) continue;

        frames = env.add_frames;
        env.apb.access(0, address[23:0], '0, rdata, err);
        if (err) begin
          mismatch(address[23:0], "read answered PSLVERR", 0, rdata);
          continue;
        end

        // Without sys_fp the system timing runs on its own counter, so the add
        // bus opens at the first system frame after the sweeps. SYNC follows
        // add_fs_req at the ports and is not compared if the first one came
        // during the read. Once frames run, the TOH_STATUS fields of the last
        // frame are not compared, because the TOH_CFG patterns may force line
        // AIS and RDI-L and the J0 index follows the bytes sent.
        expected = reset & present;
        ignored  = '0;
        if (address[23:0] == reg_addr(U_TX, TX_HPTR + TX_STATUS)) begin
          expected[1] = frames != 0;
          ignored[1]  = env.add_frames != frames;
        end
        if (address[23:0] == reg_addr(U_TX, TX_TOH + TOH_STATUS) && env.add_frames != 0)
          ignored[7:0] = '1;

        if (has_reset && ((rdata ^ expected) & ~ignored) != 0)
          mismatch(address[23:0], "reset", expected, rdata);
        checked++;

        if (access == ACCESS_RW) begin
          bit [31:0] original = rdata;
          value = wmask;
          repeat (2) begin
            env.apb.access(1, address[23:0], value, rdata, err);
            if (err) mismatch(address[23:0], "write answered PSLVERR", 0, 0);
            env.apb.access(0, address[23:0], '0, rdata, err);
            if (rdata != (value & wmask & present))
              mismatch(address[23:0], $sformatf("write %08h", value), value & wmask & present,
                       rdata);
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
