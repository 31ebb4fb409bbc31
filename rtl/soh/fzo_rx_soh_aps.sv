// =============================================================================
// fzo_rx_soh_aps.sv : K1/K2 acceptance, AIS-L, RDI-L and FOP
// =============================================================================

module fzo_rx_soh_aps (
    input logic clk,
    input logic rst_n,

    input logic cfg_sdh_i,
    input logic cfg_ring_i,
    input logic cfg_arch_1n_i,

    input fzo_pkg::fzo_aps_t tx_aps_i,

    input logic               k1_stb_i,
    input logic               k2_stb_i,
    input fzo_pkg::fzo_byte_t k_byte_i,

    output fzo_pkg::fzo_aps_t aps_o,
    output logic              aps_ais_o,
    output logic              aps_rdi_o,
    output logic              aps_fop_incons_o,
    output logic              aps_fop_code_o,
    output logic              aps_fop_mode_o,
    output logic              aps_fop_chan_o,
    output logic              aps_change_o
);

  import fzo_pkg::*;

  localparam int unsigned RUN_W = 2;
  localparam int unsigned GAP_W = 4;
  localparam int unsigned MISMATCH_W = 9;
  localparam int unsigned PERS_W = 3;
  localparam logic [RUN_W-1:0] RUN_ACCEPT = 2'd3;
  localparam logic [GAP_W-1:0] GAP_FOP = 4'd12;
  localparam logic [MISMATCH_W-1:0] MISMATCH_FOP = 9'd400;
  localparam logic [PERS_W-1:0] AIS_SONET = 3'd5;
  localparam logic [PERS_W-1:0] AIS_SDH = 3'd3;
  localparam logic [PERS_W-1:0] RDI_BOTH = 3'd5;
  localparam logic [2:0] CODE_AIS = 3'b111;
  localparam logic [2:0] CODE_RDI = 3'b110;
  localparam logic [2:0] CODE_BIDIR = 3'b101;

  typedef struct packed {
    fzo_byte_t        last;
    logic [RUN_W-1:0] run;
    fzo_byte_t        acc;
    logic             seen;
  } kbyte_t;

  function automatic kbyte_t kbyte_next(kbyte_t cur, fzo_byte_t data);
    kbyte_t nxt;
    nxt      = cur;
    nxt.last = data;
    if (data != cur.last || cur.run == '0) begin
      nxt.run = 2'd1;
    end else if (cur.run != RUN_ACCEPT) begin
      nxt.run = cur.run + 2'd1;
    end
    if (nxt.run == RUN_ACCEPT) begin
      nxt.acc  = data;
      nxt.seen = 1'b1;
    end
    return nxt;
  endfunction

  // ===========================================================================
  // K1 hold and acceptance
  // ===========================================================================

  fzo_byte_t k1_byte_q;
  kbyte_t    k1_q;
  kbyte_t    k1_d;
  kbyte_t    k2_q;
  kbyte_t    k2_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_byte_q <= '0;
    end else if (k1_stb_i) begin
      k1_byte_q <= k_byte_i;
    end
  end

  assign k1_d = kbyte_next(k1_q, k1_byte_q);
  assign k2_d = kbyte_next(k2_q, k_byte_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_q <= '0;
      k2_q <= '0;
    end else if (k2_stb_i) begin
      k1_q <= k1_d;
      k2_q <= k2_d;
    end
  end

  // ===========================================================================
  // AIS-L and RDI-L persistence
  // ===========================================================================

  typedef struct packed {
    logic              state;
    logic [PERS_W-1:0] count;
  } pers_t;

  function automatic pers_t pers_next(pers_t cur, logic present, logic [PERS_W-1:0] limit);
    pers_t nxt;
    nxt = cur;
    if (present != cur.state) begin
      nxt.count = cur.count + PERS_W'(1);
      if (nxt.count >= limit) begin
        nxt.state = present;
        nxt.count = '0;
      end
    end else begin
      nxt.count = '0;
    end
    return nxt;
  endfunction

  pers_t ais_q;
  pers_t ais_d;
  pers_t rdi_q;
  pers_t rdi_d;

  assign ais_d = pers_next(ais_q, k_byte_i[2:0] == CODE_AIS, cfg_sdh_i ? AIS_SDH : AIS_SONET);
  assign rdi_d = pers_next(rdi_q, k_byte_i[2:0] == CODE_RDI, RDI_BOTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ais_q <= '0;
      rdi_q <= '0;
    end else if (k2_stb_i) begin
      ais_q <= ais_d;
      rdi_q <= rdi_d;
    end
  end

  // ===========================================================================
  // Failure of protocol
  // ===========================================================================

  logic [GAP_W-1:0] gap_q;
  logic [GAP_W-1:0] gap_d;
  logic             incons_d;
  logic             code_d;
  logic             mode_d;
  logic             chan_d;
  logic             fop_d;
  logic             incons_q;
  logic             code_q;
  logic             mode_q;
  logic             chan_q;
  logic             fop_q;
  logic [      3:0] k1_request;

  // Channel of the last transmitted K1, mode of the last transmitted K2
  logic [      3:0] tx_chan_q;
  logic [      2:0] tx_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_chan_q <= '0;
      tx_mode_q <= '0;
    end else if (tx_aps_i.valid) begin
      tx_chan_q <= tx_aps_i.k1[3:0];
      tx_mode_q <= tx_aps_i.k2[2:0];
    end
  end

  // Channel mismatch: accepted K2 bits 1 to 4 against sent K1 bits 5 to 8
  logic [MISMATCH_W-1:0] chan_run_q;
  logic [MISMATCH_W-1:0] chan_run_d;
  logic                  chan_check;

  assign chan_check = !cfg_ring_i && (tx_mode_q == CODE_BIDIR) && k2_d.seen;

  always_comb begin
    chan_run_d = '0;
    if (chan_check && (k2_d.acc[7:4] != tx_chan_q)) begin
      chan_run_d = (chan_run_q == MISMATCH_FOP) ? MISMATCH_FOP : chan_run_q + MISMATCH_W'(1);
    end
  end

  assign chan_d = (chan_run_d == MISMATCH_FOP);

  always_comb begin
    gap_d = gap_q;
    if (k1_d.run == RUN_ACCEPT) begin
      gap_d = '0;
    end else if (gap_q != GAP_FOP) begin
      gap_d = gap_q + GAP_W'(1);
    end
  end

  assign k1_request = k1_d.acc[7:4];
  assign incons_d   = (gap_d == GAP_FOP);

  always_comb begin
    if (cfg_ring_i) begin
      code_d = k2_d.seen && (k2_d.acc[2:1] == 2'b10);
      mode_d = 1'b0;
    end else begin
      code_d = k1_d.seen && ((k1_request == 4'b0011) || (k1_request == 4'b0101) ||
                             (k1_request == 4'b0111) || (k1_request == 4'b1001));
      mode_d = k2_d.seen && (k2_d.acc[3] != cfg_arch_1n_i);
    end
  end

  assign fop_d = incons_d || code_d || mode_d || chan_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q      <= '0;
      incons_q   <= 1'b0;
      code_q     <= 1'b0;
      mode_q     <= 1'b0;
      chan_q     <= 1'b0;
      chan_run_q <= '0;
      fop_q      <= 1'b0;
    end else if (k2_stb_i) begin
      gap_q      <= gap_d;
      incons_q   <= incons_d;
      code_q     <= code_d;
      mode_q     <= mode_d;
      chan_q     <= chan_d;
      chan_run_q <= chan_run_d;
      fop_q      <= fop_d;
    end
  end

  // ===========================================================================
  // APS port
  // ===========================================================================

  logic aps_valid_q;
  logic change_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aps_valid_q <= 1'b0;
      change_q    <= 1'b0;
    end else begin
      aps_valid_q <= k2_stb_i &&
          ((k1_d.acc != k1_q.acc) || (k2_d.acc != k2_q.acc) || (fop_d != fop_q));
      if (k2_stb_i && ((k1_d.acc != k1_q.acc) || (k2_d.acc != k2_q.acc))) begin
        change_q <= !change_q;
      end
    end
  end

  assign aps_o            = '{valid: aps_valid_q, k1: k1_q.acc, k2: k2_q.acc, fop: fop_q};
  assign aps_ais_o        = ais_q.state;
  assign aps_rdi_o        = rdi_q.state;
  assign aps_fop_incons_o = incons_q;
  assign aps_fop_code_o   = code_q;
  assign aps_fop_mode_o   = mode_q;
  assign aps_fop_chan_o   = chan_q;
  assign aps_change_o     = change_q;

  logic unused_tx;

  assign unused_tx = ^{tx_aps_i.fop, tx_aps_i.k1[7:4], tx_aps_i.k2[7:3]};

endmodule
