// =============================================================================
// tb_es.sv : elastic store unit testbench
// =============================================================================

module tb_es #(
    parameter int unsigned STS_NUM = 192
);

  import fzo_pkg::*;

  localparam int unsigned WORDS = STS_NUM / LANE_NUM;
  localparam int unsigned CYCLES = 250 * STS_NUM;
  localparam int unsigned SPE_LEN = 783;
  localparam int unsigned I_BITS = 10'h2AA;
  localparam int unsigned D_BITS = 10'h155;

  typedef enum int {
    JUST_NONE,
    JUST_INC,
    JUST_DEC
  } just_e;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  fzo_cfg_glob_t               cfg_glob;
  fzo_tick_t                   tick;
  logic                        sys_fp;
  logic                        core_busy = 1'b0;
  logic                        sys_frame;
  fzo_rx_word_t                line_word;
  logic          [STS_MAX-1:0] ais;
  fzo_data_t                   drop_data;
  logic                        drop_valid;
  logic                        drop_fs;
  logic          [        3:0] drop_spe;
  logic          [        3:0] drop_j1;
  logic          [        3:0] drop_v1;
  logic                        add_req;
  logic                        add_fs_req;
  fzo_win_req_t                win_req;
  fzo_win_rsp_t                win_rsp;
  logic                        init_busy;
  logic                        irq;
  fzo_clr_t                    clr = '0;

  always #1 clk = ~clk;

  fzo_es #(
      .STS_NUM(STS_NUM)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_glob_i    (cfg_glob),
      .tick_i        (tick),
      .sys_fp_i      (sys_fp),
      .core_busy_i   (core_busy),
      .es_sys_frame_o(sys_frame),
      .hpi_all_clr_i (clr),
      .lpm_es_word_i (line_word),
      .dcpm_es_ais_i (ais),
      .drop_data_o   (drop_data),
      .drop_valid_o  (drop_valid),
      .drop_fs_o     (drop_fs),
      .drop_spe_o    (drop_spe),
      .drop_j1_o     (drop_j1),
      .drop_v1_o     (drop_v1),
      .add_req_o     (add_req),
      .add_fs_req_o  (add_fs_req),
      .win_req_i     (win_req),
      .win_rsp_o     (win_rsp),
      .init_busy_o   (init_busy),
      .irq_o         (irq)
  );

  // ===========================================================================
  // Test options
  // ===========================================================================

  string       test_name;
  bit          verbose = 0;
  int unsigned seed;
  int unsigned frames;
  longint      cycle = 0;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Structure and source model
  // ===========================================================================

  fzo_conc_e   conc_cfg        [STS_NUM];
  int unsigned j1_off          [STS_NUM];  // J1 where (seq + j1_off) mod 783 = 0
  just_e       just_dir        [STS_NUM];  // direction of a head's justifications
  int unsigned just_phase      [STS_NUM];
  int unsigned just_period = 4;
  bit          lo_marks = 0;
  int unsigned wseq            [STS_NUM];  // next sequence number written per slot
  int          mem_offset      [STS_NUM];  // member seq minus head seq in one column
  just_e       line_just       [STS_NUM];
  int unsigned line_frame      [STS_NUM];
  int unsigned det_inc         [STS_NUM];
  int unsigned det_dec         [STS_NUM];
  bit          force_dec       [STS_NUM];

  function automatic int unsigned head_of(int unsigned slot);
    case (conc_cfg[slot])
      CONC_1:   return slot;
      CONC_3C:  return slot % (STS_NUM / 3);
      CONC_12C: return slot % (STS_NUM / 12);
      CONC_48C: return slot % (STS_NUM / 48);
      default:  return 0;
    endcase
  endfunction

  function automatic fzo_byte_t payload_byte(int unsigned slot, int unsigned seq);
    logic [31:0] x;
    x = (seq * 32'h9E37_79B1) ^ (slot * 32'h85EB_CA6B);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    return x[31:24];
  endfunction

  function automatic bit is_j1(int unsigned slot, int unsigned seq);
    return (head_of(slot) == slot) && (((seq + j1_off[slot]) % SPE_LEN) == 0);
  endfunction

  function automatic bit is_v1(int unsigned slot, int unsigned seq);
    int unsigned pos;
    pos = (seq + j1_off[slot]) % SPE_LEN;
    return lo_marks && (pos >= 1) && (pos <= 28) && ((((seq + j1_off[slot]) / SPE_LEN) % 4) == 0);
  endfunction

  function automatic bit is_lo_start(int unsigned slot, int unsigned seq);
    int unsigned pos;
    pos = (seq + j1_off[slot]) % SPE_LEN;
    return lo_marks && (pos >= 100) && (pos < 128);
  endfunction

  // Structure presets
  task automatic set_structure(string kind);
    for (int s = 0; s < STS_NUM; s++) conc_cfg[s] = CONC_1;
    if (kind == "mixed") begin
      // STS-3 group g holds slots g, g+G, g+2G with G = STS_NUM/3
      if (STS_NUM == 192) begin
        // STS-48c on lane 1, STS-12c at head 2, STS-3c at heads 3, 7, 11
        for (int s = 0; s < STS_NUM; s++) begin
          if (s % 4 == 1) conc_cfg[s] = CONC_48C;
          else if (s % 16 == 2) conc_cfg[s] = CONC_12C;
          else if ((s % 64 == 3) || (s % 64 == 7) || (s % 64 == 11)) conc_cfg[s] = CONC_3C;
        end
      end else begin
        // STS-12c on lane 1, STS-3c at heads 2, 6
        for (int s = 0; s < STS_NUM; s++) begin
          if (s % 4 == 1) conc_cfg[s] = CONC_12C;
          else if ((s % 16 == 2) || (s % 16 == 6)) conc_cfg[s] = CONC_3C;
        end
      end
    end else if (kind == "full") begin
      for (int s = 0; s < STS_NUM; s++) conc_cfg[s] = (STS_NUM == 192) ? CONC_192C : CONC_48C;
    end
  endtask

  // ===========================================================================
  // Line source
  // ===========================================================================

  longint      line_credit = 0;
  int unsigned line_row;
  int unsigned line_col;
  int unsigned line_wi;
  bit          line_run = 0;
  longint      line_rate_num = 81_000_000;
  longint      line_rate_den = 100_000_000;

  function automatic fzo_rx_word_t build_word();
    fzo_rx_word_t word;
    word          = '0;
    word.valid    = 1'b1;
    word.fs       = (line_row == 0) && (line_col == 0) && (line_wi == 0);
    word.row      = fzo_row_t'(line_row);
    word.col      = fzo_col_t'(line_col);
    word.word_idx = fzo_word_idx_t'(line_wi);
    for (int l = 0; l < LANE_NUM; l++) begin
      int unsigned    slot;
      int unsigned    head;
      fzo_lane_mark_t mark;
      bit             data;
      fzo_byte_t      value;
      slot             = line_wi * 4 + l;
      head             = head_of(slot);
      mark             = '0;
      mark.conc        = conc_cfg[slot];
      mark.conc_member = (slot != head);
      mark.ptr_state   = (slot == head) ? PTR_NORM : PTR_CONC;
      mark.path        = fzo_path_t'(slot);
      value            = '0;
      data             = 1'b0;

      // Justification of this frame, decided at the head's H1
      if ((slot == head) && (line_row == 3) && (line_col == 0)) begin
        line_frame[head]++;
        line_just[head] = JUST_NONE;
        if (force_dec[head]) begin
          line_just[head] = JUST_DEC;
        end else if ((just_dir[head] != JUST_NONE)
            && (((line_frame[head] + just_phase[head]) % just_period) == 0)) begin
          line_just[head] = just_dir[head];
        end
      end

      if (line_col < 3) begin
        mark.loh      = (line_row >= 3);
        mark.soh      = (line_row < 3);
        mark.hptr     = (line_row == 3);
        mark.hptr_idx = 2'(line_col);
        if ((line_row == 3) && (line_col == 2) && (line_just[head] == JUST_DEC)) begin
          mark.spe     = 1'b1;
          mark.h3_data = 1'b1;
          data         = 1'b1;
          if (slot == head) det_dec[head]++;
        end
      end else if ((line_row == 3) && (line_col == 3) && (line_just[head] == JUST_INC)) begin
        mark.spe      = 1'b1;
        mark.pj_stuff = 1'b1;
        if (slot == head) det_inc[head]++;
      end else begin
        mark.spe = 1'b1;
        data     = 1'b1;
      end

      if (data) begin
        int unsigned seq;
        seq            = wseq[slot];
        value          = payload_byte(slot, seq);
        mark.hoj1      = is_j1(slot, seq);
        mark.vbyte     = is_v1(slot, seq);
        mark.vbyte_idx = 2'd0;
        mark.lo_start  = is_lo_start(slot, seq);
        if (slot != head) mem_offset[slot] = int'(seq) - int'(wseq[head] - 1);
        wseq[slot]++;
      end
      word.data[(3-l)*8+:8] = value;
      word.mark[l]          = mark;
    end
    return word;
  endfunction

  always @(posedge clk) begin
    fzo_rx_word_t word;
    word = '0;
    if (line_run) begin
      bit go;
      line_credit += line_rate_num;
      go = (line_credit >= line_rate_den) && (($urandom % 4 != 0) || (line_credit >= 4 * line_rate_den));
      if (go) begin
        line_credit -= line_rate_den;
        word = build_word();
        if (line_wi == WORDS - 1) begin
          line_wi = 0;
          if (line_col == COL_NUM - 1) begin
            line_col = 0;
            line_row = (line_row == ROW_NUM - 1) ? 0 : line_row + 1;
          end else begin
            line_col++;
          end
        end else begin
          line_wi++;
        end
      end
    end
    line_word <= word;
  end

  // ===========================================================================
  // System frame pulse
  // ===========================================================================

  longint sysfp_next = -1;
  longint sysfp_extra = -1;
  int     sysfp_shift = 0;
  int     sysfp_stop = 0;

  always @(posedge clk) begin
    bit pulse;
    pulse = 1'b0;
    if ((sysfp_next >= 0) && (cycle == sysfp_next)) begin
      pulse      = (sysfp_stop == 0);
      sysfp_next = sysfp_next + CYCLES;
    end
    if ((sysfp_extra >= 0) && (cycle == sysfp_extra)) begin
      pulse       = 1'b1;
      sysfp_extra = -1;
    end
    sys_fp <= pulse;
    if (pulse && verbose) $display("%0d: sys_fp", cycle + 1);
  end

  // ===========================================================================
  // Drop-side sink
  // ===========================================================================

  // Pointer view of every head, and payload check of every slot
  int unsigned sys_row;
  int unsigned sys_col;
  int unsigned sys_wi;
  bit          sys_seen_fs = 0;
  longint      sys_fs_cycle = -1;
  int unsigned sys_k;
  longint      drop_fs_count = 0;
  longint      drop_fs_last = -1;
  longint      drop_fs_gap_bad = 0;

  bit          ptr_valid              [STS_NUM];
  int unsigned ptr_cur                [STS_NUM];
  just_e       frame_just             [STS_NUM];
  bit          frame_ais              [STS_NUM];
  bit          frame_ndf              [STS_NUM];
  int unsigned h1_byte                [STS_NUM];
  longint      sink_frame             [STS_NUM];
  longint      last_adj               [STS_NUM];
  int          ndf_expect             [STS_NUM];
  int unsigned ndf_count              [STS_NUM];
  int unsigned ais_frames             [STS_NUM];
  int unsigned j1_miss                [STS_NUM];
  int unsigned gen_inc                [STS_NUM];
  int unsigned gen_dec                [STS_NUM];
  bit          synced                 [STS_NUM];
  bit          tolerate               [STS_NUM];
  bit          disrupt                [STS_NUM];
  int unsigned resyncs                [STS_NUM];
  int unsigned exp_seq                [STS_NUM];
  longint      bytes_checked = 0;
  longint      ptr_frames_checked = 0;

  function automatic void desync_group(int unsigned head);
    for (int s = 0; s < STS_NUM; s++) begin
      if (head_of(s) == head) synced[s] = 0;
    end
  endfunction

  function automatic void sink_payload(int unsigned slot, int unsigned head, int unsigned q,
                                       fzo_byte_t value, bit j1, bit v1);
    if (frame_ais[head]) begin
      if (!tolerate[slot] && (value != 8'hFF))
        fail($sformatf("slot %0d AIS payload %02x", slot, value));
      if (j1 || v1) fail($sformatf("slot %0d J1/V1 mark in AIS", slot));
      return;
    end

    // J1 position against the announced pointer
    if (j1) begin
      if (slot != head) fail($sformatf("J1 mark on member slot %0d", slot));
      if (ptr_valid[head] && (q != ptr_cur[head])) begin
        j1_miss[head]++;
        if (!tolerate[head])
          fail($sformatf("head %0d J1 at %0d, pointer %0d", head, q, ptr_cur[head]));
        ndf_expect[head] = q;
      end else if (!ptr_valid[head]) begin
        ndf_expect[head] = q;
      end
    end

    // Synchronize the group at the head's J1
    if (!synced[slot] && j1 && (slot == head) && !disrupt[head] && ptr_valid[head]
        && (q == ptr_cur[head])) begin
      int unsigned last;
      int unsigned first_j1;
      last     = wseq[head] - 1;
      first_j1 = last - ((last + j1_off[head]) % SPE_LEN);
      if (value != payload_byte(head, first_j1)) begin
        if (!tolerate[head]) fail($sformatf("head %0d J1 byte mismatch at sync", head));
      end else begin
        resyncs[head]++;
        for (int s = 0; s < STS_NUM; s++) begin
          if (head_of(s) == head) begin
            synced[s]   = 1;
            tolerate[s] = 0;
            exp_seq[s]  = (s == head) ? first_j1 : first_j1 + mem_offset[s];
          end
        end
      end
    end

    if (!synced[slot]) return;
    if ((value != payload_byte(
            slot, exp_seq[slot]
        )) || (j1 != is_j1(
            slot, exp_seq[slot]
        )) || (v1 != is_v1(
            slot, exp_seq[slot]
        ))) begin
      if (tolerate[slot]) begin
        desync_group(head);
        return;
      end
      fail($sformatf(
           "slot %0d seq %0d: got %02x j1 %0d v1 %0d, expected %02x j1 %0d v1 %0d",
           slot,
           exp_seq[slot],
           value,
           j1,
           v1,
           payload_byte(
               slot, exp_seq[slot]
           ),
           is_j1(
               slot, exp_seq[slot]
           ),
           is_v1(
               slot, exp_seq[slot]
           )
           ));
    end
    exp_seq[slot]++;
    bytes_checked++;
  endfunction

  function automatic void sink_pointer(int unsigned head, int unsigned h1, int unsigned h2);
    int unsigned value;
    value            = ((h1 & 3) << 8) | h2;
    frame_just[head] = JUST_NONE;
    frame_ais[head]  = 0;
    frame_ndf[head]  = 0;
    sink_frame[head]++;
    ptr_frames_checked++;
    if ((h1 == 8'hFF) && (h2 == 8'hFF)) begin
      frame_ais[head] = 1;
      ais_frames[head]++;
      ptr_valid[head] = 0;
      desync_group(head);
      return;
    end
    if (((h1 >> 2) & 3) != 2) fail($sformatf("head %0d SS bits in H1 %02x", head, h1));
    if ((h1 >> 4) == 4'b1001) begin
      if (value > 782) fail($sformatf("head %0d NDF pointer %0d out of range", head, value));
      if ((ndf_expect[head] >= 0) && (value != ndf_expect[head]))
        fail($sformatf("head %0d NDF to %0d, J1 was at %0d", head, value, ndf_expect[head]));
      if (verbose)
        $display(
            "%0d: head %0d NDF %0d (was %0d valid %0d) frame %0d",
            cycle,
            head,
            value,
            ptr_cur[head],
            ptr_valid[head],
            sink_frame[head]
        );
      frame_ndf[head]  = 1;
      ptr_cur[head]    = value;
      ptr_valid[head]  = 1;
      last_adj[head]   = sink_frame[head];
      ndf_expect[head] = -1;
      ndf_count[head]++;
      return;
    end
    if ((h1 >> 4) != 4'b0110) fail($sformatf("head %0d NDF bits in H1 %02x", head, h1));
    if (!ptr_valid[head]) return;
    if (ndf_expect[head] >= 0) begin
      if (!tolerate[head]) fail($sformatf("head %0d no NDF after J1 moved", head));
      ndf_expect[head] = -1;
    end
    if (value == ptr_cur[head]) return;
    if (value == (ptr_cur[head] ^ I_BITS)) begin
      frame_just[head] = JUST_INC;
      ptr_cur[head]    = (ptr_cur[head] == 782) ? 0 : ptr_cur[head] + 1;
      gen_inc[head]++;
    end else if (value == (ptr_cur[head] ^ D_BITS)) begin
      frame_just[head] = JUST_DEC;
      ptr_cur[head]    = (ptr_cur[head] == 0) ? 782 : ptr_cur[head] - 1;
      gen_dec[head]++;
    end else begin
      fail($sformatf("head %0d illegal pointer %03x after %0d", head, value, ptr_cur[head]));
    end
    if (sink_frame[head] - last_adj[head] < 4)
      fail($sformatf(
           "head %0d adjusted %0d frames after the last", head, sink_frame[head] - last_adj[head]));
    last_adj[head] = sink_frame[head];
  endfunction

  always @(posedge clk) begin
    // Word pattern of the system frame
    if (!rst_n) begin
      sys_seen_fs = 0;
    end else if (drop_valid && drop_fs) begin
      if ((drop_fs_last >= 0) && (cycle - drop_fs_last != CYCLES)) drop_fs_gap_bad++;
      drop_fs_last = cycle;
      if (verbose) $display("%0d: drop_fs", cycle);
      drop_fs_count++;
      sys_fs_cycle = cycle;
      sys_seen_fs  = 1;
      sys_row      = 0;
      sys_col      = 0;
      sys_wi       = 0;
    end
    if (sys_seen_fs && rst_n) begin
      int unsigned k;
      k = int'(cycle - sys_fs_cycle);
      if (k < CYCLES) begin
        if (drop_valid != (((81 * k) % 100) < 81))
          fail($sformatf("drop_valid %0d off the word pattern at k=%0d", drop_valid, k));
      end
    end
    if (drop_valid && sys_seen_fs && rst_n) begin
      for (int l = 0; l < LANE_NUM; l++) begin
        int unsigned slot;
        int unsigned head;
        fzo_byte_t   value;
        bit          spe;
        bit          j1;
        bit          v1;
        slot  = sys_wi * 4 + l;
        head  = head_of(slot);
        value = drop_data[(3-l)*8+:8];
        spe   = drop_spe[3-l];
        j1    = drop_j1[3-l];
        v1    = drop_v1[3-l];
        if (sys_col < 3) begin
          if ((sys_row == 3) && (sys_col == 0)) begin
            h1_byte[slot] = value;
            if ((slot != head) && !tolerate[slot] && (value != 8'h9B) && (value != 8'hFF))
              fail($sformatf("member slot %0d H1 %02x", slot, value));
          end else if ((sys_row == 3) && (sys_col == 1)) begin
            if (slot == head) sink_pointer(head, h1_byte[slot], value);
            else if (!tolerate[slot] && (value != 8'hFF))
              fail($sformatf("member slot %0d H2 %02x", slot, value));
          end else if ((sys_row == 3) && (sys_col == 2) && (frame_just[head] == JUST_DEC)) begin
            if (!spe) fail($sformatf("slot %0d H3 without SPE in a decrement", slot));
            sink_payload(slot, head, 782, value, j1, v1);
          end else begin
            if (spe || j1 || v1) fail($sformatf("slot %0d TOH byte marked SPE", slot));
            if (!((sys_row == 3) && frame_ais[head]) && (value != 0))
              fail($sformatf("slot %0d TOH byte %02x", slot, value));
          end
        end else if ((sys_row == 3) && (sys_col == 3) && (frame_just[head] == JUST_INC)) begin
          if (spe || j1 || v1) fail($sformatf("slot %0d stuff byte marked SPE", slot));
        end else begin
          if (!spe) fail($sformatf("slot %0d payload byte without SPE", slot));
          sink_payload(slot, head, ((sys_row + 6) % 9) * 87 + sys_col - 3, value, j1, v1);
        end
      end
      if (sys_wi == WORDS - 1) begin
        sys_wi = 0;
        if (sys_col == COL_NUM - 1) begin
          sys_col = 0;
          sys_row = (sys_row == ROW_NUM - 1) ? 0 : sys_row + 1;
        end else begin
          sys_col++;
        end
      end else begin
        sys_wi++;
      end
    end
  end

  // ===========================================================================
  // Host window
  // ===========================================================================

  task automatic win_access(input bit write, input int unsigned addr, input int unsigned wdata,
                            output int unsigned rdata, output bit err);
    int wait_cycles;
    @(posedge clk);
    win_req <= '{req: 1'b1, write: write, addr: WIN_AW'(addr), wdata: wdata, wstrb: 4'hF};
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 8) fail("window access not answered");
    end while (!win_rsp.ack);
    if (wait_cycles != 3) fail($sformatf("window ack after %0d cycles", wait_cycles));
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    win_req <= '0;
  endtask

  task automatic reg_read(input int unsigned addr, output int unsigned rdata);
    bit err;
    win_access(0, addr, 0, rdata, err);
    if (err) fail($sformatf("read of 0x%05x answered with err", addr));
  endtask

  task automatic reg_write(input int unsigned addr, input int unsigned wdata);
    bit          err;
    int unsigned rdata;
    win_access(1, addr, wdata, rdata, err);
    if (err) fail($sformatf("write of 0x%05x answered with err", addr));
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic wait_sys_frames(int unsigned count);
    repeat (count) @(posedge clk iff (drop_valid && drop_fs));
  endtask

  task automatic start_line();
    // The sink follows the drop bus from its first frame start on
    @(posedge clk iff (drop_valid && drop_fs));
    line_row = $urandom % 9;
    line_col = $urandom % COL_NUM;
    line_wi  = $urandom % WORDS;
    line_run = 1;
  endtask

  task automatic init_slots();
    for (int s = 0; s < STS_NUM; s++) begin
      j1_off[s]     = $urandom % SPE_LEN;
      just_dir[s]   = JUST_NONE;
      just_phase[s] = $urandom % 4;
      wseq[s]       = 0;
      mem_offset[s] = 0;
      line_just[s]  = JUST_NONE;
      line_frame[s] = 0;
      det_inc[s]    = 0;
      det_dec[s]    = 0;
      force_dec[s]  = 0;
      ptr_valid[s]  = 0;
      ptr_cur[s]    = 0;
      frame_just[s] = JUST_NONE;
      frame_ais[s]  = 0;
      frame_ndf[s]  = 0;
      sink_frame[s] = 0;
      last_adj[s]   = -10;
      ndf_expect[s] = -1;
      ndf_count[s]  = 0;
      ais_frames[s] = 0;
      j1_miss[s]    = 0;
      gen_inc[s]    = 0;
      gen_dec[s]    = 0;
      synced[s]     = 0;
      tolerate[s]   = 1;
      disrupt[s]    = 0;
      resyncs[s]    = 0;
      exp_seq[s]    = 0;
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!init_busy) fail("no initialization sweep after reset");
    @(posedge clk iff !init_busy);
  endtask

  // Startup: every head acquires its pointer, then the sink must be clean
  task automatic settle(int unsigned count);
    wait_sys_frames(count);
    for (int s = 0; s < STS_NUM; s++) begin
      if (!synced[s]) fail($sformatf("slot %0d not synchronized after start-up", s));
      tolerate[s] = 0;
    end
    drop_fs_gap_bad = 0;
  endtask

  function automatic int unsigned heads_count();
    int unsigned n;
    n = 0;
    for (int s = 0; s < STS_NUM; s++) if (head_of(s) == s) n++;
    return n;
  endfunction

  task automatic check_recentre_count(int unsigned expected, string what);
    int unsigned value;
    reg_read(16'h003, value);
    if (value != expected)
      fail($sformatf("%s: RECENTRE_COUNT %0d, expected %0d", what, value, expected));
  endtask

  task automatic report_line();
    longint adj;
    adj = 0;
    for (int s = 0; s < STS_NUM; s++) adj += gen_inc[s] + gen_dec[s];
    $display("FIGURE es_bytes_checked %0d", bytes_checked);
    $display("FIGURE es_pointer_frames_checked %0d", ptr_frames_checked);
    $display("FIGURE es_generated_justifications %0d", adj);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Full line, every head justifying once in four frames at the system rate
  task automatic test_full_line(string structure);
    int unsigned value;
    set_structure(structure);
    for (int s = 0; s < STS_NUM; s++) begin
      just_dir[s] = ($urandom % 2) ? JUST_INC : JUST_DEC;
    end
    start_line();
    settle(4);
    check_recentre_count(0, "start-up");
    wait_sys_frames(frames);
    for (int s = 0; s < STS_NUM; s++) begin
      if (head_of(s) != s) continue;
      if (ndf_count[s] != 1) fail($sformatf("head %0d sent %0d NDF frames", s, ndf_count[s]));
      if ((frames >= 20) && (gen_inc[s] + gen_dec[s] == 0))
        fail($sformatf("head %0d never justified", s));
      if ((just_dir[s] == JUST_INC) && (gen_dec[s] != 0))
        fail($sformatf("head %0d decremented", s));
      if ((just_dir[s] == JUST_DEC) && (gen_inc[s] != 0))
        fail($sformatf("head %0d incremented", s));
    end
    check_recentre_count(0, "full line");
    reg_read(16'h008, value);
    report_line();
  endtask

  // System frame pulse cases
  task automatic test_sysfp(string kind);
    int unsigned value;
    longint      fs_before;
    set_structure("mixed");
    start_line();
    settle(4);
    reg_read(16'h000, value);
    if ((value & 1) != 1) fail("timing not locked with regular pulses");
    fs_before = drop_fs_last;
    if (kind == "spurious") begin
      sysfp_extra = cycle + CYCLES / 3;
      wait_sys_frames(4);
      reg_read(16'h001, value);
      if (value != 1) fail($sformatf("misplaced count %0d after one spurious pulse", value));
      reg_read(16'h002, value);
      if (value != 0) fail("re-phase after one spurious pulse");
      if ((drop_fs_last - fs_before) % CYCLES != 0) fail("frame moved by a spurious pulse");
    end else if (kind == "rephase") begin
      sysfp_next = sysfp_next + CYCLES / 5;
      for (int s = 0; s < STS_NUM; s++) tolerate[s] = 1;
      wait_sys_frames(2);
      reg_read(16'h002, value);
      if (value != 0) fail("re-phase before three pulses");
      wait_sys_frames(3);
      reg_read(16'h001, value);
      if (value != 3) fail($sformatf("misplaced count %0d after three moved pulses", value));
      reg_read(16'h002, value);
      if (value != 1) fail($sformatf("re-phase count %0d", value));
      if ((drop_fs_last - fs_before) % CYCLES != CYCLES / 5)
        fail("frame not moved to the new phase");
      wait_sys_frames(3);
      reg_read(16'h000, value);
      if ((value & 1) != 1) fail("not locked after re-phase");
    end else begin
      sysfp_stop = 1;
      wait_sys_frames(2);
      reg_read(16'h000, value);
      if ((value & 1) != 0) fail("still locked without pulses");
      wait_sys_frames(3);
      if ((drop_fs_last - fs_before) % CYCLES != 0) fail("free-running frame period changed");
      reg_read(16'h001, value);
      if (value != 0) fail("missing pulse counted as misplaced");
    end
    if (drop_fs_gap_bad > ((kind == "rephase") ? 1 : 0)) fail("system frame period broken");
    if (kind != "rephase") begin
      for (int s = 0; s < STS_NUM; s++) begin
        if ((head_of(s) == s) && (ndf_count[s] != 1))
          fail($sformatf("head %0d NDF count %0d", s, ndf_count[s]));
      end
    end
    reg_read(16'h008, value);
    if ((value & 2) == 0 && kind != "missing") fail("misplaced pulse IRQ change bit not set");
  endtask

  // AIS-P on one concatenated group and recovery with NDF
  task automatic test_ais();
    int unsigned head;
    int unsigned ais_start;
    set_structure("mixed");
    start_line();
    settle(4);
    head = 2;  // STS-3c (48) or STS-12c (192) head
    for (int s = 0; s < STS_NUM; s++) begin
      if (head_of(s) == head) begin
        ais[s]      = 1'b1;
        tolerate[s] = 1;
      end
    end
    ais_start = sink_frame[head];
    wait_sys_frames(2);
    if (ais_frames[head] == 0) fail("AIS-P not inserted within two frames");
    if (sink_frame[head] - ais_start - ais_frames[head] > 1) fail("AIS-P later than one frame");
    wait_sys_frames(2);
    for (int s = 0; s < STS_NUM; s++) ais[s] = 1'b0;
    wait_sys_frames(4);
    if (ndf_count[head] != 2)
      fail($sformatf("head %0d NDF count %0d after recovery", head, ndf_count[head]));
    if (!synced[head]) fail("group not resynchronized after AIS-P");
    for (int s = 0; s < STS_NUM; s++) begin
      if ((head_of(s) != head) && (head_of(s) == s) && (ndf_count[s] != 1))
        fail($sformatf("head %0d disturbed by another group's AIS-P", s));
    end
    check_recentre_count(0, "AIS-P");
  endtask

  // Overflow of a whole concatenated group
  task automatic test_overflow();
    int unsigned head;
    int unsigned value;
    set_structure("mixed");
    start_line();
    settle(4);
    head = 1;
    for (int s = 0; s < STS_NUM; s++) begin
      if (head_of(s) == head) begin
        tolerate[s] = 1;
        disrupt[s]  = 1;
      end
    end
    force_dec[head] = 1;
    wait_sys_frames(14);
    force_dec[head] = 0;
    for (int s = 0; s < STS_NUM; s++) disrupt[s] = 0;
    wait_sys_frames(4);
    reg_read(16'h003, value);
    if (value == 0) fail("no re-centre after forced overflow");
    reg_read(16'h004, value);
    if ((value & 8'hFF) != head) fail($sformatf("RECENTRE_LAST head %0d", value & 8'hFF));
    if (((value >> 8) & 4'hF) != 4'b0001)
      fail($sformatf("RECENTRE_LAST cause %0x", (value >> 8) & 4'hF));
    reg_read(16'h1000 + head, value);
    if (((value >> 24) & 1) != 1) fail("overflow cause bit not set in the slot entry");
    reg_write(16'h1000 + head, 32'h0F00_0000);
    reg_read(16'h1000 + head, value);
    if (((value >> 24) & 4'hF) != 0) fail("cause bits not cleared");
    for (int s = 0; s < STS_NUM; s++) begin
      if ((head_of(s) == head) && !synced[s]) fail($sformatf("member %0d not back in step", s));
    end
    reg_read(16'h008, value);
    if ((value & 8) == 0) fail("re-centre IRQ change bit not set");
  endtask

  // One clear pulse for an STS-3 group, as the pointer interpreter posts it
  task automatic post_clear(int unsigned group);
    clr <= '{valid: 1'b1, kind: CLR_STS3, slot: fzo_slot_t'(group), group: 3'd0};
    @(posedge clk);
    clr <= '0;
  endtask

  // Three STS-1s become one STS-3c in service
  task automatic test_conc_change();
    int unsigned group;
    int unsigned value;
    set_structure("none");
    for (int s = 0; s < STS_NUM; s++) just_dir[s] = ($urandom % 2) ? JUST_INC : JUST_DEC;
    start_line();
    settle(4);
    group = 5;
    // Change at a line frame start so that the whole group moves at once
    @(posedge clk iff (line_run && line_row == 0 && line_col == 0 && line_wi == 0));
    post_clear(group);
    for (int m = 0; m < 3; m++) begin
      int unsigned s;
      s             = group + m * (STS_NUM / 3);
      conc_cfg[s]   = CONC_3C;
      tolerate[s]   = 1;
      synced[s]     = 0;
      ptr_valid[s]  = 0;
      ndf_expect[s] = -1;
    end
    wait_sys_frames(6);
    for (int m = 0; m < 3; m++) begin
      int unsigned s;
      s = group + m * (STS_NUM / 3);
      if (!synced[s]) fail($sformatf("slot %0d not in step after the change", s));
      reg_read(16'h1000 + s, value);
      if (((value >> 15) & 7) != CONC_3C) fail("slot entry does not show STS-3c");
      if (((value >> 18) & 1) != (m == 0)) fail("head flag wrong after the change");
    end
    reg_read(16'h004, value);
    if (((value >> 8) & 4'hF) != 4'b0100)
      fail($sformatf("RECENTRE_LAST cause %0x", (value >> 8) & 4'hF));
    if ((value & 8'hFF) != group) fail("structure re-centre on the wrong head");
    check_recentre_count(1, "structure change");
    wait_sys_frames(4);
  endtask

  // An STS-3c in AIS-P splits into three STS-1s, and a clear of three
  // unchanged STS-1s re-centres each of them once
  task automatic test_clear_split();
    int unsigned group;
    int unsigned plain;
    int unsigned value;
    set_structure("none");
    group = 5;
    plain = 7;
    for (int m = 0; m < 3; m++) conc_cfg[group+m*(STS_NUM/3)] = CONC_3C;
    for (int s = 0; s < STS_NUM; s++) just_dir[s] = ($urandom % 2) ? JUST_INC : JUST_DEC;
    start_line();
    settle(4);
    for (int m = 0; m < 3; m++) begin
      ais[group+m*(STS_NUM/3)]      = 1'b1;
      tolerate[group+m*(STS_NUM/3)] = 1;
    end
    wait_sys_frames(3);
    if (ais_frames[group] == 0) fail("AIS-P not inserted before the split");
    @(posedge clk iff (line_run && line_row == 0 && line_col == 0 && line_wi == 0));
    post_clear(group);
    for (int m = 0; m < 3; m++) begin
      int unsigned s;
      s             = group + m * (STS_NUM / 3);
      ais[s]        = 1'b0;
      conc_cfg[s]   = CONC_1;
      tolerate[s]   = 1;
      synced[s]     = 0;
      ptr_valid[s]  = 0;
      ndf_expect[s] = -1;
    end
    wait_sys_frames(6);
    for (int m = 0; m < 3; m++) begin
      int unsigned s;
      s = group + m * (STS_NUM / 3);
      if (!synced[s]) fail($sformatf("slot %0d not in step after the split", s));
      reg_read(16'h1000 + s, value);
      if (((value >> 15) & 7) != CONC_1) fail("slot entry does not show STS-1");
      if (((value >> 18) & 1) != 1) fail("split slot is not a head");
    end
    // The old head was in AIS-P, so its re-centre is silent
    check_recentre_count(2, "split of an STS-3c");

    // A clear that changes nothing still re-centres every slot of the group
    @(posedge clk iff (line_run && line_row == 0 && line_col == 0 && line_wi == 0));
    post_clear(plain);
    for (int m = 0; m < 3; m++) begin
      int unsigned s;
      s             = plain + m * (STS_NUM / 3);
      tolerate[s]   = 1;
      synced[s]     = 0;
      ptr_valid[s]  = 0;
      ndf_expect[s] = -1;
    end
    wait_sys_frames(6);
    for (int m = 0; m < 3; m++) begin
      if (!synced[plain+m*(STS_NUM/3)])
        fail($sformatf("slot %0d not in step after a clear", plain + m * (STS_NUM / 3)));
    end
    check_recentre_count(5, "clear of three STS-1s");
    reg_read(16'h004, value);
    if (((value >> 8) & 4'hF) != 4'b0100)
      fail($sformatf("RECENTRE_LAST cause %0x after a clear", (value >> 8) & 4'hF));
    wait_sys_frames(2);
  endtask

  // Low-order marks travel as tags and never move the pointer
  task automatic test_lo_marks();
    set_structure("none");
    lo_marks = 1;
    start_line();
    settle(4);
    wait_sys_frames(frames);
    for (int s = 0; s < STS_NUM; s++) begin
      if (ndf_count[s] != 1)
        fail($sformatf("head %0d NDF count %0d with low-order marks", s, ndf_count[s]));
      if (j1_miss[s] != 0) fail($sformatf("head %0d J1 off the pointer", s));
    end
    check_recentre_count(0, "low-order marks");
    report_line();
  endtask

  // Justification counts and the one-second swap
  task automatic test_pjc();
    int unsigned base_gi[STS_NUM];
    int unsigned base_gd[STS_NUM];
    int unsigned base_di[STS_NUM];
    int unsigned base_dd[STS_NUM];
    set_structure("mixed");
    for (int s = 0; s < STS_NUM; s++) just_dir[s] = ($urandom % 2) ? JUST_INC : JUST_DEC;
    start_line();
    settle(4);
    for (int sec = 0; sec < 3; sec++) begin
      // The second ends away from any H1 or H3, on both sides
      wait_sys_frames(frames);
      @(posedge clk iff (line_run && ((line_row >= 5) || (line_row == 0)) && ((sys_row < 2) || (sys_row > 4))));
      tick.sec <= 1'b1;
      for (int s = 0; s < STS_NUM; s++) begin
        base_gi[s] = gen_inc[s];
        base_gd[s] = gen_dec[s];
        base_di[s] = det_inc[s];
        base_dd[s] = det_dec[s];
      end
      @(posedge clk);
      tick.sec <= 1'b0;
      if (sec == 0) begin
        for (int s = 0; s < STS_NUM; s++) begin
          gen_inc[s] = gen_inc[s] - base_gi[s];
          gen_dec[s] = gen_dec[s] - base_gd[s];
          det_inc[s] = det_inc[s] - base_di[s];
          det_dec[s] = det_dec[s] - base_dd[s];
        end
        continue;
      end
      for (int s = 0; s < STS_NUM; s++) begin
        int unsigned w0;
        int unsigned w1;
        int unsigned w2;
        int unsigned w3;
        int          diff;
        if (head_of(s) != s) continue;
        reg_read(32'h2000 + 4 * s, w0);
        reg_read(32'h2000 + 4 * s + 1, w1);
        reg_read(32'h2000 + 4 * s + 2, w2);
        reg_read(32'h2000 + 4 * s + 3, w3);
        diff = (int'(base_gi[s]) - int'(base_gd[s])) - (int'(base_di[s]) - int'(base_dd[s]));
        if (diff < 0) diff = -diff;
        if ((w0 != base_gi[s]) || (w1 != base_gd[s]) || ((w2 & 12'hFFF) != base_di[s])
            || ((w2 >> 16) != base_dd[s]) || ((w3 & 13'h1FFF) != diff)
            || ((w3 >> 31) != ((base_gi[s] + base_gd[s]) != 0)))
          fail($sformatf(
               "head %0d snapshot %0d/%0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d/%0d",
               s,
               w0,
               w1,
               w2 & 12'hFFF,
               w2 >> 16,
               w3 & 13'h1FFF,
               base_gi[s],
               base_gd[s],
               base_di[s],
               base_dd[s],
               diff
               ));
        if (sec == 2 && s == 0)
          $display("FIGURE es_pjc_head0 gen %0d/%0d det %0d/%0d", w0, w1, w2 & 12'hFFF, w2 >> 16);
      end
      for (int s = 0; s < STS_NUM; s++) begin
        gen_inc[s] = gen_inc[s] - base_gi[s];
        gen_dec[s] = gen_dec[s] - base_gd[s];
        det_inc[s] = det_inc[s] - base_di[s];
        det_dec[s] = det_dec[s] - base_dd[s];
      end
    end
  endtask

  // Registers and window protocol
  task automatic test_regs();
    int unsigned value;
    bit          err;
    set_structure("mixed");
    start_line();
    settle(4);
    win_access(0, 18'h0_0100, 0, value, err);
    if (!err) fail("unmapped register answered without err");
    win_access(0, 18'h0_1000 + STS_NUM, 0, value, err);
    if (!err) fail("slot window past STS_NUM answered without err");
    win_access(0, 18'h0_2000 + 4 * STS_NUM, 0, value, err);
    if (!err) fail("justification window past STS_NUM answered without err");
    reg_write(16'h009, 4'hF);
    reg_read(16'h009, value);
    if (value != 4'hF) fail("IRQ mask does not read back");
    reg_read(16'h008, value);
    reg_write(16'h008, value);
    reg_read(16'h008, value);
    if (irq) fail("irq high after clearing every change bit");
    sysfp_extra = cycle + 1000;
    repeat (1100) @(posedge clk);
    if (!irq) fail("irq low after a misplaced pulse with the mask set");
    reg_write(16'h001, 0);
    reg_read(16'h001, value);
    if (value != 0) fail("misplaced count not cleared by a write");
    reg_read(16'h1000 + 2, value);
    if (((value >> 18) & 1) != 1) fail("slot 2 not shown as head");
    reg_read(16'h1000 + 2 + STS_NUM / 3, value);
    if (((value >> 18) & 1) != 0) fail("member shown as head");
    // A clear re-centres the named slot's group
    for (int s = 0; s < STS_NUM; s++) begin
      if (head_of(s) == 2) tolerate[s] = 1;
    end
    reg_write(16'h00C, 2 + STS_NUM / 3);
    wait_sys_frames(3);
    reg_read(16'h004, value);
    if (value != ((4'b1000 << 8) | 2)) fail($sformatf("RECENTRE_LAST %03x after clear", value));
    check_recentre_count(1, "clear");
    if (ndf_count[2] != 2) fail("no NDF after clear");
  endtask

  // Incoming NDF: the J1 of one group moves, the generator follows with NDF
  task automatic test_ndf_in();
    int unsigned head;
    int unsigned value;
    set_structure("mixed");
    start_line();
    settle(4);
    head = 2;
    @(posedge clk iff (line_run && line_row == 5));
    for (int s = 0; s < STS_NUM; s++) begin
      if (head_of(s) == head) tolerate[s] = 1;
    end
    j1_off[head] = (j1_off[head] + 300) % SPE_LEN;
    wait_sys_frames(4);
    if (ndf_count[head] != 2)
      fail($sformatf("head %0d NDF count %0d after a moved J1", head, ndf_count[head]));
    if (!synced[head]) fail("group not in step after the moved J1");
    check_recentre_count(0, "incoming NDF");
    for (int s = 0; s < STS_NUM; s++) begin
      if ((head_of(s) == s) && (s != head) && (ndf_count[s] != 1))
        fail($sformatf("head %0d disturbed", s));
    end
  endtask

  // Core reset in mid-traffic, with a window access in the first cycle after it
  task automatic test_reset();
    int unsigned value;
    bit          err;
    set_structure("mixed");
    for (int s = 0; s < STS_NUM; s++) just_dir[s] = ($urandom % 2) ? JUST_INC : JUST_DEC;
    start_line();
    settle(4);
    repeat ($urandom % CYCLES) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int s = 0; s < STS_NUM; s++) begin
      ptr_valid[s]  = 0;
      frame_just[s] = JUST_NONE;
      frame_ais[s]  = 0;
      last_adj[s]   = -10;
      ndf_expect[s] = -1;
      ndf_count[s]  = 0;
      synced[s]     = 0;
      tolerate[s]   = 1;
    end
    win_access(0, 18'h0_0000, 0, value, err);
    if (err || ((value & 2) == 0))
      fail($sformatf("STATUS %0x err %0d in the first cycle after reset", value, err));
    @(posedge clk iff !init_busy);
    settle(4);
    wait_sys_frames(frames);
    for (int s = 0; s < STS_NUM; s++) begin
      if ((head_of(s) == s) && (ndf_count[s] != 1))
        fail($sformatf("head %0d NDF count %0d after reset", s, ndf_count[s]));
    end
    check_recentre_count(0, "after reset");
  endtask

  // Latency from the stream input to the drop bus, excluding the fill
  longint lat_in [$];
  longint lat_wr [$];
  longint lat_rd [$];
  longint lat_out[$];

  always @(posedge clk iff rst_n) begin
    if (line_word.valid && line_word.mark[0].hoj1 && (line_word.word_idx == 0))
      lat_in.push_back(cycle);
    if (u_dut.wr_ram_en[0] && u_dut.wr_ram_data[0][9] && (u_dut.wr_ram_addr[0] >> 4) == 0)
      lat_wr.push_back(cycle);
    if (u_dut.rd_ram_en[0] && (u_dut.rd_ram_addr[0] >> 4) == 0 && u_dut.u_rd.map_q2[0].head) begin
      lat_rd.push_back(cycle);
    end
    if (drop_valid && drop_j1[3]) lat_out.push_back(cycle);
  end

  task automatic test_latency();
    set_structure("none");
    start_line();
    settle(4);
    wait_sys_frames(2);
    begin
      longint t_in;
      longint t_wr;
      longint t_out;
      longint t_rd;
      int     found;
      // Follow the last J1 of slot 0 through the store
      found = 0;
      t_out = -1;
      for (int o = lat_out.size() - 1; o >= 0 && !found; o--) begin
        for (int i = lat_rd.size() - 1; i >= 0; i--) begin
          if (lat_rd[i] == lat_out[o] - 2) begin
            found = 1;
            t_out = lat_out[o];
          end
        end
      end
      if (!found) fail("no FIFO read two cycles before a drop J1 of slot 0");
      t_rd = t_out - 2;
      t_wr = -1;
      for (int i = lat_wr.size() - 1; i >= 0; i--)
      if (lat_wr[i] < t_rd && t_wr < 0) t_wr = lat_wr[i];
      t_in = -1;
      for (int i = lat_in.size() - 1; i >= 0; i--)
      if (lat_in[i] < t_wr && t_in < 0) t_in = lat_in[i];
      if (t_wr - t_in != 1) fail($sformatf("write path %0d cycles", t_wr - t_in));
      $display("FIGURE es_latency_cycles %0d", (t_wr - t_in) + 1 + (t_out - t_rd));
      $display("FIGURE es_fifo_residence_cycles %0d", t_rd - t_wr);
    end
  endtask

  // System-side output timing
  task automatic test_timing();
    longint t_fp;
    longint t_req;
    longint t_fs;
    set_structure("none");
    start_line();
    @(posedge clk iff sys_fp);
    t_fp = cycle;
    @(posedge clk iff add_fs_req);
    t_req = cycle;
    @(posedge clk iff (drop_valid && drop_fs));
    t_fs = cycle;
    if (t_req - t_fp != 1) fail($sformatf("add_fs_req %0d cycles after sys_fp", t_req - t_fp));
    if (t_fs - t_req != 3) fail($sformatf("drop_fs %0d cycles after add_fs_req", t_fs - t_req));
    $display("FIGURE es_add_to_drop_cycles %0d", t_fs - t_req);
    settle(4);
  endtask

  // Buses held while another unit sweeps, opened by the next system frame
  task automatic test_core_busy();
    longint t_fall;
    longint t_frame;
    longint t_req;
    longint t_fs;
    int     hold;
    set_structure("mixed");
    hold = 3 * CYCLES + ($urandom % CYCLES);
    t_frame = -1;

    for (
        int c = 0;
        c < hold || t_frame < 0 || cycle - t_frame < CYCLES / 4 || cycle - t_frame > CYCLES / 2;
        c++
    ) begin
      @(posedge clk);
      // The stream runs while the buses are held, as at the top level
      if (sys_frame && !line_run) begin
        line_row = $urandom % 9;
        line_col = $urandom % COL_NUM;
        line_wi  = $urandom % WORDS;
        line_run = 1;
      end
      if (sys_frame) t_frame = cycle;
      if (add_req || add_fs_req || drop_valid || drop_fs || (drop_data != '0) || (drop_spe != '0)
          || (drop_j1 != '0) || (drop_v1 != '0))
        fail("add request or drop word while core busy is high");
    end
    core_busy <= 1'b0;
    t_fall = cycle;
    t_frame = -1;
    t_req = -1;
    t_fs = -1;
    while (t_fs < 0) begin
      @(posedge clk);
      if (sys_frame && t_frame < 0) t_frame = cycle;
      if ((add_req || add_fs_req) && t_req < 0) begin
        t_req = cycle;
        if (!add_fs_req || !sys_frame) fail("first add request after core busy is not word 0");
      end
      if (drop_valid || drop_fs || (drop_spe != '0)) begin
        t_fs = cycle;
        if (!drop_fs) fail("first drop word after core busy is not a frame start");
      end
      if (cycle - t_fall > 2 * CYCLES) fail("buses still idle two frames after core busy fell");
    end
    if (t_req != t_frame)
      fail($sformatf("add requests open at cycle %0d, first system frame at %0d", t_req, t_frame));
    if (t_fs - t_req != 3) fail($sformatf("drop opens %0d cycles after add", t_fs - t_req));
    $display("FIGURE es_core_busy_open_cycles %0d", t_req - t_fall);
    // The heads announced their pointers while the bus was held, so the sink
    // checks the word pattern and the frame period here, not the payload.
    drop_fs_gap_bad = 0;
    wait_sys_frames(frames);
    if (drop_fs_gap_bad != 0) fail("drop frame starts off the system frame period");
  endtask

  // Add request pattern matches the drop pattern three cycles later
  bit add_hist[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      add_hist.delete();
    end else if (!init_busy) begin
      add_hist.push_back(add_req);
      if (add_hist.size() > 3) begin
        if (add_hist[0] != drop_valid) fail("drop_valid is not add_req delayed by three cycles");
        void'(add_hist.pop_front());
      end
    end
  end

  // Debug trace of one head's generator
  int trace_head = -1;

  always @(posedge clk) begin
    if (rst_n && (trace_head >= 0)) begin
      for (int l = 0; l < LANE_NUM; l++) begin
        if (u_dut.u_rd.lane_decide[l] && (u_dut.u_rd.map_q2[l].head_slot == trace_head))
          $display(
              "%0d: trace head %0d fill %0d frame %p",
              cycle,
              trace_head,
              u_dut.u_rd.wp_cur[l] - u_dut.u_rd.rp_cur[l],
              u_dut.u_rd.frame_next[l]
          );
        if (u_dut.u_rd.event_o[l].valid && (u_dut.u_rd.event_o[l].head == trace_head))
          $display(
              "%0d: trace head %0d re-centre %p fill %0d",
              cycle,
              trace_head,
              u_dut.u_rd.event_o[l],
              u_dut.u_rd.wp_cur[l] - u_dut.u_rd.rp_cur[l]
          );
        if (u_dut.u_rd.j1_hit[l] && (u_dut.u_rd.j1chk_q3[l].head_word == trace_head / 4) && (l == trace_head % 4))
          $display("%0d: trace head %0d J1 hit %p", cycle, trace_head, u_dut.u_rd.j1chk_q3[l]);
      end
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  longint budget;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "full";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("trace_head=%d", trace_head)) trace_head = -1;
    if (!$value$plusargs("frames=%d", frames)) frames = 8;
    begin
      int ppm;
      // Line frequency offset in ppm against the system timing
      if ($value$plusargs("ppm=%d", ppm)) line_rate_num = 81_000_000 + 81 * ppm;
      if (!$value$plusargs("period=%d", just_period)) just_period = 4;
    end
    void'($urandom(seed));
    cfg_glob  = '0;
    tick      = '0;
    ais       = '0;
    win_req   = '0;
    line_word = '0;
    sys_fp    = 1'b0;
    init_slots();
    // First pulse inside the initialization sweep
    sysfp_next = 20 + ($urandom % 150);
    core_busy = (test_name == "core_busy");
    reset_dut();
    case (test_name)
      "full_mixed":     test_full_line("mixed");
      "full_conc":      test_full_line("full");
      "sysfp_spurious": test_sysfp("spurious");
      "sysfp_rephase":  test_sysfp("rephase");
      "sysfp_missing":  test_sysfp("missing");
      "ais":            test_ais();
      "overflow":       test_overflow();
      "conc_change":    test_conc_change();
      "clear_split":    test_clear_split();
      "lo_marks":       test_lo_marks();
      "pjc":            test_pjc();
      "regs":           test_regs();
      "latency":        test_latency();
      "reset":          test_reset();
      "ndf_in":         test_ndf_in();
      "timing":         test_timing();
      "core_busy":      test_core_busy();
      default:          fail($sformatf("unknown test %s", test_name));
    endcase
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    budget = longint'(CYCLES) * 80;
    wait (cycle > budget);
    fail("cycle budget exceeded");
  end

endmodule
