// =============================================================================
// fzo_rx_lpi_pos.sv : SPE position, multiframe and structure of one lane
// =============================================================================

module fzo_rx_lpi_pos
  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
  import fzo_rx_lpi_pkg::*;
#(
    parameter  int unsigned STS_NUM  = 192,
    parameter  int unsigned LANE     = 0,
    localparam int unsigned WORD_NUM = STS_NUM / 4,
    localparam int unsigned WORD_IW  = $clog2(WORD_NUM),
    localparam int unsigned HEAD_NUM = STS_NUM / 12,
    localparam int unsigned HEAD_IW  = (HEAD_NUM > 1) ? $clog2(HEAD_NUM) : 1
) (
    input logic clk,
    input logic rst_n,

    // stream byte of this lane, stage 1
    input logic           top_lane_valid_q1_i,
    input fzo_row_t       top_lane_row_q1_i,
    input fzo_col_t       top_lane_col_q1_i,
    input fzo_word_idx_t  top_lane_word_q1_i,
    input fzo_byte_t      top_lane_byte_q1_i,
    input fzo_lane_mark_t top_lane_mark_q1_i,

    // provisioning of this slot and of its STS-3 group head
    output fzo_slot_t   pos_regs_slot_q1_o,
    output fzo_slot_t   pos_regs_head_q1_o,
    input  lpi_struct_t regs_pos_slot_cfg_q1_i,
    // Only the head's mode matters to a member.
    // verilator lint_off UNUSEDSIGNAL
    input  lpi_struct_t regs_pos_head_cfg_q1_i,
    // verilator lint_on UNUSEDSIGNAL

    // byte with its position, stage 2
    output lpi_pos_t pos_lane_byte_q2_o,

    // structure change of one slot, stage 2
    output logic                         pos_all_change_q2_o,
    output fzo_slot_t                    pos_all_slot_q2_o,
    output logic      [  CLR_MASK_W-1:0] pos_all_clr_mask_q2_o,
    output logic      [TRIB_PER_STS-1:0] pos_lane_pend_mask_q2_o,

    output logic pos_regs_lom_change_o,

    // host view
    input  logic        [WORD_IW-1:0] host_word_i,
    output lpi_struct_t               pos_host_act_o,
    output lpi_mf_t                   pos_host_mf_o,
    output logic                      pos_host_any_lom_o
);

  // ===========================================================================
  // Multiframe machine at H4
  // ===========================================================================

  function automatic lpi_mf_t mf_h4(lpi_mf_t mf, logic [1:0] h4);
    lpi_mf_t next_mf;
    logic    in_seq;
    next_mf      = mf;
    in_seq       = (mf.seq != '0) && (h4 == mf.last + 2'd1);
    next_mf.last = h4;
    if (!in_seq) next_mf.seq = MF_SEQ_W'(1);
    else if (mf.seq != MF_SEQ_W'(MF_SEQ_LIMIT)) next_mf.seq = mf.seq + 1'b1;

    if (mf.im) begin
      if (!in_seq) begin
        next_mf.im  = 1'b0;
        next_mf.oom = MF_OOM_W'(1);
      end
    end else if (next_mf.seq == MF_SEQ_W'(MF_SEQ_LIMIT)) begin
      next_mf.im  = 1'b1;
      next_mf.lom = 1'b0;
      next_mf.oom = '0;
    end else begin
      if (mf.oom != MF_OOM_W'(MF_LOM_LIMIT)) next_mf.oom = mf.oom + 1'b1;
      if (next_mf.oom == MF_OOM_W'(MF_LOM_LIMIT)) next_mf.lom = 1'b1;
    end

    next_mf.next = next_mf.im ? h4 : mf.phase + 2'd1;
    return next_mf;
  endfunction

  // ===========================================================================
  // Slot-rotating files
  // ===========================================================================

  typedef struct packed {
    logic     valid;
    fzo_row_t row;
    fzo_col_t col;
    lpi_row_t poh_row;
  } stamp_t;

  lpi_col_t                     col_q     [WORD_NUM];
  lpi_row_t                     row_q     [WORD_NUM];
  logic                         anch_q    [WORD_NUM];
  lpi_struct_t                  act_q     [WORD_NUM];
  lpi_mf_t                      mf_q      [WORD_NUM];
  stamp_t                       stamp_q   [HEAD_NUM];

  // ===========================================================================
  // SPE column
  // ===========================================================================

  // Only the high-order marks are read here
  /* verilator lint_off UNUSEDSIGNAL */
  fzo_lane_mark_t               mark;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [WORD_IW-1:0] word;
  logic           [HEAD_IW-1:0] head;
  logic                         member;
  logic                         stamp_hit;
  logic                         col0;
  logic                         anchored;
  logic                         spe_ok;
  lpi_col_t                     col;
  lpi_row_t                     row;

  assign mark = top_lane_mark_q1_i;
  assign word = WORD_IW'(top_lane_word_q1_i);
  assign head = (HEAD_NUM > 1) ? HEAD_IW'(word) : '0;
  assign member = mark.conc_member;

  // A member of an AU-4 has its column 0 at the line position of the head's
  // POH byte, which passed earlier in the same column.
  assign stamp_hit = member && stamp_q[head].valid && (stamp_q[head].row == top_lane_row_q1_i)
                   && (stamp_q[head].col == top_lane_col_q1_i);
  assign col0 = mark.spe && (mark.hopoh || stamp_hit);
  assign anchored = anch_q[word] || col0;
  assign spe_ok = top_lane_valid_q1_i && mark.spe && anchored;

  always_comb begin
    col = col_q[word];
    row = row_q[word];
    if (mark.hopoh) begin
      col = '0;
      row = mark.poh_row;
    end else if (stamp_hit) begin
      col = '0;
      row = stamp_q[head].poh_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WORD_NUM; i++) begin
        col_q[i]  <= '0;
        row_q[i]  <= '0;
        anch_q[i] <= 1'b0;
      end
    end else if (top_lane_valid_q1_i && mark.spe) begin
      col_q[word]  <= (col == SPE_COL_W'(SPE_COL_NUM - 1)) ? '0 : col + 1'b1;
      row_q[word]  <= row;
      anch_q[word] <= anchored;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HEAD_NUM; i++) begin
        stamp_q[i] <= '0;
      end
    end else if (top_lane_valid_q1_i && mark.spe && mark.hopoh && !member
                 && (word < WORD_IW'(HEAD_NUM))) begin
      stamp_q[head] <= '{
          valid: 1'b1,
          row: top_lane_row_q1_i,
          col: top_lane_col_q1_i,
          poh_row: mark.poh_row
      };
    end
  end

  // ===========================================================================
  // Path of the slot
  // ===========================================================================

  lpi_struct_t       act;
  lpi_mf_t           own_mf;
  /* verilator lint_off UNUSEDSIGNAL */
  lpi_mf_t           path_mf;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              boundary;
  logic              h4_hit;
  logic        [1:0] path_phase;

  assign act = act_q[word];
  assign own_mf = mf_q[word];
  assign path_mf = mode_tug3(act.mode) ? mf_q[WORD_IW'(head)] : own_mf;
  assign boundary = spe_ok && (col == '0) && (row == '0);
  assign h4_hit = spe_ok && mark.hopoh && (mark.poh_row == SPE_ROW_W'(H4_POH_ROW)) && own_mf.run;

  // The head's phase has already rolled when a member reaches its column 0.
  assign path_phase = (boundary && path_mf.run && !(mode_tug3(
      act.mode
  ) && member)) ? path_mf.next : path_mf.phase;

  // ===========================================================================
  // Structure applied at the boundary
  // ===========================================================================

  assign pos_regs_slot_q1_o = SLOT_W'({top_lane_word_q1_i, LANE_W'(LANE)});
  assign pos_regs_head_q1_o = SLOT_W'({head, LANE_W'(LANE)});

  lpi_struct_t                    cfg_gated;
  logic                           apply;
  logic                           change;
  logic                           mode_change;
  logic                           need_mf;
  logic        [  CLR_MASK_W-1:0] clr_mask;
  logic        [TRIB_PER_STS-1:0] pend_mask;

  always_comb begin
    cfg_gated = regs_pos_slot_cfg_q1_i;
    unique case (cfg_gated.mode)
      MODE_VT: if (mark.conc != CONC_1) cfg_gated.mode = MODE_NONE;
      MODE_TU3, MODE_TUG2: begin
        if (mark.conc != CONC_3C || !mode_tug3(regs_pos_head_cfg_q1_i.mode)) begin
          cfg_gated.mode = MODE_NONE;
        end
      end
      default: ;
    endcase
    if (cfg_gated.mode == MODE_NONE || cfg_gated.mode == MODE_TU3) cfg_gated.grp = '0;
  end

  assign apply = boundary && ((act.mode == MODE_NONE) || !path_mf.run || !path_mf.im
                              || (path_phase == 2'd0));
  assign change = apply && (cfg_gated != act);
  assign mode_change = cfg_gated.mode != act.mode;
  assign need_mf = (cfg_gated.mode == MODE_VT) || (mode_tug3(cfg_gated.mode) && !member);

  always_comb begin
    clr_mask  = '0;
    pend_mask = '0;
    if (mode_change) begin
      clr_mask[0] = 1'b1;
      pend_mask   = '1;
    end else begin
      for (int g = 0; g < VT_GRP_NUM; g++) begin
        if (cfg_gated.grp[g] != act.grp[g]) begin
          clr_mask[g+1]     = 1'b1;
          pend_mask[4*g+:4] = 4'hF;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WORD_NUM; i++) begin
        act_q[i] <= '0;
      end
    end else if (change) begin
      act_q[word] <= cfg_gated;
    end
  end

  // ===========================================================================
  // Multiframe machines
  // ===========================================================================

  lpi_mf_t mf_next;
  logic    mf_write;

  always_comb begin
    mf_next  = own_mf;
    mf_write = 1'b0;
    if (h4_hit) begin
      mf_next  = mf_h4(own_mf, top_lane_byte_q1_i[1:0]);
      mf_write = 1'b1;
    end
    if (boundary && own_mf.run) begin
      mf_next.phase = own_mf.next;
      mf_next.next  = own_mf.next + 2'd1;
      mf_write      = 1'b1;
    end
    if (change && mode_change) begin
      mf_next  = need_mf ? MF_START : MF_STOP;
      mf_write = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WORD_NUM; i++) begin
        mf_q[i] <= MF_STOP;
      end
    end else if (mf_write) begin
      mf_q[word] <= mf_next;
    end
  end

  assign pos_regs_lom_change_o = mf_write && (mf_next.lom != own_mf.lom);

  // ===========================================================================
  // Stage 2
  // ===========================================================================

  lpi_pos_t    byte_q2;
  lpi_struct_t act_now;

  assign act_now = change ? cfg_gated : act;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q2                 <= '0;
      pos_all_change_q2_o     <= 1'b0;
      pos_all_slot_q2_o       <= '0;
      pos_all_clr_mask_q2_o   <= '0;
      pos_lane_pend_mask_q2_o <= '0;
    end else begin
      byte_q2 <= '{
          valid: top_lane_valid_q1_i,
          word: top_lane_word_q1_i,
          data: top_lane_byte_q1_i,
          spe: spe_ok,
          col: col,
          row: row,
          act: act_now,
          phase: path_phase,
          im: path_mf.run && path_mf.im,
          lom: path_mf.run && path_mf.lom,
          ho_fail: mark.ho_srv_fail || !(mark.ptr_state == PTR_NORM || mark.ptr_state == PTR_CONC)
      };
      pos_all_change_q2_o <= change;
      pos_all_slot_q2_o <= pos_regs_slot_q1_o;
      pos_all_clr_mask_q2_o <= clr_mask;
      pos_lane_pend_mask_q2_o <= pend_mask;
    end
  end

  assign pos_lane_byte_q2_o = byte_q2;

  // ===========================================================================
  // Host view
  // ===========================================================================

  logic [WORD_NUM-1:0] lom_vec;

  always_comb begin
    for (int i = 0; i < WORD_NUM; i++) begin
      lom_vec[i] = mf_q[i].run && mf_q[i].lom;
    end
  end

  assign pos_host_act_o     = act_q[host_word_i];
  assign pos_host_mf_o      = mf_q[host_word_i];
  assign pos_host_any_lom_o = |lom_vec;

endmodule
