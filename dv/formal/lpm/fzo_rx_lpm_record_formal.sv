// =============================================================================
// fzo_rx_lpm_record_formal.sv : proof harness for one tributary record update
// =============================================================================

module fzo_rx_lpm_record_formal
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
  import fzo_trace_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 16,
    localparam int unsigned WORD_NUM  = STS_NUM / 4,
    localparam int unsigned WORD_IW   = $clog2(WORD_NUM),
    localparam int unsigned ENTRY_NUM = TRIB_PER_STS * WORD_NUM,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,
    input logic sdh,

    input logic                     valid_q3,
    input lpm_ev_t                  ev_q3,
    input logic                     clear_q3,
    input logic      [ ENTRY_W-1:0] entry_q3,
    input logic      [TRIB_K_W-1:0] k_q3,
    input logic      [ WORD_IW-1:0] word_q3,
    input logic                     slot_fail_q3,
    input lpm_info_t                info_q3,
    input lpm_rec_t                 rec_q3,
    input lpm_cfg_t                 cfg_q3,

    input fzo_byte_t trace_exp,
    input fzo_byte_t trace_acc,
    input fzo_byte_t trace_cand
);

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The proof starts in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Events as the lane forms them: a scrub alone, a V5 never with J2 or K4
  always_comb begin
    if (valid_q3) begin
      if (ev_q3.scrub) begin
        assume (!ev_q3.v5 && !ev_q3.j2 && !ev_q3.k4 && !ev_q3.rep);
      end else begin
        assume (ev_q3.v5 || ev_q3.j2 || ev_q3.k4 || ev_q3.rep);
      end
      assume (!(ev_q3.v5 && (ev_q3.j2 || ev_q3.k4)));
      assume (!(ev_q3.j2 && ev_q3.k4));
    end
  end

  // ===========================================================================
  // Record stages, and a copy that reads the initial record
  // ===========================================================================

  logic                     wb_valid;
  logic                     wb_scrub;
  logic                     wb_clear;
  logic       [ENTRY_W-1:0] wb_entry;
  lpm_rec_t                 wb_rec;
  fzo_event_t               event_out;
  lpm_rec_t                 initial_wb_rec;
  fzo_event_t               initial_event;

  logic                     valid_q4;
  logic                     scrub_q4;
  logic                     clear_q4;
  logic       [ENTRY_W-1:0] entry_q4;
  logic                     valid_q5;
  logic                     scrub_q5;
  logic                     clear_q5;
  logic       [ENTRY_W-1:0] entry_q5;

  fzo_rx_lpm_record #(
      .STS_NUM(STS_NUM),
      .LANE   (1)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sdh_i                     (sdh),
      .lane_record_valid_q3_i    (valid_q3),
      .lane_record_ev_q3_i       (ev_q3),
      .lane_record_clear_q3_i    (clear_q3),
      .lane_record_entry_q3_i    (entry_q3),
      .lane_record_k_q3_i        (k_q3),
      .lane_record_word_q3_i     (word_q3),
      .lane_record_slot_fail_q3_i(slot_fail_q3),
      .lane_record_info_q3_i     (info_q3),
      .lane_record_rec_q3_i      (rec_q3),
      .lane_record_cfg_q3_i      (cfg_q3),
      .record_trace_valid_o      (),
      .record_trace_entry_o      (),
      .record_trace_pos_o        (),
      .trace_record_exp_i        (trace_exp),
      .trace_record_acc_i        (trace_acc),
      .trace_record_cand_i       (trace_cand),
      .record_trace_store_o      (),
      .record_trace_byte_o       (),
      .record_trace_swap_o       (),
      .record_lane_valid_q4_o    (valid_q4),
      .record_lane_scrub_q4_o    (scrub_q4),
      .record_lane_clear_q4_o    (clear_q4),
      .record_lane_entry_q4_o    (entry_q4),
      .record_lane_valid_q5_o    (valid_q5),
      .record_lane_scrub_q5_o    (scrub_q5),
      .record_lane_clear_q5_o    (clear_q5),
      .record_lane_entry_q5_o    (entry_q5),
      .record_lane_wb_valid_q6_o (wb_valid),
      .record_lane_wb_scrub_q6_o (wb_scrub),
      .record_lane_wb_clear_q6_o (wb_clear),
      .record_lane_wb_entry_q6_o (wb_entry),
      .record_lane_wb_rec_q6_o   (wb_rec),
      .record_dcpm_event_o       (event_out),
      .record_irq_change_o       ()
  );

  fzo_rx_lpm_record #(
      .STS_NUM(STS_NUM),
      .LANE   (1)
  ) u_initial (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sdh_i                     (sdh),
      .lane_record_valid_q3_i    (valid_q3),
      .lane_record_ev_q3_i       (ev_q3),
      .lane_record_clear_q3_i    (clear_q3),
      .lane_record_entry_q3_i    (entry_q3),
      .lane_record_k_q3_i        (k_q3),
      .lane_record_word_q3_i     (word_q3),
      .lane_record_slot_fail_q3_i(slot_fail_q3),
      .lane_record_info_q3_i     (info_q3),
      .lane_record_rec_q3_i      ('0),
      .lane_record_cfg_q3_i      (cfg_q3),
      .record_trace_valid_o      (),
      .record_trace_entry_o      (),
      .record_trace_pos_o        (),
      .trace_record_exp_i        (trace_exp),
      .trace_record_acc_i        (trace_acc),
      .trace_record_cand_i       (trace_cand),
      .record_trace_store_o      (),
      .record_trace_byte_o       (),
      .record_trace_swap_o       (),
      .record_lane_valid_q4_o    (),
      .record_lane_scrub_q4_o    (),
      .record_lane_clear_q4_o    (),
      .record_lane_entry_q4_o    (),
      .record_lane_valid_q5_o    (),
      .record_lane_scrub_q5_o    (),
      .record_lane_clear_q5_o    (),
      .record_lane_entry_q5_o    (),
      .record_lane_wb_valid_q6_o (),
      .record_lane_wb_scrub_q6_o (),
      .record_lane_wb_clear_q6_o (),
      .record_lane_wb_entry_q6_o (),
      .record_lane_wb_rec_q6_o   (initial_wb_rec),
      .record_dcpm_event_o       (initial_event),
      .record_irq_change_o       ()
  );

  // ===========================================================================
  // History of each read
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    lpm_ev_t            ev;
    logic               clear;
    logic [ENTRY_W-1:0] entry;
    lpm_info_t          info;
    lpm_rec_t           rec;
    lpm_cfg_t           cfg;
    logic               sdh;
  } hist_t;

  hist_t hist_q4;
  hist_t hist_q5;
  hist_t hist_q6;

  // The mode is the one of the update cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q4 <= '0;
      hist_q5 <= '0;
      hist_q6 <= '0;
    end else begin
      hist_q4 <= '{
          valid: valid_q3,
          ev: ev_q3,
          clear: clear_q3,
          entry: entry_q3,
          info: info_q3,
          rec: rec_q3,
          cfg: cfg_q3,
          sdh: 1'b0
      };
      hist_q5 <= hist_q4;
      hist_q5.sdh <= sdh;
      hist_q6 <= hist_q5;
    end
  end

  // ===========================================================================
  // Expected filter steps
  // ===========================================================================

  // Persistence count of one filter after a received value
  function automatic logic [3:0] next_count(logic same, logic [3:0] count, logic [3:0] persist);
    if (!same || count == '0) return 4'd1;
    if (count >= persist) return persist;
    return count + 4'd1;
  endfunction

  // Defects of an accepted RDI code, G.783 and GR-253 ERDI-V
  function automatic logic [3:0] rdi_expect(logic [2:0] code, logic erdi);
    if (!erdi) return {code[2], 3'b000};
    case (code)
      3'b100, 3'b101, 3'b111: return 4'b1100;
      3'b110:                 return 4'b1010;
      3'b010:                 return 4'b0001;
      default:                return 4'b0000;
    endcase
  endfunction

  function automatic logic [2:0] pend_sum(logic [2:0] count, logic [1:0] add);
    logic [3:0] sum;
    sum = 4'(count) + 4'(add);
    return (sum > 4'd7) ? 3'd7 : sum[2:0];
  endfunction

  lpm_rec_t       base;
  logic           v5_applied;
  logic           k4_applied;
  logic           erdi;
  logic     [3:0] persist;
  logic     [2:0] label;
  logic     [2:0] rdi_code;
  logic           rdi_take;
  logic           rfi_take;
  logic     [1:0] bip_count;
  logic     [2:0] rei_expect;
  logic     [2:0] bip_expect;

  always_comb begin
    base       = hist_q6.clear ? '0 : hist_q6.rec;
    v5_applied = hist_q6.ev.v5 && !hist_q6.info.srv_fail;
    k4_applied = hist_q6.ev.k4 && !hist_q6.info.srv_fail;
    erdi       = !hist_q6.sdh && hist_q6.cfg.erdi_en;
    persist    = hist_q6.sdh ? 4'd5 : 4'd10;
    label      = hist_q6.info.data[3:1];
    rdi_code   = hist_q6.ev.k4 ? hist_q6.info.data[3:1] : {hist_q6.info.data[0], 2'b00};
    rdi_take   = (v5_applied && !erdi) || (k4_applied && erdi);
    rfi_take   = v5_applied && hist_q6.info.size == SIZE_VT15;

    // BIP-2 violations of one VC, zero for a VC that was not whole
    if (!hist_q6.info.whole) begin
      bip_count = '0;
    end else begin
      bip_count = {1'b0, hist_q6.info.bip_diff[1]} + {1'b0, hist_q6.info.bip_diff[0]};
    end
    rei_expect = v5_applied ? pend_sum(base.rei_pend, {1'b0, hist_q6.info.data[5]}) : base.rei_pend;
    bip_expect = v5_applied ? pend_sum(base.bip_pend, bip_count) : base.bip_pend;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // Every read leaves the stages in order, 3 cycles later
      assert (valid_q4 == hist_q4.valid);
      assert (valid_q5 == hist_q5.valid);
      assert (wb_valid == hist_q6.valid);
      if (hist_q4.valid) begin
        assert (scrub_q4 == hist_q4.ev.scrub && clear_q4 == hist_q4.clear);
        assert (entry_q4 == hist_q4.entry);
      end
      if (hist_q5.valid) begin
        assert (scrub_q5 == hist_q5.ev.scrub && clear_q5 == hist_q5.clear);
        assert (entry_q5 == hist_q5.entry);
      end

      if (hist_q6.valid) begin
        assert (wb_scrub == hist_q6.ev.scrub && wb_clear == hist_q6.clear);
        assert (wb_entry == hist_q6.entry);

        // A scrub writes back the record it read, or the initial record
        // when it takes a clear, and reports only a live record
        if (hist_q6.ev.scrub) begin
          assert (wb_rec == base);
          assert (event_out.valid == base.live);
          if (event_out.valid) begin
            assert (event_out.scrub && !event_out.bip_valid && !event_out.rei_valid);
          end
        end

        // A cleared record is updated from the initial state, whatever it held
        if (hist_q6.clear) begin
          assert (wb_rec == initial_wb_rec);
          assert (event_out == initial_event);
        end

        // Every real byte makes the record live
        if (!hist_q6.ev.scrub) begin
          assert (wb_rec.live);
          assert (wb_rec.lo_type == hist_q6.info.lo_type);
        end

        // Label filter, only an applied V5 moves it
        if (v5_applied) begin
          assert (wb_rec.label_cand == label);
          assert (4'(wb_rec.label_cnt) == next_count(
              base.label_cand == label, 4'(base.label_cnt), 4'd5
          ));
          assert (wb_rec.label_acc == ((wb_rec.label_cnt == 3'd5) ? label : base.label_acc));
          assert (wb_rec.label_ok == (base.label_ok || wb_rec.label_cnt == 3'd5));
        end else begin
          assert (wb_rec.label_cand == base.label_cand && wb_rec.label_cnt == base.label_cnt);
          assert (wb_rec.label_acc == base.label_acc && wb_rec.label_ok == base.label_ok);
        end

        // RDI filter, V5 bit 8 or with ERDI the Z7 code
        if (rdi_take) begin
          assert (wb_rec.rdi_cand == rdi_code);
          assert (wb_rec.rdi_cnt == next_count(base.rdi_cand == rdi_code, base.rdi_cnt, persist));
          assert (wb_rec.rdi_acc == ((wb_rec.rdi_cnt == persist) ? rdi_code : base.rdi_acc));
        end else begin
          assert (wb_rec.rdi_cand == base.rdi_cand && wb_rec.rdi_cnt == base.rdi_cnt);
          assert (wb_rec.rdi_acc == base.rdi_acc);
        end

        // RFI filter, V5 bit 4 of a VT1.5 only
        if (rfi_take) begin
          assert (wb_rec.rfi_cand == hist_q6.info.data[4]);
          assert (wb_rec.rfi_cnt == next_count(
              base.rfi_cand == hist_q6.info.data[4], base.rfi_cnt, persist
          ));
          assert (wb_rec.rfi_acc == ((wb_rec.rfi_cnt == persist) ? hist_q6.info.data[4]
                                                                 : base.rfi_acc));
          assert (wb_rec.def.rfi == wb_rec.rfi_acc);
        end else begin
          assert (wb_rec.rfi_cand == base.rfi_cand && wb_rec.rfi_cnt == base.rfi_cnt);
          assert (wb_rec.rfi_acc == base.rfi_acc && wb_rec.def.rfi == base.def.rfi);
        end

        // RDI defects follow the accepted code at every applied V5 or K4
        if (v5_applied || k4_applied) begin
          assert ({wb_rec.def.rdi, wb_rec.def.rdis, wb_rec.def.rdic, wb_rec.def.rdip} ==
                  rdi_expect(wb_rec.rdi_acc, erdi));
        end else begin
          assert ({wb_rec.def.rdi, wb_rec.def.rdis, wb_rec.def.rdic, wb_rec.def.rdip}
                  == {base.def.rdi, base.def.rdis, base.def.rdic, base.def.rdip});
          assert (wb_rec.def.uneq == base.def.uneq && wb_rec.def.plm == base.def.plm);
          assert (wb_rec.def.vcais == base.def.vcais);
        end

        // Pending counts, carried by the report and cleared there
        if (hist_q6.ev.rep) begin
          assert (event_out.valid && !event_out.scrub);
          assert (event_out.rei_valid == (base.pend || v5_applied));
          assert (event_out.bip_valid == (base.pend || v5_applied));
          if (base.pend || v5_applied) begin
            assert (event_out.rei == CNT_W'(rei_expect));
            assert (event_out.bip_err == CNT_W'(bip_expect));
          end
          assert (!wb_rec.pend && wb_rec.bip_pend == '0 && wb_rec.rei_pend == '0);
        end else if (!hist_q6.ev.scrub) begin
          assert (!event_out.valid);
          assert (wb_rec.pend == (base.pend || v5_applied));
          assert (wb_rec.rei_pend == rei_expect && wb_rec.bip_pend == bip_expect);
        end
      end else begin
        assert (!event_out.valid);
      end
    end
  end

endmodule
