// =============================================================================
// fzo_tx_regs.sv : front and pointer generator registers
// =============================================================================

module fzo_tx_regs
  import fzo_pkg::*;
  import fzo_tx_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,
    input logic sec_i,

    input logic add_miss_i,
    input logic add_extra_i,
    input logic add_sync_i,

    input fzo_tx_pj_t       [LANE_NUM-1:0] pj_i,
    input fzo_tx_mark_err_t [LANE_NUM-1:0] mark_err_i,
    input fzo_tx_slot_t     [ STS_MAX-1:0] slot_i,

    output logic [PATH_MAX-1:0] force_ais_o,
    output logic [PATH_MAX-1:0] force_uneq_o,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o,
    output logic         irq_o
);

  localparam int unsigned WORDS = words_per_col(STS_NUM);
  localparam int unsigned WW = $clog2(WORDS);
  localparam int unsigned PATHS = path_num(STS_NUM);
  localparam int unsigned SLOT_REGS = STS_MAX / DATA_W;
  localparam int unsigned CNT16_W = 16;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned DIFF_W = PJC_W + 1;

  typedef logic [CNT16_W-1:0] cnt16_t;
  typedef logic [PJC_NUM-1:0][PJC_W-1:0] pjc_t;

  // Register offsets
  localparam logic [WIN_AW-1:0] REG_STATUS = 18'h0_0000;
  localparam logic [WIN_AW-1:0] REG_IRQ_CHG = 18'h0_0001;
  localparam logic [WIN_AW-1:0] REG_IRQ_MASK = 18'h0_0002;
  localparam logic [WIN_AW-1:0] REG_ADD_MISS = 18'h0_0003;
  localparam logic [WIN_AW-1:0] REG_ADD_EXTRA = 18'h0_0004;
  localparam logic [WIN_AW-1:0] REG_MARK_COUNT = 18'h0_0005;
  localparam logic [WIN_AW-1:0] REG_FORCE_AIS = 18'h0_0040;
  localparam logic [WIN_AW-1:0] REG_FORCE_UNEQ = 18'h0_0048;
  localparam logic [WIN_AW-1:0] REG_MARK_ERR = 18'h0_0050;
  localparam logic [WIN_AW-1:0] WIN_SLOT = 18'h0_1000;
  localparam logic [WIN_AW-1:0] WIN_PJC = 18'h0_2000;

  localparam int unsigned IRQ_MARK = 0;
  localparam int unsigned IRQ_MISS = 1;
  localparam int unsigned IRQ_EXTRA = 2;

  function automatic cnt16_t sat_add(cnt16_t base, logic [2:0] amount);
    logic [CNT16_W:0] sum;
    sum = {1'b0, base} + (CNT16_W + 1)'(amount);
    return sum[CNT16_W] ? '1 : sum[CNT16_W-1:0];
  endfunction

  // ===========================================================================
  // Access pipeline
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic              write;
    logic [WIN_AW-1:0] addr;
    fzo_data_t         wdata;
  } access_t;

  access_t   acc_q1;
  logic      valid_q2;
  logic      ack_q3;
  logic      err_q3;
  fzo_data_t rdata_q3;
  logic      start;

  assign start = win_req_i.req && !acc_q1.valid && !valid_q2 && !ack_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q1   <= '0;
      valid_q2 <= 1'b0;
    end else begin
      acc_q1 <= '{
          valid: start,
          write: win_req_i.write,
          addr: win_req_i.addr,
          wdata: win_req_i.wdata
      };
      valid_q2 <= acc_q1.valid;
    end
  end

  // Byte strobes are ignored
  logic unused_wstrb;
  assign unused_wstrb = ^win_req_i.wstrb;

  // Decode in stage 1
  logic       wr_irq_chg;
  logic       wr_irq_mask;
  logic       wr_miss;
  logic       wr_extra;
  logic       wr_mark_count;
  logic       wr_force_ais;
  logic       wr_force_uneq;
  logic       wr_mark_err;
  logic       hit_force_ais;
  logic       hit_force_uneq;
  logic       hit_mark_err;
  logic       hit_slot;
  logic       hit_pjc;
  logic [2:0] reg_index;

  assign reg_index = acc_q1.addr[2:0];
  assign hit_force_ais = (acc_q1.addr[WIN_AW-1:3] == REG_FORCE_AIS[WIN_AW-1:3]);
  assign hit_force_uneq = (acc_q1.addr[WIN_AW-1:3] == REG_FORCE_UNEQ[WIN_AW-1:3]);
  assign hit_mark_err   = (acc_q1.addr[WIN_AW-1:3] == REG_MARK_ERR[WIN_AW-1:3]) &&
      (32'(reg_index) < SLOT_REGS);
  assign hit_slot       = (acc_q1.addr[WIN_AW-1:12] == WIN_SLOT[WIN_AW-1:12]) &&
      (32'(acc_q1.addr[11:0]) < STS_NUM);
  assign hit_pjc        = (acc_q1.addr[WIN_AW-1:12] == WIN_PJC[WIN_AW-1:12]) &&
      (32'(acc_q1.addr[11:2]) < STS_NUM);

  assign wr_irq_chg = acc_q1.valid && acc_q1.write && (acc_q1.addr == REG_IRQ_CHG);
  assign wr_irq_mask = acc_q1.valid && acc_q1.write && (acc_q1.addr == REG_IRQ_MASK);
  assign wr_miss = acc_q1.valid && acc_q1.write && (acc_q1.addr == REG_ADD_MISS);
  assign wr_extra = acc_q1.valid && acc_q1.write && (acc_q1.addr == REG_ADD_EXTRA);
  assign wr_mark_count = acc_q1.valid && acc_q1.write && (acc_q1.addr == REG_MARK_COUNT);
  assign wr_force_ais = acc_q1.valid && acc_q1.write && hit_force_ais;
  assign wr_force_uneq = acc_q1.valid && acc_q1.write && hit_force_uneq;
  assign wr_mark_err = acc_q1.valid && acc_q1.write && hit_mark_err;

  // ===========================================================================
  // Forced modes
  // ===========================================================================

  logic [PATH_MAX-1:0] path_mask;
  logic [PATH_MAX-1:0] force_ais_q;
  logic [PATH_MAX-1:0] force_uneq_q;

  always_comb begin
    path_mask = '0;
    for (int i = 0; i < PATHS; i++) begin
      path_mask[i] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_ais_q  <= '0;
      force_uneq_q <= '0;
    end else begin
      if (wr_force_ais) begin
        force_ais_q[DATA_W*reg_index+:DATA_W] <= acc_q1.wdata & path_mask[DATA_W*reg_index+:DATA_W];
      end
      if (wr_force_uneq) begin
        force_uneq_q[DATA_W*reg_index+:DATA_W] <= acc_q1.wdata & path_mask[DATA_W*reg_index+:DATA_W];
      end
    end
  end

  assign force_ais_o  = force_ais_q;
  assign force_uneq_o = force_uneq_q;

  // ===========================================================================
  // Mark errors and event counts
  // ===========================================================================

  logic   [STS_MAX-1:0] mark_err_q;
  logic   [STS_MAX-1:0] mark_err_set;
  logic   [STS_MAX-1:0] mark_err_clr;
  logic   [        2:0] mark_events;
  cnt16_t               miss_q;
  cnt16_t               extra_q;
  cnt16_t               mark_count_q;

  always_comb begin
    mark_err_set = '0;
    mark_err_clr = '0;
    mark_events  = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      if (mark_err_i[l].valid) begin
        mark_err_set[mark_err_i[l].slot] = 1'b1;
        mark_events                      = mark_events + 3'd1;
      end
    end
    if (wr_mark_err) begin
      mark_err_clr[DATA_W*reg_index+:DATA_W] = acc_q1.wdata;
    end
  end

  // A set in the cycle of its clear is kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_err_q   <= '0;
      miss_q       <= '0;
      extra_q      <= '0;
      mark_count_q <= '0;
    end else begin
      mark_err_q   <= (mark_err_q & ~mark_err_clr) | mark_err_set;
      miss_q       <= sat_add(wr_miss ? '0 : miss_q, 3'(add_miss_i));
      extra_q      <= sat_add(wr_extra ? '0 : extra_q, 3'(add_extra_i));
      mark_count_q <= sat_add(wr_mark_count ? '0 : mark_count_q, mark_events);
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [IRQ_W-1:0] irq_chg_q;
  logic [IRQ_W-1:0] irq_mask_q;
  logic [IRQ_W-1:0] irq_set;

  assign irq_set[IRQ_MARK]  = (mark_events != 0);
  assign irq_set[IRQ_MISS]  = add_miss_i;
  assign irq_set[IRQ_EXTRA] = add_extra_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_chg_q  <= '0;
      irq_mask_q <= '0;
    end else begin
      irq_chg_q <= (irq_chg_q & ~({IRQ_W{wr_irq_chg}} & acc_q1.wdata[IRQ_W-1:0])) | irq_set;
      if (wr_irq_mask) begin
        irq_mask_q <= acc_q1.wdata[IRQ_W-1:0];
      end
    end
  end

  assign irq_o = |(irq_chg_q & irq_mask_q);

  // ===========================================================================
  // Justification counts
  // ===========================================================================

  logic [LANE_NUM-1:0]         pj_valid;
  logic [LANE_NUM-1:0][WW-1:0] pj_entry;
  pjc_t [LANE_NUM-1:0]         pj_amount;
  logic [LANE_NUM-1:0]         rd_en;
  logic [LANE_NUM-1:0][WW-1:0] rd_entry;
  pjc_t [LANE_NUM-1:0]         rd_data;
  logic [  LANE_W-1:0]         rd_lane_q2;
  logic                        table_busy;

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      pj_valid[l]               = pj_i[l].valid;
      pj_entry[l]               = WW'(pj_i[l].word);
      pj_amount[l]              = '0;
      pj_amount[l][PJC_GEN_INC] = PJC_W'(pj_i[l].gen_inc);
      pj_amount[l][PJC_GEN_DEC] = PJC_W'(pj_i[l].gen_dec);
      pj_amount[l][PJC_ADD_INC] = PJC_W'(pj_i[l].add_inc);
      pj_amount[l][PJC_ADD_DEC] = PJC_W'(pj_i[l].add_dec);
      rd_en[l]                  = acc_q1.valid && hit_pjc;
      rd_entry[l]               = WW'(acc_q1.addr[WW+3:4]);
    end
  end

  fzo_cnt_table #(
      .LANE_NUM(LANE_NUM),
      .DEPTH   (WORDS),
      .CNT_NUM (PJC_NUM),
      .CNT_W   (PJC_W)
  ) u_pjc_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap_i      (sec_i),
      .inc_valid_i (pj_valid),
      .inc_entry_i (pj_entry),
      .inc_amount_i(pj_amount),
      .rd_en_i     (rd_en),
      .rd_entry_i  (rd_entry),
      .rd_data_o   (rd_data),
      .init_busy_o (table_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_lane_q2 <= '0;
    end else if (acc_q1.valid) begin
      rd_lane_q2 <= acc_q1.addr[3:2];
    end
  end

  assign init_busy_o = table_busy;

  // ===========================================================================
  // Read data
  // ===========================================================================

  fzo_data_t       rdata_q2;
  logic            err_q2;
  logic            pjc_q2;
  logic      [1:0] pjc_word_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q2    <= '0;
      err_q2      <= 1'b0;
      pjc_q2      <= 1'b0;
      pjc_word_q2 <= '0;
    end else if (acc_q1.valid) begin
      rdata_q2    <= '0;
      err_q2      <= 1'b0;
      pjc_q2      <= hit_pjc;
      pjc_word_q2 <= acc_q1.addr[1:0];
      if (hit_force_ais) begin
        rdata_q2 <= force_ais_q[DATA_W*reg_index+:DATA_W];
      end else if (hit_force_uneq) begin
        rdata_q2 <= force_uneq_q[DATA_W*reg_index+:DATA_W];
      end else if (hit_mark_err) begin
        rdata_q2 <= mark_err_q[DATA_W*reg_index+:DATA_W];
      end else if (hit_slot) begin
        rdata_q2 <= DATA_W'({
          slot_i[acc_q1.addr[SLOT_W-1:0]].src_ok, slot_i[acc_q1.addr[SLOT_W-1:0]].mode
        });
      end else if (!hit_pjc) begin
        unique case (acc_q1.addr)
          REG_STATUS:     rdata_q2 <= DATA_W'({add_sync_i, table_busy});
          REG_IRQ_CHG:    rdata_q2 <= DATA_W'(irq_chg_q);
          REG_IRQ_MASK:   rdata_q2 <= DATA_W'(irq_mask_q);
          REG_ADD_MISS:   rdata_q2 <= DATA_W'(miss_q);
          REG_ADD_EXTRA:  rdata_q2 <= DATA_W'(extra_q);
          REG_MARK_COUNT: rdata_q2 <= DATA_W'(mark_count_q);
          default:        err_q2 <= 1'b1;
        endcase
      end
    end
  end

  // Count words from the snapshot, valid in the cycle after the table read
  pjc_t                     snap;
  logic signed [  DIFF_W:0] gen_net;
  logic signed [  DIFF_W:0] add_net;
  logic signed [DIFF_W+1:0] diff;
  logic        [DIFF_W-1:0] diff_abs;
  fzo_data_t                pjc_rdata;

  assign snap     = rd_data[rd_lane_q2];
  assign gen_net  = $signed({2'b00, snap[PJC_GEN_INC]}) - $signed({2'b00, snap[PJC_GEN_DEC]});
  assign add_net  = $signed({2'b00, snap[PJC_ADD_INC]}) - $signed({2'b00, snap[PJC_ADD_DEC]});
  assign diff     = gen_net - add_net;
  assign diff_abs = diff[DIFF_W+1] ? DIFF_W'(-diff) : DIFF_W'(diff);

  always_comb begin
    unique case (pjc_word_q2)
      2'd0:    pjc_rdata = {4'b0, snap[PJC_GEN_DEC], 4'b0, snap[PJC_GEN_INC]};
      2'd1:    pjc_rdata = {4'b0, snap[PJC_ADD_DEC], 4'b0, snap[PJC_ADD_INC]};
      2'd2:    pjc_rdata = DATA_W'((snap[PJC_GEN_INC] != '0) || (snap[PJC_GEN_DEC] != '0));
      default: pjc_rdata = DATA_W'(diff_abs);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q3   <= 1'b0;
      err_q3   <= 1'b0;
      rdata_q3 <= '0;
    end else begin
      ack_q3   <= valid_q2;
      err_q3   <= err_q2;
      rdata_q3 <= pjc_q2 ? pjc_rdata : rdata_q2;
    end
  end

  assign win_rsp_o = '{ack: ack_q3, err: err_q3, rdata: rdata_q3};

endmodule
