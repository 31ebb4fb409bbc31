// =============================================================================
// fzo_rx_lpm_lane.sv : tributary records and overhead pipeline of one lane
// =============================================================================

module fzo_rx_lpm_lane
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
  import fzo_trace_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    parameter  int unsigned LANE      = 0,
    localparam int unsigned WORD_NUM  = STS_NUM / 4,
    localparam int unsigned WORD_IW   = $clog2(WORD_NUM),
    localparam int unsigned WORD_SPAN = (WORD_NUM % 2 == 0) ? WORD_NUM : 2 ** WORD_IW,
    localparam int unsigned ENTRY_NUM = TRIB_PER_STS * WORD_SPAN,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    // stream byte of this lane, stage 1
    input logic           top_lane_init_i,
    input logic           top_lane_valid_q1_i,
    input fzo_word_idx_t  top_lane_word_q1_i,
    input fzo_byte_t      top_lane_byte_q1_i,
    input fzo_lane_mark_t top_lane_mark_q1_i,

    // channel clears, registered
    input fzo_clr_t top_lane_hpi_clr_i,
    input fzo_clr_t top_lane_lpi_clr_i,

    // configuration table
    input  logic                   host_lane_cfg_req_i,
    input  logic                   host_lane_cfg_write_i,
    input  logic     [ENTRY_W-1:0] host_lane_entry_i,
    input  lpm_cfg_t               host_lane_cfg_wdata_i,
    output logic                   lane_host_cfg_ack_o,
    output lpm_cfg_t               lane_host_cfg_rdata_o,

    // trace memory, access in stage 4, store and swap in stage 5
    output logic                        lane_trace_valid_o,
    output logic      [    ENTRY_W-1:0] lane_trace_entry_o,
    output logic      [TRACE_POS_W-1:0] lane_trace_pos_o,
    input  fzo_byte_t                   trace_lane_exp_i,
    input  fzo_byte_t                   trace_lane_acc_i,
    input  fzo_byte_t                   trace_lane_cand_i,
    output logic                        lane_trace_store_o,
    output fzo_byte_t                   lane_trace_byte_o,
    output logic                        lane_trace_swap_o,

    // tributary record read
    input  logic     host_lane_rec_req_i,
    output logic     lane_host_rec_ack_o,
    output lpm_rec_t lane_host_rec_rdata_o,

    output fzo_event_t               lane_dcpm_event_o,
    output logic       [IRQ_NUM-1:0] lane_irq_change_o,
    output logic                     init_busy_o
);

  localparam int unsigned REC_W = $bits(lpm_rec_t);
  localparam int unsigned CFG_W = $bits(lpm_cfg_t);
  localparam int unsigned BT_W = $bits(lpm_byte_t);
  localparam int unsigned GROUP_NUM = STS_NUM / 3;
  localparam int unsigned FLIGHT_NUM = 4;

  // Record banks, two by word parity or, with an odd word count, one per word
  localparam int unsigned BANKS = (WORD_NUM % 2 == 0) ? 2 : WORD_NUM;
  localparam int unsigned BANK_W = $clog2(BANKS);

  function automatic logic [ENTRY_W-1:0] entry_of(logic [TRIB_K_W-1:0] k, logic [WORD_IW-1:0] word);
    return ENTRY_W'(k) * ENTRY_W'(WORD_SPAN) + ENTRY_W'(word);
  endfunction

  function automatic logic [BANK_W-1:0] bank_after(logic [BANK_W-1:0] bank, int unsigned step);
    int unsigned sum;
    sum = 32'(bank) + step;
    return BANK_W'((sum >= BANKS) ? sum - BANKS : sum);
  endfunction

  // Record read, stage 3
  typedef struct packed {
    logic                valid;
    lpm_ev_t             ev;
    logic                clear;
    logic [ENTRY_W-1:0]  entry;
    logic [TRIB_K_W-1:0] k;
    logic [WORD_IW-1:0]  word;
    logic                slot_fail;
    lpm_info_t           info;
  } ev_info_t;

  // ===========================================================================
  // Initialization sweep of the byte and configuration tables
  // ===========================================================================

  logic               sweep_busy_q;
  logic [ENTRY_W-1:0] sweep_addr_q;
  logic               mem_init_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy_q <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_busy_q) begin
      sweep_addr_q <= sweep_addr_q + ENTRY_W'(1);
      if (sweep_addr_q == ENTRY_W'(ENTRY_NUM - 1)) begin
        sweep_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = sweep_busy_q || mem_init_busy;

  // ===========================================================================
  // Stage 1: tributary byte and byte table read
  // ===========================================================================

  fzo_lane_mark_t                mark_q1;
  logic           [ WORD_IW-1:0] word_q1;
  logic           [         2:0] slot_low_q1;
  logic           [TRIB_K_W-1:0] k_q1;
  logic                          trib_q1;
  logic                          bt_read_q1;
  logic           [ ENTRY_W-1:0] entry_q1;

  assign mark_q1 = top_lane_mark_q1_i;
  assign word_q1 = WORD_IW'(top_lane_word_q1_i);
  assign slot_low_q1 = {top_lane_word_q1_i[0], LANE_W'(LANE)};

  // The mark names a tributary of this byte's own slot, so only its low five
  // bits are needed to find the column within the slot.
  assign k_q1 = mark_q1.trib[TRIB_K_W-1:0] - TRIB_K_W'(slot_low_q1 * TRIB_K_W'(TRIB_PER_STS));
  assign trib_q1 = top_lane_valid_q1_i && mark_q1.lo_ptr_state != PTR_INIT
                 && k_q1 < TRIB_K_W'(TRIB_PER_STS);
  assign bt_read_q1 = trib_q1 && !top_lane_init_i;
  assign entry_q1 = entry_of(k_q1, word_q1);

  lpm_byte_t               bt_rdata;
  logic                    bt_write;
  logic      [ENTRY_W-1:0] bt_waddr;
  lpm_byte_t               bt_wdata;

  fzo_ram_1r1w #(
      .DEPTH(ENTRY_NUM),
      .WIDTH(BT_W)
  ) u_byte_table (
      .clk      (clk),
      .rd_en_i  (bt_read_q1),
      .rd_addr_i(entry_q1),
      .rd_data_o(bt_rdata),
      .wr_en_i  (bt_write),
      .wr_addr_i(bt_waddr),
      .wr_data_i(bt_wdata)
  );

  // ===========================================================================
  // Stage 2: VC framing, BIP-2 and event decode
  // ===========================================================================

  typedef struct packed {
    logic                trib;
    logic                bt_read;
    logic [ENTRY_W-1:0]  entry;
    logic [TRIB_K_W-1:0] k;
    logic [WORD_IW-1:0]  word;
    fzo_byte_t           data;
    fzo_lane_mark_t      mark;
  } s2_t;

  s2_t s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_q <= '0;
    end else begin
      s2_q.trib    <= trib_q1 && !top_lane_init_i;
      s2_q.bt_read <= bt_read_q1;
      if (top_lane_valid_q1_i) begin
        s2_q.entry <= entry_q1;
        s2_q.k     <= k_q1;
        s2_q.word  <= word_q1;
        s2_q.data  <= top_lane_byte_q1_i;
        s2_q.mark  <= mark_q1;
      end
    end
  end

  lpm_byte_t       bt_new;
  logic      [1:0] size_q2;
  logic            run_q2;
  logic            whole_q2;
  logic      [1:0] bip_diff_q2;
  lpm_ev_t         ev_q2;
  logic            start_q2;
  logic            poh_q2;

  // The size comes from the provisioned type in the marks. A count made
  // under another size (a structure change) is not continued.
  assign size_q2  = type_size(s2_q.mark.lo_type);
  assign run_q2   = bt_rdata.run && bt_rdata.size == size_q2;
  assign start_q2 = s2_q.mark.lo_start && !s2_q.mark.lopoh;
  assign poh_q2   = s2_q.bt_read && s2_q.mark.vt_spe && size_q2 != SIZE_NONE;
  assign whole_q2 = run_q2 && bt_rdata.count == vc_last(size_q2);

  always_comb begin
    bt_new      = bt_rdata;
    bt_new.size = size_q2;
    bt_new.run  = run_q2;
    bip_diff_q2 = bt_rdata.sum ^ s2_q.data[7:6];
    ev_q2       = '0;

    // VC byte count and BIP-2 sum
    if (s2_q.mark.vt_spe && s2_q.mark.lo_start) begin
      bt_new.sum   = bip2_byte(s2_q.data);
      bt_new.run   = 1'b1;
      bt_new.count = '0;
      ev_q2.v5     = poh_q2 && start_q2;
    end else if (s2_q.mark.vt_spe) begin
      bt_new.sum = bt_rdata.sum ^ bip2_byte(s2_q.data);
      if (bt_rdata.count != '1) begin
        bt_new.count = bt_rdata.count + VC_CNT_W'(1);
      end
      ev_q2.j2 = poh_q2 && run_q2 && bt_rdata.count == before_j2(size_q2);
      ev_q2.k4 = poh_q2 && run_q2 && bt_rdata.count == before_k4(size_q2);
    end
    ev_q2.rep = s2_q.trib && s2_q.mark.vbyte && s2_q.mark.vbyte_idx == 2'd2;
  end

  assign bt_write = sweep_busy_q || s2_q.bt_read;
  assign bt_waddr = sweep_busy_q ? sweep_addr_q : s2_q.entry;
  assign bt_wdata = sweep_busy_q ? '0 : bt_new;

  logic ev_any_q2;
  assign ev_any_q2 = ev_q2.v5 || ev_q2.j2 || ev_q2.k4 || ev_q2.rep;

  lpm_info_t info_q2;

  assign info_q2 = '{
          data: s2_q.data,
          size: size_q2,
          lo_type: s2_q.mark.lo_type,
          whole: whole_q2,
          bip_diff: bip_diff_q2,
          lo_state: s2_q.mark.lo_ptr_state,
          ho_state: s2_q.mark.ptr_state,
          srv_fail: s2_q.mark.lo_srv_fail,
          lo_inc: s2_q.mark.lo_inc,
          lo_dec: s2_q.mark.lo_dec
      };

  // Server fail of every slot's parent path, for the scrub
  logic [WORD_NUM-1:0] slot_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_fail_q <= '0;
    end else if (s2_q.trib) begin
      slot_fail_q[s2_q.word] <= s2_q.mark.ho_srv_fail;
    end
  end

  // ===========================================================================
  // Scrub
  // ===========================================================================

  // The scrub reads in cycles without an event, at most once in SCRUB_GAP
  // cycles and never while a host record read waits. Its bank differs from
  // the read of the previous cycle and from the bank of the word in stage 1,
  // which may carry an event, so reads of consecutive cycles change banks.
  localparam int unsigned HALF_NUM = WORD_NUM / BANKS;
  localparam int unsigned HALF_W = (HALF_NUM > 1) ? $clog2(HALF_NUM) : 1;
  localparam int unsigned SCRUB_GAP = 4;
  localparam int unsigned GAP_W = $clog2(SCRUB_GAP);

  logic [   GAP_W-1:0]               scrub_gap_q;
  logic [   BANKS-1:0][  HALF_W-1:0] scrub_half_q;
  logic [   BANKS-1:0][TRIB_K_W-1:0] scrub_k_q;
  logic [  BANK_W-1:0]               scrub_turn_q;
  logic [  BANK_W-1:0]               scrub_turn_next;
  logic                              rd_fire_prev_q;
  logic [  BANK_W-1:0]               rd_bank_prev_q;
  logic [   BANKS-1:0]               scrub_allowed;
  logic                              scrub_req;
  logic [  BANK_W-1:0]               scrub_bank;
  logic [ WORD_IW-1:0]               scrub_word;
  logic [ ENTRY_W-1:0]               scrub_entry;
  logic                              scrub_fire;
  logic                              ev_fire;
  logic                              rd_ready;
  logic                              rd_valid;
  logic                              rd_fire;
  logic [ ENTRY_W-1:0]               rd_entry;
  logic [TRIB_K_W-1:0]               rd_k;
  logic [ WORD_IW-1:0]               rd_word;

  // Banks are tried from the turn upwards
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      scrub_allowed[b] = !(rd_fire_prev_q && rd_bank_prev_q == BANK_W'(b))
                       && !(top_lane_valid_q1_i && BANK_W'(word_q1) == BANK_W'(b));
    end
    scrub_bank = bank_after(scrub_turn_q, 1);
    for (int i = BANKS - 1; i >= 0; i--) begin
      if (scrub_allowed[bank_after(scrub_turn_q, i)]) begin
        scrub_bank = bank_after(scrub_turn_q, i);
      end
    end
    scrub_turn_next = bank_after(scrub_bank, 1);
    scrub_req  = !top_lane_init_i && !ev_any_q2 && |scrub_allowed
               && scrub_gap_q == '0 && !host_lane_rec_req_i;
  end

  assign scrub_word = (BANKS == 2) ? WORD_IW'({scrub_half_q[scrub_bank], scrub_bank[0]}) :
      WORD_IW'(scrub_bank);

  assign scrub_entry = entry_of(scrub_k_q[scrub_bank], scrub_word);
  assign ev_fire = ev_any_q2 && rd_ready && !top_lane_init_i;
  assign scrub_fire = scrub_req && rd_ready;
  assign rd_valid = (ev_any_q2 || scrub_req) && !top_lane_init_i;
  assign rd_fire = ev_fire || scrub_fire;
  assign rd_entry = ev_any_q2 ? s2_q.entry : scrub_entry;
  assign rd_word = ev_any_q2 ? s2_q.word : scrub_word;
  assign rd_k = ev_any_q2 ? s2_q.k : scrub_k_q[scrub_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_half_q   <= '0;
      scrub_k_q      <= '0;
      scrub_turn_q   <= '0;
      scrub_gap_q    <= '0;
      rd_fire_prev_q <= 1'b0;
      rd_bank_prev_q <= '0;
    end else begin
      rd_fire_prev_q <= rd_fire;
      rd_bank_prev_q <= BANK_W'(rd_word);
      if (scrub_fire) begin
        scrub_gap_q <= GAP_W'(SCRUB_GAP - 1);
      end else if (scrub_gap_q != '0) begin
        scrub_gap_q <= scrub_gap_q - GAP_W'(1);
      end
      if (scrub_fire) begin
        scrub_turn_q <= scrub_turn_next;
        if (scrub_half_q[scrub_bank] == HALF_W'(HALF_NUM - 1)) begin
          scrub_half_q[scrub_bank] <= '0;
          if (scrub_k_q[scrub_bank] == TRIB_K_W'(TRIB_PER_STS - 1)) begin
            scrub_k_q[scrub_bank] <= '0;
          end else begin
            scrub_k_q[scrub_bank] <= scrub_k_q[scrub_bank] + TRIB_K_W'(1);
          end
        end else begin
          scrub_half_q[scrub_bank] <= scrub_half_q[scrub_bank] + HALF_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Pending clears
  // ===========================================================================

  // A clear of the low-order interpreter marks one word (a slot of this lane)
  // and a set of tributary columns, and a clear of the high-order interpreter
  // marks whole words. The two ports can carry a clear in the same cycle, so
  // each keeps its own mask.
  logic      [    WORD_NUM-1:0] lpi_clr_word;
  logic      [TRIB_PER_STS-1:0] lpi_clr_col;
  logic      [    WORD_NUM-1:0] hpi_clr_word;
  logic      [   ENTRY_NUM-1:0] clr_entry;
  fzo_slot_t                    member_slot;

  always_comb begin
    lpi_clr_word = '0;
    lpi_clr_col  = '0;
    hpi_clr_word = '0;
    member_slot  = '0;
    if (top_lane_lpi_clr_i.valid && top_lane_lpi_clr_i.slot < SLOT_W'(STS_NUM)
        && top_lane_lpi_clr_i.slot[LANE_W-1:0] == LANE_W'(LANE)) begin
      if (top_lane_lpi_clr_i.kind == CLR_TUG3) begin
        lpi_clr_word[WORD_IW'(top_lane_lpi_clr_i.slot>>LANE_W)] = 1'b1;
        lpi_clr_col = '1;
      end else if (top_lane_lpi_clr_i.kind == CLR_VTG && top_lane_lpi_clr_i.group < 3'd7) begin
        lpi_clr_word[WORD_IW'(top_lane_lpi_clr_i.slot>>LANE_W)] = 1'b1;
        for (int m = 0; m < 4; m++) begin
          lpi_clr_col[4*int'(top_lane_lpi_clr_i.group)+m] = 1'b1;
        end
      end
    end
    if (top_lane_hpi_clr_i.valid && top_lane_hpi_clr_i.kind == CLR_STS3
        && top_lane_hpi_clr_i.slot < SLOT_W'(GROUP_NUM)) begin
      for (int r = 0; r < 3; r++) begin
        member_slot = top_lane_hpi_clr_i.slot + SLOT_W'(r * GROUP_NUM);
        if (member_slot[LANE_W-1:0] == LANE_W'(LANE)) begin
          hpi_clr_word[WORD_IW'(member_slot>>LANE_W)] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    clr_entry = '0;
    for (int k = 0; k < TRIB_PER_STS; k++) begin
      clr_entry[k*WORD_SPAN+:WORD_NUM] = (lpi_clr_col[k] ? lpi_clr_word : '0) | hpi_clr_word;
    end
  end

  // A clear waits in clear_pend_q until the next accepted read of the entry.
  // These bits stay in flops because one clear marks up to 84 entries in a
  // cycle. A scrub that takes a clear carries it down the update stages to
  // its writeback, and a real read that cancels the scrub finds it there and
  // applies it as well.
  ev_info_t                               ev_q3;
  logic                                   record_lane_valid_q4;
  logic                                   record_lane_scrub_q4;
  logic                                   record_lane_clear_q4;
  logic     [   ENTRY_W-1:0]              record_lane_entry_q4;
  logic                                   record_lane_valid_q5;
  logic                                   record_lane_scrub_q5;
  logic                                   record_lane_clear_q5;
  logic     [   ENTRY_W-1:0]              record_lane_entry_q5;
  logic                                   wb_valid_q6;
  logic                                   wb_scrub_q6;
  logic                                   wb_clear_q6;
  logic     [   ENTRY_W-1:0]              wb_entry_q6;
  logic     [ ENTRY_NUM-1:0]              clear_pend_q;
  logic     [ ENTRY_NUM-1:0]              rd_hit;
  logic     [FLIGHT_NUM-1:0]              flight_clear;
  logic     [FLIGHT_NUM-1:0][ENTRY_W-1:0] flight_entry;
  logic                                   clear_fly_rd;
  logic                                   clear_fly_host;
  logic                                   clear_q2;

  // Scrubs with a clear in stages 3 to 6
  assign flight_clear = {
    wb_valid_q6 && wb_scrub_q6 && wb_clear_q6,
    record_lane_valid_q5 && record_lane_scrub_q5 && record_lane_clear_q5,
    record_lane_valid_q4 && record_lane_scrub_q4 && record_lane_clear_q4,
    ev_q3.valid && ev_q3.ev.scrub && ev_q3.clear
  };
  assign flight_entry = {wb_entry_q6, record_lane_entry_q5, record_lane_entry_q4, ev_q3.entry};

  always_comb begin
    clear_fly_rd   = 1'b0;
    clear_fly_host = 1'b0;
    for (int s = 0; s < FLIGHT_NUM; s++) begin
      clear_fly_rd   = clear_fly_rd || (flight_clear[s] && flight_entry[s] == rd_entry);
      clear_fly_host = clear_fly_host || (flight_clear[s] && flight_entry[s] == host_lane_entry_i);
    end
  end

  assign clear_q2 = clear_pend_q[rd_entry] || clear_fly_rd;
  assign rd_hit   = rd_fire ? ENTRY_NUM'(1) << rd_entry : '0;

  // A new clear wins over the read that would retire the old one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pend_q <= '0;
    end else begin
      clear_pend_q <= clr_entry | (clear_pend_q & ~rd_hit);
    end
  end

  // ===========================================================================
  // Configuration table
  // ===========================================================================

  // The datapath has the read port, so a host read waits for a free cycle
  logic                   cfg_read;
  logic                   cfg_host_fire;
  logic                   cfg_host_fire_q;
  logic                   cfg_write;
  logic     [ENTRY_W-1:0] cfg_raddr;
  logic     [ENTRY_W-1:0] cfg_waddr;
  lpm_cfg_t               cfg_wdata;
  lpm_cfg_t               cfg_rdata;

  assign cfg_host_fire = host_lane_cfg_req_i && !host_lane_cfg_write_i && !cfg_host_fire_q
                       && !rd_fire && !top_lane_init_i;
  assign cfg_read = rd_fire || cfg_host_fire;
  assign cfg_raddr = rd_fire ? rd_entry : host_lane_entry_i;
  assign cfg_write     = sweep_busy_q || (host_lane_cfg_req_i && host_lane_cfg_write_i
                                          && !cfg_host_fire_q && !top_lane_init_i);
  assign cfg_waddr = sweep_busy_q ? sweep_addr_q : host_lane_entry_i;
  assign cfg_wdata = sweep_busy_q ? CFG_RESET : host_lane_cfg_wdata_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_host_fire_q <= 1'b0;
    end else begin
      cfg_host_fire_q <= cfg_host_fire || (cfg_write && !sweep_busy_q);
    end
  end

  fzo_ram_1r1w #(
      .DEPTH(ENTRY_NUM),
      .WIDTH(CFG_W)
  ) u_cfg_table (
      .clk      (clk),
      .rd_en_i  (cfg_read),
      .rd_addr_i(cfg_raddr),
      .rd_data_o(cfg_rdata),
      .wr_en_i  (cfg_write),
      .wr_addr_i(cfg_waddr),
      .wr_data_i(cfg_wdata)
  );

  assign lane_host_cfg_ack_o   = cfg_host_fire_q;
  assign lane_host_cfg_rdata_o = cfg_rdata;

  // ===========================================================================
  // Record memory
  // ===========================================================================

  lpm_rec_t               wb_rec_q6;
  logic     [  REC_W-1:0] rec_rdata;
  logic     [  REC_W-1:0] host_rdata;
  logic                   host_rec_req;
  logic                   host_clear_q;
  logic                   rd_valid_q3;
  logic                   wb_drop;
  logic     [ENTRY_W-1:0] wb_drop_entry;

  fzo_lane_mem #(
      .DEPTH     (ENTRY_NUM),
      .WIDTH     (REC_W),
      .INFLIGHT  (8),
      .INIT_VALUE('0),
      .BANKS     (BANKS),
      .FORWARD   (BANKS == 3)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (rd_valid),
      .rd_rmw_i      (1'b1),
      .rd_scrub_i    (!ev_any_q2),
      .rd_addr_i     (rd_entry),
      .rd_ready_o    (rd_ready),
      .rd_valid_o    (rd_valid_q3),
      .rd_data_o     (rec_rdata),
      .wb_valid_i    (wb_valid_q6),
      .wb_addr_i     (wb_entry_q6),
      .wb_data_i     (wb_rec_q6),
      .wb_drop_o     (wb_drop),
      .wb_drop_addr_o(wb_drop_entry),
      .host_req_i    (host_rec_req),
      .host_write_i  (1'b0),
      .host_addr_i   (host_lane_entry_i),
      .host_wdata_i  ('0),
      .host_ack_o    (lane_host_rec_ack_o),
      .host_rdata_o  (host_rdata),
      .init_busy_o   (mem_init_busy)
  );

  // The memory still holds the old record while its clear is pending
  assign lane_host_rec_rdata_o = host_clear_q ? '0 : lpm_rec_t'(host_rdata);

  // ===========================================================================
  // Stage 3: record read
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q3 <= '0;
    end else begin
      ev_q3.valid <= rd_fire;
      if (rd_fire) begin
        ev_q3.ev        <= ev_fire ? ev_q2 : '{scrub: 1'b1, default: 1'b0};
        ev_q3.clear     <= clear_q2;
        ev_q3.entry     <= rd_entry;
        ev_q3.k         <= rd_k;
        ev_q3.word      <= rd_word;
        ev_q3.slot_fail <= slot_fail_q[rd_word];
        ev_q3.info      <= info_q2;
      end
    end
  end

  // ===========================================================================
  // Stages 4 to 6: update, trace check and report
  // ===========================================================================

  fzo_rx_lpm_record #(
      .STS_NUM(STS_NUM),
      .LANE   (LANE)
  ) u_record (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sdh_i                     (sdh_i),
      .lane_record_valid_q3_i    (ev_q3.valid),
      .lane_record_ev_q3_i       (ev_q3.ev),
      .lane_record_clear_q3_i    (ev_q3.clear),
      .lane_record_entry_q3_i    (ev_q3.entry),
      .lane_record_k_q3_i        (ev_q3.k),
      .lane_record_word_q3_i     (ev_q3.word),
      .lane_record_slot_fail_q3_i(ev_q3.slot_fail),
      .lane_record_info_q3_i     (ev_q3.info),
      .lane_record_rec_q3_i      (lpm_rec_t'(rec_rdata)),
      .lane_record_cfg_q3_i      (cfg_rdata),
      .record_trace_valid_o      (lane_trace_valid_o),
      .record_trace_entry_o      (lane_trace_entry_o),
      .record_trace_pos_o        (lane_trace_pos_o),
      .trace_record_exp_i        (trace_lane_exp_i),
      .trace_record_acc_i        (trace_lane_acc_i),
      .trace_record_cand_i       (trace_lane_cand_i),
      .record_trace_store_o      (lane_trace_store_o),
      .record_trace_byte_o       (lane_trace_byte_o),
      .record_trace_swap_o       (lane_trace_swap_o),
      .record_lane_valid_q4_o    (record_lane_valid_q4),
      .record_lane_scrub_q4_o    (record_lane_scrub_q4),
      .record_lane_clear_q4_o    (record_lane_clear_q4),
      .record_lane_entry_q4_o    (record_lane_entry_q4),
      .record_lane_valid_q5_o    (record_lane_valid_q5),
      .record_lane_scrub_q5_o    (record_lane_scrub_q5),
      .record_lane_clear_q5_o    (record_lane_clear_q5),
      .record_lane_entry_q5_o    (record_lane_entry_q5),
      .record_lane_wb_valid_q6_o (wb_valid_q6),
      .record_lane_wb_scrub_q6_o (wb_scrub_q6),
      .record_lane_wb_clear_q6_o (wb_clear_q6),
      .record_lane_wb_entry_q6_o (wb_entry_q6),
      .record_lane_wb_rec_q6_o   (wb_rec_q6),
      .record_dcpm_event_o       (lane_dcpm_event_o),
      .record_irq_change_o       (lane_irq_change_o)
  );

  // ===========================================================================
  // Host record read
  // ===========================================================================

  // A host read is first offered to the memory when no update of its record
  // is between read and writeback, and is then held until its acknowledge as
  // the memory requires. A clear taken by an update still in flight counts as
  // pending, because the memory holds the record from before it.
  logic [2:0] host_hit;
  logic       host_rec_busy;
  logic       host_rec_held_q;
  logic       host_clear_d;

  assign host_hit[0] = ev_q3.valid && ev_q3.entry == host_lane_entry_i;
  assign host_hit[1] = record_lane_valid_q4 && record_lane_entry_q4 == host_lane_entry_i;
  assign host_hit[2] = record_lane_valid_q5 && record_lane_entry_q5 == host_lane_entry_i;
  assign host_rec_busy = |host_hit;
  assign host_rec_req = host_lane_rec_req_i && (host_rec_held_q || !host_rec_busy);
  assign host_clear_d = clear_pend_q[host_lane_entry_i] || clear_fly_host
                     || (host_hit[0] && ev_q3.clear) || (host_hit[1] && record_lane_clear_q4)
                     || (host_hit[2] && record_lane_clear_q5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rec_held_q <= 1'b0;
      host_clear_q    <= 1'b0;
    end else begin
      host_rec_held_q <= host_rec_req && !lane_host_rec_ack_o;
      host_clear_q    <= host_clear_d;
    end
  end

  // A dropped scrub writeback needs no action, the next round visits the
  // record again. Most marks are not needed here.
  logic unused_lane;
  assign unused_lane = ^{rd_valid_q3, wb_drop, wb_drop_entry, s2_q.mark, top_lane_lpi_clr_i.group,
                         top_lane_hpi_clr_i.group, mark_q1, top_lane_word_q1_i};

endmodule
