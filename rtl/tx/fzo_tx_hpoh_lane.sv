// =============================================================================
// fzo_tx_hpoh_lane.sv : path overhead insertion of one lane
// =============================================================================

module fzo_tx_hpoh_lane
  import fzo_pkg::*;
  import fzo_tx_hpoh_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    parameter  int unsigned LANE      = 0,
    localparam int unsigned ENTRY_NUM = STS_NUM / 3,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM),
    localparam int unsigned TRACE_AW  = $clog2(ENTRY_NUM * TRACE_WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,
    input logic init_busy_i,

    // channel clear, decoded for this lane
    input logic [ENTRY_NUM-1:0] clr_entry_i,

    // stage 1 byte, only the overhead marks are read
    input logic           valid_q1_i,
    // verilator lint_off UNUSEDSIGNAL
    input fzo_lane_mark_t mark_q1_i,
    input fzo_tx_mark_t   tx_q1_i,
    // verilator lint_on UNUSEDSIGNAL

    input hpoh_cfg_t [ENTRY_NUM-1:0]            cfg_i,
    input logic      [ENTRY_NUM-1:0][CRC_W-1:0] crc_i,

    // trace memory, read in stage 1, data in stage 2
    output logic                     rd_en_o,
    output logic      [TRACE_AW-1:0] rd_addr_o,
    input  fzo_data_t                rd_data_i,

    // back-reporting, RFI belongs to VT1.5 only
    output fzo_back_req_t req_o,
    // verilator lint_off UNUSEDSIGNAL
    input  fzo_back_rsp_t rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // B3 result lookup in stage 4
    output logic      [ENTRY_W-1:0] b3_entry_q4_o,
    output logic                    b3_all_q4_o,
    input  fzo_byte_t               b3_i,

    // substitution in stage 4
    output logic      sub_q4_o,
    output fzo_byte_t sub_byte_q4_o
);

  localparam fzo_conc_e CONC_ALL = (STS_NUM == 48) ? CONC_48C : (STS_NUM == 12) ? CONC_12C : CONC_192C;
  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;

  // ===========================================================================
  // Stage 1: decode and record read
  // ===========================================================================

  logic                           toh_q1;
  logic                           proc_q1;
  logic                           tu3_q1;
  logic                           lo_proc_q1;
  logic         [    ENTRY_W-1:0] entry_q1;
  hpoh_cfg_t                      cfg_q1;
  logic                           term_q1;
  logic                           clean_q1;
  logic                           j1_send_q1;
  logic                           g1_send_q1;
  hpoh_j1_rec_t                   j1_rec_q1;
  hpoh_g1_rec_t                   g1_rec_q1;
  logic         [TRACE_POS_W-1:0] pos_q1;

  hpoh_j1_rec_t [  ENTRY_NUM-1:0] j1_rec_q;
  hpoh_g1_rec_t [  ENTRY_NUM-1:0] g1_rec_q;
  logic         [  ENTRY_NUM-1:0] j1_pend_q;
  logic         [  ENTRY_NUM-1:0] g1_pend_q;

  // H3 carries a VC byte in a decrement frame, which may be path overhead
  assign toh_q1 = (mark_q1_i.soh || mark_q1_i.loh || mark_q1_i.hptr) && !mark_q1_i.spe;
  assign entry_q1 = ENTRY_W'(mark_q1_i.path >> 2);
  assign proc_q1  = valid_q1_i && mark_q1_i.hopoh && !toh_q1
                 && 32'(mark_q1_i.path) < PATH_NUM && 32'(mark_q1_i.path[1:0]) == LANE;
  assign cfg_q1 = cfg_i[entry_q1];
  assign term_q1 = cfg_q1.term && !init_busy_i;
  assign clean_q1 = !tx_q1_i.ho_ais && !tx_q1_i.ho_uneq && !tx_q1_i.lo_uneq;

  assign j1_send_q1 = (proc_q1 || lo_proc_q1) && term_q1 && clean_q1 && mark_q1_i.poh_row == ROW_J1;
  assign g1_send_q1 = (proc_q1 || lo_proc_q1) && term_q1 && clean_q1 && mark_q1_i.poh_row == ROW_G1;

  // ===========================================================================
  // VC-3 of a TU-3
  // ===========================================================================

  // An unequipped TU-3 gets its B3 also while its source has failed,
  // because the low-order stage then sends it with its own pointer
  assign tu3_q1 = mark_q1_i.conc == CONC_3C && 32'(mark_q1_i.path) < STS_NUM;
  assign lo_proc_q1 = valid_q1_i && mark_q1_i.lopoh && tu3_q1 && !tx_q1_i.lo_ais &&
      (!mark_q1_i.lo_srv_fail || tx_q1_i.lo_uneq) && !toh_q1 &&
      32'(mark_q1_i.path[1:0]) == LANE;

  // A pending clear replaces the record as it is read
  always_comb begin
    j1_rec_q1 = j1_rec_q[entry_q1];
    g1_rec_q1 = g1_rec_q[entry_q1];
    if (j1_pend_q[entry_q1]) begin
      j1_rec_q1 = '0;
    end
    if (g1_pend_q[entry_q1]) begin
      g1_rec_q1 = '0;
    end
  end

  // Position within the format
  always_comb begin
    pos_q1 = j1_rec_q1.pos;
    if (!cfg_q1.j1_64) begin
      pos_q1 = TRACE_POS_W'(j1_rec_q1.pos[$clog2(TRACE_SHORT)-1:0]);
    end
  end

  assign rd_en_o   = j1_send_q1;
  assign rd_addr_o = TRACE_AW'({entry_q1, pos_q1[TRACE_POS_W-1:2]});

  // ===========================================================================
  // Pending clears
  // ===========================================================================

  // A clear in the cycle of a read wins, so the record stays pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j1_pend_q <= '0;
      g1_pend_q <= '0;
    end else begin
      for (int e = 0; e < ENTRY_NUM; e++) begin
        if (clr_entry_i[e]) begin
          j1_pend_q[e] <= 1'b1;
          g1_pend_q[e] <= 1'b1;
        end else begin
          if (j1_send_q1 && entry_q1 == ENTRY_W'(e)) begin
            j1_pend_q[e] <= 1'b0;
          end
          if (g1_send_q1 && entry_q1 == ENTRY_W'(e)) begin
            g1_pend_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: J1 byte and request
  // ===========================================================================

  logic                            j1_send_q2;
  logic          [    ENTRY_W-1:0] entry_q2;
  logic          [TRACE_POS_W-1:0] pos_q2;
  logic                            j1_64_q2;
  logic          [      CRC_W-1:0] crc_q2;
  fzo_byte_t                       mem_byte_q2;
  fzo_byte_t                       j1_byte_q2;
  hpoh_j1_rec_t                    j1_next_q2;
  fzo_back_req_t                   req_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j1_send_q2 <= 1'b0;
      entry_q2   <= '0;
      pos_q2     <= '0;
      j1_64_q2   <= 1'b0;
      crc_q2     <= '0;
      req_q2     <= '0;
    end else begin
      j1_send_q2   <= j1_send_q1;
      entry_q2     <= entry_q1;
      pos_q2       <= pos_q1;
      j1_64_q2     <= cfg_q1.j1_64;
      crc_q2       <= crc_i[entry_q1];
      req_q2.valid <= g1_send_q1;
      req_q2.take  <= g1_send_q1;
      req_q2.chan  <= CHAN_W'(mark_q1_i.path);
    end
  end

  assign req_o       = req_q2;
  assign mem_byte_q2 = rd_data_i[DATA_W-1-8*pos_q2[1:0]-:BYTE_W];

  // Message byte as sent
  always_comb begin
    j1_byte_q2 = mem_byte_q2;
    if (!j1_64_q2) begin
      if (pos_q2 == '0) begin
        j1_byte_q2 = J1_FIRST | BYTE_W'(crc_q2);
      end else begin
        j1_byte_q2 = {1'b0, mem_byte_q2[BYTE_W-2:0]};
      end
    end
  end

  always_comb begin
    j1_next_q2.pos = pos_q2 + TRACE_POS_W'(1);
    if (!j1_64_q2 && pos_q2 == TRACE_POS_W'(TRACE_SHORT - 1)) begin
      j1_next_q2.pos = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j1_rec_q <= '0;
    end else if (j1_send_q2) begin
      j1_rec_q[entry_q2] <= j1_next_q2;
    end
  end

  // ===========================================================================
  // Stages 2 to 4: carried fields
  // ===========================================================================

  typedef struct packed {
    logic               toh;
    logic               ais;
    logic               uneq;
    logic               lo_uneq;
    logic               proc;
    logic               lo_proc;
    logic               term;
    logic               all;
    logic [3:0]         row;
    logic               g1_send;
    logic               erdi_en;
    fzo_byte_t          c2;
    logic [ENTRY_W-1:0] entry;
    hpoh_g1_rec_t       g1_rec;
  } carry_t;

  carry_t    carry_q1;
  carry_t    carry_q2;
  carry_t    carry_q3;
  carry_t    carry_q4;
  fzo_byte_t j1_byte_q3;
  fzo_byte_t j1_byte_q4;

  always_comb begin
    carry_q1.toh     = toh_q1;
    carry_q1.ais     = tx_q1_i.ho_ais;
    carry_q1.uneq    = tx_q1_i.ho_uneq;
    carry_q1.lo_uneq = tx_q1_i.lo_uneq;
    carry_q1.proc    = proc_q1;
    carry_q1.lo_proc = lo_proc_q1;
    carry_q1.term    = term_q1;
    carry_q1.all     = LANE == 0 && mark_q1_i.conc == CONC_ALL;
    carry_q1.row     = mark_q1_i.poh_row;
    carry_q1.g1_send = g1_send_q1;
    carry_q1.erdi_en = cfg_q1.erdi_en;
    carry_q1.c2      = cfg_q1.c2;
    carry_q1.entry   = entry_q1;
    carry_q1.g1_rec  = g1_rec_q1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q2   <= '0;
      carry_q3   <= '0;
      carry_q4   <= '0;
      j1_byte_q3 <= '0;
      j1_byte_q4 <= '0;
    end else begin
      carry_q2   <= carry_q1;
      carry_q3   <= carry_q2;
      carry_q4   <= carry_q3;
      j1_byte_q3 <= j1_byte_q2;
      j1_byte_q4 <= j1_byte_q3;
    end
  end

  // ===========================================================================
  // Stage 4: G1 and RDI hold
  // ===========================================================================

  logic         [       3:0] rei_q4;
  logic         [       2:0] code_q4;
  logic         [       2:0] sent_q4;
  logic                      defect_q4;
  logic         [HOLD_W-1:0] hold_len_q4;
  hpoh_g1_rec_t              g1_old_q4;
  hpoh_g1_rec_t              g1_next_q4;
  fzo_byte_t                 g1_byte_q4;

  assign g1_old_q4   = carry_q4.g1_rec;
  assign rei_q4      = rsp_i.rei > REI_MAX ? REI_MAX : rsp_i.rei;
  assign code_q4     = carry_q4.erdi_en ? rsp_i.erdi : {rsp_i.rdi, 2'b00};
  assign defect_q4   = code_q4[2] || code_q4 == ERDI_PAYLOAD;
  assign hold_len_q4 = sdh_i ? HOLD_SDH : HOLD_SONET;

  always_comb begin
    g1_next_q4 = g1_old_q4;
    sent_q4    = code_q4;
    if (defect_q4) begin
      g1_next_q4.held = code_q4;
      if (g1_old_q4.held == '0) begin
        g1_next_q4.count = hold_len_q4;
      end else if (g1_old_q4.count != '0) begin
        g1_next_q4.count = g1_old_q4.count - HOLD_W'(1);
      end
    end else if (g1_old_q4.count != '0) begin
      sent_q4          = g1_old_q4.held;
      g1_next_q4.count = g1_old_q4.count - HOLD_W'(1);
    end else begin
      g1_next_q4.held = '0;
    end
  end

  assign g1_byte_q4 = {rei_q4, sent_q4, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_rec_q <= '0;
    end else if (carry_q4.g1_send) begin
      g1_rec_q[carry_q4.entry] <= g1_next_q4;
    end
  end

  // ===========================================================================
  // Stage 4: substitution
  // ===========================================================================

  assign b3_entry_q4_o = carry_q4.entry;
  assign b3_all_q4_o   = carry_q4.all;

  always_comb begin
    sub_q4_o      = 1'b0;
    sub_byte_q4_o = '0;
    if (carry_q4.toh) begin
      sub_q4_o = 1'b0;
    end else if (carry_q4.ais) begin
      sub_q4_o      = 1'b1;
      sub_byte_q4_o = BYTE_AIS;
    end else if (carry_q4.uneq) begin
      sub_q4_o      = 1'b1;
      sub_byte_q4_o = BYTE_UNEQ;
      if (carry_q4.proc && carry_q4.row == ROW_B3) begin
        sub_byte_q4_o = b3_i;
      end
    end else if (carry_q4.lo_uneq && carry_q4.lo_proc) begin
      sub_q4_o      = 1'b1;
      sub_byte_q4_o = (carry_q4.row == ROW_B3) ? b3_i : BYTE_UNEQ;
    end else if ((carry_q4.proc || carry_q4.lo_proc) && carry_q4.term) begin
      sub_q4_o = 1'b1;
      case (carry_q4.row)
        ROW_J1:  sub_byte_q4_o = j1_byte_q4;
        ROW_B3:  sub_byte_q4_o = b3_i;
        ROW_C2:  sub_byte_q4_o = carry_q4.c2;
        ROW_G1:  sub_byte_q4_o = g1_byte_q4;
        default: sub_q4_o = 1'b0;
      endcase
    end
  end

endmodule
