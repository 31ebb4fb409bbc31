// =============================================================================
// fzo_rx_hpi_lane.sv : pointer machines and SPE marks of one lane
// =============================================================================

module fzo_rx_hpi_lane
  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
  import fzo_rx_hpi_pkg::*;
#(
    parameter int unsigned STS_NUM   = 192,
    parameter int unsigned LANE      = 0,
    parameter int unsigned GROUP_NUM = STS_NUM / 3,
    parameter int unsigned SLOT_NUM  = STS_NUM / LANE_NUM
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,
    input logic vote_i,
    input logic hold_i,

    // Stage 1 byte
    input logic           valid_q1_i,
    // The 48-slot build uses only the low bits of the word index.
    // verilator lint_off UNUSEDSIGNAL
    input fzo_word_idx_t  word_idx_q1_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic           h1_q1_i,
    input logic           h2_q1_i,
    input logic           h3_q1_i,
    input logic           pay_q1_i,
    input fzo_byte_t      byte_q1_i,
    input fzo_lane_mark_t mark_q1_i,

    // Structure and server fail tables
    input fzo_conc_e [GROUP_NUM-1:0] level_i,
    input fzo_conc_e [GROUP_NUM-1:0] mark_level_i,
    input logic                      fail_snap_i,
    input logic      [GROUP_NUM-1:0] group_fail_i,

    output logic                        head_wr_o,
    output logic           [STS3_W-1:0] head_wr_idx_o,
    output fzo_hpi_start_t              head_wr_data_o,
    output logic           [STS3_W-1:0] head_rd_idx_o,
    input  fzo_hpi_start_t              head_rd_data_i,

    output logic              group_wr_o,
    output logic [STS3_W-1:0] group_wr_idx_o,
    output logic              group_wr_fail_o,

    output logic [SLOT_NUM-1:0] ci_o,
    output logic                lop_change_o,
    output logic                ais_change_o,
    output logic                any_lop_o,
    output logic                any_ais_o,

    // verilator lint_off UNUSEDSIGNAL
    input  fzo_word_idx_t host_idx_i,
    // verilator lint_on UNUSEDSIGNAL
    output fzo_hpi_rec_t  host_rec_o,
    output logic          host_fail_o,

    output fzo_lane_mark_t mark_q4_o
);

  localparam int unsigned IDX_W = $clog2(SLOT_NUM);
  localparam int unsigned GROUP_W = $clog2(GROUP_NUM);

  // The start of a pointer frame is written 4 cycles after H2. With fewer
  // than 5 slots in a lane the H3 of the slot can be read before that, so the
  // write is forwarded to the H3 in stages 1 and 2.
  localparam bit START_FWD = (SLOT_NUM < 5);

  typedef logic [IDX_W-1:0] idx_t;

  function automatic fzo_slot_t slot_of(idx_t idx);
    return fzo_slot_t'(idx) * fzo_slot_t'(LANE_NUM) + fzo_slot_t'(LANE);
  endfunction

  // ===========================================================================
  // Slot files
  // ===========================================================================

  fzo_hpi_rec_t   rec_q         [SLOT_NUM];
  fzo_byte_t      h1_q          [SLOT_NUM];
  fzo_hpi_pos_t   pos_q         [SLOT_NUM];
  fzo_hpi_start_t start_q       [SLOT_NUM];
  logic           fail_acc_q    [SLOT_NUM];
  logic           fail_q        [SLOT_NUM];

  logic           rec_wr;
  idx_t           rec_wr_idx;
  fzo_hpi_rec_t   rec_wr_data;
  logic           pos_wr;
  idx_t           pos_wr_idx;
  fzo_hpi_pos_t   pos_wr_data;
  logic           start_wr;
  idx_t           start_wr_idx;
  fzo_hpi_start_t start_wr_data;
  logic           fail_wr;
  logic           fail_wr_data;

  // ===========================================================================
  // Stage 1: role and file reads
  // ===========================================================================

  idx_t           idx_q1;
  fzo_slot_t      slot_q1;
  fzo_hpi_role_t  role_q1;
  fzo_hpi_role_t  mark_role_q1;
  logic           fail_q1;

  assign idx_q1  = idx_t'(word_idx_q1_i);
  assign slot_q1 = slot_of(idx_q1);

  fzo_rx_hpi_role #(
      .STS_NUM(STS_NUM)
  ) u_role (
      .slot_i (slot_q1),
      .level_i(level_i[slot_q1[GROUP_W-1:0]]),
      .role_o (role_q1)
  );

  fzo_rx_hpi_role #(
      .STS_NUM(STS_NUM)
  ) u_mark_role (
      .slot_i (slot_q1),
      .level_i(mark_level_i[slot_q1[GROUP_W-1:0]]),
      .role_o (mark_role_q1)
  );

  assign fail_q1 = (mark_role_q1.level == CONC_1) ? fail_q[idx_q1] :
      group_fail_i[mark_role_q1.head[GROUP_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOT_NUM; i++) h1_q[i] <= '0;
    end else if (valid_q1_i && h1_q1_i) begin
      h1_q[idx_q1] <= byte_q1_i;
    end
  end

  // Stage 2 registers
  logic           valid_q2;
  logic           h2_q2;
  logic           h3_q2;
  logic           pay_q2;
  idx_t           idx_q2;
  fzo_slot_t      slot_q2;
  fzo_byte_t      byte_q2;
  fzo_byte_t      h1_byte_q2;
  fzo_lane_mark_t mark_q2;
  fzo_hpi_role_t  role_q2;
  fzo_hpi_role_t  mark_role_q2;
  fzo_hpi_rec_t   rec_q2;
  fzo_hpi_pos_t   pos_q2;
  fzo_hpi_start_t own_start_q2;
  logic           fail_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      h2_q2    <= 1'b0;
      h3_q2    <= 1'b0;
      pay_q2   <= 1'b0;
    end else begin
      valid_q2 <= valid_q1_i;
      h2_q2    <= valid_q1_i && h2_q1_i;
      h3_q2    <= valid_q1_i && h3_q1_i;
      pay_q2   <= valid_q1_i && pay_q1_i;
    end
  end

  // Start written in this cycle
  logic start_fwd_q1;
  logic start_fwd_q2;

  assign start_fwd_q1 = START_FWD && start_wr && (start_wr_idx == idx_q1);
  assign start_fwd_q2 = START_FWD && start_wr && (start_wr_idx == idx_q2);

  always_ff @(posedge clk) begin
    idx_q2       <= idx_q1;
    slot_q2      <= slot_q1;
    byte_q2      <= byte_q1_i;
    h1_byte_q2   <= h1_q[idx_q1];
    mark_q2      <= mark_q1_i;
    role_q2      <= role_q1;
    mark_role_q2 <= mark_role_q1;
    rec_q2       <= rec_q[idx_q1];
    pos_q2       <= pos_q[idx_q1];
    own_start_q2 <= start_fwd_q1 ? start_wr_data : start_q[idx_q1];
    fail_q2      <= fail_q1;
  end

  // ===========================================================================
  // Stage 2: pointer indication and frame start source
  // ===========================================================================

  fzo_hpi_rec_t rec_clear_q2;
  fzo_ptr_ind_e ind_q2;
  fzo_hpi_off_t rx_off_q2;
  logic         head_valid_q2;
  logic         conc_q2;
  fzo_hpi_off_t off_inc_q2;
  fzo_hpi_off_t off_dec_q2;

  fzo_ptr_class #(
      .OFF_W  (OFF_W),
      .CONC_EN(1'b1),
      .rec_t  (fzo_hpi_rec_t)
  ) u_class (
      .rec_i       (rec_q2),
      .member_i    (role_q2.member),
      .ptr1_i      (h1_byte_q2),
      .ptr2_i      (byte_q2),
      .off_max_i   (OFF_W'(OFF_MAX)),
      .ss_i        (2'b00),
      .ss_check_i  (1'b0),
      .vote_i      (vote_i),
      .rec_o       (rec_clear_q2),
      .ind_o       (ind_q2),
      .rx_off_o    (rx_off_q2),
      .head_valid_o(head_valid_q2),
      .conc_o      (conc_q2),
      .off_inc_o   (off_inc_q2),
      .off_dec_o   (off_dec_q2)
  );

  assign head_rd_idx_o = role_q2.head;

  // Stage 3 registers
  logic           valid_q3;
  logic           h2_q3;
  logic           h3_q3;
  logic           pay_q3;
  idx_t           idx_q3;
  fzo_slot_t      slot_q3;
  fzo_lane_mark_t mark_q3;
  // The path of the decision role is not needed
  // verilator lint_off UNUSEDSIGNAL
  fzo_hpi_role_t  role_q3;
  // verilator lint_on UNUSEDSIGNAL
  // Only level, member and path of the mark role are used
  // verilator lint_off UNUSEDSIGNAL
  fzo_hpi_role_t  mark_role_q3;
  // verilator lint_on UNUSEDSIGNAL
  fzo_ptr_state_e state_q3;
  fzo_hpi_rec_t   rec_q3;
  fzo_ptr_ind_e   ind_q3;
  fzo_hpi_off_t   rx_off_q3;
  logic           head_valid_q3;
  logic           conc_q3;
  fzo_hpi_off_t   off_inc_q3;
  fzo_hpi_off_t   off_dec_q3;
  fzo_hpi_pos_t   pos_q3;
  fzo_hpi_start_t start_q3;
  logic           fail_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
      h2_q3    <= 1'b0;
      h3_q3    <= 1'b0;
      pay_q3   <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
      h2_q3    <= h2_q2;
      h3_q3    <= h3_q2;
      pay_q3   <= pay_q2;
    end
  end

  always_ff @(posedge clk) begin
    idx_q3        <= idx_q2;
    slot_q3       <= slot_q2;
    mark_q3       <= mark_q2;
    role_q3       <= role_q2;
    mark_role_q3  <= mark_role_q2;
    state_q3      <= rec_q2.state;
    rec_q3        <= rec_clear_q2;
    ind_q3        <= ind_q2;
    rx_off_q3     <= rx_off_q2;
    head_valid_q3 <= head_valid_q2;
    conc_q3       <= conc_q2;
    off_inc_q3    <= off_inc_q2;
    off_dec_q3    <= off_dec_q2;
    pos_q3        <= pos_q2;
    if (role_q2.member) begin
      start_q3 <= head_rd_data_i;
    end else if (start_fwd_q2) begin
      start_q3 <= start_wr_data;
    end else begin
      start_q3 <= own_start_q2;
    end
    fail_q3 <= fail_q2;
  end

  // ===========================================================================
  // Stage 3: decision
  // ===========================================================================

  fzo_hpi_rec_t rec_next_q3;
  logic         inc_q3;
  logic         dec_q3;
  logic         ndf_q3;
  logic         dec_fail_q3;

  fzo_ptr_fsm #(
      .OFF_W  (OFF_W),
      .CONC_EN(1'b1),
      .rec_t  (fzo_hpi_rec_t)
  ) u_fsm (
      .rec_i       (rec_q3),
      .ind_i       (ind_q3),
      .rx_off_i    (rx_off_q3),
      .head_valid_i(head_valid_q3),
      .conc_i      (conc_q3),
      .off_inc_i   (off_inc_q3),
      .off_dec_i   (off_dec_q3),
      .sdh_i       (sdh_i),
      .rec_o       (rec_next_q3),
      .inc_o       (inc_q3),
      .dec_o       (dec_q3),
      .ndf_o       (ndf_q3),
      .fail_o      (dec_fail_q3)
  );

  // Held frame: AIS with the offset and indicator kept, no events
  fzo_hpi_rec_t rec_held_q3;
  fzo_hpi_rec_t rec_done_q3;
  logic         fail_done_q3;
  logic         inc_done_q3;
  logic         dec_done_q3;
  logic         ndf_done_q3;

  always_comb begin
    rec_held_q3        = REC_RESET;
    rec_held_q3.state  = rec_q3.member ? PTR_AISC : PTR_AIS;
    rec_held_q3.off    = rec_q3.off;
    rec_held_q3.cand   = rec_q3.cand;
    rec_held_q3.ci     = rec_q3.ci;
    rec_held_q3.member = rec_q3.member;
  end

  assign rec_done_q3     = hold_i ? rec_held_q3 : rec_next_q3;
  assign fail_done_q3    = hold_i || dec_fail_q3;
  assign inc_done_q3     = !hold_i && inc_q3;
  assign dec_done_q3     = !hold_i && dec_q3;
  assign ndf_done_q3     = !hold_i && ndf_q3;

  assign rec_wr          = h2_q3;
  assign rec_wr_idx      = idx_q3;
  assign rec_wr_data     = rec_done_q3;
  assign fail_wr         = h2_q3;
  assign fail_wr_data    = fail_done_q3;

  assign group_wr_o      = h2_q3 && (role_q3.level != CONC_1);
  assign group_wr_idx_o  = role_q3.head;
  assign group_wr_fail_o = fail_done_q3;

  assign lop_change_o    = h2_q3 && (is_lop(state_q3) != is_lop(rec_done_q3.state));
  assign ais_change_o    = h2_q3 && (is_ais(state_q3) != is_ais(rec_done_q3.state));

  // ===========================================================================
  // Stage 3: SPE position and marks
  // ===========================================================================

  function automatic fzo_hpi_pos_t advance(fzo_hpi_row_t row, fzo_hpi_col_t col);
    fzo_hpi_pos_t result;
    result.stuff = 1'b0;
    if (col == SPE_COL_W'(SPE_COL_NUM - 1)) begin
      result.col = '0;
      result.row = (row == SPE_ROW_W'(SPE_ROW_NUM - 1)) ? '0 : row + 1'b1;
    end else begin
      result.col = col + 1'b1;
      result.row = row;
    end
    return result;
  endfunction

  fzo_hpi_pos_t here_q3;
  logic         spe_q3;
  logic         stuff_q3;

  always_comb begin
    here_q3     = pos_q3;
    spe_q3      = 1'b0;
    stuff_q3    = 1'b0;
    pos_wr      = 1'b0;
    pos_wr_data = pos_q3;
    if (h3_q3) begin
      here_q3.row       = start_q3.row;
      here_q3.col       = start_q3.col;
      here_q3.stuff     = 1'b0;
      spe_q3            = start_q3.dec;
      pos_wr            = 1'b1;
      pos_wr_data       = start_q3.dec ? advance(here_q3.row, here_q3.col) : here_q3;
      pos_wr_data.stuff = start_q3.inc;
    end else if (pay_q3) begin
      spe_q3      = !pos_q3.stuff;
      stuff_q3    = pos_q3.stuff;
      pos_wr      = 1'b1;
      pos_wr_data = advance(pos_q3.row, pos_q3.col);
    end
  end

  assign pos_wr_idx = idx_q3;

  fzo_lane_mark_t mark_d;
  logic           head_q3;
  logic           poh_q3;

  assign head_q3 = !role_q3.member;
  assign poh_q3  = spe_q3 && head_q3 && (here_q3.col == '0);

  always_comb begin
    mark_d         = mark_q3;
    mark_d.spe     = spe_q3;
    mark_d.hoj1    = poh_q3 && (here_q3.row == '0);
    mark_d.hopoh   = poh_q3;
    mark_d.poh_row = poh_q3 ? here_q3.row : '0;
    if (role_q3.level == CONC_1) begin
      mark_d.fstuff = spe_q3 && ((here_q3.col == SPE_COL_W'(STUFF_COL_A)) ||
                                 (here_q3.col == SPE_COL_W'(STUFF_COL_B)));
    end else begin
      mark_d.fstuff = spe_q3 && role_q3.fstuff && (here_q3.col == '0);
    end
    mark_d.h3_data     = h3_q3 && start_q3.dec;
    mark_d.pj_stuff    = stuff_q3;
    mark_d.ptr_state   = state_q3;
    mark_d.conc        = mark_role_q3.level;
    mark_d.conc_member = mark_role_q3.member;
    mark_d.ptr_inc     = h3_q3 && head_q3 && start_q3.inc;
    mark_d.ptr_dec     = h3_q3 && head_q3 && start_q3.dec;
    mark_d.ptr_ndf     = h3_q3 && head_q3 && start_q3.ndf;
    mark_d.path        = mark_role_q3.path;
    mark_d.ho_srv_fail = mark_q3.ho_srv_fail || fail_q3;
    if (!valid_q3) mark_d = mark_q3;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q4_o <= '0;
    end else begin
      mark_q4_o <= mark_d;
    end
  end

  // ===========================================================================
  // Stages 4 and 5: start of the next pointer frame
  // ===========================================================================

  // The first SPE index of the pointer frame is (-base) mod 783 with base the
  // new offset, plus one when H3 carries data. Base is split into 87*q + r by
  // nine parallel compares instead of a divider.
  localparam int unsigned BASE_W = OFF_W + 1;
  localparam int unsigned Q_NUM = SPE_ROW_NUM;

  logic                      start_v_q4;
  idx_t                      idx_q4;
  // Slots above the head table range are never heads
  // verilator lint_off UNUSEDSIGNAL
  fzo_slot_t                 slot_q4;
  // verilator lint_on UNUSEDSIGNAL
  logic                      head_slot_q4;
  fzo_hpi_off_t              off_q4;
  logic         [BASE_W-1:0] base_q4;
  logic                      inc_q4;
  logic                      dec_q4;
  logic                      ndf_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_v_q4 <= 1'b0;
    end else begin
      start_v_q4 <= h2_q3;
    end
  end

  always_ff @(posedge clk) begin
    idx_q4       <= idx_q3;
    slot_q4      <= slot_q3;
    head_slot_q4 <= slot_q3 < fzo_slot_t'(GROUP_NUM);
    off_q4       <= rec_done_q3.off;
    inc_q4       <= inc_done_q3;
    dec_q4       <= dec_done_q3;
    ndf_q4       <= ndf_done_q3;
  end

  logic [       3:0] quot_q4;
  logic [BASE_W-1:0] rem_q4;

  assign base_q4 = BASE_W'(off_q4) + BASE_W'(dec_q4);

  always_comb begin
    quot_q4 = '0;
    rem_q4  = base_q4;
    for (int k = 1; k <= Q_NUM; k++) begin
      if (base_q4 >= BASE_W'(k * SPE_COL_NUM)) begin
        quot_q4 = 4'(k);
        rem_q4  = base_q4 - BASE_W'(k * SPE_COL_NUM);
      end
    end
  end

  logic              start_v_q5;
  idx_t              idx_q5;
  logic              head_slot_q5;
  logic [STS3_W-1:0] head_idx_q5;
  logic [       3:0] quot_q5;
  logic [BASE_W-1:0] rem_q5;
  logic              inc_q5;
  logic              dec_q5;
  logic              ndf_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_v_q5 <= 1'b0;
    end else begin
      start_v_q5 <= start_v_q4;
    end
  end

  always_ff @(posedge clk) begin
    idx_q5       <= idx_q4;
    head_idx_q5  <= STS3_W'(slot_q4);
    head_slot_q5 <= head_slot_q4;
    quot_q5      <= quot_q4;
    rem_q5       <= rem_q4;
    inc_q5       <= inc_q4;
    dec_q5       <= dec_q4;
    ndf_q5       <= ndf_q4;
  end

  always_comb begin
    start_wr_data.inc = inc_q5;
    start_wr_data.dec = dec_q5;
    start_wr_data.ndf = ndf_q5;
    if (rem_q5 == '0) begin
      start_wr_data.col = '0;
      start_wr_data.row = (quot_q5 == '0) ? '0 : SPE_ROW_W'(SPE_ROW_NUM) - quot_q5;
    end else begin
      start_wr_data.col = SPE_COL_W'(SPE_COL_NUM) - SPE_COL_W'(rem_q5);
      start_wr_data.row = SPE_ROW_W'(SPE_ROW_NUM - 1) - quot_q5;
    end
  end

  assign start_wr       = start_v_q5;
  assign start_wr_idx   = idx_q5;
  assign head_wr_o      = start_v_q5 && head_slot_q5;
  assign head_wr_idx_o  = head_idx_q5;
  assign head_wr_data_o = start_wr_data;

  // ===========================================================================
  // File writes
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOT_NUM; i++) rec_q[i] <= REC_RESET;
    end else if (rec_wr) begin
      rec_q[rec_wr_idx] <= rec_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOT_NUM; i++) pos_q[i] <= '0;
    end else if (pos_wr) begin
      pos_q[pos_wr_idx] <= pos_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOT_NUM; i++) start_q[i] <= '0;
    end else if (start_wr) begin
      start_q[start_wr_idx] <= start_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOT_NUM; i++) fail_acc_q[i] <= 1'b1;
    end else if (fail_wr) begin
      fail_acc_q[rec_wr_idx] <= fail_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOT_NUM; i++) fail_q[i] <= 1'b1;
    end else if (fail_snap_i) begin
      fail_q <= fail_acc_q;
    end
  end

  // ===========================================================================
  // Summaries and host read
  // ===========================================================================

  logic any_lop_d;
  logic any_ais_d;

  always_comb begin
    any_lop_d = 1'b0;
    any_ais_d = 1'b0;
    for (int i = 0; i < SLOT_NUM; i++) begin
      ci_o[i]   = rec_q[i].ci;
      any_lop_d = any_lop_d | is_lop(rec_q[i].state);
      any_ais_d = any_ais_d | is_ais(rec_q[i].state);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_lop_o <= 1'b1;
      any_ais_o <= 1'b0;
    end else begin
      any_lop_o <= any_lop_d;
      any_ais_o <= any_ais_d;
    end
  end

  assign host_rec_o  = rec_q[idx_t'(host_idx_i)];
  assign host_fail_o = fail_q[idx_t'(host_idx_i)];

endmodule
