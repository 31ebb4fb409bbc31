// =============================================================================
// fzo_dcpm_win.sv : correlator host window and registers
// =============================================================================

module fzo_dcpm_win
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM    = 192,
    localparam int unsigned PATH_NUM   = STS_NUM * 4 / 3,
    localparam int unsigned TRIB_NUM   = STS_NUM * TRIB_PER_STS,
    localparam int unsigned LEAF_NUM   = (PATH_NUM + 31) / 32,
    localparam int unsigned LEAF_IDX_W = (LEAF_NUM > 1) ? $clog2(LEAF_NUM) : 1,
    localparam int unsigned IDX_W      = $clog2(PATH_NUM),
    localparam int unsigned STAT_W     = 18,
    localparam int unsigned PM_W       = 16,
    localparam int unsigned BER_W      = 8,
    localparam int unsigned DEG_W      = 20
) (
    input logic clk,
    input logic rst_n,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,

    // registers
    output logic [STAT_W-1:0] mask_rs_o,
    output logic [STAT_W-1:0] mask_ms_o,
    output logic [STAT_W-1:0] mask_hp_o,
    output logic [STAT_W-1:0] mask_lp_o,
    output logic [ BER_W-1:0] ber_ms_o,
    output logic [ BER_W-1:0] ber_hp_o,
    output logic [ BER_W-1:0] ber_lp_o,
    output logic [ DEG_W-1:0] deg_ms_o,
    output logic [ DEG_W-1:0] deg_hp_o,
    output logic [ DEG_W-1:0] deg_lp_o,

    // status and interrupt words
    input logic      [        31:0]       summary_i,
    input logic      [  STAT_W-1:0]       rs_status_i,
    input logic      [  STAT_W-1:0]       ms_status_i,
    input logic      [  STAT_W-1:0]       rs_change_i,
    input logic      [  STAT_W-1:0]       ms_change_i,
    input logic                           line_ais_i,
    input logic      [LEAF_NUM-1:0][31:0] path_leaf_i,
    input logic                           trib_next_valid_i,
    input fzo_trib_t                      trib_next_i,

    // change clears, in the cycle after the take
    output logic              host_rs_clear_o,
    output logic              host_ms_clear_o,
    output logic              host_path_clear_o,
    output logic [STAT_W-1:0] host_clear_mask_o,

    // path status and change words, data one cycle after the read
    output logic              host_table_rd_o,
    output logic [ IDX_W-1:0] host_table_idx_o,
    input  logic [      31:0] path_status_i,
    input  logic [STAT_W-1:0] path_change_i,

    // count reads, data one cycle after the read
    output logic                            host_path_pm_rd_o,
    output logic      [IDX_W-1:0]           host_pm_idx_o,
    input  logic      [      3:0][PM_W-1:0] path_count_i,
    input  logic      [      1:0]           path_ds_i,
    output logic                            host_line_pm_rd_o,
    output logic                            host_line_idx_o,
    input  logic      [      1:0][PM_W-1:0] line_count_i,
    input  logic      [      2:0]           line_ds_i,
    output logic                            host_trib_take_o,
    output fzo_trib_t                       host_trib_o,
    output logic                            host_trib_pm_rd_o,
    input  logic      [      3:0][PM_W-1:0] trib_count_i,
    input  logic      [      1:0]           trib_ds_i,

    // tributary status and change access, answered when the lane is free
    output logic      host_trib_op_o,
    output logic      host_trib_write_o,
    output logic      host_trib_change_o,
    output fzo_trib_t host_trib_op_trib_o,
    input  logic      trib_done_i,
    input  fzo_data_t trib_rdata_i
);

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

  logic                   unused_wdata;
  logic      [       7:0] region;
  logic      [       9:0] offset;
  logic      [ IDX_W-1:0] table_idx;
  logic      [ IDX_W-1:0] pm_idx;
  logic                   table_hit;
  logic                   pm_hit;
  target_e                target;
  fzo_data_t              direct;

  logic      [STAT_W-1:0] mask_rs_q;
  logic      [STAT_W-1:0] mask_ms_q;
  logic      [STAT_W-1:0] mask_hp_q;
  logic      [STAT_W-1:0] mask_lp_q;
  logic      [ BER_W-1:0] ber_lp_q;
  logic      [ DEG_W-1:0] deg_lp_q;
  logic      [ BER_W-1:0] ber_ms_q;
  logic      [ BER_W-1:0] ber_hp_q;
  logic      [ DEG_W-1:0] deg_ms_q;
  logic      [ DEG_W-1:0] deg_hp_q;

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
          direct = summary_i;
        end else if (offset == REG_MASK_RS) begin
          direct = 32'(mask_rs_q);
        end else if (offset == REG_MASK_MS) begin
          direct = 32'(mask_ms_q);
        end else if (offset == REG_MASK_HP) begin
          direct = 32'(mask_hp_q);
        end else if (offset == REG_RS_STATUS) begin
          direct = 32'(rs_status_i);
        end else if (offset == REG_MS_STATUS) begin
          direct = 32'(ms_status_i) | (32'(line_ais_i) << STAT_W);
        end else if (offset == REG_RS_CHANGE) begin
          direct = 32'(rs_change_i);
        end else if (offset == REG_MS_CHANGE) begin
          direct = 32'(ms_change_i);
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
          direct = {trib_next_valid_i, 18'd0, trib_next_i};
        end else if ((offset >= REG_LEAF) && (32'(offset - REG_LEAF) < LEAF_NUM)) begin
          direct = path_leaf_i[offset[LEAF_IDX_W-1:0]];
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

  logic                      valid_q2;
  logic                      write_q2;
  target_e                   target_q2;
  fzo_data_t                 direct_q2;
  logic      [3:2][PM_W-1:0] path_copy_q;
  logic      [1:0]           path_ds_copy_q;
  logic      [2:0]           line_ds_copy_q;
  logic      [3:2][PM_W-1:0] trib_copy_q;
  logic      [1:0]           trib_ds_copy_q;
  fzo_data_t                 rdata;
  logic                      trib_op;
  logic                      trib_op_q2;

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
      TGT_STATUS: rdata = path_status_i;
      TGT_CHANGE: rdata = 32'(path_change_i);
      TGT_PM0:    rdata = {path_count_i[1], path_count_i[0]};
      TGT_PM1:    rdata = {path_copy_q[3], path_copy_q[2]};
      TGT_PM2:    rdata = 32'(path_ds_copy_q);
      TGT_LINE0:  rdata = {line_count_i[1], line_count_i[0]};
      TGT_LINE1:  rdata = 32'(line_ds_copy_q);
      TGT_TPM0:   rdata = {trib_count_i[1], trib_count_i[0]};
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
        path_copy_q    <= path_count_i[3:2];
        path_ds_copy_q <= path_ds_i;
      end
      if (target_q2 == TGT_LINE0) begin
        line_ds_copy_q <= line_ds_i;
      end
      if (target_q2 == TGT_TPM0) begin
        trib_copy_q    <= trib_count_i[3:2];
        trib_ds_copy_q <= trib_ds_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rsp_o <= '0;
    end else begin
      win_rsp_o.ack <= (valid_q2 && !trib_op_q2) || trib_done_i;
      win_rsp_o.err <= valid_q2 && !trib_op_q2 && (target_q2 == TGT_ERROR);
      if (trib_done_i) begin
        win_rsp_o.rdata <= write_q1 ? '0 : trib_rdata_i;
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
  // Outputs
  // ===========================================================================

  assign mask_rs_o = mask_rs_q;
  assign mask_ms_o = mask_ms_q;
  assign mask_hp_o = mask_hp_q;
  assign mask_lp_o = mask_lp_q;
  assign ber_ms_o = ber_ms_q;
  assign ber_hp_o = ber_hp_q;
  assign ber_lp_o = ber_lp_q;
  assign deg_ms_o = deg_ms_q;
  assign deg_hp_o = deg_hp_q;
  assign deg_lp_o = deg_lp_q;

  assign host_rs_clear_o = host_rs_clear;
  assign host_ms_clear_o = host_ms_clear;
  assign host_path_clear_o = host_path_clear;
  assign host_clear_mask_o = wdata_q1[STAT_W-1:0];

  assign host_table_rd_o   = valid_q1 && !write_q1 && ((target == TGT_STATUS) || (target == TGT_CHANGE));
  assign host_table_idx_o = table_idx;
  assign host_path_pm_rd_o = valid_q1 && !write_q1 && (target == TGT_PM0);
  assign host_pm_idx_o = pm_idx;
  assign host_line_pm_rd_o = valid_q1 && !write_q1 && (target == TGT_LINE0);
  assign host_line_idx_o = offset == REG_MS_PM0;

  assign host_trib_take_o = take && win_req_i.addr[17];
  assign host_trib_o = win_req_i.addr[TRIB_W+1:2];
  assign host_trib_pm_rd_o = valid_q1 && !write_q1 && (target == TGT_TPM0);

  assign host_trib_op_o = trib_op;
  assign host_trib_write_o = write_q1;
  assign host_trib_change_o = target == TGT_TCHG;
  assign host_trib_op_trib_o = addr_q1[TRIB_W-1:0];

  // Byte strobes have no use here
  logic unused_wstrb;
  assign unused_wstrb = ^win_req_i.wstrb;

endmodule
