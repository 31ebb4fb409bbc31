// =============================================================================
// fzo_dcpm.sv : defect correlator and performance monitor
// =============================================================================

module fzo_dcpm
  import fzo_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic                   clk,
    input logic                   rst_n,
    input fzo_pkg::fzo_cfg_glob_t cfg_glob_i,
    input fzo_pkg::fzo_tick_t     tick_i,

    input fzo_pkg::fzo_clr_t                           hpi_all_clr_i,
    input fzo_pkg::fzo_clr_t                           lpi_all_clr_i,
    input fzo_pkg::fzo_event_t                         soh_dcpm_event_i,
    input fzo_pkg::fzo_event_t [fzo_pkg::LANE_NUM-1:0] hpm_dcpm_event_i,
    input fzo_pkg::fzo_event_t [fzo_pkg::LANE_NUM-1:0] lpm_dcpm_event_i,

    output logic [fzo_pkg::STS_MAX-1:0] dcpm_es_ais_o,

    // low-order AIS actions, read by the low-order path monitor
    input  fzo_pkg::fzo_trib_t [fzo_pkg::LANE_NUM-1:0] lpm_dcpm_ais_trib_i,
    output logic               [fzo_pkg::LANE_NUM-1:0] dcpm_lpm_ais_o,
    output logic               [ fzo_pkg::STS_MAX-1:0] dcpm_lpm_tu3_ais_o,

    // back-reporting to the transmit generators
    output logic                   [  fzo_pkg::REIL_W-1:0] dcpm_tx_line_rei_o,
    output logic                                           dcpm_tx_line_rdi_o,
    input  logic                                           tx_dcpm_line_take_i,
    input  logic                   [  fzo_pkg::REIL_W-1:0] tx_dcpm_line_rei_max_i,
    input  fzo_pkg::fzo_back_req_t [fzo_pkg::LANE_NUM-1:0] tx_dcpm_path_req_i,
    output fzo_pkg::fzo_back_rsp_t [fzo_pkg::LANE_NUM-1:0] dcpm_tx_path_rsp_o,
    input  fzo_pkg::fzo_back_req_t [fzo_pkg::LANE_NUM-1:0] tx_dcpm_trib_req_i,
    output fzo_pkg::fzo_back_rsp_t [fzo_pkg::LANE_NUM-1:0] dcpm_tx_trib_rsp_o,

    output fzo_pkg::fzo_prot_t dcpm_prot_o,
    output logic               dcpm_line_sf_o,
    output logic               dcpm_line_sd_o,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,
    output logic                  init_busy_o,
    output logic                  irq_o
);

  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned TRIB_NUM = STS_NUM * TRIB_PER_STS;
  localparam int unsigned LEAF_NUM = PATH_NUM / 32;
  localparam int unsigned LEAF_IDX_W = $clog2(LEAF_NUM);
  localparam int unsigned ENTRY_W = $clog2(PATH_NUM / LANE_NUM);
  localparam int unsigned IDX_W = $clog2(PATH_NUM);
  localparam int unsigned STAT_W = 18;
  localparam int unsigned PM_W = 16;
  localparam int unsigned BER_W = 8;
  localparam int unsigned DEG_W = 20;
  localparam logic [BER_W-1:0] BER_RESET = 8'h63;
  localparam logic [DEG_W-1:0] DEG_RESET = 20'h70960;
  localparam logic [DEG_W-1:0] DEG_LP_RESET = 20'h70258;

  // Window regions, PADDR[19:12] of the word address
  localparam logic [7:0] REGION_REG = 8'h00;
  localparam logic [7:0] REGION_STATUS = 8'h04;
  localparam logic [7:0] REGION_CHANGE = 8'h05;
  localparam logic [7:0] REGION_PM = 8'h08;

  localparam logic [9:0] REG_SUMMARY = 10'h000;
  localparam logic [9:0] REG_MASK_RS = 10'h001;
  localparam logic [9:0] REG_MASK_MS = 10'h002;
  localparam logic [9:0] REG_MASK_HP = 10'h003;
  localparam logic [9:0] REG_RS_STATUS = 10'h004;
  localparam logic [9:0] REG_MS_STATUS = 10'h005;
  localparam logic [9:0] REG_RS_CHANGE = 10'h006;
  localparam logic [9:0] REG_MS_CHANGE = 10'h007;
  localparam logic [9:0] REG_BER_MS = 10'h008;
  localparam logic [9:0] REG_BER_HP = 10'h009;
  localparam logic [9:0] REG_DEG_MS = 10'h00A;
  localparam logic [9:0] REG_DEG_HP = 10'h00B;
  localparam logic [9:0] REG_MASK_LP = 10'h018;
  localparam logic [9:0] REG_BER_LP = 10'h019;
  localparam logic [9:0] REG_DEG_LP = 10'h01A;
  localparam logic [9:0] REG_TRIB_NEXT = 10'h01B;
  localparam logic [9:0] REG_LEAF = 10'h010;
  localparam logic [9:0] REG_RS_PM0 = 10'h020;
  localparam logic [9:0] REG_RS_PM1 = 10'h021;
  localparam logic [9:0] REG_MS_PM0 = 10'h024;
  localparam logic [9:0] REG_MS_PM1 = 10'h025;

  typedef enum logic [3:0] {
    TGT_ERROR  = 4'd0,
    TGT_DIRECT = 4'd1,
    TGT_STATUS = 4'd2,
    TGT_CHANGE = 4'd3,
    TGT_PM0    = 4'd5,
    TGT_PM1    = 4'd6,
    TGT_PM2    = 4'd7,
    TGT_LINE0  = 4'd8,
    TGT_LINE1  = 4'd9,
    TGT_TPM0   = 4'd10,
    TGT_TPM1   = 4'd11,
    TGT_TPM2   = 4'd12,
    TGT_TSTAT  = 4'd13,
    TGT_TCHG   = 4'd14
  } target_e;

  logic sdh;
  logic swap_q;

  assign sdh = cfg_glob_i.sdh;

  // The counters swap one cycle after the tick, together with the records
  // that were on the input in the tick cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
    end else begin
      swap_q <= tick_i.sec;
    end
  end

  // The other global bits and byte strobes have no use here
  logic unused_inputs;
  assign unused_inputs = ^{cfg_glob_i.sec_ext, cfg_glob_i.lo_en, cfg_glob_i.dcc_en, win_req_i.wstrb};

  // ===========================================================================
  // Host window, stage 1: take the request
  // ===========================================================================

  logic                   busy_q;
  logic                   take;
  logic                   valid_q1;
  logic                   write_q1;
  logic      [WIN_AW-1:0] addr_q1;
  fzo_data_t              wdata_q1;

  assign take = win_req_i.req && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q1 <= 1'b0;
      addr_q1  <= '0;
      wdata_q1 <= '0;
    end else if (take) begin
      write_q1 <= win_req_i.write;
      addr_q1  <= win_req_i.addr;
      wdata_q1 <= win_req_i.wdata;
    end
  end

  // ===========================================================================
  // Host window, stage 2: decode, writes and table reads
  // ===========================================================================

  logic                           unused_wdata;
  logic      [         7:0]       region;
  logic      [         9:0]       offset;
  logic      [   IDX_W-1:0]       table_idx;
  logic      [   IDX_W-1:0]       pm_idx;
  logic                           table_hit;
  logic                           pm_hit;
  target_e                        target;
  fzo_data_t                      direct;

  logic      [  STAT_W-1:0]       mask_rs_q;
  logic      [  STAT_W-1:0]       mask_ms_q;
  logic      [  STAT_W-1:0]       mask_hp_q;
  logic      [  STAT_W-1:0]       mask_lp_q;
  logic      [   BER_W-1:0]       ber_lp_q;
  logic      [   DEG_W-1:0]       deg_lp_q;
  logic                           trib_next_valid;
  fzo_trib_t                      trib_next;
  logic      [   BER_W-1:0]       ber_ms_q;
  logic      [   BER_W-1:0]       ber_hp_q;
  logic      [   DEG_W-1:0]       deg_ms_q;
  logic      [   DEG_W-1:0]       deg_hp_q;
  logic      [        31:0]       summary_q;
  logic      [  STAT_W-1:0]       rs_status;
  logic      [  STAT_W-1:0]       ms_status;
  logic      [  STAT_W-1:0]       rs_change;
  logic      [  STAT_W-1:0]       ms_change;
  logic                           line_ais;
  logic      [LEAF_NUM-1:0][31:0] path_leaf;

  assign unused_wdata = ^wdata_q1[31:DEG_W];
  assign region       = addr_q1[17:10];
  assign offset       = addr_q1[9:0];
  assign table_idx    = addr_q1[IDX_W-1:0];
  assign pm_idx       = addr_q1[IDX_W+1:2];
  assign table_hit    = 32'(offset) < PATH_NUM;
  assign pm_hit       = 32'(offset[9:2]) < PATH_NUM;

  always_comb begin
    target = TGT_ERROR;
    direct = '0;
    case (region)
      REGION_REG: begin
        target = TGT_DIRECT;
        if (offset == REG_SUMMARY) begin
          direct = summary_q;
        end else if (offset == REG_MASK_RS) begin
          direct = 32'(mask_rs_q);
        end else if (offset == REG_MASK_MS) begin
          direct = 32'(mask_ms_q);
        end else if (offset == REG_MASK_HP) begin
          direct = 32'(mask_hp_q);
        end else if (offset == REG_RS_STATUS) begin
          direct = 32'(rs_status);
        end else if (offset == REG_MS_STATUS) begin
          direct = 32'(ms_status) | (32'(line_ais) << STAT_W);
        end else if (offset == REG_RS_CHANGE) begin
          direct = 32'(rs_change);
        end else if (offset == REG_MS_CHANGE) begin
          direct = 32'(ms_change);
        end else if (offset == REG_BER_MS) begin
          direct = 32'(ber_ms_q);
        end else if (offset == REG_BER_HP) begin
          direct = 32'(ber_hp_q);
        end else if (offset == REG_DEG_MS) begin
          direct = 32'(deg_ms_q);
        end else if (offset == REG_DEG_HP) begin
          direct = 32'(deg_hp_q);
        end else if (offset == REG_MASK_LP) begin
          direct = 32'(mask_lp_q);
        end else if (offset == REG_BER_LP) begin
          direct = 32'(ber_lp_q);
        end else if (offset == REG_DEG_LP) begin
          direct = 32'(deg_lp_q);
        end else if (offset == REG_TRIB_NEXT) begin
          direct = {trib_next_valid, 18'd0, trib_next};
        end else if ((offset >= REG_LEAF) && (32'(offset - REG_LEAF) < LEAF_NUM)) begin
          direct = path_leaf[offset[LEAF_IDX_W-1:0]];
        end else if ((offset == REG_RS_PM0) || (offset == REG_MS_PM0)) begin
          target = TGT_LINE0;
        end else if ((offset == REG_RS_PM1) || (offset == REG_MS_PM1)) begin
          target = TGT_LINE1;
        end else begin
          target = TGT_ERROR;
        end
      end
      REGION_STATUS: target = table_hit ? TGT_STATUS : TGT_ERROR;
      REGION_CHANGE: target = table_hit ? TGT_CHANGE : TGT_ERROR;
      REGION_PM: begin
        if (!pm_hit) begin
          target = TGT_ERROR;
        end else if (offset[1:0] == 2'd0) begin
          target = TGT_PM0;
        end else if (offset[1:0] == 2'd1) begin
          target = TGT_PM1;
        end else if (offset[1:0] == 2'd2) begin
          target = TGT_PM2;
        end else begin
          target = TGT_DIRECT;
        end
      end
      default:       target = TGT_ERROR;
    endcase

    // Tributary status and change words, a write to a status word is ignored
    if (addr_q1[17:14] == 4'b0010) begin
      direct = '0;
      if (32'(addr_q1[13:0]) >= TRIB_NUM) begin
        target = TGT_ERROR;
      end else begin
        target = write_q1 ? TGT_DIRECT : TGT_TSTAT;
      end
    end
    if (addr_q1[17:14] == 4'b0011) begin
      direct = '0;
      target = (32'(addr_q1[13:0]) >= TRIB_NUM) ? TGT_ERROR : TGT_TCHG;
    end

    // Tributary counts fill the upper half of the window
    if (addr_q1[17]) begin
      direct = '0;
      if (32'(addr_q1[16:2]) >= TRIB_NUM) begin
        target = TGT_ERROR;
      end else if (addr_q1[1:0] == 2'd0) begin
        target = TGT_TPM0;
      end else if (addr_q1[1:0] == 2'd1) begin
        target = TGT_TPM1;
      end else if (addr_q1[1:0] == 2'd2) begin
        target = TGT_TPM2;
      end else begin
        target = TGT_DIRECT;
      end
    end
  end

  // writes
  logic host_write;
  logic host_rs_clear;
  logic host_ms_clear;
  logic host_path_clear;

  assign host_write      = valid_q1 && write_q1;
  assign host_rs_clear   = host_write && (region == REGION_REG) && (offset == REG_RS_CHANGE);
  assign host_ms_clear   = host_write && (region == REGION_REG) && (offset == REG_MS_CHANGE);
  assign host_path_clear = host_write && (target == TGT_CHANGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_rs_q <= '0;
      mask_ms_q <= '0;
      mask_hp_q <= '0;
      mask_lp_q <= '0;
    end else if (host_write && (region == REGION_REG)) begin
      if (offset == REG_MASK_RS) begin
        mask_rs_q <= wdata_q1[STAT_W-1:0];
      end
      if (offset == REG_MASK_MS) begin
        mask_ms_q <= wdata_q1[STAT_W-1:0];
      end
      if (offset == REG_MASK_HP) begin
        mask_hp_q <= wdata_q1[STAT_W-1:0];
      end
      if (offset == REG_MASK_LP) begin
        mask_lp_q <= wdata_q1[STAT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ber_ms_q <= BER_RESET;
      ber_hp_q <= BER_RESET;
      deg_ms_q <= DEG_RESET;
      deg_hp_q <= DEG_RESET;
      ber_lp_q <= BER_RESET;
      deg_lp_q <= DEG_LP_RESET;
    end else if (host_write && (region == REGION_REG)) begin
      if (offset == REG_BER_MS) begin
        ber_ms_q <= wdata_q1[BER_W-1:0];
      end
      if (offset == REG_BER_HP) begin
        ber_hp_q <= wdata_q1[BER_W-1:0];
      end
      if (offset == REG_DEG_MS) begin
        deg_ms_q <= wdata_q1[DEG_W-1:0];
      end
      if (offset == REG_DEG_HP) begin
        deg_hp_q <= wdata_q1[DEG_W-1:0];
      end
      if (offset == REG_BER_LP) begin
        ber_lp_q <= wdata_q1[BER_W-1:0];
      end
      if (offset == REG_DEG_LP) begin
        deg_lp_q <= wdata_q1[DEG_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Host window, stage 3: answer
  // ===========================================================================

  logic                             valid_q2;
  logic                             write_q2;
  target_e                          target_q2;
  fzo_data_t                        direct_q2;
  logic      [      31:0]           path_status;
  logic      [STAT_W-1:0]           path_change;
  logic      [       3:0][PM_W-1:0] path_count;
  logic      [       1:0]           path_ds;
  logic      [       1:0][PM_W-1:0] line_count;
  logic      [       2:0]           line_ds;
  logic      [       3:2][PM_W-1:0] path_copy_q;
  logic      [       1:0]           path_ds_copy_q;
  logic      [       2:0]           line_ds_copy_q;
  logic      [       3:0][PM_W-1:0] trib_count;
  logic      [       1:0]           trib_ds;
  logic      [       3:2][PM_W-1:0] trib_copy_q;
  logic      [       1:0]           trib_ds_copy_q;
  fzo_data_t                        rdata;
  logic                             trib_op;
  logic                             trib_op_q2;
  logic                             trib_done;
  fzo_data_t                        trib_rdata;

  // Tributary status and change accesses wait for a free cycle of the lane
  assign trib_op = valid_q1 && ((target == TGT_TSTAT) || (target == TGT_TCHG));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2   <= 1'b0;
      trib_op_q2 <= 1'b0;
      write_q2   <= 1'b0;
      target_q2  <= TGT_ERROR;
      direct_q2  <= '0;
    end else begin
      valid_q2   <= valid_q1;
      trib_op_q2 <= trib_op;
      write_q2   <= write_q1;
      target_q2  <= target;
      direct_q2  <= direct;
    end
  end

  always_comb begin
    case (target_q2)
      TGT_DIRECT: rdata = direct_q2;
      TGT_STATUS: rdata = path_status;
      TGT_CHANGE: rdata = 32'(path_change);
      TGT_PM0:    rdata = {path_count[1], path_count[0]};
      TGT_PM1:    rdata = {path_copy_q[3], path_copy_q[2]};
      TGT_PM2:    rdata = 32'(path_ds_copy_q);
      TGT_LINE0:  rdata = {line_count[1], line_count[0]};
      TGT_LINE1:  rdata = 32'(line_ds_copy_q);
      TGT_TPM0:   rdata = {trib_count[1], trib_count[0]};
      TGT_TPM1:   rdata = {trib_copy_q[3], trib_copy_q[2]};
      TGT_TPM2:   rdata = 32'(trib_ds_copy_q);
      default:    rdata = '0;
    endcase
  end

  // A PM0 read keeps every counter of the entry for the later words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_copy_q    <= '0;
      path_ds_copy_q <= '0;
      line_ds_copy_q <= '0;
      trib_copy_q    <= '0;
      trib_ds_copy_q <= '0;
    end else if (valid_q2 && !write_q2) begin
      if (target_q2 == TGT_PM0) begin
        path_copy_q    <= path_count[3:2];
        path_ds_copy_q <= path_ds;
      end
      if (target_q2 == TGT_LINE0) begin
        line_ds_copy_q <= line_ds;
      end
      if (target_q2 == TGT_TPM0) begin
        trib_copy_q    <= trib_count[3:2];
        trib_ds_copy_q <= trib_ds;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rsp_o <= '0;
    end else begin
      win_rsp_o.ack <= (valid_q2 && !trib_op_q2) || trib_done;
      win_rsp_o.err <= valid_q2 && !trib_op_q2 && (target_q2 == TGT_ERROR);
      if (trib_done) begin
        win_rsp_o.rdata <= write_q1 ? '0 : trib_rdata;
      end else begin
        win_rsp_o.rdata <= (valid_q2 && !write_q2 && !trib_op_q2) ? rdata : '0;
      end
    end
  end

  // A request stays high through its acknowledge cycle, so it is not taken
  // again until the cycle after.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (take || win_rsp_o.ack) begin
      busy_q <= take;
    end
  end

  // ===========================================================================
  // Section and line
  // ===========================================================================

  logic                 line_live;
  logic                 ms_exc;
  logic                 ms_deg;
  logic                 rs_sf;
  logic                 rs_sd;
  logic                 ms_sf;
  logic                 ms_sd;
  logic                 line_inc_valid;
  logic                 line_inc_entry;
  logic [1:0][PM_W-1:0] line_inc_amount;
  logic [2:0]           line_ds_amount;

  fzo_dcpm_line u_line (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sdh_i                (sdh),
      .soh_dcpm_event_i     (soh_dcpm_event_i),
      .ms_exc_i             (ms_exc),
      .ms_deg_i             (ms_deg),
      .host_rs_clear_i      (host_rs_clear),
      .host_ms_clear_i      (host_ms_clear),
      .host_clear_mask_i    (wdata_q1[STAT_W-1:0]),
      .line_host_rs_status_o(rs_status),
      .line_host_ms_status_o(ms_status),
      .line_host_rs_change_o(rs_change),
      .line_host_ms_change_o(ms_change),
      .line_live_o          (line_live),
      .line_ais_o           (line_ais),
      .rs_sf_o              (rs_sf),
      .rs_sd_o              (rs_sd),
      .ms_sf_o              (ms_sf),
      .ms_sd_o              (ms_sd),
      .pm_inc_valid_o       (line_inc_valid),
      .pm_inc_entry_o       (line_inc_entry),
      .pm_inc_amount_o      (line_inc_amount),
      .ds_inc_amount_o      (line_ds_amount)
  );

  assign dcpm_line_sf_o = ms_sf;
  assign dcpm_line_sd_o = ms_sd;

  // ===========================================================================
  // Paths
  // ===========================================================================

  logic [PATH_NUM-1:0]                        path_sf;
  logic [PATH_NUM-1:0]                        path_exc;
  logic [PATH_NUM-1:0]                        path_deg;
  logic [LANE_NUM-1:0]                        second_valid;
  logic [LANE_NUM-1:0][  IDX_W-1:0]           second_chan;
  logic [LANE_NUM-1:0][   PM_W-1:0]           second_count;
  logic [PATH_NUM-1:0]                        path_sd;
  logic [PATH_NUM-1:0]                        path_clear;
  logic [PATH_NUM-1:0]                        path_ais;
  logic [PATH_NUM-1:0][        1:0]           path_class;
  logic [LANE_NUM-1:0]                        path_inc_valid;
  logic [LANE_NUM-1:0][ENTRY_W-1:0]           path_inc_entry;
  logic [LANE_NUM-1:0][        3:0][PM_W-1:0] path_inc_amount;
  logic [LANE_NUM-1:0]                        ds_inc_valid;
  logic [LANE_NUM-1:0][ENTRY_W-1:0]           ds_inc_entry;
  logic [LANE_NUM-1:0][        1:0]           ds_inc_amount;
  logic                                       host_table_rd;

  assign host_table_rd = valid_q1 && !write_q1 &&
      ((target == TGT_STATUS) || (target == TGT_CHANGE));

  fzo_dcpm_path #(
      .STS_NUM(STS_NUM)
  ) u_path (
      .clk               (clk),
      .rst_n             (rst_n),
      .sdh_i             (sdh),
      .sys_frame_i       (tick_i.sys_frame),
      .hpm_dcpm_event_i  (hpm_dcpm_event_i),
      .hpi_all_clr_i     (hpi_all_clr_i),
      .lpi_all_clr_i     (lpi_all_clr_i),
      .line_live_i       (line_live),
      .line_ais_i        (line_ais),
      .exc_i             (path_exc),
      .deg_i             (path_deg),
      .host_rd_en_i      (host_table_rd),
      .host_idx_i        (table_idx),
      .host_clear_i      (host_path_clear),
      .host_clear_mask_i (wdata_q1[STAT_W-1:0]),
      .host_mask_i       (mask_hp_q),
      .path_host_status_o(path_status),
      .path_host_change_o(path_change),
      .path_es_ais_o     (dcpm_es_ais_o),
      .path_sf_o         (path_sf),
      .path_sd_o         (path_sd),
      .path_clear_o      (path_clear),
      .path_ais_o        (path_ais),
      .path_class_o      (path_class),
      .path_leaf_o       (path_leaf),
      .pm_inc_valid_o    (path_inc_valid),
      .pm_inc_entry_o    (path_inc_entry),
      .pm_inc_amount_o   (path_inc_amount),
      .ds_inc_valid_o    (ds_inc_valid),
      .ds_inc_entry_o    (ds_inc_entry),
      .ds_inc_amount_o   (ds_inc_amount)
  );

  // ===========================================================================
  // Low-order actions and back-reporting
  // ===========================================================================

  logic [ STS_NUM-1:0]      trib_tu3_ais;
  logic [ STS_NUM-1:0]      trib_tu3_server;
  logic [PATH_NUM-1:0][1:0] back_class;

  always_comb begin
    dcpm_lpm_tu3_ais_o              = '0;
    dcpm_lpm_tu3_ais_o[STS_NUM-1:0] = path_ais[STS_NUM-1:0] | trib_tu3_ais;
  end

  // A TU-3 pointer defect is a server defect of the VC-3 in its slot's path
  localparam logic [1:0] CLASS_SERVER = 2'd2;

  always_comb begin
    back_class = path_class;
    for (int unsigned p = 0; p < STS_NUM; p++) begin
      if (trib_tu3_server[p]) begin
        back_class[p] = CLASS_SERVER;
      end
    end
  end

  logic unused_group_ais;
  assign unused_group_ais = ^path_ais[PATH_NUM-1:STS_NUM];

  fzo_dcpm_back #(
      .STS_NUM(STS_NUM)
  ) u_back (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sdh_i                 (sdh),
      .soh_dcpm_event_i      (soh_dcpm_event_i),
      .hpm_dcpm_event_i      (hpm_dcpm_event_i),
      .path_clear_i          (path_clear),
      .path_class_i          (back_class),
      .line_ais_i            (line_ais),
      .dcpm_tx_line_rei_o    (dcpm_tx_line_rei_o),
      .dcpm_tx_line_rdi_o    (dcpm_tx_line_rdi_o),
      .tx_dcpm_line_take_i   (tx_dcpm_line_take_i),
      .tx_dcpm_line_rei_max_i(tx_dcpm_line_rei_max_i),
      .tx_dcpm_path_req_i    (tx_dcpm_path_req_i),
      .dcpm_tx_path_rsp_o    (dcpm_tx_path_rsp_o)
  );

  logic      trib_init;
  logic      path_init;
  logic      path_prot_busy;
  fzo_prot_t trib_event;

  fzo_dcpm_trib #(
      .STS_NUM(STS_NUM)
  ) u_trib (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sdh_i               (sdh),
      .swap_i              (swap_q),
      .host_take_i         (take && win_req_i.addr[17]),
      .host_trib_i         (win_req_i.addr[TRIB_W+1:2]),
      .host_rd_i           (valid_q1 && !write_q1 && (target == TGT_TPM0)),
      .trib_host_count_o   (trib_count),
      .trib_host_ds_o      (trib_ds),
      .init_busy_o         (trib_init),
      .tu3_ais_o           (trib_tu3_ais),
      .tu3_server_o        (trib_tu3_server),
      .sys_frame_i         (tick_i.sys_frame),
      .line_live_i         (line_live),
      .ber_lp_i            (ber_lp_q),
      .deg_lp_i            (deg_lp_q),
      .mask_lp_i           (mask_lp_q),
      .host_op_i           (trib_op),
      .host_op_write_i     (write_q1),
      .host_op_change_i    (target == TGT_TCHG),
      .host_op_trib_i      (addr_q1[TRIB_W-1:0]),
      .host_op_clear_mask_i(wdata_q1[STAT_W-1:0]),
      .host_op_done_o      (trib_done),
      .host_op_rdata_o     (trib_rdata),
      .path_busy_i         (path_prot_busy),
      .trib_event_o        (trib_event),
      .trib_next_valid_o   (trib_next_valid),
      .trib_next_o         (trib_next),
      .lpm_dcpm_event_i    (lpm_dcpm_event_i),
      .hpi_all_clr_i       (hpi_all_clr_i),
      .lpi_all_clr_i       (lpi_all_clr_i),
      .lpm_dcpm_ais_trib_i (lpm_dcpm_ais_trib_i),
      .dcpm_lpm_ais_o      (dcpm_lpm_ais_o),
      .tx_dcpm_trib_req_i  (tx_dcpm_trib_req_i),
      .dcpm_tx_trib_rsp_o  (dcpm_tx_trib_rsp_o)
  );

  // ===========================================================================
  // Protection events
  // ===========================================================================

  fzo_dcpm_prot #(
      .STS_NUM(STS_NUM)
  ) u_prot (
      .clk         (clk),
      .rst_n       (rst_n),
      .rs_sf_i     (rs_sf),
      .rs_sd_i     (rs_sd),
      .ms_sf_i     (ms_sf),
      .ms_sd_i     (ms_sd),
      .path_sf_i   (path_sf),
      .path_sd_i   (path_sd),
      .trib_event_i(trib_event),
      .path_busy_o (path_prot_busy),
      .dcpm_prot_o (dcpm_prot_o)
  );

  // ===========================================================================
  // One-second counts
  // ===========================================================================

  logic host_path_pm_rd;
  logic host_line_pm_rd;

  assign host_path_pm_rd = valid_q1 && !write_q1 && (target == TGT_PM0);
  assign host_line_pm_rd = valid_q1 && !write_q1 && (target == TGT_LINE0);

  fzo_dcpm_pm #(
      .STS_NUM(STS_NUM)
  ) u_pm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .swap_i              (swap_q),
      .path_inc_valid_i    (path_inc_valid),
      .path_inc_entry_i    (path_inc_entry),
      .path_inc_amount_i   (path_inc_amount),
      .ds_inc_valid_i      (ds_inc_valid),
      .ds_inc_entry_i      (ds_inc_entry),
      .ds_inc_amount_i     (ds_inc_amount),
      .line_inc_valid_i    (line_inc_valid),
      .line_inc_entry_i    (line_inc_entry),
      .line_inc_amount_i   (line_inc_amount),
      .line_ds_amount_i    (line_ds_amount),
      .host_path_rd_i      (host_path_pm_rd),
      .host_path_idx_i     (pm_idx),
      .pm_host_path_count_o(path_count),
      .pm_host_path_ds_o   (path_ds),
      .host_line_rd_i      (host_line_pm_rd),
      .host_line_idx_i     (offset == REG_MS_PM0),
      .pm_host_line_count_o(line_count),
      .pm_host_line_ds_o   (line_ds),
      .second_valid_o      (second_valid),
      .second_chan_o       (second_chan),
      .second_count_o      (second_count),
      .init_busy_o         (path_init)
  );

  assign init_busy_o = path_init || trib_init;

  // ===========================================================================
  // Degradation
  // ===========================================================================

  // SONET window detectors see every near-end count, SDH dDEG the seconds
  logic [LANE_NUM-1:0][IDX_W-1:0] path_inc_chan;
  logic [LANE_NUM-1:0][CNT_W-1:0] path_inc_bip;
  logic [PATH_NUM-1:0]            path_ber_exc;
  logic [PATH_NUM-1:0]            path_ber_deg;
  logic [PATH_NUM-1:0]            path_sdh_deg;
  logic                           ms_inc;
  logic                           ms_ber_exc;
  logic                           ms_ber_deg;
  logic                           ms_sdh_deg;
  logic [      PM_W:0]            ms_second_sum;
  logic [    PM_W-1:0]            ms_second_q;
  logic                           ms_result_q;
  logic [    PM_W-1:0]            ms_result_count_q;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane_inc
    assign path_inc_chan[l] = {path_inc_entry[l], LANE_W'(l)};
    assign path_inc_bip[l]  = path_inc_amount[l][0][CNT_W-1:0];
  end

  fzo_dcpm_ber #(
      .STS_NUM (STS_NUM),
      .CHAN_NUM(PATH_NUM),
      .PORT_NUM(LANE_NUM),
      .LINE    (1'b0)
  ) u_path_ber (
      .clk         (clk),
      .rst_n       (rst_n),
      .sys_frame_i (tick_i.sys_frame),
      .exc_x_i     (ber_hp_q[3:0]),
      .deg_x_i     (ber_hp_q[7:4]),
      .inc_valid_i (path_inc_valid),
      .inc_chan_i  (path_inc_chan),
      .inc_amount_i(path_inc_bip),
      .clear_i     (path_clear),
      .exc_o       (path_ber_exc),
      .deg_o       (path_ber_deg)
  );

  fzo_dcpm_degm #(
      .CHAN_NUM(PATH_NUM),
      .PORT_NUM(LANE_NUM),
      .PM_W    (PM_W)
  ) u_path_degm (
      .clk           (clk),
      .rst_n         (rst_n),
      .degthr_i      (deg_hp_q[PM_W-1:0]),
      .degm_i        (deg_hp_q[DEG_W-1:PM_W]),
      .second_valid_i(second_valid),
      .second_chan_i (second_chan),
      .second_count_i(second_count),
      .clear_i       (path_clear),
      .deg_o         (path_sdh_deg)
  );

  assign ms_inc = line_inc_valid && line_inc_entry;

  fzo_dcpm_ber #(
      .STS_NUM (STS_NUM),
      .CHAN_NUM(1),
      .PORT_NUM(1),
      .LINE    (1'b1)
  ) u_ms_ber (
      .clk         (clk),
      .rst_n       (rst_n),
      .sys_frame_i (tick_i.sys_frame),
      .exc_x_i     (ber_ms_q[3:0]),
      .deg_x_i     (ber_ms_q[7:4]),
      .inc_valid_i (ms_inc),
      .inc_chan_i  (1'b0),
      .inc_amount_i(line_inc_amount[0][CNT_W-1:0]),
      .clear_i     (1'b0),
      .exc_o       (ms_ber_exc),
      .deg_o       (ms_ber_deg)
  );

  // The MS channel keeps its own second count, with the swap-cycle record
  // still in the ending second as in the banks.
  assign ms_second_sum = {1'b0, ms_second_q} + {1'b0, (ms_inc ? line_inc_amount[0] : '0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_second_q       <= '0;
      ms_result_q       <= 1'b0;
      ms_result_count_q <= '0;
    end else begin
      ms_second_q       <= swap_q ? '0 : (ms_second_sum[PM_W] ? '1 : ms_second_sum[PM_W-1:0]);
      ms_result_q       <= swap_q;
      ms_result_count_q <= ms_second_sum[PM_W] ? '1 : ms_second_sum[PM_W-1:0];
    end
  end

  fzo_dcpm_degm #(
      .CHAN_NUM(1),
      .PORT_NUM(1),
      .PM_W    (PM_W)
  ) u_ms_degm (
      .clk           (clk),
      .rst_n         (rst_n),
      .degthr_i      (deg_ms_q[PM_W-1:0]),
      .degm_i        (deg_ms_q[DEG_W-1:PM_W]),
      .second_valid_i(ms_result_q),
      .second_chan_i (1'b0),
      .second_count_i(ms_result_count_q),
      .clear_i       (1'b0),
      .deg_o         (ms_sdh_deg)
  );

  // SONET rules use the window detectors and SDH rules the second counts
  assign path_exc = sdh ? '0 : path_ber_exc;
  assign path_deg = sdh ? path_sdh_deg : path_ber_deg;
  assign ms_exc   = !sdh && ms_ber_exc;
  assign ms_deg   = sdh ? ms_sdh_deg : ms_ber_deg;

  // ===========================================================================
  // Interrupt summary
  // ===========================================================================

  logic        rs_leaf_q;
  logic        ms_leaf_q;
  logic [31:0] summary_d;

  always_comb begin
    summary_d    = '0;
    summary_d[0] = rs_leaf_q;
    summary_d[1] = ms_leaf_q;
    summary_d[2] = trib_next_valid;
    for (int unsigned g = 0; g < LEAF_NUM; g++) begin
      summary_d[8+g] = |path_leaf[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_leaf_q <= 1'b0;
      ms_leaf_q <= 1'b0;
      summary_q <= '0;
      irq_o     <= 1'b0;
    end else begin
      rs_leaf_q <= |(rs_change & mask_rs_q);
      ms_leaf_q <= |(ms_change & mask_ms_q);
      summary_q <= summary_d;
      irq_o     <= |summary_q;
    end
  end

endmodule
