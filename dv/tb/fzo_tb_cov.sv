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

  // Words per frame are counted between system frame pulses and their
  // difference to the nominal count is summed. A run starts at the first frame
  // within SETTLE words of nominal and restarts on any frame further off, so
  // that a line switched off or on is not taken for a rate offset. A sum past
  // LEAD words either way cannot come from the gearbox phase alone.
  localparam int WORDS_NOMINAL = STS_NUM * 810 / 4;
  localparam int SETTLE = 8;
  localparam int LEAD = 2;

  int   words_q;
  int   excess_q;
  logic running_q;
  int   frame_offset;

  assign frame_offset = words_q - WORDS_NOMINAL;

  // Synchronous reset, because rst_n is also sampled as data on pclk below
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_q   <= 0;
      excess_q  <= 0;
      running_q <= 1'b0;
    end else if (sys_fp) begin
      words_q <= int'(line_rx_valid);
      if (frame_offset > SETTLE || frame_offset < -SETTLE) begin
        running_q <= 1'b0;
        excess_q  <= 0;
      end else begin
        running_q <= 1'b1;
        excess_q  <= running_q ? excess_q + frame_offset : 0;
      end
    end else begin
      words_q <= words_q + int'(line_rx_valid);
    end
  end

  C25_line_faster_than_system :
  cover property (@(posedge clk) running_q && excess_q > LEAD);

  C25_line_slower_than_system :
  cover property (@(posedge clk) running_q && excess_q < -LEAD);

  // ===========================================================================
  // Resets of one domain
  // ===========================================================================

  C26_core_reset_alone :
  cover property (@(posedge pclk) presetn && $past(presetn) && !rst_n && $past(rst_n));

  C26_access_first_pclk_after_core_reset :
  cover property (@(posedge pclk) presetn && rst_n && !$past(rst_n) && psel && !penable);

  C27_host_reset_during_transfer :
  cover property (@(posedge pclk) rst_n && !presetn && $past(presetn) && $past(psel));

  C27_access_first_pclk_after_host_reset :
  cover property (@(posedge pclk) rst_n && presetn && !$past(presetn) && psel && !penable);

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

endmodule
