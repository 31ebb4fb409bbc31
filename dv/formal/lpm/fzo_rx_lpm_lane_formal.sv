// =============================================================================
// fzo_rx_lpm_lane_formal.sv : proof harness for the channel clear of one record
// =============================================================================

module fzo_rx_lpm_lane_formal
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
  import fzo_trace_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 24,
    parameter  int unsigned LANE      = 1,
    localparam int unsigned WORD_NUM  = STS_NUM / 4,
    localparam int unsigned WORD_IW   = $clog2(WORD_NUM),
    localparam int unsigned ENTRY_NUM = TRIB_PER_STS * WORD_NUM,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM),
    localparam int unsigned GROUP_NUM = STS_NUM / 3
) (
    input logic clk,
    input logic rst_n,
    input logic sdh,
    input logic extra_init,

    input logic           valid_q1,
    input fzo_byte_t      byte_q1,
    input fzo_lane_mark_t mark_q1,
    input fzo_clr_t       hpi_clr,
    input fzo_clr_t       lpi_clr,

    input fzo_byte_t trace_exp,
    input fzo_byte_t trace_acc,
    input fzo_byte_t trace_cand,

    // the watched record, column and word of its lane
    input logic [TRIB_K_W-1:0] watch_k,
    input logic [ WORD_IW-1:0] watch_word
);

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The watched record is fixed and exists
  logic [TRIB_K_W-1:0] watch_k_q;
  logic [ WORD_IW-1:0] watch_word_q;

  always_ff @(posedge clk) begin
    watch_k_q    <= watch_k;
    watch_word_q <= watch_word;
  end

  always_comb begin
    assume (watch_k < TRIB_K_W'(TRIB_PER_STS));
    assume (watch_word < WORD_IW'(WORD_NUM));
    if (started_q) assume (watch_k == watch_k_q && watch_word == watch_word_q);
  end

  // Valid words of a lane visit its words in column order, so two bytes of
  // one record are at least WORD_NUM words apart
  logic [WORD_IW-1:0] word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (valid_q1) begin
      word_q <= (word_q == WORD_IW'(WORD_NUM - 1)) ? '0 : word_q + WORD_IW'(1);
    end
  end

  // ===========================================================================
  // Lane
  // ===========================================================================

  logic lane_init;

  fzo_rx_lpm_lane #(
      .STS_NUM(STS_NUM),
      .LANE   (LANE)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sdh_i                (sdh),
      .top_lane_init_i      (lane_init || extra_init),
      .top_lane_valid_q1_i  (valid_q1),
      .top_lane_word_q1_i   (fzo_word_idx_t'(word_q)),
      .top_lane_byte_q1_i   (byte_q1),
      .top_lane_mark_q1_i   (mark_q1),
      .top_lane_hpi_clr_i   (hpi_clr),
      .top_lane_lpi_clr_i   (lpi_clr),
      .host_lane_cfg_req_i  (1'b0),
      .host_lane_cfg_write_i(1'b0),
      .host_lane_entry_i    ('0),
      .host_lane_cfg_wdata_i('0),
      .lane_host_cfg_ack_o  (),
      .lane_host_cfg_rdata_o(),
      .lane_trace_valid_o   (),
      .lane_trace_entry_o   (),
      .lane_trace_pos_o     (),
      .trace_lane_exp_i     (trace_exp),
      .trace_lane_acc_i     (trace_acc),
      .trace_lane_cand_i    (trace_cand),
      .lane_trace_store_o   (),
      .lane_trace_byte_o    (),
      .lane_trace_swap_o    (),
      .host_lane_rec_req_i  (1'b0),
      .lane_host_rec_ack_o  (),
      .lane_host_rec_rdata_o(),
      .lane_dcpm_event_o    (),
      .lane_irq_change_o    (),
      .init_busy_o          (lane_init)
  );

  // ===========================================================================
  // Clears of the watched record
  // ===========================================================================

  logic      [ENTRY_W-1:0] watch_entry;
  fzo_slot_t               watch_slot;
  logic                    clear_hit;

  // Section 4 placement and the clear table of section 10.1
  assign watch_entry = ENTRY_W'(watch_k) * ENTRY_W'(WORD_NUM) + ENTRY_W'(watch_word);
  assign watch_slot  = SLOT_W'(watch_word) * SLOT_W'(LANE_NUM) + SLOT_W'(LANE);

  always_comb begin
    clear_hit = 1'b0;
    if (lpi_clr.valid && lpi_clr.slot == watch_slot) begin
      if (lpi_clr.kind == CLR_TUG3) begin
        clear_hit = 1'b1;
      end else if (lpi_clr.kind == CLR_VTG && lpi_clr.group < 3'd7
                   && 3'(watch_k >> 2) == lpi_clr.group) begin
        clear_hit = 1'b1;
      end
    end
    if (hpi_clr.valid && hpi_clr.kind == CLR_STS3 && hpi_clr.slot < SLOT_W'(GROUP_NUM)) begin
      if (watch_slot == hpi_clr.slot || watch_slot == hpi_clr.slot + SLOT_W'(GROUP_NUM)
          || watch_slot == hpi_clr.slot + SLOT_W'(2 * GROUP_NUM)) begin
        clear_hit = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Expected clear of every read of the watched record
  // ===========================================================================

  // A clear is owed to the next read of the record from the cycle after it is
  // posted. A scrub that takes it hands it to every real read of the record
  // until its own writeback.
  logic       read_watch;
  logic       read_real;
  logic       owed_q;
  logic [3:0] scrub_clear_q;
  logic [3:0] real_read_q;
  logic       expect_clear;
  logic       expect_clear_q3;
  logic [3:0] watch_q;
  logic [3:0] clear_hist_q;

  assign read_watch   = u_dut.rd_fire && u_dut.rd_entry == watch_entry;
  assign read_real    = read_watch && u_dut.ev_any_q2;
  assign expect_clear = owed_q || (|scrub_clear_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q          <= 1'b0;
      scrub_clear_q   <= '0;
      real_read_q     <= '0;
      expect_clear_q3 <= 1'b0;
      watch_q         <= '0;
      clear_hist_q    <= '0;
    end else begin
      owed_q          <= clear_hit || (owed_q && !read_watch);
      scrub_clear_q   <= {scrub_clear_q[2:0], read_watch && !read_real && expect_clear};
      real_read_q     <= {real_read_q[2:0], read_real};
      expect_clear_q3 <= expect_clear;
      watch_q         <= {watch_q[2:0], read_watch};
      clear_hist_q    <= {clear_hist_q[2:0], expect_clear};
    end
  end

  // ===========================================================================
  // Update stages and in-flight queue
  // ===========================================================================

  // Stages 3 to 6 hold the reads of the last four cycles, and the lane
  // memory's in-flight queue holds the same reads, oldest first
  typedef struct packed {
    logic               valid;
    logic               scrub;
    logic               clear;
    logic [ENTRY_W-1:0] entry;
  } stage_t;

  stage_t [3:0]      stage;
  stage_t [3:0]      queue;
  logic   [3:0]      queue_count;
  logic   [3:0][2:0] older;

  always_comb begin
    stage[0] = '{
        valid: u_dut.ev_q3.valid,
        scrub: u_dut.ev_q3.ev.scrub,
        clear: u_dut.ev_q3.clear,
        entry: u_dut.ev_q3.entry
    };
    stage[1] = '{
        valid: u_dut.record_lane_valid_q4,
        scrub: u_dut.record_lane_scrub_q4,
        clear: u_dut.record_lane_clear_q4,
        entry: u_dut.record_lane_entry_q4
    };
    stage[2] = '{
        valid: u_dut.record_lane_valid_q5,
        scrub: u_dut.record_lane_scrub_q5,
        clear: u_dut.record_lane_clear_q5,
        entry: u_dut.record_lane_entry_q5
    };
    stage[3] = '{
        valid: u_dut.wb_valid_q6,
        scrub: u_dut.wb_scrub_q6,
        clear: u_dut.wb_clear_q6,
        entry: u_dut.wb_entry_q6
    };
    queue = '0;
    queue_count = '0;
    for (int k = 3; k >= 0; k--) begin
      older[k] = queue_count[2:0];
      if (stage[k].valid) begin
        queue[queue_count[1:0]] = stage[k];
        queue_count             = queue_count + 4'd1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // Every read of the record takes exactly the clears owed to it
      if (read_watch) begin
        assert (u_dut.clear_q2 == expect_clear);
      end
      assert (u_dut.clear_pend_q[watch_entry] == owed_q);

      // and carries it into the update stages
      if (u_dut.ev_q3.valid && u_dut.ev_q3.entry == watch_entry) begin
        assert (u_dut.ev_q3.clear == expect_clear_q3);
      end

      // Stage and queue invariants that carry the properties between reads
      assert (32'(u_dut.u_mem.flight_count_q) == 32'(queue_count));
      for (int i = 0; i < 8; i++) begin
        if (i < 4 && 4'(i) < queue_count) begin
          assert (u_dut.u_mem.flight_q[i].valid);
          assert (u_dut.u_mem.flight_q[i].addr == queue[i].entry);
          assert (u_dut.u_mem.flight_q[i].scrub == queue[i].scrub);
        end else begin
          assert (!u_dut.u_mem.flight_q[i].valid);
        end
      end
      for (int k = 0; k < 4; k++) begin
        assert ((stage[k].valid && stage[k].entry == watch_entry) == watch_q[k]);
        if (watch_q[k]) begin
          assert (stage[k].scrub == !real_read_q[k]);
          assert (stage[k].clear == clear_hist_q[k]);
        end
      end
      // A scrub of the record is cancelled by every real read of it since
      for (int k = 0; k < 4; k++) begin
        if (watch_q[k] && !real_read_q[k]) begin
          assert (u_dut.u_mem.flight_q[older[k]].cancel == (|(real_read_q & 4'((1 << k) - 1))));
        end
      end

      // A scrub of the record is read only with no update of it in flight
      if (read_watch && !read_real) begin
        assert (real_read_q == '0 && scrub_clear_q == '0);
      end

      // The scrub's writeback is dropped when a real read of the record came
      // in its stages, so the real update from the initial state stands
      if (u_dut.wb_valid_q6 && u_dut.wb_entry_q6 == watch_entry) begin
        if (u_dut.wb_scrub_q6) begin
          assert (u_dut.wb_drop == (|real_read_q[2:0]));
        end else begin
          assert (!u_dut.wb_drop);
        end
      end
    end
  end

endmodule
