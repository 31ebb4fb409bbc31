// =============================================================================
// fzo_trace_mem.sv : expected, candidate and accepted trace bytes
// =============================================================================

module fzo_trace_mem #(
    parameter  int unsigned ENTRY_NUM = 64,
    parameter  int unsigned MSG_LEN   = 64,
    parameter  int unsigned LANES     = 4,
    parameter  int unsigned ROW_BYTES = 8,
    parameter  bit          PIPE      = 1'b0,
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

  logic               host_take;
  logic               host_busy;
  logic [  LANES-1:0] host_wait_q;
  logic [  LANES-1:0] host_here;
  logic [  LANES-1:0] host_here_q;
  logic               host_ack_q;
  logic               host_write_q;
  logic               host_acc_q;
  logic [LANE_IW-1:0] host_lane_q;
  logic [ WSEL_W-1:0] host_wsel_q;
  logic [  ROW_W-1:0] host_row;
  logic [ WSEL_W-1:0] host_wsel;
  row_t [  LANES-1:0] lane_host_row;
  row_t               host_row_q;

  if (WORDS_PER_ROW > 1) begin : g_wsel
    assign host_row  = ROW_W'(host_word_i >> WSEL_W);
    assign host_wsel = WSEL_W'(host_word_i);
  end else begin : g_wone
    assign host_row  = ROW_W'(host_word_i);
    assign host_wsel = '0;
  end

  // The datapath has the read ports, so the host waits for a free cycle of
  // its lane. A request is never taken again in its own acknowledge cycle.
  assign host_busy = |host_wait_q || |host_here_q || host_ack_q;
  assign host_take = host_req_i && !host_busy && !init_busy_q && (PIPE || !dp_valid_i[host_lane_i]);

  if (PIPE) begin : g_seq_pipe
    // The request is registered into its lane before the read, and the row
    // read is registered before the acknowledge, to keep the entry index and
    // the tile multiplexers of deep memories off the RAM pins
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_wait_q <= '0;
        host_ack_q  <= 1'b0;
      end else begin
        host_ack_q <= |host_here_q;
        for (int l = 0; l < LANES; l++) begin
          if (host_take && host_lane_i == LANE_IW'(l)) begin
            host_wait_q[l] <= 1'b1;
          end else if (host_here[l]) begin
            host_wait_q[l] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (|host_here_q) begin
        host_row_q <= lane_host_row[host_lane_q];
      end
    end
  end else begin : g_seq_direct
    assign host_wait_q = '0;
    assign host_ack_q  = |host_here_q;
    assign host_row_q  = lane_host_row[host_lane_q];
  end

  assign host_ack_o = host_ack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_here_q  <= '0;
      host_write_q <= 1'b0;
      host_acc_q   <= 1'b0;
      host_lane_q  <= '0;
      host_wsel_q  <= '0;
    end else begin
      host_here_q <= host_here;
      if (host_take) begin
        host_write_q <= host_write_i;
        host_acc_q   <= host_acc_i;
        host_lane_q  <= host_lane_i;
        host_wsel_q  <= host_wsel;
      end
    end
  end

  // Host word of the row read
  logic [31:0] host_word;

  always_comb begin
    host_word = '0;
    for (int b = 0; b < 4; b++) begin
      host_word[31-8*b-:8] = host_row_q[8*(4*host_wsel_q+b)+:8];
    end
  end

  assign host_rdata_o = host_ack_q ? host_word : '0;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic                  rd_en;
    addr_t                 rd_addr;
    addr_t                 host_rd_addr;
    logic  [  ENTRY_W-1:0] host_rd_entry;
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
    logic                  store;
    logic                  store_buf;
    addr_t                 store_addr;
    logic  [    COL_W-1:0] store_col;
    logic  [          7:0] store_byte;
    row_t                  store_row;
    logic                  exp_wr_en;
    addr_t                 exp_wr_addr;
    row_t                  exp_wr_data;
    row_t                  exp_merge;
    row_t                  cand_merge;

    assign sel = sel_q[dp_entry_i[l]];

    always_comb begin
      rd_en   = dp_valid_i[l] || host_here[l];
      rd_addr = row_addr(dp_entry_i[l], dp_pos_i[l][POS_W-1-:ROW_W]);
      if (!dp_valid_i[l]) begin
        rd_addr = host_rd_addr;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dp_valid_q <= 1'b0;
        dp_entry_q <= '0;
        dp_col_q   <= '0;
        dp_addr_q  <= '0;
        dp_sel_q   <= 1'b0;
      end else begin
        dp_valid_q <= dp_valid_i[l];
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

    // -------------------------------------------------------------------------
    // Host access
    // -------------------------------------------------------------------------

    if (PIPE) begin : g_host_pipe
      // A registered store writes one cycle after the swap, so a host read
      // in that cycle would miss the last byte of a newly accepted message
      assign host_here[l] = host_wait_q[l] && !dp_valid_i[l] && !store;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          host_addr_q <= '0;
        end else if (host_take && host_lane_i == LANE_IW'(l)) begin
          host_addr_q <= row_addr(host_entry_i, host_row);
        end
      end

      assign host_rd_addr = host_addr_q;
    end else begin : g_host_direct
      assign host_here[l] = host_take && host_lane_i == LANE_IW'(l);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          host_addr_q <= '0;
        end else if (host_here[l]) begin
          host_addr_q <= rd_addr;
        end
      end

      assign host_rd_addr = row_addr(host_entry_i, host_row);
    end

    assign host_rd_entry = ENTRY_W'(host_rd_addr >> ROW_W);

    // The select bit is taken in the read cycle, so a swap in that cycle
    // leaves the read with the trace accepted before it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_sel_q <= 1'b0;
      end else if (host_here[l]) begin
        host_sel_q <= sel_q[host_rd_entry];
      end
    end

    // Host word merged into the row for a write
    always_comb begin
      exp_merge = exp_row;
      for (int b = 0; b < 4; b++) begin
        exp_merge[8*(4*host_wsel_q+b)+:8] = host_wdata_i[31-8*b-:8];
      end
    end

    always_comb begin
      lane_host_row[l] = host_acc_q ? buf_row[host_sel_q] : exp_row;
      if (PIPE && host_write_q) begin
        lane_host_row[l] = exp_merge;
      end
    end

    always_comb begin
      exp_wr_en   = host_ack_q && host_write_q && host_lane_q == LANE_IW'(l);
      exp_wr_addr = host_addr_q;
      exp_wr_data = PIPE ? host_row_q : exp_merge;
      if (init_busy_q) begin
        exp_wr_en   = 1'b1;
        exp_wr_addr = init_addr_q;
        exp_wr_data = '0;
      end
    end

    // -------------------------------------------------------------------------
    // Candidate byte store
    // -------------------------------------------------------------------------

    if (PIPE) begin : g_store_pipe
      logic              store_q;
      logic              store_buf_q;
      addr_t             store_addr_q;
      logic  [COL_W-1:0] store_col_q;
      logic  [      7:0] store_byte_q;
      row_t              store_row_q;

      // The candidate row is registered before its merge, to keep the tile
      // multiplexer of the read off the write data pins
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          store_q <= 1'b0;
        end else begin
          store_q <= dp_valid_q && dp_store_i[l];
        end
      end

      always_ff @(posedge clk) begin
        if (dp_valid_q) begin
          store_buf_q  <= !dp_sel_q;
          store_addr_q <= dp_addr_q;
          store_col_q  <= dp_col_q;
          store_byte_q <= dp_byte_i[l];
          store_row_q  <= buf_row[!dp_sel_q];
        end
      end

      assign store      = store_q;
      assign store_buf  = store_buf_q;
      assign store_addr = store_addr_q;
      assign store_col  = store_col_q;
      assign store_byte = store_byte_q;
      assign store_row  = store_row_q;
    end else begin : g_store_direct
      assign store      = dp_valid_q && dp_store_i[l];
      assign store_buf  = !dp_sel_q;
      assign store_addr = dp_addr_q;
      assign store_col  = dp_col_q;
      assign store_byte = dp_byte_i[l];
      assign store_row  = buf_row[!dp_sel_q];
    end

    always_comb begin
      cand_merge                 = store_row;
      cand_merge[8*store_col+:8] = store_byte;
    end

    // -------------------------------------------------------------------------
    // RAMs
    // -------------------------------------------------------------------------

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
        wr_en   = store && store_buf == 1'(b);
        wr_addr = store_addr;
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

endmodule
