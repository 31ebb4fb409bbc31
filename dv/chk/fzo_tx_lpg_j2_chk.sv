// =============================================================================
// fzo_tx_lpg_j2_chk.sv : J2 buffer state shadow and assertions
// =============================================================================

// The shadow is a flop array written in the cycle of each write, as the
// state memory was before its write got its own stage. Every read of an
// entry written since reset must return the shadow's value.
`define FZO_J2_CHECK(name, expr) \
  name : assert property (@(posedge clk) (expr)) \
  else $fatal(1, "fzo_tx_lpg_j2_chk %m: %s failed", `"name`");

module fzo_tx_lpg_j2_chk
  import fzo_tx_lpg_pkg::*;
#(
    parameter  int unsigned DEPTH    = 1344,
    parameter  int unsigned SWEEP_AW = 11,
    localparam int unsigned AW       = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                   rd_en_i,
    input logic    [      AW-1:0] rd_addr_i,
    input lpg_j2_t                rd_data_o,
    input logic                   swap_load_i,
    input logic    [      AW-1:0] swap_addr_i,
    input logic                   sweep_i,
    input logic    [SWEEP_AW-1:0] sweep_addr_i,
    input logic    [      AW-1:0] commit_addr_i,
    input logic                   swap_i,
    input logic                   swap_sel_i,
    input logic                   commit_i,
    input logic                   commit_sel_i
);

  // ===========================================================================
  // History
  // ===========================================================================

  logic          swap_load_q;
  logic [AW-1:0] swap_addr_q;
  logic [AW-1:0] commit_addr_q;
  logic [AW-1:0] commit_addr_q2;
  logic [   1:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_load_q    <= 1'b0;
      swap_addr_q    <= '0;
      commit_addr_q  <= '0;
      commit_addr_q2 <= '0;
      quiet_q        <= '0;
    end else begin
      swap_load_q    <= swap_load_i;
      swap_addr_q    <= swap_addr_i;
      commit_addr_q  <= commit_addr_i;
      commit_addr_q2 <= commit_addr_q;
      quiet_q        <= sweep_i ? 2'd3 : (quiet_q != '0) ? quiet_q - 2'd1 : '0;
    end
  end

  // ===========================================================================
  // Shadow
  // ===========================================================================

  lpg_j2_t             shadow_q [DEPTH];
  logic    [DEPTH-1:0] known_q;
  lpg_j2_t             expect_q;
  logic                check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q  <= '0;
      expect_q <= '0;
      check_q  <= 1'b0;
    end else begin
      if (sweep_i) begin
        if (32'(sweep_addr_i) < DEPTH) begin
          shadow_q[AW'(sweep_addr_i)] <= '0;
          known_q[AW'(sweep_addr_i)]  <= 1'b1;
        end
      end else if (swap_i) begin
        shadow_q[swap_addr_q] <= '{swap: 1'b0, sel: swap_sel_i};
      end else if (commit_i) begin
        shadow_q[commit_addr_i] <= '{swap: 1'b1, sel: commit_sel_i};
      end
      check_q <= rd_en_i && (32'(rd_addr_i) < DEPTH) && known_q[rd_addr_i];
      if (rd_en_i && (32'(rd_addr_i) < DEPTH)) begin
        expect_q <= shadow_q[rd_addr_i];
      end
    end
  end

  // ===========================================================================
  // Caller rules
  // ===========================================================================

  // The writes lag the sweep by three cycles and a commit address is
  // decoded two cycles before its write
  `FZO_J2_CHECK(a_no_read_in_sweep, !rst_n || !(rd_en_i && sweep_i))
  `FZO_J2_CHECK(a_one_write, !rst_n || !(swap_i && commit_i))
  `FZO_J2_CHECK(a_swap_loaded, !rst_n || !swap_i || swap_load_q)
  `FZO_J2_CHECK(a_quiet_after_sweep,
                !rst_n || !(swap_i || commit_i) || (!sweep_i && (quiet_q == '0)))
  `FZO_J2_CHECK(
      a_commit_addr_held,
      !rst_n || !commit_i || ((commit_addr_i == commit_addr_q) && (commit_addr_q == commit_addr_q2)))

  // ===========================================================================
  // Read data
  // ===========================================================================

  `FZO_J2_CHECK(a_read_data, !rst_n || !check_q || (rd_data_o == expect_q))

endmodule

bind fzo_tx_lpg_j2 fzo_tx_lpg_j2_chk #(
    .DEPTH   (DEPTH),
    .SWEEP_AW(SWEEP_AW)
) u_fzo_tx_lpg_j2_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_en_i      (rd_en_i),
    .rd_addr_i    (rd_addr_i),
    .rd_data_o    (rd_data_o),
    .swap_load_i  (swap_load_i),
    .swap_addr_i  (swap_addr_i),
    .sweep_i      (sweep_i),
    .sweep_addr_i (sweep_addr_i),
    .commit_addr_i(commit_addr_i),
    .swap_i       (swap_i),
    .swap_sel_i   (swap_sel_i),
    .commit_i     (commit_i),
    .commit_sel_i (commit_sel_i)
);
