// =============================================================================
// fzo_lane_mem_repeat_formal.sv : lane memory under the 12-slot word rotation
// =============================================================================

module fzo_lane_mem_repeat_formal #(
    parameter  int unsigned             DEPTH      = 8,
    parameter  int unsigned             WIDTH      = 4,
    parameter  int unsigned             LATENCY    = 4,
    parameter  logic        [WIDTH-1:0] INIT_VALUE = 4'hA,
    localparam int unsigned             AW         = $clog2(DEPTH),
    localparam int unsigned             WORDS      = 3
) (
    input logic clk,
    input logic rst_n,

    input logic          word_valid_i,
    input logic          event_i,
    input logic [AW-3:0] row_i,
    input logic          clear_i,
    input logic          scrub_i,
    input logic [AW-1:0] scrub_addr_i,
    input logic          host_req_i,
    input logic [AW-1:0] host_addr_i
);

  logic             rd_valid;
  logic             rd_scrub;
  logic [   AW-1:0] rd_addr;
  logic             rd_ready;
  logic             rd_valid_out;
  logic [WIDTH-1:0] rd_data;
  logic             wb_valid;
  logic [   AW-1:0] wb_addr;
  logic [WIDTH-1:0] wb_data;
  logic             wb_drop;
  logic [   AW-1:0] wb_drop_addr;
  logic             host_req;
  logic [   AW-1:0] host_addr;
  logic             host_ack;
  logic [WIDTH-1:0] host_rdata;
  logic             init_busy;

  // ===========================================================================
  // Start in reset
  // ===========================================================================

  logic             started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Word rotation, scrub and host
  // ===========================================================================

  // Valid words walk the three banks in turn, as the three slots of a lane
  // do, and an event reads record {row, word}. So a record can be read again
  // three cycles after its last read. Idle cycles may offer a scrub.
  logic [   1:0] word_q;
  logic          real_read;
  logic          host_busy_q;
  logic [AW-1:0] host_addr_q;

  assign real_read = word_valid_i && event_i;
  assign rd_scrub  = !word_valid_i;
  assign rd_valid  = rst_n && !init_busy && (real_read || (!word_valid_i && scrub_i));
  assign rd_addr   = word_valid_i ? {row_i, word_q} : scrub_addr_i;
  assign host_req  = host_busy_q || host_req_i;
  assign host_addr = host_busy_q ? host_addr_q : host_addr_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q      <= '0;
      host_busy_q <= 1'b0;
      host_addr_q <= '0;
    end else begin
      if (word_valid_i) begin
        word_q <= (word_q == 2'(WORDS - 1)) ? '0 : word_q + 2'd1;
      end
      if (host_ack) begin
        host_busy_q <= 1'b0;
      end else if (host_req && !host_busy_q) begin
        host_busy_q <= 1'b1;
        host_addr_q <= host_addr_i;
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      assume (!(scrub_i && scrub_addr_i[1:0] == 2'd3));
      assume (!(host_req_i && host_addr_i[1:0] == 2'd3));
    end
  end

  // ===========================================================================
  // Update pipeline
  // ===========================================================================

  // Read data arrives one cycle after the read and the writeback leaves
  // LATENCY cycles after it, as in the path monitors. A real update counts
  // the record up or clears it, and a scrub writes the record back unchanged.
  typedef struct packed {
    logic             valid;
    logic             scrub;
    logic             clear;
    logic [AW-1:0]    addr;
    logic [WIDTH-1:0] data;
  } stage_t;

  stage_t read_q;
  stage_t update;
  stage_t pipe_q [LATENCY-1];

  always_comb begin
    update      = read_q;
    update.data = read_q.scrub ? rd_data : read_q.clear ? '0 : rd_data + WIDTH'(1);
  end

  assign wb_valid = pipe_q[LATENCY-2].valid;
  assign wb_addr  = pipe_q[LATENCY-2].addr;
  assign wb_data  = pipe_q[LATENCY-2].data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      for (int i = 0; i < LATENCY - 1; i++) pipe_q[i] <= '0;
    end else begin
      read_q <= '{
          valid: rd_valid && rd_ready,
          scrub: rd_scrub,
          clear: clear_i,
          addr: rd_addr,
          data: '0
      };
      pipe_q[0] <= update;
      for (int i = 1; i < LATENCY - 1; i++) pipe_q[i] <= pipe_q[i-1];
    end
  end

  // ===========================================================================
  // Record model and property
  // ===========================================================================

  // The model takes every real update in read order, so a read must return
  // the record as its last real update left it, written back or not.
  logic [WIDTH-1:0] model_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < DEPTH; a++) model_q[a] <= INIT_VALUE;
    end else if (read_q.valid && !read_q.scrub) begin
      model_q[read_q.addr] <= read_q.clear ? '0 : model_q[read_q.addr] + WIDTH'(1);
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      check_read_newest : assert (!read_q.valid || rd_data == model_q[read_q.addr]);
    end
  end

  // A read meets the writeback of its own record in its data cycle
  always_comb begin
    if (rst_n && started_q) begin
      cover_forward :
      cover (read_q.valid && !read_q.scrub && wb_valid && !wb_drop && wb_addr == read_q.addr);
    end
  end

  fzo_lane_mem #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .INFLIGHT  (LATENCY),
      .INIT_VALUE(INIT_VALUE),
      .BANKS     (WORDS),
      .FORWARD   (1'b1)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (rd_valid),
      .rd_rmw_i      (1'b1),
      .rd_scrub_i    (rd_scrub),
      .rd_addr_i     (rd_addr),
      .rd_ready_o    (rd_ready),
      .rd_valid_o    (rd_valid_out),
      .rd_data_o     (rd_data),
      .wb_valid_i    (wb_valid),
      .wb_addr_i     (wb_addr),
      .wb_data_i     (wb_data),
      .wb_drop_o     (wb_drop),
      .wb_drop_addr_o(wb_drop_addr),
      .host_req_i    (host_req),
      .host_write_i  (1'b0),
      .host_addr_i   (host_addr),
      .host_wdata_i  ('0),
      .host_ack_o    (host_ack),
      .host_rdata_o  (host_rdata),
      .init_busy_o   (init_busy)
  );

  logic unused_port;
  assign unused_port = ^{rd_valid_out, wb_drop_addr, host_rdata};

endmodule
