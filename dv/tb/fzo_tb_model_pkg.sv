// =============================================================================
// fzo_tb_model_pkg.sv : transaction-level reference model of the receiver
// =============================================================================

package fzo_tb_model_pkg;

  import fzo_tb_pkg::*;

  typedef enum int {
    FRM_SEARCH = 0,
    FRM_VERIFY = 1,
    FRM_SYNC   = 2
  } frm_state_e;

  // One timed input of the model
  typedef enum int {
    EV_CHECK,
    EV_TICK,
    EV_LOS
  } event_kind_e;

  class fzo_tb_event;
    event_kind_e kind;
    longint      time_cycle;
    fzo_tb_frame frame;
    bit          value;
  endclass

  // Defect and counter state visible through the registers at one instant
  typedef struct {
    bit          los;
    bit          oof;
    bit          lof;
    int unsigned oof_count;
    int unsigned lof_count;
    frm_state_e  state;
  } frm_view_t;

  // ===========================================================================
  // Framer
  // ===========================================================================

  class fzo_tb_frm_model;
    bit          sdh;
    frm_state_e  state;
    int unsigned err_count;
    bit          oof;
    bit          lof;
    bit          los;
    int unsigned oof_time;
    int unsigned if_time;
    int unsigned oof_count;
    int unsigned lof_count;
    bit          aligned;
    int unsigned sts_num;
    int unsigned frames_seen;
    bit          hit;
    bit          hit_prev;
    bit          in_frame_prev;
    bit          in_frame_prev2;

    function new(int unsigned sts_num);
      this.sts_num = sts_num;
      reset();
    endfunction

    function void reset();
      state     = FRM_SEARCH;
      err_count = 0;
      oof       = 1;
      lof       = 0;
      oof_time  = 0;
      if_time   = 0;
      oof_count = 0;
      lof_count = 0;
      aligned   = 0;
    endfunction

    // The eight checked bytes: the last four A1 and the first four A2 of row 0
    function bit pattern_ok(fzo_tb_frame f);
      for (int unsigned i = sts_num - 4; i < sts_num + 4; i++) begin
        if (f.line[i] != ((i < sts_num) ? A1_BYTE : A2_BYTE)) return 0;
      end
      return 1;
    endfunction

    // Check word of one received frame. A slipped frame is never correct at
    // the old lock but is found again by the search.
    function void check(fzo_tb_frame f, bit slipped);
      bit found = pattern_ok(f);
      frames_seen++;
      hit_prev       = hit;
      hit            = 0;
      in_frame_prev2 = in_frame_prev;
      in_frame_prev  = !oof;
      if (slipped) aligned = 0;
      case (state)
        FRM_SEARCH: begin
          if (found) begin
            state   = FRM_VERIFY;
            aligned = 1;
            hit     = 1;
          end
        end
        FRM_VERIFY: begin
          if (found && aligned) begin
            state     = FRM_SYNC;
            oof       = 0;
            err_count = 0;
          end else begin
            state = FRM_SEARCH;
          end
        end
        default: begin
          if (found && aligned) err_count = 0;
          else begin
            err_count++;
            if (err_count >= (sdh ? 5 : 4)) begin
              state = FRM_SEARCH;
              oof   = 1;
              oof_count++;
            end
          end
        end
      endcase
    endfunction

    function void tick();
      if (oof) begin
        if_time = 0;
        if (oof_time < 24) oof_time++;
        if (oof_time >= 24 && !lof) begin
          lof = 1;
          lof_count++;
        end
      end else begin
        if (!sdh) oof_time = 0;
        if (if_time < 24) if_time++;
        if (if_time >= 24) begin
          lof = 0;
          if (sdh) oof_time = 0;
        end
      end
    endfunction

    function frm_view_t view();
      frm_view_t v;
      v.los       = los;
      v.oof       = oof;
      v.lof       = lof;
      v.oof_count = oof_count;
      v.lof_count = lof_count;
      v.state     = state;
      return v;
    endfunction
  endclass

  // ===========================================================================
  // Section and line monitor
  // ===========================================================================

  class fzo_tb_soh_model;
    int unsigned sts_num;
    bit          sdh;

    // configuration as written to CFG
    int unsigned j0_mode;
    bit          m0m1_en;
    bit          tim_en;
    bit          aps_ring;
    bit          aps_1n;
    byte_t       j0_exp        [64];

    // counters as the host reads them
    int unsigned b1_viol;
    int unsigned b1_eb;
    int unsigned b2_viol;
    int unsigned b2_eb;
    int unsigned rei_viol;
    int unsigned rei_eb;
    int unsigned j0_crc_err;
    int unsigned b2_slot       [];

    // parity history
    byte_t       prev_bip;
    bit          prev_valid;
    byte_t       prev_b2       [];
    bit          prev_b2_valid;

    // K1/K2, AIS-L, RDI-L, FOP, S1
    byte_t       k1_last;
    byte_t       k2_last;
    int unsigned k1_cnt;
    int unsigned k2_cnt;
    byte_t       k1_acc;
    byte_t       k2_acc;
    bit          k2_seen3;
    int unsigned incons;
    bit          ais_l;
    bit          rdi_l;
    int unsigned ais_cnt;
    int unsigned rdi_cnt;
    bit          fop_incons;
    bit          fop_code;
    bit          fop_mode;
    byte_t       s1_last;
    int unsigned s1_cnt;
    byte_t       s1_acc;
    bit          s1_valid;

    // J0
    byte_t       j0_msg        [64];
    int          j0_index;
    bit          j0_msg_ok;
    byte_t       j0_prev       [64];
    int unsigned j0_count;
    byte_t       j0_acc        [64];
    bit          j0_valid;
    bit          j0_cr;
    bit          tim;

    function new(int unsigned sts_num);
      this.sts_num = sts_num;
      b2_slot      = new[sts_num];
      prev_b2      = new[sts_num];
      j0_index     = -1;
    endfunction

    function int unsigned idx(int unsigned row, int unsigned col, int unsigned slot);
      return row * COLS * sts_num + col * sts_num + slot;
    endfunction

    // One frame: parities, overhead acceptance and the drop-independent
    // state, with the qualifiers of the framer's in-frame history
    function void frame(fzo_tb_frame f, fzo_tb_frm_model frm);
      bit          in_frame = !frm.oof;
      bit          b1_cmp = in_frame && !frm.hit_prev && frm.frames_seen > 1;
      bit          b2_cmp = in_frame && frm.in_frame_prev && frm.in_frame_prev2;
      byte_t       bip = '0;
      byte_t       b2                                                           [];
      int unsigned errs;
      int unsigned frame_b2;
      b2 = new[sts_num];

      if (b1_cmp && prev_valid) begin
        errs = popcount8(prev_bip ^ f.plain[idx(1, 0, 0)]);
        b1_viol += errs;
        if (errs != 0) b1_eb++;
      end
      foreach (f.line[i]) bip ^= f.line[i];
      prev_bip   = bip;
      prev_valid = 1;

      for (int unsigned r = 0; r < ROWS; r++)
      for (int unsigned c = 0; c < COLS; c++) begin
        if (r < 3 && c < TOH_COLS) continue;
        for (int unsigned s = 0; s < sts_num; s++) b2[s] ^= f.plain[idx(r, c, s)];
      end
      if (b2_cmp && prev_b2_valid) begin
        frame_b2 = 0;
        for (int unsigned s = 0; s < sts_num; s++) begin
          errs = popcount8(prev_b2[s] ^ f.plain[idx(4, 0, s)]);
          b2_slot[s] += errs;
          if (b2_slot[s] > 'hFFFF) b2_slot[s] = 'hFFFF;
          frame_b2 += errs;
        end
        b2_viol += frame_b2;
        if (frame_b2 != 0) b2_eb++;
      end
      prev_b2       = b2;
      prev_b2_valid = 1;

      if (!in_frame) return;
      j0_byte(f.plain[idx(0, 2, 0)]);
      k_bytes(f.plain[idx(4, 1, 0)], f.plain[idx(4, 2, 0)]);
      s1_byte(f.plain[idx(8, 0, 0)]);
      rei(f.plain[idx(8, 1, 2*sts_num/3+1)], f.plain[idx(8, 1, 2*sts_num/3+2)]);
      tim_eval();
    endfunction

    function void rei(byte_t m0, byte_t m1);
      int unsigned count = m1;
      if (sts_num == 12 && count > 96) count = 0;
      if (m0m1_en && sts_num == 192) begin
        count = m0 * 256 + m1;
        if (count > 1536) count = 0;
      end
      rei_viol += count;
      if (count != 0) rei_eb++;
    endfunction

    function void k_bytes(byte_t k1, byte_t k2);
      int unsigned ais_need = sdh ? 3 : 5;
      k1_cnt  = (k1 == k1_last && k1_cnt > 0) ? ((k1_cnt < 3) ? k1_cnt + 1 : 3) : 1;
      k2_cnt  = (k2 == k2_last && k2_cnt > 0) ? ((k2_cnt < 3) ? k2_cnt + 1 : 3) : 1;
      k1_last = k1;
      k2_last = k2;
      if (k1_cnt == 3) k1_acc = k1;
      if (k2_cnt == 3) begin
        k2_acc   = k2;
        k2_seen3 = 1;
      end
      if (k1_cnt == 3) incons = 0;
      else if (incons < 12) incons++;

      // AIS-L and RDI-L from every frame's K2
      persist(ais_l, ais_cnt, k2[2:0] == 3'b111, ais_need);
      persist(rdi_l, rdi_cnt, k2[2:0] == 3'b110, 5);

      fop_incons = (incons == 12);
      if (aps_ring) begin
        fop_code = (k2_acc[2:0] == 3'b100 || k2_acc[2:0] == 3'b101);
        fop_mode = 0;
      end else begin
        fop_code = (k1_acc[7:4] inside {4'b0011, 4'b0101, 4'b0111, 4'b1001});
        fop_mode = k2_seen3 && (k2_acc[3] != aps_1n);
      end
    endfunction

    function bit fop();
      return fop_incons || fop_code || fop_mode;
    endfunction

    static function void persist(ref bit defect, ref int unsigned count, input bit pattern,
                                 input int unsigned need);
      if (!defect) begin
        count = pattern ? count + 1 : 0;
        if (count >= need) begin
          defect = 1;
          count  = 0;
        end
      end else begin
        count = pattern ? 0 : count + 1;
        if (count >= need) begin
          defect = 0;
          count  = 0;
        end
      end
    endfunction

    function void s1_byte(byte_t s1);
      s1_cnt  = (s1 == s1_last && s1_cnt > 0) ? ((s1_cnt < 8) ? s1_cnt + 1 : 8) : 1;
      s1_last = s1;
      if (s1_cnt == 8) begin
        s1_acc   = s1;
        s1_valid = 1;
      end
    endfunction

    // ---- J0 ------------------------------------------------------------------

    function void j0_end(bit valid, int unsigned len);
      bit same = 1;
      if (!valid) begin
        j0_count = 0;
        return;
      end
      for (int unsigned i = 0; i < len; i++) if (j0_msg[i] != j0_prev[i]) same = 0;
      if (same && j0_count > 0) j0_count = (j0_count < 3) ? j0_count + 1 : 3;
      else j0_count = 1;
      for (int unsigned i = 0; i < len; i++) j0_prev[i] = j0_msg[i];
      if (j0_count == 3) begin
        for (int unsigned i = 0; i < len; i++) j0_acc[i] = j0_msg[i];
        j0_valid = 1;
      end
    endfunction

    function void j0_byte(byte_t value);
      case (j0_mode)
        1: begin
          if (value[7]) begin
            j0_index  = 0;
            j0_msg_ok = 1;
          end else if (j0_index == 16 || j0_index < 0) begin
            j0_index  = 0;
            j0_msg_ok = 0;
          end
          j0_msg[j0_index] = value;
          j0_index++;
          if (j0_index == 16) begin
            byte_t copy   [16];
            bit    crc_ok;
            for (int i = 0; i < 16; i++) copy[i] = j0_msg[i];
            copy[0] = {copy[0][7], 7'h00};
            crc_ok  = (crc7(copy) == j0_msg[0][6:0]);
            if (j0_msg_ok && !crc_ok) j0_crc_err++;
            j0_end(j0_msg_ok && crc_ok, 16);
          end
        end
        2: begin
          if (j0_index < 0) begin
            // waiting for the first CR/LF
            if (j0_cr && value == 8'h0A) j0_index = 0;
            j0_cr = (value == 8'h0D);
            return;
          end
          j0_msg[j0_index] = value;
          if (j0_cr && value == 8'h0A) begin
            j0_end(j0_msg_ok && j0_index == 63, 64);
            j0_index  = 0;
            j0_msg_ok = 1;
            j0_cr     = 0;
            return;
          end
          j0_cr = (value == 8'h0D);
          j0_index++;
          if (j0_index == 64) begin
            j0_end(0, 64);
            j0_index  = 0;
            j0_msg_ok = 0;
          end
        end
        default: begin
          j0_msg[0] = value;
          j0_end(1, 1);
        end
      endcase
    endfunction

    function void tim_eval();
      int unsigned len = (j0_mode == 1) ? 16 : (j0_mode == 2) ? 64 : 1;
      bit          mismatch = 0;
      for (int unsigned i = 0; i < len; i++) if (j0_acc[i] != j0_exp[i]) mismatch = 1;
      tim = sdh && tim_en && j0_valid && mismatch;
    endfunction
  endclass

  // ===========================================================================
  // High-order pointer interpreter, one machine per slot
  // ===========================================================================

  typedef enum int {
    P_INIT = 0,
    P_NORM = 1,
    P_AIS  = 2,
    P_LOP  = 3,
    P_CONC = 4,
    P_AISC = 5,
    P_LOPC = 6
  } ptr_state_e;

  typedef enum int {
    IND_AIS,
    IND_NDF,
    IND_NORM,
    IND_INC,
    IND_DEC,
    IND_NEW,
    IND_INV,
    IND_CONC
  } ptr_ind_e;

  class fzo_tb_slot_model;
    ptr_state_e  state;
    int unsigned offset;
    int unsigned ais_cnt;
    int unsigned inv_cnt;
    int unsigned ndf_cnt;
    int unsigned new_cnt;
    int unsigned new_cand;
    int unsigned window;
    int unsigned valid_run;
    int unsigned ais_run;
    bit          member;
    bit          ais_seen;
    int unsigned inc_count;
    int unsigned dec_count;
    int unsigned ndf_count;

    function new();
      state = P_LOP;
    endfunction

    function void enter(ptr_state_e next);
      if (next != state) window = 0;
      state = next;
    endfunction

    function void clear_runs();
      ais_cnt = 0;
      inv_cnt = 0;
      ndf_cnt = 0;
      new_cnt = 0;
    endfunction
  endclass

  class fzo_tb_hpi_model;
    int unsigned      sts_num;
    bit               sdh;
    bit               vote8;
    fzo_tb_slot_model slot      [];
    // structure: head slot of every slot, member list per head
    int unsigned      head_of   [];
    int unsigned      size_of   [];
    // decision of the current pointer frame per head
    int               just      [];
    bit               ndf       [];
    bit               fail      [];
    // framer LOS or LOF at the frame's structure sample
    bit               line_fail;

    function new(int unsigned sts_num);
      this.sts_num = sts_num;
      slot         = new[sts_num];
      head_of      = new[sts_num];
      size_of      = new[sts_num];
      just         = new[sts_num];
      ndf          = new[sts_num];
      fail         = new[sts_num];
      foreach (slot[i]) begin
        slot[i]    = new();
        head_of[i] = i;
        size_of[i] = 1;
      end
    endfunction

    // Fixed structure of a group, members listed by the source path
    function void set_group(const ref int unsigned members[$]);
      foreach (members[i]) begin
        head_of[members[i]]     = members[0];
        size_of[members[i]]     = members.size();
        slot[members[i]].member = (i != 0);
        slot[members[i]].state  = (i != 0) ? P_LOPC : P_LOP;
      end
    endfunction

    // Structure change at the next decision. A slot that changes between head
    // and member restarts in LOP or LOPC and keeps its offset.
    function void regroup(const ref int unsigned members[$]);
      foreach (members[i]) begin
        fzo_tb_slot_model m = slot[members[i]];
        bit               now_member = (i != 0);
        head_of[members[i]] = members[0];
        size_of[members[i]] = members.size();
        if (now_member != m.member) begin
          m.member    = now_member;
          m.state     = now_member ? P_LOPC : P_LOP;
          m.window    = 0;
          m.valid_run = 0;
          m.ais_run   = 0;
          m.clear_runs();
        end
      end
    endfunction

    static function int unsigned ones10(bit [9:0] v);
      int unsigned n = 0;
      for (int k = 0; k < 10; k++) n += v[k];
      return n;
    endfunction

    function ptr_ind_e head_ind(fzo_tb_slot_model m, byte_t h1, byte_t h2);
      bit          [3:0] n = h1[7:4];
      bit          [9:0] value = {h1[1:0], h2};
      bit                ndf_on = ones10({6'b0, n ^ 4'b1001}) <= 1;
      bit                ndf_off = ones10({6'b0, n ^ 4'b0110}) <= 1;
      bit          [9:0] diff = value ^ 10'(m.offset);
      int unsigned       i_inv = ones10(diff & I_MASK);
      int unsigned       d_inv = ones10(diff & D_MASK);
      bit                inc_vote;
      bit                dec_vote;
      if (vote8) begin
        inc_vote = (i_inv + (5 - d_inv)) >= 8;
        dec_vote = (d_inv + (5 - i_inv)) >= 8;
      end else begin
        inc_vote = i_inv >= 3 && d_inv <= 2;
        dec_vote = d_inv >= 3 && i_inv <= 2;
      end
      if (h1 == 8'hFF && h2 == 8'hFF) return IND_AIS;
      if (ndf_on && value <= 782) return IND_NDF;
      if (m.state == P_NORM && ndf_off && value == m.offset) return IND_NORM;
      if (m.state == P_NORM && ndf_off && inc_vote) return IND_INC;
      if (m.state == P_NORM && ndf_off && dec_vote) return IND_DEC;
      if (ndf_off && value <= 782) return IND_NEW;
      return IND_INV;
    endfunction

    // One H1/H2 of a head or STS-1. Returns the justification (+1, -1, 0).
    function int head_step(fzo_tb_slot_model m, byte_t h1, byte_t h2, output bit ndf_event);
      ptr_ind_e    ind = head_ind(m, h1, h2);
      int unsigned value = {h1[1:0], h2};
      ptr_state_e  prior = m.state;
      int          adj = 0;
      ndf_event  = 0;
      m.ais_seen = (ind == IND_AIS);

      // consecutive counts
      m.ais_cnt  = (ind == IND_AIS) ? m.ais_cnt + 1 : 0;
      m.inv_cnt  = (ind == IND_INV || (ind == IND_NEW && m.state == P_NORM)) ? m.inv_cnt + 1 : 0;
      m.ndf_cnt  = (ind == IND_NDF) ? m.ndf_cnt + 1 : 0;
      if (ind == IND_NEW) begin
        if (m.new_cnt > 0 && value == m.new_cand) m.new_cnt++;
        else begin
          m.new_cnt  = 1;
          m.new_cand = value;
        end
      end else m.new_cnt = 0;

      case (m.state)
        P_NORM: begin
          if (ind == IND_INC) begin
            m.offset = (m.offset == 782) ? 0 : m.offset + 1;
            adj      = 1;
          end else if (ind == IND_DEC) begin
            m.offset = (m.offset == 0) ? 782 : m.offset - 1;
            adj      = -1;
          end else if (ind == IND_NDF) begin
            if (m.ndf_cnt >= 8) m.enter(P_LOP);
            else begin
              m.offset  = value;
              ndf_event = 1;
              m.inv_cnt = 0;
              m.new_cnt = 0;
            end
          end else if (ind == IND_NEW && m.new_cnt >= 3) begin
            m.offset  = value;
            m.inv_cnt = 0;
            m.new_cnt = 0;
            m.ndf_cnt = 0;
          end else if (m.inv_cnt >= 8) m.enter(P_LOP);
          else if (m.ais_cnt >= 3) m.enter(P_AIS);
        end
        P_AIS: begin
          if (ind == IND_NDF) begin
            m.offset  = value;
            ndf_event = 1;
            m.enter(P_NORM);
            m.inv_cnt = 0;
            m.new_cnt = 0;
          end else if (ind == IND_NEW && m.new_cnt >= 3) begin
            m.offset = value;
            m.enter(P_NORM);
            m.inv_cnt = 0;
            m.new_cnt = 0;
            m.ndf_cnt = 0;
          end else if (m.inv_cnt >= 8) m.enter(P_LOP);
        end
        default: begin
          if (ind == IND_NEW && m.new_cnt >= 3) begin
            m.offset = value;
            m.enter(P_NORM);
            m.inv_cnt = 0;
            m.new_cnt = 0;
            m.ndf_cnt = 0;
          end else if (m.ais_cnt >= 3) m.enter(P_AIS);
        end
      endcase
      if (m.ais_cnt >= 3 && m.state == P_AIS) m.ais_cnt = 3;

      sonet_window(m, prior, ind == IND_AIS, ind != IND_AIS && ind != IND_INV);
      if (adj > 0) m.inc_count++;
      if (adj < 0) m.dec_count++;
      if (ndf_event) m.ndf_count++;
      return adj;
    endfunction

    function void member_step(fzo_tb_slot_model m, byte_t h1, byte_t h2);
      bit         [3:0] n = h1[7:4];
      bit               ndf_on = ones10({6'b0, n ^ 4'b1001}) <= 1;
      ptr_ind_e         ind;
      ptr_state_e       prior = m.state;
      if (h1 == 8'hFF && h2 == 8'hFF) ind = IND_AIS;
      else if (ndf_on && {h1[1:0], h2} == 10'h3FF) ind = IND_CONC;
      else ind = IND_INV;
      m.ais_seen = (ind == IND_AIS);
      m.ais_cnt  = (ind == IND_AIS) ? m.ais_cnt + 1 : 0;
      m.inv_cnt  = (ind == IND_INV) ? m.inv_cnt + 1 : 0;
      m.new_cnt  = (ind == IND_CONC) ? m.new_cnt + 1 : 0;
      case (m.state)
        P_CONC: begin
          if (m.inv_cnt >= 8) m.enter(P_LOPC);
          else if (m.ais_cnt >= 3) m.enter(P_AISC);
        end
        P_AISC: begin
          if (ind == IND_CONC) m.enter(P_CONC);
          else if (m.inv_cnt >= 8) m.enter(P_LOPC);
        end
        default: begin
          if (m.new_cnt >= 3) m.enter(P_CONC);
          else if (m.ais_cnt >= 3) m.enter(P_AISC);
        end
      endcase
      sonet_window(m, prior, ind == IND_AIS, ind == IND_CONC);
    endfunction

    // Telcordia window: no three valid or three AIS pointers in eight frames
    function void sonet_window(fzo_tb_slot_model m, ptr_state_e prior, bit ais, bit valid);
      if (sdh) return;
      if (m.state != prior) begin
        m.window    = 0;
        m.valid_run = 0;
        m.ais_run   = 0;
        return;
      end
      if (m.state == P_LOP || m.state == P_LOPC) return;
      m.valid_run = valid ? m.valid_run + 1 : 0;
      m.ais_run   = ais ? m.ais_run + 1 : 0;
      if (m.valid_run >= 3 || m.ais_run >= 3) m.window = 0;
      else m.window++;
      if (m.window >= 8) begin
        m.enter(m.member ? P_LOPC : P_LOP);
        m.valid_run = 0;
        m.ais_run   = 0;
      end
    endfunction

    // A frame that finds LOS or LOF is held: heads to AIS, members to AISC,
    // counts and window cleared, offset and candidate kept, no event.
    function void hold(fzo_tb_slot_model m);
      m.state     = m.member ? P_AISC : P_AIS;
      m.window    = 0;
      m.valid_run = 0;
      m.ais_run   = 0;
      m.ais_seen  = 0;
      m.clear_runs();
    endfunction

    // H1/H2 of every slot of one frame
    function void decide(fzo_tb_frame f);
      int unsigned rb = COLS * sts_num;
      for (int unsigned s = 0; s < sts_num; s++) begin
        byte_t h1 = f.plain[3*rb+s];
        byte_t h2 = f.plain[3*rb+sts_num+s];
        if (line_fail) begin
          hold(slot[s]);
          just[s] = 0;
          ndf[s]  = 0;
        end else if (slot[s].member) member_step(slot[s], h1, h2);
        else begin
          bit ndf_event;
          just[s] = head_step(slot[s], h1, h2, ndf_event);
          ndf[s]  = ndf_event;
        end
      end
      // group server fail
      for (int unsigned s = 0; s < sts_num; s++) if (head_of[s] == s) fail[s] = 0;
      for (int unsigned s = 0; s < sts_num; s++) begin
        fzo_tb_slot_model m = slot[s];
        if (m.state inside {P_AIS, P_LOP, P_AISC, P_LOPC} || (!sdh && m.ais_seen))
          fail[head_of[s]] = 1;
      end
      if (line_fail) foreach (fail[s]) fail[s] = 1;
    endfunction
  endclass

  // ===========================================================================
  // High-order path monitor, one record per path
  // ===========================================================================

  class fzo_tb_path_model;
    int unsigned       head;
    int unsigned       size;
    int unsigned       slots       [ $];
    int unsigned       record;
    // configuration
    bit                nim;
    bit                j1_64;
    bit                tim_en;
    bit                erdi_en;
    byte_t             exp_c2;
    byte_t             exp_trace   [64];
    int unsigned       tim_ais;
    int unsigned       uneq_ais;
    int unsigned       plm_ais;
    // B3
    byte_t             sum;
    bit                sum_valid;
    bit                locked;
    byte_t             saved;
    bit                saved_valid;
    int unsigned       b3_viol;
    int unsigned       b3_blocks;
    int unsigned       b3_checks;
    // one-second NE, errored blocks in SDH or with ERDI
    int unsigned       b3_sum;
    // C2
    byte_t             c2_cand;
    int unsigned       c2_cnt;
    byte_t             c2_acc;
    bit                c2_valid;
    int unsigned       j1_zero;
    bit                uneq;
    bit                plm;
    bit                vcais;
    bit                pdi;
    // J1
    int                j1_pos;
    bit                j1_cr;
    byte_t             j1_msg      [64];
    byte_t             j1_prev     [64];
    bit                j1_prev_ok;
    int unsigned       j1_count;
    byte_t             j1_acc      [64];
    bit                j1_valid;
    bit                tim;
    int unsigned       j1_crc_err;
    // the message against the expected trace, and the accepted trace at the
    // message's positions against it
    bit                msg_diff;
    bit                acc_diff;
    // G1
    bit          [2:0] g1_cand;
    int unsigned       g1_cnt;
    bit          [2:0] g1_acc;
    bit                rdi;
    bit                rdis;
    bit                rdic;
    bit                rdip;
    int unsigned       rei_sum;

    function new(int unsigned head, int unsigned size, int unsigned record);
      this.head   = head;
      this.size   = size;
      this.record = record;
      exp_c2      = 8'h01;
      j1_pos      = -1;
    endfunction

    // Status bits 24:16, UNEQ in bit 16
    function bit [8:0] defects();
      return {rdip, rdic, rdis, rdi, pdi, vcais, tim, plm, uneq};
    endfunction
  endclass

  // Paths that leave and enter the structure at the H2 decision of one frame
  class fzo_tb_restructure;
    int unsigned      number;
    int unsigned      gone   [$];
    fzo_tb_path_model added  [$];
  endclass

  class fzo_tb_hpm_model;
    int unsigned       sts_num;
    bit                sdh;
    fzo_tb_hpi_model   hpi;
    fzo_tb_path_model  path[int unsigned];
    fzo_tb_restructure change_q                  [$];
    // pointer frame of the previous frame per head: offset and justification
    int unsigned       prev_offset[int unsigned];
    int                prev_just[int unsigned];
    bit                prev_ok[int unsigned];
    bit                prev_locked[int unsigned];

    function new(int unsigned sts_num, fzo_tb_hpi_model hpi);
      this.sts_num = sts_num;
      this.hpi     = hpi;
    endfunction

    // A path model in its initial state, not yet in the structure
    function fzo_tb_path_model make(int unsigned head, const ref int unsigned slots[$]);
      int unsigned      record = (slots.size() == 1) ? head : sts_num + head;
      fzo_tb_path_model p = new(head, slots.size(), record);
      p.slots = slots;
      return p;
    endfunction

    function fzo_tb_path_model add(int unsigned head, const ref int unsigned slots[$]);
      fzo_tb_path_model p = make(head, slots);
      path[head] = p;
      return p;
    endfunction

    // Consequent action of the correlator for one path. A mode of 1 never
    // and 2 always gives AIS-P, 0 and 3 take the default of the standard,
    // and a monitored path never gets AIS-P from TIM, UNEQ or PLM.
    static function bit ais_enabled(bit nim, int unsigned mode, bit by_default);
      if (nim) return 0;
      if (mode == 1) return 0;
      if (mode == 2) return 1;
      return by_default;
    endfunction

    function bit action(fzo_tb_path_model p);
      fzo_tb_slot_model m = hpi.slot[p.head];
      if (m.state inside {P_AIS, P_AISC, P_LOP, P_LOPC} || hpi.fail[p.head]) return 1;
      return poh_action(p);
    endfunction

    // TIM, UNEQ and PLM share of the action. It is all of the TU-3 AIS that
    // the VC-3 of a TU-3 gives through the path record of its member slot.
    function bit poh_action(fzo_tb_path_model p);
      if (p.tim && ais_enabled(p.nim, p.tim_ais, sdh)) return 1;
      if (p.uneq && ais_enabled(p.nim, p.uneq_ais, sdh)) return 1;
      if (p.plm && ais_enabled(p.nim, p.plm_ais, 1)) return 1;
      return 0;
    endfunction

    // Bytes of pointer frame positions [first, last] of one path in a frame.
    // Position -1 is H3.
    function void scan(fzo_tb_path_model p, fzo_tb_frame f, int first, int last,
                       int unsigned offset, int just, bit rows012);
      int unsigned rb = COLS * sts_num;
      for (int pos = first; pos <= last; pos++) begin
        int unsigned i;
        if (pos == -1 && just >= 0) continue;
        if (pos == 0 && just > 0) continue;
        i = (pos < 0) ? (782 + 783 - offset) % 783 : (pos + 783 - offset) % 783;
        foreach (p.slots[m]) begin
          byte_t       value;
          int unsigned at;
          if (pos < 0) at = 3 * rb + 2 * sts_num + p.slots[m];
          else if (rows012)
            at = ((pos - 522) / 87) * rb + (3 + (pos - 522) % 87) * sts_num + p.slots[m];
          else at = (3 + pos / 87) * rb + (3 + pos % 87) * sts_num + p.slots[m];
          value = f.plain[at];
          if (m == 0 && i == 0) begin
            p.saved       = p.sum;
            p.saved_valid = p.sum_valid;
            p.sum         = '0;
            p.sum_valid   = p.locked;
            j1_byte(p, value);
          end
          p.sum = p.sum ^ value;
          if (m == 0 && i % 87 == 0 && i != 0) poh(p, i / 87, value);
        end
      end
    endfunction

    function void poh(fzo_tb_path_model p, int unsigned row, byte_t value);
      case (row)
        1: begin
          if (p.saved_valid) begin
            int unsigned errs = popcount8(p.saved ^ value);
            p.b3_checks++;
            p.b3_viol += errs;
            if (errs != 0) p.b3_blocks++;
            p.b3_sum += (!sdh && !p.erdi_en) ? errs : (errs != 0);
            p.saved_valid = 0;
          end
        end
        2:       c2_byte(p, value);
        3:       g1_byte(p, value);
        default: ;
      endcase
    endfunction

    function void c2_byte(fzo_tb_path_model p, byte_t value);
      byte_t a;
      byte_t e = p.exp_c2;
      bit    mismatch;
      if (value == p.c2_cand && p.c2_cnt > 0) p.c2_cnt = (p.c2_cnt < 5) ? p.c2_cnt + 1 : 5;
      else begin
        p.c2_cand = value;
        p.c2_cnt  = 1;
      end
      if (p.c2_cnt >= 5) begin
        p.c2_acc   = p.c2_cand;
        p.c2_valid = 1;
      end
      if (!p.c2_valid) return;
      a = p.c2_acc;
      mismatch = !(a == e || a == 8'h00 || (a == 8'h01 && e != 8'h00) || (e == 8'h01 && a != 8'h00) ||
                   (a == 8'hFF && sdh) || (!sdh && a >= 8'hE1 && a <= 8'hFC));
      p.uneq = (a == 8'h00) && !(sdh && p.nim && p.j1_zero < 5);
      p.vcais = sdh && p.nim && a == 8'hFF;
      p.pdi = !sdh && a >= 8'hE1 && a <= 8'hFC;
      p.plm = mismatch && (!sdh || !p.nim);
    endfunction

    function void g1_byte(fzo_tb_path_model p, byte_t value);
      int unsigned       need = sdh ? 5 : 10;
      bit          [2:0] code = p.erdi_en ? value[3:1] : {value[3], 2'b00};
      int unsigned       rei = value[7:4];
      if (rei > 8) rei = 0;
      p.rei_sum += (!sdh && !p.erdi_en) ? rei : (rei != 0);
      if (code == p.g1_cand && p.g1_cnt > 0) p.g1_cnt = (p.g1_cnt < need) ? p.g1_cnt + 1 : need;
      else begin
        p.g1_cand = code;
        p.g1_cnt  = 1;
      end
      if (p.g1_cnt >= need) p.g1_acc = p.g1_cand;
      if (!p.erdi_en) begin
        p.rdi  = p.g1_acc[2];
        p.rdis = 0;
        p.rdic = 0;
        p.rdip = 0;
      end else begin
        p.rdi  = p.g1_acc inside {3'b100, 3'b101, 3'b111, 3'b110};
        p.rdis = p.g1_acc inside {3'b100, 3'b101, 3'b111};
        p.rdic = p.g1_acc == 3'b110;
        p.rdip = p.g1_acc == 3'b010;
      end
    endfunction

    function void j1_byte(fzo_tb_path_model p, byte_t value);
      bit          ended = 0;
      bit          ended_ok = 0;
      int unsigned len = p.j1_64 ? 64 : 16;
      p.j1_zero = (value == 8'h00) ? ((p.j1_zero < 5) ? p.j1_zero + 1 : 5) : 0;
      if (!p.j1_64) begin
        if (value[7]) begin
          if (p.j1_pos > 0) p.j1_count = 0;
          p.j1_pos = 0;
        end else if (p.j1_pos == 0 || p.j1_pos < 0) begin
          if (p.j1_pos == 0) p.j1_count = 0;
          p.j1_pos = -1;
          if (!p.tim_en) p.tim = 0;
          return;
        end
        p.j1_msg[p.j1_pos] = value;
        compare_byte(p, p.j1_pos, value);
        p.j1_pos++;
        if (p.j1_pos == 16) begin
          byte_t copy[16];
          for (int i = 0; i < 16; i++) copy[i] = p.j1_msg[i];
          copy[0]  = {copy[0][7], 7'h00};
          ended    = 1;
          ended_ok = (crc7(copy) == p.j1_msg[0][6:0]);
          p.j1_pos = 0;
          // a message with a CRC error breaks the run of equal messages
          if (!ended_ok) begin
            p.j1_crc_err++;
            p.j1_count   = 0;
            p.j1_prev_ok = 0;
          end
        end
      end else begin
        if (p.j1_pos < 0) begin
          if (p.j1_cr && value == 8'h0A) p.j1_pos = 0;
          p.j1_cr = (value == 8'h0D);
          if (!p.tim_en) p.tim = 0;
          return;
        end
        p.j1_msg[p.j1_pos] = value;
        compare_byte(p, p.j1_pos, value);
        if (p.j1_cr && value == 8'h0A) begin
          if (p.j1_pos == 63) begin
            ended    = 1;
            ended_ok = 1;
          end else p.j1_count = 0;
          p.j1_pos = 0;
          p.j1_cr  = 0;
        end else begin
          p.j1_cr = (value == 8'h0D);
          p.j1_pos++;
          if (p.j1_pos == 64) begin
            p.j1_pos   = -1;
            p.j1_count = 0;
          end
        end
      end
      if (ended && ended_ok) begin
        bit same = p.j1_prev_ok;
        for (int unsigned i = 0; i < len; i++) if (p.j1_msg[i] != p.j1_prev[i]) same = 0;
        p.j1_count = same ? p.j1_count + 1 : 1;
        for (int unsigned i = 0; i < len; i++) p.j1_prev[i] = p.j1_msg[i];
        p.j1_prev_ok = 1;
        if (p.j1_count >= 3) begin
          for (int unsigned i = 0; i < len; i++) p.j1_acc[i] = p.j1_msg[i];
          p.j1_valid = 1;
        end
      end

      // TIM is decided at the end of every message, from the message itself
      // when it is accepted there and from the accepted trace otherwise
      if (!p.tim_en) p.tim = 0;
      else if (ended && ended_ok && p.j1_count >= 3) p.tim = p.msg_diff;
      else if (ended) p.tim = p.j1_valid && p.acc_diff;
    endfunction

    // One aligned byte against the expected trace as it stands now
    function void compare_byte(fzo_tb_path_model p, int pos, byte_t value);
      if (pos == 0) begin
        p.msg_diff = 0;
        p.acc_diff = 0;
      end
      if (value != p.exp_trace[pos]) p.msg_diff = 1;
      if (p.j1_acc[pos] != p.exp_trace[pos]) p.acc_diff = 1;
    endfunction

    // One received frame: rows 0 to 2 finish the previous pointer frame, the
    // H2 decision opens the next one.
    function void frame(fzo_tb_frame f);
      foreach (path[h]) begin
        if (prev_ok.exists(h) && prev_ok[h]) begin
          path[h].locked = prev_locked[h];
          scan(path[h], f, 522, 782, prev_offset[h], prev_just[h], 1);
        end
      end
      while (change_q.size() > 0 && change_q[0].number == f.number) begin
        fzo_tb_restructure change = change_q.pop_front();
        foreach (change.gone[i]) begin
          path.delete(change.gone[i]);
          prev_ok.delete(change.gone[i]);
        end
        foreach (change.added[i]) begin
          hpi.regroup(change.added[i].slots);
          path[change.added[i].head] = change.added[i];
        end
      end
      hpi.decide(f);
      foreach (path[h]) begin
        fzo_tb_slot_model m = hpi.slot[h];
        prev_offset[h] = m.offset;
        prev_just[h]   = hpi.just[h];
        prev_ok[h]     = 1;
        // a VC begun at a J1 held through LOP or AIS gives no B3 result
        prev_locked[h] = m.state inside {P_NORM, P_CONC};
        path[h].locked = prev_locked[h];
        scan(path[h], f, -1, 521, m.offset, hpi.just[h], 0);
      end
    endfunction
  endclass

  // ===========================================================================
  // Tributary consequent action
  // ===========================================================================

  // Provisioning of a tributary record: nim, then the TIM, UNEQ and PLM choices
  typedef struct packed {
    bit [1:0] plm_ais;
    bit [1:0] uneq_ais;
    bit [1:0] tim_ais;
    bit       nim;
  } fzo_tb_trib_prov_t;

  // AIS-V (or TU-3 AIS) action that the correlator stores for a tributary
  // record. The pointer defects, server fail and INIT always give it, and
  // TIM, UNEQ and PLM give it as the record's choices say for a path
  // termination.
  function automatic bit trib_action(bit [15:0] defect, bit [6:0] prov, bit sdh);
    if (defect[fzo_pkg::DEF_LP_AIS] || defect[fzo_pkg::DEF_LP_LOP] || defect[fzo_pkg::DEF_LP_SRV] ||
        defect[fzo_pkg::DEF_LP_INIT])
      return 1;
    return trib_poh_cause(defect, prov, sdh) != 0;
  endfunction

  // Which of TIM, UNEQ and PLM (bits 0 to 2) give the action of a record
  function automatic bit [2:0] trib_poh_cause(bit [15:0] defect, bit [6:0] prov, bit sdh);
    fzo_tb_trib_prov_t       p = prov;
    bit                [2:0] cause = '0;
    cause[0] = defect[fzo_pkg::DEF_LP_TIM] && fzo_tb_hpm_model::ais_enabled(p.nim, p.tim_ais, sdh);
    cause[1] = defect[fzo_pkg::DEF_LP_UNEQ] &&
        fzo_tb_hpm_model::ais_enabled(p.nim, p.uneq_ais, sdh);
    cause[2] = defect[fzo_pkg::DEF_LP_PLM] && fzo_tb_hpm_model::ais_enabled(p.nim, p.plm_ais, 1);
    return cause;
  endfunction

  // ===========================================================================
  // Low-order pointer interpreter, one H4 machine per STS-1 and one pointer
  // machine per tributary
  // ===========================================================================

  class fzo_tb_mf_model;
    bit          run;
    bit          im;
    bit          lom;
    int unsigned seq;
    int unsigned oom;
    int          prev_h4;
    int unsigned cur_phase;
    int unsigned next_phase;
    bit          im_row0;

    function new();
      prev_h4 = -1;
    endfunction

    function bit [11:0] path_word();
      return {4'(oom > 8 ? 8 : oom), 3'(seq > 4 ? 4 : seq), run, lom, im, 2'(cur_phase)};
    endfunction
  endclass

  class fzo_tb_trib_model extends fzo_tb_slot_model;
    int unsigned range;
    byte_t       v1;
    bit          v1_im;
    bit          pend;
    // a TU-3 is interpreted at every H2 and sees no LOM
    bit          tu3;

    function new(int unsigned range);
      super.new();
      this.range = range;
      pend       = 1;
    endfunction
  endclass

  class fzo_tb_lpi_model;
    bit               sdh;
    bit               vote8;
    fzo_tb_path       path        [int unsigned];
    fzo_tb_mf_model   mf          [int unsigned];
    fzo_tb_trib_model trib        [int unsigned];
    // frame in which each tributary entered its current state
    int unsigned      changed_at  [int unsigned];
    int unsigned      frame_now;

    function void add(fzo_tb_path p);
      fzo_tb_mf_model m = new();
      path[p.head] = p;
      mf[p.head]   = m;
      p.lo_log_on  = 1;
      foreach (p.trib[k]) begin
        fzo_tb_trib_model t = new(p.trib[k].range);
        t.tu3 = (p.trib[k].kind == KIND_TU3);
        trib[p.trib[k].index] = t;
      end
    endfunction

    function ptr_ind_e ind(fzo_tb_trib_model m, byte_t v1, byte_t v2);
      bit          [3:0] n = v1[7:4];
      bit          [9:0] value = {v1[1:0], v2};
      bit                ndf_on = fzo_tb_hpi_model::ones10({6'b0, n ^ 4'b1001}) <= 1;
      bit                ndf_off = fzo_tb_hpi_model::ones10({6'b0, n ^ 4'b0110}) <= 1;
      bit          [9:0] diff = value ^ 10'(m.offset);
      int unsigned       i_inv = fzo_tb_hpi_model::ones10(diff & I_MASK);
      int unsigned       d_inv = fzo_tb_hpi_model::ones10(diff & D_MASK);
      bit                inc_vote;
      bit                dec_vote;
      if (vote8) begin
        inc_vote = (i_inv + (5 - d_inv)) >= 8;
        dec_vote = (d_inv + (5 - i_inv)) >= 8;
      end else begin
        inc_vote = i_inv >= 3 && d_inv <= 2;
        dec_vote = d_inv >= 3 && i_inv <= 2;
      end
      if (v1 == 8'hFF && v2 == 8'hFF) return IND_AIS;
      if (ndf_on && value < m.range) return IND_NDF;
      if (m.state == P_NORM && ndf_off && value == m.offset) return IND_NORM;
      if (m.state == P_NORM && ndf_off && inc_vote) return IND_INC;
      if (m.state == P_NORM && ndf_off && dec_vote) return IND_DEC;
      if (ndf_off && value < m.range) return IND_NEW;
      return IND_INV;
    endfunction

    // One interpreted V1/V2, the head rules of the high-order interpreter
    // over the tributary's own offset range
    function void step(fzo_tb_trib_model m, byte_t v1, byte_t v2);
      ptr_ind_e    i = ind(m, v1, v2);
      int unsigned value = {v1[1:0], v2};
      ptr_state_e  prior = m.state;
      m.ais_seen = (i == IND_AIS);
      m.ais_cnt  = (i == IND_AIS) ? m.ais_cnt + 1 : 0;
      m.inv_cnt  = (i == IND_INV || (i == IND_NEW && m.state == P_NORM)) ? m.inv_cnt + 1 : 0;
      m.ndf_cnt  = (i == IND_NDF) ? m.ndf_cnt + 1 : 0;
      if (i == IND_NEW) begin
        if (m.new_cnt > 0 && value == m.new_cand) m.new_cnt++;
        else begin
          m.new_cnt  = 1;
          m.new_cand = value;
        end
      end else m.new_cnt = 0;

      case (m.state)
        P_NORM: begin
          if (i == IND_INC) begin
            m.offset = (m.offset + 1) % m.range;
            m.inc_count++;
          end else if (i == IND_DEC) begin
            m.offset = (m.offset + m.range - 1) % m.range;
            m.dec_count++;
          end else if (i == IND_NDF) begin
            if (m.ndf_cnt >= 8) m.enter(P_LOP);
            else begin
              m.offset  = value;
              m.inv_cnt = 0;
              m.new_cnt = 0;
              m.ndf_count++;
            end
          end else if (i == IND_NEW && m.new_cnt >= 3) begin
            m.offset  = value;
            m.inv_cnt = 0;
            m.new_cnt = 0;
            m.ndf_cnt = 0;
          end else if (m.inv_cnt >= 8) m.enter(P_LOP);
          else if (m.ais_cnt >= 3) m.enter(P_AIS);
        end
        P_AIS: begin
          if (i == IND_NDF) begin
            m.offset = value;
            m.enter(P_NORM);
            m.inv_cnt = 0;
            m.new_cnt = 0;
            m.ndf_count++;
          end else if (i == IND_NEW && m.new_cnt >= 3) begin
            m.offset = value;
            m.enter(P_NORM);
            m.inv_cnt = 0;
            m.new_cnt = 0;
            m.ndf_cnt = 0;
          end else if (m.inv_cnt >= 8) m.enter(P_LOP);
        end
        default: begin
          if (i == IND_NEW && m.new_cnt >= 3) begin
            m.offset = value;
            m.enter(P_NORM);
            m.inv_cnt = 0;
            m.new_cnt = 0;
            m.ndf_cnt = 0;
          end else if (m.ais_cnt >= 3) m.enter(P_AIS);
        end
      endcase
      if (m.ais_cnt >= 3 && m.state == P_AIS) m.ais_cnt = 3;
      window(m, prior, i == IND_AIS, i != IND_AIS && i != IND_INV);
    endfunction

    function void window(fzo_tb_trib_model m, ptr_state_e prior, bit ais, bit valid);
      if (sdh) return;
      if (m.state != prior) begin
        m.window    = 0;
        m.valid_run = 0;
        m.ais_run   = 0;
        return;
      end
      if (m.state == P_LOP) return;
      m.valid_run = valid ? m.valid_run + 1 : 0;
      m.ais_run   = ais ? m.ais_run + 1 : 0;
      if (m.valid_run >= 3 || m.ais_run >= 3) m.window = 0;
      else m.window++;
      if (m.window >= 8) begin
        m.enter(P_LOP);
        m.valid_run = 0;
        m.ais_run   = 0;
      end
    endfunction

    // Reset value written by a pending clear
    function void clear_record(fzo_tb_trib_model m);
      m.state     = P_LOP;
      m.offset    = 0;
      m.inc_count = 0;
      m.dec_count = 0;
      m.window    = 0;
      m.valid_run = 0;
      m.ais_run   = 0;
      m.clear_runs();
      m.pend = 0;
    endfunction

    function void h4(fzo_tb_mf_model m, byte_t value);
      int unsigned v = value[1:0];
      bit          in_seq = (m.prev_h4 >= 0 && v == (m.prev_h4 + 1) % 4);
      m.seq     = in_seq ? m.seq + 1 : 1;
      m.prev_h4 = v;
      if (m.im) begin
        if (!in_seq) begin
          m.im  = 0;
          m.oom = 1;
        end
      end else begin
        m.oom++;
        if (m.seq >= 4) begin
          m.im  = 1;
          m.lom = 0;
          m.oom = 0;
        end else if (m.oom >= 8) m.lom = 1;
      end
      m.next_phase = m.im ? v : (m.cur_phase + 1) % 4;
    endfunction

    // One logged byte of STS-1 h
    function void event_in(int unsigned h, fzo_tb_lo_event e, int unsigned number);
      fzo_tb_mf_model   m = mf[h];
      fzo_tb_trib_model t;
      ptr_state_e       prior_state;
      if (e.key == LO_EV_GROUP) begin
        restructure(h, e.value);
      end else if (e.key == LO_EV_SPE) begin
        if (!m.run) begin
          m.run        = 1;
          m.next_phase = 0;
        end
        m.cur_phase = m.next_phase;
        m.im_row0   = m.im;
      end else if (e.key == LO_EV_H4) begin
        if (m.run) h4(m, e.value);
      end else if (e.vbyte && trib.exists(e.index) && trib[e.index].tu3) begin
        // TU-3 H1 and H2 of every frame, logged with their row as phase
        t           = trib[e.index];
        prior_state = t.state;
        if (e.phase == 0) t.v1 = e.value;
        else if (t.pend) clear_record(t);
        else step(t, t.v1, e.value);
        if (t.state != prior_state) changed_at[e.index] = number;
      end else if (m.run && e.vbyte) begin
        t           = trib[e.index];
        prior_state = t.state;
        if (m.cur_phase == 0) begin
          t.v1    = e.value;
          t.v1_im = m.im;
        end else if (m.cur_phase == 1) begin
          if (t.pend) clear_record(t);
          else if (m.im && t.v1_im) step(t, t.v1, e.value);
        end
        if (t.state != prior_state) changed_at[e.index] = number;
      end
    endfunction

    // Tributaries of a VT group that changed type start again with a
    // pending clear, and a member that left the group is dropped.
    function void restructure(int unsigned h, int unsigned g);
      // a TUG-3 of an AU-4 changed content: all its tributaries start again
      if (g >= 'h80) begin
        int unsigned k = g % 4;
        int unsigned base = TRIBS_PER_SLOT * path[h].slot[k];
        for (int unsigned key = 0; key < TRIBS_PER_SLOT; key++) begin
          trib.delete(base + key);
          changed_at.delete(base + key);
          if (path[h].trib.exists(TRIBS_PER_SLOT * k + key)) begin
            fzo_tb_trib_model t = new(path[h].trib[TRIBS_PER_SLOT*k+key].range);
            t.tu3 = (path[h].trib[TRIBS_PER_SLOT*k+key].kind == KIND_TU3);
            trib[base+key] = t;
          end
        end
        return;
      end
      for (int unsigned m = 0; m < 4; m++) begin
        int unsigned index = TRIBS_PER_SLOT * h + 4 * g + m;
        trib.delete(index);
        changed_at.delete(index);
        if (path[h].trib.exists(4 * g + m)) begin
          fzo_tb_trib_model t = new(path[h].trib[4*g+m].range);
          trib[index] = t;
        end
      end
    endfunction

    // Every logged byte of the VT-structured STS-1s sent up to a frame
    function void frame(int unsigned number);
      frame_now = number;
      foreach (path[h]) begin
        fzo_tb_path p = path[h];
        while (p.lo_log.size() > 0 && p.lo_log[0].frame <= int'(number))
          event_in(h, p.lo_log.pop_front(), number);
      end
    endfunction

    function bit [31:0] trib_word(int unsigned index);
      fzo_tb_trib_model t = trib[index];
      return {8'(t.dec_count), 8'(t.inc_count), 2'b0, 1'b0, 3'(t.state), 10'(t.offset)};
    endfunction
  endclass

endpackage
