// =============================================================================
// fzo_dcpm_trib.sv : tributary tables, actions and back-reporting
// =============================================================================

module fzo_dcpm_trib
  import fzo_pkg::*;
  import fzo_dcpm_pkg::*;
#(
    parameter  int unsigned STS_NUM    = 192,
    localparam int unsigned TRIB_NUM   = STS_NUM * TRIB_PER_STS,
    localparam int unsigned SLOT_NUM   = STS_NUM / LANE_NUM,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOT_NUM),
    localparam int unsigned PM_W       = 16,
    localparam int unsigned STAT_W     = 18
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,
    input logic swap_i,
    input logic sys_frame_i,
    input logic line_live_i,

    // host registers of the layer
    input logic [       7:0] ber_lp_i,
    input logic [      19:0] deg_lp_i,
    input logic [STAT_W-1:0] mask_lp_i,

    input fzo_event_t [LANE_NUM-1:0] lpm_dcpm_event_i,
    input fzo_clr_t                  hpi_all_clr_i,
    input fzo_clr_t                  lpi_all_clr_i,

    // AIS lookups of the low-order path monitor
    input  fzo_trib_t [LANE_NUM-1:0] lpm_dcpm_ais_trib_i,
    output logic      [LANE_NUM-1:0] dcpm_lpm_ais_o,

    // back-reporting lookups of the transmit generators
    input  fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_trib_req_i,
    output fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_trib_rsp_o,

    // host count reads: tributary with the request, read one cycle later,
    // data in the cycle after the read
    input  logic                      host_take_i,
    input  fzo_trib_t                 host_trib_i,
    input  logic                      host_rd_i,
    output logic      [3:0][PM_W-1:0] trib_host_count_o,
    output logic      [1:0]           trib_host_ds_o,

    // host status and change access, answered when the lane is free
    input  logic                   host_op_i,
    input  logic                   host_op_write_i,
    input  logic                   host_op_change_i,
    input  fzo_trib_t              host_op_trib_i,
    input  logic      [STAT_W-1:0] host_op_clear_mask_i,
    output logic                   host_op_done_o,
    output logic      [      31:0] host_op_rdata_o,

    // protection events, sent in cycles the path scan leaves free
    input  logic      path_busy_i,
    output fzo_prot_t trib_event_o,

    // interrupt search
    output logic      trib_next_valid_o,
    output fzo_trib_t trib_next_o,

    // TU-3 pointer actions of the member slots
    output logic [STS_NUM-1:0] tu3_ais_o,
    output logic [STS_NUM-1:0] tu3_server_o,

    output logic init_busy_o
);

  localparam int unsigned MEMBER_W = 5;
  localparam int unsigned ENTRY_NUM = SLOT_NUM * TRIB_PER_STS;
  localparam int unsigned ENTRY_W = $clog2(ENTRY_NUM);
  localparam int unsigned GROUP_NUM = STS_NUM / 3;
  localparam int unsigned KEEP_W = DEF_LP_INIT + 1;

  // Tributary number divided by 112 (four slots of 28) as a multiply by the
  // rounded-up reciprocal 2^18 / 112. The result is exact for every number
  // below 5,376, and larger numbers are rejected by the range check.
  localparam int unsigned RECIP = 2341;
  localparam int unsigned RECIP_SHIFT = 18;
  localparam int unsigned PRODUCT_W = TRIB_W + 12;

  localparam logic [1:0] CLASS_NONE = 2'd0;
  localparam logic [1:0] CLASS_PAYLOAD = 2'd1;
  localparam logic [1:0] CLASS_SERVER = 2'd2;
  localparam logic [1:0] CLASS_CONN = 2'd3;

  typedef struct packed {
    logic                  ok;
    logic [SLOT_IDX_W-1:0] slot_idx;
    logic [MEMBER_W-1:0]   member;
  } locate_t;

  typedef struct packed {
    logic       ais;
    logic [1:0] class_code;
  } act_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Lane entry of a tributary: slot_idx is slot div 4, member is chan mod 28
  function automatic locate_t locate(fzo_trib_t chan, int unsigned lane);
    locate_t                 result;
    logic    [PRODUCT_W-1:0] product;
    logic    [          6:0] quad;
    logic    [          6:0] rest;
    product = PRODUCT_W'(chan) * PRODUCT_W'(RECIP);
    quad = 7'(product >> RECIP_SHIFT);
    rest = 7'(chan) - 7'(quad * 7'd112);
    result.ok = (32'(chan) < TRIB_NUM) && (32'(rest) >= 28 * lane) && (32'(rest) < 28 * lane + 28);
    result.slot_idx = SLOT_IDX_W'(quad);
    result.member = MEMBER_W'(rest - 7'(28 * lane));
    return result;
  endfunction

  // Lane and lane entry of any tributary number below TRIB_NUM
  function automatic logic [LANE_W+ENTRY_W-1:0] locate_host(fzo_trib_t chan);
    logic [PRODUCT_W-1:0] product;
    logic [          6:0] quad;
    logic [          6:0] rest;
    logic [   LANE_W-1:0] lane;
    product = PRODUCT_W'(chan) * PRODUCT_W'(RECIP);
    quad    = 7'(product >> RECIP_SHIFT);
    rest    = 7'(chan) - 7'(quad * 7'd112);
    if (rest >= 7'd84) lane = 2'd3;
    else if (rest >= 7'd56) lane = 2'd2;
    else if (rest >= 7'd28) lane = 2'd1;
    else lane = 2'd0;
    return {lane, ENTRY_W'(quad) * ENTRY_W'(TRIB_PER_STS) + ENTRY_W'(rest - 7'(lane) * 7'd28)};
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_of(logic [SLOT_IDX_W-1:0] slot_idx,
                                                  logic [MEMBER_W-1:0] member);
    return ENTRY_W'(slot_idx) * ENTRY_W'(TRIB_PER_STS) + ENTRY_W'(member);
  endfunction

  function automatic logic near_defect(logic [KEEP_W-1:0] defect, logic nim, logic sdh);
    logic sdh_only;
    sdh_only = defect[DEF_LP_UNEQ] | defect[DEF_LP_TIM] | (nim & defect[DEF_LP_VCAIS]);
    return defect[DEF_LP_AIS] | defect[DEF_LP_LOP] | defect[DEF_LP_SRV] | (sdh & sdh_only);
  endfunction

  function automatic logic ais_enable(fzo_ais_mode_e mode, logic default_on);
    case (mode)
      AIS_MODE_NEVER:  return 1'b0;
      AIS_MODE_ALWAYS: return 1'b1;
      default:         return default_on;
    endcase
  endfunction

  // The ERDI enable plays no part in the action
  // verilator lint_off UNUSEDSIGNAL
  function automatic act_t action(logic [KEEP_W-1:0] defect, fzo_prov_t prov, logic sdh);
    // verilator lint_on UNUSEDSIGNAL
    act_t result;
    logic server;
    logic terminated;
    server = defect[DEF_LP_AIS] | defect[DEF_LP_LOP] | defect[DEF_LP_SRV] | defect[DEF_LP_INIT];
    terminated = (defect[DEF_LP_TIM] & ais_enable(prov.tim_ais, sdh)) |
        (defect[DEF_LP_UNEQ] & ais_enable(prov.uneq_ais, sdh)) |
        (defect[DEF_LP_PLM] & ais_enable(prov.plm_ais, 1'b1));
    result.ais = server | (!prov.nim & terminated);
    if (prov.nim) begin
      result.class_code = CLASS_NONE;
    end else if (server) begin
      result.class_code = CLASS_SERVER;
    end else if (defect[DEF_LP_UNEQ] || defect[DEF_LP_TIM]) begin
      result.class_code = CLASS_CONN;
    end else if (defect[DEF_LP_PLM]) begin
      result.class_code = CLASS_PAYLOAD;
    end else begin
      result.class_code = CLASS_NONE;
    end
    return result;
  endfunction

  // ===========================================================================
  // Channel clears
  // ===========================================================================

  fzo_clr_t hpi_clr_q1;
  fzo_clr_t lpi_clr_q1;
  logic     sts3_hit;
  logic     tug3_hit;
  logic     vtg_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hpi_clr_q1 <= '0;
      lpi_clr_q1 <= '0;
    end else begin
      hpi_clr_q1 <= hpi_all_clr_i;
      lpi_clr_q1 <= lpi_all_clr_i;
    end
  end

  assign sts3_hit = hpi_clr_q1.valid && (hpi_clr_q1.kind == CLR_STS3) &&
      (32'(hpi_clr_q1.slot) < GROUP_NUM);
  assign tug3_hit = lpi_clr_q1.valid && (lpi_clr_q1.kind == CLR_TUG3) &&
      (32'(lpi_clr_q1.slot) < STS_NUM);
  assign vtg_hit = lpi_clr_q1.valid && (lpi_clr_q1.kind == CLR_VTG) &&
      (32'(lpi_clr_q1.slot) < STS_NUM) && (lpi_clr_q1.group < 3'd7);

  logic unused_hpi_group;
  assign unused_hpi_group = ^hpi_clr_q1.group;

  // ===========================================================================
  // Second and block numbers
  // ===========================================================================

  // One block timer per tributary size and detector
  ber_rule_t [SIZE_NUM-1:0][1:0]                  ber_rule_q;
  logic      [SIZE_NUM-1:0][1:0][BER_BLOCK_W-1:0] frames_q;
  logic      [SIZE_NUM-1:0][1:0]                  block_end;
  logic      [SIZE_NUM-1:0][1:0]                  block_tag_q;
  logic                                           sec_tag_q;
  logic      [   RUN_W-1:0]                       degm;

  assign degm = degm_clamp(deg_lp_i[19:16]);

  for (genvar z = 0; z < SIZE_NUM; z++) begin : g_size
    for (genvar d = 0; d < 2; d++) begin : g_timer
      assign block_end[z][d] = sys_frame_i && (frames_q[z][d] + 1'b1 >= ber_rule_q[z][d].block);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ber_rule_q[z][d] <= '0;
        end else begin
          ber_rule_q[z][d] <= ber_rule_v5(2'(z), ber_lp_i[4*d+:4]);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frames_q[z][d]    <= '0;
          block_tag_q[z][d] <= 1'b0;
        end else if (sys_frame_i) begin
          frames_q[z][d]    <= block_end[z][d] ? '0 : frames_q[z][d] + 1'b1;
          block_tag_q[z][d] <= block_tag_q[z][d] ^ block_end[z][d];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_tag_q <= 1'b0;
    end else if (swap_i) begin
      sec_tag_q <= !sec_tag_q;
    end
  end

  // ===========================================================================
  // Sweep slots and protection grant
  // ===========================================================================

  // Lane l sweeps two cycles before its grant, so a sweep visit can always
  // send the event it finds.
  logic [LANE_W-1:0] token_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
    end else begin
      token_q <= token_q + LANE_W'(1);
    end
  end

  // ===========================================================================
  // Host status and change access
  // ===========================================================================

  logic                           host_pending_q;
  logic                           host_write_q;
  logic                           host_change_q;
  logic      [  LANE_W-1:0]       host_op_lane_q;
  logic      [ ENTRY_W-1:0]       host_op_entry_q;
  fzo_trib_t                      host_op_trib_q;
  logic      [  STAT_W-1:0]       host_clear_mask_q;
  logic      [LANE_NUM-1:0]       lane_issue;
  logic      [LANE_NUM-1:0]       lane_done;
  logic      [LANE_NUM-1:0][31:0] lane_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
    end else if (host_op_i || (|lane_issue)) begin
      host_pending_q <= host_op_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_write_q      <= 1'b0;
      host_change_q     <= 1'b0;
      host_op_lane_q    <= '0;
      host_op_entry_q   <= '0;
      host_op_trib_q    <= '0;
      host_clear_mask_q <= '0;
    end else if (host_op_i) begin
      host_write_q                      <= host_op_write_i;
      host_change_q                     <= host_op_change_i;
      {host_op_lane_q, host_op_entry_q} <= locate_host(host_op_trib_i);
      host_op_trib_q                    <= host_op_trib_i;
      host_clear_mask_q                 <= host_op_clear_mask_i;
    end
  end

  assign host_op_done_o  = |lane_done;
  assign host_op_rdata_o = lane_rdata[host_op_lane_q];

  // ===========================================================================
  // Lane tables
  // ===========================================================================

  logic      [LANE_NUM-1:0]                           inc_valid;
  logic      [LANE_NUM-1:0][   ENTRY_W-1:0]           inc_entry;
  logic      [LANE_NUM-1:0][           3:0][PM_W-1:0] inc_count;
  logic      [LANE_NUM-1:0]                           ds_valid;
  logic      [LANE_NUM-1:0][           1:0][     0:0] ds_amount;
  logic      [LANE_NUM-1:0][   ENTRY_W-1:0]           host_entry;
  logic      [LANE_NUM-1:0][           3:0][PM_W-1:0] lane_count;
  logic      [LANE_NUM-1:0][           1:0][     0:0] lane_ds;
  logic      [  LANE_W-1:0]                           host_lane_q1;
  logic      [ ENTRY_W-1:0]                           host_entry_q1;
  logic      [  LANE_W-1:0]                           host_lane_q2;
  logic      [LANE_NUM-1:0][ ENTRY_NUM-1:0]           lane_leaf;
  logic      [LANE_NUM-1:0]                           lane_init;
  logic      [LANE_NUM-1:0]                           tu3_valid;
  logic      [LANE_NUM-1:0][SLOT_IDX_W-1:0]           tu3_slot_idx;
  act_t      [LANE_NUM-1:0]                           tu3_act;
  fzo_prot_t [LANE_NUM-1:0]                           lane_event;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    // verilator lint_off UNUSEDSIGNAL
    fzo_event_t                                       event_in;
    // verilator lint_on UNUSEDSIGNAL

    locate_t                                          rec_where;
    logic                                             rec_valid_q1;
    locate_t                                          rec_where_q1;
    act_t                                             rec_act_q1;
    logic                                             rec_rei_q1;
    fzo_trib_t                                        rec_trib_q1;
    logic           [     KEEP_W-1:0]                 rec_defect_q1;
    fzo_prov_t                                        rec_prov_q1;
    logic           [BER_COUNT_W-1:0]                 rec_bip_q1;
    fzo_trib_type_e                                   rec_type_q1;
    locate_t                                          ais_where_q1;
    locate_t                                          req_where;
    logic                                             req_valid_q1;
    logic                                             req_take_q1;
    locate_t                                          req_where_q1;
    logic           [   SLOT_NUM-1:0]                 slot_clear;
    logic           [   SLOT_NUM-1:0][VT_GRP_NUM-1:0] group_clear;

    // The range check is folded into the valid bits
    logic                                             unused_where_ok;
    assign unused_where_ok = rec_where_q1.ok ^ req_where_q1.ok;

    assign event_in        = lpm_dcpm_event_i[l];
    assign rec_where       = locate(event_in.chan, l);
    assign req_where       = locate(tx_dcpm_trib_req_i[l].chan, l);

    // record intake
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_valid_q1  <= 1'b0;
        rec_where_q1  <= '0;
        rec_act_q1    <= '0;
        rec_rei_q1    <= 1'b0;
        rec_trib_q1   <= '0;
        rec_defect_q1 <= '0;
        rec_prov_q1   <= '0;
        rec_bip_q1    <= '0;
        rec_type_q1   <= TRIB_VT15;
      end else begin
        rec_valid_q1 <= event_in.valid && (event_in.layer == LAYER_LP) && rec_where.ok;
        rec_where_q1 <= rec_where;
        rec_act_q1 <= action(event_in.defect[KEEP_W-1:0], event_in.prov, sdh_i);
        rec_rei_q1 <= !event_in.prov.nim && event_in.bip_valid && (event_in.bip_err != '0);
        rec_trib_q1 <= event_in.chan;
        rec_type_q1 <= event_in.lo_type;
        rec_defect_q1 <= event_in.defect[KEEP_W-1:0];
        rec_prov_q1 <= event_in.prov;
        rec_bip_q1   <= !event_in.bip_valid ? '0 :
            ((event_in.bip_err > CNT_W'({BER_COUNT_W{1'b1}})) ? '1 : event_in.bip_err[BER_COUNT_W-1:0]);
      end
    end

    // count intake
    logic [3:0][PM_W-1:0] count_q1;
    logic [1:0]           ds_q1;
    logic                 block;

    // The one-second counts take errored blocks in SDH and with ERDI, while
    // the window detectors always take the BIP-2 violations.
    assign block = sdh_i || event_in.prov.erdi_en;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q1 <= '0;
        ds_q1    <= '0;
      end else begin
        count_q1[0] <= !event_in.bip_valid ? '0 :
            (block ? PM_W'(event_in.bip_err != '0) : PM_W'(event_in.bip_err));
        count_q1[1] <= !event_in.rei_valid ? '0 :
            (block ? PM_W'(event_in.rei != '0) : PM_W'(event_in.rei));
        count_q1[2] <= PM_W'(event_in.pj_inc);
        count_q1[3] <= PM_W'(event_in.pj_dec);
        ds_q1[0] <= near_defect(event_in.defect[KEEP_W-1:0], event_in.prov.nim, sdh_i);
        ds_q1[1] <= event_in.defect[DEF_LP_RDI] | event_in.defect[DEF_LP_RDIS] |
            event_in.defect[DEF_LP_RDIC];
      end
    end

    assign tu3_valid[l] = rec_valid_q1 && (rec_type_q1 == TRIB_TU3) && (rec_where_q1.member == '0);
    assign tu3_slot_idx[l] = rec_where_q1.slot_idx;
    assign tu3_act[l] = rec_act_q1;

    assign inc_valid[l] = rec_valid_q1;
    assign inc_entry[l] = entry_of(rec_where_q1.slot_idx, rec_where_q1.member);
    assign inc_count[l] = count_q1;
    assign ds_valid[l] = rec_valid_q1 && (ds_q1 != '0);
    assign ds_amount[l] = ds_q1;
    assign host_entry[l] = host_entry_q1;

    // lookup intake
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ais_where_q1 <= '0;
        req_valid_q1 <= 1'b0;
        req_take_q1  <= 1'b0;
        req_where_q1 <= '0;
      end else begin
        ais_where_q1 <= locate(lpm_dcpm_ais_trib_i[l], l);
        req_valid_q1 <= tx_dcpm_trib_req_i[l].valid && req_where.ok;
        req_take_q1  <= tx_dcpm_trib_req_i[l].take;
        req_where_q1 <= req_where;
      end
    end

    // clears of this lane's slots
    always_comb begin
      for (int unsigned q = 0; q < SLOT_NUM; q++) begin
        slot_clear[q] = tug3_hit && (32'(lpi_clr_q1.slot) == 4 * q + l);
        for (int unsigned m = 0; m < 3; m++) begin
          if (sts3_hit && (32'(hpi_clr_q1.slot) + m * GROUP_NUM == 4 * q + l)) begin
            slot_clear[q] = 1'b1;
          end
        end
        for (int unsigned k = 0; k < VT_GRP_NUM; k++) begin
          group_clear[q][k] = vtg_hit && (32'(lpi_clr_q1.slot) == 4 * q + l) &&
              (32'(lpi_clr_q1.group) == k);
        end
      end
    end

    // defect table
    fzo_dcpm_trib_lane #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .sdh_i            (sdh_i),
        .line_live_i      (line_live_i),
        .sec_tag_i        (sec_tag_q),
        .block_tag_i      (block_tag_q),
        .ber_rule_i       (ber_rule_q),
        .degthr_i         (deg_lp_i[PM_W-1:0]),
        .degm_i           (degm),
        .mask_i           (mask_lp_i),
        .rec_valid_i      (rec_valid_q1),
        .rec_slot_i       (rec_where_q1.slot_idx),
        .rec_member_i     (rec_where_q1.member),
        .rec_trib_i       (rec_trib_q1),
        .rec_defect_i     (rec_defect_q1),
        .rec_prov_i       (rec_prov_q1),
        .rec_ne_i         (count_q1[0]),
        .rec_bip_i        (rec_bip_q1),
        .rec_ais_i        (rec_act_q1.ais),
        .rec_class_i      (rec_act_q1.class_code),
        .rec_rei_i        (rec_rei_q1),
        .rec_type_i       (rec_type_q1),
        .slot_clear_i     (slot_clear),
        .group_clear_i    (group_clear),
        .host_req_i       (host_pending_q && (host_op_lane_q == LANE_W'(l))),
        .host_write_i     (host_write_q),
        .host_change_i    (host_change_q),
        .host_entry_i     (host_op_entry_q),
        .host_trib_i      (host_op_trib_q),
        .host_clear_mask_i(host_clear_mask_q),
        .host_issue_o     (lane_issue[l]),
        .host_done_o      (lane_done[l]),
        .host_rdata_o     (lane_rdata[l]),
        .sweep_slot_i     (token_q + LANE_W'(2) == LANE_W'(l)),
        .grant_i          ((token_q == LANE_W'(l)) && !path_busy_i),
        .event_o          (lane_event[l]),
        .ais_valid_i      (ais_where_q1.ok),
        .ais_entry_i      (entry_of(ais_where_q1.slot_idx, ais_where_q1.member)),
        .ais_o            (dcpm_lpm_ais_o[l]),
        .req_valid_i      (req_valid_q1),
        .req_take_i       (req_take_q1),
        .req_entry_i      (entry_of(req_where_q1.slot_idx, req_where_q1.member)),
        .rsp_o            (dcpm_tx_trib_rsp_o[l]),
        .leaf_o           (lane_leaf[l]),
        .init_busy_o      (lane_init[l])
    );
  end

  // ===========================================================================
  // One-second counts
  // ===========================================================================

  logic count_init;
  logic ds_init;

  fzo_cnt_table #(
      .LANE_NUM(LANE_NUM),
      .DEPTH   (ENTRY_NUM),
      .CNT_NUM (4),
      .CNT_W   (PM_W)
  ) u_count_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap_i      (swap_i),
      .inc_valid_i (inc_valid),
      .inc_entry_i (inc_entry),
      .inc_amount_i(inc_count),
      .rd_en_i     ({LANE_NUM{host_rd_i}}),
      .rd_entry_i  (host_entry),
      .rd_data_o   (lane_count),
      .init_busy_o (count_init)
  );

  fzo_cnt_table #(
      .LANE_NUM(LANE_NUM),
      .DEPTH   (ENTRY_NUM),
      .CNT_NUM (2),
      .CNT_W   (1)
  ) u_ds_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap_i      (swap_i),
      .inc_valid_i (ds_valid),
      .inc_entry_i (inc_entry),
      .inc_amount_i(ds_amount),
      .rd_en_i     ({LANE_NUM{host_rd_i}}),
      .rd_entry_i  (host_entry),
      .rd_data_o   (lane_ds),
      .init_busy_o (ds_init)
  );

  assign init_busy_o = count_init || ds_init || (|lane_init);

  // ===========================================================================
  // TU-3 pointer actions
  // ===========================================================================

  // The record of a TU-3 carries its pointer defects on the first tributary
  // of its member slot. Its AIS action replaces the TU-3 and its server
  // class is sent back as RDI of the VC-3 in that slot's own path.
  logic [STS_NUM-1:0] tu3_ais_q;
  logic [STS_NUM-1:0] tu3_server_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tu3_ais_q    <= '0;
      tu3_server_q <= '0;
    end else begin
      for (int unsigned l = 0; l < LANE_NUM; l++) begin
        if (tu3_valid[l]) begin
          tu3_ais_q[32'(tu3_slot_idx[l])*LANE_NUM+l]    <= tu3_act[l].ais;
          tu3_server_q[32'(tu3_slot_idx[l])*LANE_NUM+l] <= tu3_act[l].class_code == CLASS_SERVER;
        end
      end

      // a clear wins over a record of the same cycle
      if (tug3_hit) begin
        tu3_ais_q[32'(lpi_clr_q1.slot)]    <= 1'b0;
        tu3_server_q[32'(lpi_clr_q1.slot)] <= 1'b0;
      end
      if (sts3_hit) begin
        for (int unsigned m = 0; m < 3; m++) begin
          tu3_ais_q[32'(hpi_clr_q1.slot)+m*GROUP_NUM]    <= 1'b0;
          tu3_server_q[32'(hpi_clr_q1.slot)+m*GROUP_NUM] <= 1'b0;
        end
      end
    end
  end

  // One more stage, so a TU-3 record acts in the same cycle as a path record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tu3_ais_o    <= '0;
      tu3_server_o <= '0;
    end else begin
      tu3_ais_o    <= tu3_ais_q;
      tu3_server_o <= tu3_server_q;
    end
  end

  // ===========================================================================
  // Protection events and interrupt search
  // ===========================================================================

  // At most one lane holds the grant in a cycle
  always_comb begin
    trib_event_o = '0;
    for (int unsigned l = 0; l < LANE_NUM; l++) begin
      if (lane_event[l].valid) begin
        trib_event_o = lane_event[l];
      end
    end
  end

  // Leaf bits in tributary order
  logic [TRIB_NUM-1:0] leaf;

  for (genvar t = 0; t < TRIB_NUM; t++) begin : g_leaf
    localparam int unsigned SLOT = t / TRIB_PER_STS;
    assign leaf[t] = lane_leaf[SLOT%LANE_NUM][(SLOT/LANE_NUM)*TRIB_PER_STS+t%TRIB_PER_STS];
  end

  fzo_dcpm_trib_find #(
      .TRIB_NUM(TRIB_NUM)
  ) u_find (
      .clk         (clk),
      .rst_n       (rst_n),
      .leaf_i      (leaf),
      .next_valid_o(trib_next_valid_o),
      .next_trib_o (trib_next_o)
  );

  // host read address, located at the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_lane_q1  <= '0;
      host_entry_q1 <= '0;
    end else if (host_take_i) begin
      {host_lane_q1, host_entry_q1} <= locate_host(host_trib_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_lane_q2 <= '0;
    end else if (host_rd_i) begin
      host_lane_q2 <= host_lane_q1;
    end
  end

  assign trib_host_count_o = lane_count[host_lane_q2];
  assign trib_host_ds_o    = lane_ds[host_lane_q2];

endmodule
