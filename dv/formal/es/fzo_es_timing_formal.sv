// =============================================================================
// fzo_es_timing_formal.sv : proof harness for the system timing
// =============================================================================

module fzo_es_timing_formal #(
    parameter int unsigned STS_NUM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic core_busy,
    input logic sys_fp
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  localparam int unsigned CYCLES = cycles_per_frame(STS_NUM);
  localparam int unsigned CYC_W = $clog2(CYCLES);

  fzo_es_pos_t pos;
  logic        add_req;
  logic        add_fs_req;
  logic        sys_frame;
  logic        locked;
  logic        misplaced;
  logic        rephase;
  logic        cut;

  fzo_es_timing #(
      .STS_NUM(STS_NUM)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .busy_i      (busy),
      .core_busy_i (core_busy),
      .sys_fp_i    (sys_fp),
      .pos_o       (pos),
      .add_req_o   (add_req),
      .add_fs_req_o(add_fs_req),
      .sys_frame_o (sys_frame),
      .locked_o    (locked),
      .misplaced_o (misplaced),
      .rephase_o   (rephase),
      .cut_o       (cut)
  );

  // ===========================================================================
  // History of misplaced pulses
  // ===========================================================================

  logic [CYC_W-1:0] last_phase_q;
  logic [CYC_W-1:0] prev_phase_q;
  logic [      1:0] miss_run_q;
  logic             init_q;

  // The proof starts in reset
  logic             start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;

  always_comb begin
    if (start_q) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_run_q   <= '0;
      last_phase_q <= '0;
      prev_phase_q <= '0;
      init_q       <= 1'b1;
    end else begin
      init_q <= 1'b0;
      if (sys_fp) begin
        prev_phase_q <= last_phase_q;
        last_phase_q <= u_dut.cyc_q;
        if (!misplaced || cut) begin
          miss_run_q <= '0;
        end else if (miss_run_q != 2'd3) begin
          miss_run_q <= miss_run_q + 2'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n && !init_q) begin
      // Counters stay in range
      assert (u_dut.cyc_q < CYC_W'(CYCLES));
      assert (u_dut.res_q < 7'd100);
      assert (u_dut.agree_q != 2'd3);

      // Agreement state against the pulse history
      if (u_dut.agree_q != '0) begin
        assert (u_dut.cand_q == last_phase_q);
        assert (miss_run_q >= u_dut.agree_q);
      end
      if (u_dut.agree_q == 2'd2) begin
        assert (prev_phase_q == u_dut.cand_q);
      end

      // A re-phase after the first pulse needs two earlier misplaced pulses
      // at the same phase as this one
      if (rephase) begin
        assert (miss_run_q >= 2'd2);
        assert (last_phase_q == u_dut.cyc_q);
        assert (prev_phase_q == u_dut.cyc_q);
      end

      // An in-phase pulse never moves the frame
      if (sys_fp && (u_dut.cyc_q == '0)) begin
        assert (!rephase);
      end
    end
  end

endmodule
