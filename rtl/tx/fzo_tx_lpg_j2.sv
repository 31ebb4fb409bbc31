// =============================================================================
// fzo_tx_lpg_j2.sv : J2 buffer state flops with predecoded write
// =============================================================================

module fzo_tx_lpg_j2
  import fzo_tx_lpg_pkg::*;
#(
    parameter  int unsigned DEPTH       = 1344,
    parameter  int unsigned SWEEP_AW    = 11,
    // banks that share one row select
    parameter  int unsigned GROUP_BANKS = 8,
    localparam int unsigned AW          = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // read, data the next cycle and held until the next read
    input  logic             rd_en_i,
    input  logic    [AW-1:0] rd_addr_i,
    output lpg_j2_t          rd_data_o,

    // J2 byte of stage 2, whose swap may follow a cycle later
    input logic          swap_load_i,
    input logic [AW-1:0] swap_addr_i,

    // sweep and commit addresses, two cycles ahead of their writes
    input logic                sweep_i,
    input logic [SWEEP_AW-1:0] sweep_addr_i,
    input logic [      AW-1:0] commit_addr_i,

    // writes of stage 3, never both in one cycle
    input logic swap_i,
    input logic swap_sel_i,
    input logic commit_i,
    input logic commit_sel_i
);

  // ===========================================================================
  // Layout
  // ===========================================================================

  localparam int unsigned ROW_NUM = 32;
  localparam int unsigned ROW_AW = $clog2(ROW_NUM);
  localparam int unsigned LO_NUM = 4;
  localparam int unsigned HI_NUM = ROW_NUM / LO_NUM;
  localparam int unsigned BANK_NUM = (DEPTH + ROW_NUM - 1) / ROW_NUM;
  localparam int unsigned GROUP_NUM = (BANK_NUM + GROUP_BANKS - 1) / GROUP_BANKS;

  if (DEPTH <= ROW_NUM) begin : g_too_small
    $error("fzo_tx_lpg_j2 needs more than one bank");
  end

  typedef logic [BANK_NUM-1:0] bank_hot_t;
  typedef logic [GROUP_NUM-1:0] group_hot_t;
  typedef logic [HI_NUM-1:0] hi_hot_t;
  typedef logic [LO_NUM-1:0] lo_hot_t;

  function automatic bank_hot_t bank_of(logic [AW-1:ROW_AW] bank);
    bank_hot_t hot;
    for (int b = 0; b < BANK_NUM; b++) begin
      hot[b] = 32'(bank) == b;
    end
    return hot;
  endfunction

  function automatic group_hot_t group_of(logic [AW-1:ROW_AW] bank);
    group_hot_t hot;
    for (int g = 0; g < GROUP_NUM; g++) begin
      hot[g] = 32'(bank) / GROUP_BANKS == g;
    end
    return hot;
  endfunction

  function automatic hi_hot_t hi_of(logic [ROW_AW-1:2] hi);
    hi_hot_t hot;
    for (int h = 0; h < HI_NUM; h++) begin
      hot[h] = 32'(hi) == h;
    end
    return hot;
  endfunction

  function automatic lo_hot_t lo_of(logic [1:0] lo);
    lo_hot_t hot;
    for (int l = 0; l < LO_NUM; l++) begin
      hot[l] = 32'(lo) == l;
    end
    return hot;
  endfunction

  // ===========================================================================
  // Swap address, predecoded in stage 3
  // ===========================================================================

  // Each group keeps its own row select, loaded only when the address falls
  // in it. The copies then differ, so synthesis cannot merge them back into
  // one high-fanout register.
  logic       [       AW-1:0] swap_addr_q;
  bank_hot_t                  swap_bank_q;
  group_hot_t                 swap_group_q;
  hi_hot_t    [GROUP_NUM-1:0] swap_hi_q;
  lo_hot_t    [GROUP_NUM-1:0] swap_lo_q;
  group_hot_t                 swap_group;

  assign swap_group = group_of(swap_addr_i[AW-1:ROW_AW]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_addr_q  <= '0;
      swap_bank_q  <= '0;
      swap_group_q <= '0;
      swap_hi_q    <= '0;
      swap_lo_q    <= '0;
    end else if (swap_load_i) begin
      swap_addr_q  <= swap_addr_i;
      swap_bank_q  <= bank_of(swap_addr_i[AW-1:ROW_AW]);
      swap_group_q <= swap_group;
      for (int g = 0; g < GROUP_NUM; g++) begin
        if (swap_group[g]) begin
          swap_hi_q[g] <= hi_of(swap_addr_i[ROW_AW-1:2]);
          swap_lo_q[g] <= lo_of(swap_addr_i[1:0]);
        end
      end
    end
  end

  // ===========================================================================
  // Sweep and commit address, registered then predecoded
  // ===========================================================================

  // The sweep passes every entry more than once, so its writes can lag by
  // the two register stages. A commit writes at least three cycles after
  // its address is set, so the lag never shows there either.
  logic                       host_sweep_q;
  logic                       host_ok_q;
  logic       [       AW-1:0] host_addr_q;
  logic                       host_sweep_q2;
  logic                       host_ok_q2;
  logic       [       AW-1:0] host_addr_q2;
  bank_hot_t                  host_bank_q2;
  group_hot_t                 host_group_q2;
  hi_hot_t    [GROUP_NUM-1:0] host_hi_q2;
  lo_hot_t    [GROUP_NUM-1:0] host_lo_q2;
  group_hot_t                 host_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_sweep_q <= 1'b0;
      host_ok_q    <= 1'b0;
      host_addr_q  <= '0;
    end else begin
      host_sweep_q <= sweep_i;
      host_ok_q    <= !sweep_i || (32'(sweep_addr_i) < DEPTH);
      host_addr_q  <= sweep_i ? AW'(sweep_addr_i) : commit_addr_i;
    end
  end

  assign host_group = host_ok_q ? group_of(host_addr_q[AW-1:ROW_AW]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_sweep_q2 <= 1'b0;
      host_ok_q2    <= 1'b0;
      host_addr_q2  <= '0;
      host_bank_q2  <= '0;
      host_group_q2 <= '0;
      host_hi_q2    <= '0;
      host_lo_q2    <= '0;
    end else begin
      host_sweep_q2 <= host_sweep_q;
      host_ok_q2    <= host_ok_q;
      host_addr_q2  <= host_addr_q;
      host_bank_q2  <= host_ok_q ? bank_of(host_addr_q[AW-1:ROW_AW]) : '0;
      host_group_q2 <= host_group;
      for (int g = 0; g < GROUP_NUM; g++) begin
        if (host_group[g]) begin
          host_hi_q2[g] <= hi_of(host_addr_q[ROW_AW-1:2]);
          host_lo_q2[g] <= lo_of(host_addr_q[1:0]);
        end
      end
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // Writes reach the flops one cycle after stage 3, from registers of
  // bounded fanout. A read in that cycle takes the pending write instead.
  logic                      host_wr;
  lpg_j2_t                   host_data;
  logic      [GROUP_NUM-1:0] swap_wr_q;
  logic      [GROUP_NUM-1:0] host_wr_q;
  bank_hot_t                 swap_bank_w_q;
  bank_hot_t                 host_bank_w_q;
  hi_hot_t   [GROUP_NUM-1:0] swap_hi_w_q;
  lo_hot_t   [GROUP_NUM-1:0] swap_lo_w_q;
  hi_hot_t   [GROUP_NUM-1:0] host_hi_w_q;
  lo_hot_t   [GROUP_NUM-1:0] host_lo_w_q;
  logic      [ BANK_NUM-1:0] swap_sel_w_q;
  lpg_j2_t   [ BANK_NUM-1:0] host_data_w_q;
  logic                      pend_q;
  logic      [       AW-1:0] pend_addr_q;
  lpg_j2_t                   pend_data_q;

  assign host_wr   = host_sweep_q2 || commit_i;
  assign host_data = host_sweep_q2 ? '0 : '{swap: 1'b1, sel: commit_sel_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_wr_q     <= '0;
      host_wr_q     <= '0;
      swap_bank_w_q <= '0;
      host_bank_w_q <= '0;
      swap_hi_w_q   <= '0;
      swap_lo_w_q   <= '0;
      host_hi_w_q   <= '0;
      host_lo_w_q   <= '0;
      swap_sel_w_q  <= '0;
      host_data_w_q <= '0;
    end else begin
      swap_wr_q     <= swap_i ? swap_group_q : '0;
      host_wr_q     <= host_wr ? host_group_q2 : '0;
      swap_bank_w_q <= swap_bank_q;
      host_bank_w_q <= host_bank_q2;
      swap_hi_w_q   <= swap_hi_q;
      swap_lo_w_q   <= swap_lo_q;
      host_hi_w_q   <= host_hi_q2;
      host_lo_w_q   <= host_lo_q2;
      for (int b = 0; b < BANK_NUM; b++) begin
        if (swap_bank_q[b]) begin
          swap_sel_w_q[b] <= swap_sel_i;
        end
        if (host_bank_q2[b]) begin
          host_data_w_q[b] <= host_data;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= 1'b0;
      pend_addr_q <= '0;
      pend_data_q <= '0;
    end else begin
      pend_q      <= swap_i || (host_wr && host_ok_q2);
      pend_addr_q <= swap_i ? swap_addr_q : host_addr_q2;
      pend_data_q <= swap_i ? '{swap: 1'b0, sel: swap_sel_i} : host_data;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  lpg_j2_t [DEPTH-1:0] entry_data;

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    localparam int unsigned BANK = e / ROW_NUM;
    localparam int unsigned GROUP = BANK / GROUP_BANKS;
    localparam int unsigned HI = (e % ROW_NUM) / LO_NUM;
    localparam int unsigned LO = e % LO_NUM;

    logic    swap_hit;
    logic    host_hit;
    lpg_j2_t entry_q;

    assign swap_hit = swap_wr_q[GROUP] && swap_bank_w_q[BANK] && swap_hi_w_q[GROUP][HI] &&
        swap_lo_w_q[GROUP][LO];
    assign host_hit = host_wr_q[GROUP] && host_bank_w_q[BANK] && host_hi_w_q[GROUP][HI] &&
        host_lo_w_q[GROUP][LO];

    // Storage only, cleared by the sweep
    always_ff @(posedge clk) begin
      if (swap_hit) begin
        entry_q <= '{swap: 1'b0, sel: swap_sel_w_q[BANK]};
      end else if (host_hit) begin
        entry_q <= host_data_w_q[BANK];
      end
    end

    assign entry_data[e] = entry_q;
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  lpg_j2_t rd_data_q;

  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      rd_data_q <= (pend_q && (pend_addr_q == rd_addr_i)) ? pend_data_q : entry_data[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

endmodule
