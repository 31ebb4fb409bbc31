// =============================================================================
// tb_lane_mem.sv : lane memory traffic, races, host and reset tests
// =============================================================================

`timescale 1ns / 1ps

module tb_lane_mem #(
    parameter int unsigned DEPTH    = 64,
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned INFLIGHT = 16,
    parameter int unsigned LATENCY  = 10,
    parameter int unsigned BANKS    = 2,
    parameter bit          FORWARD  = 1'b0
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = DEPTH >> BANK_W;
  localparam logic [WIDTH-1:0] INIT_VALUE = WIDTH'(64'h5A5A_C3C3_0F0F_9696);

  // Saturated traffic runs bursts of reads, then a gap long enough for the
  // writebacks to finish and two quiet cycles to follow.
  localparam int unsigned BURST = 8;
  localparam int unsigned GAP = LATENCY + 3;
  localparam int unsigned WINDOW = BURST + GAP;
  localparam int unsigned HOST_WAIT_MAX = 2 * WINDOW - 2;
  localparam int unsigned HOT_RECORDS = (BANK_DEPTH < 4) ? BANK_DEPTH : 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic             clk;
  logic             rst_n;
  logic             rd_valid;
  logic             rd_rmw;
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
  logic             host_write;
  logic [   AW-1:0] host_addr;
  logic [WIDTH-1:0] host_wdata;
  logic             host_ack;
  logic [WIDTH-1:0] host_rdata;
  logic             init_busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fzo_lane_mem #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .INFLIGHT  (INFLIGHT),
      .INIT_VALUE(INIT_VALUE),
      .BANKS     (BANKS),
      .FORWARD   (FORWARD)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (rd_valid),
      .rd_rmw_i      (rd_rmw),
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
      .host_write_i  (host_write),
      .host_addr_i   (host_addr),
      .host_wdata_i  (host_wdata),
      .host_ack_o    (host_ack),
      .host_rdata_o  (host_rdata),
      .init_busy_o   (init_busy)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    logic [AW-1:0]    addr;
    bit               scrub;
    bit               killed;
    bit               superseded;
    logic [WIDTH-1:0] data;
    int unsigned      issue;
  } flight_t;

  typedef struct {
    bit               valid;
    logic [AW-1:0]    addr;
    logic [WIDTH-1:0] data;
  } stage_t;

  logic        [ WIDTH-1:0] model         [  DEPTH];
  flight_t                  flight        [      $];
  stage_t                   pipe          [LATENCY];

  // Read accepted in the previous cycle, checked against its expected data
  bit                       read_pending;
  logic        [    AW-1:0] read_addr;
  logic        [ WIDTH-1:0] read_expect;
  bit                       read_rmw;
  bit                       read_due;

  string                    test_name;
  int unsigned              seed;
  int unsigned              cycle;
  int unsigned              cycles_total;
  int unsigned              load_pct;
  int unsigned              event_pct;
  int unsigned              host_pct;
  int unsigned              scrub_pct;
  bit                       saturate;
  bit                       adversarial;
  bit                       dense;
  bit                       repeat_run;
  int unsigned              rows;
  int unsigned              scrub_step;
  int unsigned              scrub_hits    [  DEPTH];
  bit                       traffic_on;
  bit                       host_on;

  // Figures
  int unsigned              reads;
  int unsigned              scrubs;
  int unsigned              scrub_refused;
  int unsigned              drops;
  int unsigned              forwards;
  int unsigned              host_done;
  int unsigned              host_wait;
  int unsigned              host_wait_max;
  int unsigned              init_cycles;

  // Stream state
  logic        [BANK_W-1:0] parity;
  bit                       next_word;
  bit                       next_event;
  bit                       last_read;
  logic        [    AW-1:0] scrub_ptr;
  int unsigned              burst_pos;
  bit                       host_ack_seen;

  function automatic void fail(string why);
    $display("TEST FAILED: %s at cycle %0d", why, cycle);
    $fatal(1, "TEST FAILED: %s", why);
  endfunction

  function automatic void model_reset();
    for (int a = 0; a < DEPTH; a++) begin
      model[a] = INIT_VALUE;
    end
    flight.delete();
    for (int i = 0; i < LATENCY; i++) begin
      pipe[i].valid = 1'b0;
    end
    read_pending = 1'b0;
    read_due     = 1'b0;
  endfunction

  // With three banks the bank field value 3 names no record
  function automatic bit in_bank(logic [AW-1:0] addr);
    return 32'(addr[BANK_W-1:0]) < BANKS;
  endfunction

  function automatic logic [BANK_W-1:0] bank_after(logic [BANK_W-1:0] bank);
    return (32'(bank) + 1 == BANKS) ? '0 : bank + BANK_W'(1);
  endfunction

  function automatic logic [AW-1:0] record_of(logic [AW-1:0] addr);
    logic [AW-1:0] result;
    result = addr;
    if (!in_bank(addr)) begin
      result[BANK_W-1:0] = '0;
    end
    return result;
  endfunction

  function automatic bit real_in_flight(logic [AW-1:0] addr);
    foreach (flight[i]) begin
      if (flight[i].addr == addr && !flight[i].scrub) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Index of the newest real update of a record in flight, or -1
  function automatic int newest_real(logic [AW-1:0] addr);
    int found;
    found = -1;
    foreach (flight[i]) begin
      if (flight[i].addr == addr && !flight[i].scrub) begin
        found = i;
      end
    end
    return found;
  endfunction

  function automatic bit any_in_flight(logic [AW-1:0] addr);
    foreach (flight[i]) begin
      if (flight[i].addr == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Cycle tasks
  // ===========================================================================

  task automatic check_read_data();
    if (read_due && rd_data !== read_expect) begin
      fail($sformatf("read of record %0d returned %h, expected %h", read_addr, rd_data, read_expect
           ));
    end
    read_due = 1'b0;
  endtask

  // Outputs registered at the last edge. With FORWARD the read data can be
  // the writeback of this cycle, so it is checked once the inputs are set.
  task automatic check_registered();
    if (rd_valid_out !== read_pending) begin
      fail($sformatf("rd_valid_o %0b, expected %0b", rd_valid_out, read_pending));
    end
    read_due     = read_pending;
    read_pending = 1'b0;
    if (!FORWARD) begin
      check_read_data();
    end

    if (host_ack) begin
      if (!host_req) begin
        fail("host_ack_o without a request");
      end
      if (!host_write && host_rdata !== model[host_addr]) begin
        fail($sformatf(
             "host read of record %0d returned %h, expected %h",
             host_addr,
             host_rdata,
             model[host_addr]
             ));
      end
      if (host_write) begin
        model[host_addr] = host_wdata;
      end
      host_done++;
      if (host_wait > host_wait_max) begin
        host_wait_max = host_wait;
      end
    end
  endtask

  // Next cycle's real event, decided a cycle early so a scrub can avoid its bank
  task automatic plan_next();
    if (!traffic_on) begin
      next_word  = 1'b0;
      next_event = 1'b0;
    end else if (saturate) begin
      next_word  = burst_pos < BURST;
      next_event = next_word;
      burst_pos  = (burst_pos + 1 == WINDOW) ? 0 : burst_pos + 1;
    end else begin
      next_word  = ($urandom_range(99) < load_pct);
      next_event = next_word && ($urandom_range(99) < event_pct);
    end
  endtask

  task automatic drive_cycle();
    bit     this_word;
    bit     this_event;
    stage_t out;

    this_word  = next_word;
    this_event = next_event;
    plan_next();

    // writeback pipeline
    out = pipe[LATENCY-1];
    for (int i = LATENCY - 1; i > 0; i--) begin
      pipe[i] = pipe[i-1];
    end
    pipe[0].valid = 1'b0;
    wb_valid      = out.valid;
    wb_addr       = out.valid ? out.addr : AW'($urandom);
    wb_data       = out.valid ? out.data : WIDTH'($urandom);

    // read: real event on the word's own bank, else maybe a scrub
    rd_valid      = 1'b0;
    rd_rmw        = 1'b0;
    rd_scrub      = 1'b0;
    rd_addr       = AW'($urandom);
    if (adversarial) begin
      // One bank only, a read and a writeback every other cycle, so the
      // bank never idles and the host must win quiet cycles from the buffer
      logic [AW-1:0] addr;
      bit            found;
      found = 1'b0;
      for (int tries = 0; tries < 8 && !found; tries++) begin
        addr  = AW'($urandom_range(HOT_RECORDS - 1)) << BANK_W;
        found = !real_in_flight(addr);
      end
      if (traffic_on && cycle % 2 == 0 && found) begin
        rd_valid = 1'b1;
        rd_rmw   = 1'b1;
        rd_addr  = addr;
      end
    end else if (this_word && this_event && repeat_run) begin
      // Records of the word's own bank from a few rows, so a record comes
      // back after every BANKS valid words, while its update is in flight
      rd_valid = 1'b1;
      rd_rmw   = ($urandom_range(99) < 90);
      rd_addr  = {AW'($urandom_range(rows - 1)), parity};
    end else if (this_word && this_event) begin
      logic [AW-1:0] addr;
      bit            found;
      found = 1'b0;
      for (int tries = 0; tries < 4 && !found; tries++) begin
        addr  = {AW'($urandom) >> BANK_W, parity};
        found = !real_in_flight(addr);
      end
      if (found) begin
        rd_valid = 1'b1;
        rd_rmw   = ($urandom_range(99) < 90);
        rd_addr  = addr;
      end
    end else if (traffic_on && (dense || !last_read) && $urandom_range(99) < scrub_pct) begin
      // A dense run offers the scrub on whatever bank it walks, so it must
      // wait for the memory to admit it.
      logic [AW-1:0] addr;
      addr = record_of(scrub_ptr);
      if (next_event && !dense) begin
        addr[BANK_W-1:0] = this_word ? parity : bank_after(parity);
      end
      rd_valid = 1'b1;
      rd_rmw   = 1'b1;
      rd_scrub = 1'b1;
      rd_addr  = addr;
    end
    if (this_word) begin
      parity = bank_after(parity);
    end
  endtask

  // Host request, held until acknowledged
  task automatic drive_host();
    if (host_ack_seen) begin
      host_req      = 1'b0;
      host_ack_seen = 1'b0;
    end else if (host_ack) begin
      host_ack_seen = 1'b1;
    end else if (host_req) begin
      host_wait++;
    end else if (host_on && !init_busy && $urandom_range(99) < host_pct) begin
      host_req = 1'b1;
      host_write = $urandom_range(1);
      host_addr = adversarial ? AW'($urandom_range(HOT_RECORDS - 1)) << BANK_W :
          record_of(AW'($urandom));
      host_wdata = WIDTH'({$urandom, $urandom});
      host_wait = 1;
    end
  endtask

  // Acceptance and same-cycle writes, seen just before the edge
  task automatic settle_cycle();
    bit take;

    check_read_data();
    if (rd_valid && init_busy) begin
      fail("read offered during the sweep");
    end

    // writeback against the oldest in-flight read
    take = 1'b0;
    if (wb_valid) begin
      flight_t head;
      if (flight.size() == 0) begin
        fail("writeback with nothing in flight");
      end
      head = flight.pop_front();
      if (wb_drop !== head.killed) begin
        fail($sformatf("wb_drop_o %0b for record %0d, expected %0b", wb_drop, wb_addr, head.killed
             ));
      end
      if (wb_drop && wb_drop_addr !== wb_addr) begin
        fail("wb_drop_addr_o differs from the writeback address");
      end
      take = !head.killed && !head.superseded;
      if (head.killed) begin
        drops++;
      end
    end else if (wb_drop) begin
      fail("wb_drop_o without a writeback");
    end
    if (take) begin
      model[wb_addr] = wb_data;
    end

    // read: a real read is never refused, a scrub never reads a record in flight
    if (rd_valid && !rd_scrub && rd_ready !== 1'b1) begin
      fail($sformatf("real read of record %0d refused", rd_addr));
    end
    if (rd_valid && rd_scrub && rd_ready && (any_in_flight(
            rd_addr
        ) || (wb_valid && wb_addr == rd_addr))) begin
      fail($sformatf("scrub of record %0d accepted while it is in flight", rd_addr));
    end
    last_read = rd_valid && rd_ready;
    if (rd_valid && rd_ready) begin
      int newest;
      read_pending = 1'b1;
      read_addr    = rd_addr;
      read_expect  = model[rd_addr];
      // The newest real update in flight wins, and with a writeback of its
      // own to follow the read supersedes it
      newest       = rd_scrub ? -1 : newest_real(rd_addr);
      if (newest >= 0) begin
        if (!FORWARD) begin
          fail($sformatf("real read of record %0d with its update in flight", rd_addr));
        end
        read_expect               = flight[newest].data;
        flight[newest].superseded = rd_rmw;
        forwards++;
      end
      if (rd_scrub) begin
        scrubs++;
        scrub_hits[rd_addr]++;
        scrub_ptr = scrub_ptr + AW'(scrub_step);
      end else begin
        reads++;
      end
      if (rd_rmw) begin
        // a real update kills every older scrub of the record
        if (!rd_scrub) begin
          foreach (flight[i]) begin
            if (flight[i].addr == rd_addr && flight[i].scrub) begin
              flight[i].killed = 1'b1;
            end
          end
        end
        if (flight.size() >= INFLIGHT) begin
          fail("in-flight limit broken by the bench");
        end
        flight.push_back('{addr: rd_addr, scrub: rd_scrub, killed: 1'b0, superseded: 1'b0,
                         data: read_expect + WIDTH'(1), issue: cycle});
        pipe[0].valid = 1'b1;
        pipe[0].addr  = rd_addr;
        pipe[0].data  = read_expect + WIDTH'(1);
      end
    end else if (rd_valid) begin
      scrub_refused++;
    end
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      check_registered();
      drive_host();
      drive_cycle();
      #1;
      settle_cycle();
      cycle++;
    end
  endtask

  task automatic idle_inputs();
    rd_valid   = 1'b0;
    rd_rmw     = 1'b0;
    rd_scrub   = 1'b0;
    rd_addr    = '0;
    wb_valid   = 1'b0;
    wb_addr    = '0;
    wb_data    = '0;
    host_req   = 1'b0;
    host_write = 1'b0;
    host_addr  = '0;
    host_wdata = '0;
  endtask

  // Reset, then count the sweep
  task automatic reset_and_sweep();
    model_reset();
    next_word     = 1'b0;
    next_event    = 1'b0;
    last_read     = 1'b0;
    host_ack_seen = 1'b0;
    // A host request in wait is held until the reset takes it away
    @(negedge clk);
    #2 rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n       = 1'b1;
    init_cycles = 0;
    while (init_busy) begin
      @(negedge clk);
      if (init_busy) begin
        init_cycles++;
      end
    end
    init_cycles++;
    if (init_cycles != BANK_DEPTH) begin
      fail($sformatf("sweep took %0d cycles, expected %0d", init_cycles, BANK_DEPTH));
    end
  endtask

  // Stop traffic, let everything retire, then read every record by host
  task automatic drain_and_compare();
    traffic_on = 1'b0;
    host_on    = 1'b0;
    run_cycles(LATENCY + 8);
    while (host_req) begin
      run_cycles(1);
    end
    if (flight.size() != 0) begin
      fail("reads still in flight after the drain");
    end
    for (int a = 0; a < DEPTH; a++) begin
      if (!in_bank(AW'(a))) begin
        continue;
      end
      @(negedge clk);
      check_registered();
      host_req   = 1'b1;
      host_write = 1'b0;
      host_addr  = AW'(a);
      do begin
        @(negedge clk);
        check_registered();
        cycle++;
      end while (!host_ack);
      @(negedge clk);
      check_registered();
      host_req = 1'b0;
    end
  endtask

  // ===========================================================================
  // Directed races
  // ===========================================================================

  // Issue one read in the next cycle, pipeline running
  task automatic one_read(logic [AW-1:0] addr, bit scrub, output bit accepted,
                          input bit wait_edge = 1'b1);
    if (wait_edge) begin
      @(negedge clk);
    end
    check_registered();
    drive_host();
    drive_cycle();
    rd_valid = 1'b1;
    rd_rmw   = 1'b1;
    rd_scrub = scrub;
    rd_addr  = addr;
    parity   = bank_after(addr[BANK_W-1:0]);
    #1;
    settle_cycle();
    accepted = last_read;
    cycle++;
  endtask

  task automatic test_scrub_after_event();
    logic [   AW-1:0] target;
    logic [WIDTH-1:0] start_value;
    bit               accepted;
    traffic_on  = 1'b0;
    target      = AW'(DEPTH - 2);
    start_value = model[target];
    one_read(target, 1'b0, accepted);
    if (!accepted) begin
      fail("real read refused");
    end
    run_cycles(1);
    // every idle cycle until the writeback, a scrub tries the same record
    for (int i = 0; i < LATENCY - 2; i++) begin
      one_read(target, 1'b1, accepted);
      if (accepted) begin
        fail("scrub accepted while the real update was in flight");
      end
    end
    // the writeback cycle itself still refuses the scrub
    one_read(target, 1'b1, accepted);
    if (accepted || !wb_valid) begin
      fail("scrub in the writeback cycle not refused");
    end
    one_read({target[AW-1:BANK_W], bank_after(target[BANK_W-1:0])}, 1'b0, accepted);
    one_read(target, 1'b1, accepted);
    if (!accepted) begin
      fail("scrub refused after the writeback");
    end
    run_cycles(LATENCY + 4);
    if (model[target] != start_value + WIDTH'(2)) begin
      fail("real update lost");
    end
  endtask

  task automatic test_scrub_cancel();
    logic        [   AW-1:0] target;
    logic        [WIDTH-1:0] start_value;
    bit                      accepted;
    int unsigned             drops_before;
    traffic_on   = 1'b0;
    target       = (BANKS == 2) ? AW'(3) : AW'(5);
    start_value  = model[target];
    drops_before = drops;
    one_read(target, 1'b1, accepted);
    if (!accepted) begin
      fail("scrub refused on an idle record");
    end
    run_cycles((LATENCY - 1) / 2);
    one_read(target, 1'b0, accepted);
    if (!accepted) begin
      fail("real read refused");
    end
    run_cycles(LATENCY + 4);
    if (drops != drops_before + 1) begin
      fail("scrub writeback not dropped");
    end
    if (model[target] != start_value + WIDTH'(1)) begin
      fail("real update lost under a cancelled scrub");
    end

    // The scrub's writeback in the real read's own cycle is kept, and the
    // read returns the scrub's data.
    start_value = model[target];
    one_read(target, 1'b1, accepted);
    run_cycles(LATENCY - 1);
    one_read(target, 1'b0, accepted);
    if (!accepted || !wb_valid || wb_drop) begin
      fail("scrub writeback in the real read's cycle not kept");
    end
    run_cycles(LATENCY + 4);
    if (model[target] != start_value + WIDTH'(2)) begin
      fail("scrub and real update do not both survive");
    end
  endtask

  // Input sequence from a proof counterexample at DEPTH 8: a scrub's
  // writeback meets a real read of its record while the bank buffer already
  // holds a writeback kept back by a host access, so the read must take the
  // younger buffer entry.
  typedef struct packed {
    logic       rd_valid;
    logic       rd_rmw;
    logic       rd_scrub;
    logic [2:0] rd_addr;
    logic       wb_valid;
    logic [2:0] wb_addr;
    logic [3:0] wb_data;
    logic       host_req;
    logic       host_write;
    logic [2:0] host_addr;
    logic [3:0] host_wdata;
  } replay_t;

  localparam int unsigned REPLAY_LENGTH = 11;
  localparam replay_t REPLAY[REPLAY_LENGTH] = '{
      '{1, 1, 1, 3'd4, 0, 3'd0, 4'h0, 1, 1, 3'd2, 4'h5},
      '{1, 1, 0, 3'd1, 0, 3'd0, 4'h0, 1, 1, 3'd2, 4'h5},
      '{0, 0, 0, 3'd0, 0, 3'd0, 4'h0, 1, 1, 3'd2, 4'h5},
      '{1, 1, 0, 3'd4, 1, 3'd4, 4'h0, 0, 0, 3'd0, 4'h0},
      '{1, 1, 1, 3'd1, 0, 3'd0, 4'h0, 1, 0, 3'd0, 4'h0},
      '{1, 1, 1, 3'd2, 1, 3'd1, 4'h4, 1, 0, 3'd0, 4'h0},
      '{1, 1, 1, 3'd3, 1, 3'd4, 4'h4, 1, 0, 3'd0, 4'h0},
      '{1, 0, 0, 3'd2, 0, 3'd0, 4'h0, 1, 0, 3'd0, 4'h0},
      '{1, 1, 1, 3'd3, 0, 3'd0, 4'h0, 1, 0, 3'd0, 4'h0},
      '{1, 1, 0, 3'd2, 1, 3'd2, 4'h0, 1, 0, 3'd0, 4'h0},
      '{1, 1, 0, 3'd1, 0, 3'd0, 4'h0, 0, 0, 3'd0, 4'h0}
  };

  task automatic test_replay();
    if (DEPTH != 8 || WIDTH != 4) begin
      fail("the replayed sequence needs DEPTH 8 and WIDTH 4");
    end
    for (int i = 0; i < REPLAY_LENGTH; i++) begin
      if (i > 0) begin
        @(negedge clk);
      end
      check_registered();
      rd_valid = REPLAY[i].rd_valid;
      rd_rmw   = REPLAY[i].rd_rmw;
      rd_scrub = REPLAY[i].rd_scrub;
      rd_addr  = AW'(REPLAY[i].rd_addr);
      // A scrub that the admission rule refuses has no writeback, so each
      // writeback of the sequence serves the oldest read actually accepted.
      wb_valid = REPLAY[i].wb_valid && (flight.size() != 0);
      wb_addr  = (flight.size() != 0) ? flight[0].addr : AW'(REPLAY[i].wb_addr);
      wb_data  = WIDTH'(REPLAY[i].wb_data);
      // A host request waits longer than the sequence assumed, so it is held
      // until its acknowledge and the sequence's request is taken after it.
      if (host_req && !host_ack_seen) begin
        host_ack_seen = host_ack;
      end else begin
        host_ack_seen = 1'b0;
        host_req      = REPLAY[i].host_req;
        host_write    = REPLAY[i].host_write;
        host_addr     = AW'(REPLAY[i].host_addr);
        host_wdata    = WIDTH'(REPLAY[i].host_wdata);
      end
      #1;
      settle_cycle();
      cycle++;
    end
    @(negedge clk);
    check_registered();
    while (host_req && !host_ack) begin
      @(negedge clk);
      check_registered();
    end
    if (host_req) begin
      @(negedge clk);
      check_registered();
    end
    // The last reads never write back, which the memory allows.
    idle_inputs();
    flight.delete();
    for (int i = 0; i < LATENCY; i++) begin
      pipe[i].valid = 1'b0;
    end
    run_cycles(4);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  int unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 20000;
    if (!$value$plusargs("load=%d", load_pct)) load_pct = 81;
    if (!$value$plusargs("event=%d", event_pct)) event_pct = 70;
    if (!$value$plusargs("host=%d", host_pct)) host_pct = 5;
    if (!$value$plusargs("scrub=%d", scrub_pct)) scrub_pct = 60;
    if (!$value$plusargs("rows=%d", rows)) rows = BANK_DEPTH;
    void'($urandom(seed));
    watchdog_limit = 4 * cycles_total + 40 * DEPTH + 10000;
    saturate       = 1'b0;
    adversarial    = 1'b0;
    dense          = 1'b0;
    repeat_run     = 1'b0;
    scrub_step     = 1;
    for (int a = 0; a < DEPTH; a++) scrub_hits[a] = 0;
    traffic_on    = 1'b0;
    host_on       = 1'b0;
    parity        = '0;
    scrub_ptr     = '0;
    burst_pos     = 0;
    host_wait     = 0;
    host_ack_seen = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    #1;
    reset_and_sweep();

    case (test_name)
      "random": begin
        traffic_on = 1'b1;
        host_on    = 1'b1;
        run_cycles(cycles_total);
        drain_and_compare();
      end
      "saturated": begin
        saturate   = 1'b1;
        traffic_on = 1'b1;
        host_on    = 1'b1;
        host_pct   = 100;
        scrub_pct  = 0;
        run_cycles(cycles_total);
        if (host_wait_max > HOST_WAIT_MAX) begin
          fail($sformatf("host waited %0d cycles, bound %0d", host_wait_max, HOST_WAIT_MAX));
        end
        drain_and_compare();
      end
      "adversarial": begin
        adversarial = 1'b1;
        traffic_on  = 1'b1;
        host_on     = 1'b1;
        scrub_pct   = 0;
        run_cycles(cycles_total);
        drain_and_compare();
      end
      "dense": begin
        // Every word an event, scrubs offered in every idle cycle, first on
        // one bank only, then on all
        dense      = 1'b1;
        traffic_on = 1'b1;
        host_on    = 1'b1;
        event_pct  = 100;
        scrub_pct  = 100;
        scrub_step = 1 << BANK_W;
        run_cycles(cycles_total / 2);
        if (scrubs == 0) begin
          fail("no scrub admitted on one bank during the dense run");
        end
        scrub_step = 1;
        run_cycles(cycles_total / 2);
        for (int a = 0; a < DEPTH; a++) begin
          if (in_bank(AW'(a)) && scrub_hits[a] == 0) begin
            fail($sformatf("record %0d never scrubbed during the dense run", a));
          end
        end
        if (host_done == 0) begin
          fail("no host access served during the dense run");
        end
        drain_and_compare();
      end
      "repeat": begin
        // Every valid word reads a record of its own bank and writes it back
        // LATENCY cycles later, scrubs are offered in every idle cycle
        repeat_run = 1'b1;
        dense      = 1'b1;
        traffic_on = 1'b1;
        host_on    = 1'b1;
        event_pct  = 100;
        scrub_pct  = 100;
        run_cycles(cycles_total);
        if (forwards == 0) begin
          fail("no read met an update of its record in flight");
        end
        if (scrubs == 0 || host_done == 0) begin
          fail("no scrub or no host access during the run");
        end
        drain_and_compare();
      end
      "races": begin
        test_scrub_after_event();
        test_scrub_cancel();
        drain_and_compare();
      end
      "reset": begin
        // reset in mid-traffic, then a read and a host request in the first
        // cycle after the sweep
        traffic_on = 1'b1;
        host_on    = 1'b1;
        for (int r = 0; r < 3; r++) begin
          run_cycles(cycles_total / 4 + $urandom_range(97));
          reset_and_sweep();
          begin
            bit accepted;
            host_req   = 1'b1;
            host_write = 1'b0;
            host_addr  = AW'(1);
            host_wait  = 0;
            parity     = '0;
            one_read(AW'(0), 1'b0, accepted, 1'b0);
            if (!accepted) begin
              fail("read refused in the first cycle after the sweep");
            end
          end
          traffic_on = 1'b1;
        end
        run_cycles(cycles_total / 4);
        drain_and_compare();
      end
      "replay": begin
        // the sequence starts in the first cycle after the sweep
        test_replay();
        drain_and_compare();
      end
      "sweep": begin
        drain_and_compare();
      end
      default: fail({"unknown test ", test_name});
    endcase

    $display("FIGURE common_lane_mem_init_cycles %0d", init_cycles);
    $display("FIGURE common_lane_mem_reads %0d", reads);
    $display("FIGURE common_lane_mem_scrubs %0d", scrubs);
    $display("FIGURE common_lane_mem_scrub_refused %0d", scrub_refused);
    $display("FIGURE common_lane_mem_drops %0d", drops);
    $display("FIGURE common_lane_mem_forwards %0d", forwards);
    $display("FIGURE common_lane_mem_host_accesses %0d", host_done);
    $display("FIGURE common_lane_mem_host_wait_max %0d", host_wait_max);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    int unsigned ticks;
    ticks = 0;
    forever begin
      @(posedge clk);
      ticks++;
      if (ticks > watchdog_limit && watchdog_limit != 0) begin
        $display("TEST FAILED: watchdog after %0d cycles", ticks);
        $fatal(1, "watchdog");
      end
    end
  end

endmodule
