// =============================================================================
// fzo_es_timing.sv : system frame timing and word position
// =============================================================================

module fzo_es_timing #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,
    input logic busy_i,
    input logic core_busy_i,
    input logic sys_fp_i,

    output fzo_es_pkg::fzo_es_pos_t pos_o,
    output logic                    add_req_o,
    output logic                    add_fs_req_o,
    output logic                    sys_frame_o,
    output logic                    locked_o,
    output logic                    misplaced_o,
    output logic                    rephase_o,
    output logic                    cut_o
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  localparam int unsigned CYCLES = cycles_per_frame(STS_NUM);
  localparam int unsigned CYC_W = $clog2(CYCLES);
  localparam int unsigned WORDS = words_per_col(STS_NUM);
  localparam int unsigned PATTERN_LEN = 100;
  localparam int unsigned PATTERN_ON = 81;
  localparam int unsigned RES_W = 7;

  typedef logic [CYC_W-1:0] cyc_t;

  // ===========================================================================
  // Cycle counter and sys_fp phase
  // ===========================================================================

  cyc_t             cyc_q;
  logic [RES_W-1:0] res_q;
  logic             first_q;
  logic [      1:0] agree_q;
  cyc_t             cand_q;
  logic             locked_q;
  logic             seen_q;

  logic             in_phase;
  logic             rephase_now;
  logic             misplaced;
  cyc_t             cyc_cur;
  logic [RES_W-1:0] res_cur;
  logic             word_on;

  assign in_phase = (cyc_q == '0);
  assign rephase_now = sys_fp_i && (first_q || (!in_phase && (agree_q == 2'd2) && (cand_q == cyc_q)));
  assign misplaced = sys_fp_i && !first_q && !in_phase;
  assign cyc_cur = rephase_now ? '0 : cyc_q;
  assign res_cur = rephase_now ? '0 : res_q;
  assign word_on = (res_cur < RES_W'(PATTERN_ON));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_q <= '0;
      res_q <= '0;
    end else begin
      cyc_q <= (cyc_cur == cyc_t'(CYCLES - 1)) ? '0 : cyc_cur + cyc_t'(1);
      res_q <= (res_cur >= RES_W'(PATTERN_LEN - PATTERN_ON)) ?
          res_cur - RES_W'(PATTERN_LEN - PATTERN_ON) : res_cur + RES_W'(PATTERN_ON);
    end
  end

  // Agreement of misplaced pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      agree_q <= '0;
      cand_q  <= '0;
    end else if (sys_fp_i) begin
      first_q <= 1'b0;
      if (rephase_now || in_phase) begin
        agree_q <= '0;
      end else if ((agree_q != '0) && (cand_q == cyc_q)) begin
        agree_q <= agree_q + 2'd1;
      end else begin
        agree_q <= 2'd1;
        cand_q  <= cyc_q;
      end
    end
  end

  // Lock status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      seen_q   <= 1'b0;
    end else begin
      if (rephase_now || (sys_fp_i && in_phase)) begin
        locked_q <= 1'b1;
        seen_q   <= 1'b1;
      end else if (misplaced) begin
        locked_q <= 1'b0;
      end else if (cyc_cur == cyc_t'(CYCLES / 2)) begin
        locked_q <= locked_q && seen_q;
        seen_q   <= 1'b0;
      end
    end
  end

  assign locked_o    = locked_q;
  assign misplaced_o = misplaced;
  assign rephase_o   = rephase_now && !first_q;
  assign cut_o       = rephase_now;

  // ===========================================================================
  // Word position
  // ===========================================================================

  fzo_word_idx_t word_q;
  fzo_col_t      col_q;
  fzo_row_t      row_q;
  fzo_word_idx_t word_cur;
  fzo_col_t      col_cur;
  fzo_row_t      row_cur;
  logic          frame_start;

  assign frame_start = (cyc_cur == '0);
  assign word_cur    = frame_start ? '0 : word_q;
  assign col_cur     = frame_start ? '0 : col_q;
  assign row_cur     = frame_start ? '0 : row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      col_q  <= '0;
      row_q  <= '0;
    end else if (word_on) begin
      if (word_cur == fzo_word_idx_t'(WORDS - 1)) begin
        word_q <= '0;
        if (col_cur == fzo_col_t'(COL_NUM - 1)) begin
          col_q <= '0;
          row_q <= (row_cur == fzo_row_t'(ROW_NUM - 1)) ? '0 : row_cur + fzo_row_t'(1);
        end else begin
          col_q <= col_cur + fzo_col_t'(1);
          row_q <= row_cur;
        end
      end else begin
        word_q <= word_cur + fzo_word_idx_t'(1);
        col_q  <= col_cur;
        row_q  <= row_cur;
      end
    end else if (frame_start) begin
      word_q <= '0;
      col_q  <= '0;
      row_q  <= '0;
    end
  end

  // Payload index of the row start, counted from the H1 row
  fzo_es_ptr_t row_base;

  always_comb begin
    case (row_cur)
      4'd0:    row_base = fzo_es_ptr_t'(522);
      4'd1:    row_base = fzo_es_ptr_t'(609);
      4'd2:    row_base = fzo_es_ptr_t'(696);
      4'd3:    row_base = fzo_es_ptr_t'(0);
      4'd4:    row_base = fzo_es_ptr_t'(87);
      4'd5:    row_base = fzo_es_ptr_t'(174);
      4'd6:    row_base = fzo_es_ptr_t'(261);
      4'd7:    row_base = fzo_es_ptr_t'(348);
      default: row_base = fzo_es_ptr_t'(435);
    endcase
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  fzo_es_pos_t pos_d;
  fzo_es_pos_t pos_q;
  logic        sys_frame_q;

  always_comb begin
    pos_d          = '0;
    pos_d.valid    = word_on;
    pos_d.fs       = word_on && frame_start;
    pos_d.row      = row_cur;
    pos_d.col      = col_cur;
    pos_d.word_idx = word_cur;
    pos_d.q        = row_base + fzo_es_ptr_t'(col_cur) - fzo_es_ptr_t'(PAYLOAD_COL);
    pos_d.toh      = (col_cur < fzo_col_t'(PAYLOAD_COL));
    pos_d.h1       = (row_cur == fzo_row_t'(PTR_ROW)) && (col_cur == fzo_col_t'(0));
    pos_d.h2       = (row_cur == fzo_row_t'(PTR_ROW)) && (col_cur == fzo_col_t'(1));
    pos_d.h3       = (row_cur == fzo_row_t'(PTR_ROW)) && (col_cur == fzo_col_t'(2));
    pos_d.q0       = (row_cur == fzo_row_t'(PTR_ROW)) && (col_cur == fzo_col_t'(PAYLOAD_COL));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q       <= '0;
      sys_frame_q <= 1'b0;
    end else begin
      pos_q       <= pos_d;
      sys_frame_q <= frame_start;
    end
  end

  // ===========================================================================
  // Bus opening after reset
  // ===========================================================================

  // The buses open with word 0 of a system frame, so the first add request
  // and the first drop word after a reset are both frame starts. The core
  // busy is registered like the host's own copy, so no word moves while the
  // host still answers PSLVERR.
  logic core_busy_q;
  logic open_q;
  logic open_start;
  logic open_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_busy_q <= 1'b1;
    end else begin
      core_busy_q <= core_busy_i;
    end
  end

  assign open_start = pos_q.fs && !busy_i && !core_busy_q;
  assign open_now   = (open_q || open_start) && !busy_i && !core_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (open_start) begin
      open_q <= 1'b1;
    end
  end

  always_comb begin
    pos_o      = pos_q;
    pos_o.open = open_now;
  end

  assign sys_frame_o  = sys_frame_q;
  assign add_req_o    = pos_q.valid && open_now;
  assign add_fs_req_o = pos_q.fs && open_now;

endmodule
