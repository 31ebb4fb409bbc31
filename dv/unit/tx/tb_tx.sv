// =============================================================================
// tb_tx.sv : unit testbench of the transmit front and pointer generator
// =============================================================================

module tb_tx;

  import fzo_pkg::*;

  parameter int unsigned STS_NUM = 48;

  localparam int WORDS = STS_NUM / 4;
  localparam int GROUPS = STS_NUM / 3;
  localparam int CYCLES = 250 * STS_NUM;
  localparam int FRAME_WORDS = STS_NUM * 810 / 4;
  localparam int ROW_WORDS = STS_NUM * 90 / 4;
  localparam int ACK_DELAY = 3;
  localparam int SUB1 = 'h8000;
  localparam int SUB2 = 'h10000;
  localparam int H4_INDEX = 5 * 87;
  localparam int WARMUP = 2;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  fzo_cfg_glob_t                cfg_glob;
  fzo_tick_t                    tick;
  logic                         tx_req;
  logic                         tx_fs_req;
  fzo_data_t                    add_data;
  logic                         add_valid;
  logic          [         3:0] add_spe;
  logic          [         3:0] add_j1;
  logic          [         3:0] add_v1;
  fzo_win_req_t                 win_req;
  fzo_win_rsp_t                 win_rsp;
  logic                         init_busy;
  logic                         irq;
  fzo_back_req_t [LANE_NUM-1:0] path_req;
  fzo_back_req_t [LANE_NUM-1:0] trib_req;
  fzo_data_t                    line_data;
  logic                         line_valid;
  logic                         line_take;
  logic          [  REIL_W-1:0] line_rei_max;
  fzo_aps_t                     tx_aps;
  logic                         dcc_req;
  logic          [         3:0] dcc_index;
  logic                         ow_req;
  logic          [         1:0] ow_index;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  fzo_tx #(
      .STS_NUM(STS_NUM),
      .LO_EN  (1'b1),
      .DCC_EN (1'b1)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_glob_i            (cfg_glob),
      .tick_i                (tick),
      .es_tx_req_i           (tx_req),
      .es_tx_fs_req_i        (tx_fs_req),
      .add_data_i            (add_data),
      .add_valid_i           (add_valid),
      .add_spe_i             (add_spe),
      .add_j1_i              (add_j1),
      .add_v1_i              (add_v1),
      .dcpm_tx_line_rei_i    ('0),
      .dcpm_tx_line_rdi_i    (1'b0),
      .tx_dcpm_line_take_o   (line_take),
      .tx_dcpm_line_rei_max_o(line_rei_max),
      .tx_dcpm_path_req_o    (path_req),
      .dcpm_tx_path_rsp_i    ('0),
      .tx_dcpm_trib_req_o    (trib_req),
      .dcpm_tx_trib_rsp_i    ('0),
      .tx_soh_aps_o          (tx_aps),
      .line_tx_data_o        (line_data),
      .line_tx_valid_o       (line_valid),
      .dcc_add_req_o         (dcc_req),
      .dcc_add_index_o       (dcc_index),
      .dcc_add_data_i        (8'hFF),
      .ow_add_req_o          (ow_req),
      .ow_add_index_o        (ow_index),
      .ow_add_data_i         (8'hFF),
      .win_req_i             (win_req),
      .win_rsp_o             (win_rsp),
      .init_busy_o           (init_busy),
      .irq_o                 (irq)
  );

  // The pointer generator output is the point of comparison
  fzo_tx_word_t out_word;
  assign out_word = u_dut.hptr_hpoh_word;

  `include "tx_model.svh"

  // ===========================================================================
  // Scenario state
  // ===========================================================================

  string       test_name;
  int          frames;
  int          sdh;
  int unsigned rnd_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  // Source plan, one kind per slot and frame
  src_kind_e         plan_kind    [ STS_NUM];
  int                src_off      [ STS_NUM];
  int                ndf_target   [ STS_NUM];
  bit                force_ais    [PATH_MAX];
  bit                force_uneq   [PATH_MAX];
  bit                force_ais_s  [PATH_MAX];
  bit                force_uneq_s [PATH_MAX];
  bit                vt_slot      [ STS_NUM];
  bit                member       [ STS_NUM];
  bit                src_member   [ STS_NUM];
  int                head_of      [ STS_NUM];
  int                path_of      [ STS_NUM];
  bit                conc_pending;
  bit                conc_sent;
  bit                restruct_pend[  GROUPS];
  bit                restruct_act [  GROUPS];

  // Interpreter model and pointer frame of each slot
  ptr_t              hpi          [ STS_NUM];
  ptr_event_e        hpi_event    [ STS_NUM];
  bit         [15:0] src_word     [ STS_NUM];
  int                pf_off       [ STS_NUM];
  bit                pf_inc       [ STS_NUM];
  bit                pf_dec       [ STS_NUM];
  bit                pf_ais       [ STS_NUM];
  bit                fail_cur     [ STS_NUM];

  // Generator model
  int                mode         [ STS_NUM];
  bit                src_ok       [ STS_NUM];
  int                bridge       [ STS_NUM];
  int                mode_frames  [       4];
  bit                mismatch     [ STS_NUM];
  bit                mark_err     [ STS_NUM];
  int                mark_count;
  int                pjc          [ STS_NUM] [4];

  // H4 model
  int                spe_count    [ STS_NUM];
  bit                v1_seen      [ STS_NUM];
  int                h4_phase     [ STS_NUM];
  int                h4_checked;

  // Marks to corrupt, set by a scenario for one frame
  int                bad_j1_slot;
  int                bad_spe_slot;
  int                miss_word;
  int                extra_cycle;

  localparam int M_PASS = 0;
  localparam int M_AIS = 1;
  localparam int M_UNEQ_SRC = 2;
  localparam int M_UNEQ_OWN = 3;

  // ===========================================================================
  // Expected words
  // ===========================================================================

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  ho_ais;
    logic [3:0]  ho_uneq;
    logic [3:0]  spe;
    logic [3:0]  hoj1;
    logic [3:0]  lo_byte;
    logic        check;
    int          frame;
    int          word;
  } exp_t;

  exp_t exp_q[$];

  // ===========================================================================
  // Host access
  // ===========================================================================

  task automatic reg_access(input bit write, input int addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit err, input int delay);
    int waited;
    win_req <= '{req: 1'b1, write: write, addr: WIN_AW'(addr), wdata: wdata, wstrb: 4'hF};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!win_rsp.ack);
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    win_req <= '0;
    @(posedge clk);
    if (delay > 0 && waited != delay + 1)
      $fatal(1, "TEST FAILED: ack of %h after %0d edges, expected %0d", addr, waited, delay + 1);
  endtask

  task automatic reg_write(int addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit        err;
    reg_access(1, addr, wdata, rdata, err, addr < SUB1 ? ACK_DELAY : 0);
    if (err) $fatal(1, "TEST FAILED: write to %h answered with err", addr);
  endtask

  task automatic reg_read(int addr, output bit [31:0] rdata);
    bit err;
    reg_access(0, addr, 0, rdata, err, addr < SUB1 ? ACK_DELAY : 0);
    if (err) $fatal(1, "TEST FAILED: read of %h answered with err", addr);
  endtask

  task automatic write_force();
    for (int i = 0; i < 2 * STS_NUM / 32 + 1; i++) begin
      bit [31:0] a = '0;
      bit [31:0] u = '0;
      for (int j = 0; j < 32; j++) begin
        if (32 * i + j < PATH_MAX) begin
          a[j] = force_ais[32*i+j];
          u[j] = force_uneq[32*i+j];
        end
      end
      reg_write('h40 + i, a);
      reg_write('h48 + i, u);
    end
  endtask

  // ===========================================================================
  // System timing and add source
  // ===========================================================================

  int          cyc;
  int          frame_word;
  int          frame;
  bit          synced;
  int          cycle_count;
  logic [31:0] pipe_data   [2];
  logic        pipe_valid  [2];
  logic [ 3:0] pipe_spe    [2];
  logic [ 3:0] pipe_j1     [2];
  logic [ 3:0] pipe_v1     [2];

  function automatic bit [7:0] payload_byte(int f, int p, int row, int col);
    int unsigned h = 32'(f) * 32'd2654435761 ^ 32'(p) * 32'd40503 ^ 32'(row * 90 + col) * 32'd69069;
    h ^= h >> 15;
    return h[7:0];
  endfunction

  // Decide the frame's plan and sample the forced modes at the frame start
  function automatic void frame_start(int f);
    for (int i = 0; i < PATH_MAX; i++) begin
      force_ais_s[i]  = force_ais[i];
      force_uneq_s[i] = force_uneq[i];
    end
    if (conc_pending) begin
      conc_pending = 0;
      conc_sent    = 1;
      for (int k = 1; k < 3; k++) src_member[k*GROUPS] = 1;
    end
    plan_frame(f);
    bad_j1_slot  = -1;
    bad_spe_slot = -1;
    miss_word    = -1;
    plan_faults(f);
  endfunction

  function automatic int group_of(int p);
    return head_of[p];
  endfunction

  function automatic bit group_fail(int h);
    bit fail = 0;
    for (int q = 0; q < STS_NUM; q++) begin
      if (head_of[q] == h && !ptr_ok(hpi[q])) fail = 1;
    end
    return fail;
  endfunction

  // Build one add word and its expected generator output
  function automatic void make_word(int f, int w, output logic [31:0] data, output logic [3:0] spe,
                                    output logic [3:0] j1, output logic [3:0] v1, output exp_t e);
    int row = w / ROW_WORDS;
    int col = (w / WORDS) % 90;
    int widx = w % WORDS;

    data    = '0;
    spe     = '0;
    j1      = '0;
    v1      = '0;
    e       = '0;
    e.frame = f;
    e.word  = w;
    e.check = (f >= WARMUP);

    // The interpreter takes a new structure at its row-3 sample
    if (row == 3 && col == 0 && widx == 0 && conc_sent) begin
      conc_sent = 0;
      for (int k = 1; k < 3; k++) begin
        member[k*GROUPS] = 1;
        hpi[k*GROUPS]    = ptr_reset(1);
      end
      for (int k = 0; k < 3; k++) begin
        head_of[k*GROUPS] = 0;
        path_of[k*GROUPS] = STS_NUM;
      end
      restruct_pend[0] = 1;
    end

    // Group fail and structure flags turn at the first row-3 payload word
    if (row == 3 && col == 3 && widx == 0) begin
      for (int p = 0; p < STS_NUM; p++) fail_cur[p] = group_fail(head_of[p]);
      for (int g = 0; g < GROUPS; g++) begin
        restruct_act[g]  = restruct_pend[g];
        restruct_pend[g] = 0;
      end
    end

    for (int l = 0; l < 4; l++) begin
      int       p = 4 * widx + l;
      int       h = head_of[p];
      bit       is_head = !member[p];
      bit [7:0] b = 8'h00;
      bit       s = 0;
      bit       j = 0;
      bit       v = 0;
      bit       exp_s = 0;
      bit       exp_j = 0;
      bit [7:0] out_b;
      bit       o_ais = 0;
      bit       o_uneq = 0;
      bit       path_byte = 0;
      int       pos = -2;

      // Mode decision at H1
      if (row == 3 && col == 0) begin
        bit ok = !fail_cur[p] && !restruct_act[p%GROUPS];
        if (mismatch[p]) begin
          mark_err[p] = 1;
          mark_count++;
        end
        mismatch[p] = 0;
        src_ok[p]   = ok;
        if (force_ais_s[path_of[p]]) mode[p] = M_AIS;
        else if (force_uneq_s[path_of[p]]) mode[p] = ok ? M_UNEQ_SRC : M_UNEQ_OWN;
        else if (!ok) mode[p] = M_AIS;
        else mode[p] = M_PASS;
        if (f >= WARMUP) mode_frames[mode[p]]++;
        if (mode[p] == M_UNEQ_OWN) bridge[p] = 3;
        else if (bridge[p] > 0) begin
          mode[p] = M_AIS;
          bridge[p]--;
        end
      end

      // Source bytes
      if (row == 3 && col < 3) begin
        path_byte = 1;
        if (col == 0) b = src_word[p][15:8];
        if (col == 1) begin
          b            = src_word[p][7:0];
          hpi_event[p] = ptr_decide(hpi[p], src_word[p][15:8], src_word[p][7:0], member[p]);
        end
        if (col == 2) begin
          // Pointer frame starts, members follow their head
          pf_off[p] = hpi[h].off;
          pf_inc[p] = (hpi_event[h] == EV_INC);
          pf_dec[p] = (hpi_event[h] == EV_DEC);
          pf_ais[p] = (plan_kind[h] == K_AIS);
          if (is_head && (hpi_event[p] == EV_INC || hpi_event[p] == EV_DEC)) begin
            int k = (hpi_event[p] == EV_INC) ? 0 : 1;
            pjc[p][2+k]++;
            if (mode[p] == M_PASS || mode[p] == M_UNEQ_SRC) pjc[p][k]++;
          end
          if (pf_dec[p]) pos = -1;
        end
      end else if (col >= 3) begin
        path_byte = 1;
        pos       = (row >= 3) ? (row - 3) * 87 + col - 3 : (row + 6) * 87 + col - 3;
      end

      if (pos >= -1) begin
        int idx = (pos - pf_off[p] + 783 * 2) % 783;
        bit stuff = pf_inc[p] && pos == 0;
        exp_s = !stuff;
        exp_j = !stuff && is_head && idx == 0;
        if (pf_ais[p]) begin
          b = 8'hFF;
        end else begin
          b = stuff ? 8'h00 : payload_byte(f, p, row, col);
          s = exp_s;
          j = exp_j;
        end

        // Tributary bytes are replaced by the low-order generator, whose
        // own bench checks them
        if (vt_slot[p] && exp_s && (idx % 87) != 0) e.lo_byte[3-l] = 1'b1;

        // H4 of VT-structured paths
        if (vt_slot[p] && exp_s && is_head) begin
          if (idx == 0) begin
            spe_count[p]++;
            v1_seen[p] = 0;
          end else if (idx == 1 && (spe_count[p] % 4) == (p % 4) && !pf_ais[p]) begin
            v          = 1;
            v1_seen[p] = 1;
          end else if (idx == H4_INDEX) begin
            int cur = v1_seen[p] ? 0 : h4_phase[p];
            h4_phase[p] = (cur + 1) % 4;
            b[1:0]      = 2'(h4_phase[p]);
            if (e.check) h4_checked++;
          end
        end
      end

      // Faults of the scenario
      if (p == bad_j1_slot && exp_j) j = 0;
      if (p == bad_spe_slot && row == 5 && col == 40) s = !s;
      if (w == miss_word) begin
        b = 8'hFF;
        s = 0;
        j = 0;
        v = 0;
      end

      // Mark check of the generator
      if (src_ok[p] && !fail_cur[p] && ((s != exp_s) || (j != exp_j))) mismatch[p] = 1;

      // Generator output
      out_b = b;
      if (path_byte) begin
        case (mode[p])
          M_AIS: begin
            out_b = 8'hFF;
            o_ais = 1;
          end
          M_UNEQ_SRC: o_uneq = 1;
          M_UNEQ_OWN: begin
            o_uneq = 1;
            if (row == 3 && col < 3) begin
              exp_s = 0;
              exp_j = 0;
              if (col == 0) out_b = is_head ? 8'h6A : 8'h9B;
              if (col == 1) out_b = is_head ? 8'h0A : 8'hFF;
              if (col == 2) out_b = 8'h00;
            end else begin
              exp_s = 1;
              exp_j = is_head && row == 0 && col == 3;
            end
          end
          default: begin
            if (col >= 3 && fail_cur[p]) begin
              out_b = 8'hFF;
              o_ais = 1;
            end
          end
        endcase
      end
      if (!path_byte) begin
        exp_s = 0;
        exp_j = 0;
      end

      data[31-8*l-:8]   = b;
      spe[3-l]          = s;
      j1[3-l]           = j;
      v1[3-l]           = v;
      e.data[31-8*l-:8] = out_b;
      e.ho_ais[3-l]     = o_ais;
      e.ho_uneq[3-l]    = o_uneq;
      e.spe[3-l]        = exp_s;
      e.hoj1[3-l]       = exp_j;
    end
  endfunction

  // Per-frame source pointers, called at the frame start
  function automatic void plan_pointers(int f);
    for (int p = 0; p < STS_NUM; p++) begin
      int old_off = src_off[p];
      if (src_member[p]) begin
        src_word[p] = (plan_kind[p] == K_AIS) ? 16'hFFFF : 16'h9BFF;
        continue;
      end
      case (plan_kind[p])
        K_INC:   src_off[p] = (old_off == OFFSET_MAX) ? 0 : old_off + 1;
        K_DEC:   src_off[p] = (old_off == 0) ? OFFSET_MAX : old_off - 1;
        K_NDF:   src_off[p] = ndf_target[p];
        K_NEW:   src_off[p] = ndf_target[p];
        default: ;
      endcase
      src_word[p] = src_ptr(plan_kind[p], old_off, src_off[p]);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc        <= 0;
      frame_word <= 0;
      tx_req     <= 1'b0;
      tx_fs_req  <= 1'b0;
      add_valid  <= 1'b0;
      add_data   <= '0;
      add_spe    <= '0;
      add_j1     <= '0;
      add_v1     <= '0;
      for (int i = 0; i < 2; i++) begin
        pipe_valid[i] = 1'b0;
      end
    end else begin
      automatic bit        word_on = ((81 * (cyc % 100)) % 100) < 81;
      automatic bit        req = word_on && !init_busy;
      logic         [31:0] d;
      logic         [ 3:0] s;
      logic         [ 3:0] j;
      logic         [ 3:0] v;
      exp_t                e;

      cycle_count++;

      // Answer the request of two cycles ago
      add_valid <= pipe_valid[1];
      add_data  <= pipe_valid[1] ? pipe_data[1] : 32'hDEAD_BEEF;
      add_spe   <= pipe_valid[1] ? pipe_spe[1] : 4'hF;
      add_j1    <= pipe_valid[1] ? pipe_j1[1] : 4'hF;
      add_v1    <= pipe_valid[1] ? pipe_v1[1] : 4'hF;
      if (extra_cycle >= 0 && cycle_count >= extra_cycle && !pipe_valid[1]) begin
        add_valid <= 1'b1;
        extra_cycle = -1;
      end
      pipe_valid[1] = pipe_valid[0];
      pipe_data[1]  = pipe_data[0];
      pipe_spe[1]   = pipe_spe[0];
      pipe_j1[1]    = pipe_j1[0];
      pipe_v1[1]    = pipe_v1[0];
      pipe_valid[0] = 1'b0;

      tx_req    <= req;
      tx_fs_req <= req && frame_word == 0;
      if (word_on) begin
        if (req && frame_word == 0) begin
          synced = 1;
          frame++;
          frame_start(frame);
          plan_pointers(frame);
        end
        if (req && synced) begin
          make_word(frame, frame_word, d, s, j, v, e);
          pipe_valid[0] = (frame_word != miss_word);
          pipe_data[0]  = d;
          pipe_spe[0]   = s;
          pipe_j1[0]    = j;
          pipe_v1[0]    = v;
          exp_q.push_back(e);
        end
        frame_word <= (frame_word == FRAME_WORDS - 1) ? 0 : frame_word + 1;
      end
      cyc <= (cyc == CYCLES - 1) ? 0 : cyc + 1;
    end
  end

  // ===========================================================================
  // Output comparison and far-end model
  // ===========================================================================

  int         compared;
  int         errors;
  ptr_t       far        [STS_NUM];
  bit   [7:0] far_h1     [STS_NUM];
  int         far_accept;

  always @(posedge clk) begin
    if (rst_n && out_word.valid) begin
      exp_t e;
      if (exp_q.size() == 0) $fatal(1, "TEST FAILED: output word with no expected word");
      e = exp_q.pop_front();
      if (out_word.row != fzo_row_t'(e.word / ROW_WORDS) ||
          out_word.col != fzo_col_t'((e.word / WORDS) % 90) ||
          out_word.word_idx != fzo_word_idx_t'(e.word % WORDS))
        $fatal(
            1,
            "TEST FAILED: frame %0d word %0d leaves at row %0d col %0d word %0d",
            e.frame,
            e.word,
            out_word.row,
            out_word.col,
            out_word.word_idx
        );
      if (e.check) begin
        compared++;
        for (int l = 0; l < 4; l++) begin
          automatic
          bit
          ok = (e.lo_byte[3-l] || out_word.data[31-8*l-:8] == e.data[31-8*l-:8]) &&
              (out_word.tx[l].ho_ais == e.ho_ais[3-l]) &&
              (out_word.tx[l].ho_uneq == e.ho_uneq[3-l]) &&
              (out_word.mark[l].spe == e.spe[3-l]) && (out_word.mark[l].hoj1 == e.hoj1[3-l]);
          if (!ok) begin
            errors++;
            if (errors < 10)
              $display(
                  "ERROR frame %0d word %0d slot %0d: data %h ais %0b uneq %0b spe %0b j1 %0b, expected %h %0b %0b %0b %0b",
                  e.frame,
                  e.word,
                  4 * (e.word % WORDS) + l,
                  out_word.data[31-8*l-:8],
                  out_word.tx[l].ho_ais,
                  out_word.tx[l].ho_uneq,
                  out_word.mark[l].spe,
                  out_word.mark[l].hoj1,
                  e.data[31-8*l-:8],
                  e.ho_ais[3-l],
                  e.ho_uneq[3-l],
                  e.spe[3-l],
                  e.hoj1[3-l]
              );
          end
        end
      end

      // Far end: interpret the sent pointers of every head
      if (out_word.row == 3 && out_word.col < 2) begin
        for (int l = 0; l < 4; l++) begin
          automatic int p = 4 * out_word.word_idx + l;
          if (out_word.col == 0) far_h1[p] = out_word.data[31-8*l-:8];
          else if (!member[p]) begin
            automatic int off_before = far[p].off;
            automatic ptr_state_e st_before = far[p].st;
            automatic
            ptr_event_e
            ev = ptr_decide(
                far[p], far_h1[p], out_word.data[31-8*l-:8], 1'b0
            );
            automatic
            bit
            moved = (ev != EV_NONE) || (far[p].st == S_NORM && st_before != S_NORM) ||
                (far[p].off != off_before);
            if (moved && e.check) far_accept++;
            // An offset taken from a source pointer must be the source's own
            if (moved && e.check && far[p].st == S_NORM &&
                (mode[p] == M_PASS || mode[p] == M_UNEQ_SRC) && far[p].off != hpi[p].off) begin
              errors++;
              $display("ERROR frame %0d slot %0d: far end accepts %0d, source offset %0d", e.frame,
                       p, far[p].off, hpi[p].off);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  function automatic void plan_frame(int f);
    for (int p = 0; p < STS_NUM; p++) begin
      plan_kind[p] = K_NORM;
      if (f > 5 && (f + p) % 4 == 0 && !src_member[p]) plan_kind[p] = (p % 2) ? K_INC : K_DEC;
    end

    case (test_name)
      "pass": begin
        // Wraps and NDF moves during traffic
        if (f == 8) begin
          plan_kind[3]  = K_NDF;
          ndf_target[3] = 782;
          plan_kind[4]  = K_NDF;
          ndf_target[4] = 0;
        end
        if (f == 11) begin
          plan_kind[5]  = K_NDF;
          ndf_target[5] = 400;
        end
      end

      "ais": begin
        // Source AIS on slot 5, back with NDF
        if (f >= 7 && f < 11) plan_kind[5] = K_AIS;
        if (f == 11) begin
          plan_kind[5]  = K_NDF;
          ndf_target[5] = 300;
        end
        // Loss of pointer on slot 6, back with three new pointers
        if (f >= 6 && f < 16) plan_kind[6] = K_INV;
        if (f >= 16 && f < 19) begin
          plan_kind[6]  = K_NEW;
          ndf_target[6] = 500;
        end
        if (f >= 19 && f < 21) plan_kind[6] = K_NORM;
        // Forced AIS released while the source justifies
        if (f == 12) begin
          plan_kind[7] = K_INC;
          plan_kind[8] = K_DEC;
        end
        if (f > 12 && f < 16) begin
          plan_kind[7] = K_NORM;
          plan_kind[8] = K_NORM;
        end
      end

      "uneq": begin
        // Slot 9 loses its pointer while forced unequipped
        if (f >= 8 && f < 18) plan_kind[9] = K_INV;
        if (f >= 18 && f < 21) begin
          plan_kind[9]  = K_NEW;
          ndf_target[9] = 100;
        end
        if (f >= 21 && f < 24) plan_kind[9] = K_NORM;
        // Releases while the source justifies
        if (f == 14) plan_kind[10] = K_INC;
        if (f == 24) begin
          plan_kind[9]  = K_DEC;
          plan_kind[11] = K_INC;
        end
        if (f > 24 && f < 28) begin
          plan_kind[9]  = K_NORM;
          plan_kind[11] = K_NORM;
        end
      end

      default: ;
    endcase
  endfunction

  function automatic void plan_faults(int f);
    if (test_name == "marks" && f == 6) begin
      bad_j1_slot  = 13;
      bad_spe_slot = 21;
      miss_word    = 5 * ROW_WORDS + 50 * WORDS + 2;
    end
  endfunction

  // Forced modes of a scenario, written in mid-frame before frame f starts
  function automatic bit force_plan(int f);
    bit changed = 0;
    if (test_name == "ais") begin
      force_ais[7]  = (f >= 8 && f < 12);
      force_ais[8]  = (f >= 8 && f < 12);
      force_ais[20] = (f >= 6 && f < 8);
      changed       = (f == 6 || f == 8 || f == 12);
    end
    if (test_name == "uneq") begin
      force_uneq[9]  = (f >= 7 && f < 24);
      force_uneq[10] = (f >= 7 && f < 14);
      force_uneq[11] = (f >= 10 && f < 24);
      // Forced AIS wins over forced unequipped
      force_ais[11]  = (f >= 16 && f < 18);
      changed        = (f == 7 || f == 10 || f == 14 || f == 16 || f == 18 || f == 24);
    end
    return changed;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  task automatic wait_frame_row(int f, int row);
    while (!(frame > f || (frame == f && frame_word >= row * ROW_WORDS))) @(posedge clk);
  endtask

  task automatic model_reset();
    for (int p = 0; p < STS_NUM; p++) begin
      hpi[p]       = ptr_reset(member[p]);
      far[p]       = ptr_reset(member[p]);
      mode[p]      = M_AIS;
      src_ok[p]    = 0;
      bridge[p]    = 0;
      mismatch[p]  = 0;
      fail_cur[p]  = 1;
      pf_off[p]    = 0;
      pf_inc[p]    = 0;
      pf_dec[p]    = 0;
      pf_ais[p]    = 0;
      v1_seen[p]   = 0;
      h4_phase[p]  = 0;
      spe_count[p] = 0;
      hpi_event[p] = EV_NONE;
    end
    for (int g = 0; g < GROUPS; g++) begin
      restruct_pend[g] = 0;
      restruct_act[g]  = 0;
    end
    synced = 0;
    frame  = 0;
    exp_q.delete();
    for (int p = 0; p < STS_NUM; p++) begin
      src_off[p] = (p * 97 + 13) % 783;
      for (int k = 0; k < 4; k++) pjc[p][k] = 0;
      mark_err[p] = 0;
    end
    mark_count = 0;
  endtask

  task automatic check_counts();
    bit [31:0] r;
    // Swap in row 8, far from every H3
    wait_frame_row(frames, 8);
    @(posedge clk);
    tick.sec <= 1'b1;
    @(posedge clk);
    tick.sec <= 1'b0;
    repeat (4) @(posedge clk);
    for (int p = 0; p < STS_NUM; p++) begin
      bit [31:0] w0;
      bit [31:0] w1;
      bit [31:0] w2;
      bit [31:0] w3;
      int        diff;
      reg_read('h2000 + 4 * p, w0);
      reg_read('h2000 + 4 * p + 1, w1);
      reg_read('h2000 + 4 * p + 2, w2);
      reg_read('h2000 + 4 * p + 3, w3);
      diff = (pjc[p][0] - pjc[p][1]) - (pjc[p][2] - pjc[p][3]);
      if (diff < 0) diff = -diff;
      if (w0 != {4'b0, 12'(pjc[p][1]), 4'b0, 12'(pjc[p][0])} ||
          w1 != {4'b0, 12'(pjc[p][3]), 4'b0, 12'(pjc[p][2])} ||
          w2 != 32'(pjc[p][0] + pjc[p][1] > 0) || w3 != 32'(diff))
        $fatal(
            1,
            "TEST FAILED: slot %0d counts %h %h %h %h, expected gen %0d/%0d add %0d/%0d",
            p,
            w0,
            w1,
            w2,
            w3,
            pjc[p][0],
            pjc[p][1],
            pjc[p][2],
            pjc[p][3]
        );
    end
  endtask

  task automatic check_marks();
    bit [31:0] r;
    for (int i = 0; i < (STS_NUM + 31) / 32; i++) begin
      bit [31:0] expv = '0;
      for (int j = 0; j < 32; j++) if (32 * i + j < STS_NUM) expv[j] = mark_err[32*i+j];
      reg_read('h50 + i, r);
      if (r != expv) $fatal(1, "TEST FAILED: MARK_ERR word %0d %h, expected %h", i, r, expv);
    end
    reg_read('h5, r);
    if (r != 32'(mark_count)) $fatal(1, "TEST FAILED: MARK_COUNT %0d, expected %0d", r, mark_count);
  endtask

  initial begin
    bit [31:0] r;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pass";
    if (!$value$plusargs("frames=%d", frames)) frames = 12;
    if (!$value$plusargs("sdh=%d", sdh)) sdh = 1;
    cfg_glob    = '{sdh: 1'(sdh), sec_ext: 1'b0, lo_en: 1'b1, dcc_en: 1'b1};
    tick        = '0;
    win_req     = '0;
    extra_cycle = -1;
    mark_count  = 0;
    h4_checked  = 0;
    compared    = 0;
    for (int m = 0; m < 4; m++) mode_frames[m] = 0;
    errors       = 0;
    far_accept   = 0;
    cycle_count  = 0;
    bad_j1_slot  = -1;
    bad_spe_slot = -1;
    miss_word    = -1;
    conc_pending = 0;
    conc_sent    = 0;
    for (int i = 0; i < PATH_MAX; i++) begin
      force_ais[i]  = 0;
      force_uneq[i] = 0;
    end
    for (int p = 0; p < STS_NUM; p++) begin
      member[p]     = 0;
      head_of[p]    = p;
      path_of[p]    = p;
      vt_slot[p]    = 0;
      src_member[p] = 0;
      ndf_target[p] = 0;
    end
    model_reset();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!init_busy) $fatal(1, "TEST FAILED: no transmit sweep after reset");

    // Registers answer during the sweep
    reg_read('h0, r);
    wait (!init_busy);

    if (test_name == "h4") begin
      for (int p = 0; p < STS_NUM; p += 3) begin
        vt_slot[p] = 1;
        reg_write(SUB2 + 'h100 + p, 32'h1);
      end
    end

    if (test_name == "reset") begin
      // Core reset in mid-traffic, then an access in the first cycle after it
      wait_frame_row(4, 5);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      model_reset();
      rst_n <= 1'b1;
      @(posedge clk);
      if (!init_busy) $fatal(1, "TEST FAILED: no transmit sweep after the second reset");
      reg_read('h0, r);
      if (!r[0]) $fatal(1, "TEST FAILED: STATUS.INIT clear in the count table sweep");
    end

    if (test_name == "marks") begin
      reg_write('h2, 32'h7);
      extra_cycle = 7 * CYCLES + 5000;
    end

    if (test_name == "restruct") begin
      // STS-3 group 0 becomes an AU-4 at frame 6
      wait_frame_row(5, 5);
      reg_write(SUB1 + 'h40, 32'h9);
      conc_pending = 1;
    end

    for (int f = 1; f <= frames; f++) begin
      wait_frame_row(f, 5);
      if (force_plan(f + 1)) write_force();
      wait_frame_row(f, 8);
    end

    if (test_name == "marks") begin
      bit [31:0] miss;
      bit [31:0] extra;
      check_marks();
      reg_read('h3, miss);
      reg_read('h4, extra);
      reg_read('h1, r);
      if (miss != 1 || extra != 1 || r[2:0] != 3'b111 || !irq)
        $fatal(1, "TEST FAILED: ADD_MISS %0d ADD_EXTRA %0d IRQ_CHG %b irq %b", miss, extra, r, irq);
      reg_write('h1, 32'h7);
      reg_read('h1, r);
      if (r[2:0] != 0 || irq) $fatal(1, "TEST FAILED: IRQ_CHG %b after clear", r);
      if (mark_count < 3) $fatal(1, "TEST FAILED: model saw only %0d mark errors", mark_count);
    end else begin
      check_marks();
    end

    check_counts();

    if (test_name == "h4") begin
      bit [31:0] path_word;
      if (h4_checked < 10) $fatal(1, "TEST FAILED: only %0d H4 bytes checked", h4_checked);
      reg_read(SUB2 + 'h300 + 3, path_word);
      if (!path_word[2] || path_word[3])
        $fatal(
            1, "TEST FAILED: low-order instance not in multiframe on slot 3, PATH %h", path_word
        );
    end

    // Every scenario must reach the modes it is written for
    if (test_name == "ais" && mode_frames[M_AIS] < 20)
      $fatal(1, "TEST FAILED: only %0d AIS-P slot frames", mode_frames[M_AIS]);
    if (test_name == "uneq" && (mode_frames[M_UNEQ_OWN] < 3 || mode_frames[M_UNEQ_SRC] < 10))
      $fatal(
          1,
          "TEST FAILED: %0d own and %0d source unequipped slot frames",
          mode_frames[M_UNEQ_OWN],
          mode_frames[M_UNEQ_SRC]
      );
    if (test_name == "restruct" && mode_frames[M_AIS] < 3)
      $fatal(1, "TEST FAILED: no AIS-P after the structure change");

    if (errors != 0) $fatal(1, "TEST FAILED: %0d byte errors", errors);
    if (compared < 1000) $fatal(1, "TEST FAILED: only %0d words compared", compared);
    $display("tx %s: %0d words compared, %0d far-end acceptances, %0d mark errors", test_name,
             compared, far_accept, mark_count);
    $display("tx %s: slot frames PASS %0d AIS %0d UNEQ_SRC %0d UNEQ_OWN %0d", test_name,
             mode_frames[0], mode_frames[1], mode_frames[2], mode_frames[3]);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(64'd2 * 250 * STS_NUM * 42);
    $fatal(1, "TEST FAILED: timeout");
  end

endmodule
