// =============================================================================
// fzo_es.sv : elastic store, pointer generator and system timing
// =============================================================================

module fzo_es #(
    parameter int unsigned STS_NUM = 192,
    parameter int unsigned DEPTH   = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input fzo_pkg::fzo_cfg_glob_t cfg_glob_i,
    input fzo_pkg::fzo_tick_t     tick_i,

    input  logic sys_fp_i,
    input  logic core_busy_i,
    output logic es_sys_frame_o,

    input fzo_pkg::fzo_clr_t                            hpi_all_clr_i,
    input fzo_pkg::fzo_rx_word_t                        lpm_es_word_i,
    input logic                  [fzo_pkg::STS_MAX-1:0] dcpm_es_ais_i,

    output fzo_pkg::fzo_data_t       drop_data_o,
    output logic                     drop_valid_o,
    output logic                     drop_fs_o,
    output logic               [3:0] drop_spe_o,
    output logic               [3:0] drop_j1_o,
    output logic               [3:0] drop_v1_o,

    output logic add_req_o,
    output logic add_fs_req_o,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,
    output logic                  init_busy_o,
    output logic                  irq_o
);

  import fzo_pkg::*;
  import fzo_es_pkg::*;

  localparam int unsigned WORDS = STS_NUM / LANE_NUM;
  localparam int unsigned PW = $clog2(DEPTH) + 1;
  localparam int unsigned WW = $clog2(WORDS);
  localparam int unsigned RAM_DEPTH = WORDS * DEPTH;
  localparam int unsigned AW = $clog2(RAM_DEPTH);
  localparam int unsigned CNT16_W = 16;
  localparam int unsigned IRQ_W = 4;

  typedef logic [CNT16_W-1:0] cnt16_t;

  // Register offsets
  localparam logic [WIN_AW-1:0] REG_STATUS = 18'h0_0000;
  localparam logic [WIN_AW-1:0] REG_MISPLACED = 18'h0_0001;
  localparam logic [WIN_AW-1:0] REG_REPHASE = 18'h0_0002;
  localparam logic [WIN_AW-1:0] REG_RECENTRE_COUNT = 18'h0_0003;
  localparam logic [WIN_AW-1:0] REG_RECENTRE_LAST = 18'h0_0004;
  localparam logic [WIN_AW-1:0] REG_IRQ_CHANGE = 18'h0_0008;
  localparam logic [WIN_AW-1:0] REG_IRQ_MASK = 18'h0_0009;
  localparam logic [WIN_AW-1:0] REG_CLEAR = 18'h0_000C;
  localparam logic [WIN_AW-1:0] WIN_SLOT = 18'h0_1000;
  localparam logic [WIN_AW-1:0] WIN_PJC = 18'h0_2000;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic          busy_q;
  logic [AW-1:0] sweep_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b1;
      sweep_addr_q <= '0;
    end else if (busy_q) begin
      sweep_addr_q <= sweep_addr_q + AW'(1);
      if (sweep_addr_q == AW'(RAM_DEPTH - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = busy_q;

  // ===========================================================================
  // System timing
  // ===========================================================================

  fzo_es_pos_t timing_rd_pos;
  logic        timing_locked;
  logic        timing_misplaced;
  logic        timing_rephase;
  logic        timing_rd_cut;

  fzo_es_timing #(
      .STS_NUM(STS_NUM)
  ) u_timing (
      .clk         (clk),
      .rst_n       (rst_n),
      .busy_i      (busy_q),
      .core_busy_i (core_busy_i),
      .sys_fp_i    (sys_fp_i),
      .pos_o       (timing_rd_pos),
      .add_req_o   (add_req_o),
      .add_fs_req_o(add_fs_req_o),
      .sys_frame_o (es_sys_frame_o),
      .locked_o    (timing_locked),
      .misplaced_o (timing_misplaced),
      .rephase_o   (timing_rephase),
      .cut_o       (timing_rd_cut)
  );

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic             [LANE_NUM-1:0][  WORDS-1:0][PW-1:0] rd_wr_rp;
  logic             [LANE_NUM-1:0][  WORDS-1:0][PW-1:0] wr_rd_wp;
  fzo_conc_e        [LANE_NUM-1:0][  WORDS-1:0]         wr_rd_conc;
  logic             [LANE_NUM-1:0]                      wr_ram_en;
  logic             [LANE_NUM-1:0][     AW-1:0]         wr_ram_addr;
  logic             [LANE_NUM-1:0][ENTRY_W-1:0]         wr_ram_data;
  fzo_es_recentre_t [LANE_NUM-1:0]                      wr_rd_req;
  fzo_es_pj_t       [LANE_NUM-1:0]                      wr_pm_det;

  fzo_es_wr #(
      .STS_NUM(STS_NUM),
      .DEPTH  (DEPTH)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (!busy_q),
      .word_i       (lpm_es_word_i),
      .clr_i        (hpi_all_clr_i),
      .rp_i         (rd_wr_rp),
      .wp_o         (wr_rd_wp),
      .conc_o       (wr_rd_conc),
      .ram_wr_en_o  (wr_ram_en),
      .ram_wr_addr_o(wr_ram_addr),
      .ram_wr_data_o(wr_ram_data),
      .req_o        (wr_rd_req),
      .det_o        (wr_pm_det)
  );

  // ===========================================================================
  // FIFO memory, one per lane
  // ===========================================================================

  logic [LANE_NUM-1:0]              rd_ram_en;
  logic [LANE_NUM-1:0][     AW-1:0] rd_ram_addr;
  logic [LANE_NUM-1:0][ENTRY_W-1:0] ram_rd_data;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane_ram
    fzo_es_mem #(
        .WORDS(WORDS),
        .DEPTH(DEPTH)
    ) u_mem (
        .clk      (clk),
        .rd_en_i  (rd_ram_en[l]),
        .rd_addr_i(rd_ram_addr[l]),
        .rd_data_o(ram_rd_data[l]),
        .wr_en_i  (busy_q || wr_ram_en[l]),
        .wr_addr_i(busy_q ? sweep_addr_q : wr_ram_addr[l]),
        .wr_data_i(busy_q ? '0 : wr_ram_data[l])
    );
  end

  // ===========================================================================
  // Read side and pointer generator
  // ===========================================================================

  fzo_es_fmt_word_t                           rd_drop_fmt;
  fzo_es_recentre_t [LANE_NUM-1:0]            rd_event;
  fzo_es_pj_t       [LANE_NUM-1:0]            rd_pm_gen;
  fzo_es_frame_t    [LANE_NUM-1:0][WORDS-1:0] rd_frame;
  fzo_es_j1_t       [LANE_NUM-1:0][WORDS-1:0] rd_j1;
  fzo_es_cause_t    [LANE_NUM-1:0][WORDS-1:0] rd_cause;
  logic                                       host_clear;
  fzo_slot_t                                  host_clear_slot;
  logic                                       host_cause_clr;
  fzo_slot_t                                  host_cause_slot;
  fzo_es_cause_t                              host_cause_bits;

  fzo_es_rd #(
      .STS_NUM(STS_NUM),
      .DEPTH  (DEPTH)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable_i        (!busy_q),
      .rephase_i       (timing_rd_cut),
      .pos_i           (timing_rd_pos),
      .conc_i          (wr_rd_conc),
      .wp_i            (wr_rd_wp),
      .ais_i           (dcpm_es_ais_i),
      .wr_req_i        (wr_rd_req),
      .clear_i         (host_clear),
      .clear_slot_i    (host_clear_slot),
      .cause_clr_i     (host_cause_clr),
      .cause_clr_slot_i(host_cause_slot),
      .cause_clr_bits_i(host_cause_bits),
      .ram_rd_en_o     (rd_ram_en),
      .ram_rd_addr_o   (rd_ram_addr),
      .ram_rd_data_i   (ram_rd_data),
      .fmt_o           (rd_drop_fmt),
      .event_o         (rd_event),
      .gen_o           (rd_pm_gen),
      .rp_o            (rd_wr_rp),
      .frame_o         (rd_frame),
      .j1_o            (rd_j1),
      .cause_o         (rd_cause)
  );

  // ===========================================================================
  // Drop bus
  // ===========================================================================

  fzo_es_drop u_drop (
      .clk          (clk),
      .rst_n        (rst_n),
      .fmt_i        (rd_drop_fmt),
      .ram_rd_data_i(ram_rd_data),
      .drop_data_o  (drop_data_o),
      .drop_valid_o (drop_valid_o),
      .drop_fs_o    (drop_fs_o),
      .drop_spe_o   (drop_spe_o),
      .drop_j1_o    (drop_j1_o),
      .drop_v1_o    (drop_v1_o)
  );

  // ===========================================================================
  // Justification counters
  // ===========================================================================

  logic        host_pm_rd;
  fzo_slot_t   host_pm_slot;
  fzo_es_pjc_t pm_host_snap;

  fzo_es_pm #(
      .STS_NUM(STS_NUM)
  ) u_pm (
      .clk      (clk),
      .rst_n    (rst_n),
      .sec_i    (tick_i.sec),
      .gen_i    (rd_pm_gen),
      .det_i    (wr_pm_det),
      .rd_en_i  (host_pm_rd),
      .rd_slot_i(host_pm_slot),
      .rd_snap_o(pm_host_snap)
  );

  // ===========================================================================
  // Event counters
  // ===========================================================================

  logic               reg_clr_misplaced;
  logic               reg_clr_rephase;
  logic               reg_clr_recentre;
  cnt16_t             misplaced_cnt_q;
  cnt16_t             rephase_cnt_q;
  cnt16_t             recentre_cnt_q;
  logic   [     11:0] recentre_last_q;
  logic   [      2:0] recentre_num;
  logic               recentre_any;
  logic   [     11:0] recentre_first;
  logic   [IRQ_W-1:1] event_toggle_q;

  function automatic cnt16_t add_sat(cnt16_t value, logic [2:0] step);
    logic [CNT16_W:0] sum;
    sum = {1'b0, value} + (CNT16_W + 1)'(step);
    return sum[CNT16_W] ? '1 : sum[CNT16_W-1:0];
  endfunction

  always_comb begin
    recentre_num   = '0;
    recentre_any   = 1'b0;
    recentre_first = '0;
    for (int l = LANE_NUM - 1; l >= 0; l--) begin
      if (rd_event[l].valid && !rd_event[l].silent) begin
        recentre_num   = recentre_num + 3'd1;
        recentre_any   = 1'b1;
        recentre_first = {rd_event[l].cause, rd_event[l].head};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misplaced_cnt_q <= '0;
      rephase_cnt_q   <= '0;
      recentre_cnt_q  <= '0;
      recentre_last_q <= '0;
      event_toggle_q  <= '0;
    end else begin
      misplaced_cnt_q <= add_sat(
          reg_clr_misplaced ? '0 : misplaced_cnt_q, {2'b0, timing_misplaced}
      );
      rephase_cnt_q <= add_sat(reg_clr_rephase ? '0 : rephase_cnt_q, {2'b0, timing_rephase});
      recentre_cnt_q <= add_sat(reg_clr_recentre ? '0 : recentre_cnt_q, recentre_num);
      if (recentre_any) begin
        recentre_last_q <= recentre_first;
      end
      event_toggle_q[1] <= event_toggle_q[1] ^ timing_misplaced;
      event_toggle_q[2] <= event_toggle_q[2] ^ timing_rephase;
      event_toggle_q[3] <= event_toggle_q[3] ^ recentre_any;
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic      [IRQ_W-1:0] irq_level;
  logic                  irq_clear;
  logic                  irq_mask_write;
  // Writes use only the low byte and the cause field of the data
  /* verilator lint_off UNUSEDSIGNAL */
  fzo_data_t             win_wdata_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [IRQ_W-1:0] irq_change;
  logic      [IRQ_W-1:0] irq_mask;

  assign irq_level = {event_toggle_q[3:1], timing_locked};

  fzo_irq_reg #(
      .WIDTH(IRQ_W)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .level_i     (irq_level),
      .clear_i     (irq_clear),
      .clear_mask_i(win_wdata_q[IRQ_W-1:0]),
      .mask_write_i(irq_mask_write),
      .mask_wdata_i(win_wdata_q[IRQ_W-1:0]),
      .change_o    (irq_change),
      .mask_o      (irq_mask),
      .irq_o       (irq_o)
  );

  // ===========================================================================
  // Host window
  // ===========================================================================

  // The request is latched in the first cycle, decoded and read in the
  // second, and answered in the third.
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_DECODE,
    WIN_ACK
  } win_state_e;

  win_state_e              win_state_q;
  logic                    win_write_q;
  logic       [WIN_AW-1:0] win_addr_q;
  logic                    win_err_q;
  fzo_data_t               win_rdata_q;
  fzo_data_t               win_rdata_d;
  logic                    win_err_d;
  logic                    win_act;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state_q <= WIN_IDLE;
      win_write_q <= 1'b0;
      win_addr_q  <= '0;
      win_wdata_q <= '0;
    end else begin
      case (win_state_q)
        WIN_IDLE: begin
          if (win_req_i.req) begin
            win_state_q <= WIN_DECODE;
            win_write_q <= win_req_i.write;
            win_addr_q  <= win_req_i.addr;
            win_wdata_q <= win_req_i.wdata;
          end
        end
        WIN_DECODE: win_state_q <= WIN_ACK;
        default:    win_state_q <= WIN_IDLE;
      endcase
    end
  end

  assign win_act = (win_state_q == WIN_DECODE);

  // Slot decode
  fzo_slot_t          win_slot;
  logic               win_is_slot;
  logic               win_is_pjc;
  fzo_conc_e          win_conc;
  fzo_slot_t          win_head;
  logic      [WW-1:0] win_head_word;
  logic      [   1:0] win_head_lane;

  assign win_is_slot = (win_addr_q >= WIN_SLOT) && (win_addr_q < WIN_SLOT + WIN_AW'(STS_NUM));
  assign win_is_pjc = (win_addr_q >= WIN_PJC) && (win_addr_q < WIN_PJC + WIN_AW'(4 * STS_NUM));
  assign win_slot      = win_is_pjc ? fzo_slot_t'((win_addr_q - WIN_PJC) >> 2) :
      fzo_slot_t'(win_addr_q - WIN_SLOT);
  assign win_conc = wr_rd_conc[win_slot[1:0]][WW'(win_slot[SLOT_W-1:2])];
  assign win_head = win_slot & head_mask(win_conc, STS_NUM);
  assign win_head_lane = win_head[1:0];
  assign win_head_word = WW'(win_head[SLOT_W-1:2]);

  // The counter banks read one cycle ahead, from the request itself
  assign host_pm_rd = (win_state_q == WIN_IDLE) && win_req_i.req;
  assign host_pm_slot = fzo_slot_t'((win_req_i.addr - WIN_PJC) >> 2);

  // Clear command decode
  fzo_slot_t clear_slot;
  fzo_conc_e clear_conc;

  assign clear_slot = fzo_slot_t'(win_wdata_q[SLOT_W-1:0]);
  assign clear_conc = wr_rd_conc[clear_slot[1:0]][WW'(clear_slot[SLOT_W-1:2])];

  // Read data
  always_comb begin
    logic        [   PW-1:0] fill;
    logic signed [PJC_W+1:0] diff;
    logic        [  PJC_W:0] diff_abs;

    fill = wr_rd_wp[win_head_lane][win_head_word] - rd_wr_rp[win_head_lane][win_head_word];
    diff = $signed({2'b0, pm_host_snap.ppjc_gen}) - $signed({2'b0, pm_host_snap.npjc_gen}) -
        $signed({2'b0, pm_host_snap.ppjc_det}) + $signed({2'b0, pm_host_snap.npjc_det});
    diff_abs = diff[PJC_W+1] ? (PJC_W + 1)'(-diff) : (PJC_W + 1)'(diff);
    win_rdata_d = '0;
    win_err_d = 1'b0;

    if (win_is_slot) begin
      win_rdata_d[9:0]   = rd_frame[win_head_lane][win_head_word].ptr;
      win_rdata_d[14:10] = 5'(fill);
      win_rdata_d[17:15] = win_conc;
      win_rdata_d[18]    = (win_head == win_slot);
      win_rdata_d[19]    = rd_frame[win_head_lane][win_head_word].ais;
      win_rdata_d[20]    = rd_j1[win_head_lane][win_head_word].acq;
      win_rdata_d[27:24] = rd_cause[win_slot[1:0]][WW'(win_slot[SLOT_W-1:2])];
    end else if (win_is_pjc) begin
      case (win_addr_q[1:0])
        2'd0: win_rdata_d[PJC_W-1:0] = pm_host_snap.ppjc_gen;
        2'd1: win_rdata_d[PJC_W-1:0] = pm_host_snap.npjc_gen;
        2'd2: begin
          win_rdata_d[PJC_W-1:0] = pm_host_snap.ppjc_det;
          win_rdata_d[16+:PJC_W] = pm_host_snap.npjc_det;
        end
        default: begin
          win_rdata_d[12:0] = 13'(diff_abs);
          win_rdata_d[31]   = (pm_host_snap.ppjc_gen != '0) || (pm_host_snap.npjc_gen != '0);
        end
      endcase
    end else begin
      case (win_addr_q)
        REG_STATUS:         win_rdata_d[1:0] = {busy_q, timing_locked};
        REG_MISPLACED:      win_rdata_d[CNT16_W-1:0] = misplaced_cnt_q;
        REG_REPHASE:        win_rdata_d[CNT16_W-1:0] = rephase_cnt_q;
        REG_RECENTRE_COUNT: win_rdata_d[CNT16_W-1:0] = recentre_cnt_q;
        REG_RECENTRE_LAST:  win_rdata_d[11:0] = recentre_last_q;
        REG_IRQ_CHANGE:     win_rdata_d[IRQ_W-1:0] = irq_change;
        REG_IRQ_MASK:       win_rdata_d[IRQ_W-1:0] = irq_mask;
        REG_CLEAR:          win_rdata_d = '0;
        default:            win_err_d = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rdata_q <= '0;
      win_err_q   <= 1'b0;
    end else if (win_act) begin
      win_rdata_q <= win_write_q ? '0 : win_rdata_d;
      win_err_q   <= win_err_d;
    end
  end

  // Write strobes, one cycle in the decode state
  logic win_wr;

  assign win_wr = win_act && win_write_q && !win_err_d;
  assign reg_clr_misplaced = win_wr && (win_addr_q == REG_MISPLACED);
  assign reg_clr_rephase = win_wr && (win_addr_q == REG_REPHASE);
  assign reg_clr_recentre = win_wr && (win_addr_q == REG_RECENTRE_COUNT);
  assign irq_clear = win_wr && (win_addr_q == REG_IRQ_CHANGE);
  assign irq_mask_write = win_wr && (win_addr_q == REG_IRQ_MASK);
  assign host_clear = win_wr && (win_addr_q == REG_CLEAR) && (clear_slot < fzo_slot_t'(STS_NUM));
  assign host_clear_slot = clear_slot & head_mask(clear_conc, STS_NUM);
  assign host_cause_clr = win_wr && win_is_slot;
  assign host_cause_slot = win_slot;
  assign host_cause_bits = win_wdata_q[27:24];

  assign win_rsp_o = '{ack: (win_state_q == WIN_ACK), err: win_err_q, rdata: win_rdata_q};

  // cfg_glob_i.sdh does not change the generated pointers or counts
  logic unused_cfg;
  assign unused_cfg = ^{cfg_glob_i, tick_i.sys_frame, win_req_i.wstrb};

endmodule
