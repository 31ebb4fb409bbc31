// =============================================================================
// fzo_tb_tx_pkg.sv : add-bus source and transmit register map
// =============================================================================

package fzo_tb_tx_pkg;

  import fzo_tb_pkg::*;
  import fzo_tb_model_pkg::*;
  import fzo_tb_env_pkg::*;
  import fzo_tb_far_pkg::*;

  localparam int unsigned ADD_LAT = 2;

  // transmit unit and its sub-windows
  localparam bit [3:0] U_TX = 4'd9;
  localparam int unsigned TX_HPTR = 'h00000;
  localparam int unsigned TX_HPI = 'h08000;
  localparam int unsigned TX_LPI = 'h10000;
  localparam int unsigned TX_HPOH = 'h18000;
  localparam int unsigned TX_TOH = 'h20000;
  localparam int unsigned TX_LPG = 'h28000;

  // pointer generator and add front
  localparam int unsigned TX_STATUS = 'h000;
  localparam int unsigned TX_ADD_MISS = 'h003;
  localparam int unsigned TX_ADD_EXTRA = 'h004;
  localparam int unsigned TX_MARK_COUNT = 'h005;
  localparam int unsigned TX_FORCE_AIS = 'h040;
  localparam int unsigned TX_FORCE_UNEQ = 'h048;
  localparam int unsigned TX_PJC = 'h2000;

  // low-order generator
  localparam int unsigned LPG_MARK_COUNT = 'h003;
  localparam int unsigned LPG_TRIB = 'h4000;
  localparam bit [31:0] LPG_TERM = 32'h1;
  localparam bit [31:0] LPG_FORCE_AIS = 32'h2;
  localparam bit [31:0] LPG_FORCE_UNEQ = 32'h4;

  // path overhead
  localparam int unsigned HPOH_CFG = 'h0400;
  localparam int unsigned HPOH_TRACE = 'h1000;

  // transport overhead
  localparam int unsigned TOH_CFG = 'h000;
  localparam int unsigned TOH_APS = 'h001;
  localparam int unsigned TOH_S1 = 'h002;
  localparam int unsigned TOH_STATUS = 'h003;
  localparam int unsigned TOH_J0 = 'h1000;
  localparam int unsigned TOH_CFG_AIS_L = 1;
  localparam int unsigned TOH_CFG_RDI_L = 2;

  // Add-bus bundle, set by tb_top
  virtual fzo_tb_if tx_vif;

  // ===========================================================================
  // SPE collector on the add stream, by the SPE and J1 marks
  // ===========================================================================

  class fzo_tb_spe_collector;
    int unsigned   sts_num;
    int unsigned   slot_head                 [];
    int unsigned   size[int unsigned];
    byte_t         bytes[int unsigned]          [$];
    bit            collecting[int unsigned];
    int            start_frame[int unsigned];
    longint        count[int unsigned];
    fzo_tb_far_end far_end;

    function new(int unsigned sts_num, fzo_tb_far_end far_end);
      this.sts_num = sts_num;
      this.far_end = far_end;
      slot_head    = new[sts_num];
      foreach (slot_head[i]) slot_head[i] = 'hFFFF;
    endfunction

    function void add_path(int unsigned head, const ref int unsigned slots[$]);
      foreach (slots[i]) slot_head[slots[i]] = head;
      size[head]       = slots.size();
      collecting[head] = 0;
      count[head]      = 0;
      bytes[head].delete();
    endfunction

    // frame is the pointer frame of the byte, one less than the add frame in
    // rows 0 to 2
    function void feed(byte_t value, int unsigned slot, bit spe, bit j1, int frame);
      int unsigned h = slot_head[slot];
      if (h == 'hFFFF || !spe) return;
      if (j1 && slot == h) begin
        bytes[h].delete();
        collecting[h]  = 1;
        start_frame[h] = frame;
      end
      if (!collecting[h]) return;
      bytes[h].push_back(value);
      if (bytes[h].size() == SPE_POS * size[h]) begin
        fzo_tb_spe spe_rec = new();
        spe_rec.data = new[bytes[h].size()];
        foreach (spe_rec.data[i]) spe_rec.data[i] = bytes[h][i];
        spe_rec.frame  = start_frame[h];
        spe_rec.number = count[h]++;
        if (far_end.path.exists(h)) begin
          far_end.path[h].ref_q.push_back(spe_rec);
          if (far_end.path[h].ref_q.size() > 24) void'(far_end.path[h].ref_q.pop_front());
        end
        bytes[h].delete();
        collecting[h] = 0;
      end
    endfunction
  endclass

  // ===========================================================================
  // TUG-3 structures of an AU-4 on the add bus
  // ===========================================================================

  // One TU-3: its pointer word in TUG-3 column 1 and its VC-3 laid into the
  // 765 positions from the byte after H3
  class fzo_tb_tu3_src;
    int unsigned   slot;
    int unsigned   ptr;
    just_e         just_next;
    int            ndf_next;
    bit            ais;
    byte_t         c2;
    byte_t         trace     [$];
    int unsigned   trace_index;

    byte_t         bip_prev;
    byte_t         tail      [$];
    byte_t         rest      [];
    int unsigned   vc_num;
    fzo_tb_far_tu3 far;

    function new(int unsigned slot, int unsigned ptr, fzo_tb_far_tu3 far);
      byte_t text[16];
      this.slot = slot;
      this.ptr  = ptr;
      this.far  = far;
      ndf_next  = -1;
      just_next = JUST_NONE;
      c2        = 8'h02;
      make_trace16($sformatf("TU-3 SLOT %0d", slot), text);
      foreach (text[i]) trace.push_back(text[i]);
      rest = new[TU3_POS - TU3_REST];
    endfunction

    // One VC-3 of 9 rows of 85 columns, POH in column 0
    function void make_vc(int unsigned frame);
      fzo_tb_spe vc = new();
      vc.data = new[TU3_POS];
      foreach (vc.data[i]) vc.data[i] = byte_t'($urandom);
      for (int unsigned r = 0; r < ROWS; r++) vc.data[r*TU3_COLS] = 8'h00;
      vc.data[0]          = trace[trace_index];
      vc.data[TU3_COLS]   = bip_prev;
      vc.data[2*TU3_COLS] = c2;
      trace_index         = (trace_index + 1) % trace.size();
      bip_prev            = bip8(vc.data, 0, TU3_POS);
      vc.frame            = frame;
      vc.number           = vc_num++;
      foreach (vc.data[i]) tail.push_back(vc.data[i]);
      if (far != null) begin
        far.ref_q.push_back(vc);
        if (far.ref_q.size() > 24) void'(far.ref_q.pop_front());
      end
    endfunction

    // TUG-3 columns 0 to 85 of VC-4 number frame. Rows 0 and 1 end the
    // pointer frame before, and the pointer frame of this H1/H2 starts at H3.
    function void fill(ref byte_t cols[ROWS][TUG3_COLS], input int unsigned frame);
      bit    [15:0] word;
      byte_t        pos  [TU3_POS + 1];
      int           j1;
      int           first;
      if (ais) word = AIS_WORD;
      else if (ndf_next >= 0) word = {NDF_ON, 2'b10, 10'(ndf_next)};
      else if (just_next == JUST_INC) word = {NDF_OFF, 2'b10, 10'(ptr) ^ I_MASK};
      else if (just_next == JUST_DEC) word = {NDF_OFF, 2'b10, 10'(ptr) ^ D_MASK};
      else word = {NDF_OFF, 2'b10, 10'(ptr)};
      for (int unsigned r = 0; r < ROWS; r++) cols[r][0] = 8'h00;
      cols[0][0] = word[15:8];
      cols[1][0] = word[7:0];
      for (int unsigned k = TU3_REST; k < TU3_POS; k++)
      cols[tu3_row(k)][1+k%TU3_COLS] = rest[k-TU3_REST];

      foreach (pos[i]) pos[i] = 8'h00;
      if (ais) begin
        foreach (pos[i]) pos[i] = 8'hFF;
        tail.delete();
      end else begin
        if (just_next != JUST_NONE && ndf_next < 0 && (ptr == 0 || ptr >= TU3_POS - 1))
          $fatal(1, "TEST FAILED: TU-3 justification at pointer edge %0d", ptr);
        j1 = (ndf_next >= 0) ? ndf_next : (just_next == JUST_INC) ? ptr + 1 :
             (just_next == JUST_DEC) ? int'(ptr) - 1 : ptr;
        first = (ndf_next >= 0) ? 0 : (just_next == JUST_DEC) ? -1 : (just_next == JUST_INC) ? 1 : 0;
        for (int k = first; k < int'(TU3_POS); k++) begin
          if (k == j1) begin
            tail.delete();
            make_vc(frame);
          end
          pos[k+1] = (tail.size() > 0) ? tail.pop_front() : 8'h00;
        end
        ptr = j1;
      end
      cols[2][0] = pos[0];
      for (int unsigned k = 0; k < TU3_REST; k++) cols[tu3_row(k)][1+k%TU3_COLS] = pos[k+1];
      for (int unsigned k = TU3_REST; k < TU3_POS; k++) rest[k-TU3_REST] = pos[k+1];
      just_next = JUST_NONE;
      ndf_next  = -1;
    endfunction
  endclass

  // An AU-4 (STS-3c) of TUG-3s under a fixed pointer below 522, so that each
  // VC-4 lies in rows 3 to 8 of its own frame and rows 0 to 8 of the next.
  // The line source keeps the pointer and the marks, and this class writes
  // every SPE byte over the source's.
  class fzo_tb_au4_src;
    int unsigned   sts_num;
    fzo_tb_path    path;
    int unsigned   kind      [3];
    fzo_tb_tu3_src tu3       [3];
    fzo_tb_trib    trib      [3] [int unsigned];
    int            col_trib  [3] [SPE_COLS];
    int unsigned   col_v     [3] [SPE_COLS];
    int unsigned   vc4_num;
    byte_t         bip_prev;
    byte_t         put_now[int unsigned];
    byte_t         put_next[int unsigned];
    bit            v1_now[int unsigned];
    bit            v1_next[int unsigned];

    function new(int unsigned sts_num, fzo_tb_path path);
      this.sts_num = sts_num;
      this.path    = path;
      if (path.size != 3 || path.ptr >= ROW3_POS)
        $fatal(1, "TEST FAILED: AU-4 of TUG-3s needs three slots and a pointer below 522");
    endfunction

    function fzo_tb_tu3_src set_tu3(int unsigned member, int unsigned ptr, fzo_tb_far_tu3 far);
      kind[member] = 1;
      tu3[member]  = new(path.slot[member], ptr, far);
      return tu3[member];
    endfunction

    // Seven TUG-2s of the given types in TUG-3 columns 3 to 86
    function void set_tug2(int unsigned member, const ref int unsigned types[VT_GROUPS],
                           input int unsigned ptr_base);
      kind[member] = 2;
      trib[member].delete();
      for (int unsigned g = 0; g < VT_GROUPS; g++)
      for (int unsigned m = 0; m < trib_members(types[g]); m++) begin
        int unsigned key = 4 * g + m;
        fzo_tb_trib  t = new(TRIBS_PER_SLOT * path.slot[member] + key, types[g], 0);
        t.ptr     = (ptr_base + 3 * key) % t.range;
        t.ptr_old = t.ptr;
        trib[member][key] = t;
      end
      for (int c = 0; c < int'(SPE_COLS); c++) begin
        int          k = c - 3;
        int unsigned g, j;
        col_trib[member][c] = -1;
        col_v[member][c]    = 0;
        if (k < 0) continue;
        g = k % 7;
        j = k / 7;
        case (types[g])
          0: begin
            col_trib[member][c] = 4 * g + j % 4;
            col_v[member][c]    = j / 4;
          end
          1: begin
            col_trib[member][c] = 4 * g + j % 3;
            col_v[member][c]    = j / 3;
          end
          2: begin
            col_trib[member][c] = 4 * g;
            col_v[member][c]    = j;
          end
          default: ;
        endcase
      end
    endfunction

    // SLOT word of the low-order interpreter for member m
    function bit [31:0] slot_word(int unsigned member);
      bit [31:0] word = '0;
      word[1:0] = (kind[member] == 1) ? 2'd2 : 2'd3;
      if (kind[member] == 2)
        for (int unsigned g = 0; g < VT_GROUPS; g++) begin
          int unsigned type_code = 3;
          foreach (trib[member][k]) if (k / 4 == g) type_code = trib[member][k].kind;
          word[2*g+2+:2] = 2'(type_code);
        end
      return word;
    endfunction

    // Frame index of VC-4 row r, SPE column c and member m, in this frame
    // (next 0) or the next (next 1)
    function int unsigned place(int unsigned r, int unsigned c, int unsigned m, output bit next);
      int unsigned offset = path.ptr + r * SPE_COLS + c;
      int unsigned slot = path.slot[m];
      if (offset >= SPE_POS) begin
        next = 1;
        offset -= SPE_POS;
        return (3 + offset / SPE_COLS) * COLS * sts_num + (3 + offset % SPE_COLS) * sts_num + slot;
      end
      if (offset < ROW3_POS) begin
        next = 0;
        return (3 + offset / SPE_COLS) * COLS * sts_num + (3 + offset % SPE_COLS) * sts_num + slot;
      end
      next = 1;
      offset -= ROW3_POS;
      return (offset / SPE_COLS) * COLS * sts_num + (3 + offset % SPE_COLS) * sts_num + slot;
    endfunction

    // VC-4 number frame into this frame and the next, then this frame's
    // bytes and V1 marks over the line source's
    function void build(ref byte_t frame[], ref bit v1_mark[], input int unsigned number);
      byte_t       vc4      [];
      int unsigned phase = vc4_num % 4;
      int unsigned row = 3 * SPE_COLS;
      vc4 = new[SPE_POS * 3];
      foreach (vc4[i]) vc4[i] = 8'h00;

      for (int unsigned m = 0; m < 3; m++) begin
        byte_t cols[ROWS][TUG3_COLS];
        for (int unsigned r = 0; r < ROWS; r++)
        for (int unsigned j = 0; j < TUG3_COLS; j++) cols[r][j] = 8'h00;
        if (kind[m] == 1) tu3[m].fill(cols, number);
        if (kind[m] == 2) begin
          // null pointer indication
          cols[0][0] = 8'h9B;
          cols[1][0] = 8'hE0;
          for (int unsigned r = 0; r < ROWS; r++)
          for (int unsigned c = 3; c < SPE_COLS; c++) begin
            fzo_tb_trib t;
            if (col_trib[m][c] < 0) continue;
            t = trib[m][col_trib[m][c]];
            cols[r][c-1] = t.next_byte(phase, r, col_v[m][c]);
          end
        end
        for (int unsigned r = 0; r < ROWS; r++)
        for (int unsigned j = 0; j < TUG3_COLS; j++) vc4[r*row+(j+1)*3+m] = cols[r][j];
      end

      // path overhead, H4 giving the phase of the next VC-4
      vc4[0]     = 8'h01;
      vc4[row]   = bip_prev;
      vc4[2*row] = 8'h02;
      vc4[5*row] = {6'b111111, 2'((phase + 1) % 4)};
      bip_prev   = bip8(vc4, 0, vc4.size());
      vc4_num++;

      for (int unsigned r = 0; r < ROWS; r++)
      for (int unsigned c = 0; c < SPE_COLS; c++)
      for (int unsigned m = 0; m < 3; m++) begin
        bit          next;
        int unsigned at = place(r, c, m, next);
        bit          v1 = (phase == 0 && r == 0 && kind[m] == 2 && col_trib[m][c] >= 0 &&
                           col_v[m][c] == 0);
        if (next) begin
          put_next[at] = vc4[r*row+c*3+m];
          if (v1) v1_next[at] = 1;
        end else begin
          put_now[at] = vc4[r*row+c*3+m];
          if (v1) v1_now[at] = 1;
        end
      end
      foreach (put_now[at]) frame[at] = put_now[at];
      foreach (v1_now[at]) v1_mark[at] = 1;
      put_now = put_next;
      v1_now  = v1_next;
      put_next.delete();
      v1_next.delete();
    endfunction
  endclass

  // ===========================================================================
  // Add-bus source
  // ===========================================================================

  class fzo_tb_add_src;
    int unsigned                sts_num;
    int unsigned                frame_bytes;
    int unsigned                row_bytes;
    fzo_tb_line_src             gen;
    fzo_tb_spe_collector        collector;
    fzo_tb_far_end              far_end;

    // drop-to-add loopback: the add word w of a frame is the drop word w of
    // the frame before
    bit                         from_drop;
    bit                  [43:0] drop_buf                             [ 2] [];
    int unsigned                drop_sel;
    int unsigned                drop_word;
    bit                         drop_framed;
    int unsigned                read_sel;

    // frame being sent
    byte_t                      frame                                [];
    bit                         spe_mark                             [];
    bit                         j1_mark                              [];
    bit                         v1_mark                              [];
    int unsigned                word;
    int unsigned                frames;
    bit                         framed;
    int                         prev_j1[int unsigned];
    bit                         prev_ais[int unsigned];

    // V1 marks of VT-structured paths: SPE byte index of the next byte, the
    // SPE's phase, and the marks that fall into rows 0 to 2 of the next frame
    int                         v1_index[int unsigned];
    bit                         v1_phase0[int unsigned];
    int unsigned                h4_before[int unsigned];
    int unsigned                v1_next                              [$];

    // pointer words as sent, by add frame and head
    bit                  [15:0] sent_ptr[int unsigned][int unsigned];

    // AU-4s of TUG-3s, by head
    fzo_tb_au4_src              au4[int unsigned];

    // overhead add ports
    int unsigned                dcc_count                            [16];
    int unsigned                ow_count                             [ 4];

    function new(int unsigned sts_num, bit sdh, fzo_tb_far_end far_end);
      this.sts_num      = sts_num;
      this.far_end      = far_end;
      row_bytes         = COLS * sts_num;
      frame_bytes       = ROWS * row_bytes;
      gen               = new(sts_num, sdh);
      gen.random_dcc    = 0;
      gen.protect_frame = 1;
      collector         = new(sts_num, far_end);
      foreach (drop_buf[b]) drop_buf[b] = new[frame_bytes / 4];
    endfunction

    function fzo_tb_path add_path(int unsigned head, int unsigned size, int unsigned ptr);
      fzo_tb_path p = gen.add_path(head, size, ptr);
      collector.add_path(head, p.slot);
      void'(far_end.add_path(head, p.slot));
      return p;
    endfunction

    // ---- own frames ----------------------------------------------------------------

    // SPE and J1 marks of one built frame. Rows 0 to 2 belong to the pointer
    // period of the frame before.
    function void make_marks(fzo_tb_frame rec);
      spe_mark = new[frame_bytes];
      j1_mark  = new[frame_bytes];
      foreach (gen.path[h]) begin
        fzo_tb_path p = gen.path[h];
        int         j1 = rec.j1_pos.exists(h) ? rec.j1_pos[h] : -1;
        foreach (p.slot[m]) begin
          int unsigned s = p.slot[m];
          if (prev_ais.exists(h) && !prev_ais[h])
            for (int unsigned r = 0; r < 3; r++)
            for (int unsigned c = TOH_COLS; c < COLS; c++) spe_mark[gen.idx(r, c, s)] = 1;
          if (!rec.ais[h]) begin
            for (int unsigned r = 3; r < ROWS; r++)
            for (int unsigned c = TOH_COLS; c < COLS; c++) spe_mark[gen.idx(r, c, s)] = 1;
            if (rec.just[h] == JUST_INC) spe_mark[gen.idx(3, 3, s)] = 0;
            if (rec.just[h] == JUST_DEC) spe_mark[gen.idx(3, 2, s)] = 1;
          end
        end
        if (prev_ais.exists(h) && !prev_ais[h] && prev_j1[h] >= int'(ROW3_POS)) begin
          int k = prev_j1[h] - ROW3_POS;
          j1_mark[gen.idx(k/SPE_COLS, 3+k%SPE_COLS, h)] = 1;
        end
        if (j1 >= 0 && j1 < int'(ROW3_POS)) j1_mark[gen.idx(3+j1/SPE_COLS, 3+j1%SPE_COLS, h)] = 1;
        prev_j1[h]  = j1;
        prev_ais[h] = rec.ais[h];
      end
      make_v1_marks(rec);
    endfunction

    // V1 bytes are row 0 of a phase-0 SPE in the VT columns. The SPE's
    // bytes are laid out in the period the same way fill_period does it.
    function void make_v1_marks(fzo_tb_frame rec);
      v1_mark = new[frame_bytes];
      foreach (v1_next[i]) v1_mark[v1_next[i]] = 1;
      v1_next.delete();
      foreach (gen.path[h]) begin
        fzo_tb_path p = gen.path[h];
        int         first;
        if (!p.lo_vt) continue;
        if (!v1_index.exists(h)) v1_index[h] = -1;
        if (rec.ais[h]) begin
          v1_index[h] = -1;
          continue;
        end
        first = (rec.just[h] == JUST_DEC) ? -1 : (rec.just[h] == JUST_INC) ? 1 : 0;
        for (int o = first; o < int'(SPE_POS); o++) begin
          int i;
          if (o == rec.j1_pos[h]) begin
            v1_index[h]  = 0;
            v1_phase0[h] = ((h4_before[h] + 3) % 4 == 0);
          end
          i = v1_index[h];
          if (i < 0) continue;
          if (v1_phase0[h] && i > 0 && p.col_trib[i] >= 0 && p.col_v[i] == 0) begin
            if (o < 0) v1_mark[gen.idx(3, 2, h)] = 1;
            else if (o < int'(ROW3_POS)) v1_mark[gen.idx(3+o/SPE_COLS, 3+o%SPE_COLS, h)] = 1;
            else v1_next.push_back(gen.idx((o - ROW3_POS) / SPE_COLS, 3 + (o - ROW3_POS) % SPE_COLS, h));
          end
          v1_index[h] = (i + 1 < int'(SPE_COLS)) ? i + 1 : -1;
        end
      end
    endfunction

    function void next_frame();
      fzo_tb_frame rec = new();
      rec.number = frames;
      if (gen.plan != null) gen.plan.frame_plan(gen, frames);
      foreach (gen.path[h]) h4_before[h] = gen.path[h].h4_count;
      gen.build(rec);
      frame = rec.plain;
      make_marks(rec);
      foreach (au4[h]) au4[h].build(frame, v1_mark, frames);
    endfunction

    // ---- drop bus capture ----------------------------------------------------------

    function void drop_sample(bit fs, bit [31:0] data, bit [3:0] spe, bit [3:0] j1, bit [3:0] v1);
      if (fs) begin
        drop_sel    = 1 - drop_sel;
        drop_word   = 0;
        drop_framed = 1;
      end
      if (!drop_framed || drop_word >= frame_bytes / 4) return;
      drop_buf[drop_sel][drop_word++] = {data, spe, j1, v1};
    endfunction

    // ---- one add word --------------------------------------------------------------

    function void next_word(bit fs, output bit [31:0] data, output bit [3:0] spe,
                            output bit [3:0] j1, output bit [3:0] v1);
      data = '0;
      spe  = '0;
      j1   = '0;
      v1   = '0;
      if (fs) begin
        if (framed) frames++;
        framed   = 1;
        word     = 0;
        read_sel = drop_sel;
        if (!from_drop) next_frame();
      end
      if (!framed || word >= frame_bytes / 4) return;
      if (from_drop) {data, spe, j1, v1} = drop_buf[read_sel][word];
      else
        for (int b = 0; b < 4; b++) begin
          data[31-8*b-:8] = frame[4*word+b];
          spe[3-b]        = spe_mark[4*word+b];
          j1[3-b]         = j1_mark[4*word+b];
          v1[3-b]         = v1_mark[4*word+b];
        end
      for (int b = 0; b < 4; b++) begin
        int unsigned at = 4 * word + b;
        int unsigned slot = at % sts_num;
        int unsigned row = at / row_bytes;
        int unsigned col = (at % row_bytes) / sts_num;
        collector.feed(data[31-8*b-:8], slot, spe[3-b], j1[3-b], int'(frames) - (row < 3));
        if (row == 3 && col < 2 && collector.slot_head[slot] == slot) begin
          if (col == 0) sent_ptr[frames][slot] = {data[31-8*b-:8], 8'h00};
          else sent_ptr[frames][slot][7:0] = data[31-8*b-:8];
        end
      end
      if (fs && sent_ptr.exists(frames - 16)) sent_ptr.delete(frames - 16);
      word++;
    endfunction

    // DCC and order-wire add bytes count up per index, one per request
    function byte_t dcc_byte(int unsigned index);
      return byte_t'(dcc_count[index]++ + 17 * index);
    endfunction

    function byte_t ow_byte(int unsigned index);
      return byte_t'(ow_count[index]++ + 17 * (16 + index));
    endfunction
  endclass

endpackage
