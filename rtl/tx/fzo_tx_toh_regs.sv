// =============================================================================
// fzo_tx_toh_regs.sv : transport overhead host registers
// =============================================================================

module fzo_tx_toh_regs (
    input logic clk,
    input logic rst_n,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,

    output logic                     cfg_scr_off_o,
    output logic                     cfg_ais_force_o,
    output logic                     cfg_rdi_force_o,
    output logic                     cfg_m0m1_o,
    output logic               [1:0] cfg_j0_mode_o,
    output fzo_pkg::fzo_byte_t       cfg_z0_o,
    output fzo_pkg::fzo_byte_t       cfg_k1_o,
    output fzo_pkg::fzo_byte_t       cfg_k2_o,
    output fzo_pkg::fzo_byte_t       cfg_s1_o,

    input logic                       sts_ais_i,
    input logic                       sts_rdi_i,
    input logic [                5:0] sts_j0_index_i,
    input logic [fzo_pkg::REIL_W-1:0] sts_rei_i,

    output logic                     host_j0_write_o,
    output logic               [5:0] host_j0_idx_o,
    output fzo_pkg::fzo_byte_t       host_j0_wdata_o,
    input  fzo_pkg::fzo_byte_t       host_j0_rdata_i
);

  import fzo_pkg::*;

  localparam logic [WIN_AW-1:0] ADDR_CFG = 18'h00000;
  localparam logic [WIN_AW-1:0] ADDR_APS = 18'h00001;
  localparam logic [WIN_AW-1:0] ADDR_S1 = 18'h00002;
  localparam logic [WIN_AW-1:0] ADDR_STATUS = 18'h00003;
  localparam logic [WIN_AW-1:0] ADDR_J0 = 18'h01000;

  typedef struct packed {
    fzo_byte_t  z0;
    logic [1:0] reserved;
    logic [1:0] j0_mode;
    logic       m0m1;
    logic       rdi_force;
    logic       ais_force;
    logic       scr_off;
  } cfg_t;

  typedef struct packed {
    fzo_byte_t k2;
    fzo_byte_t k1;
  } aps_t;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  logic              ack_q;
  logic              take;
  logic              do_write;
  logic [WIN_AW-1:0] addr;
  logic              sel_cfg;
  logic              sel_aps;
  logic              sel_s1;
  logic              sel_status;
  logic              sel_j0;
  logic              mapped;

  assign take       = win_req_i.req && !ack_q;
  assign do_write   = take && win_req_i.write;
  assign addr       = win_req_i.addr;

  assign sel_cfg    = (addr == ADDR_CFG);
  assign sel_aps    = (addr == ADDR_APS);
  assign sel_s1     = (addr == ADDR_S1);
  assign sel_status = (addr == ADDR_STATUS);
  assign sel_j0     = (addr[WIN_AW-1:6] == ADDR_J0[WIN_AW-1:6]);
  assign mapped     = sel_cfg || sel_aps || sel_s1 || sel_status || sel_j0;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  cfg_t      cfg_q;
  aps_t      aps_q;
  fzo_byte_t s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      aps_q <= '0;
      s1_q  <= '0;
    end else if (do_write) begin
      if (sel_cfg) begin
        cfg_q          <= win_req_i.wdata[$bits(cfg_t)-1:0];
        cfg_q.reserved <= '0;
      end
      if (sel_aps) begin
        aps_q <= win_req_i.wdata[$bits(aps_t)-1:0];
      end
      if (sel_s1) begin
        s1_q <= win_req_i.wdata[BYTE_W-1:0];
      end
    end
  end

  assign cfg_scr_off_o   = cfg_q.scr_off;
  assign cfg_ais_force_o = cfg_q.ais_force;
  assign cfg_rdi_force_o = cfg_q.rdi_force;
  assign cfg_m0m1_o      = cfg_q.m0m1;
  assign cfg_j0_mode_o   = cfg_q.j0_mode;
  assign cfg_z0_o        = cfg_q.z0;
  assign cfg_k1_o        = aps_q.k1;
  assign cfg_k2_o        = aps_q.k2;
  assign cfg_s1_o        = s1_q;

  assign host_j0_write_o = do_write && sel_j0;
  assign host_j0_idx_o   = addr[5:0];
  assign host_j0_wdata_o = win_req_i.wdata[BYTE_W-1:0];

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  fzo_data_t rdata;
  fzo_data_t status_word;
  fzo_data_t rdata_q;
  logic      err_q;

  always_comb begin
    status_word             = '0;
    status_word[0]          = sts_ais_i;
    status_word[1]          = sts_rdi_i;
    status_word[7:2]        = sts_j0_index_i;
    status_word[16+:REIL_W] = sts_rei_i;
  end

  always_comb begin
    rdata = '0;
    if (sel_cfg) begin
      rdata = DATA_W'(cfg_q);
    end else if (sel_aps) begin
      rdata = DATA_W'(aps_q);
    end else if (sel_s1) begin
      rdata = DATA_W'(s1_q);
    end else if (sel_status) begin
      rdata = status_word;
    end else if (sel_j0) begin
      rdata = DATA_W'(host_j0_rdata_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= take;
      err_q   <= take && !mapped;
      rdata_q <= (take && !win_req_i.write) ? rdata : '0;
    end
  end

  assign win_rsp_o = '{ack: ack_q, err: err_q, rdata: rdata_q};

  // Byte strobes are ignored, every write is a whole word
  logic unused_fields;

  assign unused_fields = ^{win_req_i.wstrb};

endmodule
