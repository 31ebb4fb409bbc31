// =============================================================================
// fzo_tx_lpg_lane.sv : low-order generator datapath of one lane
// =============================================================================

module fzo_tx_lpg_lane
  import fzo_pkg::*;
  import fzo_tx_lpg_pkg::*;
#(
    parameter  int unsigned STS_NUM     = 192,
    parameter  int unsigned LANE        = 0,
    localparam int unsigned WORDS       = STS_NUM / LANE_NUM,
    localparam int unsigned WORD_AW     = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned MEM_DEPTH   = WORDS * 32,
    localparam int unsigned MEM_AW      = $clog2(MEM_DEPTH),
    localparam int unsigned REC_DEPTH   = WORDS * TRIB_PER_STS,
    localparam int unsigned REC_AW      = $clog2(REC_DEPTH),
    localparam int unsigned TRACE_DEPTH = REC_DEPTH * 4,
    localparam int unsigned TRACE_AW    = $clog2(TRACE_DEPTH),
    localparam int unsigned CFG_W       = 16,
    localparam int unsigned TRACE_ROW_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    input fzo_clr_t lpi_clr_i,
    input fzo_clr_t hpi_clr_i,

    // byte of this lane, cycle 0
    input logic           valid_i,
    input fzo_word_idx_t  word_idx_i,
    input fzo_byte_t      data_i,
    input fzo_lane_mark_t mark_i,
    input logic           add_v1_i,

    // byte out, 5 cycles later, with the marks the stage sets on it
    output fzo_byte_t data_o,
    output lpg_mark_t mark_o,

    output fzo_back_req_t req_o,
    input  fzo_back_rsp_t rsp_i,

    // configuration memory, host and sweep side
    output logic              cfg_busy_o,
    input  logic              host_rd_i,
    input  logic [MEM_AW-1:0] host_addr_i,
    output logic [ CFG_W-1:0] host_rdata_o,
    input  logic              cfg_wr_i,
    input  logic [MEM_AW-1:0] cfg_wr_addr_i,
    input  logic [ CFG_W-1:0] cfg_wr_data_i,
    input  logic              sweep_i,
    input  logic [MEM_AW-1:0] sweep_addr_i,

    // J2 message commit
    input  logic                   commit_lock_i,
    input  logic [     REC_AW-1:0] commit_rec_i,
    input  logic                   commit_rd_i,
    output logic                   commit_rd_grant_o,
    output logic                   commit_sel_o,
    input  logic                   commit_wr_i,
    input  logic                   commit_wr_sel_i,
    output logic                   commit_wr_grant_o,
    input  logic                   trace_wr_i,
    input  logic [   TRACE_AW-1:0] trace_wr_addr_i,
    input  logic [TRACE_ROW_W-1:0] trace_wr_data_i,

    output logic rec_busy_o,
    output logic mark_err_o,

    // justifications of the add stream and those sent, one entry a cycle
    output logic              pj_valid_o,
    output logic [MEM_AW-1:0] pj_entry_o,
    output logic [       3:0] pj_count_o
);

  localparam int unsigned K_NUM = TRIB_PER_STS;
  localparam int unsigned REC_W = $bits(lpg_rec_t);

  // Record banks, two by word parity or, with an odd word count, one per word
  localparam int unsigned BANKS = (WORDS % 2 == 0) ? 2 : WORDS;
  localparam int unsigned BANK_DEPTH = (BANKS == 2) ? REC_DEPTH : K_NUM << WORD_AW;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned REC_INFLIGHT = 8;

  typedef struct packed {
    logic              valid;
    logic              in_trib;
    logic              rec_rd;
    logic              decide;
    logic              tu3;
    logic              tu3_byte;
    logic              vbyte;
    logic [1:0]        vbyte_idx;
    logic              v5;
    logic              v3;
    logic              lo_inc;
    logic              lo_dec;
    logic              v1;
    logic              vt_spe;
    logic              srv_fail;
    logic              add_v1;
    fzo_byte_t         data;
    fzo_trib_t         trib;
    lpg_size_e         size;
    logic [MEM_AW-1:0] entry;
    logic [REC_AW-1:0] rec;
    logic              pend;
  } lpg_byte_t;

  // ===========================================================================
  // Cycle 0, tributary position and reads
  // ===========================================================================

  fzo_slot_t               slot;
  fzo_trib_t               trib_base;
  fzo_trib_t               trib_k;
  logic      [WORD_AW-1:0] word;
  logic      [        4:0] k;
  lpg_byte_t               byte_in;
  logic                    dp_rd;
  logic                    lm_busy;
  logic                    pend;

  assign slot      = fzo_slot_t'({word_idx_i, LANE_W'(LANE)});
  assign trib_base = fzo_trib_t'(slot) * fzo_trib_t'(K_NUM);
  assign trib_k    = mark_i.trib - trib_base;
  assign word      = word_idx_i[WORD_AW-1:0];
  assign k         = trib_k[4:0];

  // The only V byte of a TU-3 is its H3, and V bytes lie in the SPE's first
  // row wherever the STS pointer puts it
  logic tu3_byte;

  assign tu3_byte = mark_i.lo_type == TRIB_TU3;

  always_comb begin
    byte_in = '0;
    byte_in.valid = valid_i;
    byte_in.in_trib  = valid_i && (mark_i.lo_ptr_state != PTR_INIT) &&
        (32'(word_idx_i) < WORDS) && (32'(trib_k) < K_NUM);
    byte_in.rec_rd = byte_in.in_trib && !sweep_i && !lm_busy;
    byte_in.v1 = byte_in.in_trib && mark_i.vbyte && (mark_i.vbyte_idx == 2'd0) && !tu3_byte;
    byte_in.tu3 = byte_in.in_trib && mark_i.vbyte && tu3_byte;
    byte_in.tu3_byte = byte_in.in_trib && tu3_byte;
    byte_in.vbyte = byte_in.in_trib && mark_i.vbyte && !tu3_byte;
    byte_in.vbyte_idx = mark_i.vbyte_idx;
    byte_in.decide = byte_in.v1 || byte_in.tu3;
    byte_in.v5 = byte_in.in_trib && mark_i.lo_start && !mark_i.lopoh;
    byte_in.v3 = byte_in.in_trib && mark_i.vbyte && (mark_i.vbyte_idx == 2'd2);
    byte_in.lo_inc = mark_i.lo_inc;
    byte_in.lo_dec = mark_i.lo_dec;
    byte_in.vt_spe = byte_in.in_trib && mark_i.vt_spe;
    byte_in.srv_fail = mark_i.lo_srv_fail;
    byte_in.add_v1 = add_v1_i;
    byte_in.data = data_i;
    byte_in.trib = mark_i.trib;
    byte_in.size = size_of(mark_i.lo_type);
    byte_in.entry = {word, k};
    byte_in.rec = REC_AW'(32'(k) * WORDS + 32'(word));
    byte_in.pend = byte_in.in_trib && pend;
  end

  assign dp_rd      = byte_in.decide || byte_in.v5;
  assign cfg_busy_o = dp_rd;

  // ===========================================================================
  // Configuration memory and tributary records
  // ===========================================================================

  lpg_cfg_t cfg_q1;

  // Host and sweep accesses take only cycles without a datapath read
  fzo_ram_sp #(
      .DEPTH(MEM_DEPTH),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk(clk),
      .en_i(dp_rd || host_rd_i || cfg_wr_i || sweep_i),
      .write_i(!dp_rd && (cfg_wr_i || sweep_i)),
      .addr_i (dp_rd ? byte_in.entry : sweep_i ? sweep_addr_i : cfg_wr_i ? cfg_wr_addr_i :
               host_addr_i),
      .wdata_i(sweep_i ? '0 : cfg_wr_data_i),
      .rdata_o(cfg_q1)
  );

  assign host_rdata_o = cfg_q1;

  lpg_rec_t               rec_rd_data;
  logic                   rec_rd_valid;
  logic                   rec_rd_ready;
  logic                   rec_drop;
  logic     [BANK_AW-1:0] rec_drop_addr;
  logic                   rec_host_ack;
  lpg_rec_t               rec_host_rdata;
  logic                   rec_wb;
  logic     [ REC_AW-1:0] rec_wb_addr;
  lpg_rec_t               rec_wb_data;

  logic     [BANK_AW-1:0] rec_mem_rd_addr;
  logic     [BANK_AW-1:0] rec_mem_wb_addr;

  if (BANKS == 2) begin : g_rec_parity
    assign rec_mem_rd_addr = byte_in.rec;
    assign rec_mem_wb_addr = rec_wb_addr;
  end else begin : g_rec_word
    // The word of a record number k * WORDS + word takes a divide to find,
    // so each read's bank address waits here for its writeback, which comes
    // back in read order.
    localparam int unsigned ORDER_W = $clog2(REC_INFLIGHT + 1);

    logic [REC_INFLIGHT-1:0][BANK_AW-1:0] order_q;
    logic [     ORDER_W-1:0]              order_count_q;
    logic [REC_INFLIGHT-1:0][BANK_AW-1:0] order_next;
    logic [     ORDER_W-1:0]              order_count_next;

    logic                                 unused_wb_addr;

    assign rec_mem_rd_addr = BANK_AW'({k, word});
    assign rec_mem_wb_addr = order_q[0];
    assign unused_wb_addr  = ^rec_wb_addr;

    always_comb begin
      order_next       = order_q;
      order_count_next = order_count_q;
      if (rec_wb) begin
        for (int i = 0; i < REC_INFLIGHT - 1; i++) begin
          order_next[i] = order_next[i+1];
        end
        order_next[REC_INFLIGHT-1] = '0;
        order_count_next           = order_count_next - ORDER_W'(1);
      end
      if (byte_in.rec_rd) begin
        for (int i = 0; i < REC_INFLIGHT; i++) begin
          if (ORDER_W'(i) == order_count_next) begin
            order_next[i] = rec_mem_rd_addr;
          end
        end
        order_count_next = order_count_next + ORDER_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_q       <= '0;
        order_count_q <= '0;
      end else begin
        order_q       <= order_next;
        order_count_q <= order_count_next;
      end
    end
  end

  // Every tributary byte reads its record and writes it back 4 cycles later.
  // The next byte of the same tributary is at least WORDS cycles away, so
  // with three words its read data is forwarded from that writeback.
  fzo_lane_mem #(
      .DEPTH   (BANK_DEPTH),
      .WIDTH   (REC_W),
      .INFLIGHT(REC_INFLIGHT),
      .BANKS   (BANKS),
      .FORWARD (BANKS == 3)
  ) u_rec_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (byte_in.rec_rd),
      .rd_rmw_i      (1'b1),
      .rd_scrub_i    (1'b0),
      .rd_addr_i     (rec_mem_rd_addr),
      .rd_ready_o    (rec_rd_ready),
      .rd_valid_o    (rec_rd_valid),
      .rd_data_o     (rec_rd_data),
      .wb_valid_i    (rec_wb),
      .wb_addr_i     (rec_mem_wb_addr),
      .wb_data_i     (rec_wb_data),
      .wb_drop_o     (rec_drop),
      .wb_drop_addr_o(rec_drop_addr),
      .host_req_i    (1'b0),
      .host_write_i  (1'b0),
      .host_addr_i   ('0),
      .host_wdata_i  ('0),
      .host_ack_o    (rec_host_ack),
      .host_rdata_o  (rec_host_rdata),
      .init_busy_o   (lm_busy)
  );

  assign rec_busy_o = lm_busy;

  // ===========================================================================
  // Stage 1, mode decision, record update and byte substitution
  // ===========================================================================

  lpg_byte_t       byte_q1;
  lpg_rec_t        rec_q1;
  lpg_rec_t        rec_next;
  lpg_mode_e       mode_new;
  lpg_mode_e       mode_q1;
  logic            src_ok;
  logic            own_v5;
  logic            own_tu3_h1;
  logic            restart;
  logic            acc_byte;
  logic      [8:0] vc_pos;
  logic      [8:0] step;
  logic            j2;
  logic            k4;
  logic            poh_send;
  fzo_byte_t       data_sub;
  logic            gen_v5;
  logic            term_v5;
  logic            mark_err;
  lpg_mark_t       mark_sub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q1 <= '0;
    end else begin
      byte_q1 <= byte_in;
    end
  end

  assign rec_q1 = (byte_q1.rec_rd && rec_rd_valid) ? rec_rd_data : '0;
  assign src_ok = !byte_q1.srv_fail;

  always_comb begin
    if (byte_q1.pend || cfg_q1.low.force_ais) begin
      mode_new = MODE_AIS;
    end else if (cfg_q1.low.force_uneq) begin
      mode_new = src_ok ? MODE_UNEQ : MODE_OWN;
    end else if (!src_ok) begin
      mode_new = MODE_AIS;
    end else begin
      mode_new = MODE_PASS;
    end
    // A source pointer never follows the own pointer directly
    if ((mode_new == MODE_PASS || mode_new == MODE_UNEQ) && rec_q1.bridge != '0) begin
      mode_new = MODE_AIS;
    end
  end

  assign mode_q1 = byte_q1.decide ? mode_new : rec_q1.mode;

  // Own V5 is the first tributary byte after V2, offset 0
  assign own_v5 = (mode_q1 == MODE_OWN) && !byte_q1.vbyte && rec_q1.after_v &&
      (rec_q1.vidx == 2'd1);
  assign restart = (mode_q1 == MODE_OWN) ? own_v5 : byte_q1.v5;
  assign acc_byte = (mode_q1 == MODE_OWN) ? !byte_q1.vbyte : byte_q1.vt_spe;

  // POH positions counted in VC bytes from V5
  assign step = step_of(byte_q1.size);
  assign vc_pos = byte_q1.v5 ? '0 : rec_q1.vc + 9'd1;
  assign j2 = byte_q1.vt_spe && !byte_q1.v5 && rec_q1.vc_run && (step != '0) && (vc_pos == step);
  assign k4 = byte_q1.vt_spe && !byte_q1.v5 && rec_q1.vc_run && (step != '0) &&
      (vc_pos == 9'(3 * step));
  assign poh_send = rec_q1.poh_gen && (mode_q1 == MODE_PASS) && src_ok;

  always_comb begin
    rec_next = rec_q1;
    if (byte_q1.decide) begin
      rec_next.mode = mode_new;
      if (mode_new == MODE_OWN) begin
        rec_next.bridge = 2'd3;
      end else if (mode_new == MODE_AIS && rec_q1.bridge != '0) begin
        rec_next.bridge = rec_q1.bridge - 2'd1;
      end
    end

    rec_next.after_v = byte_q1.vbyte;
    if (byte_q1.vbyte) begin
      rec_next.vidx = byte_q1.vbyte_idx;
    end

    if (byte_q1.v5) begin
      rec_next.vc      = '0;
      rec_next.vc_run  = 1'b1;
      rec_next.poh_gen = term_v5;
      rec_next.k4_ext  = cfg_q1.low.label == LABEL_EXT;
      rec_next.k4_bit  = ext_bit(rec_q1.k4_pos, cfg_q1.ext_label);
      rec_next.z7_en   = cfg_q1.low.erdi && !sdh_i;
    end else if (byte_q1.vt_spe && rec_q1.vc != '1) begin
      rec_next.vc = vc_pos;
    end

    if (j2 && poh_send) begin
      rec_next.j2_pos = rec_q1.j2_pos + 4'd1;
    end
    if (k4) begin
      rec_next.k4_pos = rec_q1.k4_pos + 5'd1;
    end

    if (byte_q1.tu3) begin
      rec_next.tu3_at = '0;
    end else if (byte_q1.tu3_byte && rec_q1.tu3_at != '1) begin
      rec_next.tu3_at = rec_q1.tu3_at + 1'b1;
    end
  end

  // ===========================================================================
  // Stage 1, marks of a TU-3 sent with the own pointer
  // ===========================================================================

  // The own VC-3 starts right after H3 at offset 0, so its overhead and B3
  // follow the bytes actually sent and not the offset the interpreter holds
  always_comb begin
    mark_sub = '0;
    mark_sub.lo_ais  = byte_q1.tu3_byte &&
        ((mode_q1 == MODE_AIS) || ((mode_q1 == MODE_PASS) && byte_q1.srv_fail));
    mark_sub.lo_uneq = byte_q1.tu3_byte && ((mode_q1 == MODE_UNEQ) || (mode_q1 == MODE_OWN));
    mark_sub.own = byte_q1.tu3_byte && (mode_q1 == MODE_OWN);
    if (mark_sub.own && !byte_q1.tu3) begin
      mark_sub.vt_spe   = (rec_q1.tu3_at != TU3_AT_H1) && (rec_q1.tu3_at != TU3_AT_H2);
      mark_sub.lo_start = rec_q1.tu3_at == '0;
      for (int r = 0; r < TU3_ROWS; r++) begin
        if (rec_q1.tu3_at == TU3_AT_POH[r]) begin
          mark_sub.lopoh   = 1'b1;
          mark_sub.poh_row = 4'(r);
        end
      end
    end
  end

  assign own_tu3_h1 = mark_sub.own && (rec_q1.tu3_at == TU3_AT_H1);

  always_comb begin
    data_sub = byte_q1.data;
    if (byte_q1.in_trib) begin
      unique case (mode_q1)
        MODE_PASS: begin
          if (byte_q1.srv_fail) begin
            data_sub = '1;
          end else if (k4 && poh_send) begin
            if (rec_q1.k4_ext) begin
              data_sub[7] = rec_q1.k4_bit;
            end
            if (rec_q1.z7_en) begin
              data_sub[3:1] = rec_q1.code;
            end
          end
        end
        MODE_UNEQ: if (byte_q1.vt_spe) data_sub = '0;
        MODE_OWN: begin
          if (own_tu3_h1) begin
            data_sub = OWN_TU3_H1;
          end else if (byte_q1.vbyte && byte_q1.vbyte_idx == 2'd0) begin
            data_sub = own_v1(byte_q1.size);
          end else begin
            data_sub = '0;
          end
        end
        default:   data_sub = '1;
      endcase
    end
  end

  assign term_v5 = byte_q1.v5 && (mode_q1 == MODE_PASS) && src_ok && cfg_q1.low.term;
  assign gen_v5 = term_v5 || (byte_q1.v5 && (mode_q1 == MODE_UNEQ)) || own_v5;
  assign mark_err = byte_q1.in_trib && (mode_q1 == MODE_PASS || mode_q1 == MODE_UNEQ) &&
      src_ok && (byte_q1.add_v1 != byte_q1.v1);

  // ===========================================================================
  // Posted clears
  // ===========================================================================

  fzo_tx_lpg_flags #(
      .STS_NUM(STS_NUM),
      .LANE   (LANE)
  ) u_flags (
      .clk        (clk),
      .rst_n      (rst_n),
      .lpi_clr_i  (lpi_clr_i),
      .hpi_clr_i  (hpi_clr_i),
      .rd_word_i  (word),
      .rd_k_i     (k),
      .pend_o     (pend),
      .take_i     (byte_q1.decide),
      .take_word_i(byte_q1.entry[MEM_AW-1:5]),
      .take_k_i   (byte_q1.entry[4:0])
  );

  // ===========================================================================
  // Stages 2 to 5, J2, back-reporting, V5 and record writeback
  // ===========================================================================

  fzo_tx_lpg_poh #(
      .STS_NUM(STS_NUM)
  ) u_poh (
      .clk              (clk),
      .rst_n            (rst_n),
      .sdh_i            (sdh_i),
      .rec_rd_i         (byte_q1.rec_rd),
      .rec_addr_i       (byte_q1.rec),
      .trib_i           (byte_q1.trib),
      .size_i           (byte_q1.size),
      .label_i          (cfg_q1.low.label),
      .rec_i            (rec_next),
      .data_i           (data_sub),
      .mark_i           (mark_sub),
      .term_v5_i        (term_v5),
      .gen_v5_i         (gen_v5),
      .restart_i        (restart),
      .acc_i            (acc_byte),
      .j2_i             (j2 && poh_send),
      .j2_pos_i         (rec_q1.j2_pos),
      .data_o           (data_o),
      .mark_o           (mark_o),
      .req_o            (req_o),
      .rsp_i            (rsp_i),
      .sweep_i          (sweep_i),
      .sweep_addr_i     (sweep_addr_i),
      .commit_lock_i    (commit_lock_i),
      .commit_rec_i     (commit_rec_i),
      .commit_rd_i      (commit_rd_i),
      .commit_rd_grant_o(commit_rd_grant_o),
      .commit_sel_o     (commit_sel_o),
      .commit_wr_i      (commit_wr_i),
      .commit_wr_sel_i  (commit_wr_sel_i),
      .commit_wr_grant_o(commit_wr_grant_o),
      .trace_wr_i       (trace_wr_i),
      .trace_wr_addr_i  (trace_wr_addr_i),
      .trace_wr_data_i  (trace_wr_data_i),
      .rec_wb_o         (rec_wb),
      .rec_wb_addr_o    (rec_wb_addr),
      .rec_wb_data_o    (rec_wb_data)
  );

  assign mark_err_o = mark_err;

  // ===========================================================================
  // Justification counts
  // ===========================================================================

  logic              pj_valid_q2;
  logic [MEM_AW-1:0] pj_entry_q2;
  logic [       3:0] pj_count_q2;
  logic              pj_sent;

  assign pj_sent = (mode_q1 == MODE_PASS || mode_q1 == MODE_UNEQ) && src_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pj_valid_q2 <= 1'b0;
      pj_entry_q2 <= '0;
      pj_count_q2 <= '0;
    end else begin
      pj_valid_q2 <= byte_q1.v3 && (byte_q1.lo_inc || byte_q1.lo_dec);
      pj_entry_q2 <= byte_q1.entry;
      pj_count_q2 <= {
        byte_q1.lo_inc && pj_sent, byte_q1.lo_dec && pj_sent, byte_q1.lo_inc, byte_q1.lo_dec
      };
    end
  end

  assign pj_valid_o = pj_valid_q2;
  assign pj_entry_o = pj_entry_q2;
  assign pj_count_o = pj_count_q2;

  // No scrub and no host access, so nothing is refused or dropped
  logic unused_mark;
  assign unused_mark = ^{mark_i, rec_rd_ready, rec_drop, rec_drop_addr, rec_host_ack,
      rec_host_rdata};

  logic unused_byte;
  assign unused_byte = byte_q1.valid;

endmodule
