// =============================================================================
// fzo_dcpm_chk.sv : correlator assertions
// =============================================================================

module fzo_dcpm_chk
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM     = 192,
    localparam int unsigned PATH_NUM    = STS_NUM * 4 / 3,
    localparam int unsigned KEEP_W      = DEF_HP_INIT + 1,
    localparam int unsigned TRIB_NUM    = STS_NUM * TRIB_PER_STS,
    localparam int unsigned TRIB_WORD_W = DEF_LP_INIT + 1 + $bits(fzo_prov_t) + 24
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input fzo_event_t                                   soh_dcpm_event_i,
    input fzo_event_t    [    LANE_NUM-1:0]             hpm_dcpm_event_i,
    input fzo_clr_t                                     hpi_all_clr_i,
    input fzo_clr_t                                     lpi_all_clr_i,
    input logic          [    PATH_NUM-1:0][KEEP_W-1:0] path_defect_q,
    input logic          [    PATH_NUM-1:0]             path_present_q,
    input logic          [DEF_RS_TIM_AIS:0]             rs_defect_q,
    input logic          [    DEF_MS_FOP:0]             ms_defect_q,
    input fzo_win_req_t                                 win_req_i,
    input fzo_win_rsp_t                                 win_rsp_o,
    input fzo_prot_t                                    dcpm_prot_o,
    input logic          [      REIL_W-1:0]             dcpm_tx_line_rei_o,
    input logic          [      REIL_W-1:0]             tx_dcpm_line_rei_max_i,
    input fzo_back_req_t [    LANE_NUM-1:0]             tx_dcpm_path_req_i,
    input fzo_back_rsp_t [    LANE_NUM-1:0]             dcpm_tx_path_rsp_o,
    input fzo_back_req_t [    LANE_NUM-1:0]             tx_dcpm_trib_req_i,
    input fzo_back_rsp_t [    LANE_NUM-1:0]             dcpm_tx_trib_rsp_o,
    input fzo_prot_t     [    LANE_NUM-1:0]             trib_lane_event,

    // tributary table of each lane, issue inputs and stage-2 writeback
    input logic           [LANE_NUM-1:0]                                       trib_init_i,
    input logic           [LANE_NUM-1:0]                                       trib_rec_valid_i,
    input logic           [LANE_NUM-1:0][                 7:0]                 trib_rec_slot_i,
    input logic           [LANE_NUM-1:0][                 4:0]                 trib_rec_member_i,
    input logic           [LANE_NUM-1:0][       DEF_LP_INIT:0]                 trib_rec_defect_i,
    input fzo_prov_t      [LANE_NUM-1:0]                                       trib_rec_prov_i,
    input logic           [LANE_NUM-1:0][                15:0]                 trib_rec_ne_i,
    input logic           [LANE_NUM-1:0]                                       trib_rec_ais_i,
    input logic           [LANE_NUM-1:0][                 1:0]                 trib_rec_class_i,
    input fzo_trib_type_e [LANE_NUM-1:0]                                       trib_rec_type_i,
    input logic           [LANE_NUM-1:0][STS_NUM/LANE_NUM-1:0]                 trib_slot_clear_i,
    input logic           [LANE_NUM-1:0][STS_NUM/LANE_NUM-1:0][VT_GRP_NUM-1:0] trib_group_clear_i,
    input logic           [LANE_NUM-1:0]                                       trib_host_req_i,
    input logic           [LANE_NUM-1:0][                15:0]                 trib_host_entry_i,
    input logic           [LANE_NUM-1:0]                                       trib_sweep_i,
    input logic           [LANE_NUM-1:0]                                       trib_sec_tag_i,
    input logic           [LANE_NUM-1:0]                                       trib_line_live_i,
    input logic           [LANE_NUM-1:0]                                       trib_wb_valid_i,
    input logic           [LANE_NUM-1:0][                15:0]                 trib_wb_entry_i,
    input logic           [LANE_NUM-1:0][     TRIB_WORD_W-1:0]                 trib_wb_word_i
);

  // ===========================================================================
  // Channel clears
  // ===========================================================================

  localparam int unsigned GROUP_NUM = STS_NUM / 3;

  function automatic logic clear_hits(fzo_clr_t hpi, fzo_clr_t lpi, int unsigned p);
    logic hit;
    hit = lpi.valid && (lpi.kind == CLR_TUG3) && (32'(lpi.slot) == p) && (p < STS_NUM);
    if (hpi.valid && (hpi.kind == CLR_STS3) && (32'(hpi.slot) < GROUP_NUM)) begin
      hit = hit || (p == 32'(hpi.slot)) || (p == 32'(hpi.slot) + GROUP_NUM) ||
          (p == 32'(hpi.slot) + 2 * GROUP_NUM) || (p == 32'(hpi.slot) + STS_NUM);
    end
    return hit;
  endfunction

  logic [PATH_NUM-1:0] clear_vec;
  logic [PATH_NUM-1:0] clear_vec_q1;
  logic [PATH_NUM-1:0] clear_vec_q2;

  always_comb begin
    for (int unsigned p = 0; p < PATH_NUM; p++) begin
      clear_vec[p] = clear_hits(hpi_all_clr_i, lpi_all_clr_i, p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_vec_q1 <= '0;
      clear_vec_q2 <= '0;
    end else begin
      clear_vec_q1 <= clear_vec;
      clear_vec_q2 <= clear_vec_q1;
    end
  end

  // A cleared path is back at its initial state two cycles after the clear
  for (genvar p = 0; p < PATH_NUM; p++) begin : g_clear
    clear_applied :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_vec_q2[p] |-> !path_present_q[p] && (path_defect_q[p] == '0))
    else $error("path %0d not cleared", p);
  end

  // ===========================================================================
  // No record lost
  // ===========================================================================

  // Every record that names a path of its own lane must be in the table two
  // cycles later, also when all five ports carry a record in every cycle. A
  // clear of the same path in the record's cycle drops the record.
  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    logic              take;
    logic              take_q1;
    logic              take_q2;
    logic [PATH_W-1:0] chan_q1;
    logic [PATH_W-1:0] chan_q2;
    logic [KEEP_W-1:0] defect_q1;
    logic [KEEP_W-1:0] defect_q2;

    assign take = hpm_dcpm_event_i[l].valid && (hpm_dcpm_event_i[l].layer == LAYER_HP) &&
        (32'(hpm_dcpm_event_i[l].chan) < PATH_NUM) &&
        (32'(hpm_dcpm_event_i[l].chan) % LANE_NUM == l) &&
        !clear_hits(
        hpi_all_clr_i, lpi_all_clr_i, 32'(hpm_dcpm_event_i[l].chan)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take_q1 <= 1'b0;
        take_q2 <= 1'b0;
      end else begin
        take_q1 <= take;
        take_q2 <= take_q1;
      end
    end

    always_ff @(posedge clk) begin
      chan_q1   <= hpm_dcpm_event_i[l].chan[PATH_W-1:0];
      chan_q2   <= chan_q1;
      defect_q1 <= hpm_dcpm_event_i[l].defect[KEEP_W-1:0];
      defect_q2 <= defect_q1;
    end

    record_in_table :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_q2 |-> (path_defect_q[chan_q2] == defect_q2) && path_present_q[chan_q2])
    else $error("path record of lane %0d lost", l);
  end

  logic             soh_rs_q1;
  logic             soh_rs_q2;
  logic             soh_ms_q1;
  logic             soh_ms_q2;
  logic [DEF_W-1:0] soh_defect_q1;
  logic [DEF_W-1:0] soh_defect_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soh_rs_q1 <= 1'b0;
      soh_rs_q2 <= 1'b0;
      soh_ms_q1 <= 1'b0;
      soh_ms_q2 <= 1'b0;
    end else begin
      soh_rs_q1 <= soh_dcpm_event_i.valid && (soh_dcpm_event_i.layer == LAYER_RS) &&
          (soh_dcpm_event_i.chan == '0);
      soh_ms_q1 <= soh_dcpm_event_i.valid && (soh_dcpm_event_i.layer == LAYER_MS) &&
          (soh_dcpm_event_i.chan == '0);
      soh_rs_q2 <= soh_rs_q1;
      soh_ms_q2 <= soh_ms_q1;
    end
  end

  always_ff @(posedge clk) begin
    soh_defect_q1 <= soh_dcpm_event_i.defect;
    soh_defect_q2 <= soh_defect_q1;
  end

  rs_record_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      soh_rs_q2 |-> rs_defect_q == soh_defect_q2[DEF_RS_TIM_AIS:0])
  else $error("RS record lost");

  ms_record_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      soh_ms_q2 |-> ms_defect_q == soh_defect_q2[DEF_MS_FOP:0])
  else $error("MS record lost");

  // ===========================================================================
  // Host window
  // ===========================================================================

  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (win_rsp_o.ack) begin
      outstanding_q <= 1'b0;
    end else if (win_req_i.req) begin
      outstanding_q <= 1'b1;
    end
  end

  ack_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) win_rsp_o.ack |=> !win_rsp_o.ack)
  else $error("ack longer than one cycle");

  ack_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) win_rsp_o.ack |-> outstanding_q)
  else $error("ack without a request");

  err_only_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) win_rsp_o.err |-> win_rsp_o.ack)
  else $error("err without ack");

  // A tributary table access waits at most one full run of a lane's records
  localparam int unsigned WAIT_BOUND = TRIB_NUM / LANE_NUM + 8;

  int unsigned wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 0;
    end else begin
      wait_q <= (outstanding_q && !win_rsp_o.ack) ? wait_q + 1 : 0;
    end
  end

  ack_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_BOUND)
  else $error("window access not answered within %0d cycles", WAIT_BOUND);

  // ===========================================================================
  // Protection events
  // ===========================================================================

  prot_channel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) dcpm_prot_o.valid |->
      ((dcpm_prot_o.layer == LAYER_HP) && (32'(dcpm_prot_o.chan) < PATH_NUM)) ||
      (((dcpm_prot_o.layer == LAYER_RS) || (dcpm_prot_o.layer == LAYER_MS)) &&
       (dcpm_prot_o.chan == '0)) ||
      ((dcpm_prot_o.layer == LAYER_LP) && (32'(dcpm_prot_o.chan) < TRIB_NUM)))
  else $error("protection event names no channel");

  logic [LANE_NUM-1:0] trib_event_valid;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_event
    assign trib_event_valid[l] = trib_lane_event[l].valid;
  end

  one_trib_event_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(trib_event_valid))
  else $error("two tributary lanes send in one cycle");

  // ===========================================================================
  // Tributary table visits
  // ===========================================================================

  // Every lane keeps an expected copy of the fields that records and clears
  // write, built from the lane's inputs. Visits are issued record first, then
  // host access, then sweep, and the sweep walks the entries in turn. A clear
  // is applied by the first visit started in its cycle or later, and a record
  // in the cycle of its clear is dropped. Each visit's word must carry every
  // earlier record and clear of its entry, so an update lost between two
  // visits in consecutive cycles shows at the next visit.
  localparam int unsigned TRIB_SLOT_NUM = STS_NUM / LANE_NUM;
  localparam int unsigned TRIB_ENTRY_NUM = TRIB_SLOT_NUM * TRIB_PER_STS;
  localparam int unsigned LP_KEEP_W = DEF_LP_INIT + 1;

  typedef struct packed {
    logic [LP_KEEP_W-1:0] defect;
    fzo_prov_t            prov;
    logic                 present;
    logic                 seen;
    logic [15:0]          ne_sec;
    logic                 sec_tag;
    logic                 act_ais;
    logic [1:0]           act_class;
    fzo_trib_type_e       lo_type;
  } trib_expect_t;

  typedef struct packed {
    logic                 valid;
    logic [15:0]          entry;
    logic                 clear;
    logic                 record;
    logic                 sec_tag;
    logic [LP_KEEP_W-1:0] defect;
    fzo_prov_t            prov;
    logic [15:0]          ne;
    logic                 ais;
    logic [1:0]           class_code;
    fzo_trib_type_e       lo_type;
  } trib_visit_t;

  function automatic logic [15:0] ne_add(logic [15:0] base, logic [15:0] amount);
    logic [16:0] sum;
    sum = {1'b0, base} + {1'b0, amount};
    return sum[16] ? '1 : sum[15:0];
  endfunction

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_trib
    trib_expect_t                      expect_q      [TRIB_ENTRY_NUM];
    logic         [TRIB_ENTRY_NUM-1:0] owed_q;
    logic         [              15:0] sweep_entry_q;
    trib_visit_t                       visit_q1;
    trib_expect_t                      expect_next;
    trib_expect_t                      expect_q2;
    logic                              visit_q2;
    logic         [              15:0] entry_q2;
    logic                              take_rec;
    logic                              take_host;
    logic                              take_sweep;
    logic         [              15:0] rec_entry;
    logic         [              15:0] take_entry;
    logic                              take;
    logic                              rec_clear;
    logic         [TRIB_ENTRY_NUM-1:0] clear_vec;

    assign rec_entry = 16'(trib_rec_slot_i[l]) * 16'(TRIB_PER_STS) + 16'(trib_rec_member_i[l]);
    assign take_rec = trib_rec_valid_i[l] && !trib_init_i[l];
    assign take_host = trib_host_req_i[l] && !trib_rec_valid_i[l] && !trib_init_i[l];
    assign take_sweep = trib_sweep_i[l] && !trib_rec_valid_i[l] && !trib_host_req_i[l]
                     && !trib_init_i[l];
    assign take = take_rec || take_host || take_sweep;
    assign take_entry = take_rec ? rec_entry : (take_host ? trib_host_entry_i[l] : sweep_entry_q);

    // Expanded only in a cycle with a clear, to keep the per-cycle cost low
    always_comb begin
      clear_vec = '0;
      if (|trib_slot_clear_i[l] || |trib_group_clear_i[l]) begin
        for (int unsigned e = 0; e < TRIB_ENTRY_NUM; e++) begin
          clear_vec[e] = trib_slot_clear_i[l][e/TRIB_PER_STS]
                      || trib_group_clear_i[l][e/TRIB_PER_STS][(e%TRIB_PER_STS)/4];
        end
      end
    end

    assign rec_clear = clear_vec[rec_entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_entry_q <= '0;
        owed_q        <= '0;
        visit_q1      <= '0;
      end else begin
        if (take_sweep) begin
          sweep_entry_q <= (32'(sweep_entry_q) == TRIB_ENTRY_NUM - 1) ? '0 : sweep_entry_q + 16'd1;
        end
        owed_q <= owed_q | clear_vec;
        if (take) begin
          owed_q[take_entry] <= 1'b0;
        end
        visit_q1 <= '{
            valid: take,
            entry: take_entry,
            clear: owed_q[take_entry] || clear_vec[take_entry],
            record: take_rec && !rec_clear,
            sec_tag: trib_sec_tag_i[l],
            defect: trib_rec_defect_i[l],
            prov: trib_rec_prov_i[l],
            ne: trib_rec_ne_i[l],
            ais: trib_rec_ais_i[l],
            class_code: trib_rec_class_i[l],
            lo_type: trib_rec_type_i[l]
        };
      end
    end

    // Clear, second close with age expiry, then the record
    always_comb begin
      expect_next = expect_q[visit_q1.entry];
      if (visit_q1.clear) begin
        expect_next.defect    = '0;
        expect_next.prov      = '0;
        expect_next.present   = 1'b0;
        expect_next.seen      = 1'b0;
        expect_next.act_ais   = 1'b0;
        expect_next.act_class = '0;
        expect_next.lo_type   = TRIB_VT15;
      end
      if (expect_next.sec_tag != visit_q1.sec_tag) begin
        if (expect_next.present && !expect_next.seen && trib_line_live_i[l]) begin
          expect_next.present = 1'b0;
          expect_next.defect  = '0;
        end
        expect_next.seen    = 1'b0;
        expect_next.ne_sec  = '0;
        expect_next.sec_tag = visit_q1.sec_tag;
      end
      if (visit_q1.record) begin
        expect_next.defect    = visit_q1.defect;
        expect_next.prov      = visit_q1.prov;
        expect_next.present   = 1'b1;
        expect_next.seen      = 1'b1;
        expect_next.ne_sec    = ne_add(expect_next.ne_sec, visit_q1.ne);
        expect_next.act_ais   = visit_q1.ais;
        expect_next.act_class = visit_q1.class_code;
        expect_next.lo_type   = visit_q1.lo_type;
      end
    end

    // The reset sweep leaves every word at zero
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned e = 0; e < TRIB_ENTRY_NUM; e++) begin
          expect_q[e] <= '0;
        end
        visit_q2  <= 1'b0;
        entry_q2  <= '0;
        expect_q2 <= '0;
      end else begin
        visit_q2 <= visit_q1.valid;
        if (visit_q1.valid) begin
          expect_q[visit_q1.entry] <= expect_next;
          entry_q2                 <= visit_q1.entry;
          expect_q2                <= expect_next;
        end
      end
    end

    trib_visit_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        trib_wb_valid_i[l] == visit_q2 && (!visit_q2 || trib_wb_entry_i[l] == entry_q2))
    else $error("tributary visit of lane %0d not written back two cycles after its start", l);

    trib_visit_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        visit_q2 |-> trib_wb_word_i[l] == expect_q2)
    else $error("tributary entry %0d of lane %0d lost a record or a clear", entry_q2, l);
  end

  // ===========================================================================
  // Back-reporting
  // ===========================================================================

  logic [REIL_W-1:0] line_rei_max_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_rei_max_q1 <= '0;
    end else begin
      line_rei_max_q1 <= tx_dcpm_line_rei_max_i;
    end
  end

  line_rei_within_max :
  assert property (@(posedge clk) disable iff (!rst_n) dcpm_tx_line_rei_o <= line_rei_max_q1)
  else $error("REI-L count above its maximum");

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_back
    logic path_req_q1;
    logic path_req_q2;
    logic trib_req_q1;
    logic trib_req_q2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        path_req_q1 <= 1'b0;
        path_req_q2 <= 1'b0;
        trib_req_q1 <= 1'b0;
        trib_req_q2 <= 1'b0;
      end else begin
        path_req_q1 <= tx_dcpm_path_req_i[l].valid;
        path_req_q2 <= path_req_q1;
        trib_req_q1 <= tx_dcpm_trib_req_i[l].valid;
        trib_req_q2 <= trib_req_q1;
      end
    end

    path_answer_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dcpm_tx_path_rsp_o[l] != '0) |-> path_req_q2)
    else $error("path answer on lane %0d without a request", l);

    trib_answer_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dcpm_tx_trib_rsp_o[l] != '0) |-> trib_req_q2)
    else $error("tributary answer on lane %0d without a request", l);

    path_rei_within_field :
    assert property (@(posedge clk) disable iff (!rst_n) dcpm_tx_path_rsp_o[l].rei <= 4'd8)
    else $error("REI-P count above 8 on lane %0d", l);

    trib_rei_within_field :
    assert property (@(posedge clk) disable iff (!rst_n) dcpm_tx_trib_rsp_o[l].rei <= 4'd1)
    else $error("REI-V count above 1 on lane %0d", l);
  end

endmodule

bind fzo_dcpm fzo_dcpm_chk #(
    .STS_NUM(STS_NUM)
) u_fzo_dcpm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soh_dcpm_event_i(soh_dcpm_event_i),
    .hpm_dcpm_event_i(hpm_dcpm_event_i),
    .hpi_all_clr_i(hpi_all_clr_i),
    .lpi_all_clr_i(lpi_all_clr_i),
    .path_defect_q(u_path.defect_q),
    .path_present_q(u_path.present_q),
    .rs_defect_q(u_line.rs_defect_q),
    .ms_defect_q(u_line.ms_defect_q),
    .win_req_i(win_req_i),
    .win_rsp_o(win_rsp_o),
    .dcpm_prot_o(dcpm_prot_o),
    .dcpm_tx_line_rei_o(dcpm_tx_line_rei_o),
    .tx_dcpm_line_rei_max_i(tx_dcpm_line_rei_max_i),
    .tx_dcpm_path_req_i(tx_dcpm_path_req_i),
    .dcpm_tx_path_rsp_o(dcpm_tx_path_rsp_o),
    .tx_dcpm_trib_req_i(tx_dcpm_trib_req_i),
    .dcpm_tx_trib_rsp_o(dcpm_tx_trib_rsp_o),
    .trib_lane_event(u_trib.lane_event),
    .trib_init_i({
      u_trib.g_lane[3].u_lane.init_busy_q,
      u_trib.g_lane[2].u_lane.init_busy_q,
      u_trib.g_lane[1].u_lane.init_busy_q,
      u_trib.g_lane[0].u_lane.init_busy_q
    }),
    .trib_rec_valid_i({
      u_trib.g_lane[3].u_lane.rec_valid_i,
      u_trib.g_lane[2].u_lane.rec_valid_i,
      u_trib.g_lane[1].u_lane.rec_valid_i,
      u_trib.g_lane[0].u_lane.rec_valid_i
    }),
    .trib_rec_slot_i({
      8'(u_trib.g_lane[3].u_lane.rec_slot_i),
      8'(u_trib.g_lane[2].u_lane.rec_slot_i),
      8'(u_trib.g_lane[1].u_lane.rec_slot_i),
      8'(u_trib.g_lane[0].u_lane.rec_slot_i)
    }),
    .trib_rec_member_i({
      u_trib.g_lane[3].u_lane.rec_member_i,
      u_trib.g_lane[2].u_lane.rec_member_i,
      u_trib.g_lane[1].u_lane.rec_member_i,
      u_trib.g_lane[0].u_lane.rec_member_i
    }),
    .trib_rec_defect_i({
      u_trib.g_lane[3].u_lane.rec_defect_i,
      u_trib.g_lane[2].u_lane.rec_defect_i,
      u_trib.g_lane[1].u_lane.rec_defect_i,
      u_trib.g_lane[0].u_lane.rec_defect_i
    }),
    .trib_rec_prov_i({
      u_trib.g_lane[3].u_lane.rec_prov_i,
      u_trib.g_lane[2].u_lane.rec_prov_i,
      u_trib.g_lane[1].u_lane.rec_prov_i,
      u_trib.g_lane[0].u_lane.rec_prov_i
    }),
    .trib_rec_ne_i({
      u_trib.g_lane[3].u_lane.rec_ne_i,
      u_trib.g_lane[2].u_lane.rec_ne_i,
      u_trib.g_lane[1].u_lane.rec_ne_i,
      u_trib.g_lane[0].u_lane.rec_ne_i
    }),
    .trib_rec_ais_i({
      u_trib.g_lane[3].u_lane.rec_ais_i,
      u_trib.g_lane[2].u_lane.rec_ais_i,
      u_trib.g_lane[1].u_lane.rec_ais_i,
      u_trib.g_lane[0].u_lane.rec_ais_i
    }),
    .trib_rec_class_i({
      u_trib.g_lane[3].u_lane.rec_class_i,
      u_trib.g_lane[2].u_lane.rec_class_i,
      u_trib.g_lane[1].u_lane.rec_class_i,
      u_trib.g_lane[0].u_lane.rec_class_i
    }),
    .trib_rec_type_i({
      u_trib.g_lane[3].u_lane.rec_type_i,
      u_trib.g_lane[2].u_lane.rec_type_i,
      u_trib.g_lane[1].u_lane.rec_type_i,
      u_trib.g_lane[0].u_lane.rec_type_i
    }),
    .trib_slot_clear_i({
      u_trib.g_lane[3].u_lane.slot_clear_i,
      u_trib.g_lane[2].u_lane.slot_clear_i,
      u_trib.g_lane[1].u_lane.slot_clear_i,
      u_trib.g_lane[0].u_lane.slot_clear_i
    }),
    .trib_group_clear_i({
      u_trib.g_lane[3].u_lane.group_clear_i,
      u_trib.g_lane[2].u_lane.group_clear_i,
      u_trib.g_lane[1].u_lane.group_clear_i,
      u_trib.g_lane[0].u_lane.group_clear_i
    }),
    .trib_host_req_i({
      u_trib.g_lane[3].u_lane.host_req_i,
      u_trib.g_lane[2].u_lane.host_req_i,
      u_trib.g_lane[1].u_lane.host_req_i,
      u_trib.g_lane[0].u_lane.host_req_i
    }),
    .trib_host_entry_i({
      16'(u_trib.g_lane[3].u_lane.host_entry_i),
      16'(u_trib.g_lane[2].u_lane.host_entry_i),
      16'(u_trib.g_lane[1].u_lane.host_entry_i),
      16'(u_trib.g_lane[0].u_lane.host_entry_i)
    }),
    .trib_sweep_i({
      u_trib.g_lane[3].u_lane.sweep_slot_i,
      u_trib.g_lane[2].u_lane.sweep_slot_i,
      u_trib.g_lane[1].u_lane.sweep_slot_i,
      u_trib.g_lane[0].u_lane.sweep_slot_i
    }),
    .trib_sec_tag_i({
      u_trib.g_lane[3].u_lane.sec_tag_i,
      u_trib.g_lane[2].u_lane.sec_tag_i,
      u_trib.g_lane[1].u_lane.sec_tag_i,
      u_trib.g_lane[0].u_lane.sec_tag_i
    }),
    .trib_line_live_i({
      u_trib.g_lane[3].u_lane.line_live_i,
      u_trib.g_lane[2].u_lane.line_live_i,
      u_trib.g_lane[1].u_lane.line_live_i,
      u_trib.g_lane[0].u_lane.line_live_i
    }),
    .trib_wb_valid_i({
      u_trib.g_lane[3].u_lane.op_valid_q2,
      u_trib.g_lane[2].u_lane.op_valid_q2,
      u_trib.g_lane[1].u_lane.op_valid_q2,
      u_trib.g_lane[0].u_lane.op_valid_q2
    }),
    .trib_wb_entry_i({
      16'(u_trib.g_lane[3].u_lane.op_entry_q2),
      16'(u_trib.g_lane[2].u_lane.op_entry_q2),
      16'(u_trib.g_lane[1].u_lane.op_entry_q2),
      16'(u_trib.g_lane[0].u_lane.op_entry_q2)
    }),
    .trib_wb_word_i({
      {
        u_trib.g_lane[3].u_lane.update.defect,
        u_trib.g_lane[3].u_lane.update.prov,
        u_trib.g_lane[3].u_lane.update.present,
        u_trib.g_lane[3].u_lane.update.seen,
        u_trib.g_lane[3].u_lane.update.ne_sec,
        u_trib.g_lane[3].u_lane.update.sec_tag,
        u_trib.g_lane[3].u_lane.update.act_ais,
        u_trib.g_lane[3].u_lane.update.act_class,
        u_trib.g_lane[3].u_lane.update.lo_type
      },
      {
        u_trib.g_lane[2].u_lane.update.defect,
        u_trib.g_lane[2].u_lane.update.prov,
        u_trib.g_lane[2].u_lane.update.present,
        u_trib.g_lane[2].u_lane.update.seen,
        u_trib.g_lane[2].u_lane.update.ne_sec,
        u_trib.g_lane[2].u_lane.update.sec_tag,
        u_trib.g_lane[2].u_lane.update.act_ais,
        u_trib.g_lane[2].u_lane.update.act_class,
        u_trib.g_lane[2].u_lane.update.lo_type
      },
      {
        u_trib.g_lane[1].u_lane.update.defect,
        u_trib.g_lane[1].u_lane.update.prov,
        u_trib.g_lane[1].u_lane.update.present,
        u_trib.g_lane[1].u_lane.update.seen,
        u_trib.g_lane[1].u_lane.update.ne_sec,
        u_trib.g_lane[1].u_lane.update.sec_tag,
        u_trib.g_lane[1].u_lane.update.act_ais,
        u_trib.g_lane[1].u_lane.update.act_class,
        u_trib.g_lane[1].u_lane.update.lo_type
      },
      {
        u_trib.g_lane[0].u_lane.update.defect,
        u_trib.g_lane[0].u_lane.update.prov,
        u_trib.g_lane[0].u_lane.update.present,
        u_trib.g_lane[0].u_lane.update.seen,
        u_trib.g_lane[0].u_lane.update.ne_sec,
        u_trib.g_lane[0].u_lane.update.sec_tag,
        u_trib.g_lane[0].u_lane.update.act_ais,
        u_trib.g_lane[0].u_lane.update.act_class,
        u_trib.g_lane[0].u_lane.update.lo_type
      }
    })
);
