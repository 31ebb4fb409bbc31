// =============================================================================
// fzo_dcpm_trib_formal.sv : proof harness for one tributary table entry
// =============================================================================

module fzo_dcpm_trib_formal
  import fzo_pkg::*;
  import fzo_dcpm_pkg::*;
#(
    parameter  int unsigned STS_NUM    = 8,
    parameter  int unsigned LANE       = 1,
    localparam int unsigned SLOT_NUM   = STS_NUM / LANE_NUM,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOT_NUM),
    localparam int unsigned MEMBER_W   = 5,
    localparam int unsigned ENTRY_NUM  = SLOT_NUM * TRIB_PER_STS,
    localparam int unsigned ENTRY_W    = $clog2(ENTRY_NUM),
    localparam int unsigned KEEP_W     = DEF_LP_INIT + 1,
    localparam int unsigned STAT_W     = 18,
    localparam int unsigned PM_W       = 16
) (
    input logic clk,
    input logic rst_n,
    input logic sdh,
    input logic line_live,

    input logic                          sec_tag,
    input logic      [SIZE_NUM-1:0][1:0] block_tag,
    input ber_rule_t [SIZE_NUM-1:0][1:0] ber_rule,
    input logic      [    PM_W-1:0]      degthr,
    input logic      [   RUN_W-1:0]      degm,
    input logic      [  STAT_W-1:0]      mask,

    input logic                             rec_valid,
    input logic           [ SLOT_IDX_W-1:0] rec_slot,
    input logic           [   MEMBER_W-1:0] rec_member,
    input fzo_trib_t                        rec_trib,
    input logic           [     KEEP_W-1:0] rec_defect,
    input fzo_prov_t                        rec_prov,
    input logic           [       PM_W-1:0] rec_ne,
    input logic           [BER_COUNT_W-1:0] rec_bip,
    input logic                             rec_ais,
    input logic           [            1:0] rec_class,
    input logic                             rec_rei,
    input fzo_trib_type_e                   rec_type,

    input logic [SLOT_NUM-1:0]                 slot_clear,
    input logic [SLOT_NUM-1:0][VT_GRP_NUM-1:0] group_clear,

    input logic                    host_req,
    input logic                    host_write,
    input logic                    host_change,
    input logic      [ENTRY_W-1:0] host_entry,
    input fzo_trib_t               host_trib,
    input logic      [ STAT_W-1:0] host_clear_mask,

    input logic sweep_slot,
    input logic grant,

    input logic               ais_valid,
    input logic [ENTRY_W-1:0] ais_entry,
    input logic               req_valid,
    input logic               req_take,
    input logic [ENTRY_W-1:0] req_entry
);

  // The watched entry is the one the RAM models keep
  localparam int unsigned WATCH_ENTRY = `FZO_TRACK_ENTRY;
  localparam int unsigned WATCH_SLOT = WATCH_ENTRY / TRIB_PER_STS;
  localparam int unsigned WATCH_MEMBER = WATCH_ENTRY % TRIB_PER_STS;


  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  logic [ENTRY_W-1:0] watch_entry;

  assign watch_entry = ENTRY_W'(WATCH_ENTRY);

  // Records and host accesses name existing entries
  always_comb begin
    if (rec_valid) assume (rec_member < MEMBER_W'(TRIB_PER_STS));
    if (host_req) assume (host_entry < ENTRY_W'(ENTRY_NUM));
  end

  // ===========================================================================
  // Lane
  // ===========================================================================

  logic lane_init;

  fzo_dcpm_trib_lane #(
      .STS_NUM(STS_NUM),
      .LANE   (LANE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sdh_i            (sdh),
      .line_live_i      (line_live),
      .sec_tag_i        (sec_tag),
      .block_tag_i      (block_tag),
      .ber_rule_i       (ber_rule),
      .degthr_i         (degthr),
      .degm_i           (degm),
      .mask_i           (mask),
      .rec_valid_i      (rec_valid),
      .rec_slot_i       (rec_slot),
      .rec_member_i     (rec_member),
      .rec_trib_i       (rec_trib),
      .rec_defect_i     (rec_defect),
      .rec_prov_i       (rec_prov),
      .rec_ne_i         (rec_ne),
      .rec_bip_i        (rec_bip),
      .rec_ais_i        (rec_ais),
      .rec_class_i      (rec_class),
      .rec_rei_i        (rec_rei),
      .rec_type_i       (rec_type),
      .slot_clear_i     (slot_clear),
      .group_clear_i    (group_clear),
      .host_req_i       (host_req),
      .host_write_i     (host_write),
      .host_change_i    (host_change),
      .host_entry_i     (host_entry),
      .host_trib_i      (host_trib),
      .host_clear_mask_i(host_clear_mask),
      .host_issue_o     (),
      .host_done_o      (),
      .host_rdata_o     (),
      .sweep_slot_i     (sweep_slot),
      .grant_i          (grant),
      .event_o          (),
      .ais_valid_i      (ais_valid),
      .ais_entry_i      (ais_entry),
      .ais_o            (),
      .req_valid_i      (req_valid),
      .req_take_i       (req_take),
      .req_entry_i      (req_entry),
      .rsp_o            (),
      .leaf_o           (),
      .init_busy_o      (lane_init)
  );

  // ===========================================================================
  // Visits of the watched entry
  // ===========================================================================

  // Issue order of section 3.4: record, then host access, then sweep. The
  // sweep walks the entries in turn.
  logic [ENTRY_W-1:0] sweep_entry_q;
  logic               take_rec;
  logic               take_host;
  logic               take_sweep;
  logic               visit;
  logic               clear_now;
  logic               owed_q;

  assign take_rec = rec_valid && !lane_init;
  assign take_host = host_req && !rec_valid && !lane_init;
  assign take_sweep = sweep_slot && !rec_valid && !host_req && !lane_init;
  assign visit      = (take_rec && ENTRY_W'(rec_slot) * ENTRY_W'(TRIB_PER_STS)
                                   + ENTRY_W'(rec_member) == watch_entry)
                   || (take_host && host_entry == watch_entry)
                   || (take_sweep && sweep_entry_q == watch_entry);
  assign clear_now = slot_clear[WATCH_SLOT] || group_clear[WATCH_SLOT][WATCH_MEMBER/4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_entry_q <= '0;
    end else if (take_sweep) begin
      sweep_entry_q <= (sweep_entry_q == ENTRY_W'(ENTRY_NUM - 1)) ? '0 : sweep_entry_q + ENTRY_W'(1);
    end
  end

  // A clear is applied by the first visit started in its cycle or later, and
  // a record in the cycle of the clear is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else begin
      owed_q <= !visit && (owed_q || clear_now);
    end
  end

  // ===========================================================================
  // Expected word of the entry
  // ===========================================================================

  typedef struct packed {
    logic [KEEP_W-1:0] defect;
    fzo_prov_t         prov;
    logic              present;
    logic              seen;
    logic [PM_W-1:0]   ne_sec;
    logic              sec_tag;
    logic              act_ais;
    logic [1:0]        act_class;
    fzo_trib_type_e    lo_type;
  } expect_t;

  typedef struct packed {
    logic              valid;
    logic              clear;
    logic              record;
    logic              sec_tag;
    logic [KEEP_W-1:0] defect;
    fzo_prov_t         prov;
    logic [PM_W-1:0]   ne;
    logic              ais;
    logic [1:0]        class_code;
    fzo_trib_type_e    lo_type;
  } visit_t;

  visit_t  visit_q1;
  expect_t expect_q;
  expect_t expect_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q1 <= '0;
    end else begin
      visit_q1 <= '{
          valid: visit,
          clear: owed_q || clear_now,
          record: visit && take_rec && !clear_now,
          sec_tag: sec_tag,
          defect: rec_defect,
          prov: rec_prov,
          ne: rec_ne,
          ais: rec_ais,
          class_code: rec_class,
          lo_type: rec_type
      };
    end
  end

  function automatic logic [PM_W-1:0] add_sat(logic [PM_W-1:0] base, logic [PM_W-1:0] amount);
    logic [PM_W:0] sum;
    sum = {1'b0, base} + {1'b0, amount};
    return sum[PM_W] ? '1 : sum[PM_W-1:0];
  endfunction

  // Clear, second close with age expiry, then the record
  always_comb begin
    expect_next = expect_q;
    if (visit_q1.clear) begin
      expect_next.defect    = '0;
      expect_next.prov      = '0;
      expect_next.present   = 1'b0;
      expect_next.seen      = 1'b0;
      expect_next.act_ais   = 1'b0;
      expect_next.act_class = '0;
      expect_next.lo_type   = TRIB_VT15;
    end
    if (expect_next.sec_tag != visit_q1.sec_tag) begin
      if (expect_next.present && !expect_next.seen && line_live) begin
        expect_next.present = 1'b0;
        expect_next.defect  = '0;
      end
      expect_next.seen    = 1'b0;
      expect_next.ne_sec  = '0;
      expect_next.sec_tag = visit_q1.sec_tag;
    end
    if (visit_q1.record) begin
      expect_next.defect    = visit_q1.defect;
      expect_next.prov      = visit_q1.prov;
      expect_next.present   = 1'b1;
      expect_next.seen      = 1'b1;
      expect_next.ne_sec    = add_sat(expect_next.ne_sec, visit_q1.ne);
      expect_next.act_ais   = visit_q1.ais;
      expect_next.act_class = visit_q1.class_code;
      expect_next.lo_type   = visit_q1.lo_type;
    end
  end

  // The reset sweep leaves every word at zero
  logic visit_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
      visit_q2 <= 1'b0;
    end else begin
      visit_q2 <= visit_q1.valid;
      if (visit_q1.valid) begin
        expect_q <= expect_next;
      end
    end
  end

  // ===========================================================================
  // Stored word of the entry
  // ===========================================================================

  // Layout of the lane's table word, to read the RAM model's entry
  typedef struct packed {
    logic [KEEP_W-1:0]          defect;
    fzo_prov_t                  prov;
    logic                       present;
    logic                       seen;
    logic                       rdi_seen;
    logic                       sf;
    logic                       sd;
    logic                       exc;
    logic                       deg;
    logic [STAT_W-1:0]          change;
    logic                       sent_sf;
    logic                       sent_sd;
    logic                       rfi;
    logic [RUN_W-1:0]           rfi_run;
    logic                       sdh_deg;
    logic [RUN_W-1:0]           deg_run;
    logic [PM_W-1:0]            ne_sec;
    logic                       sec_tag;
    logic [1:0]                 block_tag;
    logic [1:0][LO_COUNT_W-1:0] ber_count;
    logic [1:0][LO_SUM_W-1:0]   ber_sum;
    logic [1:0]                 ber_state;
    logic                       act_ais;
    logic [1:0]                 act_class;
    logic                       rei_tag;
    fzo_trib_type_e             lo_type;
  } word_t;

  function automatic expect_t fields(word_t word);
    return
    '{
        defect: word.defect,
        prov: word.prov,
        present: word.present,
        seen: word.seen,
        ne_sec: word.ne_sec,
        sec_tag: word.sec_tag,
        act_ais: word.act_ais,
        act_class: word.act_class,
        lo_type: word.lo_type
    }
    ;
  endfunction

  word_t stored;
  word_t read_word;
  logic  last_watch;
  logic  q1_watch;

  assign stored     = word_t'(u_dut.u_ram.entry_data_q);
  assign read_word  = word_t'(u_dut.u_ram.rd_data_q);
  assign last_watch = u_dut.last_valid_q && u_dut.last_entry_q == watch_entry;
  assign q1_watch   = u_dut.op_valid_q1 && u_dut.op_entry_q1 == watch_entry;

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // Every visit of the entry is written back two cycles after its start
      assert (visit_q2 == (u_dut.op_valid_q2 && u_dut.op_entry_q2 == watch_entry));

      // with every earlier record and clear in it, whatever the spacing
      if (visit_q2) begin
        assert (u_dut.update.defect == expect_q.defect);
        assert (u_dut.update.prov == expect_q.prov);
        assert (u_dut.update.present == expect_q.present);
        assert (u_dut.update.seen == expect_q.seen);
        assert (u_dut.update.ne_sec == expect_q.ne_sec);
        assert (u_dut.update.sec_tag == expect_q.sec_tag);
        assert (u_dut.update.act_ais == expect_q.act_ais);
        assert (u_dut.update.act_class == expect_q.act_class);
        assert (u_dut.update.lo_type == expect_q.lo_type);
      end

      // Invariants that carry the word between visits: the RAM entry, the
      // last written word and the read of a visit in stage 1
      if (u_dut.init_busy_q) begin
        assert (32'(u_dut.init_addr_q) < ENTRY_NUM);
        assert (expect_q == '0 && !visit_q1.valid && !visit_q2);
      end
      if ((!u_dut.init_busy_q || u_dut.init_addr_q > watch_entry) && !visit_q2) begin
        assert (fields(stored) == expect_q);
      end
      if (last_watch && !visit_q2) begin
        assert (fields(u_dut.last_word_q) == expect_q);
      end
      assert (visit_q1.valid == q1_watch);
      if (q1_watch) begin
        assert (u_dut.u_ram.rd_hit_q);
        assert (visit_q1.record == (u_dut.op_rec_q1 && !u_dut.op_drop_q1));
        assert (visit_q1.sec_tag == u_dut.op_sec_q1);
        if (visit_q1.record) begin
          assert (visit_q1.defect == u_dut.rec_defect_q1 && visit_q1.prov == u_dut.rec_prov_q1);
          assert (visit_q1.ne == u_dut.rec_ne_q1 && visit_q1.ais == u_dut.rec_ais_q1);
          assert (visit_q1.class_code == u_dut.rec_class_q1);
          assert (visit_q1.lo_type == u_dut.rec_type_q1);
        end
        if (!visit_q2 && !last_watch) begin
          assert (fields(read_word) == expect_q);
        end
      end
      assert (sweep_entry_q == u_dut.sweep_entry_q);

      // A pending clear is held until the next visit applies it
      assert (u_dut.pending_q[watch_entry] == (owed_q || (visit_q1.valid && visit_q1.clear)));
    end
  end

endmodule
