// =============================================================================
// fzo_trace_mem.sv : expected, candidate and accepted trace bytes
// =============================================================================

module fzo_trace_mem #(
    parameter  int unsigned ENTRY_NUM = 64,
    parameter  int unsigned MSG_LEN   = 64,
    parameter  int unsigned LANES     = 4,
    parameter  int unsigned ROW_BYTES = 8,
    localparam int unsigned ENTRY_W   = (ENTRY_NUM > 1) ? $clog2(ENTRY_NUM) : 1,
    localparam int unsigned POS_W     = $clog2(MSG_LEN),
    localparam int unsigned WORD_W    = $clog2(MSG_LEN / 4),
    localparam int unsigned LANE_IW   = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk,
    input logic rst_n,

    // datapath access, one byte per lane and cycle
    input  logic [LANES-1:0]              dp_valid_i,
    input  logic [LANES-1:0][ENTRY_W-1:0] dp_entry_i,
    input  logic [LANES-1:0][  POS_W-1:0] dp_pos_i,
    output logic [LANES-1:0][        7:0] dp_exp_o,
    output logic [LANES-1:0][        7:0] dp_acc_o,
    output logic [LANES-1:0][        7:0] dp_cand_o,

    // store and swap, in the cycle after the access
    input logic [LANES-1:0]      dp_store_i,
    input logic [LANES-1:0][7:0] dp_byte_i,
    input logic [LANES-1:0]      dp_swap_i,

    // host word access in free cycles
    input  logic               host_req_i,
    input  logic               host_write_i,
    input  logic               host_acc_i,
    input  logic [LANE_IW-1:0] host_lane_i,
    input  logic [ENTRY_W-1:0] host_entry_i,
    input  logic [ WORD_W-1:0] host_word_i,
    input  logic [       31:0] host_wdata_i,
    output logic               host_ack_o,
    output logic [       31:0] host_rdata_o,

    output logic init_busy_o
);

  localparam int unsigned ROW_NUM = MSG_LEN / ROW_BYTES;
  localparam int unsigned ROW_W = $clog2(ROW_NUM);
  localparam int unsigned COL_W = $clog2(ROW_BYTES);
  localparam int unsigned DEPTH = ENTRY_NUM * ROW_NUM;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned WIDTH = ROW_BYTES * 8;
  localparam int unsigned WORDS_PER_ROW = ROW_BYTES / 4;
  localparam int unsigned WSEL_W = (WORDS_PER_ROW > 1) ? $clog2(WORDS_PER_ROW) : 1;

  typedef logic [WIDTH-1:0] row_t;
  typedef logic [AW-1:0] addr_t;

  // Row byte b sits in bits 8b+7:8b, unlike a host word, which carries its
  // first byte in bits 31:24
  function automatic logic [7:0] row_byte(row_t row, logic [COL_W-1:0] col);
    return row[8*col+:8];
  endfunction

  function automatic addr_t row_addr(logic [ENTRY_W-1:0] entry, logic [ROW_W-1:0] row);
    return addr_t'({entry, row});
  endfunction

  // ===========================================================================
  // Initialization sweep of the expected trace and both message buffers
  // ===========================================================================

  logic  init_busy_q;
  addr_t init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + AW'(1);
      if (init_addr_q == AW'(DEPTH - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = init_busy_q;

  // ===========================================================================
  // Host sequencing
  // ===========================================================================

  logic               host_fire;
  logic               host_fire_q;
  logic               host_write_q;
  logic               host_acc_q;
  logic [LANE_IW-1:0] host_lane_q;
  logic [ WSEL_W-1:0] host_wsel_q;
  logic [  ROW_W-1:0] host_row;
  logic [ WSEL_W-1:0] host_wsel;

  // The datapath has the read ports, so the host waits for a free cycle of
  // its lane. It never fires in its own acknowledge cycle.
  assign host_fire = host_req_i && !host_fire_q && !init_busy_q && !dp_valid_i[host_lane_i];

  if (WORDS_PER_ROW > 1) begin : g_wsel
    assign host_row  = ROW_W'(host_word_i >> WSEL_W);
    assign host_wsel = WSEL_W'(host_word_i);
  end else begin : g_wone
    assign host_row  = ROW_W'(host_word_i);
    assign host_wsel = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_fire_q  <= 1'b0;
      host_write_q <= 1'b0;
      host_acc_q   <= 1'b0;
      host_lane_q  <= '0;
      host_wsel_q  <= '0;
    end else begin
      host_fire_q <= host_fire;
      if (host_fire) begin
        host_write_q <= host_write_i;
        host_acc_q   <= host_acc_i;
        host_lane_q  <= host_lane_i;
        host_wsel_q  <= host_wsel;
      end
    end
  end

  assign host_ack_o = host_fire_q;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [LANES-1:0][31:0] lane_host_word;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic                  host_here;
    logic                  host_here_q;
    logic                  rd_en;
    addr_t                 rd_addr;
    row_t                  exp_row;
    row_t  [          1:0] buf_row;
    logic  [ENTRY_NUM-1:0] sel_q;
    logic                  sel;
    logic                  dp_valid_q;
    logic  [  ENTRY_W-1:0] dp_entry_q;
    logic  [    COL_W-1:0] dp_col_q;
    addr_t                 dp_addr_q;
    addr_t                 host_addr_q;
    logic                  host_sel_q;
    logic                  dp_sel_q;
    logic                  exp_wr_en;
    addr_t                 exp_wr_addr;
    row_t                  exp_wr_data;
    row_t                  exp_merge;
    row_t                  cand_merge;

    assign host_here = host_fire && host_lane_i == LANE_IW'(l);
    assign sel       = sel_q[dp_entry_i[l]];

    always_comb begin
      rd_en   = dp_valid_i[l] || host_here;
      rd_addr = row_addr(dp_entry_i[l], dp_pos_i[l][POS_W-1-:ROW_W]);
      if (!dp_valid_i[l]) begin
        rd_addr = row_addr(host_entry_i, host_row);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dp_valid_q  <= 1'b0;
        host_here_q <= 1'b0;
        dp_entry_q  <= '0;
        dp_col_q    <= '0;
        dp_addr_q   <= '0;
        dp_sel_q    <= 1'b0;
      end else begin
        dp_valid_q  <= dp_valid_i[l];
        host_here_q <= host_here;
        if (dp_valid_i[l]) begin
          dp_entry_q <= dp_entry_i[l];
          dp_col_q   <= COL_W'(dp_pos_i[l]);
          dp_addr_q  <= rd_addr;
          dp_sel_q   <= sel;
        end
      end
    end

    // Select bits: buffer sel holds the accepted message
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sel_q <= '0;
      end else if (dp_valid_q && dp_swap_i[l]) begin
        sel_q[dp_entry_q] <= !sel_q[dp_entry_q];
      end
    end

    // Datapath bytes
    assign dp_exp_o[l]  = row_byte(exp_row, dp_col_q);
    assign dp_acc_o[l]  = row_byte(buf_row[dp_sel_q], dp_col_q);
    assign dp_cand_o[l] = row_byte(buf_row[!dp_sel_q], dp_col_q);

    // Host word, merged into the row for a write
    always_comb begin
      exp_merge = exp_row;
      for (int b = 0; b < 4; b++) begin
        exp_merge[8*(4*host_wsel_q+b)+:8] = host_wdata_i[31-8*b-:8];
      end
    end

    always_comb begin
      row_t row;
      row               = host_acc_q ? buf_row[host_sel_q] : exp_row;
      lane_host_word[l] = '0;
      for (int b = 0; b < 4; b++) begin
        lane_host_word[l][31-8*b-:8] = row[8*(4*host_wsel_q+b)+:8];
      end
    end

    // Candidate byte merged into the row read in the access cycle
    always_comb begin
      cand_merge                = buf_row[!dp_sel_q];
      cand_merge[8*dp_col_q+:8] = dp_byte_i[l];
    end

    // The select bit is taken in the read cycle, so a swap in that cycle
    // leaves the read with the trace accepted before it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_addr_q <= '0;
        host_sel_q  <= 1'b0;
      end else if (host_here) begin
        host_addr_q <= rd_addr;
        host_sel_q  <= sel_q[host_entry_i];
      end
    end

    always_comb begin
      exp_wr_en   = host_here_q && host_write_q;
      exp_wr_addr = host_addr_q;
      exp_wr_data = exp_merge;
      if (init_busy_q) begin
        exp_wr_en   = 1'b1;
        exp_wr_addr = init_addr_q;
        exp_wr_data = '0;
      end
    end

    fzo_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_exp (
        .clk      (clk),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(exp_row),
        .wr_en_i  (exp_wr_en),
        .wr_addr_i(exp_wr_addr),
        .wr_data_i(exp_wr_data)
    );

    for (genvar b = 0; b < 2; b++) begin : g_buf
      logic  wr_en;
      addr_t wr_addr;
      row_t  wr_data;

      always_comb begin
        wr_en   = dp_valid_q && dp_store_i[l] && dp_sel_q == 1'(!b);
        wr_addr = dp_addr_q;
        wr_data = cand_merge;
        if (init_busy_q) begin
          wr_en   = 1'b1;
          wr_addr = init_addr_q;
          wr_data = '0;
        end
      end

      fzo_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_buf (
          .clk      (clk),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_addr),
          .rd_data_o(buf_row[b]),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data)
      );
    end
  end

  assign host_rdata_o = host_fire_q ? lane_host_word[host_lane_q] : '0;

endmodule
