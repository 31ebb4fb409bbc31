// =============================================================================
// fzo_rx_soh_evt.sv : B1, B2 totals, REI-L decode and event records
// =============================================================================

module fzo_rx_soh_evt #(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    input logic cfg_m0m1_i,
    input logic cfg_tim_ais_i,

    input logic               b1_stb_i,
    input fzo_pkg::fzo_byte_t b1_byte_i,
    input fzo_pkg::fzo_byte_t b1_calc_i,

    input logic [fzo_pkg::LANE_NUM-1:0]      b2_valid_i,
    input logic [fzo_pkg::LANE_NUM-1:0]      b2_last_i,
    input logic [fzo_pkg::LANE_NUM-1:0][3:0] b2_viol_i,

    input logic               m1_stb_i,
    input fzo_pkg::fzo_byte_t m0_byte_i,
    input fzo_pkg::fzo_byte_t m1_byte_i,

    input logic trigger_i,
    input logic sys_frame_i,
    input logic los_i,
    input logic oof_i,
    input logic lof_i,
    input logic tim_i,
    input logic ais_i,
    input logic rdi_i,
    input logic fop_i,

    output fzo_pkg::fzo_event_t evt_event_o,
    output logic                evt_tim_o,

    output logic [ 3:0] evt_b1_viol_o,
    output logic        evt_b1_eb_o,
    output logic [ 5:0] evt_b2_viol_o,
    output logic        evt_b2_eb_o,
    output logic [10:0] evt_rei_o,
    output logic        evt_rei_eb_o
);

  import fzo_pkg::*;

  localparam int unsigned REI_W = 11;
  localparam int unsigned SUM_W = 6;
  localparam int unsigned MISS_W = 2;
  localparam logic [REI_W-1:0] REI_MAX = 11'd1536;
  localparam logic [MISS_W-1:0] MISS_LIMIT = 2'd3;
  localparam bit M0M1_BUILD = (STS_NUM == 192);

  // An STS-12 line counts at most 96 B2 violations, and a larger M1 value
  // means none. The 24-slot simulation build keeps the 8-bit range.
  localparam bit M1_LIMITED = (STS_NUM == 12);
  localparam fzo_byte_t M1_MAX = 8'd96;

  function automatic fzo_cnt_t count_add(fzo_cnt_t cur, fzo_cnt_t inc);
    logic [CNT_W:0] sum;
    sum = {1'b0, cur} + {1'b0, inc};
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // ===========================================================================
  // B1 violations
  // ===========================================================================

  fzo_byte_t       b1_diff;
  logic      [3:0] b1_viol;
  logic            b1_valid_q;
  logic      [3:0] b1_viol_q;

  assign b1_diff = b1_byte_i ^ b1_calc_i;

  always_comb begin
    b1_viol = '0;
    for (int i = 0; i < BYTE_W; i++) begin
      b1_viol = b1_viol + 4'(b1_diff[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
      b1_viol_q  <= '0;
    end else begin
      b1_valid_q <= b1_stb_i;
      b1_viol_q  <= b1_stb_i ? b1_viol : '0;
    end
  end

  // ===========================================================================
  // B2 totals
  // ===========================================================================

  logic [SUM_W-1:0] b2_sum;
  logic             b2_valid_q;
  logic             b2_last_q;
  logic [SUM_W-1:0] b2_sum_q;
  logic             b2_flag_q;
  logic             b2_flag_d;

  always_comb begin
    b2_sum = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      b2_sum = b2_sum + SUM_W'(b2_viol_i[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_valid_q <= 1'b0;
      b2_last_q  <= 1'b0;
      b2_sum_q   <= '0;
    end else begin
      b2_valid_q <= |b2_valid_i;
      b2_last_q  <= |b2_last_i;
      b2_sum_q   <= b2_sum;
    end
  end

  assign b2_flag_d = b2_flag_q || (b2_valid_q && (b2_sum_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_flag_q <= 1'b0;
    end else if (b2_last_q) begin
      b2_flag_q <= 1'b0;
    end else begin
      b2_flag_q <= b2_flag_d;
    end
  end

  // ===========================================================================
  // REI-L decode
  // ===========================================================================

  logic [     15:0] rei_word;
  logic [REI_W-1:0] rei_decode;
  logic             rei_valid_q;
  logic [REI_W-1:0] rei_q;

  assign rei_word = {m0_byte_i, m1_byte_i};

  always_comb begin
    if (M0M1_BUILD && cfg_m0m1_i) begin
      rei_decode = (rei_word <= 16'(REI_MAX)) ? rei_word[REI_W-1:0] : '0;
    end else begin
      rei_decode = (M1_LIMITED && m1_byte_i > M1_MAX) ? '0 : REI_W'(m1_byte_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rei_valid_q <= 1'b0;
      rei_q       <= '0;
    end else begin
      rei_valid_q <= m1_stb_i;
      rei_q       <= m1_stb_i ? rei_decode : '0;
    end
  end

  // ===========================================================================
  // Record start
  // ===========================================================================

  logic [MISS_W-1:0] miss_q;
  logic [MISS_W-1:0] miss_inc;
  logic              pulse_start;
  logic              start;
  logic              start_q;

  assign miss_inc    = (miss_q == MISS_LIMIT) ? miss_q : miss_q + MISS_W'(1);
  assign pulse_start = sys_frame_i && (miss_inc == MISS_LIMIT);
  assign start       = (trigger_i || pulse_start) && !start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q  <= '0;
      start_q <= 1'b0;
    end else begin
      start_q <= start;
      if (trigger_i) begin
        miss_q <= '0;
      end else if (sys_frame_i) begin
        miss_q <= miss_inc;
      end
    end
  end

  // ===========================================================================
  // Counts since the last record
  // ===========================================================================

  fzo_cnt_t b1_acc_q;
  fzo_cnt_t b2_acc_q;
  fzo_cnt_t rei_acc_q;
  logic     b1_seen_q;
  logic     b2_seen_q;
  logic     rei_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_acc_q   <= '0;
      b2_acc_q   <= '0;
      rei_acc_q  <= '0;
      b1_seen_q  <= 1'b0;
      b2_seen_q  <= 1'b0;
      rei_seen_q <= 1'b0;
    end else if (start) begin
      b1_acc_q   <= fzo_cnt_t'(b1_viol_q);
      b2_acc_q   <= fzo_cnt_t'(b2_sum_q);
      rei_acc_q  <= fzo_cnt_t'(rei_q);
      b1_seen_q  <= b1_valid_q;
      b2_seen_q  <= b2_valid_q;
      rei_seen_q <= rei_valid_q;
    end else begin
      b1_acc_q   <= count_add(b1_acc_q, fzo_cnt_t'(b1_viol_q));
      b2_acc_q   <= count_add(b2_acc_q, fzo_cnt_t'(b2_sum_q));
      rei_acc_q  <= count_add(rei_acc_q, fzo_cnt_t'(rei_q));
      b1_seen_q  <= b1_seen_q || b1_valid_q;
      b2_seen_q  <= b2_seen_q || b2_valid_q;
      rei_seen_q <= rei_seen_q || rei_valid_q;
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================

  fzo_event_t  rs_record;
  fzo_event_t  ms_record;
  fzo_event_t  event_q;
  fzo_event_t  ms_hold_q;
  logic        ms_pending_q;
  logic        tim_q;
  fzo_defect_t rs_defect;
  fzo_defect_t ms_defect;

  always_comb begin
    rs_defect                 = '0;
    rs_defect[DEF_RS_LOS]     = los_i;
    rs_defect[DEF_RS_OOF]     = oof_i;
    rs_defect[DEF_RS_LOF]     = lof_i;
    rs_defect[DEF_RS_TIM]     = tim_i;
    rs_defect[DEF_RS_TIM_AIS] = cfg_tim_ais_i;
    ms_defect                 = '0;
    ms_defect[DEF_MS_AIS]     = ais_i;
    ms_defect[DEF_MS_RDI]     = rdi_i;
    ms_defect[DEF_MS_FOP]     = fop_i;
  end

  always_comb begin
    rs_record           = '0;
    rs_record.valid     = 1'b1;
    rs_record.layer     = LAYER_RS;
    rs_record.defect    = rs_defect;
    rs_record.bip_valid = b1_seen_q;
    rs_record.bip_err   = b1_acc_q;
    ms_record           = '0;
    ms_record.valid     = 1'b1;
    ms_record.layer     = LAYER_MS;
    ms_record.defect    = ms_defect;
    ms_record.bip_valid = b2_seen_q;
    ms_record.bip_err   = b2_acc_q;
    ms_record.rei_valid = rei_seen_q;
    ms_record.rei       = rei_acc_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q      <= '0;
      ms_hold_q    <= '0;
      ms_pending_q <= 1'b0;
      tim_q        <= 1'b0;
    end else begin
      ms_pending_q <= start;
      if (start) begin
        event_q   <= rs_record;
        ms_hold_q <= ms_record;
        tim_q     <= tim_i;
      end else if (ms_pending_q) begin
        event_q <= ms_hold_q;
      end else begin
        event_q <= '0;
      end
    end
  end

  assign evt_event_o   = event_q;
  assign evt_tim_o     = tim_q;

  // ===========================================================================
  // Line counter increments
  // ===========================================================================

  assign evt_b1_viol_o = b1_viol_q;
  assign evt_b1_eb_o   = b1_valid_q && (b1_viol_q != '0);
  assign evt_b2_viol_o = b2_sum_q;
  assign evt_b2_eb_o   = b2_last_q && b2_flag_d;
  assign evt_rei_o     = rei_q;
  assign evt_rei_eb_o  = rei_valid_q && (rei_q != '0);

endmodule
