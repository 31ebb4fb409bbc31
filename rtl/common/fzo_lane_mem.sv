// =============================================================================
// fzo_lane_mem.sv : banked lane state memory with writeback buffer
// =============================================================================

// The low BANK_W record address bits select the bank. Callers place records
// so that real reads in consecutive cycles change banks, and writebacks
// arrive in the order of their reads. A scrub need not change banks, because
// the memory admits it only when its writeback has a buffer entry of its own.
// Three banks serve a lane with three words per column, where two banks
// cannot alternate from the last word of a column to the first of the next.
// There a record can be read again while its update is in flight, so
// FORWARD hands such a read the writeback presented in its data cycle.
module fzo_lane_mem #(
    parameter  int unsigned             DEPTH      = 64,
    parameter  int unsigned             WIDTH      = 32,
    parameter  int unsigned             INFLIGHT   = 16,
    parameter  logic        [WIDTH-1:0] INIT_VALUE = '0,
    parameter  int unsigned             BANKS      = 2,
    parameter  bit                      FORWARD    = 1'b0,
    localparam int unsigned             AW         = $clog2(DEPTH),
    localparam int unsigned             BANK_W     = $clog2(BANKS),
    localparam int unsigned             BANK_DEPTH = DEPTH >> BANK_W,
    localparam int unsigned             BAW        = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // read, datapath event or scrub pseudo-event
    input  logic             rd_valid_i,
    input  logic             rd_rmw_i,
    input  logic             rd_scrub_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic             rd_ready_o,
    output logic             rd_valid_o,
    output logic [WIDTH-1:0] rd_data_o,

    // writeback of a read-modify-write
    input  logic             wb_valid_i,
    input  logic [   AW-1:0] wb_addr_i,
    input  logic [WIDTH-1:0] wb_data_i,
    output logic             wb_drop_o,
    output logic [   AW-1:0] wb_drop_addr_o,

    // host access in idle cycles
    input  logic             host_req_i,
    input  logic             host_write_i,
    input  logic [   AW-1:0] host_addr_i,
    input  logic [WIDTH-1:0] host_wdata_i,
    output logic             host_ack_o,
    output logic [WIDTH-1:0] host_rdata_o,

    output logic init_busy_o
);

  localparam int unsigned IFW = $clog2(INFLIGHT + 1);
  localparam int unsigned QUEUE = 2;

  if (BANKS != 2 && BANKS != 3) begin : g_banks_bad
    $error("fzo_lane_mem takes two or three banks");
  end

  typedef struct packed {
    logic             valid;
    logic [AW-1:0]    addr;
    logic [WIDTH-1:0] data;
  } wbuf_t;

  typedef struct packed {
    logic          valid;
    logic          scrub;
    logic          cancel;
    logic [AW-1:0] addr;
  } flight_t;

  typedef enum logic [2:0] {
    PORT_IDLE,
    PORT_INIT,
    PORT_READ,
    PORT_HOST,
    PORT_DRAIN,
    PORT_DIRECT
  } port_use_e;

  logic [BANK_W-1:0] rd_bank;
  logic [BANK_W-1:0] wb_bank;
  logic [BANK_W-1:0] host_bank;

  assign rd_bank   = rd_addr_i[BANK_W-1:0];
  assign wb_bank   = wb_addr_i[BANK_W-1:0];
  assign host_bank = host_addr_i[BANK_W-1:0];

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic           init_busy_q;
  logic [BAW-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + BAW'(1);
      if (init_addr_q == BAW'(BANK_DEPTH - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = init_busy_q;

  // ===========================================================================
  // In-flight read-modify-writes
  // ===========================================================================

  flight_t [INFLIGHT-1:0] flight_q;
  logic    [     IFW-1:0] flight_count_q;
  logic                   flight_push;
  logic                   flight_pop;
  logic                   flight_addr_hit;
  logic    [INFLIGHT-1:0] flight_scrub_hit;
  logic                   flight_real_later;
  logic                   rd_fire;
  logic                   rd_real_rmw;

  always_comb begin
    flight_addr_hit   = 1'b0;
    flight_scrub_hit  = '0;
    flight_real_later = 1'b0;
    for (int i = 0; i < INFLIGHT; i++) begin
      if (flight_q[i].valid && flight_q[i].addr == rd_addr_i) begin
        flight_addr_hit     = 1'b1;
        flight_scrub_hit[i] = flight_q[i].scrub;
        if (!flight_q[i].scrub && !(i == 0 && wb_valid_i)) begin
          flight_real_later = 1'b1;
        end
      end
    end
  end

  // A scrub takes a bank cycle now and another for its writeback. During a
  // dense run neither is spare, so the scrub starts only on a bank with an
  // empty buffer and no other scrub or host access outstanding. Its two
  // cycles then cost at most one buffer entry until the bank next idles.
  logic [BANKS-1:0] scrub_pend_q;
  logic             scrub_bank_free;
  logic             scrub_fire;
  logic             scrub_retire;
  logic             wbuf_rd_bank_busy;

  assign scrub_bank_free = !scrub_pend_q[rd_bank] && !wbuf_rd_bank_busy &&
      !(host_req_i && host_bank == rd_bank);

  // A scrub never reads a record whose update is still in the pipeline.
  assign rd_ready_o = !init_busy_q && !(rd_scrub_i && (flight_addr_hit || !scrub_bank_free));

  assign rd_fire = rd_valid_i && rd_ready_o;
  assign rd_real_rmw = rd_fire && rd_rmw_i && !rd_scrub_i;
  assign flight_push = rd_fire && rd_rmw_i;
  assign flight_pop = wb_valid_i;

  // Queue kept in order, entry 0 is the oldest read
  flight_t [INFLIGHT-1:0] flight_next;
  logic    [     IFW-1:0] flight_count_next;

  always_comb begin
    flight_next       = flight_q;
    flight_count_next = flight_count_q;

    // A real update of a record under scrub cancels the scrub's writeback.
    // A scrub whose writeback arrives in this cycle is not cancelled,
    // because the bypass hands its data to the real read.
    if (rd_real_rmw) begin
      for (int i = 0; i < INFLIGHT; i++) begin
        if (flight_scrub_hit[i]) begin
          flight_next[i].cancel = 1'b1;
        end
      end
    end

    if (flight_pop) begin
      for (int i = 0; i < INFLIGHT - 1; i++) begin
        flight_next[i] = flight_next[i+1];
      end
      flight_next[INFLIGHT-1] = '0;
      flight_count_next       = flight_count_next - IFW'(1);
    end

    if (flight_push) begin
      for (int i = 0; i < INFLIGHT; i++) begin
        if (IFW'(i) == flight_count_next) begin
          flight_next[i] = '{valid: 1'b1, scrub: rd_scrub_i, cancel: 1'b0, addr: rd_addr_i};
        end
      end
      flight_count_next = flight_count_next + IFW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q       <= '0;
      flight_count_q <= '0;
    end else begin
      flight_q       <= flight_next;
      flight_count_q <= flight_count_next;
    end
  end

  logic wb_keep;
  logic wb_take;
  logic wb_superseded;

  assign wb_drop_o      = wb_valid_i && flight_q[0].cancel;
  assign wb_drop_addr_o = wb_addr_i;
  assign wb_keep        = wb_valid_i && !flight_q[0].cancel;
  assign wb_take        = wb_keep && !wb_superseded;

  // Scrubs of each bank between read and writeback, at most one each
  assign scrub_fire     = rd_fire && rd_scrub_i;
  assign scrub_retire   = wb_valid_i && flight_q[0].scrub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pend_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (scrub_fire && rd_bank == BANK_W'(b)) begin
          scrub_pend_q[b] <= 1'b1;
        end else if (scrub_retire && wb_bank == BANK_W'(b)) begin
          scrub_pend_q[b] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Host port
  // ===========================================================================

  wbuf_t [ BANKS-1:0][QUEUE-1:0] wbuf_q;
  logic  [ BANKS-1:0]            wbuf_fresh_q;
  logic                          host_wbuf_hit;
  logic                          host_fire;
  logic                          host_quiet;
  logic                          host_fire_q;
  logic                          host_ack_q;
  logic  [BANK_W-1:0]            host_bank_q;

  assign wbuf_rd_bank_busy = wbuf_q[rd_bank][0].valid;

  always_comb begin
    host_wbuf_hit = wb_take && wb_addr_i == host_addr_i;
    for (int q = 0; q < QUEUE; q++) begin
      if (wbuf_q[host_bank][q].valid && wbuf_q[host_bank][q].addr == host_addr_i) begin
        host_wbuf_hit = 1'b1;
      end
    end
  end

  // The host may take its bank ahead of a buffered writeback only when that
  // entry was queued in the last cycle and nothing else waits for the bank.
  // A fresh single entry is one a read pushed aside, which real traffic
  // always lets drain in the next cycle, so the host delays it once and adds
  // no second entry. It waits while a scrub of its bank is outstanding.
  assign host_quiet = !rd_fire && !wb_take;
  assign host_fire  = host_req_i && !host_fire_q && !host_ack_q && !init_busy_q
                    && !scrub_pend_q[host_bank]
                    && !(rd_fire && rd_bank == host_bank)
                    && (!wbuf_q[host_bank][0].valid
                        || (!wbuf_q[host_bank][1].valid && (host_quiet
                            || (wbuf_fresh_q[host_bank] && !(wb_take && wb_bank == host_bank)))))
                    && !host_wbuf_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_fire_q <= 1'b0;
      host_ack_q  <= 1'b0;
      host_bank_q <= '0;
    end else begin
      host_fire_q <= host_fire;
      host_ack_q  <= host_fire_q;
      if (host_fire) begin
        host_bank_q <= host_bank;
      end
    end
  end

  assign host_ack_o = host_fire_q;

  // ===========================================================================
  // Banks with writeback buffers
  // ===========================================================================

  logic [BANKS-1:0][WIDTH-1:0] bank_rdata;
  // Buffer moves, read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [BANKS-1:0]            bank_drain;
  logic [BANKS-1:0]            bank_enqueue;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    port_use_e             port_use;
    logic                  take;
    logic                  drain;
    logic                  enqueue;
    logic                  ram_en;
    logic                  ram_write;
    logic      [  BAW-1:0] ram_addr;
    logic      [WIDTH-1:0] ram_wdata;
    wbuf_t     [QUEUE-1:0] queue_next;

    assign take = wb_take && wb_bank == BANK_W'(b);

    // Bank priority: sweep, read, host, oldest buffered write, new write
    always_comb begin
      port_use = PORT_IDLE;
      if (init_busy_q) begin
        port_use = PORT_INIT;
      end else if (rd_fire && rd_bank == BANK_W'(b)) begin
        port_use = PORT_READ;
      end else if (host_fire && host_bank == BANK_W'(b)) begin
        port_use = PORT_HOST;
      end else if (wbuf_q[b][0].valid) begin
        port_use = PORT_DRAIN;
      end else if (take) begin
        port_use = PORT_DIRECT;
      end
    end

    assign drain           = port_use == PORT_DRAIN;
    assign enqueue         = take && port_use != PORT_DIRECT;
    assign bank_drain[b]   = drain;
    assign bank_enqueue[b] = enqueue;

    always_comb begin
      ram_en    = 1'b1;
      ram_write = 1'b0;
      ram_addr  = '0;
      ram_wdata = '0;
      unique case (port_use)
        PORT_INIT: begin
          ram_write = 1'b1;
          ram_addr  = init_addr_q;
          ram_wdata = INIT_VALUE;
        end
        PORT_READ: begin
          ram_addr = BAW'(rd_addr_i >> BANK_W);
        end
        PORT_HOST: begin
          ram_write = host_write_i;
          ram_addr  = BAW'(host_addr_i >> BANK_W);
          ram_wdata = host_wdata_i;
        end
        PORT_DRAIN: begin
          ram_write = 1'b1;
          ram_addr  = BAW'(wbuf_q[b][0].addr >> BANK_W);
          ram_wdata = wbuf_q[b][0].data;
        end
        PORT_DIRECT: begin
          ram_write = 1'b1;
          ram_addr  = BAW'(wb_addr_i >> BANK_W);
          ram_wdata = wb_data_i;
        end
        default: begin
          ram_en = 1'b0;
        end
      endcase
    end

    // Buffer, oldest entry first
    always_comb begin
      queue_next = wbuf_q[b];
      if (drain) begin
        queue_next[0] = queue_next[1];
        queue_next[1] = '0;
      end
      if (enqueue) begin
        if (!queue_next[0].valid) begin
          queue_next[0] = '{valid: 1'b1, addr: wb_addr_i, data: wb_data_i};
        end else begin
          queue_next[1] = '{valid: 1'b1, addr: wb_addr_i, data: wb_data_i};
        end
      end
    end

    // Single entry queued in this cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wbuf_q[b]       <= '0;
        wbuf_fresh_q[b] <= 1'b0;
      end else begin
        wbuf_q[b]       <= queue_next;
        wbuf_fresh_q[b] <= enqueue && !queue_next[1].valid;
      end
    end

    fzo_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .en_i   (ram_en),
        .write_i(ram_write),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Read data with buffer bypass
  // ===========================================================================

  logic              rd_fire_q;
  logic [BANK_W-1:0] rd_bank_q;
  logic [    AW-1:0] rd_addr_q;
  logic [ WIDTH-1:0] rd_buffered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fire_q <= 1'b0;
      rd_bank_q <= '0;
      rd_addr_q <= '0;
    end else begin
      rd_fire_q <= rd_fire;
      if (rd_fire) begin
        rd_bank_q <= rd_bank;
        rd_addr_q <= rd_addr_i;
      end
    end
  end

  // The buffer is compared in the cycle after the read, so a writeback that
  // arrived in the read cycle is already held. The younger entry wins.
  always_comb begin
    rd_buffered = bank_rdata[rd_bank_q];
    if (wbuf_q[rd_bank_q][0].valid && wbuf_q[rd_bank_q][0].addr == rd_addr_q) begin
      rd_buffered = wbuf_q[rd_bank_q][0].data;
    end
    if (wbuf_q[rd_bank_q][1].valid && wbuf_q[rd_bank_q][1].addr == rd_addr_q) begin
      rd_buffered = wbuf_q[rd_bank_q][1].data;
    end
  end

  // ===========================================================================
  // Forward of an update in flight
  // ===========================================================================

  if (FORWARD) begin : g_forward
    logic forward_q;
    logic forward_rmw_q;
    logic wb_forward;

    // A real read of a record whose real update writes back in the next
    // cycle takes that writeback as its data. The writeback is then not
    // written, because the read's own writeback follows with a newer record.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_q     <= 1'b0;
        forward_rmw_q <= 1'b0;
      end else begin
        forward_q     <= rd_fire && !rd_scrub_i && flight_real_later;
        forward_rmw_q <= rd_rmw_i;
      end
    end

    assign wb_forward    = forward_q && wb_keep && wb_addr_i == rd_addr_q;
    assign wb_superseded = wb_forward && forward_rmw_q;
    assign rd_data_o     = wb_forward ? wb_data_i : rd_buffered;
  end else begin : g_no_forward
    logic unused_forward;

    assign wb_superseded  = 1'b0;
    assign rd_data_o      = rd_buffered;
    assign unused_forward = flight_real_later;
  end

  assign rd_valid_o   = rd_fire_q;
  assign host_rdata_o = bank_rdata[host_bank_q];

endmodule
