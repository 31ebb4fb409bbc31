// =============================================================================
// fzo_dcpm_trib_lane.sv : tributary defect table of one lane
// =============================================================================

module fzo_dcpm_trib_lane
  import fzo_pkg::*;
  import fzo_dcpm_pkg::*;
#(
    parameter  int unsigned STS_NUM    = 192,
    parameter  int unsigned LANE       = 0,
    localparam int unsigned SLOT_NUM   = STS_NUM / LANE_NUM,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOT_NUM),
    localparam int unsigned MEMBER_W   = 5,
    localparam int unsigned ENTRY_NUM  = SLOT_NUM * TRIB_PER_STS,
    localparam int unsigned ENTRY_W    = $clog2(ENTRY_NUM),
    localparam int unsigned KEEP_W     = DEF_LP_INIT + 1,
    localparam int unsigned STAT_W     = 18,
    localparam int unsigned PM_W       = 16
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,
    input logic line_live_i,

    // second and block numbers, rules and mask
    input logic                          sec_tag_i,
    input logic      [SIZE_NUM-1:0][1:0] block_tag_i,
    input ber_rule_t [SIZE_NUM-1:0][1:0] ber_rule_i,
    input logic      [    PM_W-1:0]      degthr_i,
    input logic      [   RUN_W-1:0]      degm_i,
    input logic      [  STAT_W-1:0]      mask_i,

    // record of this lane, one cycle after the input
    input logic                             rec_valid_i,
    input logic           [ SLOT_IDX_W-1:0] rec_slot_i,
    input logic           [   MEMBER_W-1:0] rec_member_i,
    input fzo_trib_t                        rec_trib_i,
    input logic           [     KEEP_W-1:0] rec_defect_i,
    input fzo_prov_t                        rec_prov_i,
    input logic           [       PM_W-1:0] rec_ne_i,
    input logic           [BER_COUNT_W-1:0] rec_bip_i,
    input logic                             rec_ais_i,
    input logic           [            1:0] rec_class_i,
    input logic                             rec_rei_i,
    input fzo_trib_type_e                   rec_type_i,

    // channel clears of this lane's slots
    input logic [SLOT_NUM-1:0]                 slot_clear_i,
    input logic [SLOT_NUM-1:0][VT_GRP_NUM-1:0] group_clear_i,

    // host status and change access, held until issued
    input  logic                    host_req_i,
    input  logic                    host_write_i,
    input  logic                    host_change_i,
    input  logic      [ENTRY_W-1:0] host_entry_i,
    input  fzo_trib_t               host_trib_i,
    input  logic      [ STAT_W-1:0] host_clear_mask_i,
    output logic                    host_issue_o,
    output logic                    host_done_o,
    output logic      [       31:0] host_rdata_o,

    // sweep slot and protection grant, one lane per cycle
    input  logic      sweep_slot_i,
    input  logic      grant_i,
    output fzo_prot_t event_o,

    // AIS and back-reporting lookups, one cycle after the request
    input  logic                        ais_valid_i,
    input  logic          [ENTRY_W-1:0] ais_entry_i,
    output logic                        ais_o,
    input  logic                        req_valid_i,
    input  logic                        req_take_i,
    input  logic          [ENTRY_W-1:0] req_entry_i,
    output fzo_back_rsp_t               rsp_o,

    output logic [ENTRY_NUM-1:0] leaf_o,
    output logic                 init_busy_o
);

  localparam logic [RUN_W-1:0] RFI_SET_SECONDS = 4'd3;
  localparam logic [RUN_W-1:0] RFI_CLEAR_SECONDS = 4'd10;
  localparam int unsigned SLOT_STRIDE = LANE_NUM * TRIB_PER_STS;

  typedef struct packed {
    logic [KEEP_W-1:0]          defect;
    fzo_prov_t                  prov;
    logic                       present;
    logic                       seen;
    logic                       rdi_seen;
    logic                       sf;
    logic                       sd;
    logic                       exc;
    logic                       deg;
    logic [STAT_W-1:0]          change;
    logic                       sent_sf;
    logic                       sent_sd;
    logic                       rfi;
    logic [RUN_W-1:0]           rfi_run;
    logic                       sdh_deg;
    logic [RUN_W-1:0]           deg_run;
    logic [PM_W-1:0]            ne_sec;
    logic                       sec_tag;
    logic [1:0]                 block_tag;
    logic [1:0][LO_COUNT_W-1:0] ber_count;
    logic [1:0][LO_SUM_W-1:0]   ber_sum;
    logic [1:0]                 ber_state;
    logic                       act_ais;
    logic [1:0]                 act_class;
    logic                       rei_tag;
    fzo_trib_type_e             lo_type;
  } tstate_t;

  localparam int unsigned STATE_W = $bits(tstate_t);

  // ===========================================================================
  // Defect rules
  // ===========================================================================

  function automatic logic server_defect(logic [KEEP_W-1:0] defect);
    return defect[DEF_LP_AIS] | defect[DEF_LP_LOP] | defect[DEF_LP_SRV] | defect[DEF_LP_INIT];
  endfunction

  function automatic logic signal_fail(logic [KEEP_W-1:0] defect, logic nim, logic sdh);
    logic by_mode;
    case ({
      sdh, nim
    })
      2'b10:   by_mode = defect[DEF_LP_UNEQ] | defect[DEF_LP_TIM] | defect[DEF_LP_PLM];
      2'b11:   by_mode = defect[DEF_LP_UNEQ] | defect[DEF_LP_TIM] | defect[DEF_LP_VCAIS];
      2'b00:   by_mode = defect[DEF_LP_PLM];
      default: by_mode = defect[DEF_LP_UNEQ];
    endcase
    return server_defect(defect) | by_mode;
  endfunction

  // RDI-V level of a PT tributary, as sent back
  function automatic logic rdi_level(logic [KEEP_W-1:0] defect, logic nim, logic sdh);
    return !nim && (server_defect(defect) || (sdh && (defect[DEF_LP_UNEQ] || defect[DEF_LP_TIM])));
  endfunction

  // Window steps on the narrower count and sum of a tributary entry. The sum
  // settles at eight counts, so a count of 511 still fits 12 bits.
  function automatic logic [LO_SUM_W-1:0] lo_close(logic [LO_SUM_W-1:0] sum,
                                                   logic [LO_COUNT_W-1:0] count);
    return sum - (sum >> 3) + LO_SUM_W'(count);
  endfunction

  function automatic logic lo_judge(logic [LO_SUM_W-1:0] sum, logic state,
                                    logic [BER_SUM_W-1:0] set, logic [BER_SUM_W-1:0] clear);
    return ber_judge(BER_SUM_W'(sum), state, set, clear);
  endfunction

  function automatic logic [LO_COUNT_W-1:0] lo_add(logic [LO_COUNT_W-1:0] count,
                                                   logic [BER_COUNT_W-1:0] amount);
    logic [BER_COUNT_W:0] sum;
    sum = (BER_COUNT_W + 1)'(count) + (BER_COUNT_W + 1)'(amount);
    return (sum > (BER_COUNT_W + 1)'({LO_COUNT_W{1'b1}})) ? '1 : LO_COUNT_W'(sum);
  endfunction

  // Block timer of a tributary type. A TU-3 has no V5 and takes the VT1.5
  // timer.
  function automatic logic [1:0] size_of(fzo_trib_type_e lo_type);
    return (lo_type == TRIB_TU3) ? 2'd0 : 2'(lo_type);
  endfunction

  function automatic logic [PM_W-1:0] add_sat(logic [PM_W-1:0] base, logic [PM_W-1:0] amount);
    logic [PM_W:0] sum;
    sum = {1'b0, base} + {1'b0, amount};
    return sum[PM_W] ? '1 : sum[PM_W-1:0];
  endfunction

  // ===========================================================================
  // Reset sweep
  // ===========================================================================

  logic               init_busy_q;
  logic [ENTRY_W-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + ENTRY_W'(1);
      if (32'(init_addr_q) == ENTRY_NUM - 1) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = init_busy_q;

  // ===========================================================================
  // Issue: record, host access or sweep
  // ===========================================================================

  logic                       rec_take;
  logic                       host_take;
  logic                       sweep_take;
  logic                       op_take;
  logic                       rec_drop;
  logic      [   ENTRY_W-1:0] rec_entry;
  logic      [   ENTRY_W-1:0] op_entry;
  fzo_trib_t                  op_trib;
  logic      [   ENTRY_W-1:0] sweep_entry_q;
  logic      [SLOT_IDX_W-1:0] sweep_slot_q;
  logic      [  MEMBER_W-1:0] sweep_member_q;
  fzo_trib_t                  sweep_trib;

  assign rec_entry = ENTRY_W'(rec_slot_i) * ENTRY_W'(TRIB_PER_STS) + ENTRY_W'(rec_member_i);
  assign rec_take = rec_valid_i && !init_busy_q;
  assign host_take = host_req_i && !rec_valid_i && !init_busy_q;
  assign sweep_take = sweep_slot_i && !rec_valid_i && !host_req_i && !init_busy_q;
  assign op_take = rec_take || host_take || sweep_take;
  assign host_issue_o = host_take;

  // A record that meets the clear of its slot or group is dropped, because it
  // can still belong to the structure before the change.
  assign rec_drop = slot_clear_i[rec_slot_i] || group_clear_i[rec_slot_i][rec_member_i[4:2]];

  assign sweep_trib = TRIB_W'(sweep_slot_q) * TRIB_W'(SLOT_STRIDE) +
      TRIB_W'(LANE * TRIB_PER_STS) + TRIB_W'(sweep_member_q);

  always_comb begin
    if (rec_valid_i) begin
      op_entry = rec_entry;
      op_trib  = rec_trib_i;
    end else if (host_req_i) begin
      op_entry = host_entry_i;
      op_trib  = host_trib_i;
    end else begin
      op_entry = sweep_entry_q;
      op_trib  = sweep_trib;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_entry_q  <= '0;
      sweep_slot_q   <= '0;
      sweep_member_q <= '0;
    end else if (sweep_take) begin
      if (32'(sweep_entry_q) == ENTRY_NUM - 1) begin
        sweep_entry_q  <= '0;
        sweep_slot_q   <= '0;
        sweep_member_q <= '0;
      end else if (32'(sweep_member_q) == TRIB_PER_STS - 1) begin
        sweep_entry_q  <= sweep_entry_q + ENTRY_W'(1);
        sweep_slot_q   <= sweep_slot_q + SLOT_IDX_W'(1);
        sweep_member_q <= '0;
      end else begin
        sweep_entry_q  <= sweep_entry_q + ENTRY_W'(1);
        sweep_member_q <= sweep_member_q + MEMBER_W'(1);
      end
    end
  end

  logic                                  op_valid_q1;
  logic                                  op_rec_q1;
  logic                                  op_drop_q1;
  logic                                  op_host_q1;
  logic                                  op_write_q1;
  logic                                  op_change_q1;
  logic           [     STAT_W-1:0]      op_clear_mask_q1;
  logic           [    ENTRY_W-1:0]      op_entry_q1;
  fzo_trib_t                             op_trib_q1;
  logic                                  op_sec_q1;
  logic           [   SIZE_NUM-1:0][1:0] op_block_q1;
  logic           [     KEEP_W-1:0]      rec_defect_q1;
  fzo_prov_t                             rec_prov_q1;
  logic           [       PM_W-1:0]      rec_ne_q1;
  logic           [BER_COUNT_W-1:0]      rec_bip_q1;
  logic                                  rec_ais_q1;
  logic           [            1:0]      rec_class_q1;
  logic                                  rec_rei_q1;
  fzo_trib_type_e                        rec_type_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q1 <= 1'b0;
      op_rec_q1   <= 1'b0;
      op_host_q1  <= 1'b0;
    end else begin
      op_valid_q1 <= op_take;
      op_rec_q1   <= rec_take;
      op_host_q1  <= host_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_drop_q1       <= 1'b0;
      op_write_q1      <= 1'b0;
      op_change_q1     <= 1'b0;
      op_clear_mask_q1 <= '0;
      op_entry_q1      <= '0;
      op_trib_q1       <= '0;
      op_sec_q1        <= 1'b0;
      op_block_q1      <= '0;
      rec_defect_q1    <= '0;
      rec_prov_q1      <= '0;
      rec_ne_q1        <= '0;
      rec_bip_q1       <= '0;
      rec_ais_q1       <= 1'b0;
      rec_class_q1     <= '0;
      rec_rei_q1       <= 1'b0;
      rec_type_q1      <= TRIB_VT15;
    end else if (op_take) begin
      op_drop_q1       <= rec_drop;
      op_write_q1      <= host_write_i;
      op_change_q1     <= host_change_i;
      op_clear_mask_q1 <= host_clear_mask_i;
      op_entry_q1      <= op_entry;
      op_trib_q1       <= op_trib;
      op_sec_q1        <= sec_tag_i;
      op_block_q1      <= block_tag_i;
      rec_defect_q1    <= rec_defect_i;
      rec_prov_q1      <= rec_prov_i;
      rec_ne_q1        <= rec_ne_i;
      rec_bip_q1       <= rec_bip_i;
      rec_ais_q1       <= rec_ais_i;
      rec_class_q1     <= rec_class_i;
      rec_rei_q1       <= rec_rei_i;
      rec_type_q1      <= rec_type_i;
    end
  end

  // ===========================================================================
  // Pending clears
  // ===========================================================================

  // A clear marks every entry of its slot or group, and the next visit of
  // each entry applies it.
  logic [ENTRY_NUM-1:0] pending_q;
  logic                 clear_any;

  assign clear_any = (|slot_clear_i) || (|group_clear_i);

  // The visited entry is released first, so a clear in the same cycle stays
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (op_valid_q1 || clear_any) begin
      if (op_valid_q1) begin
        pending_q[op_entry_q1] <= 1'b0;
      end
      for (int unsigned q = 0; q < SLOT_NUM; q++) begin
        if (slot_clear_i[q]) begin
          pending_q[q*TRIB_PER_STS+:TRIB_PER_STS] <= '1;
        end
        for (int unsigned k = 0; k < VT_GRP_NUM; k++) begin
          if (group_clear_i[q][k]) begin
            pending_q[q*TRIB_PER_STS+4*k+:4] <= '1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Update, first stage: clear, second and block close, record
  // ===========================================================================

  // The update runs in two stages after the read. The first owns every field
  // of the word except the detector states, the status, the change bits and
  // the values last sent, which the second stage owns. The action and
  // back-reporting fields are final in the first stage and written to their
  // tables from there, so lookups see a record as early as before. A visit of
  // the entry in the second stage hands its first-stage word to the next
  // visit of the same entry, and its whole word one cycle later, so a record
  // for the same entry in consecutive cycles sees every earlier result.
  logic      [STATE_W-1:0] ram_rdata;
  tstate_t                 base1;
  tstate_t                 word1;
  logic                    cleared1;
  logic                    dropped1;
  logic      [        1:0] closed1;
  logic      [        1:0] size1;
  logic                    pipe_hit1;
  logic                    last_valid_q;
  logic      [ENTRY_W-1:0] last_entry_q;
  tstate_t                 last_word_q;
  logic      [    RUN_W:0] step;
  logic                    tag1;

  logic                    op_valid_q2;
  logic                    op_host_q2;
  logic                    op_write_q2;
  logic                    op_change_q2;
  logic      [ STAT_W-1:0] op_clear_mask_q2;
  logic      [ENTRY_W-1:0] op_entry_q2;
  fzo_trib_t               op_trib_q2;
  tstate_t                 word_q2;
  logic      [ KEEP_W-1:0] old_defect_q2;
  logic                    cleared_q2;
  logic                    dropped_q2;
  logic      [        1:0] closed_q2;
  logic      [        1:0] size_q2;
  logic                    pipe_hit_q2;

  always_comb begin
    if (op_valid_q2 && (op_entry_q2 == op_entry_q1)) begin
      pipe_hit1 = 1'b1;
      base1     = word_q2;
    end else if (last_valid_q && (last_entry_q == op_entry_q1)) begin
      pipe_hit1 = 1'b0;
      base1     = last_word_q;
    end else begin
      pipe_hit1 = 1'b0;
      base1     = tstate_t'(ram_rdata);
    end
  end

  always_comb begin
    word1    = base1;
    step     = '0;
    cleared1 = pending_q[op_entry_q1];
    dropped1 = 1'b0;
    closed1  = '0;
    size1    = size_of(base1.lo_type);

    // channel clear
    if (cleared1) begin
      word1.defect    = '0;
      word1.prov      = '0;
      word1.present   = 1'b0;
      word1.seen      = 1'b0;
      word1.rdi_seen  = 1'b0;
      word1.rfi       = 1'b0;
      word1.rfi_run   = '0;
      word1.sdh_deg   = 1'b0;
      word1.deg_run   = '0;
      word1.ber_count = '0;
      word1.ber_sum   = '0;
      word1.act_ais   = 1'b0;
      word1.act_class = '0;
      word1.rei_tag   = tag1;
      word1.lo_type   = TRIB_VT15;
      size1           = size_of(TRIB_VT15);
    end

    // second close
    if (word1.sec_tag != op_sec_q1) begin
      step = persist_step(word1.deg_run, word1.sdh_deg, word1.ne_sec >= degthr_i, degm_i, degm_i);
      {word1.deg_run, word1.sdh_deg} = step;
      step = persist_step(
        word1.rfi_run,
        word1.rfi,
        word1.rdi_seen || rdi_level(
          word1.defect, word1.prov.nim, sdh_i
        ),
        RFI_SET_SECONDS,
        RFI_CLEAR_SECONDS
      );
      {word1.rfi_run, word1.rfi} = step;
      if (word1.present && !word1.seen && line_live_i) begin
        dropped1      = 1'b1;
        word1.present = 1'b0;
        word1.defect  = '0;
        word1.rfi     = 1'b0;
        word1.rfi_run = '0;
      end
      word1.seen     = 1'b0;
      word1.rdi_seen = 1'b0;
      word1.ne_sec   = '0;
      word1.sec_tag  = op_sec_q1;
    end

    // block close, dEXC in detector 0 and dDEG in detector 1, judged next
    for (int d = 0; d < 2; d++) begin
      if (word1.block_tag[d] != op_block_q1[size1][d]) begin
        closed1[d]         = 1'b1;
        word1.ber_sum[d]   = lo_close(word1.ber_sum[d], word1.ber_count[d]);
        word1.ber_count[d] = '0;
        word1.block_tag[d] = op_block_q1[size1][d];
      end
    end

    // record
    if (op_rec_q1 && !op_drop_q1) begin
      // A new size starts with an empty block on its own timer
      if (rec_type_q1 != word1.lo_type) begin
        word1.lo_type   = rec_type_q1;
        word1.block_tag = op_block_q1[size_of(rec_type_q1)];
        word1.ber_count = '0;
      end
      word1.defect   = rec_defect_q1;
      word1.prov     = rec_prov_q1;
      word1.present  = 1'b1;
      word1.seen     = 1'b1;
      word1.rdi_seen = word1.rdi_seen || rdi_level(rec_defect_q1, rec_prov_q1.nim, sdh_i);
      word1.ne_sec   = add_sat(word1.ne_sec, rec_ne_q1);
      for (int d = 0; d < 2; d++) begin
        word1.ber_count[d] = lo_add(word1.ber_count[d], rec_bip_q1);
      end
      word1.act_ais   = rec_ais_q1;
      word1.act_class = rec_class_q1;
      if (rec_rei_q1) begin
        word1.rei_tag = !tag1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q2 <= 1'b0;
    end else begin
      op_valid_q2 <= op_valid_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_host_q2       <= 1'b0;
      op_write_q2      <= 1'b0;
      op_change_q2     <= 1'b0;
      op_clear_mask_q2 <= '0;
      op_entry_q2      <= '0;
      op_trib_q2       <= '0;
      word_q2          <= '0;
      old_defect_q2    <= '0;
      cleared_q2       <= 1'b0;
      dropped_q2       <= 1'b0;
      closed_q2        <= '0;
      size_q2          <= '0;
      pipe_hit_q2      <= 1'b0;
    end else if (op_valid_q1) begin
      op_host_q2       <= op_host_q1;
      op_write_q2      <= op_write_q1;
      op_change_q2     <= op_change_q1;
      op_clear_mask_q2 <= op_clear_mask_q1;
      op_entry_q2      <= op_entry_q1;
      op_trib_q2       <= op_trib_q1;
      word_q2          <= word1;
      old_defect_q2    <= base1.defect;
      cleared_q2       <= cleared1;
      dropped_q2       <= dropped1;
      closed_q2        <= closed1;
      size_q2          <= size1;
      pipe_hit_q2      <= pipe_hit1;
    end
  end

  // ===========================================================================
  // Update, second stage: judgement, status, change bits, writeback
  // ===========================================================================

  tstate_t              base2;
  tstate_t              update;
  logic    [STAT_W-1:0] old_status;
  logic    [STAT_W-1:0] new_status;
  logic    [STAT_W-1:0] change_set;
  logic                 event_valid;

  // second-stage fields of the visit ahead of this one
  always_comb begin
    base2 = word_q2;
    if (pipe_hit_q2) begin
      base2.ber_state = last_word_q.ber_state;
      base2.exc       = last_word_q.exc;
      base2.deg       = last_word_q.deg;
      base2.sf        = last_word_q.sf;
      base2.sd        = last_word_q.sd;
      base2.change    = last_word_q.change;
      base2.sent_sf   = last_word_q.sent_sf;
      base2.sent_sd   = last_word_q.sent_sd;
    end
  end

  assign old_status = {base2.deg, base2.exc, base2.sd, base2.sf, old_defect_q2};

  always_comb begin
    update      = base2;
    new_status  = '0;
    event_valid = 1'b0;
    change_set  = '0;

    if (cleared_q2) begin
      update.ber_state = '0;
    end

    for (int d = 0; d < 2; d++) begin
      if (closed_q2[d]) begin
        update.ber_state[d] = lo_judge(
          update.ber_sum[d],
          update.ber_state[d],
          ber_rule_i[size_q2][d].set,
          ber_rule_i[size_q2][d].clear
        );
      end
    end

    // status
    update.exc = !sdh_i && update.ber_state[0];
    update.deg = sdh_i ? update.sdh_deg : update.ber_state[1];
    update.sf = update.present &&
        (update.exc || signal_fail(update.defect, update.prov.nim, sdh_i));
    update.sd = update.present && update.deg;
    new_status = {update.deg, update.exc, update.sd, update.sf, update.defect};

    // A clear or an age expiry takes the defects, SF and SD to 0 before the
    // record of the same visit, so a bit that falls and rises again in one
    // visit is still marked.
    if (cleared_q2) begin
      change_set = old_status | new_status;
    end else if (dropped_q2) begin
      change_set[STAT_W-3:0] = old_status[STAT_W-3:0] | new_status[STAT_W-3:0];
      change_set[STAT_W-1:STAT_W-2] = old_status[STAT_W-1:STAT_W-2] ^ new_status[STAT_W-1:STAT_W-2];
    end else begin
      change_set = old_status ^ new_status;
    end

    // change bits, a change in the cycle of its clear stays set
    update.change = update.change &
        ~((op_host_q2 && op_write_q2 && op_change_q2) ? op_clear_mask_q2 : '0);
    update.change = update.change | change_set;

    // protection event
    event_valid = (update.sf != update.sent_sf) || (update.sd != update.sent_sd);
    if (event_valid && grant_i) begin
      update.sent_sf = update.sf;
      update.sent_sd = update.sd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= op_valid_q2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_entry_q <= '0;
      last_word_q  <= '0;
    end else if (op_valid_q2) begin
      last_entry_q <= op_entry_q2;
      last_word_q  <= update;
    end
  end

  fzo_ram_1r1w #(
      .DEPTH(ENTRY_NUM),
      .WIDTH(STATE_W)
  ) u_ram (
      .clk      (clk),
      .rd_en_i  (op_take),
      .rd_addr_i(op_entry),
      .rd_data_o(ram_rdata),
      .wr_en_i  (init_busy_q || op_valid_q2),
      .wr_addr_i(init_busy_q ? init_addr_q : op_entry_q2),
      .wr_data_i(init_busy_q ? '0 : update)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    event_o       = '0;
    event_o.valid = op_valid_q2 && event_valid && grant_i;
    event_o.layer = LAYER_LP;
    event_o.chan  = op_trib_q2;
    event_o.sf    = update.sf;
    event_o.sd    = update.sd;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_done_o  <= 1'b0;
      host_rdata_o <= '0;
    end else begin
      host_done_o <= op_valid_q2 && op_host_q2;
      if (op_valid_q2 && op_host_q2) begin
        if (op_change_q2) begin
          host_rdata_o <= 32'(update.change);
        end else begin
          host_rdata_o <= {
            (32 - STAT_W - 2 - $bits(fzo_prov_t))'(0),
            update.prov,
            update.present,
            update.rfi,
            new_status
          };
        end
      end
    end
  end

  // Interrupt leaves, one entry rewritten per visit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_o <= '0;
    end else if (op_valid_q2) begin
      leaf_o[op_entry_q2] <= |(update.change & mask_i);
    end
  end

  // ===========================================================================
  // Action and back-reporting tables
  // ===========================================================================

  fzo_dcpm_trib_back #(
      .STS_NUM(STS_NUM)
  ) u_back (
      .clk         (clk),
      .rst_n       (rst_n),
      .sdh_i       (sdh_i),
      .init_busy_i (init_busy_q),
      .init_addr_i (init_addr_q),
      .pending_i   (pending_q),
      .wb_valid_i  (op_valid_q1),
      .wb_entry_i  (op_entry_q1),
      .wb_ais_i    (word1.act_ais),
      .wb_class_i  (word1.act_class),
      .wb_rfi_i    (word1.rfi),
      .wb_rei_tag_i(word1.rei_tag),
      .tag_rd_i    (op_take),
      .tag_entry_i (op_entry),
      .tag_o       (tag1),
      .ais_valid_i (ais_valid_i),
      .ais_entry_i (ais_entry_i),
      .ais_o       (ais_o),
      .req_valid_i (req_valid_i),
      .req_take_i  (req_take_i),
      .req_entry_i (req_entry_i),
      .rsp_o       (rsp_o)
  );

endmodule
