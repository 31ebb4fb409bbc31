// =============================================================================
// lpi_tests.svh : scenarios of the low-order pointer testbench
// =============================================================================

// Knobs from plusargs
bit    k_just;
bit    k_vote8;
bit    k_ss_check;
int    resets_done;
int    k_just_every;
int    k_errs;
int    k_errs3_pct;
string k_shape;
bit    k_same;
int    k_lom_from;
int    k_lom_len;
int    k_host;
int    k_change_at;
int    k_reset_at;
int    k_side;
int    k_ho_just;
bit    k_tu3_poh;

int    rnd_burst    [TRIB_MAX];
int    rnd_kind     [TRIB_MAX];
int    rnd_new      [TRIB_MAX];
int    scen_off     [TRIB_MAX];

// Directed expectations, checked when the next superframe starts
int    exp_sf       [TRIB_MAX];
int    exp_st       [TRIB_MAX];
int    exp_of       [TRIB_MAX];
string exp_what     [TRIB_MAX];
int    exp_done;

function automatic void expect_at(int t, int s, int state, int off, string what);
  exp_sf[t]   = s;
  exp_st[t]   = state;
  exp_of[t]   = off;
  exp_what[t] = what;
endfunction

// Compares the model with the scenario's own expectation, so that a model
// fault cannot hide behind an agreeing design.
function automatic void check_expected(int t, int s);
  if (exp_sf[t] < 0 || exp_sf[t] != s - 1) return;
  exp_sf[t] = -1;
  exp_done++;
  if (m_rec[t].state != exp_st[t])
    $fatal(
        1,
        "TEST FAILED: model self-check %s: tributary %0d state %0d, expected %0d",
        exp_what[t],
        t,
        m_rec[t].state,
        exp_st[t]
    );
  if (exp_of[t] >= 0 && m_rec[t].off != exp_of[t])
    $fatal(
        1,
        "TEST FAILED: model self-check %s: tributary %0d offset %0d, expected %0d",
        exp_what[t],
        t,
        m_rec[t].off,
        exp_of[t]
    );
endfunction

// ===========================================================================
// Per-superframe pointer scenarios
// ===========================================================================

function automatic void scenario_word(int t, int sf, int size, inout bit [15:0] word);
  int cls = (t / 4 + t) % 4;
  int s = sf - SCEN_START;
  check_expected(t, s);
  case (test)
    "basic": begin
      // class 0 moves to a new offset, class 1 sends two new pointers only
      if (s == 6 && cls <= 1) scen_off[t] = new_offset(src_off[t], size);
      if (s == 6 && cls == 0) src_off[t] = scen_off[t];
      if (s >= 6 && cls == 0) word = ptr_norm(src_off[t], size);
      if ((s == 6 || s == 7) && cls == 1) word = ptr_norm(scen_off[t], size);
      if (s == 9) expect_at(t, 9, ST_NORM, src_off[t], "three equal new pointers");
    end

    "ndf": begin
      case (cls)
        0:
        if (s == 6) begin
          src_off[t] = new_offset(src_off[t], size);
          word       = ptr_ndf(src_off[t], size);
          expect_at(t, 6, ST_NORM, src_off[t], "NDF in range");
        end
        1: begin
          if (s == 6) word = ptr_ndf(bad_offset(src_off[t], size), size);
          if (s == 6) expect_at(t, 6, ST_NORM, src_off[t], "NDF out of range");
        end
        2:
        if (s == 6) begin
          src_off[t] = new_offset(src_off[t], size);
          word       = ptr_ndf(src_off[t], size) ^ (16'h1000 << (t % 4));
          expect_at(t, 6, ST_NORM, src_off[t], "NDF with one N bit wrong");
        end
        default:
        if (s == 6) begin
          word = {4'b0101, size_bits(size), 10'(new_offset(src_off[t], size))};
          expect_at(t, 6, ST_NORM, src_off[t], "invalid NDF code");
        end
      endcase
    end

    "lop_inv": begin
      // The SONET window ends a run of six invalid pointers in LOP already
      int runs = (cls % 2 == 0) ? 8 : (m_sdh ? 7 : 5);
      if (s >= 5 && s < 5 + runs) word = invalid_ptr(src_off[t], size);
      if (s == 12)
        expect_at(t, 12, (cls % 2 == 0) ? ST_LOP : ST_NORM, src_off[t], "eight invalid pointers");
      if (s == 14 && cls % 2 == 0) begin
        src_off[t] = new_offset(src_off[t], size);
        word       = ptr_norm(src_off[t], size);
      end
      if (s == 16) expect_at(t, 16, ST_NORM, src_off[t], "recovery from LOP");
    end

    "lop_ndf": begin
      int runs = (cls % 2 == 0) ? 8 : 7;
      if (s >= 5 && s < 5 + runs) begin
        src_off[t] = new_offset(src_off[t], size);
        word       = ptr_ndf(src_off[t], size);
      end
      if (s == 12) expect_at(t, 12, (cls % 2 == 0) ? ST_LOP : ST_NORM, -1, "eight NDF");
      if (s == 16) expect_at(t, 16, ST_NORM, src_off[t], "recovery after NDF");
    end

    "ais": begin
      case (cls)
        0: begin
          if (s >= 5 && s < 9) word = 16'hFFFF;
          if (s == 7) expect_at(t, 7, ST_AIS, -1, "three AIS");
          if (s == 9) begin
            src_off[t] = new_offset(src_off[t], size);
            word       = ptr_ndf(src_off[t], size);
            expect_at(t, 9, ST_NORM, src_off[t], "NDF out of AIS");
          end
        end
        1: begin
          if (s == 5 || s == 6) word = 16'hFFFF;
          if (s == 8) expect_at(t, 8, ST_NORM, src_off[t], "two AIS");
        end
        2: begin
          if (s >= 5 && s < 9) word = 16'hFFFF;
          if (s == 9) begin
            src_off[t] = new_offset(src_off[t], size);
            word       = ptr_norm(src_off[t], size);
          end
          if (s == 11) expect_at(t, 11, ST_NORM, src_off[t], "three new pointers out of AIS");
        end
        default: begin
          if (s >= 5 && s < 8) word = 16'hFFFF;
          if (s >= 8 && s < 16) word = invalid_ptr(src_off[t], size);
          if (s == 15) expect_at(t, 15, ST_LOP, -1, "eight invalid in AIS");
          if (s >= 16 && s < 19) word = 16'hFFFF;
          if (s == 18) expect_at(t, 18, ST_AIS, -1, "three AIS in LOP");
          if (s == 19) word = ptr_ndf(src_off[t], size);
        end
      endcase
    end

    "alt": begin
      if (s >= 5 && s < 21 && (s % 2 == 0)) word = 16'hFFFF;
      if (s == 20) expect_at(t, 20, m_sdh ? ST_NORM : ST_LOP, src_off[t], "alternating AIS");
    end

    // One increment or decrement per tributary with k_errs bits wrong, taken
    // from the bits that are not inverted (side 0), from those that are
    // (side 1), or all but one from those that are (side 2)
    "vote": begin
      if (s == 2 || s == 8) begin
        bit       up = (t + s) % 2 == 0;
        bit [9:0] mask = (up ^ (k_side != 0)) ? D_MASK : I_MASK;
        bit [9:0] flip = '0;
        for (int b = 0; b < 10 && $countones(flip) < k_errs - (k_side == 2); b++)
        if (mask[(b+t)%10]) flip[(b+t)%10] = 1'b1;
        if (k_side == 2) flip[(t%5)*2+int'(mask[0])] = 1'b1;
        word = up ? ptr_inc(src_off[t], size) : ptr_dec(src_off[t], size);
        word = word ^ {6'b0, flip};
        if (up) src_off[t] = src_off[t] == ptr_span(size) - 1 ? 0 : src_off[t] + 1;
        else src_off[t] = src_off[t] == 0 ? ptr_span(size) - 1 : src_off[t] - 1;
        src_due[t] = 1;
      end
      if ((s == 4 || s == 10) && !(k_side == 2 && k_errs == 3 && m_vote8))
        expect_at(t, s, ST_NORM, src_off[t], "one vote");
    end

    "just", "full", "lom", "regs": ;

    "random": scenario_random(t, s, size, word);

    default: $fatal(1, "TEST FAILED: unknown test %s", test);
  endcase
endfunction

// ===========================================================================
// Random traffic
// ===========================================================================

function automatic void scenario_random(int t, int s, int size, inout bit [15:0] word);
  if (s < 0) return;
  if (rnd_burst[t] == 0 && (rnd() % 100) < 6) begin
    rnd_kind[t]  = rnd_range(0, 6);
    rnd_burst[t] = rnd_range(1, 10);
    rnd_new[t]   = rnd_range(0, ptr_span(size) - 1);
  end
  if (rnd_burst[t] != 0) begin
    rnd_burst[t]--;
    case (rnd_kind[t])
      0:       word = 16'hFFFF;
      1:       word = invalid_ptr(src_off[t], size);
      2:       word = ptr_ndf(rnd_new[t], size);
      3: begin
        src_off[t] = rnd_new[t];
        word       = ptr_norm(src_off[t], size);
      end
      4:       word = (s % 2) ? 16'hFFFF : word;
      5:       word[11:10] = ~word[11:10];
      default: word = flip_bits(word, rnd_range(1, 3));
    endcase
  end else if ((rnd() % 100) < 3) begin
    word = word ^ 16'(1 << rnd_range(0, 15));
  end
endfunction

// ===========================================================================
// Frames
// ===========================================================================

task automatic send_rows(int first, int last);
  fzo_rx_word_t word, expect_word;
  bit [3:0] lo_mask;
  for (int row = first; row < last; row++) begin
    if (row == 3) ho_frame_step(cur_frame, k_ho_just);
    for (int col = 0; col < COL_NUM; col++) begin
      cur_row = row;
      for (int w = 0; w < WORDS_COL; w++) begin
        make_word(row, col, w, word, expect_word, lo_mask);
        send_word(word, expect_word, lo_mask);
      end
    end
  end
endtask

// Path heads with p mod 3 = 0 get a stuck H4, those with p mod 3 = 1 a
// multiframe shifted by two frames, the others keep theirs.
task automatic frame_hooks(int f);
  if (test == "lom") begin
    for (int p = 0; p < STS_NUM; p++) begin
      if (f >= k_lom_from && f < k_lom_from + k_lom_len && p % 3 != 2)
        s_h4_mode[p] = (p % 3 == 0) ? 1 : 2;
      else s_h4_mode[p] = 0;
    end
    if (f == k_lom_from + 10) check_paths("stuck H4", 1);
    if (f == k_lom_from + k_lom_len + 6) check_paths("recovery of the multiframe", 0);
  end
  // Every machine is still out of multiframe here, and the first V2 after
  // the structure was applied has passed
  if (test == "regs" && f == 2) begin
    idle_cycle();
    for (int t = 0; t < 4 * TRIB_PER_STS; t++) if (trib_exists(t)) check_trib(t);
  end
  if (test == "random") begin
    for (int p = 0; p < STS_NUM; p++) begin
      ho_fail[p]  = (rnd() % 100) < 3;
      ho_state[p] = ((rnd() % 100) < 3) ? ST_AIS : 0;
    end
  end
endtask

function automatic void check_paths(string what, bit stuck_lom);
  for (int p = 0; p < STS_NUM; p++) begin
    bit lom_expected = stuck_lom && p % 3 == 0;
    if (!m_mf[p].run || head_of(p) != p) continue;
    exp_done++;
    if (m_mf[p].lom != lom_expected || (!stuck_lom && !m_mf[p].im))
      $fatal(
          1,
          "TEST FAILED: model self-check %s: path %0d IM %0d LOM %0d",
          what,
          p,
          m_mf[p].im,
          m_mf[p].lom
      );
  end
endfunction

task automatic run_test();
  bit sdh, vote8, ss_check;
  if (!$value$plusargs("just=%d", k_just_every)) k_just_every = 0;
  if (!$value$plusargs("errs=%d", k_errs)) k_errs = 0;
  if (!$value$plusargs("errs3=%d", k_errs3_pct)) k_errs3_pct = 0;
  if (!$value$plusargs("shape=%s", k_shape)) k_shape = "mix";
  if (!$value$plusargs("same=%d", k_same)) k_same = 0;
  if (!$value$plusargs("lomfrom=%d", k_lom_from)) k_lom_from = 36;
  if (!$value$plusargs("lomlen=%d", k_lom_len)) k_lom_len = 12;
  if (!$value$plusargs("host=%d", k_host)) k_host = 0;
  if (!$value$plusargs("change=%d", k_change_at)) k_change_at = -1;
  if (!$value$plusargs("resetat=%d", k_reset_at)) k_reset_at = -1;
  if (!$value$plusargs("modes=%d", k_modes)) k_modes = 0;
  if (!$value$plusargs("side=%d", k_side)) k_side = 0;
  if (!$value$plusargs("hojust=%d", k_ho_just)) k_ho_just = 0;
  if (!$value$plusargs("tu3poh=%d", k_tu3_poh)) k_tu3_poh = 0;
  k_return_at = -1;
  if (!$value$plusargs("sdh=%d", sdh)) sdh = 0;
  if (!$value$plusargs("vote=%d", vote8)) vote8 = 0;
  if (!$value$plusargs("sscheck=%d", ss_check)) ss_check = 0;
  if (!$value$plusargs("trace=%d", m_trace)) m_trace = -1;
  if (!$value$plusargs("tracepath=%d", m_trace_path)) m_trace_path = -1;
  if (!$value$plusargs("tracevotes=%d", m_trace_votes)) m_trace_votes = 0;
  k_just      = k_just_every != 0;
  exp_done    = 0;
  resets_done = 0;
  for (int t = 0; t < TRIB_MAX; t++) begin
    exp_sf[t]    = -1;
    rnd_burst[t] = 0;
    scen_off[t]  = 0;
  end
  cfg_glob.sdh = sdh;
  model_reset();
  k_vote8    = vote8;
  k_ss_check = ss_check;
  shape_structure(k_shape);
  src_init(k_same);
  wait_init();
  provision_all();
  fork
    host_thread();
  join_none
  if (test == "regs") regs_static();
  for (int f = 0; f < frames; f++) begin
    cur_frame = f;
    frame_hooks(f);
    if (f == k_reset_at) begin
      send_rows(0, 3);
      core_reset();
      send_rows(3, ROW_NUM);
    end else send_rows(0, ROW_NUM);
  end
  host_stop = 1;
  do idle_cycle(); while (host_busy);
endtask

// Justifications counted at the output against those the source sent,
// independent of the model
function automatic void check_just_counts();
  int sent = 0, missed = 0;
  for (int t = 0; t < TRIBS; t++) begin
    if (!trib_exists(t) || !src_track[t]) continue;
    sent += src_sent[t];
    if (model_just[t] != src_sent[t])
      $fatal(
          1,
          "TEST FAILED: model self-check tributary %0d: %0d justifications, %0d sent",
          t,
          model_just[t],
          src_sent[t]
      );
    if (!model_only && just_seen[t] != src_sent[t]) begin
      missed++;
      if (missed <= 10)
        $display(
            "MISMATCH tributary %0d: %0d justifications marked, %0d sent",
            t,
            just_seen[t],
            src_sent[t]
        );
    end
  end
  $display("FIGURE lpi_justifications_sent %0d", sent);
  if (missed != 0) $fatal(1, "TEST FAILED: %0d tributaries with missed or extra events", missed);
endfunction

// Core reset with words still in the pipeline. The register read in the
// first cycle after reset must be answered like any other.
task automatic core_reset();
  bit [31:0] value;
  host_pause = 1;
  host_port.get(1);
  host_port.put(1);
  quiet = latency + 8;
  rst_n <= 1'b0;
  repeat (3) idle_cycle();
  rst_n <= 1'b1;
  model_reset_state();
  reg_read(ADDR_CTRL, value);
  if (value[1:0] != 0) $fatal(1, "TEST FAILED: CTRL reads %h after reset", value);
  m_vote8    = 0;
  m_ss_check = 0;
  wait_init();
  provision_all();
  host_pause = 0;
  resets_done++;
endtask

// Checks of the register map before any traffic
task automatic regs_static();
  bit [31:0] value;
  bit err;
  int unmapped[] = '{
      'h004,
      'h0FF,
      ADDR_SLOT + STS_NUM,
      ADDR_ACTIVE + STS_NUM,
      ADDR_PATH + STS_NUM,
      ADDR_TRIB + 28,
      ADDR_TRIB + 31,
      ADDR_TRIB + 32 * STS_NUM,
      'h3FFFF
  };
  foreach (unmapped[i]) begin
    reg_access(0, unmapped[i], 0, value, err);
    if (!err) $fatal(1, "TEST FAILED: read of unmapped %h answered without err", unmapped[i]);
    exp_done++;
  end
  reg_write(ADDR_IRQ_MASK, 32'h7);
  reg_read(ADDR_IRQ_MASK, value);
  if (value != 32'h7) $fatal(1, "TEST FAILED: IRQ_MASK reads %h", value);
  reg_write(ADDR_CTRL, 32'h3);
  reg_read(ADDR_CTRL, value);
  if (value != 32'h3) $fatal(1, "TEST FAILED: CTRL reads %h", value);
  reg_write(ADDR_STATUS, 32'hFFFF_FFFF);
  reg_read(ADDR_STATUS, value);
  if (value != 0) $fatal(1, "TEST FAILED: STATUS reads %h before traffic", value);
  reg_write(ADDR_SLOT + 1, 32'hFFFF_FFFF);
  reg_read(ADDR_SLOT + 1, value);
  if (value != 32'hFFFF) $fatal(1, "TEST FAILED: SLOT reads %h", value);
  reg_read(ADDR_ACTIVE + 1, value);
  if (value != 0) $fatal(1, "TEST FAILED: ACTIVE reads %h before traffic", value);
  write_slot(1, s_slot[1]);
  write_ctrl(k_vote8, k_ss_check);
  exp_done += 6;
endtask

// Change bits, status and applied structure once the stream has stopped
task automatic regs_final();
  bit [31:0] value;
  bit        any_lom = 0;
  for (int p = 0; p < STS_NUM; p++) begin
    reg_read(ADDR_ACTIVE + p, value);
    if (value != {16'b0, m_active[p]})
      $fatal(1, "TEST FAILED: ACTIVE %0d reads %h, model %h", p, value, m_active[p]);
    if (m_mf[p].run && m_mf[p].lom && head_of(p) == p) any_lom = 1;
  end
  reg_read(ADDR_STATUS, value);
  if (value[1:0] != {1'b0, any_lom})
    $fatal(1, "TEST FAILED: STATUS reads %h, model LOM %0d", value, any_lom);
  reg_read(ADDR_IRQ_CHG, value);
  if (value[2:0] != m_irq_chg)
    $fatal(1, "TEST FAILED: IRQ_CHG reads %h, model %h", value, m_irq_chg);
  reg_write(ADDR_IRQ_MASK, 32'h7);
  @(posedge clk);
  if (irq != (m_irq_chg != 0)) $fatal(1, "TEST FAILED: irq_o %0d with IRQ_CHG %h", irq, m_irq_chg);
  reg_write(ADDR_IRQ_CHG, 32'h7);
  reg_read(ADDR_IRQ_CHG, value);
  if (value != 0) $fatal(1, "TEST FAILED: IRQ_CHG reads %h after clearing", value);
  @(posedge clk);
  if (irq) $fatal(1, "TEST FAILED: irq_o stays high after clearing");
endtask

task automatic final_checks();
  repeat (9 * STS_NUM + 20) idle_cycle();
  if (!model_only) regs_final();
  if (k_just && (test == "just" || test == "full") && resets_done == 0) check_just_counts();
  $display("FIGURE lpi_core_resets %0d", resets_done);
  $display("FIGURE lpi_tu3_poh_marks %0d", poh_marks);
  $display("FIGURE lpi_tu3_poh_on_h3 %0d", poh_h3_marks);
  if (k_tu3_poh && poh_h3_rows != 9'h1FF)
    $fatal(
        1, "TEST FAILED: rows %b of the VC-3 POH met on a TU-3 H3, all nine expected", poh_h3_rows
    );
  if (!model_only) begin
    check_clears();
    check_all_tribs();
  end
  $display("FIGURE lpi_host_reads %0d", host_reads);
  $display("FIGURE lpi_host_reads_skipped %0d", host_skipped);
  $display("FIGURE lpi_model_self_checks %0d", exp_done);
  $display("FIGURE lpi_model_inc %0d", m_inc_count);
  $display("FIGURE lpi_model_dec %0d", m_dec_count);
  $display("FIGURE lpi_model_ndf %0d", m_ndf_count);
endtask

// ===========================================================================
// Host traffic beside the stream
// ===========================================================================

bit        host_stop;
bit        host_pause;
bit        k_modes;
int        k_return_at;
bit [15:0] saved_slot0;
bit        host_busy;
int        cur_row;

task automatic host_thread();
  host_busy = 1;
  while (!host_stop) begin
    if (k_change_at >= 0 && cur_frame == k_change_at && cur_row == 6) begin
      structure_change();
      if (k_modes) mode_change(1);
      k_return_at = k_modes ? k_change_at + 8 : -1;
      k_change_at = -1;
    end else if (k_return_at >= 0 && cur_frame == k_return_at && cur_row == 6) begin
      mode_change(0);
      k_return_at = -1;
    end else if (k_host != 0 && !model_only && !host_pause && (rnd() % 100) < k_host) begin
      int t;
      do t = rnd_range(0, TRIBS - 1); while (!trib_exists(t));
      check_trib(t);
    end else @(posedge clk);
  end
  host_busy = 0;
endtask

// Slot 0 (VT) leaves the structure and returns eight frames later. The
// first AU-4 member carrying TUG-2s changes to a TU-3 for good.
task automatic mode_change(bit leave);
  int types[VT_GRP_NUM];
  for (int g = 0; g < VT_GRP_NUM; g++) types[g] = group_type(s_slot[0], g);
  if (leave) begin
    saved_slot0 = s_slot[0];
    s_slot[0]   = '0;
    write_slot(0, 16'h0);
    for (int p = GROUPS; p < STS_NUM; p++) begin
      if (mode_of(s_slot[p]) == MODE_TUG2) begin
        s_slot[p] = slot_word(MODE_TU3, types);
        src_reinit(p * TRIB_PER_STS);
        write_slot(p, s_slot[p]);
        break;
      end
    end
  end else begin
    s_slot[0] = saved_slot0;
    for (int m = 0; m < TRIB_PER_STS; m++) src_reinit(m);
    write_slot(0, s_slot[0]);
  end
endtask

// Every second VT slot changes the type of one group
task automatic structure_change();
  for (int p = 0; p < STS_NUM; p++) begin
    if (mode_of(s_slot[p]) == MODE_VT && p % 2 == 0) begin
      int g = (p / 2) % VT_GRP_NUM;
      int size = group_type(s_slot[p], g);
      size                = (size + 1) % 3;
      s_slot[p][2*g+2+:2] = 2'(size);
      for (int m = 0; m < 4; m++) src_reinit(p * TRIB_PER_STS + g * 4 + m);
      write_slot(p, s_slot[p]);
    end
  end
endtask

// ===========================================================================
// Provisioning and host checks
// ===========================================================================

task automatic write_ctrl(bit vote8, bit ss_check);
  bit [31:0] value;
  reg_write(ADDR_CTRL, {30'b0, ss_check, vote8});
  reg_read(ADDR_CTRL, value);
  if (!model_only && value != {30'b0, ss_check, vote8})
    $fatal(1, "TEST FAILED: CTRL reads %h after writing %h", value, {ss_check, vote8});
  m_vote8    = vote8;
  m_ss_check = ss_check;
endtask

task automatic write_slot(int p, bit [15:0] word);
  reg_write(ADDR_SLOT + p, {16'b0, word});
  m_slot_reg[p] = word;
endtask

task automatic provision_all();
  write_ctrl(k_vote8, k_ss_check);
  for (int p = 0; p < STS_NUM; p++) if (s_slot[p] != 0) write_slot(p, s_slot[p]);
endtask

task automatic wait_init();
  int waited = 0;
  while (init_busy) begin
    idle_cycle();
    if (++waited > 200000) $fatal(1, "TEST FAILED: init_busy_o stays high");
  end
endtask

function automatic bit [31:0] trib_word(int t);
  lp_rec_t r = m_pend[t] ? rec_init() : m_rec[t];
  return {8'(r.dec_cnt), 8'(r.inc_cnt), 2'b0, m_pend[t], 3'(r.state), 10'(r.off)};
endfunction

function automatic bit [31:0] path_word(int p);
  lp_mf_t mf = m_mf[p];
  bit own = (mode_of(
      m_active[p]
  ) == MODE_VT) || (p < GROUPS && (mode_of(
      m_active[p]
  ) == MODE_TU3 || mode_of(
      m_active[p]
  ) == MODE_TUG2));
  if (!own || !mf.run) return '0;
  return {20'b0, 4'(mf.oom), 3'(mf.seq), 1'b1, mf.lom, mf.im, 2'(mf.cur)};
endfunction

// A TRIB or PATH read is compared only when the model word did not change
// while the read was in flight, because the lane memory serves it at a cycle
// the bench does not know. The model also runs ahead of the unit's own
// read-modify-write, so a record touched shortly before the request is
// skipped as well.
localparam int TOUCH_GUARD = 64;
int host_reads;
int host_skipped;

task automatic check_trib(int t);
  bit [31:0] model_word, got;
  int p = t / TRIB_PER_STS, m = t % TRIB_PER_STS;
  longint asked = cycle;
  model_word = trib_word(t);
  reg_read(ADDR_TRIB + 32 * p + m, got);
  if (trib_word(t) != model_word || asked - m_touched[t] < TOUCH_GUARD) begin
    host_skipped++;
    return;
  end
  host_reads++;
  if (got != model_word) begin
    n_mismatch++;
    if (n_mismatch <= MISMATCH_SHOW)
      $display(
          "MISMATCH frame %0d TRIB %0d reads %h, model %h (got/expected)",
          cur_frame,
          t,
          got,
          model_word
      );
  end
endtask

task automatic check_path(int p);
  bit [31:0] model_word, got;
  model_word = path_word(p);
  reg_read(ADDR_PATH + p, got);
  if (path_word(p) != model_word) begin
    host_skipped++;
    return;
  end
  host_reads++;
  if (got != model_word) begin
    n_mismatch++;
    if (n_mismatch <= MISMATCH_SHOW)
      $display(
          "MISMATCH frame %0d PATH %0d reads %h, model %h (got/expected)",
          cur_frame,
          p,
          got,
          model_word
      );
  end
endtask

task automatic check_all_tribs();
  for (int t = 0; t < TRIBS; t++) if (trib_exists(t)) check_trib(t);
  for (int p = 0; p < STS_NUM; p++) check_path(p);
endtask

// ===========================================================================
// Clears
// ===========================================================================

int     clr_seen     [$];
longint clr_seen_time[$];

always @(posedge clk) begin
  if (rst_n && clr.valid) begin
    clr_seen.push_back(
        int'(clr.kind) * 65536 + int'(clr.slot) * 8 + (clr.kind == CLR_VTG ? int'(clr.group) : 0));
    clr_seen_time.push_back(cycle);
  end
end

// Each clear must leave within 9*STS_NUM cycles of its boundary byte, which
// the model saw when the byte entered the unit
function automatic void check_clear_times();
  bit used[$];
  foreach (clr_seen[i]) used.push_back(0);
  foreach (m_clr_log[i]) begin
    for (int k = 0; k < clr_seen.size(); k++) begin
      if (used[k] || clr_seen[k] != m_clr_log[i]) continue;
      used[k] = 1;
      if (clr_seen_time[k] < m_clr_time[i] ||
          clr_seen_time[k] - m_clr_time[i] > 9 * STS_NUM + latency)
        $fatal(
            1,
            "TEST FAILED: clear %h left %0d cycles after its boundary byte",
            clr_seen[k],
            clr_seen_time[k] - m_clr_time[i]
        );
      break;
    end
  end
endfunction

function automatic void check_clears();
  int expect_sorted[$] = m_clr_log;
  int seen_sorted  [$] = clr_seen;
  expect_sorted.sort();
  seen_sorted.sort();
  $display("FIGURE lpi_clears %0d", seen_sorted.size());
  if (expect_sorted.size() != seen_sorted.size())
    $fatal(
        1, "TEST FAILED: %0d clears posted, model %0d", seen_sorted.size(), expect_sorted.size()
    );
  foreach (expect_sorted[i])
  if (expect_sorted[i] != seen_sorted[i])
    $fatal(1, "TEST FAILED: clear %h posted, model %h", seen_sorted[i], expect_sorted[i]);
  check_clear_times();
endfunction
