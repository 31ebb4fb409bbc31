// =============================================================================
// fzo_tx_lpg_lane.sv : low-order generator datapath of one lane
// =============================================================================

module fzo_tx_lpg_lane
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    parameter  int unsigned LANE      = 0,
    localparam int unsigned WORDS     = STS_NUM / LANE_NUM,
    localparam int unsigned MEM_DEPTH = WORDS * 32,
    localparam int unsigned MEM_AW    = $clog2(MEM_DEPTH),
    localparam int unsigned CFG_W     = 6,
    localparam int unsigned HOLD_W    = 5
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    input fzo_clr_t lpi_clr_i,
    input fzo_clr_t hpi_clr_i,

    // byte of this lane, cycle 0
    input logic           valid_i,
    input fzo_word_idx_t  word_idx_i,
    input fzo_row_t       row_i,
    input fzo_byte_t      data_i,
    input fzo_lane_mark_t mark_i,
    input logic           add_v1_i,

    // byte out, 5 cycles later
    output fzo_byte_t data_o,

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

    output logic mark_err_o,

    // justifications of the add stream and those sent, one entry a cycle
    output logic              pj_valid_o,
    output logic [MEM_AW-1:0] pj_entry_o,
    output logic [       3:0] pj_count_o
);

  localparam int unsigned K_NUM = TRIB_PER_STS;
  localparam int unsigned WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned STS3_WORDS = WORDS / 3;
  localparam int unsigned PIPE = 5;
  localparam logic [HOLD_W-1:0] HOLD_SONET = HOLD_W'(19);
  localparam fzo_row_t TU3_H3_ROW = fzo_row_t'(2);

  typedef enum logic [1:0] {
    MODE_AIS  = 2'd0,
    MODE_PASS = 2'd1,
    MODE_UNEQ = 2'd2
  } lpg_mode_e;

  typedef struct packed {
    logic [2:0] label;
    logic       force_uneq;
    logic       force_ais;
    logic       term;
  } lpg_cfg_t;

  typedef struct packed {
    logic               valid;
    logic               in_trib;
    logic               decide;
    logic               tu3;
    logic               v5;
    logic               v3;
    logic               lo_inc;
    logic               lo_dec;
    logic               v1;
    logic               vt_spe;
    logic               srv_fail;
    logic               add_v1;
    fzo_byte_t          data;
    fzo_trib_t          trib;
    logic [WORD_AW-1:0] word;
    logic [4:0]         k;
    lpg_mode_e          mode;
    logic               pend;
    logic [1:0]         bip;
  } lpg_byte_t;

  function automatic logic [1:0] bip_of(fzo_byte_t b);
    return {b[7] ^ b[5] ^ b[3] ^ b[1], b[6] ^ b[4] ^ b[2] ^ b[0]};
  endfunction

  // ===========================================================================
  // Cycle 0, tributary position and reads
  // ===========================================================================

  fzo_slot_t              slot;
  fzo_trib_t              trib_base;
  fzo_trib_t              trib_k;
  lpg_byte_t              byte_in;
  logic                   dp_rd;
  logic      [MEM_AW-1:0] dp_addr;

  lpg_mode_e              mode_file [WORDS][K_NUM];
  logic                   pend_file [WORDS][K_NUM];
  logic      [       1:0] bip_file  [WORDS][K_NUM];

  assign slot      = fzo_slot_t'({word_idx_i, LANE_W'(LANE)});
  assign trib_base = fzo_trib_t'(slot) * fzo_trib_t'(K_NUM);
  assign trib_k    = mark_i.trib - trib_base;

  always_comb begin
    byte_in = '0;
    byte_in.valid = valid_i;
    byte_in.in_trib  = valid_i && (mark_i.lo_ptr_state != PTR_INIT) &&
        (32'(word_idx_i) < WORDS) && (32'(trib_k) < K_NUM);
    byte_in.v1 = byte_in.in_trib && mark_i.vbyte && (mark_i.vbyte_idx == 2'd0) && (row_i == '0);
    byte_in.tu3 = byte_in.in_trib && mark_i.vbyte && (row_i == TU3_H3_ROW);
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
    byte_in.word = word_idx_i[WORD_AW-1:0];
    byte_in.k = trib_k[4:0];
    if (byte_in.in_trib) begin
      byte_in.mode = mode_file[byte_in.word][byte_in.k];
      byte_in.pend = pend_file[byte_in.word][byte_in.k];
      byte_in.bip  = bip_file[byte_in.word][byte_in.k];
    end
  end

  assign dp_rd      = byte_in.decide || byte_in.v5;
  assign dp_addr    = {byte_in.word, byte_in.k};
  assign cfg_busy_o = dp_rd;

  // ===========================================================================
  // Configuration and hold memories
  // ===========================================================================

  lpg_cfg_t              cfg_q1;
  logic     [HOLD_W-1:0] hold_q2;
  logic                  hold_wr;
  logic     [MEM_AW-1:0] hold_wr_addr;
  logic     [HOLD_W-1:0] hold_wr_data;
  logic                  hold_rd;
  logic     [MEM_AW-1:0] hold_rd_addr;

  // Host and sweep accesses take only cycles without a datapath read
  fzo_ram_sp #(
      .DEPTH(MEM_DEPTH),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk    (clk),
      .en_i   (dp_rd || host_rd_i || cfg_wr_i || sweep_i),
      .write_i(!dp_rd && (cfg_wr_i || sweep_i)),
      .addr_i (dp_rd ? dp_addr : sweep_i ? sweep_addr_i : cfg_wr_i ? cfg_wr_addr_i : host_addr_i),
      .wdata_i(sweep_i ? '0 : cfg_wr_data_i),
      .rdata_o(cfg_q1)
  );

  assign host_rdata_o = cfg_q1;

  fzo_ram_1r1w #(
      .DEPTH(MEM_DEPTH),
      .WIDTH(HOLD_W)
  ) u_hold_ram (
      .clk      (clk),
      .rd_en_i  (hold_rd),
      .rd_addr_i(hold_rd_addr),
      .rd_data_o(hold_q2),
      .wr_en_i  (sweep_i || hold_wr),
      .wr_addr_i(sweep_i ? sweep_addr_i : hold_wr_addr),
      .wr_data_i(sweep_i ? '0 : hold_wr_data)
  );

  // ===========================================================================
  // Stage 1, mode decision and byte substitution
  // ===========================================================================

  lpg_byte_t byte_q1;
  lpg_mode_e mode_new;
  lpg_mode_e mode_q1;
  fzo_byte_t data_sub;
  logic      gen_v5;
  logic      term_v5;
  logic      mark_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q1 <= '0;
    end else begin
      byte_q1 <= byte_in;
    end
  end

  always_comb begin
    if (byte_q1.pend || cfg_q1.force_ais) begin
      mode_new = MODE_AIS;
    end else if (cfg_q1.force_uneq && !byte_q1.tu3) begin
      mode_new = byte_q1.srv_fail ? MODE_AIS : MODE_UNEQ;
    end else if (byte_q1.srv_fail) begin
      mode_new = MODE_AIS;
    end else begin
      mode_new = MODE_PASS;
    end
  end

  assign mode_q1 = byte_q1.decide ? mode_new : byte_q1.mode;

  always_comb begin
    data_sub = byte_q1.data;
    if (byte_q1.in_trib) begin
      unique case (mode_q1)
        MODE_PASS: if (byte_q1.srv_fail) data_sub = '1;
        MODE_UNEQ: if (byte_q1.vt_spe) data_sub = '0;
        default:   data_sub = '1;
      endcase
    end
  end

  assign term_v5 = byte_q1.v5 && (mode_q1 == MODE_PASS) && !byte_q1.srv_fail && cfg_q1.term;
  assign gen_v5 = term_v5 || (byte_q1.v5 && (mode_q1 == MODE_UNEQ));
  assign mark_err = byte_q1.in_trib && (mode_q1 != MODE_AIS) && !byte_q1.srv_fail &&
      (byte_q1.add_v1 != byte_q1.v1);

  assign hold_rd = term_v5;
  assign hold_rd_addr = {byte_q1.word, byte_q1.k};

  // ===========================================================================
  // Clears and mode writes
  // ===========================================================================

  logic [WORDS-1:0][K_NUM-1:0] clr_hit;

  function automatic logic [K_NUM-1:0] clr_mask(fzo_clr_kind_e kind, logic [2:0] group);
    logic [K_NUM-1:0] mask;
    mask = '0;
    if (kind == CLR_VTG) begin
      for (int m = 0; m < 4; m++) begin
        if (32'(group) * 4 + m < K_NUM) begin
          mask[32'(group)*4+m] = 1'b1;
        end
      end
    end else begin
      mask = '1;
    end
    return mask;
  endfunction

  always_comb begin
    clr_hit = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (lpi_clr_i.valid && (32'(lpi_clr_i.slot) == 4 * w + LANE)) begin
        clr_hit[w] = clr_hit[w] | clr_mask(lpi_clr_i.kind, lpi_clr_i.group);
      end
      if (hpi_clr_i.valid && (hpi_clr_i.kind == CLR_STS3)) begin
        for (int r = 0; r < 3; r++) begin
          if (32'(hpi_clr_i.slot) + r * STS3_WORDS * 4 == 4 * w + LANE) begin
            clr_hit[w] = '1;
          end
        end
      end else if (hpi_clr_i.valid && (32'(hpi_clr_i.slot) == 4 * w + LANE)) begin
        clr_hit[w] = clr_hit[w] | clr_mask(hpi_clr_i.kind, hpi_clr_i.group);
      end
    end
  end

  lpg_byte_t       byte_q4;
  logic            bip_wr_q4;
  logic      [1:0] bip_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WORDS; w++) begin
        for (int k = 0; k < K_NUM; k++) begin
          mode_file[w][k] <= MODE_AIS;
          pend_file[w][k] <= 1'b0;
          bip_file[w][k]  <= '0;
        end
      end
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        for (int k = 0; k < K_NUM; k++) begin
          if (clr_hit[w][k]) begin
            pend_file[w][k] <= 1'b1;
          end else if (byte_q1.decide && (32'(byte_q1.word) == w) && (32'(byte_q1.k) == k)) begin
            pend_file[w][k] <= 1'b0;
          end
        end
      end
      if (byte_q1.decide) begin
        mode_file[byte_q1.word][byte_q1.k] <= mode_new;
      end
      if (bip_wr_q4) begin
        bip_file[byte_q4.word][byte_q4.k] <= bip_new;
      end
    end
  end

  // ===========================================================================
  // Stages 2 to 4, back-reporting lookup and V5
  // ===========================================================================

  lpg_byte_t [  PIPE-1:2] byte_q;
  logic      [  PIPE-1:2] term_q;
  logic      [  PIPE-1:2] gen_q;
  lpg_cfg_t  [  PIPE-1:2] cfg_q;
  logic      [HOLD_W-1:0] hold_q3;
  logic      [HOLD_W-1:0] hold_q4;
  fzo_byte_t              data_q2;
  fzo_byte_t              data_q3;
  fzo_byte_t              data_q4;
  fzo_byte_t              data_out;
  fzo_byte_t              data_q5;
  logic                   rdi_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q  <= '0;
      term_q  <= '0;
      gen_q   <= '0;
      cfg_q   <= '0;
      hold_q3 <= '0;
      hold_q4 <= '0;
      data_q2 <= '0;
      data_q3 <= '0;
      data_q4 <= '0;
      data_q5 <= '0;
    end else begin
      byte_q[2] <= byte_q1;
      term_q[2] <= term_v5;
      gen_q[2]  <= gen_v5;
      cfg_q[2]  <= cfg_q1;
      for (int i = 3; i < PIPE; i++) begin
        byte_q[i] <= byte_q[i-1];
        term_q[i] <= term_q[i-1];
        gen_q[i]  <= gen_q[i-1];
        cfg_q[i]  <= cfg_q[i-1];
      end
      hold_q3 <= hold_q2;
      hold_q4 <= hold_q3;
      data_q2 <= data_sub;
      data_q3 <= data_q2;
      data_q4 <= data_q3;
      data_q5 <= data_out;
    end
  end

  assign byte_q4 = byte_q[PIPE-1];

  // Request one cycle after the configuration read, answered in stage 4
  assign req_o   = '{valid: term_q[2], take: term_q[2], chan: byte_q[2].trib};

  assign rdi_out = rsp_i.rdi || (hold_q4 != '0);

  always_comb begin
    data_out = data_q4;
    if (term_q[PIPE-1]) begin
      data_out = {byte_q4.bip, rsp_i.rei != '0, rsp_i.rfi, cfg_q[PIPE-1].label, rdi_out};
    end else if (gen_q[PIPE-1]) begin
      data_out = {byte_q4.bip, 6'd0};
    end
  end

  always_comb begin
    hold_wr      = term_q[PIPE-1];
    hold_wr_addr = {byte_q4.word, byte_q4.k};
    if (rsp_i.rdi) begin
      hold_wr_data = sdh_i ? '0 : HOLD_SONET;
    end else begin
      hold_wr_data = (hold_q4 != '0) ? hold_q4 - 1'b1 : '0;
    end
  end

  // BIP-2 over the bytes as sent, restarted by each V5
  assign bip_wr_q4  = byte_q4.vt_spe;
  assign bip_new    = byte_q4.v5 ? bip_of(data_out) : (byte_q4.bip ^ bip_of(data_out));

  assign data_o     = data_q5;
  assign mark_err_o = mark_err;

  // ===========================================================================
  // Justification counts
  // ===========================================================================

  logic              pj_valid_q2;
  logic [MEM_AW-1:0] pj_entry_q2;
  logic [       3:0] pj_count_q2;
  logic              pj_sent;

  assign pj_sent = (mode_q1 != MODE_AIS) && !byte_q1.srv_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pj_valid_q2 <= 1'b0;
      pj_entry_q2 <= '0;
      pj_count_q2 <= '0;
    end else begin
      pj_valid_q2 <= byte_q1.v3 && (byte_q1.lo_inc || byte_q1.lo_dec);
      pj_entry_q2 <= {byte_q1.word, byte_q1.k};
      pj_count_q2 <= {
        byte_q1.lo_inc && pj_sent, byte_q1.lo_dec && pj_sent, byte_q1.lo_inc, byte_q1.lo_dec
      };
    end
  end

  assign pj_valid_o = pj_valid_q2;
  assign pj_entry_o = pj_entry_q2;
  assign pj_count_o = pj_count_q2;

  // ERDI in Z7 is not generated
  logic unused_erdi;
  assign unused_erdi = ^rsp_i.erdi;

  logic unused_mark;
  assign unused_mark = ^mark_i;

  logic unused_byte;
  assign unused_byte = ^{byte_q4.valid, byte_q4.decide, byte_q4.tu3, byte_q4.v1, byte_q4.srv_fail,
      byte_q4.add_v1, byte_q4.data, byte_q4.trib, byte_q4.mode, byte_q4.pend, byte_q4.in_trib,
      byte_q4.v3, byte_q4.lo_inc, byte_q4.lo_dec,
      cfg_q[PIPE-1].term, cfg_q[PIPE-1].force_ais, cfg_q[PIPE-1].force_uneq};

endmodule
