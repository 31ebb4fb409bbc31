// =============================================================================
// fzo_trace_return_cov.sv : accepted trace history for return cover points
// =============================================================================

module fzo_trace_return_cov #(
    parameter  int unsigned ENTRY_NUM = 64,
    parameter  int unsigned POS_W     = 6,
    localparam int unsigned ENTRY_W   = (ENTRY_NUM > 1) ? $clog2(ENTRY_NUM) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             store,
    input  logic               [ENTRY_W-1:0] entry,
    input  logic               [  POS_W-1:0] position,
    input  fzo_pkg::fzo_byte_t               data,
    input  logic                             accept,
    output logic                             returned
);

  localparam int unsigned SIG_W = 16;

  typedef logic [SIG_W-1:0] sig_t;

  // Signature of the message in reception and of the last two accepted
  sig_t                 rx_sig_q     [ENTRY_NUM];
  sig_t                 acc_sig_q    [ENTRY_NUM];
  sig_t                 prev_sig_q   [ENTRY_NUM];
  logic [ENTRY_NUM-1:0] acc_valid_q;
  logic [ENTRY_NUM-1:0] prev_valid_q;
  sig_t                 rx_sig;

  function automatic sig_t sig_add(sig_t sig, fzo_pkg::fzo_byte_t value, logic [POS_W-1:0] pos);
    sig_t rot;
    rot = {sig[SIG_W-2:0], sig[SIG_W-1]};
    return rot ^ SIG_W'({pos, 8'h00}) ^ SIG_W'(value) ^ SIG_W'(16'h1021);
  endfunction

  assign rx_sig = store ? sig_add(
      position == '0 ? '0 : rx_sig_q[entry], data, position
  ) : rx_sig_q[entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q  <= '0;
      prev_valid_q <= '0;
    end else if (accept && (!acc_valid_q[entry] || rx_sig != acc_sig_q[entry])) begin
      acc_valid_q[entry]  <= 1'b1;
      prev_valid_q[entry] <= acc_valid_q[entry];
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      rx_sig_q[entry] <= rx_sig;
    end
    if (accept && (!acc_valid_q[entry] || rx_sig != acc_sig_q[entry])) begin
      acc_sig_q[entry]  <= rx_sig;
      prev_sig_q[entry] <= acc_sig_q[entry];
    end
  end

  assign returned = accept && acc_valid_q[entry] && prev_valid_q[entry]
      && rx_sig != acc_sig_q[entry] && rx_sig == prev_sig_q[entry];

endmodule
