// =============================================================================
// fzo_tx_lpg_j2_formal.sv : proof harness for the J2 buffer state
// =============================================================================

// The state of one watched entry is kept by a plain flop written in the cycle
// of each write, as a one-cycle flop array would hold it. A read of that entry
// must return the same value.
module fzo_tx_lpg_j2_formal
  import fzo_tx_lpg_pkg::*;
#(
    parameter  int unsigned DEPTH       = 40,
    parameter  int unsigned SWEEP_AW    = 6,
    parameter  int unsigned SWEEP_LEN   = 44,
    parameter  int unsigned GROUP_BANKS = 1,
    localparam int unsigned AW          = $clog2(DEPTH),
    localparam int unsigned COUNT_W     = $clog2(SWEEP_LEN)
) (
    input logic clk,
    input logic rst_n,

    input logic [AW-1:0] watch_i,

    input logic          rd_en_i,
    input logic [AW-1:0] rd_addr_i,
    input logic          swap_load_i,
    input logic [AW-1:0] swap_addr_i,
    input logic [AW-1:0] commit_addr_i,
    input logic          swap_i,
    input logic          swap_sel_i,
    input logic          commit_i,
    input logic          commit_sel_i
);

  // ===========================================================================
  // Reset and sweep
  // ===========================================================================

  // The proof starts in reset and sees no later reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // The sweep runs from reset as in the generator but makes one pass only,
  // to keep the run short. A sweep that wraps is left to the bound checker.
  logic               sweep_q;
  logic [COUNT_W-1:0] sweep_count_q;
  logic [        1:0] quiet_q;
  logic               busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q       <= 1'b1;
      sweep_count_q <= '0;
      quiet_q       <= '0;
    end else begin
      if (sweep_q) begin
        sweep_count_q <= sweep_count_q + 1'b1;
        if (32'(sweep_count_q) == SWEEP_LEN - 1) begin
          sweep_q <= 1'b0;
        end
      end
      quiet_q <= sweep_q ? 2'd3 : (quiet_q != '0) ? quiet_q - 2'd1 : '0;
    end
  end

  // The first swap or commit write can come four cycles after the sweep
  assign busy = sweep_q || (quiet_q != '0);

  // ===========================================================================
  // Input contract
  // ===========================================================================

  logic [AW-1:0] watch_q;
  logic          swap_load_q;
  logic [AW-1:0] swap_addr_q;
  logic [AW-1:0] commit_addr_q;
  logic [AW-1:0] commit_addr_q2;

  always_ff @(posedge clk) begin
    watch_q        <= watch_i;
    swap_load_q    <= swap_load_i;
    swap_addr_q    <= swap_addr_i;
    commit_addr_q  <= commit_addr_i;
    commit_addr_q2 <= commit_addr_q;
  end

  always_comb begin
    assume (32'(watch_i) < DEPTH);
    if (started_q) begin
      assume (watch_i == watch_q);
    end
    if (rst_n) begin
      assume (!(rd_en_i && sweep_q));
      assume (!(swap_i && commit_i));
      assume (!(swap_i && (busy || !swap_load_q)));
      assume (!(commit_i && (busy || (commit_addr_i != commit_addr_q) ||
                             (commit_addr_q != commit_addr_q2))));
    end
  end

  // ===========================================================================
  // Reference entry and check
  // ===========================================================================

  lpg_j2_t watch_data_q;
  lpg_j2_t expect_q;
  logic    check_q;
  lpg_j2_t rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_data_q <= '0;
      expect_q     <= '0;
      check_q      <= 1'b0;
    end else begin
      if (swap_i && (swap_addr_q == watch_q)) begin
        watch_data_q <= '{swap: 1'b0, sel: swap_sel_i};
      end else if (commit_i && (commit_addr_i == watch_q)) begin
        watch_data_q <= '{swap: 1'b1, sel: commit_sel_i};
      end
      check_q <= rd_en_i && (rd_addr_i == watch_q);
      if (rd_en_i) begin
        expect_q <= watch_data_q;
      end
    end
  end

  always_comb begin
    if (rst_n && check_q) begin
      assert (rd_data == expect_q);
    end
  end

  // Reachability: a read of the watched entry in the cycle after its commit
  logic commit_watch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_watch_q <= 1'b0;
    end else begin
      commit_watch_q <= commit_i && commit_sel_i && (commit_addr_i == watch_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (commit_watch_q && rd_en_i && (rd_addr_i == watch_q));
    end
  end

  fzo_tx_lpg_j2 #(
      .DEPTH      (DEPTH),
      .SWEEP_AW   (SWEEP_AW),
      .GROUP_BANKS(GROUP_BANKS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en_i      (rd_en_i),
      .rd_addr_i    (rd_addr_i),
      .rd_data_o    (rd_data),
      .swap_load_i  (swap_load_i),
      .swap_addr_i  (swap_addr_i),
      .sweep_i      (sweep_q),
      .sweep_addr_i (sweep_count_q[SWEEP_AW-1:0]),
      .commit_addr_i(commit_addr_i),
      .swap_i       (swap_i),
      .swap_sel_i   (swap_sel_i),
      .commit_i     (commit_i),
      .commit_sel_i (commit_sel_i)
  );

endmodule
