// =============================================================================
// fzo_cnt_table_chk.sv : count table shadow model and assertions
// =============================================================================

// The caller rule becomes an assumption when FORMAL is defined, so the same
// file drives the SymbiYosys proof. Every property is a single expression
// over history registers, because the proof front end takes no implication.
`ifdef FORMAL
`define FZO_CT_RULE(name, expr) name : assume property (@(posedge clk) (expr));
`define FZO_CT_CHECK(name, expr) name : assert property (@(posedge clk) (expr));
`else
`define FZO_CT_RULE(name, expr)
`define FZO_CT_CHECK(name, expr) \
  name : assert property (@(posedge clk) (expr)) \
  else $fatal(1, "fzo_cnt_table_chk %m: %s failed", `"name`");
`endif

module fzo_cnt_table_chk #(
    parameter  int unsigned LANE_NUM   = 4,
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned CNT_NUM    = 4,
    parameter  int unsigned CNT_W      = 16,
    localparam int unsigned AW         = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned ROOM_W     = $clog2(DEPTH + 1),
    localparam int unsigned SHADOW_MAX = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                                        swap_i,
    input logic [LANE_NUM-1:0]                         inc_valid_i,
    input logic [LANE_NUM-1:0][     AW-1:0]            inc_entry_i,
    input logic [LANE_NUM-1:0][CNT_NUM-1:0][CNT_W-1:0] inc_amount_i,
    input logic [LANE_NUM-1:0]                         rd_en_i,
    input logic [LANE_NUM-1:0][     AW-1:0]            rd_entry_i,
    input logic [LANE_NUM-1:0][CNT_NUM-1:0][CNT_W-1:0] rd_data_o,
    input logic                                        init_busy_o
);

  typedef logic [CNT_NUM-1:0][CNT_W-1:0] counts_t;

  function automatic counts_t add_sat(counts_t base, counts_t amount);
    counts_t           sum;
    logic    [CNT_W:0] wide;
    for (int c = 0; c < CNT_NUM; c++) begin
      wide   = {1'b0, base[c]} + {1'b0, amount[c]};
      sum[c] = wide[CNT_W] ? '1 : wide[CNT_W-1:0];
    end
    return sum;
  endfunction

  // ===========================================================================
  // Initialization length
  // ===========================================================================

  logic [AW:0] init_cycles_q;
  logic        init_seen_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cycles_q   <= '0;
      init_seen_end_q <= 1'b0;
    end else begin
      if (init_busy_o && !init_seen_end_q) begin
        init_cycles_q <= init_cycles_q + 1'b1;
      end
      if (!init_busy_o) begin
        init_seen_end_q <= 1'b1;
      end
    end
  end

  `FZO_CT_CHECK(check_init_length,
                !rst_n || init_seen_end_q || (init_busy_o == (32'(init_cycles_q) < DEPTH)))

  `FZO_CT_CHECK(check_init_once, !rst_n || !init_seen_end_q || !init_busy_o)

  // ===========================================================================
  // Shadow seconds
  // ===========================================================================

  // Each lane keeps the counts of the running second and of the second
  // before, with a flag per entry for any increment taken in it.
  // Tables deeper than SHADOW_MAX entries skip the shadow model, because its
  // per-entry loop makes the simulation build take tens of minutes. Their
  // counts are compared with a bench model instead.
  if (DEPTH <= SHADOW_MAX) begin : g_shadow
    for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
      counts_t [ DEPTH-1:0] running_q;
      counts_t [ DEPTH-1:0] previous_q;
      logic    [ DEPTH-1:0] running_used_q;
      logic    [ DEPTH-1:0] previous_used_q;
      logic                 inc_take;
      logic                 rd_check_q;
      counts_t              rd_expect_q;
      logic                 rd_expect_used_q;
      logic    [ROOM_W-1:0] room_q;

      assign inc_take = inc_valid_i[l] && (32'(inc_entry_i[l]) < DEPTH) && !init_busy_o;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          running_q       <= '0;
          previous_q      <= '0;
          running_used_q  <= '0;
          previous_used_q <= '0;
        end else if (swap_i) begin
          previous_q      <= running_q;
          previous_used_q <= running_used_q;
          running_q       <= '0;
          running_used_q  <= '0;
          if (inc_take) begin
            previous_q[inc_entry_i[l]]      <= add_sat(running_q[inc_entry_i[l]], inc_amount_i[l]);
            previous_used_q[inc_entry_i[l]] <= 1'b1;
          end
        end else if (inc_take) begin
          running_q[inc_entry_i[l]]      <= add_sat(running_q[inc_entry_i[l]], inc_amount_i[l]);
          running_used_q[inc_entry_i[l]] <= 1'b1;
        end
      end

      // A read returns the second before the running one, as it stands in the
      // read cycle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_check_q       <= 1'b0;
          rd_expect_q      <= '0;
          rd_expect_used_q <= 1'b0;
        end else begin
          rd_check_q <= rd_en_i[l];
          if (rd_en_i[l]) begin
            if (32'(rd_entry_i[l]) < DEPTH) begin
              rd_expect_q      <= previous_q[rd_entry_i[l]];
              rd_expect_used_q <= previous_used_q[rd_entry_i[l]];
            end else begin
              rd_expect_q      <= '0;
              rd_expect_used_q <= 1'b0;
            end
          end
        end
      end

      `FZO_CT_CHECK(check_second_count, !rst_n || !rd_check_q || (rd_data_o[l] == rd_expect_q))

      `FZO_CT_CHECK(check_idle_reads_zero,
                    !rst_n || !rd_check_q || rd_expect_used_q || (rd_data_o[l] == '0))

      // Idle cycles of the lane since the last swap, saturating at DEPTH
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          room_q <= '0;
        end else if (swap_i) begin
          room_q <= '0;
        end else if (!inc_take && !init_busy_o && (32'(room_q) < DEPTH)) begin
          room_q <= room_q + 1'b1;
        end
      end

      // The sweep needs DEPTH idle cycles to visit every entry once. The proof
      // assumes that much room in every second. Simulation checks the counts
      // directly instead, so a bench may run shorter seconds.
      `FZO_CT_RULE(rule_sweep_room, !rst_n || !swap_i || (32'(room_q) >= DEPTH))
    end
  end

endmodule

bind fzo_cnt_table fzo_cnt_table_chk #(
    .LANE_NUM(LANE_NUM),
    .DEPTH   (DEPTH),
    .CNT_NUM (CNT_NUM),
    .CNT_W   (CNT_W)
) u_fzo_cnt_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .swap_i      (swap_i),
    .inc_valid_i (inc_valid_i),
    .inc_entry_i (inc_entry_i),
    .inc_amount_i(inc_amount_i),
    .rd_en_i     (rd_en_i),
    .rd_entry_i  (rd_entry_i),
    .rd_data_o   (rd_data_o),
    .init_busy_o (init_busy_o)
);
