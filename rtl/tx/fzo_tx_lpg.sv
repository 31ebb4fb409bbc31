// =============================================================================
// fzo_tx_lpg.sv : low-order pointer and path overhead generator
// =============================================================================

module fzo_tx_lpg
  import fzo_pkg::*;
  import fzo_tx_lpg_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic          clk,
    input logic          rst_n,
    input fzo_cfg_glob_t cfg_glob_i,
    input fzo_tick_t     tick_i,

    input fzo_clr_t lpi_clr_i,
    input fzo_clr_t hpi_clr_i,

    input  fzo_tx_word_t lpi_lpg_word_i,
    output fzo_tx_word_t lpg_hptr_word_o,

    output fzo_back_req_t [LANE_NUM-1:0] tx_dcpm_trib_req_o,
    input  fzo_back_rsp_t [LANE_NUM-1:0] dcpm_tx_trib_rsp_i,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o,
    output logic         irq_o
);

  localparam int unsigned LAT = 5;
  localparam int unsigned WORDS = STS_NUM / LANE_NUM;
  localparam int unsigned MEM_DEPTH = WORDS * 32;
  localparam int unsigned MEM_AW = $clog2(MEM_DEPTH);
  localparam int unsigned WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned REC_DEPTH = WORDS * TRIB_PER_STS;
  localparam int unsigned REC_AW = $clog2(REC_DEPTH);
  localparam int unsigned TRACE_DEPTH = REC_DEPTH * 4;
  localparam int unsigned TRACE_AW = $clog2(TRACE_DEPTH);
  localparam int unsigned CFG_W = 16;
  localparam logic [CFG_W-1:0] CFG_MASK = 16'hFF7F;
  localparam int unsigned TRACE_ROW_W = 64;
  localparam int unsigned MSG_LEN = 16;
  localparam int unsigned CRC_W = 7;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned K_NUM = TRIB_PER_STS;
  localparam int unsigned PJC_W = 12;
  localparam int unsigned PJC_NUM = 4;
  localparam int unsigned DIFF_W = 13;

  // Register offsets
  localparam logic [14:0] REG_STATUS = 15'h0000;
  localparam logic [14:0] REG_IRQ_CHG = 15'h0001;
  localparam logic [14:0] REG_IRQ_MASK = 15'h0002;
  localparam logic [14:0] REG_MARK_COUNT = 15'h0003;
  localparam logic [14:0] REG_J2_MSG = 15'h0004;
  localparam logic [14:0] REG_J2_COMMIT = 15'h0008;
  localparam logic [14:0] DIFF_BASE = 15'h0800;

  // Tables by address bits 14:13
  localparam logic [1:0] AREA_LOW = 2'd0;
  localparam logic [1:0] AREA_GEN = 2'd1;
  localparam logic [1:0] AREA_TRIB = 2'd2;
  localparam logic [1:0] AREA_ADD = 2'd3;

  // Counters of one entry, index order of the count table
  localparam int unsigned PJC_GEN_INC = 3;
  localparam int unsigned PJC_GEN_DEC = 2;
  localparam int unsigned PJC_ADD_INC = 1;
  localparam int unsigned PJC_ADD_DEC = 0;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  // The trace memory is the deepest, the configuration memory is written
  // again as the low address bits wrap
  logic                sweep_q;
  logic [TRACE_AW-1:0] sweep_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (32'(sweep_addr_q) == TRACE_DEPTH - 1) begin
        sweep_q <= 1'b0;
      end
    end
  end


  // ===========================================================================
  // Word delay beside the lanes
  // ===========================================================================

  fzo_tx_word_t                word_q        [LAT];
  fzo_byte_t    [LANE_NUM-1:0] lane_data;
  lpg_mark_t    [LANE_NUM-1:0] lane_mark;
  logic         [LANE_NUM-1:0] lane_mark_err;
  logic         [LANE_NUM-1:0] lane_cfg_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT; i++) begin
        word_q[i] <= '0;
      end
    end else begin
      word_q[0] <= lpi_lpg_word_i;
      for (int i = 1; i < LAT; i++) begin
        word_q[i] <= word_q[i-1];
      end
    end
  end

  always_comb begin
    lpg_hptr_word_o = word_q[LAT-1];
    for (int l = 0; l < LANE_NUM; l++) begin
      lpg_hptr_word_o.data[DATA_W-1-8*l-:8] = lane_data[l];
      lpg_hptr_word_o.tx[l].lo_ais          = lane_mark[l].lo_ais;
      lpg_hptr_word_o.tx[l].lo_uneq         = lane_mark[l].lo_uneq;
      if (lane_mark[l].own) begin
        lpg_hptr_word_o.mark[l].vt_spe   = lane_mark[l].vt_spe;
        lpg_hptr_word_o.mark[l].lo_start = lane_mark[l].lo_start;
        lpg_hptr_word_o.mark[l].lopoh    = lane_mark[l].lopoh;
        lpg_hptr_word_o.mark[l].poh_row  = lane_mark[l].poh_row;
      end
    end
  end

  // ===========================================================================
  // Host access state
  // ===========================================================================

  typedef enum logic [2:0] {
    HOST_IDLE = 3'd0,
    HOST_EXEC = 3'd1,
    HOST_READ = 3'd2,
    HOST_DONE = 3'd3,
    HOST_ROW0 = 3'd4,
    HOST_ROW1 = 3'd5,
    HOST_ARM  = 3'd6,
    HOST_SEL  = 3'd7
  } host_state_e;

  host_state_e                host_state_q;
  logic                       host_write_q;
  logic        [        14:0] host_addr_q;
  fzo_data_t                  host_wdata_q;
  logic                       ack_q;
  logic                       err_q;
  fzo_data_t                  rdata_q;
  logic                       trib_sel;
  logic                       pjc_sel;
  logic        [        12:0] table_offset;
  logic        [         7:0] trib_slot;
  logic        [         4:0] trib_k;
  logic        [  LANE_W-1:0] trib_lane;
  logic        [  MEM_AW-1:0] trib_addr;
  logic                       trib_ok;
  logic                       reg_ok;
  logic        [LANE_NUM-1:0] host_rd;
  logic        [LANE_NUM-1:0] cfg_wr;
  logic        [   CFG_W-1:0] host_rdata   [LANE_NUM];

  assign trib_sel = host_addr_q[14:13] == AREA_TRIB;
  assign pjc_sel = (host_addr_q[14:13] == AREA_GEN) || (host_addr_q[14:13] == AREA_ADD) ||
      ((host_addr_q[14:13] == AREA_LOW) && (host_addr_q >= DIFF_BASE));
  assign table_offset = (host_addr_q[14:13] == AREA_LOW) ? 13'(host_addr_q - DIFF_BASE) :
      host_addr_q[12:0];
  assign trib_slot = table_offset[12:5];
  assign trib_k = table_offset[4:0];
  assign trib_lane = trib_slot[LANE_W-1:0];
  assign trib_addr = MEM_AW'({trib_slot[7:LANE_W], trib_k});
  assign trib_ok = (trib_sel || pjc_sel) && (32'(trib_slot) < STS_NUM) && (32'(trib_k) < K_NUM);
  assign reg_ok = host_addr_q <= REG_J2_COMMIT;

  always_comb begin
    host_rd = '0;
    cfg_wr  = '0;
    if ((host_state_q == HOST_EXEC) && trib_sel && trib_ok && !sweep_q) begin
      if (!lane_cfg_busy[trib_lane]) begin
        cfg_wr[trib_lane]  = host_write_q;
        host_rd[trib_lane] = !host_write_q;
      end
    end
  end

  // ===========================================================================
  // J2 message staging and commit
  // ===========================================================================

  fzo_data_t [  MSG_LEN/4-1:0] msg_q;
  fzo_byte_t [    MSG_LEN-1:0] msg_sent;
  logic      [TRACE_ROW_W-1:0] row0;
  logic      [TRACE_ROW_W-1:0] row1;
  logic      [TRACE_ROW_W-1:0] row_default;
  logic      [     REC_AW-1:0] commit_rec;
  logic      [    WORD_AW-1:0] commit_word;
  logic      [     LANE_W-1:0] commit_lane;
  logic                        commit_ok;
  logic                        commit_exec;
  logic                        commit_rd;
  logic                        commit_lock;
  logic      [   LANE_NUM-1:0] commit_rd_grant;
  logic      [   LANE_NUM-1:0] commit_wr_grant;
  logic      [   LANE_NUM-1:0] commit_sel;
  logic                        commit_buf_q;
  logic                        trace_wr;
  logic      [   TRACE_AW-1:0] trace_wr_addr;
  logic      [TRACE_ROW_W-1:0] trace_wr_data;
  logic      [   LANE_NUM-1:0] trace_wr_lane;

  // CRC-7 of a message whose first byte is 80h
  function automatic logic [CRC_W-1:0] crc7(fzo_byte_t [MSG_LEN-1:0] msg);
    logic [CRC_W-1:0] c;
    c = '0;
    for (int i = 0; i < MSG_LEN; i++) c = fzo_trace_pkg::crc7_byte(c, msg[i]);
    return c;
  endfunction

  // CRC-7 share of staging word w alone, the rest of the message zero
  function automatic logic [CRC_W-1:0] crc7_word(int unsigned w, fzo_data_t data);
    fzo_byte_t [MSG_LEN-1:0] msg;
    msg = '0;
    for (int j = 0; j < 4; j++) begin
      if (4 * w + j != 0) begin
        msg[4*w+j] = {1'b0, data[30-8*j-:7]};
      end
    end
    return crc7(msg);
  endfunction

  // The CRC-7 is linear, so each staging write keeps the share of its word
  // and a commit only adds the four shares. This keeps the CRC off the
  // commit path.
  logic [MSG_LEN/4-1:0][CRC_W-1:0] crc_part_q;
  logic [    CRC_W-1:0]            crc_msg;

  always_comb begin
    crc_msg = crc7({{(MSG_LEN - 1) {8'h00}}, 8'h80});
    for (int i = 0; i < MSG_LEN / 4; i++) begin
      crc_msg = crc_msg ^ crc_part_q[i];
    end
  end

  // Bit 1 of every character byte is cleared, so only byte 0 has it set
  always_comb begin
    msg_sent = '0;
    for (int i = 1; i < MSG_LEN; i++) begin
      msg_sent[i] = {1'b0, msg_q[i/4][30-8*(i%4)-:7]};
    end
    msg_sent[0] = {1'b1, crc_msg};
    for (int i = 0; i < 8; i++) begin
      row0[8*i+:8] = msg_sent[i];
      row1[8*i+:8] = msg_sent[8+i];
    end
    row_default = TRACE_ROW_W'({1'b1, crc7({{(MSG_LEN - 1) {8'h00}}, 8'h80})});
  end

  // The commit word names the tributary as a TRIB offset, 32 * slot + k
  assign commit_lane = host_wdata_q[5+LANE_W-1:5];
  assign commit_word = WORD_AW'(host_wdata_q[12:5+LANE_W]);
  assign commit_rec = REC_AW'(32'(host_wdata_q[4:0]) * WORDS + 32'(commit_word));
  assign commit_ok = (32'(host_wdata_q[12:5]) < STS_NUM) && (32'(host_wdata_q[4:0]) < K_NUM);

  // The commit reads the buffer select of the tributary, writes the other
  // buffer and marks the swap. The lock holds the datapath swap of that
  // tributary from the read until the mark can be seen by the next read.
  assign commit_exec = (host_state_q == HOST_EXEC) && host_write_q &&
      (host_addr_q == REG_J2_COMMIT) && commit_ok && !sweep_q;
  assign commit_rd = commit_exec || (host_state_q == HOST_SEL);
  assign commit_lock = commit_rd || (host_state_q == HOST_ROW0) || (host_state_q == HOST_ROW1) ||
      (host_state_q == HOST_ARM) ||
      ((host_state_q == HOST_DONE) && host_write_q && (host_addr_q == REG_J2_COMMIT));

  always_comb begin
    trace_wr      = sweep_q || (host_state_q == HOST_ROW0) || (host_state_q == HOST_ROW1);
    trace_wr_lane = sweep_q ? '1 : '0;
    trace_wr_addr = sweep_addr_q;
    trace_wr_data = sweep_addr_q[0] ? '0 : row_default;
    if (!sweep_q) begin
      trace_wr_lane[commit_lane] = trace_wr;
      trace_wr_addr = {
        commit_rec,
        (host_state_q == HOST_ROW0) ? !commit_sel[commit_lane] : commit_buf_q,
        host_state_q == HOST_ROW1
      };
      trace_wr_data = (host_state_q == HOST_ROW1) ? row1 : row0;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [LANE_NUM-1:0]             pj_valid;
  logic [LANE_NUM-1:0][MEM_AW-1:0] pj_entry;
  logic [LANE_NUM-1:0][       3:0] pj_count;
  logic [LANE_NUM-1:0]             rec_busy;

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    fzo_tx_lpg_lane #(
        .STS_NUM(STS_NUM),
        .LANE   (l)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .sdh_i            (cfg_glob_i.sdh),
        .lpi_clr_i        (lpi_clr_i),
        .hpi_clr_i        (hpi_clr_i),
        .valid_i          (lpi_lpg_word_i.valid),
        .word_idx_i       (lpi_lpg_word_i.word_idx),
        .data_i           (lpi_lpg_word_i.data[DATA_W-1-8*l-:8]),
        .mark_i           (lpi_lpg_word_i.mark[l]),
        .add_v1_i         (lpi_lpg_word_i.tx[l].add_v1),
        .data_o           (lane_data[l]),
        .mark_o           (lane_mark[l]),
        .req_o            (tx_dcpm_trib_req_o[l]),
        .rsp_i            (dcpm_tx_trib_rsp_i[l]),
        .cfg_busy_o       (lane_cfg_busy[l]),
        .host_rd_i        (host_rd[l]),
        .host_addr_i      (trib_addr),
        .host_rdata_o     (host_rdata[l]),
        .cfg_wr_i         (cfg_wr[l]),
        .cfg_wr_addr_i    (trib_addr),
        .cfg_wr_data_i    (host_wdata_q[CFG_W-1:0] & CFG_MASK),
        .sweep_i          (sweep_q),
        .sweep_addr_i     (sweep_addr_q[MEM_AW-1:0]),
        .commit_lock_i    (commit_lock && (commit_lane == LANE_W'(l))),
        .commit_rec_i     (commit_rec),
        .commit_rd_i      (commit_rd && (commit_lane == LANE_W'(l))),
        .commit_rd_grant_o(commit_rd_grant[l]),
        .commit_sel_o     (commit_sel[l]),
        .commit_wr_i      ((host_state_q == HOST_ARM) && (commit_lane == LANE_W'(l))),
        .commit_wr_sel_i  (!commit_buf_q),
        .commit_wr_grant_o(commit_wr_grant[l]),
        .trace_wr_i       (trace_wr_lane[l]),
        .trace_wr_addr_i  (trace_wr_addr),
        .trace_wr_data_i  (trace_wr_data),
        .rec_busy_o       (rec_busy[l]),
        .mark_err_o       (lane_mark_err[l]),
        .pj_valid_o       (pj_valid[l]),
        .pj_entry_o       (pj_entry[l]),
        .pj_count_o       (pj_count[l])
    );
  end

  // ===========================================================================
  // Justification count table
  // ===========================================================================

  logic [LANE_NUM-1:0][PJC_NUM-1:0][PJC_W-1:0] pj_amount;
  logic [LANE_NUM-1:0]                         pjc_rd;
  logic [LANE_NUM-1:0][PJC_NUM-1:0][PJC_W-1:0] pjc_data;
  logic                                        pjc_init_busy;

  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      for (int c = 0; c < PJC_NUM; c++) begin
        pj_amount[l][c] = PJC_W'(pj_count[l][c]);
      end
    end
  end

  fzo_cnt_table #(
      .LANE_NUM(LANE_NUM),
      .DEPTH   (MEM_DEPTH),
      .CNT_NUM (PJC_NUM),
      .CNT_W   (PJC_W)
  ) u_pjc (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap_i      (tick_i.sec),
      .inc_valid_i (pj_valid),
      .inc_entry_i (pj_entry),
      .inc_amount_i(pj_amount),
      .rd_en_i     (pjc_rd),
      .rd_entry_i  ({LANE_NUM{trib_addr}}),
      .rd_data_o   (pjc_data),
      .init_busy_o (pjc_init_busy)
  );

  always_comb begin
    pjc_rd = '0;
    if ((host_state_q == HOST_EXEC) && pjc_sel && trib_ok && !sweep_q && !host_write_q) begin
      pjc_rd[trib_lane] = 1'b1;
    end
  end

  assign init_busy_o = sweep_q || pjc_init_busy || (rec_busy != '0);

  // PJCS-Gen and PJCDiff of the read entry
  logic        [PJC_NUM-1:0][PJC_W-1:0] pjc_entry;
  logic signed [ DIFF_W+1:0]            pjc_diff;
  fzo_data_t                            pjc_word;

  assign pjc_entry = pjc_data[trib_lane];
  assign pjc_diff = $signed(
      {3'b000, pjc_entry[PJC_GEN_INC]}
  ) - $signed(
      {3'b000, pjc_entry[PJC_GEN_DEC]}
  ) - $signed(
      {3'b000, pjc_entry[PJC_ADD_INC]}
  ) + $signed(
      {3'b000, pjc_entry[PJC_ADD_DEC]}
  );

  always_comb begin
    unique case (host_addr_q[14:13])
      AREA_GEN: begin
        pjc_word = {
          (pjc_entry[PJC_GEN_INC] != '0) || (pjc_entry[PJC_GEN_DEC] != '0),
          3'd0,
          pjc_entry[PJC_GEN_DEC],
          4'd0,
          pjc_entry[PJC_GEN_INC]
        };
      end
      AREA_ADD: begin
        pjc_word = {4'd0, pjc_entry[PJC_ADD_DEC], 4'd0, pjc_entry[PJC_ADD_INC]};
      end
      default: begin
        pjc_word = DATA_W'(pjc_diff[DIFF_W+1] ? DIFF_W'(-pjc_diff) : DIFF_W'(pjc_diff));
      end
    endcase
  end

  // ===========================================================================
  // Mark check count and interrupt
  // ===========================================================================

  logic [LANE_NUM-1:0] mark_err_q;
  logic [         2:0] mark_sum;
  logic [ COUNT_W-1:0] mark_count_q;
  logic                irq_chg_q;
  logic                irq_mask_q;
  logic                reg_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_err_q <= '0;
    end else begin
      mark_err_q <= lane_mark_err;
    end
  end

  always_comb begin
    mark_sum = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      mark_sum = mark_sum + 3'(mark_err_q[l]);
    end
  end

  assign reg_write = (host_state_q == HOST_EXEC) && host_write_q && !trib_sel && reg_ok && !sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_count_q <= '0;
      irq_chg_q    <= 1'b0;
      irq_mask_q   <= 1'b0;
    end else begin
      if (reg_write && (host_addr_q == REG_MARK_COUNT)) begin
        mark_count_q <= COUNT_W'(mark_sum);
      end else if (32'(mark_count_q) + 32'(mark_sum) > 32'((1 << COUNT_W) - 1)) begin
        mark_count_q <= '1;
      end else begin
        mark_count_q <= mark_count_q + COUNT_W'(mark_sum);
      end

      if (mark_err_q != '0) begin
        irq_chg_q <= 1'b1;
      end else if (reg_write && (host_addr_q == REG_IRQ_CHG) && host_wdata_q[0]) begin
        irq_chg_q <= 1'b0;
      end

      if (reg_write && (host_addr_q == REG_IRQ_MASK)) begin
        irq_mask_q <= host_wdata_q[0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_q      <= '0;
      crc_part_q <= '0;
    end else begin
      for (int i = 0; i < MSG_LEN / 4; i++) begin
        if (reg_write && (host_addr_q == REG_J2_MSG + 15'(i))) begin
          msg_q[i]      <= host_wdata_q;
          crc_part_q[i] <= crc7_word(i, host_wdata_q);
        end
      end
    end
  end

  assign irq_o = irq_chg_q && irq_mask_q;

  // ===========================================================================
  // Host access sequence
  // ===========================================================================

  fzo_data_t reg_rdata;

  always_comb begin
    unique case (host_addr_q)
      REG_STATUS:     reg_rdata = DATA_W'(init_busy_o);
      REG_IRQ_CHG:    reg_rdata = DATA_W'(irq_chg_q);
      REG_IRQ_MASK:   reg_rdata = DATA_W'(irq_mask_q);
      REG_MARK_COUNT: reg_rdata = DATA_W'(mark_count_q);
      15'h0004:       reg_rdata = msg_q[0];
      15'h0005:       reg_rdata = msg_q[1];
      15'h0006:       reg_rdata = msg_q[2];
      15'h0007:       reg_rdata = msg_q[3];
      default:        reg_rdata = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q <= HOST_IDLE;
      host_write_q <= 1'b0;
      host_addr_q  <= '0;
      host_wdata_q <= '0;
      ack_q        <= 1'b0;
      err_q        <= 1'b0;
      rdata_q      <= '0;
      commit_buf_q <= 1'b0;
    end else begin
      ack_q <= 1'b0;
      unique case (host_state_q)
        HOST_IDLE: begin
          if (win_req_i.req && !ack_q) begin
            host_state_q <= HOST_EXEC;
            host_write_q <= win_req_i.write;
            host_addr_q  <= win_req_i.addr[14:0];
            host_wdata_q <= win_req_i.wdata;
          end
        end
        HOST_EXEC: begin
          if (sweep_q || !(trib_ok || (!trib_sel && !pjc_sel && reg_ok))) begin
            err_q        <= 1'b1;
            rdata_q      <= '0;
            host_state_q <= HOST_DONE;
          end else if (host_write_q && (host_addr_q == REG_J2_COMMIT)) begin
            err_q   <= !commit_ok;
            rdata_q <= '0;
            if (!commit_ok) begin
              host_state_q <= HOST_DONE;
            end else if (commit_rd_grant[commit_lane]) begin
              host_state_q <= HOST_ROW0;
            end else begin
              host_state_q <= HOST_SEL;
            end
          end else if (pjc_sel && host_write_q) begin
            err_q        <= 1'b0;
            rdata_q      <= '0;
            host_state_q <= HOST_DONE;
          end else if (pjc_sel) begin
            host_state_q <= HOST_READ;
          end else if (!trib_sel || cfg_wr[trib_lane]) begin
            err_q        <= 1'b0;
            rdata_q      <= host_write_q ? '0 : reg_rdata;
            host_state_q <= HOST_DONE;
          end else if (host_rd[trib_lane]) begin
            host_state_q <= HOST_READ;
          end
        end
        HOST_SEL: begin
          if (commit_rd_grant[commit_lane]) begin
            host_state_q <= HOST_ROW0;
          end
        end
        HOST_ROW0: begin
          commit_buf_q <= !commit_sel[commit_lane];
          host_state_q <= HOST_ROW1;
        end
        HOST_ROW1: begin
          host_state_q <= HOST_ARM;
        end
        HOST_ARM: begin
          if (commit_wr_grant[commit_lane]) begin
            host_state_q <= HOST_DONE;
          end
        end
        HOST_READ: begin
          err_q        <= 1'b0;
          rdata_q      <= pjc_sel ? pjc_word : DATA_W'(host_rdata[trib_lane]);
          host_state_q <= HOST_DONE;
        end
        HOST_DONE: begin
          ack_q        <= 1'b1;
          host_state_q <= HOST_IDLE;
        end
        default: begin
          host_state_q <= HOST_IDLE;
        end
      endcase
    end
  end

  assign win_rsp_o = '{ack: ack_q, err: err_q, rdata: rdata_q};

  logic unused_in;
  assign unused_in = ^{tick_i, cfg_glob_i.sec_ext, cfg_glob_i.lo_en, cfg_glob_i.dcc_en,
      win_req_i.wstrb, win_req_i.addr[WIN_AW-1:15]};

endmodule
