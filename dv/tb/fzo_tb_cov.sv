// =============================================================================
// fzo_tb_cov.sv : testbench cover points on stimulus and port behaviour
// =============================================================================

module fzo_tb_cov #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic line_rx_valid,
    input logic sys_fp
);

  // ===========================================================================
  // Line rate against the system frame
  // ===========================================================================

  // The offset is the gearbox's own setting. The line counts as running in a
  // frame whose word count is within SETTLE of nominal, which the bursts of
  // the gearbox keep to about 16 words.
  localparam int WORDS_NOMINAL = STS_NUM * 810 / 4;
  localparam int SETTLE = 32;

  int   line_ppm;
  int   words_q;
  logic running_q;
  int   frame_offset;

  initial begin
    line_ppm = 0;
    void'($value$plusargs("ppm=%d", line_ppm));
  end

  assign frame_offset = words_q - WORDS_NOMINAL;

  // Synchronous reset, because rst_n is also sampled as data on pclk below
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_q   <= 0;
      running_q <= 1'b0;
    end else if (sys_fp) begin
      words_q   <= int'(line_rx_valid);
      running_q <= frame_offset <= SETTLE && frame_offset >= -SETTLE;
    end else begin
      words_q <= words_q + int'(line_rx_valid);
    end
  end

  C25_line_faster_than_system :
  cover property (@(posedge clk) sys_fp && running_q && line_ppm > 0);

  C25_line_slower_than_system :
  cover property (@(posedge clk) sys_fp && running_q && line_ppm < 0);

  // ===========================================================================
  // Resets of one domain
  // ===========================================================================

  // A reset counts as alone when it starts while the other domain is out of
  // reset and its own domain has left reset before, unlike the power-on
  // reset of both. The flags have no reset of their own.
  logic core_up_q;
  logic host_up_q;
  logic core_alone_q;
  logic host_alone_q;
  logic core_was_q;
  logic host_was_q;
  logic psel_was_q;

  initial begin
    core_up_q    = 1'b0;
    host_up_q    = 1'b0;
    core_alone_q = 1'b0;
    host_alone_q = 1'b0;
    core_was_q   = 1'b0;
    host_was_q   = 1'b0;
    psel_was_q   = 1'b0;
  end

  always @(posedge pclk) begin
    core_was_q <= rst_n;
    host_was_q <= presetn;
    psel_was_q <= psel;
    core_up_q  <= core_up_q || rst_n;
    host_up_q  <= host_up_q || presetn;
    if (!rst_n && presetn && core_up_q) core_alone_q <= 1'b1;
    else if (rst_n && presetn) core_alone_q <= core_alone_q && !psel;
    if (!presetn && rst_n && host_up_q) host_alone_q <= 1'b1;
    else if (rst_n && presetn) host_alone_q <= host_alone_q && !psel;
  end

  C26_core_reset_alone :
  cover property (@(posedge pclk) presetn && !rst_n && core_was_q);

  C26_access_first_pclk_after_core_reset :
  cover property (@(posedge pclk)
      core_alone_q && presetn && rst_n && !core_was_q && psel && !penable);

  C27_host_reset_during_transfer :
  cover property (@(posedge pclk) rst_n && !presetn && host_was_q && psel_was_q);

  C27_access_first_pclk_after_host_reset :
  cover property (@(posedge pclk)
      host_alone_q && rst_n && presetn && !host_was_q && psel && !penable);

  // ===========================================================================
  // Testbench results
  // ===========================================================================

  C29_latency_single_delay_fit :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::latency_fits));

  C52_sink_trib_byte_repeated :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_repeated));

  C52_sink_trib_byte_lost :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_lost));

  C52_sink_trib_byte_misplaced :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_misplaced));

  C52_sink_v1_mark_fault :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_v1_faults));

  C61_ais_v_from_tim :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_ais_tim));

  C61_ais_v_from_uneq :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_ais_uneq));

  C61_ais_v_from_plm :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_ais_plm));

  C61_ais_v_ended :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_ais_poh_ends));

  C61_ais_v_by_choice_in_service :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_ais_by_choice));

  C61_ais_v_withheld_by_choice :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::trib_ais_withheld));

  C62_tu3_ais_from_vc3_tim :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::tu3_ais_tim));

  C62_tu3_ais_from_vc3_uneq :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::tu3_ais_uneq));

  C62_tu3_ais_from_vc3_plm :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::tu3_ais_plm));

  C62_tu3_ais_ended :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::tu3_ais_poh_ends));

  C62_tu3_ais_by_choice_in_service :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::tu3_ais_by_choice));

  C62_tu3_ais_withheld_by_choice :
  cover property (@(posedge clk) $changed(fzo_tb_cov_pkg::tu3_ais_withheld));

endmodule
