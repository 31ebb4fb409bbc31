// =============================================================================
// fzo_tb_pkg.sv : line frame source, scrambler and gearbox model
// =============================================================================

package fzo_tb_pkg;

  typedef bit [7:0] byte_t;

  localparam int unsigned ROWS = 9;
  localparam int unsigned COLS = 90;
  localparam int unsigned TOH_COLS = 3;
  localparam int unsigned SPE_COLS = 87;
  localparam int unsigned SPE_POS = 783;
  localparam int unsigned ROW3_POS = 522;

  localparam byte_t A1_BYTE = 8'hF6;
  localparam byte_t A2_BYTE = 8'h28;

  localparam bit [3:0] NDF_OFF = 4'b0110;
  localparam bit [3:0] NDF_ON = 4'b1001;
  localparam bit [9:0] I_MASK = 10'h2AA;
  localparam bit [9:0] D_MASK = 10'h155;
  localparam bit [15:0] AIS_WORD = 16'hFFFF;

  typedef enum int {
    JUST_NONE,
    JUST_INC,
    JUST_DEC
  } just_e;

  typedef class fzo_tb_line_src;

  // Per-frame plan hook, extended by tests to change the next frame's content
  class fzo_tb_plan;
    virtual function void frame_plan(fzo_tb_line_src src, int unsigned number);
    endfunction
  endclass

  // ===========================================================================
  // Scrambler
  // ===========================================================================

  byte_t scr_seq[127];

  // The byte sequence repeats every 127 bytes because 8 and 127 are coprime.
  function automatic void scr_init();
    bit [6:0] state = 7'h7F;
    for (int i = 0; i < 127; i++) begin
      byte_t value = '0;
      for (int k = 0; k < 8; k++) begin
        value = {value[6:0], state[6]};
        state = {state[5:0], state[6] ^ state[5]};
      end
      scr_seq[i] = value;
    end
  endfunction

  function automatic byte_t bip8(const ref byte_t data[], input int unsigned first,
                                 input int unsigned count);
    byte_t acc = '0;
    for (int unsigned i = 0; i < count; i++) acc ^= data[first+i];
    return acc;
  endfunction

  function automatic int unsigned popcount8(byte_t value);
    int unsigned n = 0;
    for (int k = 0; k < 8; k++) n += value[k];
    return n;
  endfunction

  function automatic bit [15:0] ptr_word(bit [3:0] ndf, bit [1:0] ss, bit [9:0] value);
    return {ndf, ss, value};
  endfunction

  // CRC-7 (x^7+x^3+1) over a 16-byte trace with the first byte's CRC field zero
  function automatic bit [6:0] crc7(const ref byte_t trace[16]);
    bit [6:0] crc = '0;
    for (int i = 0; i < 16; i++) begin
      for (int k = 7; k >= 0; k--) begin
        bit fb = crc[6] ^ trace[i][k];
        crc = {crc[5:0], 1'b0};
        if (fb) crc ^= 7'h09;
      end
    end
    return crc;
  endfunction

  // 16-byte trace with its CRC-7 in byte 0, bit 7 of byte 0 set
  function automatic void make_trace16(string text, output byte_t trace[16]);
    trace[0] = 8'h80;
    for (int i = 1; i < 16; i++) trace[i] = (i - 1 < text.len()) ? byte_t'(text[i-1]) : 8'h00;
    trace[0] = 8'h80 | byte_t'(crc7(trace));
  endfunction

  // ===========================================================================
  // Low-order tributary
  // ===========================================================================

  localparam int unsigned VT_GROUPS = 7;
  localparam int unsigned TRIBS_PER_SLOT = 28;

  // Tributary kind of a TU-3, beside the VT group types 0 to 2 (3 is unused)
  localparam int unsigned KIND_TU3 = 4;
  localparam int unsigned TU3_COLS = 85;
  localparam int unsigned TU3_POS = 765;

  // Content of one TUG-3 of an AU-4
  localparam int unsigned TUG3_TU3 = 0;
  localparam int unsigned TUG3_TUG2 = 1;

  // Columns W and bytes N per frame of each tributary type (VT1.5, VT2, VT6)
  function automatic int unsigned trib_width(int unsigned kind);
    return (kind == 0) ? 3 : (kind == 1) ? 4 : 12;
  endfunction

  function automatic int unsigned trib_members(int unsigned kind);
    return (kind == 0) ? 4 : (kind == 1) ? 3 : (kind == 2) ? 1 : 0;
  endfunction

  function automatic bit [1:0] trib_ss(int unsigned kind);
    return (kind == 0) ? 2'b11 : (kind == 1 || kind == KIND_TU3) ? 2'b10 : 2'b00;
  endfunction

  // Odd bits and even bits of a BIP-8 folded into BIP-2
  function automatic bit [1:0] bip2_of(byte_t bip);
    return {bip[7] ^ bip[5] ^ bip[3] ^ bip[1], bip[6] ^ bip[4] ^ bip[2] ^ bip[0]};
  endfunction

  // Bytes of a VT-structured STS-1 logged for the low-order model, with the
  // frame in which each is sent. The key is a tributary or one of these.
  localparam int LO_EV_GROUP = -3;
  localparam int LO_EV_SPE = -2;
  localparam int LO_EV_H4 = -1;

  class fzo_tb_lo_event;
    int          frame;
    // tributary index of a tributary byte
    int unsigned index;
    // byte index in that frame, exact while no STS justification falls
    // inside the SPE
    int unsigned pos;
    int          key;
    byte_t       value;
    // marks of a tributary byte
    bit          vbyte;
    int unsigned phase;
    bit          spe;
    bit          start;
    bit          inc;
    bit          dec;
  endclass

  class fzo_tb_trib;
    int unsigned index;
    int unsigned kind;
    int unsigned width;
    int unsigned size;
    int unsigned range;

    // pointer and the plan for the next pointer frame
    int unsigned ptr;
    int unsigned ptr_old;
    just_e       just_cur;
    just_e       just_next;
    int          ndf_cur;
    int          ndf_next;
    bit          new_next;
    bit          ais;
    bit          ais_cur;
    bit          override_cur;
    int          word_override;
    bit   [15:0] word_cur;

    // path overhead
    bit   [ 2:0] label;
    bit          rdi;
    bit          rfi;
    bit          rei;
    byte_t       k4;
    byte_t       k4_bit1  [$];
    int unsigned k4_index;
    byte_t       j2_trace [$];
    int unsigned j2_index;
    bit          bip_flip;
    bit          bip_flip_low;
    bit          unequipped;
    // VC-3 path overhead of a TU-3 by row (J1, B3 and H4 are made)
    byte_t       vc3_poh  [ROWS];

    byte_t       bip_prev;
    byte_t       tail     [$];
    int unsigned spe_num;

    // marks of the last byte made, as the low-order interpreter gives them
    bit          last_spe;
    bit          last_start;

    // VT SPE bytes as generated, kept for the drop-bus check
    bit          keep_bytes;
    byte_t       sent     [$];
    longint      sent_base;
    longint      spe_start[$];

    function new(int unsigned index, int unsigned kind, int unsigned ptr);
      this.index    = index;
      this.kind     = kind;
      width         = trib_width(kind);
      size          = 9 * width - 1;
      range         = 4 * size;
      if (kind == KIND_TU3) begin
        width = TU3_COLS;
        size  = TU3_POS;
        range = TU3_POS;
      end
      this.ptr      = ptr;
      ptr_old       = ptr;
      just_cur      = JUST_NONE;
      just_next     = JUST_NONE;
      ndf_next      = -1;
      word_override = -1;
      label         = 3'b010;
      j2_trace.push_back(8'h00);
      vc3_poh       = '{default: 8'h00};
      vc3_poh[2]    = 8'h04;
    endfunction

    // V1 and V2 of the next pointer frame, decided at the phase-0 SPE
    function void plan_word();
      ais_cur      = ais;
      ndf_cur      = ais ? -1 : ndf_next;
      override_cur = (word_override >= 0);
      if (ais) begin
        word_cur = AIS_WORD;
        just_cur = JUST_NONE;
      end else if (ndf_next >= 0) begin
        // a new pointer without NDF moves the sent structure at once
        word_cur = {new_next ? NDF_OFF : NDF_ON, trib_ss(kind), 10'(ndf_next)};
        just_cur = JUST_NONE;
      end else begin
        bit [9:0] value = 10'(ptr);
        if (just_next == JUST_INC) value ^= I_MASK;
        if (just_next == JUST_DEC) value ^= D_MASK;
        word_cur = {NDF_OFF, trib_ss(kind), value};
        just_cur = just_next;
      end
      if (word_override >= 0) begin
        word_cur = 16'(word_override);
        just_cur = JUST_NONE;
        ndf_cur  = -1;
      end
      just_next     = JUST_NONE;
      ndf_next      = -1;
      new_next      = 0;
      word_override = -1;
    endfunction

    // Offsets of the pointer frame that starts at this V2
    function void start_frame();
      ptr_old = ptr;
      if (ais_cur || override_cur) begin
        // an overridden word leaves the sent structure where it was
      end else if (ndf_cur >= 0) begin
        ptr     = ndf_cur;
        ptr_old = ptr;
      end else if (just_cur == JUST_INC) begin
        ptr = (ptr + 1) % range;
      end else if (just_cur == JUST_DEC) begin
        ptr = (ptr + range - 1) % range;
      end
    endfunction

    function byte_t v5_byte();
      return {bip2_of(bip_prev) ^ {bip_flip, bip_flip_low}, rei, rfi, label, rdi};
    endfunction

    function void make_spe();
      byte_t spe[];
      if (kind == KIND_TU3) begin
        make_vc3();
        return;
      end
      spe = new[range];
      foreach (spe[i]) spe[i] = unequipped ? 8'h00 : byte_t'($urandom);
      spe[0] = v5_byte();
      spe[size] = j2_trace[j2_index];
      j2_index = (j2_index + 1 == j2_trace.size()) ? 0 : j2_index + 1;
      spe[2*size] = 8'h00;
      spe[3*size] = k4;
      // K4 bit 1 carries the extended label frame when a sequence is given
      if (k4_bit1.size() > 0) begin
        spe[3*size][7] = k4_bit1[k4_index][0];
        k4_index       = (k4_index + 1 == k4_bit1.size()) ? 0 : k4_index + 1;
      end
      bip_prev     = bip8(spe, 0, spe.size());
      bip_flip     = 0;
      bip_flip_low = 0;
      tail.delete();
      foreach (spe[i]) tail.push_back(spe[i]);
      if (keep_bytes) spe_start.push_back(sent_base + sent.size());
      spe_num++;
    endfunction

    // VC-3 of a TU-3, 85 columns with the path overhead in the first
    function void make_vc3();
      byte_t spe[];
      spe = new[TU3_POS];
      foreach (spe[i]) spe[i] = unequipped ? 8'h00 : byte_t'($urandom);
      for (int unsigned r = 0; r < ROWS; r++) spe[r*TU3_COLS] = vc3_poh[r];
      spe[0]          = j2_trace[j2_index];
      j2_index        = (j2_index + 1 == j2_trace.size()) ? 0 : j2_index + 1;
      spe[TU3_COLS]   = bip_prev ^ {7'b0, bip_flip};
      spe[5*TU3_COLS] = {6'b111111, 2'(spe_num)};
      bip_prev        = bip8(spe, 0, spe.size());
      bip_flip        = 0;
      tail.delete();
      foreach (spe[i]) tail.push_back(spe[i]);
      if (keep_bytes) spe_start.push_back(sent_base + sent.size());
      spe_num++;
    endfunction

    // Byte of TUG-3 column c (1 to 86 of the member slot) in VC-4 row r.
    // The pointer frame starts at H3, so rows 0 and 1 end the previous one.
    function byte_t tu3_byte(int unsigned r, int unsigned c);
      int unsigned pos;
      last_spe   = 0;
      last_start = 0;
      if (c == 1) begin
        case (r)
          0: begin
            plan_word();
            return word_cur[15:8];
          end
          1: return word_cur[7:0];
          2: begin
            start_frame();
            if (ais_cur) return 8'hFF;
            return (just_cur == JUST_DEC) ? data(TU3_POS - 1, ptr) : 8'h00;
          end
          default: return 8'h00;
        endcase
      end
      pos = TU3_COLS * ((r + 7) % 9) + c - 2;
      if (r == 2 && c == 2 && just_cur == JUST_INC && !ais_cur) return 8'h00;
      return data(pos, ptr);
    endfunction

    // Next data byte at pointer-frame position pos under offset off
    function byte_t data(int unsigned pos, int unsigned off);
      byte_t value;
      if (ais_cur) return 8'hFF;
      last_spe   = 1;
      last_start = (pos == off);
      if (pos == off) make_spe();
      value = (tail.size() > 0) ? tail.pop_front() : 8'h00;
      if (keep_bytes && spe_num > 0) begin
        sent.push_back(value);
        if (sent.size() > 4 * range) begin
          sent.pop_front();
          sent_base++;
          while (spe_start.size() > 0 && spe_start[0] < sent_base) void'(spe_start.pop_front());
        end
      end
      return value;
    endfunction

    // Byte of SPE row r and own column v in an SPE of multiframe phase ph
    function byte_t next_byte(int unsigned phase, int unsigned r, int unsigned v);
      int unsigned n, pos;
      last_spe   = 0;
      last_start = 0;
      if (r == 0 && v == 0) begin
        case (phase)
          0: begin
            plan_word();
            return word_cur[15:8];
          end
          1: begin
            start_frame();
            return word_cur[7:0];
          end
          2: return (just_cur == JUST_DEC && !ais_cur) ? data(size - 1, ptr) : (ais_cur ? 8'hFF : 8'h00);
          default: return ais_cur ? 8'hFF : 8'h00;
        endcase
      end
      n   = width * r + v - 1;
      pos = size * ((phase + 3) % 4) + n;
      if (phase == 2 && n == 0 && just_cur == JUST_INC && !ais_cur) return 8'h00;
      return data(pos, (pos < size) ? ptr_old : ptr);
    endfunction
  endclass

  // ===========================================================================
  // Path description
  // ===========================================================================

  class fzo_tb_path;
    int unsigned head;
    int unsigned size;
    int unsigned slot                           [$];
    int unsigned ptr;
    bit          ais;
    bit          unequipped;

    // plan for the next pointer period
    just_e       just_next;
    int          ndf_next;
    int          word_override;
    int          member_word[int unsigned];
    int          member_word_left[int unsigned];

    // path overhead
    byte_t       c2;
    byte_t       g1;
    byte_t       f2;
    byte_t       z3;
    byte_t       k3;
    byte_t       n1;
    int unsigned h4_count;
    byte_t       j1_trace                       [$];
    int unsigned j1_index;

    byte_t       bip_prev;
    byte_t       tail                           [$];
    int unsigned spe_num;

    // SPE bytes as generated, kept for the drop-bus check
    bit          keep_bytes;
    byte_t       sent                           [$];
    longint      sent_base;
    longint      spe_start                      [$];

    // VT structure of an STS-1, group type 3 for an unused group
    bit          lo_vt;
    int unsigned vt_type                        [VT_GROUPS];
    fzo_tb_trib  trib[int unsigned];
    int          col_trib                       [SPE_COLS];
    int unsigned col_v                          [SPE_COLS];
    int          h4_force;
    bit          lo_log_on;
    bit          lo_log_all;
    fzo_tb_lo_event lo_log                      [$];
    int unsigned spe_frame;
    int unsigned spe_j1;

    // TUG-3 structure of an AU-4, TUG-3 k in member slot k. Tributary keys
    // are 28*k plus the key within the TUG-3.
    bit          lo_au4;
    int unsigned tug3_mode                      [3];
    int unsigned tug3_type                      [3][VT_GROUPS];
    int          tug_col_trib                   [3][SPE_COLS];
    int unsigned tug_col_v                      [3][SPE_COLS];

    int unsigned sts_num;

    function new(int unsigned head, int unsigned size, int unsigned sts_num, int unsigned ptr);
      int unsigned stride;
      this.sts_num  = sts_num;
      this.head     = head;
      this.size     = size;
      this.ptr      = ptr;
      ndf_next      = -1;
      word_override = -1;
      just_next     = JUST_NONE;
      c2            = 8'h02;
      g1            = 8'h00;
      f2            = 8'h00;
      z3            = 8'h00;
      k3            = 8'h00;
      n1            = 8'h00;
      h4_force      = -1;
      j1_trace.push_back(8'h00);
      // An STS-Nc of N = 3k takes k STS-3 groups of one lane, members in slot order.
      if (size == 1) begin
        slot.push_back(head);
      end else begin
        int unsigned groups = size / 3;
        int unsigned group_stride = (sts_num / 3) / groups;
        int unsigned list                                  [$];
        stride = sts_num / 3;
        for (int unsigned member = 0; member < 3; member++)
        for (int unsigned g = 0; g < groups; g++)
        list.push_back(head + g * group_stride + member * stride);
        list.sort();
        foreach (list[i]) slot.push_back(list[i]);
      end
    endfunction

    // Seven VT groups of the given types. Tributary t starts at pointer
    // ptr_base + 3*t within its range.
    function void set_vt(const ref int unsigned types[VT_GROUPS], input int unsigned ptr_base);
      byte_t trace[16];
      lo_vt   = 1;
      vt_type = types;
      trib.delete();

      // The first bytes of a VT-structured SPE repeat every multiframe, so a
      // J1 trace of distinct bytes keeps the sink's SPE match unique.
      make_trace16("ABCDEFGHIJKLMNO", trace);
      j1_trace.delete();
      foreach (trace[i]) j1_trace.push_back(trace[i]);
      j1_index = 0;

      for (int unsigned g = 0; g < VT_GROUPS; g++) add_group(g, ptr_base);
      map_columns();
    endfunction

    function void add_group(int unsigned g, int unsigned ptr_base);
      for (int unsigned m = 0; m < trib_members(vt_type[g]); m++) begin
        int unsigned key = 4 * g + m;
        fzo_tb_trib  t = new(TRIBS_PER_SLOT * head + key, vt_type[g], 0);
        t.ptr     = (ptr_base + 3 * key) % t.range;
        t.ptr_old = t.ptr;
        trib[key] = t;
      end
    endfunction

    // A new type for one VT group from the next SPE on. The SPE must be of
    // multiframe phase 0, and the bytes logged after the change carry it.
    function void set_group(int unsigned g, int unsigned kind, int unsigned ptr_base);
      for (int unsigned m = 0; m < 4; m++) trib.delete(4 * g + m);
      vt_type[g] = kind;
      add_group(g, ptr_base);
      map_columns();
      if (lo_log_on) begin
        fzo_tb_lo_event e = new();
        e.frame = spe_frame + 1;
        e.key   = LO_EV_GROUP;
        e.value = byte_t'(g);
        lo_log.push_back(e);
      end
    endfunction

    // Three TUG-3s of an AU-4, each a TU-3 or seven TUG-2s of the given
    // types. Offsets start at ptr_base as for an STS-1.
    function void set_au4(const ref int unsigned modes[3], const ref int unsigned types[3][VT_GROUPS],
                          input int unsigned ptr_base);
      byte_t trace[16];
      if (size != 3) $fatal(1, "TEST FAILED: TUG-3 structure on a path of size %0d", size);
      lo_au4 = 1;
      trib.delete();
      make_trace16("AU4 TUG3 PATH", trace);
      j1_trace.delete();
      foreach (trace[i]) j1_trace.push_back(trace[i]);
      j1_index = 0;
      for (int unsigned k = 0; k < 3; k++) add_tug3(k, modes[k], types[k], ptr_base + 50 * k);
    endfunction

    function void add_tug3(int unsigned k, int unsigned mode, const ref int unsigned types[VT_GROUPS],
                           input int unsigned ptr_base);
      for (int unsigned key = 0; key < TRIBS_PER_SLOT; key++) trib.delete(TRIBS_PER_SLOT * k + key);
      tug3_mode[k] = mode;
      tug3_type[k] = types;
      if (mode == TUG3_TU3) begin
        fzo_tb_trib t = new(TRIBS_PER_SLOT * slot[k], KIND_TU3, ptr_base % TU3_POS);
        trib[TRIBS_PER_SLOT*k] = t;
      end else begin
        for (int unsigned g = 0; g < VT_GROUPS; g++)
        for (int unsigned m = 0; m < trib_members(types[g]); m++) begin
          int unsigned key = 4 * g + m;
          fzo_tb_trib  t = new(TRIBS_PER_SLOT * slot[k] + key, types[g], 0);
          t.ptr     = (ptr_base + 3 * key) % t.range;
          t.ptr_old = t.ptr;
          trib[TRIBS_PER_SLOT*k+key] = t;
        end
      end
      map_tug3(k);
    endfunction

    // A new content for TUG-3 k from the next SPE on, which must be of
    // multiframe phase 0. The model restarts every tributary of the TUG-3.
    function void set_tug3(int unsigned k, int unsigned mode, const ref int unsigned types[VT_GROUPS],
                           input int unsigned ptr_base);
      add_tug3(k, mode, types, ptr_base);
      if (lo_log_on) begin
        fzo_tb_lo_event e = new();
        e.frame = spe_frame + 1;
        e.key   = LO_EV_GROUP;
        e.value = byte_t'(8'h80 | k);
        lo_log.push_back(e);
      end
    endfunction

    // Tributary and own column of every slot column of TUG-3 k. Slot column
    // 1 is TUG-3 column 0 (TU-3 pointer or null pointer indication).
    function void map_tug3(int unsigned k);
      for (int unsigned c = 0; c < SPE_COLS; c++) begin
        int          n = int'(c) - 3;
        int unsigned g, j;
        tug_col_trib[k][c] = -1;
        tug_col_v[k][c]    = 0;
        if (tug3_mode[k] == TUG3_TU3) begin
          if (c >= 1) tug_col_trib[k][c] = TRIBS_PER_SLOT * k;
          continue;
        end
        if (n < 0) continue;
        g = n % 7;
        j = n / 7;
        case (tug3_type[k][g])
          0: begin
            tug_col_trib[k][c] = TRIBS_PER_SLOT * k + 4 * g + j % 4;
            tug_col_v[k][c]    = j / 4;
          end
          1: begin
            tug_col_trib[k][c] = TRIBS_PER_SLOT * k + 4 * g + j % 3;
            tug_col_v[k][c]    = j / 3;
          end
          2: begin
            tug_col_trib[k][c] = TRIBS_PER_SLOT * k + 4 * g;
            tug_col_v[k][c]    = j;
          end
          default: ;
        endcase
      end
    endfunction

    // Tributary and V column of every SPE column under vt_type
    function void map_columns();
      foreach (col_trib[c]) begin
        int k = (c >= 1 && c <= 28) ? c - 1 : (c >= 30 && c <= 57) ? c - 2 :
                (c >= 59) ? c - 3 : -1;
        int unsigned g, j;
        col_trib[c] = -1;
        col_v[c]    = 0;
        if (k < 0) continue;
        g = k % 7;
        j = k / 7;
        case (vt_type[g])
          0: begin
            col_trib[c] = 4 * g + j % 4;
            col_v[c]    = j / 4;
          end
          1: begin
            col_trib[c] = 4 * g + j % 3;
            col_v[c]    = j / 3;
          end
          2: begin
            col_trib[c] = 4 * g;
            col_v[c]    = j;
          end
          default: ;
        endcase
      end
    endfunction

    // SLOT register word of the low-order pointer interpreter for member k
    function bit [31:0] member_slot_word(int unsigned k);
      bit [31:0] word = '0;
      if (!lo_au4) return (k == 0) ? slot_word() : word;
      word[1:0] = (tug3_mode[k] == TUG3_TU3) ? 2'd2 : 2'd3;
      if (tug3_mode[k] == TUG3_TUG2)
        for (int unsigned g = 0; g < VT_GROUPS; g++) word[2*g+2+:2] = 2'(tug3_type[k][g]);
      return word;
    endfunction

    // SLOT register word of the low-order pointer interpreter
    function bit [31:0] slot_word();
      bit [31:0] word = '0;
      if (lo_au4) return member_slot_word(0);
      if (!lo_vt) return word;
      word[1:0] = 2'd1;
      for (int unsigned g = 0; g < VT_GROUPS; g++) word[2*g+2+:2] = 2'(vt_type[g]);
      return word;
    endfunction

    function fzo_tb_lo_event log_lo(int key, byte_t value, int unsigned spe_byte,
                                    int unsigned member = 0);
      int unsigned    k = spe_j1 + spe_byte;
      int unsigned    place = k % SPE_POS;
      int unsigned    row = (place < ROW3_POS) ? 3 + place / SPE_COLS : (place - ROW3_POS) / SPE_COLS;
      fzo_tb_lo_event e = new();
      e.frame = spe_frame + (k >= ROW3_POS) + (k >= SPE_POS + ROW3_POS);
      e.pos   = (row * COLS + TOH_COLS + place % SPE_COLS) * sts_num + slot[member];
      e.key   = key;
      e.index = (key >= 0) ? TRIBS_PER_SLOT * head + key : 0;
      if (lo_au4 && key >= 0) e.index = TRIBS_PER_SLOT * slot[key/TRIBS_PER_SLOT] + key % TRIBS_PER_SLOT;
      e.value = value;
      lo_log.push_back(e);
      return e;
    endfunction

    function byte_t next_trace();
      byte_t value = j1_trace[j1_index];
      j1_index = (j1_index + 1 == j1_trace.size()) ? 0 : j1_index + 1;
      return value;
    endfunction

    function void set_trace(const ref byte_t text[$]);
      j1_trace = text;
      j1_index = 0;
    endfunction
  endclass

  // ===========================================================================
  // Per-frame record handed to the model
  // ===========================================================================

  class fzo_tb_frame;
    int unsigned number;
    longint      start_cycle;
    bit          sdh;
    // bytes as sent, scrambled and with line errors
    byte_t       line                 [];
    // the same bytes descrambled
    byte_t       plain                [];
    // SPE start offset per path head in this pointer period, -1 for none
    int          j1_pos[int unsigned];
    just_e       just[int unsigned];
    bit          ais[int unsigned];
    int unsigned bit_errors;
    // frame byte index -> SPE byte number of the probed path
    longint      probe[int unsigned];
  endclass

  // ===========================================================================
  // Line source
  // ===========================================================================

  class fzo_tb_line_src;
    int unsigned sts_num;
    int unsigned frame_bytes;
    int unsigned row_bytes;
    bit          sdh;

    // section and line overhead content
    byte_t       j0_trace                  [ $];
    int unsigned j0_index;
    byte_t       k1;
    byte_t       k2;
    byte_t       s1;
    int unsigned rei_l;
    int unsigned m1_slot;
    int unsigned m0_slot;
    bit          m0_used;
    bit          random_dcc;

    // paths, keyed by head slot
    fzo_tb_path  path[int unsigned];
    int unsigned slot_head                 [];

    // errors
    real         ber;
    bit          protect_frame;
    bit          protect_ptr;
    bit          protect_payload;
    longint      next_error;
    int unsigned corrupt_frames;
    bit          corrupt_a1a2;
    bit          los_pattern;
    bit          slip_pending;

    // overrides applied after the BIPs are computed, index -> value
    byte_t       force_byte[int unsigned];
    int unsigned force_frames;

    // state
    byte_t       carry                     [];
    byte_t       prev_line_bip;
    byte_t       b2_prev                   [];
    int unsigned frame_count;
    fzo_tb_frame cur;
    int unsigned byte_index;
    fzo_tb_frame done_q                    [ $];
    fzo_tb_plan  plan;

    // latency probe on one path: input cycle of every SPE byte
    int          probe_head;
    longint      probe_carry[int unsigned];
    longint      in_time[longint];

    function new(int unsigned sts_num, bit sdh);
      this.sts_num = sts_num;
      this.sdh     = sdh;
      row_bytes    = COLS * sts_num;
      frame_bytes  = ROWS * row_bytes;
      carry        = new[sts_num * (SPE_POS - ROW3_POS)];
      b2_prev      = new[sts_num];
      slot_head    = new[sts_num];
      foreach (slot_head[i]) slot_head[i] = 'hFFFF;
      j0_trace.push_back(8'h01);
      k1            = 8'h00;
      k2            = 8'h00;
      s1            = 8'h00;
      m1_slot       = 2 * sts_num / 3 + 2;
      m0_slot       = 2 * sts_num / 3 + 1;
      m0_used       = 0;
      random_dcc    = 1;
      probe_head    = -1;
      protect_frame = 1;
      protect_ptr   = 1;
      ber           = 0.0;
      next_error    = -1;
      scr_init();
    endfunction

    function bit [1:0] ss_bits();
      return sdh ? 2'b10 : 2'b00;
    endfunction

    function int unsigned idx(int unsigned row, int unsigned col, int unsigned slot);
      return row * row_bytes + col * sts_num + slot;
    endfunction

    // ---- provisioning --------------------------------------------------------

    function fzo_tb_path add_path(int unsigned head, int unsigned size, int unsigned ptr);
      fzo_tb_path p = new(head, size, sts_num, ptr);
      path[head] = p;
      foreach (p.slot[i]) slot_head[p.slot[i]] = head;
      return p;
    endfunction

    function void remove_path(int unsigned head);
      foreach (path[head].slot[i]) slot_head[path[head].slot[i]] = 'hFFFF;
      path.delete(head);
    endfunction

    function void add_all_sts1(int unsigned ptr);
      for (int unsigned s = 0; s < sts_num; s++) void'(add_path(s, 1, ptr));
    endfunction

    // ---- frame build ---------------------------------------------------------

    function void set_pointer(fzo_tb_path p, ref byte_t fb[], input int unsigned slot,
                              input bit [15:0] word);
      fb[idx(3, 0, slot)] = word[15:8];
      fb[idx(3, 1, slot)] = word[7:0];
    endfunction

    function byte_t poh_byte(fzo_tb_path p, int unsigned row);
      case (row)
        0:       return p.next_trace();
        1:       return p.bip_prev;
        2:       return p.c2;
        3:       return p.g1;
        4:       return p.f2;
        5: begin
          byte_t h4 = {6'b111111, 2'(p.h4_count)};
          if (p.h4_force >= 0) h4[1:0] = 2'(p.h4_force);
          p.h4_count++;
          return h4;
        end
        6:       return p.z3;
        7:       return p.k3;
        default: return p.n1;
      endcase
    endfunction

    // One SPE of the path, 783 bytes per member in transmit order
    function void make_spe(fzo_tb_path p, ref byte_t spe[]);
      int unsigned n = p.size;
      int unsigned row_len = SPE_COLS * n;
      int unsigned stuff_members = (n >= 3) ? n / 3 : 1;
      // the H4 of the SPE before gives the multiframe phase
      int unsigned phase = (p.h4_count + 3) % 4;
      bit log = (p.lo_vt || p.lo_au4) && p.lo_log_on;
      spe = new[SPE_POS * n];
      if (log) void'(p.log_lo(LO_EV_SPE, 8'h00, 0));
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned c = 0; c < SPE_COLS; c++) begin
          for (int unsigned m = 0; m < n; m++) begin
            int unsigned i = r * row_len + c * n + m;
            if (c == 0 && m == 0) begin
              spe[i] = poh_byte(p, r);
              if (log && r == 5) void'(p.log_lo(LO_EV_H4, spe[i], 5 * SPE_COLS));
            end else if (p.unequipped) spe[i] = 8'h00;
            else if (n == 1 && (c == 29 || c == 58)) spe[i] = 8'h00;
            else if (p.lo_vt && p.col_trib[c] >= 0) begin
              fzo_tb_trib t = p.trib[p.col_trib[c]];
              bit         v_byte = (r == 0 && p.col_v[c] == 0);
              spe[i] = t.next_byte(phase, r, p.col_v[c]);
              if (log && (v_byte || p.lo_log_all)) begin
                fzo_tb_lo_event e = p.log_lo(p.col_trib[c], spe[i], r * SPE_COLS + c);
                e.vbyte = v_byte;
                e.phase = phase;
                e.spe   = t.last_spe;
                e.start = t.last_start;
                e.inc   = v_byte && phase == 2 && t.just_cur == JUST_INC;
                e.dec   = v_byte && phase == 2 && t.just_cur == JUST_DEC;
              end
            end
            else if (p.lo_au4 && c == 0) spe[i] = 8'h00;
            else if (p.lo_au4) spe[i] = tug3_byte(p, m, r, c, phase, log);
            else if (n > 3 && c == 0 && m < stuff_members) spe[i] = 8'h00;
            else spe[i] = byte_t'($urandom);
          end
        end
      end
      p.bip_prev = bip8(spe, 0, spe.size());
      p.spe_num++;
    endfunction

    // Byte of TUG-3 m in SPE row r and slot column c (1 to 86) of an AU-4
    function byte_t tug3_byte(fzo_tb_path p, int unsigned m, int unsigned r, int unsigned c,
                              int unsigned phase, bit log);
      int          key = p.tug_col_trib[m][c];
      int unsigned v = p.tug_col_v[m][c];
      fzo_tb_trib  t;
      byte_t       value;
      bit          v_byte;
      if (key < 0) begin
        // null pointer indication and fixed stuff of a TUG-3 of TUG-2s
        if (c == 1 && r == 0) return {NDF_ON, ss_bits(), 2'b11};
        if (c == 1 && r == 1) return 8'hFF;
        return 8'h00;
      end
      t = p.trib[key];
      if (p.tug3_mode[m] == TUG3_TU3) begin
        v_byte = (c == 1 && r < 2);
        value  = t.tu3_byte(r, c);
        if (log && (v_byte || p.lo_log_all)) begin
          fzo_tb_lo_event e = p.log_lo(key, value, r * SPE_COLS + c, m);
          e.vbyte = v_byte;
          e.phase = r;
          e.spe   = t.last_spe;
          e.start = t.last_start;
          e.inc   = (c == 1 && r == 2 && t.just_cur == JUST_INC && !t.ais_cur);
          e.dec   = (c == 1 && r == 2 && t.just_cur == JUST_DEC && !t.ais_cur);
        end
        return value;
      end
      v_byte = (r == 0 && v == 0);
      value  = t.next_byte(phase, r, v);
      if (log && (v_byte || p.lo_log_all)) begin
        fzo_tb_lo_event e = p.log_lo(key, value, r * SPE_COLS + c, m);
        e.vbyte = v_byte;
        e.phase = phase;
        e.spe   = t.last_spe;
        e.start = t.last_start;
        e.inc   = v_byte && phase == 2 && t.just_cur == JUST_INC;
        e.dec   = v_byte && phase == 2 && t.just_cur == JUST_DEC;
      end
      return value;
    endfunction

    // Fill one pointer period of a path: H3 bytes, then offsets 0..782.
    function void fill_period(fzo_tb_path p, ref byte_t fb[], input fzo_tb_frame rec);
      int unsigned        n = p.size;
      int                 j1;
      int                 pos_first;
      bit          [15:0] head_word;
      byte_t              spe        [];

      // pointer words
      if (p.ais) head_word = AIS_WORD;
      else if (p.ndf_next >= 0) head_word = ptr_word(NDF_ON, ss_bits(), 10'(p.ndf_next));
      else if (p.just_next == JUST_INC)
        head_word = ptr_word(NDF_OFF, ss_bits(), 10'(p.ptr) ^ I_MASK);
      else if (p.just_next == JUST_DEC)
        head_word = ptr_word(NDF_OFF, ss_bits(), 10'(p.ptr) ^ D_MASK);
      else head_word = ptr_word(NDF_OFF, ss_bits(), 10'(p.ptr));
      if (p.word_override >= 0) head_word = 16'(p.word_override);
      set_pointer(p, fb, p.slot[0], head_word);
      for (int unsigned m = 1; m < n; m++) begin
        bit          [15:0] word = p.ais ? AIS_WORD : ptr_word(NDF_ON, ss_bits(), 10'h3FF);
        int unsigned        s = p.slot[m];
        if (p.member_word.exists(s) && p.member_word_left[s] > 0) begin
          word = 16'(p.member_word[s]);
          p.member_word_left[s]--;
        end
        set_pointer(p, fb, s, word);
      end

      rec.ais[p.head] = p.ais;
      if (p.ais) begin
        foreach (p.slot[m]) fb[idx(3, 2, p.slot[m])] = 8'hFF;
        for (int unsigned k = 0; k < SPE_POS; k++) begin
          foreach (p.slot[m]) begin
            if (k < ROW3_POS) fb[idx(3+k/SPE_COLS, 3+k%SPE_COLS, p.slot[m])] = 8'hFF;
            else carry[(k-ROW3_POS)*sts_num+p.slot[m]] = 8'hFF;
          end
        end
        p.tail.delete();
        rec.j1_pos[p.head] = -1;
        rec.just[p.head]   = JUST_NONE;
        p.just_next        = JUST_NONE;
        p.ndf_next         = -1;
        p.word_override    = -1;
        return;
      end

      // SPE start in this period
      if (p.ndf_next >= 0) j1 = p.ndf_next;
      else if (p.just_next == JUST_INC) j1 = p.ptr + 1;
      else if (p.just_next == JUST_DEC) j1 = int'(p.ptr) - 1;
      else j1 = p.ptr;
      if (p.just_next != JUST_NONE && (p.ptr == 0 || p.ptr >= SPE_POS - 1))
        $fatal(1, "TEST FAILED: source justification at pointer edge %0d", p.ptr);
      rec.j1_pos[p.head] = j1;
      rec.just[p.head] = (p.ndf_next >= 0) ? JUST_NONE : p.just_next;
      pos_first = (p.just_next == JUST_DEC && p.ndf_next < 0) ? -1 :
                  (p.just_next == JUST_INC && p.ndf_next < 0) ? 1 : 0;

      // H3 carries fixed stuff unless a decrement puts data there
      foreach (p.slot[m]) fb[idx(3, 2, p.slot[m])] = 8'h00;
      if (p.just_next == JUST_INC && p.ndf_next < 0) begin
        foreach (p.slot[m]) fb[idx(3, 3, p.slot[m])] = 8'h00;
      end

      for (int k = pos_first; k < int'(SPE_POS); k++) begin
        if (k == j1) begin
          if (p.keep_bytes) p.spe_start.push_back(p.sent_base + p.sent.size());
          p.tail.delete();
          p.spe_frame = rec.number;
          p.spe_j1    = j1;
          make_spe(p, spe);
          foreach (spe[i]) p.tail.push_back(spe[i]);
        end
        for (int unsigned m = 0; m < n; m++) begin
          byte_t       value = (p.tail.size() > 0) ? p.tail.pop_front() : 8'h00;
          int unsigned s = p.slot[m];
          if (p.keep_bytes && p.spe_num > 0) p.sent.push_back(value);
          if (p.spe_num > 0 && int'(p.head) == probe_head && m == 0) begin
            longint number = p.sent_base + p.sent.size() - 1;
            if (k < 0) rec.probe[idx(3, 2, s)] = number;
            else if (k < int'(ROW3_POS)) rec.probe[idx(3+k/SPE_COLS, 3+k%SPE_COLS, s)] = number;
            else probe_carry[idx((k-ROW3_POS)/SPE_COLS, 3+(k-ROW3_POS)%SPE_COLS, s)] = number;
          end
          if (p.keep_bytes && p.sent.size() > 12 * SPE_POS * n) begin
            p.sent.pop_front();
            p.sent_base++;
            while (p.spe_start.size() > 0 && p.spe_start[0] < p.sent_base)
            void'(p.spe_start.pop_front());
          end
          if (k < 0) fb[idx(3, 2, s)] = value;
          else if (k < int'(ROW3_POS)) fb[idx(3+k/SPE_COLS, 3+k%SPE_COLS, s)] = value;
          else carry[(k-ROW3_POS)*sts_num+s] = value;
        end
      end
      p.ptr           = j1;
      p.just_next     = JUST_NONE;
      p.ndf_next      = -1;
      p.word_override = -1;
    endfunction

    function void build(fzo_tb_frame rec);
      byte_t       fb          [];
      int unsigned n = sts_num;
      fb = new[frame_bytes];
      foreach (fb[i]) fb[i] = 8'h00;
      rec.probe = probe_carry;
      probe_carry.delete();

      // payload carried over from the previous pointer period
      for (int unsigned r = 0; r < 3; r++)
      for (int unsigned c = 3; c < COLS; c++)
      for (int unsigned s = 0; s < n; s++) fb[idx(r, c, s)] = carry[((r*SPE_COLS)+c-3)*n+s];

      // unprovisioned slots carry random payload under a fixed pointer
      for (int unsigned s = 0; s < n; s++) begin
        if (slot_head[s] == 'hFFFF) begin
          set_pointer(null, fb, s, ptr_word(NDF_OFF, ss_bits(), 10'd0));
          for (int unsigned k = 0; k < ROW3_POS; k++)
          fb[idx(3+k/SPE_COLS, 3+k%SPE_COLS, s)] = byte_t'($urandom);
          for (int unsigned k = ROW3_POS; k < SPE_POS; k++)
          carry[(k-ROW3_POS)*n+s] = byte_t'($urandom);
        end
      end
      foreach (path[h]) fill_period(path[h], fb, rec);

      // section overhead
      for (int unsigned s = 0; s < n; s++) begin
        fb[idx(0, 0, s)] = A1_BYTE;
        fb[idx(0, 1, s)] = A2_BYTE;
        fb[idx(0, 2, s)] = byte_t'(s + 1);
      end
      fb[idx(0, 2, 0)] = j0_trace[j0_index];
      j0_index         = (j0_index + 1 == j0_trace.size()) ? 0 : j0_index + 1;
      if (random_dcc) begin
        fb[idx(1, 1, 0)] = byte_t'($urandom);
        fb[idx(1, 2, 0)] = byte_t'($urandom);
        for (int unsigned c = 0; c < 3; c++) fb[idx(2, c, 0)] = byte_t'($urandom);
        for (int unsigned r = 5; r < 8; r++)
        for (int unsigned c = 0; c < 3; c++) fb[idx(r, c, 0)] = byte_t'($urandom);
        fb[idx(8, 2, 0)] = byte_t'($urandom);
      end

      // line overhead
      fb[idx(4, 1, 0)] = k1;
      fb[idx(4, 2, 0)] = k2;
      fb[idx(8, 0, 0)] = s1;
      if (m0_used) begin
        fb[idx(8, 1, m0_slot)] = byte_t'(rei_l >> 8);
        fb[idx(8, 1, m1_slot)] = byte_t'(rei_l);
      end else begin
        fb[idx(8, 1, m1_slot)] = byte_t'(rei_l);
      end

      // B2 of the previous frame, then this frame's B2 over line overhead and SPE
      for (int unsigned s = 0; s < n; s++) fb[idx(4, 0, s)] = b2_prev[s];
      for (int unsigned s = 0; s < n; s++) b2_prev[s] = '0;
      for (int unsigned r = 0; r < ROWS; r++)
      for (int unsigned c = 0; c < COLS; c++) begin
        if (r < 3 && c < TOH_COLS) continue;
        for (int unsigned s = 0; s < n; s++) b2_prev[s] ^= fb[idx(r, c, s)];
      end

      // B1 of the previous scrambled frame
      fb[idx(1, 0, 0)] = prev_line_bip;

      // forced bytes land after the BIPs, like line errors
      if (force_frames > 0) begin
        foreach (force_byte[i]) fb[i] = force_byte[i];
        force_frames--;
      end
      if (corrupt_frames > 0) begin
        for (int unsigned s = 0; s < n; s++) begin
          fb[idx(0, 0, s)] = 8'h00;
          fb[idx(0, 1, s)] = 8'h00;
        end
        corrupt_frames--;
      end

      rec.plain = fb;
      rec.line  = new[frame_bytes];
      for (int unsigned i = 0; i < frame_bytes; i++) begin
        if (i < 3 * n) rec.line[i] = fb[i];
        else rec.line[i] = fb[i] ^ scr_seq[(i-3*n)%127];
      end
      // the far end computes B1 before the line adds its errors
      prev_line_bip = '0;
      foreach (rec.line[i]) prev_line_bip ^= rec.line[i];
      add_errors(rec);
      if (los_pattern) foreach (rec.line[i]) rec.line[i] = 8'h00;
      for (int unsigned i = 3 * n; i < frame_bytes; i++)
      rec.plain[i] = rec.line[i] ^ scr_seq[(i-3*n)%127];
      for (int unsigned i = 0; i < 3 * n; i++) rec.plain[i] = rec.line[i];
    endfunction

    function bit protected_byte(int unsigned i);
      int unsigned row = i / row_bytes;
      int unsigned col = (i % row_bytes) / sts_num;
      if (protect_frame && row == 0 && col < 2) return 1;
      if (protect_ptr && row == 3 && col < 2) return 1;
      if (protect_payload && col >= TOH_COLS) return 1;
      return 0;
    endfunction

    // Bit errors with gaps drawn uniformly around the mean of 1/ber
    function void add_errors(fzo_tb_frame rec);
      longint total = longint'(frame_bytes) * 8;
      longint mean;
      rec.bit_errors = 0;
      if (ber <= 0.0) return;
      mean = longint'(1.0 / ber);
      if (mean < 2) mean = 2;
      if (next_error < 0) next_error = longint'($urandom) % (2 * mean);
      while (next_error < total) begin
        int unsigned byte_pos = int'(next_error / 8);
        if (!protected_byte(byte_pos)) begin
          rec.line[byte_pos] ^= byte_t'(8'h80 >> (next_error % 8));
          rec.bit_errors++;
        end
        next_error += 1 + (longint'($urandom) % (2 * mean - 1));
      end
      next_error -= total;
    endfunction

    // ---- byte stream -------------------------------------------------------------

    function byte_t next_byte(longint cycle);
      byte_t value;
      if (cur == null || byte_index == frame_bytes) begin
        cur             = new();
        cur.number      = frame_count++;
        cur.sdh         = sdh;
        cur.start_cycle = cycle;
        if (plan != null) plan.frame_plan(this, cur.number);
        build(cur);
        done_q.push_back(cur);
        byte_index = 0;
      end
      value = cur.line[byte_index];
      if (probe_head >= 0 && cur.probe.exists(byte_index)) in_time[cur.probe[byte_index]] = cycle;
      byte_index++;
      return value;
    endfunction
  endclass

  // ===========================================================================
  // Gearbox
  // ===========================================================================

  class fzo_tb_gearbox;
    fzo_tb_line_src        src;
    bit             [63:0] shift;
    int unsigned           bits;
    longint                credit;
    longint                credit_step;
    int unsigned           owed;
    bit                    burst;
    int unsigned           burst_high;
    bit                    bursty;
    int unsigned           first_skip;
    bit                    started;

    function new(fzo_tb_line_src src, int unsigned bit_offset, int ppm);
      this.src    = src;
      credit_step = 64'd81_000_000 + 64'(81 * ppm);
      bursty      = 1;
      burst_high  = 1 + $urandom_range(0, 11);
      bits        = 0;
      first_skip  = bit_offset;
    endfunction

    function void set_ppm(int ppm);
      credit_step = 64'd81_000_000 + 64'(81 * ppm);
    endfunction

    // Drop bits from the stream, which moves the frame against the word grid.
    function void skip_bits(int unsigned count, longint cycle);
      while (count > 0) begin
        if (bits == 0) begin
          shift = {shift[55:0], src.next_byte(cycle)};
          bits  = 8;
        end
        bits--;
        count--;
      end
    endfunction

    // One core cycle. Returns 1 with a word when the gearbox presents one.
    function bit tick(longint cycle, output bit [31:0] word);
      bit send;
      if (!started) begin
        skip_bits(first_skip, cycle);
        started = 1;
      end
      credit += credit_step;
      if (credit >= 100_000_000) begin
        credit -= 100_000_000;
        owed++;
      end
      if (!bursty) send = owed > 0;
      else begin
        if (!burst && owed >= burst_high) begin
          burst      = 1;
          burst_high = 1 + $urandom_range(0, 11);
        end
        send = burst && owed > 0;
        if (owed == 0) burst = 0;
        if (owed > 16) send = 1;
      end
      word = '0;
      if (!send) return 0;
      owed--;
      while (bits < 32) begin
        shift = (shift << 8) | 64'(src.next_byte(cycle));
        bits += 8;
      end
      word = 32'(shift >> (bits - 32));
      bits -= 32;
      return 1;
    endfunction
  endclass

endpackage
