// =============================================================================
// hpi_tests.svh : scenarios of the pointer interpreter testbench
// =============================================================================

bit src_dir[STS_MAX];
int rnd_burst[STS_MAX];
int rnd_kind[STS_MAX];
int rnd_new[STS_MAX];

// Knobs from plusargs
int k_errs;
int k_errs3_pct;
bit k_just;
int k_just_every;
bit k_auto;
string k_shape;
int k_lopc_slot;
int k_hold_pct;
bit hold_los[int];
bit hold_lof[int];

// ===========================================================================
// Structure shapes
// ===========================================================================

function automatic void shape_levels();
  for (int g = 0; g < GROUPS; g++) src_level[g] = LV_1;
  if (k_shape == "whole") begin
    for (int g = 0; g < GROUPS; g++) begin
      src_level[g] = (GROUPS == 64) ? LV_192C : (GROUPS == 4) ? LV_12C : LV_48C;
    end
  end else if (k_shape == "mix") begin
    for (int g = 0; g < GROUPS; g++) begin
      if (GROUPS == 64) begin
        case (g % 16)
          0, 4, 8, 12:        src_level[g] = LV_48C;
          1, 5, 2, 14:        src_level[g] = LV_12C;
          9, 3, 6, 7, 11, 15: src_level[g] = LV_3C;
          default:            src_level[g] = LV_1;
        endcase
      end else begin
        case (g % 4)
          0, 3:    src_level[g] = LV_12C;
          1:       src_level[g] = LV_3C;
          default: src_level[g] = LV_1;
        endcase
      end
    end
  end
endfunction

function automatic void shape_roles();
  for (int p = 0; p < STS_NUM; p++) begin
    int head, path;
    bit fstuff;
    role_of(p, src_level[p%GROUPS], head, src_member[p], fstuff, path);
  end
endfunction

task automatic provision_fixed();
  for (int g = 0; g < GROUPS; g++) set_fixed(g, 1, src_level[g]);
endtask

// ===========================================================================
// Offsets and justification of the sources
// ===========================================================================

function automatic int pick_offset(int p);
  case (p % 8)
    0:       return 0;
    1:       return 782;
    2:       return 1;
    3:       return 781;
    default: return rnd_range(0, 782);
  endcase
endfunction

// A new offset that neither vote can read as an increment or decrement
function automatic int new_offset(int old);
  int off, i_diff, d_diff;
  do begin
    off    = rnd_range(0, 782);
    i_diff = $countones((off ^ old) & I_MASK);
    d_diff = $countones((off ^ old) & D_MASK);
  end while (off == old || i_diff >= 3 || d_diff >= 3);
  return off;
endfunction

function automatic void src_init();
  for (int p = 0; p < STS_NUM; p++) begin
    src_off[p]      = pick_offset(p);
    src_last_adj[p] = -100;
    src_track[p]    = 1;
  end
endfunction

// A head's pointer for this frame, justifying when due
function automatic bit [15:0] src_pointer(int f, int p, bit allow_adj);
  bit [15:0] ptr;
  if (allow_adj && k_just && f >= 4 && (f - src_last_adj[p]) >= k_just_every) begin
    int errs;
    bit up;
    src_dir[p] = (src_last_adj[p] < 0) ? 1'(rnd()) : !src_dir[p];
    up         = src_dir[p];
    ptr        = up ? ptr_inc(src_off[p]) : ptr_dec(src_off[p]);
    errs       = rnd_range(0, k_errs);
    if (k_errs3_pct != 0 && (rnd() % 100) < k_errs3_pct) begin
      errs         = 3;
      src_track[p] = 0;
    end
    ptr = flip_bits(ptr, errs);
    if (up) src_off[p] = src_off[p] == 782 ? 0 : src_off[p] + 1;
    else src_off[p] = src_off[p] == 0 ? 782 : src_off[p] - 1;
    src_last_adj[p] = f;
    return ptr;
  end
  return ptr_norm(src_off[p]);
endfunction

function automatic void all_normal(int f, bit allow_adj);
  for (int p = 0; p < STS_NUM; p++) tx_ptr[p] = src_pointer(f, p, allow_adj);
  src_member_fill();
endfunction

// Out-of-range offsets are chosen so that no vote reads them as a move
function automatic bit [15:0] invalid_ptr(int p);
  int off, i_diff, d_diff;
  case (rnd() % 4)
    0: begin
      do begin
        off    = rnd_range(783, 1022);
        i_diff = $countones((off ^ src_off[p]) & I_MASK);
        d_diff = $countones((off ^ src_off[p]) & D_MASK);
      end while (i_diff >= 3 || d_diff >= 3);
      return ptr_norm(off);
    end
    1:       return {4'b0000, SS, 10'(rnd_range(0, 782))};
    2:       return {4'b1111, SS, 10'(rnd_range(0, 782))};
    default: return {4'b1010, SS, 10'(rnd_range(0, 782))};
  endcase
endfunction

// ===========================================================================
// Per-frame scenarios
// ===========================================================================

function automatic void scenario(int f);
  all_normal(f, test == "just" || test == "conc" || test == "lopc" || test == "random");
  hold_los[f] = 0;
  hold_lof[f] = 0;
  if (k_hold_pct != 0 && f > 2 && (rnd() % 100) < k_hold_pct) begin
    hold_los[f] = rnd() % 2;
    hold_lof[f] = !hold_los[f] || (rnd() % 2);
  end
  case (test)
    "sigfail": begin
      hold_lof[f] = (f >= 4 && f <= 6) || f == 12 || f == 13;
      hold_los[f] = f == 9 || f == 12;
      for (int p = 0; p < STS_NUM; p++) begin
        if ((f == 7 || f == 10 || f == 14) && p % 3 == 0) src_off[p] = new_offset(src_off[p]);
      end
      all_normal(f, 0);
      if (hold_los[f] || hold_lof[f]) begin
        for (int p = 0; p < STS_NUM; p++) tx_ptr[p] = 16'(rnd());
      end
      if (f == 5) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = src_member[p] ? ST_AISC : ST_AIS;
          exp_final[p] = -1;
        end
      end
      if (f == 6) check_expected("AIS while LOF holds the machines");
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = src_member[p] ? ST_CONC : ST_NORM;
          exp_final[p] = src_member[p] ? -1 : src_off[p];
        end
      end
    end

    "restruct": ;

    "basic": begin
      for (int p = 0; p < STS_NUM; p++) begin
        if (f == 5 && p % 3 == 0) src_off[p] = new_offset(src_off[p]);
        if (f >= 5 && p % 3 == 0) tx_ptr[p] = ptr_norm(src_off[p]);
        if (f == 5 && p % 3 == 1) rnd_new[p] = new_offset(src_off[p]);
        if ((f == 5 || f == 6) && p % 3 == 1) tx_ptr[p] = ptr_norm(rnd_new[p]);
      end
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
    end

    "just": begin
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = src_track[p] && !src_member[p] && f - src_last_adj[p] >= 3;
          exp_state[p] = ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
    end

    "ndf": begin
      for (int p = 0; p < STS_NUM; p++) begin
        case (p % 4)
          0:
          if (f == 4) begin
            src_off[p] = new_offset(src_off[p]);
            tx_ptr[p]  = ptr_ndf(src_off[p]);
          end
          1:       if (f == 4 || (f >= 6 && f < 14)) tx_ptr[p] = ptr_ndf(rnd_range(783, 1022));
          2:
          if (f == 4) begin
            src_off[p] = new_offset(src_off[p]);
            tx_ptr[p]  = ptr_ndf(src_off[p]) ^ (16'h1000 << (p % 16 / 4));
          end
          default: if (f == 4) tx_ptr[p] = {4'b0101, SS, 10'(rnd_range(0, 782))};
        endcase
      end
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = (p % 4 == 1) ? ST_LOP : ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
    end

    "lop_inv": begin
      for (int p = 0; p < STS_NUM; p++) begin
        if (p % 2 == 0 && f >= 4 && f < 12) tx_ptr[p] = invalid_ptr(p);
        if (p % 2 == 1 && f >= 4 && f < 11) tx_ptr[p] = invalid_ptr(p);
        if (p % 2 == 0 && f == 13) src_off[p] = new_offset(src_off[p]);
      end
      if (f == 12) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = (p % 2 == 0) ? ST_LOP : ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
      if (f == 15) check_expected("LOP on eight invalid pointers");
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
    end

    "lop_ndf": begin
      for (int p = 0; p < STS_NUM; p++) begin
        int runs = (p % 2 == 0) ? 8 : 7;
        if (f >= 4 && f < 4 + runs) begin
          src_off[p] = new_offset(src_off[p]);
          tx_ptr[p]  = ptr_ndf(src_off[p]);
        end
      end
      if (f == 12) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = (p % 2 == 0) ? ST_LOP : ST_NORM;
          exp_final[p] = (p % 2 == 0) ? -1 : src_off[p];
        end
      end
      if (f == 13) check_expected("LOP on eight NDF pointers");
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
    end

    "ais": begin
      for (int p = 0; p < STS_NUM; p++) begin
        case (p % 4)
          0: begin
            if (f >= 4 && f < 9) tx_ptr[p] = 16'hFFFF;
            if (f == 9) tx_ptr[p] = ptr_ndf(src_off[p]);
          end
          1: if (f == 4 || f == 5) tx_ptr[p] = 16'hFFFF;
          2: begin
            if (f >= 4 && f < 8) tx_ptr[p] = 16'hFFFF;
            if (f == 8) src_off[p] = new_offset(src_off[p]);
          end
          default: begin
            if (f >= 4 && f < 7) tx_ptr[p] = 16'hFFFF;
            if (f >= 7 && f < 15) tx_ptr[p] = invalid_ptr(p);
            if (f >= 15 && f < 18) tx_ptr[p] = 16'hFFFF;
            if (f == 18) tx_ptr[p] = ptr_ndf(src_off[p]);
          end
        endcase
      end
      if (f == 6) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = (p % 4 == 1) ? ST_NORM : ST_AIS;
          exp_final[p] = src_off[p];
        end
      end
      if (f == 7) check_expected("AIS on three AIS pointers");
      if (f == 15) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = p % 4 == 3;
          exp_state[p] = ST_LOP;
          exp_final[p] = src_off[p];
        end
      end
      if (f == 16) check_expected("LOP from AIS on eight invalid pointers");
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
    end

    "alt": begin
      for (int p = 0; p < STS_NUM; p++) begin
        if (f >= 4 && f < 20 && (f % 2 == 0)) tx_ptr[p] = 16'hFFFF;
      end
      if (f == 19) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = m_sdh ? ST_NORM : ST_LOP;
          exp_final[p] = src_off[p];
        end
      end
      if (f == 20) check_expected("alternating AIS and normal pointers");
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = ST_NORM;
          exp_final[p] = src_off[p];
        end
      end
    end

    "conc": begin
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = !src_member[p] ? ST_NORM : ST_CONC;
          exp_final[p] = !src_member[p] ? src_off[p] : -1;
        end
      end
    end

    "lopc": begin
      if (f >= 8 && f < 18) tx_ptr[k_lopc_slot] = ptr_norm(900 + (f % 3));
      if (f == 16) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = p == k_lopc_slot;
          exp_state[p] = ST_LOPC;
          exp_final[p] = -1;
        end
      end
      if (f == 17) begin
        check_expected("LOP-C on the lost indicator");
        check_group_fail(16, k_lopc_slot);
      end
      if (f == frames - 1) begin
        for (int p = 0; p < STS_NUM; p++) begin
          exp_check[p] = 1;
          exp_state[p] = !src_member[p] ? ST_NORM : ST_CONC;
          exp_final[p] = !src_member[p] ? src_off[p] : -1;
        end
      end
    end

    "random": scenario_random(f);

    default: $fatal(1, "TEST FAILED: unknown test %s", test);
  endcase
endfunction

// ===========================================================================
// Random traffic
// ===========================================================================

function automatic void scenario_random(int f);
  for (int p = 0; p < STS_NUM; p++) begin
    bit head = !src_member[p];
    if (rnd_burst[p] == 0 && (rnd() % 100) < 6) begin
      rnd_kind[p]  = rnd_range(0, 5);
      rnd_burst[p] = rnd_range(1, 10);
      rnd_new[p]   = rnd_range(0, 782);
    end
    if (rnd_burst[p] != 0) begin
      rnd_burst[p]--;
      case (rnd_kind[p])
        0:       tx_ptr[p] = 16'hFFFF;
        1:       tx_ptr[p] = invalid_ptr(p);
        2:       if (head) tx_ptr[p] = ptr_ndf(rnd_new[p]);
        3:
        if (head) begin
          src_off[p] = rnd_new[p];
          tx_ptr[p]  = ptr_norm(src_off[p]);
        end
        4:       tx_ptr[p] = (f % 2) ? 16'hFFFF : tx_ptr[p];
        default: tx_ptr[p] = flip_bits(tx_ptr[p], rnd_range(1, 3));
      endcase
    end else if ((rnd() % 100) < 3) begin
      tx_ptr[p] = tx_ptr[p] ^ 16'(1 << rnd_range(0, 15));
    end
  end
endfunction

// ===========================================================================
// Directed expectations
// ===========================================================================

// Compares the model with the scenario's own expectation, so a model fault
// cannot hide behind an agreeing design.
function automatic void check_expected(string what);
  for (int p = 0; p < STS_NUM; p++) begin
    if (!exp_check[p]) continue;
    if (m_rec[p].state != exp_state[p])
      $fatal(
          1,
          "TEST FAILED: %s: slot %0d state %0d, expected %0d",
          what,
          p,
          m_rec[p].state,
          exp_state[p]
      );
    if (exp_final[p] >= 0 && m_rec[p].off != exp_final[p])
      $fatal(
          1,
          "TEST FAILED: %s: slot %0d offset %0d, expected %0d",
          what,
          p,
          m_rec[p].off,
          exp_final[p]
      );
  end
  for (int p = 0; p < STS_MAX; p++) exp_check[p] = 0;
endfunction

function automatic void check_group_fail(int f, int slot);
  int head, path;
  bit member, fstuff;
  role_of(slot, h_level[f&(HIST-1)][slot%GROUPS], head, member, fstuff, path);
  for (int p = 0; p < STS_NUM; p++) begin
    int h2, path2;
    bit m2, s2;
    role_of(p, h_level[f&(HIST-1)][p%GROUPS], h2, m2, s2, path2);
    if (path2 == path && !h_fail[f&(HIST-1)][p])
      $fatal(1, "TEST FAILED: slot %0d of the group of slot %0d has no server fail", p, slot);
  end
endfunction

// ===========================================================================
// Stream with resets and register traffic
// ===========================================================================

task automatic core_reset(int f);
  rst_n <= 1'b0;
  repeat (3) idle_cycle();
  model_reset_state(f & (HIST - 1));
  model_config_reset();
  for (int p = 0; p < STS_MAX; p++) exp_check[p] = 0;
  rst_n <= 1'b1;
  reset_quiet = LATENCY + 2;
endtask

task automatic slot_readback(int f);
  bit [31:0] value;
  for (int n = 0; n < 8; n++) begin
    int        p = rnd_range(0, STS_NUM - 1);
    int        hi = f & (HIST - 1);
    bit [31:0] want;
    reg_read('h1000 + p, value);
    want        = '0;
    want[9:0]   = 10'(m_rec[p].off);
    want[12:10] = 3'(m_rec[p].state);
    want[15:13] = 3'(h_level[hi][p%GROUPS]);
    want[16]    = m_rec[p].member;
    want[17]    = m_rec[p].ci;
    want[18]    = h_fail[hi][p];
    if (value != want) $fatal(1, "TEST FAILED: SLOT %0d read %h, expected %h", p, value, want);
  end
endtask

task automatic run_frames(int count);
  for (int f = 0; f < count; f++) begin
    scenario(f);
    model_frame(f, hold_los[f] || hold_lof[f]);
    frm_sts.los <= hold_los[f];
    frm_sts.lof <= hold_lof[f];
    for (int row = 0; row < 9; row++) begin
      for (int col = 0; col < 90; col++) begin
        for (int w = 0; w < WORDS_COL; w++) begin
          if (col == 0 && w == 0 && row == 5) mid_frame(f);
          send_word(make_word(f, row, col, w));
        end
      end
    end
  end
  idle_cycle();
endtask

// Host actions, always in rows 5 to 8 so that they take effect next frame
task automatic mid_frame(int f);
  if (reset_frame[0] == f || reset_frame[1] == f) begin
    core_reset(f);
    fork
      begin
        bit [31:0] value;
        bit        err;
        reg_access(0, 'h0, 0, value, err);
        if (err || value != 0) $fatal(1, "TEST FAILED: CTRL after reset %h err %0d", value, err);
      end
    join_none
    return;
  end
  if (test == "random" && f > 2 && (rnd() % 4) == 0) begin
    int g = rnd_range(0, GROUPS - 1);
    int lv = rnd_range(0, 5);
    bit fx = rnd() % 2;
    bit vote = rnd() % 2;
    bit sdh = rnd() % 2;
    fork
      begin
        set_fixed(g, fx, lv);
        set_vote(vote);
      end
    join_none
    cfg_glob.sdh <= sdh;
    m_sdh = sdh;
  end
  if (k_regs && f > 3) begin
    fork
      slot_readback(f);
    join_none
  end
  if (test == "restruct" && (f == 7 || f == 13)) begin
    k_shape = (f == 7) ? "whole" : "none";
    shape_levels();
    shape_roles();
    if (!k_auto) begin
      fork
        provision_fixed();
      join_none
    end
  end
endtask

// ===========================================================================
// Register test
// ===========================================================================

task automatic regs_static();
  bit [31:0] value;
  bit        err;
  reg_read('h0, value);
  if (value != 0) $fatal(1, "TEST FAILED: CTRL reset value %h", value);
  set_vote(1);
  reg_read('h0, value);
  if (value != 1) $fatal(1, "TEST FAILED: CTRL read %h", value);
  set_vote(0);
  for (int g = 0; g < GROUPS; g++) begin
    reg_write('h40 + g, 32'(g % 16));
    reg_read('h40 + g, value);
    if (value != 32'(g % 16)) $fatal(1, "TEST FAILED: CONC %0d read %h", g, value);
    reg_write('h40 + g, 0);
  end
  foreach (unmapped[i]) begin
    reg_access(0, unmapped[i], 0, value, err);
    if (!err) $fatal(1, "TEST FAILED: read of unmapped %h without err", unmapped[i]);
    reg_access(1, unmapped[i], 32'hFFFF_FFFF, value, err);
    if (!err) $fatal(1, "TEST FAILED: write of unmapped %h without err", unmapped[i]);
  end
  reg_access(1, 'h1000, 32'hFFFF_FFFF, value, err);
  if (err) $fatal(1, "TEST FAILED: write to SLOT answered with err");
  reg_read('h2, value);
  if (value != 0) $fatal(1, "TEST FAILED: IRQ_MASK reset value %h", value);
  reg_write('h2, 3);
endtask

task automatic regs_irq();
  bit [31:0] value;
  reg_read('h1, value);
  if (value[0] != 1) $fatal(1, "TEST FAILED: IRQ_CHG %h, LOP change expected", value);
  if (value[1] != (test == "ais"))
    $fatal(1, "TEST FAILED: IRQ_CHG %h, AIS change %0d expected", value, test == "ais");
  if (!irq) $fatal(1, "TEST FAILED: irq low with an unmasked change");
  reg_read('h3, value);
  if (value[1:0] != 0) $fatal(1, "TEST FAILED: STATUS %h with every slot in NORM", value);
  reg_write('h1, 3);
  reg_read('h1, value);
  if (value != 0) $fatal(1, "TEST FAILED: IRQ_CHG %h after clear", value);
  if (irq) $fatal(1, "TEST FAILED: irq high after clear");
endtask

// ===========================================================================
// Test entry and final checks
// ===========================================================================

task automatic run_test();
  int sdh_arg;
  int vote_arg;
  int auto_arg;
  if (!$value$plusargs("errs=%d", k_errs)) k_errs = 0;
  if (!$value$plusargs("errs3=%d", k_errs3_pct)) k_errs3_pct = 0;
  if (!$value$plusargs("just=%d", k_just_every)) k_just_every = 0;
  k_just = k_just_every != 0;
  if (!$value$plusargs("shape=%s", k_shape)) k_shape = "none";
  if (!$value$plusargs("auto=%d", auto_arg)) auto_arg = 1;
  k_auto = auto_arg != 0;
  if (!$value$plusargs("sdh=%d", sdh_arg)) sdh_arg = 0;
  if (!$value$plusargs("vote=%d", vote_arg)) vote_arg = 0;
  if (!$value$plusargs("srvpct=%d", in_srv_pct)) in_srv_pct = 0;
  if (!$value$plusargs("resetat=%d", reset_frame[0])) reset_frame[0] = -1;
  if (!$value$plusargs("holdpct=%d", k_hold_pct)) k_hold_pct = 0;
  if (reset_frame[0] >= 0) reset_frame[1] = reset_frame[0] + 4;
  k_lopc_slot  = GROUPS + 4;
  cfg_glob.sdh = sdh_arg[0];
  m_sdh        = sdh_arg[0];
  for (int p = 0; p < STS_MAX; p++) begin
    rnd_burst[p] = 0;
    rnd_kind[p]  = 0;
  end

  k_regs = test == "regs";
  if (k_regs) begin
    regs_static();
    if (!$value$plusargs("scen=%s", test)) test = "basic";
  end
  set_vote(vote_arg[0]);
  shape_levels();
  shape_roles();
  if (!k_auto) provision_fixed();
  src_init();
  run_frames(frames);
  if (k_regs) regs_irq();
  if ((test == "restruct" || test == "conc") && clr_total == 0)
    $fatal(1, "TEST FAILED: the structure changed but no clear was posted");
endtask

task automatic final_checks();
  bit [31:0] value;
  check_expected("final state");
  for (int p = 0; p < STS_NUM; p++) begin
    bit [31:0] want;
    reg_read('h1000 + p, value);
    want        = '0;
    want[9:0]   = 10'(m_rec[p].off);
    want[12:10] = 3'(m_rec[p].state);
    want[15:13] = 3'(h_level[(frames-1)&(HIST-1)][p%GROUPS]);
    want[16]    = m_rec[p].member;
    want[17]    = m_rec[p].ci;
    want[18]    = h_fail[(frames-1)&(HIST-1)][p];
    if (value != want) $fatal(1, "TEST FAILED: SLOT %0d read %h, expected %h", p, value, want);
  end
endtask
