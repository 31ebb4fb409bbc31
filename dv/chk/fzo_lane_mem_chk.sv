// =============================================================================
// fzo_lane_mem_chk.sv : lane memory shadow model and assertions
// =============================================================================

// Caller rules become assumptions when FORMAL is defined, so the same file
// drives the SymbiYosys proof. Every property is a single expression over
// history registers, because the proof front end takes no implication.
`ifdef FORMAL
`define FZO_LM_RULE(name, expr) name : assume property (@(posedge clk) (expr));
`define FZO_LM_CHECK(name, expr) name : assert property (@(posedge clk) (expr));
`else
`define FZO_LM_RULE(name, expr) \
  name : assert property (@(posedge clk) (expr)) \
  else $fatal(1, "fzo_lane_mem_chk %m: caller rule %s broken", `"name`");
`define FZO_LM_CHECK(name, expr) \
  name : assert property (@(posedge clk) (expr)) \
  else $fatal(1, "fzo_lane_mem_chk %m: %s failed", `"name`");
`endif

// Window of the host wait assumption, overridden by the proofs
`ifndef FZO_LM_QUIET_WINDOW
`define FZO_LM_QUIET_WINDOW 4
`endif

module fzo_lane_mem_chk #(
    parameter  int unsigned             DEPTH        = 64,
    parameter  int unsigned             WIDTH        = 32,
    parameter  int unsigned             INFLIGHT     = 16,
    parameter  logic        [WIDTH-1:0] INIT_VALUE   = '0,
    parameter  int unsigned             QUIET_WINDOW = 4,
    parameter  int unsigned             BANKS        = 2,
    parameter  bit                      FORWARD      = 1'b0,
    localparam int unsigned             AW           = $clog2(DEPTH),
    localparam int unsigned             BANK_W       = $clog2(BANKS),
    localparam int unsigned             IFW          = $clog2(INFLIGHT + 1),
    localparam int unsigned             WBUF_W       = 1 + AW + WIDTH,
    localparam int unsigned             FLIGHT_W     = 3 + AW
) (
    input logic clk,
    input logic rst_n,

    input logic             rd_valid_i,
    input logic             rd_rmw_i,
    input logic             rd_scrub_i,
    input logic [   AW-1:0] rd_addr_i,
    input logic             rd_ready_o,
    input logic             rd_valid_o,
    input logic [WIDTH-1:0] rd_data_o,

    input logic             wb_valid_i,
    input logic [   AW-1:0] wb_addr_i,
    input logic [WIDTH-1:0] wb_data_i,
    input logic             wb_drop_o,
    input logic [   AW-1:0] wb_drop_addr_o,

    input logic             host_req_i,
    input logic             host_write_i,
    input logic [   AW-1:0] host_addr_i,
    input logic [WIDTH-1:0] host_wdata_i,
    input logic             host_ack_o,
    input logic [WIDTH-1:0] host_rdata_o,

    input logic init_busy_o,

    // internal state
    input logic                                          host_fire,
    input logic [   BANKS-1:0][         1:0][WBUF_W-1:0] wbuf_q,
    input logic [   BANKS-1:0]                           bank_drain,
    input logic [   BANKS-1:0]                           bank_enqueue,
    input logic [INFLIGHT-1:0][FLIGHT_W-1:0]             flight_q,
    input logic [     IFW-1:0]                           flight_count_q
);

  // Drain and host wait bounds, in cycles
  localparam int unsigned DRAIN_MAX = 2 * QUIET_WINDOW + 2;
  localparam int unsigned HOST_WAIT_MAX = 2 * QUIET_WINDOW - 2;
  localparam int unsigned AGE_W = 6;

  typedef struct packed {
    logic          valid;
    logic          scrub;
    logic          killed;
    logic [AW-1:0] addr;
  } mirror_t;

  typedef struct packed {
    logic             valid;
    logic [AW-1:0]    addr;
    logic [WIDTH-1:0] data;
  } wbuf_t;

  logic              rd_fire;
  logic              wb_take;
  logic [BANK_W-1:0] rd_bank;
  logic [BANK_W-1:0] wb_bank;
  logic [BANK_W-1:0] host_bank;

  assign rd_fire   = rd_valid_i && rd_ready_o;
  assign wb_take   = wb_valid_i && !wb_drop_o;
  assign rd_bank   = rd_addr_i[BANK_W-1:0];
  assign wb_bank   = wb_addr_i[BANK_W-1:0];
  assign host_bank = host_addr_i[BANK_W-1:0];

  // ===========================================================================
  // In-flight mirror
  // ===========================================================================

  mirror_t [INFLIGHT-1:0] mirror_q;
  logic    [     IFW-1:0] mirror_count_q;
  logic                   mirror_hit_any;
  logic                   mirror_hit_real;
  logic                   mirror_hit_next;
  logic                   mirror_hit_far;
  logic                   mirror_scrub_any;
  logic                   mirror_push;

  // A real update that a read hits retires in this cycle, in the next one
  // (the entry after a writeback of this cycle) or later (far).
  always_comb begin
    mirror_hit_any   = 1'b0;
    mirror_hit_real  = 1'b0;
    mirror_hit_next  = 1'b0;
    mirror_hit_far   = 1'b0;
    mirror_scrub_any = 1'b0;
    for (int i = 0; i < INFLIGHT; i++) begin
      if (mirror_q[i].valid && mirror_q[i].scrub) begin
        mirror_scrub_any = 1'b1;
      end
      if (mirror_q[i].valid && mirror_q[i].addr == rd_addr_i) begin
        mirror_hit_any = 1'b1;
        if (!mirror_q[i].scrub) begin
          mirror_hit_real = 1'b1;
          if (i == (wb_valid_i ? 1 : 0)) begin
            mirror_hit_next = 1'b1;
          end else if (!(i == 0 && wb_valid_i)) begin
            mirror_hit_far = 1'b1;
          end
        end
      end
    end
  end

  assign mirror_push = rd_fire && rd_rmw_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_q       <= '0;
      mirror_count_q <= '0;
    end else begin
      mirror_t [INFLIGHT-1:0] mirror_next;
      logic    [     IFW-1:0] count_next;
      mirror_next = mirror_q;
      count_next  = mirror_count_q;

      // a real update kills a scrub of its record unless that scrub retires now
      if (rd_fire && rd_rmw_i && !rd_scrub_i) begin
        for (int i = 0; i < INFLIGHT; i++) begin
          if (mirror_q[i].valid && mirror_q[i].scrub && mirror_q[i].addr == rd_addr_i
              && !(i == 0 && wb_valid_i)) begin
            mirror_next[i].killed = 1'b1;
          end
        end
      end

      if (wb_valid_i && mirror_count_q != '0) begin
        for (int i = 0; i < INFLIGHT - 1; i++) begin
          mirror_next[i] = mirror_next[i+1];
        end
        mirror_next[INFLIGHT-1] = '0;
        count_next              = count_next - IFW'(1);
      end

      if (mirror_push && count_next < IFW'(INFLIGHT)) begin
        for (int i = 0; i < INFLIGHT; i++) begin
          if (IFW'(i) == count_next) begin
            mirror_next[i] = '{valid: 1'b1, scrub: rd_scrub_i, killed: 1'b0, addr: rd_addr_i};
          end
        end
        count_next = count_next + IFW'(1);
      end

      mirror_q       <= mirror_next;
      mirror_count_q <= count_next;
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  logic              real_fire_q;
  logic [BANK_W-1:0] real_bank_q;
  logic              real_wb_q;
  logic [BANK_W-1:0] real_wb_bank_q;
  logic              real_wb;
  logic              rd_fire_q;
  logic              host_pending_q;
  logic              host_write_q;
  logic [    AW-1:0] host_addr_q;
  logic [ WIDTH-1:0] host_wdata_q;
  logic              host_ack_q;
  logic              init_busy_q;
  logic [      AW:0] init_count_q;
  logic [ AGE_W-1:0] busy_run_q;
  logic [ AGE_W-1:0] calm_age_q;
  logic [ AGE_W-1:0] host_wait_q;
  logic              quiet;
  logic              quiet_q;
  logic              forward_rule_q;
  logic              forward_q;
  logic              forward_rmw_q;
  logic              forward_now;
  logic              superseded;

  // An outstanding scrub holds its bank for the host, so it counts as busy
  assign quiet   = !rd_fire && !wb_valid_i && !mirror_scrub_any;
  assign real_wb = wb_valid_i && !mirror_q[0].scrub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      real_fire_q    <= 1'b0;
      real_bank_q    <= '0;
      real_wb_q      <= 1'b0;
      real_wb_bank_q <= '0;
      rd_fire_q      <= 1'b0;
      host_pending_q <= 1'b0;
      host_write_q   <= 1'b0;
      host_addr_q    <= '0;
      host_wdata_q   <= '0;
      host_ack_q     <= 1'b0;
      init_busy_q    <= 1'b1;
      init_count_q   <= '0;
      quiet_q        <= 1'b0;
      forward_rule_q <= 1'b0;
      forward_q      <= 1'b0;
      forward_rmw_q  <= 1'b0;
      busy_run_q     <= '0;
      calm_age_q     <= '0;
      host_wait_q    <= '0;
    end else begin
      real_fire_q    <= rd_fire && !rd_scrub_i;
      real_bank_q    <= rd_bank;
      real_wb_q      <= real_wb;
      real_wb_bank_q <= wb_bank;
      rd_fire_q      <= rd_fire;
      host_pending_q <= host_req_i && !host_ack_o;
      host_write_q   <= host_write_i;
      host_addr_q    <= host_addr_i;
      host_wdata_q   <= host_wdata_i;
      host_ack_q     <= host_ack_o;
      init_busy_q    <= init_busy_o;
      quiet_q        <= quiet;
      forward_rule_q <= FORWARD && rd_valid_i && !rd_scrub_i && mirror_hit_next;
      forward_q      <= FORWARD && rd_fire && !rd_scrub_i && mirror_hit_next;
      forward_rmw_q  <= rd_rmw_i;
      if (init_busy_o && init_count_q != '1) begin
        init_count_q <= init_count_q + (AW + 1)'(1);
      end

      // Bound assumption: two quiet cycles in a row within every window
      if (quiet && quiet_q) begin
        busy_run_q <= '0;
      end else if (busy_run_q != '1) begin
        busy_run_q <= busy_run_q + AGE_W'(1);
      end
      if (busy_run_q >= AGE_W'(QUIET_WINDOW - 1) && !(quiet && quiet_q)) begin
        calm_age_q <= '0;
      end else if (calm_age_q != '1) begin
        calm_age_q <= calm_age_q + AGE_W'(1);
      end

      if (!host_req_i || host_ack_o || init_busy_o) begin
        host_wait_q <= '0;
      end else if (host_wait_q != '1) begin
        host_wait_q <= host_wait_q + AGE_W'(1);
      end
    end
  end

  // ===========================================================================
  // Shadow memory
  // ===========================================================================

  // Expected value of a record after the writes accepted in this cycle. A
  // host write is accepted the cycle before its acknowledge, and a writeback
  // in the acknowledge cycle is the younger of the two. With FORWARD a read
  // whose record has a real update retiring in the next cycle returns that
  // writeback, which is then superseded and not written.
  logic [WIDTH-1:0] shadow_q     [DEPTH];
  logic [WIDTH-1:0] expect_q;
  logic [WIDTH-1:0] read_now;
  logic [WIDTH-1:0] host_expect;
  logic             shadow_write;

  assign forward_now  = forward_q && wb_valid_i && !mirror_q[0].killed;
  assign superseded   = forward_now && forward_rmw_q;
  assign shadow_write = wb_take && !superseded;

  always_comb begin
    read_now = shadow_q[rd_addr_i];
    if (host_ack_o && host_write_i && host_addr_i == rd_addr_i) begin
      read_now = host_wdata_i;
    end
    if (shadow_write && wb_addr_i == rd_addr_i) begin
      read_now = wb_data_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < DEPTH; a++) begin
        shadow_q[a] <= INIT_VALUE;
      end
      expect_q <= '0;
    end else begin
      if (host_ack_o && host_write_i) begin
        shadow_q[host_addr_i] <= host_wdata_i;
      end
      if (shadow_write) begin
        shadow_q[wb_addr_i] <= wb_data_i;
      end
      if (rd_fire) begin
        expect_q <= read_now;
      end
    end
  end

  assign host_expect = shadow_q[host_addr_i];

  // Newest write of every record, superseded writebacks included. Only a
  // host read can see a record between a superseded writeback and the one
  // that replaces it, so every real read must agree with this copy too.
  // Without FORWARD it equals the shadow above and is left out. The proofs
  // leave it out as well, because the rotation proof shows the same with a
  // model of its own and the second copy kept the forward proof open.
`ifndef FORMAL
  if (FORWARD) begin : g_newest
    logic [WIDTH-1:0] newest_q        [DEPTH];
    logic [WIDTH-1:0] newest_expect_q;
    logic [WIDTH-1:0] newest_now;

    always_comb begin
      newest_now = newest_q[rd_addr_i];
      if (host_ack_o && host_write_i && host_addr_i == rd_addr_i) begin
        newest_now = host_wdata_i;
      end
      if (wb_take && wb_addr_i == rd_addr_i) begin
        newest_now = wb_data_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int a = 0; a < DEPTH; a++) begin
          newest_q[a] <= INIT_VALUE;
        end
        newest_expect_q <= '0;
      end else begin
        if (host_ack_o && host_write_i) begin
          newest_q[host_addr_i] <= host_wdata_i;
        end
        if (wb_take) begin
          newest_q[wb_addr_i] <= wb_data_i;
        end
        if (rd_fire) begin
          newest_expect_q <= newest_now;
        end
      end
    end

    `FZO_LM_CHECK(check_read_newest,
                  !rst_n || !rd_fire_q || rd_data_o == (forward_now ? wb_data_i : newest_expect_q))
  end
`endif

  // ===========================================================================
  // Buffer age
  // ===========================================================================

  wbuf_t [BANKS-1:0][1:0]            wbuf;
  logic  [BANKS-1:0][1:0][AGE_W-1:0] age_q;
  logic                              age_over;
  logic                              buffer_overflow;

  assign wbuf = wbuf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic [1:0][AGE_W-1:0] next;
        logic                  slot0_free;
        next = age_q[b];
        if (bank_drain[b]) begin
          next[0] = next[1];
          next[1] = '0;
        end
        slot0_free = bank_drain[b] ? !wbuf[b][1].valid : !wbuf[b][0].valid;
        for (int i = 0; i < 2; i++) begin
          if (next[i] != '1) begin
            next[i] = next[i] + AGE_W'(1);
          end
        end
        if (bank_enqueue[b]) begin
          if (slot0_free) begin
            next[0] = AGE_W'(1);
          end else begin
            next[1] = AGE_W'(1);
          end
        end
        age_q[b] <= next;
      end
    end
  end

  always_comb begin
    age_over        = 1'b0;
    buffer_overflow = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < 2; i++) begin
        if (wbuf[b][i].valid && age_q[b][i] > AGE_W'(DRAIN_MAX)) begin
          age_over = 1'b1;
        end
      end
      if (bank_enqueue[b] && wbuf[b][1].valid && !bank_drain[b]) begin
        buffer_overflow = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Caller rules
  // ===========================================================================

  `FZO_LM_RULE(rule_no_read_in_sweep, !rst_n || !(rd_valid_i && init_busy_o))
  `FZO_LM_RULE(rule_read_banks_alternate,
               !rst_n || !(rd_valid_i && !rd_scrub_i && real_fire_q && rd_bank == real_bank_q))
  `FZO_LM_RULE(rule_writeback_banks_alternate,
               !rst_n || !(real_wb && real_wb_q && wb_bank == real_wb_bank_q))
  `FZO_LM_RULE(rule_read_bank_exists, !rst_n || !rd_valid_i || 32'(rd_bank) < BANKS)
  `FZO_LM_RULE(rule_writeback_bank_exists, !rst_n || !wb_valid_i || 32'(wb_bank) < BANKS)
  `FZO_LM_RULE(rule_host_bank_exists, !rst_n || !host_req_i || 32'(host_bank) < BANKS)
  `FZO_LM_RULE(rule_writeback_has_read, !rst_n || !(wb_valid_i && mirror_count_q == '0))
  `FZO_LM_RULE(rule_writeback_in_order, !rst_n || !wb_valid_i || wb_addr_i == mirror_q[0].addr)
  `FZO_LM_RULE(
      rule_inflight_limit,
      !rst_n || !(rd_valid_i && rd_rmw_i && !wb_valid_i && mirror_count_q == IFW'(INFLIGHT)))
  `FZO_LM_RULE(rule_scrub_is_rmw, !rst_n || !(rd_valid_i && rd_scrub_i && !rd_rmw_i))
  `FZO_LM_RULE(
      rule_real_read_not_in_flight,
      !rst_n || !(rd_valid_i && !rd_scrub_i && (FORWARD ? mirror_hit_far : mirror_hit_real)))
  `FZO_LM_RULE(rule_forward_writeback_next, !rst_n || !forward_rule_q || wb_valid_i)
  `FZO_LM_RULE(
      rule_host_held,
      !rst_n || !host_pending_q || (host_req_i && host_write_i == host_write_q && host_addr_i == host_addr_q && host_wdata_i == host_wdata_q))

  // ===========================================================================
  // Guarantees
  // ===========================================================================

  `FZO_LM_CHECK(check_sweep_length,
                !rst_n || init_busy_o == (init_count_q < (AW + 1)'(DEPTH >> BANK_W)))
  `FZO_LM_CHECK(check_real_ready, !rst_n || rd_scrub_i || rd_ready_o == !init_busy_o)
  `FZO_LM_CHECK(check_scrub_not_in_flight,
                !rst_n || !(rd_valid_i && rd_scrub_i && rd_ready_o && mirror_hit_any))
  `FZO_LM_CHECK(check_read_valid, !rst_n || rd_valid_o == rd_fire_q)
  `FZO_LM_CHECK(check_read_data,
                !rst_n || !rd_fire_q || rd_data_o == (forward_now ? wb_data_i : expect_q))
  `FZO_LM_CHECK(check_host_data,
                !rst_n || !host_ack_o || host_write_i || host_rdata_o == host_expect)
  `FZO_LM_CHECK(check_host_ack_held, !rst_n || !host_ack_o || (host_req_i && host_pending_q))
  `FZO_LM_CHECK(check_host_ack_single, !rst_n || !(host_ack_o && host_ack_q))
  `FZO_LM_CHECK(check_host_not_in_sweep, !rst_n || !(host_ack_o && init_busy_q))
  `FZO_LM_CHECK(check_drop_only_killed, !rst_n || wb_drop_o == (wb_valid_i && mirror_q[0].killed))
  `FZO_LM_CHECK(check_drop_addr, !rst_n || !wb_drop_o || wb_drop_addr_o == wb_addr_i)
  `FZO_LM_CHECK(check_buffer_overflow, !rst_n || !buffer_overflow)
  `FZO_LM_CHECK(check_flight_count, !rst_n || flight_count_q == mirror_count_q)
  `FZO_LM_CHECK(check_flight_queue, !rst_n || flight_q == mirror_q)
  `FZO_LM_CHECK(check_drain_bound,
                !rst_n || !age_over || calm_age_q <= AGE_W'(DRAIN_MAX + QUIET_WINDOW))
  `FZO_LM_CHECK(
      check_host_wait_bound,
      !rst_n || host_wait_q <= AGE_W'(HOST_WAIT_MAX) || calm_age_q <= AGE_W'(HOST_WAIT_MAX + QUIET_WINDOW))
  `FZO_LM_CHECK(check_host_fire_spacing, !rst_n || !(host_fire && (host_ack_o || host_ack_q)))

endmodule

bind fzo_lane_mem fzo_lane_mem_chk #(
    .DEPTH       (DEPTH),
    .WIDTH       (WIDTH),
    .INFLIGHT    (INFLIGHT),
    .INIT_VALUE  (INIT_VALUE),
    .QUIET_WINDOW(`FZO_LM_QUIET_WINDOW),
    .BANKS       (BANKS),
    .FORWARD     (FORWARD)
) u_fzo_lane_mem_chk (.*);

`undef FZO_LM_RULE
`undef FZO_LM_CHECK
