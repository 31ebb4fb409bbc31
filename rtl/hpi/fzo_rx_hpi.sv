// =============================================================================
// fzo_rx_hpi.sv : high-order pointer interpreter
// =============================================================================

module fzo_rx_hpi
  import fzo_pkg::*;
  import fzo_rx_hpi_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic                   clk,
    input logic                   rst_n,
    // The unit reads only the standard bit and counts no time.
    // verilator lint_off UNUSEDSIGNAL
    input fzo_pkg::fzo_cfg_glob_t cfg_glob_i,
    input fzo_pkg::fzo_tick_t     tick_i,
    // verilator lint_on UNUSEDSIGNAL

    // Only LOS and LOF are read
    // verilator lint_off UNUSEDSIGNAL
    input  fzo_pkg::fzo_frm_sts_t frm_hpi_sts_i,
    // verilator lint_on UNUSEDSIGNAL
    input  fzo_pkg::fzo_rx_word_t soh_hpi_word_i,
    output fzo_pkg::fzo_rx_word_t hpi_lpi_word_o,
    output fzo_pkg::fzo_clr_t     hpi_all_clr_o,

    input  fzo_pkg::fzo_win_req_t win_req_i,
    output fzo_pkg::fzo_win_rsp_t win_rsp_o,
    output logic                  init_busy_o,
    output logic                  irq_o
);

  localparam int unsigned GROUP_NUM = STS_NUM / 3;
  localparam int unsigned GROUP_W = $clog2(GROUP_NUM);
  localparam int unsigned SLOT_NUM = STS_NUM / LANE_NUM;
  localparam int unsigned PTR_ROW = 3;
  localparam int unsigned PAY_COL = 3;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  fzo_rx_word_t word_q1;
  logic         h1_q1;
  logic         h2_q1;
  logic         h3_q1;
  logic         pay_q1;
  logic         level_snap;
  logic         fail_snap;
  logic         word_start;

  assign word_start = soh_hpi_word_i.valid && (soh_hpi_word_i.row == ROW_W'(PTR_ROW)) &&
      (soh_hpi_word_i.word_idx == '0);
  assign level_snap = word_start && (soh_hpi_word_i.col == '0);
  assign fail_snap = word_start && (soh_hpi_word_i.col == COL_W'(PAY_COL));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q1 <= '0;
      h1_q1   <= 1'b0;
      h2_q1   <= 1'b0;
      h3_q1   <= 1'b0;
      pay_q1  <= 1'b0;
    end else begin
      word_q1 <= soh_hpi_word_i;
      h1_q1   <= soh_hpi_word_i.mark[0].hptr && (soh_hpi_word_i.mark[0].hptr_idx == 2'd0);
      h2_q1   <= soh_hpi_word_i.mark[0].hptr && (soh_hpi_word_i.mark[0].hptr_idx == 2'd1);
      h3_q1   <= soh_hpi_word_i.mark[0].hptr && (soh_hpi_word_i.mark[0].hptr_idx == 2'd2);
      pay_q1  <= soh_hpi_word_i.col >= COL_W'(PAY_COL);
    end
  end

  // ===========================================================================
  // Structure
  // ===========================================================================

  logic      [  STS_NUM-1:0] ci;
  logic      [GROUP_NUM-1:0] fixed;
  fzo_conc_e [GROUP_NUM-1:0] fixed_level;
  fzo_conc_e [GROUP_NUM-1:0] level_next;
  fzo_conc_e [GROUP_NUM-1:0] level_q;
  fzo_conc_e [GROUP_NUM-1:0] mark_level_q;
  logic                      vote;

  fzo_rx_hpi_struct #(
      .STS_NUM(STS_NUM)
  ) u_struct (
      .clk          (clk),
      .rst_n        (rst_n),
      .ci_i         (ci),
      .fixed_i      (fixed),
      .fixed_level_i(fixed_level),
      .level_o      (level_next)
  );

  // Decisions and SPE marks take the structure at H1, the group marks at
  // position 0, so each group's server fail is read under the structure that
  // collected it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q      <= '{default: CONC_1};
      mark_level_q <= '{default: CONC_1};
    end else begin
      if (level_snap) level_q <= level_next;
      if (fail_snap) mark_level_q <= level_q;
    end
  end

  // LOS and LOF hold every decision of the frame. The framer status leads the
  // stream by the section monitor's latency, which is far inside one row.
  logic hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (level_snap) begin
      hold_q <= frm_hpi_sts_i.los || frm_hpi_sts_i.lof;
    end
  end

  // ===========================================================================
  // Structure-change clears
  // ===========================================================================

  logic     [GROUP_NUM-1:0] clr_pend_q;
  logic     [GROUP_NUM-1:0] clr_pend_next;
  logic     [GROUP_NUM-1:0] clr_first;
  fzo_clr_t                 clr_q;
  fzo_clr_t                 clr_d;

  // Lowest pending group first
  assign clr_first = clr_pend_q & (~clr_pend_q + GROUP_NUM'(1));

  always_comb begin
    clr_d         = '0;
    clr_pend_next = clr_pend_q & ~clr_first;
    for (int g = 0; g < GROUP_NUM; g++) begin
      if (clr_first[g]) begin
        clr_d.valid = 1'b1;
        clr_d.kind  = CLR_STS3;
        clr_d.slot  = fzo_slot_t'(g);
      end
    end
    if (level_snap) begin
      for (int g = 0; g < GROUP_NUM; g++) begin
        if (level_next[g] != level_q[g]) clr_pend_next[g] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_pend_q <= '0;
      clr_q      <= '0;
    end else begin
      clr_pend_q <= clr_pend_next;
      clr_q      <= clr_d;
    end
  end

  assign hpi_all_clr_o = clr_q;

  // ===========================================================================
  // Head table and group server fail
  // ===========================================================================

  logic           [ LANE_NUM-1:0]             head_wr;
  logic           [ LANE_NUM-1:0][STS3_W-1:0] head_wr_idx;
  fzo_hpi_start_t [ LANE_NUM-1:0]             head_wr_data;
  logic           [ LANE_NUM-1:0][STS3_W-1:0] head_rd_idx;
  fzo_hpi_start_t [ LANE_NUM-1:0]             head_rd_data;
  fzo_hpi_start_t                             head_q        [GROUP_NUM];

  logic           [ LANE_NUM-1:0]             group_wr;
  logic           [ LANE_NUM-1:0][STS3_W-1:0] group_wr_idx;
  logic           [ LANE_NUM-1:0]             group_wr_fail;
  logic           [GROUP_NUM-1:0]             group_acc_q;
  logic           [GROUP_NUM-1:0]             group_fail_q;

  // Each entry is written by exactly one lane, the lane of its head slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUP_NUM; g++) head_q[g] <= '0;
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        if (head_wr[l]) head_q[head_wr_idx[l][GROUP_W-1:0]] <= head_wr_data[l];
      end
    end
  end

  // A member in another lane can read its head's start in the cycle in which
  // the head writes it when a lane has fewer than 5 slots, so the write is
  // forwarded there.
  localparam bit HEAD_FWD = (SLOT_NUM < 5);

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      head_rd_data[l] = head_q[head_rd_idx[l][GROUP_W-1:0]];
      for (int w = 0; w < LANE_NUM; w++) begin
        if (HEAD_FWD && head_wr[w] && (head_wr_idx[w] == head_rd_idx[l])) begin
          head_rd_data[l] = head_wr_data[w];
        end
      end
    end
  end

  logic [GROUP_NUM-1:0] group_set;

  always_comb begin
    group_set = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      if (group_wr[l] && group_wr_fail[l]) group_set[group_wr_idx[l][GROUP_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_acc_q  <= '0;
      group_fail_q <= '1;
    end else if (fail_snap) begin
      group_acc_q  <= group_set;
      group_fail_q <= group_acc_q;
    end else begin
      group_acc_q <= group_acc_q | group_set;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  fzo_lane_mark_t [LANE_NUM-1:0] mark_q4;
  logic           [LANE_NUM-1:0] lop_change;
  logic           [LANE_NUM-1:0] ais_change;
  logic           [LANE_NUM-1:0] any_lop;
  logic           [LANE_NUM-1:0] any_ais;
  fzo_slot_t                     host_slot;
  fzo_hpi_rec_t   [LANE_NUM-1:0] host_rec;
  logic           [LANE_NUM-1:0] host_fail;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    logic [SLOT_NUM-1:0] lane_ci;

    fzo_rx_hpi_lane #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .sdh_i          (cfg_glob_i.sdh),
        .vote_i         (vote),
        .hold_i         (hold_q),
        .valid_q1_i     (word_q1.valid),
        .word_idx_q1_i  (word_q1.word_idx),
        .h1_q1_i        (h1_q1),
        .h2_q1_i        (h2_q1),
        .h3_q1_i        (h3_q1),
        .pay_q1_i       (pay_q1),
        .byte_q1_i      (word_q1.data[DATA_W-1-BYTE_W*l-:BYTE_W]),
        .mark_q1_i      (word_q1.mark[l]),
        .level_i        (level_q),
        .mark_level_i   (mark_level_q),
        .fail_snap_i    (fail_snap),
        .group_fail_i   (group_fail_q),
        .head_wr_o      (head_wr[l]),
        .head_wr_idx_o  (head_wr_idx[l]),
        .head_wr_data_o (head_wr_data[l]),
        .head_rd_idx_o  (head_rd_idx[l]),
        .head_rd_data_i (head_rd_data[l]),
        .group_wr_o     (group_wr[l]),
        .group_wr_idx_o (group_wr_idx[l]),
        .group_wr_fail_o(group_wr_fail[l]),
        .ci_o           (lane_ci),
        .lop_change_o   (lop_change[l]),
        .ais_change_o   (ais_change[l]),
        .any_lop_o      (any_lop[l]),
        .any_ais_o      (any_ais[l]),
        .host_idx_i     (fzo_word_idx_t'(host_slot >> LANE_W)),
        .host_rec_o     (host_rec[l]),
        .host_fail_o    (host_fail[l]),
        .mark_q4_o      (mark_q4[l])
    );

    for (genvar i = 0; i < SLOT_NUM; i++) begin : g_ci
      assign ci[i*LANE_NUM+l] = lane_ci[i];
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  fzo_rx_word_t word_q2;
  fzo_rx_word_t word_q3;
  fzo_rx_word_t word_q4;
  fzo_rx_word_t word_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q2 <= '0;
      word_q3 <= '0;
      word_q4 <= '0;
      word_q5 <= '0;
    end else begin
      word_q2      <= word_q1;
      word_q3      <= word_q2;
      word_q4      <= word_q3;
      word_q5      <= word_q4;
      word_q5.mark <= mark_q4;
    end
  end

  assign hpi_lpi_word_o = word_q5;

  // ===========================================================================
  // Host
  // ===========================================================================

  // Only the level and head of the role are read
  // verilator lint_off UNUSEDSIGNAL
  fzo_hpi_role_t host_role;
  // verilator lint_on UNUSEDSIGNAL
  // Only the reported fields of the record are read
  // verilator lint_off UNUSEDSIGNAL
  fzo_hpi_rec_t  host_sel;
  // verilator lint_on UNUSEDSIGNAL
  fzo_data_t     host_data;
  logic          host_group_fail;

  fzo_rx_hpi_role #(
      .STS_NUM(STS_NUM)
  ) u_host_role (
      .slot_i (host_slot),
      .level_i(mark_level_q[host_slot[GROUP_W-1:0]]),
      .role_o (host_role)
  );

  always_comb begin
    host_sel = host_rec[host_slot[LANE_W-1:0]];
    host_group_fail = (host_role.level == CONC_1) ? host_fail[host_slot[LANE_W-1:0]] :
        group_fail_q[host_role.head[GROUP_W-1:0]];
    host_data = '0;
    host_data[9:0] = host_sel.off;
    host_data[12:10] = host_sel.state;
    host_data[15:13] = level_q[host_slot[GROUP_W-1:0]];
    host_data[16] = host_sel.member;
    host_data[17] = host_sel.ci;
    host_data[18] = host_group_fail;
  end

  fzo_rx_hpi_regs #(
      .STS_NUM(STS_NUM)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .win_req_i       (win_req_i),
      .win_rsp_o       (win_rsp_o),
      .vote_o          (vote),
      .fixed_o         (fixed),
      .fixed_level_o   (fixed_level),
      .host_slot_o     (host_slot),
      .host_slot_data_i(host_data),
      .lop_change_i    (|lop_change),
      .ais_change_i    (|ais_change),
      .any_lop_i       (|any_lop),
      .any_ais_i       (|any_ais),
      .irq_o           (irq_o)
  );

  assign init_busy_o = 1'b0;

endmodule
