// =============================================================================
// fzo_dcpm_path.sv : path defect table, actions and changes
// =============================================================================

module fzo_dcpm_path
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM  = 192,
    localparam int unsigned PATH_NUM = STS_NUM * 4 / 3,
    localparam int unsigned LEAF_NUM = (PATH_NUM + 31) / 32,
    localparam int unsigned ENTRY_W  = $clog2(PATH_NUM / LANE_NUM),
    localparam int unsigned IDX_W    = $clog2(PATH_NUM),
    localparam int unsigned STAT_W   = 18,
    localparam int unsigned PM_W     = 16
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,
    input logic sys_frame_i,

    input fzo_event_t [LANE_NUM-1:0] hpm_dcpm_event_i,

    // channel clears of the pointer interpreters
    input fzo_clr_t hpi_all_clr_i,
    input fzo_clr_t lpi_all_clr_i,

    // line state and error-rate detectors
    input logic                line_live_i,
    input logic                line_ais_i,
    input logic [PATH_NUM-1:0] exc_i,
    input logic [PATH_NUM-1:0] deg_i,

    // host access
    input  logic              host_rd_en_i,
    input  logic [ IDX_W-1:0] host_idx_i,
    input  logic              host_clear_i,
    input  logic [STAT_W-1:0] host_clear_mask_i,
    input  logic [STAT_W-1:0] host_mask_i,
    output logic [      31:0] path_host_status_o,
    output logic [STAT_W-1:0] path_host_change_o,

    // outputs
    output logic [ STS_MAX-1:0]       path_es_ais_o,
    output logic [PATH_NUM-1:0]       path_sf_o,
    output logic [PATH_NUM-1:0]       path_sd_o,
    output logic [PATH_NUM-1:0]       path_clear_o,
    output logic [PATH_NUM-1:0]       path_ais_o,
    output logic [PATH_NUM-1:0][ 1:0] path_class_o,
    output logic [LEAF_NUM-1:0][31:0] path_leaf_o,

    // one-second counts, per lane
    output logic [LANE_NUM-1:0]                        pm_inc_valid_o,
    output logic [LANE_NUM-1:0][ENTRY_W-1:0]           pm_inc_entry_o,
    output logic [LANE_NUM-1:0][        3:0][PM_W-1:0] pm_inc_amount_o,
    output logic [LANE_NUM-1:0][  CNT_W-1:0]           ber_inc_amount_o,
    output logic [LANE_NUM-1:0]                        ds_inc_valid_o,
    output logic [LANE_NUM-1:0][ENTRY_W-1:0]           ds_inc_entry_o,
    output logic [LANE_NUM-1:0][        1:0]           ds_inc_amount_o
);

  localparam int unsigned KEEP_W = DEF_HP_INIT + 1;
  localparam int unsigned STAT_SF = 14;
  localparam int unsigned STAT_SD = 15;
  localparam int unsigned STAT_EXC = 16;
  localparam int unsigned STAT_DEG = 17;

  localparam int unsigned PROV_W = $bits(fzo_prov_t);
  localparam int unsigned GROUP_NUM = STS_NUM / 3;

  typedef struct packed {
    logic              valid;
    logic [IDX_W-1:0]  chan;
    fzo_prov_t         prov;
    logic [KEEP_W-1:0] defect;
    logic [CNT_W-1:0]  bip;
    logic [CNT_W-1:0]  ne;
    logic [CNT_W-1:0]  fe;
    logic [1:0]        pj_inc;
    logic [1:0]        pj_dec;
  } path_rec_t;

  // ===========================================================================
  // Defect classes
  // ===========================================================================

  function automatic logic ais_enable(fzo_ais_mode_e mode, logic default_on);
    case (mode)
      AIS_MODE_NEVER:  return 1'b0;
      AIS_MODE_ALWAYS: return 1'b1;
      default:         return default_on;
    endcase
  endfunction

  // The ERDI enable plays no part in the action
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic ais_action(logic [KEEP_W-1:0] defect, fzo_prov_t prov, logic sdh);
    // verilator lint_on UNUSEDSIGNAL
    logic pointer_fail;
    logic terminated;
    pointer_fail = defect[DEF_HP_AIS] | defect[DEF_HP_LOP] | defect[DEF_HP_SRV] |
        defect[DEF_HP_INIT];
    terminated = (defect[DEF_HP_TIM] & ais_enable(prov.tim_ais, sdh)) |
        (defect[DEF_HP_UNEQ] & ais_enable(prov.uneq_ais, sdh)) |
        (defect[DEF_HP_PLM] & ais_enable(prov.plm_ais, 1'b1));
    return pointer_fail | (!prov.nim & terminated);
  endfunction

  function automatic logic signal_fail(logic [KEEP_W-1:0] defect, logic nim, logic sdh);
    logic pointer_fail;
    logic by_mode;
    pointer_fail = defect[DEF_HP_AIS] | defect[DEF_HP_LOP] | defect[DEF_HP_SRV] |
        defect[DEF_HP_INIT];
    case ({
      sdh, nim
    })
      2'b10:   by_mode = defect[DEF_HP_UNEQ] | defect[DEF_HP_TIM] | defect[DEF_HP_PLM];
      2'b11:   by_mode = defect[DEF_HP_UNEQ] | defect[DEF_HP_TIM] | defect[DEF_HP_VCAIS];
      2'b00:   by_mode = defect[DEF_HP_PLM];
      default: by_mode = defect[DEF_HP_UNEQ] | defect[DEF_HP_PDI];
    endcase
    return pointer_fail | by_mode;
  endfunction

  function automatic logic near_defect(logic [KEEP_W-1:0] defect, logic nim, logic sdh);
    logic sdh_only;
    sdh_only = defect[DEF_HP_UNEQ] | defect[DEF_HP_TIM] | (nim & defect[DEF_HP_VCAIS]);
    return defect[DEF_HP_AIS] | defect[DEF_HP_LOP] | defect[DEF_HP_SRV] | (sdh & sdh_only);
  endfunction

  // Back-reporting class, coded as in fzo_dcpm_back
  function automatic logic [1:0] back_class(logic [KEEP_W-1:0] defect, logic line_ais);
    if (line_ais || defect[DEF_HP_AIS] || defect[DEF_HP_LOP] || defect[DEF_HP_SRV] ||
        defect[DEF_HP_INIT]) begin
      return 2'd2;
    end else if (defect[DEF_HP_UNEQ] || defect[DEF_HP_TIM]) begin
      return 2'd3;
    end else if (defect[DEF_HP_PLM]) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  function automatic logic far_defect(logic [KEEP_W-1:0] defect);
    return defect[DEF_HP_RDI] | defect[DEF_HP_RDIS] | defect[DEF_HP_RDIC];
  endfunction

  // ===========================================================================
  // Record intake
  // ===========================================================================

  path_rec_t [LANE_NUM-1:0] rec_q1;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_port
    // verilator lint_off UNUSEDSIGNAL
    fzo_event_t event_in;
    // verilator lint_on UNUSEDSIGNAL
    logic       accept;
    logic       block;
    path_rec_t  rec_d;

    assign event_in = hpm_dcpm_event_i[l];

    // A scrub record is handled as any other
    logic unused_scrub;
    assign unused_scrub = event_in.scrub;
    assign accept = event_in.valid && (event_in.layer == LAYER_HP) &&
        (32'(event_in.chan) < PATH_NUM) && (event_in.chan[LANE_W-1:0] == LANE_W'(l));

    // The one-second counts take errored blocks in SDH and with ERDI, while
    // the window detectors always take the BIP violations.
    assign block = sdh_i || event_in.prov.erdi_en;

    always_comb begin
      rec_d        = '0;
      rec_d.valid  = accept;
      rec_d.chan   = event_in.chan[IDX_W-1:0];
      rec_d.prov   = event_in.prov;
      rec_d.defect = event_in.defect[KEEP_W-1:0];
      if (event_in.bip_valid) begin
        rec_d.bip = event_in.bip_err;
        rec_d.ne  = block ? CNT_W'(event_in.bip_err != '0) : event_in.bip_err;
      end
      if (event_in.rei_valid) begin
        rec_d.fe = block ? CNT_W'(event_in.rei != '0) : event_in.rei;
      end
      rec_d.pj_inc = event_in.pj_inc;
      rec_d.pj_dec = event_in.pj_dec;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_q1[l] <= '0;
      end else begin
        rec_q1[l] <= rec_d;
      end
    end

    // Counts leave straight from the intake register
    assign pm_inc_valid_o[l]     = rec_q1[l].valid;
    assign pm_inc_entry_o[l]     = rec_q1[l].chan[IDX_W-1:LANE_W];
    assign pm_inc_amount_o[l][0] = PM_W'(rec_q1[l].ne);
    assign pm_inc_amount_o[l][1] = PM_W'(rec_q1[l].fe);
    assign pm_inc_amount_o[l][2] = PM_W'(rec_q1[l].pj_inc);
    assign pm_inc_amount_o[l][3] = PM_W'(rec_q1[l].pj_dec);
    assign ber_inc_amount_o[l]   = rec_q1[l].bip;
  end

  // ===========================================================================
  // Channel clears
  // ===========================================================================

  // An STS-3 group clear hits the own paths of its three slots and the
  // concatenated path keyed by the group. A TUG-3 clear hits the own path of
  // its slot. Tributary clears have no table here yet.
  logic                sts3_hit;
  logic                tug3_hit;
  logic [PATH_NUM-1:0] clear_d;
  logic [PATH_NUM-1:0] clear_q1;

  assign sts3_hit = hpi_all_clr_i.valid && (hpi_all_clr_i.kind == CLR_STS3) &&
      (32'(hpi_all_clr_i.slot) < GROUP_NUM);
  assign tug3_hit = lpi_all_clr_i.valid && (lpi_all_clr_i.kind == CLR_TUG3) &&
      (32'(lpi_all_clr_i.slot) < STS_NUM);

  logic unused_clear_fields;
  assign unused_clear_fields = ^{hpi_all_clr_i.group, lpi_all_clr_i.group};

  always_comb begin
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      clear_d[p] = tug3_hit && (32'(lpi_all_clr_i.slot) == p);
      if (sts3_hit) begin
        for (int unsigned m = 0; m < 3; m++) begin
          if (32'(hpi_all_clr_i.slot) + m * GROUP_NUM == p) begin
            clear_d[p] = 1'b1;
          end
        end
        if (32'(hpi_all_clr_i.slot) + STS_NUM == p) begin
          clear_d[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q1 <= '0;
    end else begin
      clear_q1 <= clear_d;
    end
  end

  assign path_clear_o = clear_q1;

  // ===========================================================================
  // Path table
  // ===========================================================================

  logic      [PATH_NUM-1:0][KEEP_W-1:0] defect_q;
  logic      [PATH_NUM-1:0]             present_q;
  logic      [PATH_NUM-1:0][       1:0] age_q;
  logic      [PATH_NUM-1:0]             sticky_near_q;
  logic      [PATH_NUM-1:0]             sticky_far_q;
  fzo_prov_t [PATH_NUM-1:0]             prov_q;
  logic      [PATH_NUM-1:0]             ais_q;
  logic      [PATH_NUM-1:0][       1:0] class_q;
  logic      [PATH_NUM-1:0]             sf_q;
  logic      [PATH_NUM-1:0]             sd_q;
  logic      [PATH_NUM-1:0]             near_q;
  logic      [PATH_NUM-1:0]             far_q;
  logic      [PATH_NUM-1:0]             exc_q;
  logic      [PATH_NUM-1:0]             deg_q;
  logic      [PATH_NUM-1:0][STAT_W-1:0] change_q;

  logic                                 sweep_visit_valid;
  logic      [   IDX_W-1:0]             sweep_idx_q;

  for (genvar p = 0; p < PATH_NUM; p++) begin : g_path
    localparam int unsigned LANE = p % LANE_NUM;

    logic              cleared;
    logic              accept;
    logic              expire;
    logic [KEEP_W-1:0] defect_d;
    logic              sf_d;
    logic              sd_d;
    logic              visit;
    logic              clear_here;
    logic [STAT_W-1:0] change_set;

    // A clear wins over a record applied in the same cycle, because that
    // record can still belong to the structure before the change.
    assign cleared  = clear_q1[p];
    assign accept   = rec_q1[LANE].valid && (32'(rec_q1[LANE].chan) == p) && !cleared;
    assign expire   = !accept && !cleared && sys_frame_i && line_live_i && (age_q[p] == 2'd3);
    assign defect_d = accept ? rec_q1[LANE].defect : ((expire || cleared) ? '0 : defect_q[p]);

    // state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        defect_q[p]  <= '0;
        present_q[p] <= 1'b0;
        age_q[p]     <= 2'd0;
      end else if (accept || expire || cleared || (sys_frame_i && line_live_i)) begin
        defect_q[p]  <= defect_d;
        present_q[p] <= accept || (present_q[p] && !expire && !cleared);
        age_q[p]     <= (accept || cleared) ? 2'd0 : (expire ? 2'd3 : age_q[p] + 2'd1);
      end
    end

    // last provisioning received
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prov_q[p] <= '0;
      end else if (accept || cleared) begin
        prov_q[p] <= cleared ? '0 : rec_q1[LANE].prov;
      end
    end

    // derived levels
    assign sf_d = present_q[p] && (line_ais_i || exc_q[p] || signal_fail(
        defect_q[p], prov_q[p].nim, sdh_i
    ));
    assign sd_d = present_q[p] && deg_q[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        exc_q[p] <= 1'b0;
        deg_q[p] <= 1'b0;
      end else begin
        exc_q[p] <= exc_i[p];
        deg_q[p] <= deg_i[p];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ais_q[p]   <= 1'b0;
        class_q[p] <= 2'd0;
        sf_q[p]    <= 1'b0;
        sd_q[p]    <= 1'b0;
        near_q[p]  <= 1'b0;
        far_q[p]   <= 1'b0;
      end else begin
        ais_q[p] <= present_q[p] && ais_action(defect_q[p], prov_q[p], sdh_i);
        class_q[p] <= (present_q[p] && !prov_q[p].nim) ? back_class(defect_q[p], line_ais_i) : 2'd0;
        sf_q[p] <= sf_d;
        sd_q[p] <= sd_d;
        near_q[p] <= present_q[p] && (line_ais_i || near_defect(defect_q[p], prov_q[p].nim, sdh_i));
        far_q[p] <= present_q[p] && far_defect(defect_q[p]);
      end
    end

    // Records between two sweep visits are remembered, so a short defect
    // still makes a defect second.
    assign visit = sweep_visit_valid && (32'(sweep_idx_q) == p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sticky_near_q[p] <= 1'b0;
        sticky_far_q[p]  <= 1'b0;
      end else begin
        sticky_near_q[p] <= (sticky_near_q[p] && !visit) || (accept && (line_ais_i || near_defect(
            rec_q1[LANE].defect, rec_q1[LANE].prov.nim, sdh_i
        )));
        sticky_far_q[p] <= (sticky_far_q[p] && !visit) || (accept && far_defect(
            rec_q1[LANE].defect
        ));
      end
    end

    // change bits
    assign clear_here = host_clear_i && (32'(host_idx_i) == p);
    always_comb begin
      change_set             = '0;
      change_set[KEEP_W-1:0] = defect_d ^ defect_q[p];
      change_set[STAT_SF]    = sf_d ^ sf_q[p];
      change_set[STAT_SD]    = sd_d ^ sd_q[p];
      change_set[STAT_EXC]   = exc_i[p] ^ exc_q[p];
      change_set[STAT_DEG]   = deg_i[p] ^ deg_q[p];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        change_q[p] <= '0;
      end else begin
        change_q[p] <= (change_q[p] & ~(clear_here ? host_clear_mask_i : '0)) | change_set;
      end
    end
  end

  // ===========================================================================
  // Elastic store action
  // ===========================================================================

  // While the group path of a head is present, the head's own path carries
  // the VC-3 of a TU-3 in TUG-3 0, whose action is TU-3 AIS alone, so only
  // the group path drives the head. The presence is delayed to line up with
  // ais_q.
  logic [GROUP_NUM-1:0] group_present_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_present_q <= '0;
    end else begin
      group_present_q <= present_q[PATH_NUM-1:STS_NUM];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_es_ais_o <= '0;
    end else begin
      for (int unsigned s = 0; s < STS_MAX; s++) begin
        if (s < GROUP_NUM) begin
          path_es_ais_o[s] <= line_ais_i || (group_present_q[s] ? ais_q[STS_NUM+s] : ais_q[s]);
        end else if (s < STS_NUM) begin
          path_es_ais_o[s] <= line_ais_i || ais_q[s];
        end else begin
          path_es_ais_o[s] <= 1'b0;
        end
      end
    end
  end

  assign path_sf_o    = sf_q;
  assign path_ais_o   = ais_q;
  assign path_class_o = class_q;
  assign path_sd_o    = sd_q;

  // ===========================================================================
  // Interrupt leaves
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_leaf_o <= '0;
    end else begin
      // The last leaf of a line with fewer than 32 paths is partly empty
      for (int unsigned g = 0; g < LEAF_NUM; g++) begin
        for (int unsigned i = 0; i < 32; i++) begin
          if (32 * g + i < PATH_NUM) begin
            path_leaf_o[g][i] <= |(change_q[32*g+i] & host_mask_i);
          end else begin
            path_leaf_o[g][i] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Defect-second sweep
  // ===========================================================================

  // One path a cycle, so each lane table takes an increment in at most one
  // cycle of four and its own sweep keeps the other three.
  logic             ds_valid_q;
  logic [IDX_W-1:0] ds_idx_q;
  logic [      1:0] ds_amount_q;
  logic [      1:0] ds_amount_d;

  assign sweep_visit_valid = 1'b1;
  assign ds_amount_d = {
    far_q[sweep_idx_q] || sticky_far_q[sweep_idx_q],
    near_q[sweep_idx_q] || sticky_near_q[sweep_idx_q]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_idx_q <= '0;
      ds_valid_q  <= 1'b0;
      ds_idx_q    <= '0;
      ds_amount_q <= '0;
    end else begin
      sweep_idx_q <= (32'(sweep_idx_q) == PATH_NUM - 1) ? '0 : sweep_idx_q + 1'b1;
      ds_valid_q  <= ds_amount_d != '0;
      ds_idx_q    <= sweep_idx_q;
      ds_amount_q <= ds_amount_d;
    end
  end

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_ds_lane
    assign ds_inc_valid_o[l]  = ds_valid_q && (ds_idx_q[LANE_W-1:0] == LANE_W'(l));
    assign ds_inc_entry_o[l]  = ds_idx_q[IDX_W-1:LANE_W];
    assign ds_inc_amount_o[l] = ds_amount_q;
  end

  // ===========================================================================
  // Host read
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_host_status_o <= '0;
      path_host_change_o <= '0;
    end else if (host_rd_en_i) begin
      path_host_status_o <= {
        (12 - PROV_W)'(0),
        prov_q[host_idx_i],
        present_q[host_idx_i],
        ais_q[host_idx_i],
        deg_q[host_idx_i],
        exc_q[host_idx_i],
        sd_q[host_idx_i],
        sf_q[host_idx_i],
        defect_q[host_idx_i]
      };
      path_host_change_o <= change_q[host_idx_i];
    end
  end

endmodule
