// =============================================================================
// fzo_tb_far_pkg.sv : far-end receiver of the transmitted line
// =============================================================================

package fzo_tb_far_pkg;

  import fzo_tb_pkg::*;

  typedef enum int {
    FAR_HUNT,
    FAR_NORM,
    FAR_AIS
  } far_state_e;

  // ===========================================================================
  // One SPE as it left the add side
  // ===========================================================================

  class fzo_tb_spe;
    byte_t       data   [];
    int unsigned frame;
    longint      number;
  endclass

  // Non-POH byte of an SPE of n members
  function automatic bit spe_payload(int unsigned index, int unsigned n);
    return (index % (SPE_COLS * n)) != 0;
  endfunction

  // ===========================================================================
  // Expected V5, J2 and K4 of a terminated tributary
  // ===========================================================================

  class fzo_tb_trib_poh;
    bit          sdh;
    bit   [ 2:0] label;
    bit          erdi;
    byte_t       ext_label;
    byte_t       j2           [16];

    // back-reporting answered by the correlator
    bit          rei;
    bit          rfi;
    bit          rdi;
    bit   [ 2:0] erdi_code;

    function new(bit sdh, bit [2:0] label, bit erdi, byte_t ext_label, string text);
      this.sdh       = sdh;
      this.label     = label;
      this.erdi      = erdi;
      this.ext_label = ext_label;
      erdi_code      = 3'b001;
      make_trace16(text, j2);
    endfunction

    // V5 with the given BIP-2 in bits 1 and 2. With ERDI, bit 8 is the
    // first bit of the code.
    function byte_t v5(bit [1:0] bip2);
      return {bip2, rei, rfi, label, erdi ? erdi_code[2] : rdi};
    endfunction

    // Bit of the 32-bit extended label frame at position pos, bit 1 first
    function bit ext_bit(int unsigned pos);
      bit [31:0] frame = {11'b0111_1111_110, 1'b0, ext_label, 12'b0};
      return frame[31-pos%32];
    endfunction

    // K4 from the add bus byte. Bits 2 to 4 and 8 always pass.
    function byte_t k4(byte_t add_k4, bit ext);
      byte_t value = add_k4;
      if (label == 3'b101) value[7] = ext;
      if (!sdh && erdi) value[3:1] = erdi_code;
      return value;
    endfunction
  endclass

  // ===========================================================================
  // Far-end tributary: VT pointer, VC stream and V5, J2, K4
  // ===========================================================================

  class fzo_tb_far_trib;
    int unsigned key;
    int unsigned kind;
    int unsigned width;
    int unsigned size;
    int unsigned range;

    // superframe as received, by multiframe phase
    byte_t       vbyte        [4];
    byte_t       body         [4] [];
    int          next_phase;
    bit          have_v1;
    byte_t       v1;

    // pointer interpretation
    far_state_e  state;
    int unsigned ptr;
    int          cand;
    int unsigned cand_cnt;
    just_e       just;
    bit   [15:0] word;
    bit          word_ready;
    bit          resync;

    // VC stream
    byte_t       stream       [$];
    bit          collecting;
    byte_t       prev_vc      [];
    bit          prev_valid;

    // expected content, -1 for any
    int          exp_label;
    bit          quick;

    // results
    int unsigned vc_count;
    int unsigned bip_checked;
    int unsigned bip_viol;
    int unsigned rei_sum;
    int unsigned rfi_count;
    int unsigned rdi_count;
    int unsigned rdi_run;
    int unsigned rdi_runs     [$];
    int unsigned ais_frames;
    int unsigned accept_count;
    int unsigned inc_count;
    int unsigned dec_count;
    int unsigned illegal;
    int unsigned label_errors;
    byte_t       v5_last;
    byte_t       j2_seen      [$];
    byte_t       k4_seen      [$];

    // transmit model: the add side's tributary, and the overhead expected
    // where the transmitter terminates it (null where it is passed)
    fzo_tb_trib     source;
    fzo_tb_trib_poh model;
    bit             source_synced;
    longint         source_next;
    // pointer frames read since the first AIS-V (-1 before it), and the
    // number of the VC being collected among those generated since then
    int             sent_count;
    int             stream_seq;
    // positions of the extended label frame that fit the next K4, 0 unknown
    bit    [31:0]   k4_fit;

    // results of the transmit model
    int unsigned vc_matched;
    int unsigned payload_errors;
    int unsigned v5_compared;
    int unsigned v5_wrong;
    int unsigned j2_compared;
    int unsigned j2_wrong;
    int unsigned k4_compared;
    int unsigned k4_wrong;
    int unsigned shown;

    function new(int unsigned key, int unsigned kind);
      this.key   = key;
      this.kind  = kind;
      width      = trib_width(kind);
      size       = 9 * width - 1;
      range      = 4 * size;
      state      = FAR_HUNT;
      cand       = -1;
      next_phase = -1;
      exp_label  = -1;
      sent_count = -1;
      stream_seq = -1;
      foreach (body[i]) body[i] = new[size];
    endfunction

    function void lose_sync();
      stream.delete();
      collecting    = 0;
      prev_valid    = 0;
      source_synced = 0;
      k4_fit        = '0;
    endfunction

    function void restart();
      state      = FAR_HUNT;
      cand       = -1;
      cand_cnt   = 0;
      next_phase = -1;
      have_v1    = 0;
      word_ready = 0;
      sent_count = -1;
      lose_sync();
    endfunction

    // Pointer of the frame that starts at V2. Out of AIS or hunt it takes
    // NDF or three equal pointers. A quick tributary takes the first normal
    // pointer, so that the V5 bytes right after a release are read before the
    // receiver under test has accepted. Its source must then not justify.
    function void pointer(output string fault);
      bit [9:0] value = word[9:0];
      fault  = "";
      just   = JUST_NONE;
      resync = 0;
      if (word != AIS_WORD && sent_count >= 0) sent_count++;
      if (word == AIS_WORD && sent_count < 0) sent_count = 0;
      if (word == AIS_WORD) begin
        state    = FAR_AIS;
        cand     = -1;
        cand_cnt = 0;
        ais_frames++;
        lose_sync();
        return;
      end
      if (word[11:10] != trib_ss(kind)) begin
        illegal++;
        fault = $sformatf("V1/V2 %04h has size bits %b", word, word[11:10]);
      end
      if (state == FAR_NORM) begin
        if (word[15:12] == NDF_ON && value < range) begin
          ptr    = value;
          resync = 1;
          lose_sync();
        end else if (word[15:12] == NDF_OFF && value == 10'(ptr)) begin
        end else if (word[15:12] == NDF_OFF && (value ^ 10'(ptr)) == I_MASK) begin
          just = JUST_INC;
          inc_count++;
        end else if (word[15:12] == NDF_OFF && (value ^ 10'(ptr)) == D_MASK) begin
          just = JUST_DEC;
          dec_count++;
        end else begin
          illegal++;
          fault = $sformatf("V1/V2 %04h against accepted %0d", word, ptr);
          state = FAR_HUNT;
          lose_sync();
        end
        return;
      end
      if (word[15:12] == NDF_ON && value < range) begin
        cand_cnt = 3;
        cand     = value;
      end else if (word[15:12] == NDF_OFF && value < range) begin
        cand_cnt = (int'(value) == cand) ? cand_cnt + 1 : 1;
        cand     = value;
      end else begin
        cand_cnt = 0;
        cand     = -1;
      end
      if (cand_cnt < 3 && !(quick && cand_cnt > 0)) return;
      state  = FAR_NORM;
      ptr    = cand;
      resync = 1;
      accept_count++;
      lose_sync();
    endfunction

    function void push(byte_t value, bit start, ref string fault);
      if (start) begin
        if (collecting && stream.size() != 0 && fault == "")
          fault = $sformatf("V5 after %0d bytes of a VC of %0d", stream.size(), range);
        stream.delete();
        collecting = 1;
        // A V5 after the next V1, in the last quarter of the pointer frame,
        // falls under the mode chosen at that V1 (transmit specification,
        // section 8.1). The last AIS-V pointer frame then already ends with
        // the first generated VC.
        stream_seq = (sent_count > 0) ? sent_count - 1 + int'(ptr >= 3 * size) : -1;
      end
      if (!collecting) return;
      stream.push_back(value);
      if (stream.size() == range) begin
        byte_t vc[] = new[range];
        foreach (vc[i]) vc[i] = stream[i];
        stream.delete();
        vc_done(vc, fault);
      end
    endfunction

    // Pointer frame V2 to V1: bodies of phases 1, 2, 3 and 0, with V3 as
    // data in a decrement and the byte after V3 as stuff in an increment
    function void pointer_frame(ref string fault);
      int unsigned old_ptr = ptr;
      pointer(fault);
      if (state != FAR_NORM) return;
      if (resync) old_ptr = ptr;
      if (just == JUST_INC) ptr = (ptr + 1) % range;
      if (just == JUST_DEC) ptr = (ptr + range - 1) % range;
      for (int unsigned i = 0; i < size; i++) push(body[1][i], i == old_ptr, fault);
      if (just == JUST_DEC) push(vbyte[2], ptr == size - 1, fault);
      for (int unsigned q = 1; q < 4; q++)
      for (int unsigned i = 0; i < size; i++) begin
        int unsigned pos = q * size + i;
        if (q == 1 && i == 0 && just == JUST_INC) continue;
        push(body[(q+1)%4][i], pos == ptr, fault);
      end
    endfunction

    function void vc_done(const ref byte_t vc[], ref string fault);
      byte_t    v5 = vc[0];
      bit [1:0] bip2 = '0;
      bit       bip_known = prev_valid;
      vc_count++;
      v5_last = v5;
      if (prev_valid) begin
        bip_checked++;
        bip2 = bip2_of(bip8(prev_vc, 0, prev_vc.size()));
        if (bip2 != v5[7:6]) begin
          bip_viol++;
          if (fault == "") fault = $sformatf("V5 %02h BIP-2 wrong", v5);
        end
      end
      prev_vc    = vc;
      prev_valid = 1;
      rei_sum += v5[5];
      rfi_count += v5[4];
      if (exp_label >= 0 && v5[3:1] != 3'(exp_label)) label_errors++;
      if (v5[0]) begin
        rdi_count++;
        rdi_run++;
      end else if (rdi_run > 0) begin
        rdi_runs.push_back(rdi_run);
        rdi_run = 0;
      end
      j2_seen.push_back(vc[size]);
      k4_seen.push_back(vc[3*size]);
      if (j2_seen.size() > 64) void'(j2_seen.pop_front());
      if (k4_seen.size() > 64) void'(k4_seen.pop_front());
      if (source != null) check_vc(vc, bip2, bip_known, fault);
    endfunction

    // ---- transmit model ------------------------------------------------------------

    function bit overhead_place(int unsigned i);
      return i == 0 || i == size || i == 3 * size;
    endfunction

    function void note(string msg, ref string fault);
      string text = $sformatf("tributary %0d VC %0d: %s", source.index, vc_count, msg);
      if (shown < 4) $display("far-end %s", text);
      shown++;
      if (fault == "") fault = text;
    endfunction

    // Start of the add side's VC in source.sent: the one after the last VC
    // matched, or after a loss of alignment the kept VC whose bytes outside
    // V5, J2 and K4 are those received
    function int source_vc(const ref byte_t vc[], ref string fault);
      int at = -1;
      if (source_synced) begin
        at = int'(source_next - source.sent_base);
        if (at < 0 || at + int'(range) > source.sent.size()) begin
          payload_errors++;
          note("not among the VCs the add side gave", fault);
          source_synced = 0;
          return -1;
        end
      end else begin
        foreach (source.spe_start[j]) begin
          int first = int'(source.spe_start[j] - source.sent_base);
          bit same = first >= 0 && first + int'(range) <= source.sent.size();
          for (int unsigned i = 1; i < range && same; i++)
          if (!overhead_place(i) && source.sent[first+i] != vc[i]) same = 0;
          if (same) begin
            at = first;
            break;
          end
        end
        if (at < 0) begin
          payload_errors++;
          note("matches no VC of the add side", fault);
          return -1;
        end
        source_synced = 1;
      end
      source_next = source.sent_base + at + range;
      return at;
    endfunction

    // Every byte of the VC against the add side's, except the V5, J2 and K4
    // of a terminated tributary, which are compared with the expected
    // overhead. A terminated VC that started before the first AIS-V was
    // read is sent before the generator took the tributary over, so its
    // overhead is not compared.
    function void check_vc(const ref byte_t vc[], input bit [1:0] bip2, input bit bip_known,
                           ref string fault);
      int    at = source_vc(vc, fault);
      bit    same = (at >= 0);
      byte_t want;
      byte_t mask;

      // payload
      for (int unsigned i = 0; i < range && at >= 0; i++) begin
        if (overhead_place(i) || source.sent[at+i] == vc[i]) continue;
        payload_errors++;
        same = 0;
        note($sformatf("byte %0d is %02h, add side sent %02h", i, vc[i], source.sent[at+i]), fault);
        break;
      end
      if (same) vc_matched++;

      // passed overhead
      if (model == null) begin
        if (at < 0) return;
        compare_byte("V5", vc[0], source.sent[at], 8'hFF, v5_compared, v5_wrong, fault);
        compare_byte("J2", vc[size], source.sent[at+size], 8'hFF, j2_compared, j2_wrong, fault);
        compare_byte("K4", vc[3*size], source.sent[at+3*size], 8'hFF, k4_compared, k4_wrong, fault);
        return;
      end
      if (stream_seq < 0) return;

      // generated V5, J2 at its message position, and K4
      mask = bip_known ? 8'hFF : 8'h3F;
      compare_byte("V5", vc[0], model.v5(bip2), mask, v5_compared, v5_wrong, fault);
      compare_byte("J2", vc[size], model.j2[stream_seq%16], 8'hFF, j2_compared, j2_wrong, fault);
      want = model.k4((at >= 0) ? source.sent[at+3*size] : source.k4, ext_next(vc[3*size][7]));
      compare_byte("K4", vc[3*size], want, 8'hFF, k4_compared, k4_wrong, fault);
    endfunction

    function void compare_byte(string what, byte_t got, byte_t want, byte_t mask,
                               ref int unsigned compared, ref int unsigned wrong, ref string fault);
      compared++;
      if (((got ^ want) & mask) == 0) return;
      wrong++;
      note($sformatf("%s %02h, expected %02h under mask %02h", what, got, want, mask), fault);
    endfunction

    // Bit 1 of a K4 under label 101: the received bit when some position of
    // the extended label frame still fits every K4 since alignment, its
    // inverse otherwise. The frame position advances at every K4 byte.
    function bit ext_next(bit got);
      bit [31:0] fit = '0;
      if (model.label != 3'b101) return 0;
      for (int unsigned p = 0; p < 32; p++)
      if ((k4_fit == 0 || k4_fit[p]) && model.ext_bit(p) == got) fit[(p+1)%32] = 1;
      if (fit != 0) begin
        k4_fit = fit;
        return got;
      end
      for (int unsigned p = 0; p < 32; p++) if (model.ext_bit(p) == got) fit[(p+1)%32] = 1;
      k4_fit = fit;
      return !got;
    endfunction

    // One SPE's share of the tributary in the given phase
    function void spe_in(int unsigned phase, ref string fault);
      if (next_phase >= 0 && int'(phase) != next_phase) begin
        have_v1    = 0;
        word_ready = 0;
        lose_sync();
      end
      next_phase = (phase + 1) % 4;
      if (phase == 1) begin
        word       = {v1, vbyte[1]};
        word_ready = have_v1;
      end
      if (phase == 0) begin
        if (word_ready) pointer_frame(fault);
        word_ready = 0;
        v1         = vbyte[0];
        have_v1    = 1;
      end
    endfunction
  endclass

  // ===========================================================================
  // Far-end TU-3: pointer, VC-3 stream and its checks
  // ===========================================================================

  localparam int unsigned TU3_POS = 765;
  localparam int unsigned TU3_COLS = 85;
  localparam int unsigned TUG3_COLS = 86;
  localparam int unsigned TU3_REST = 595;

  // TU-3 position P lies in VC-4 row (P/85 + 2) mod 9 and TUG-3 column
  // 1 + P mod 85, counted from the pointer column
  function automatic int unsigned tu3_row(int unsigned pos);
    return (pos / TU3_COLS + 2) % ROWS;
  endfunction

  class fzo_tb_far_tu3;
    int unsigned slot;

    // TUG-3 columns of the VC-4 before, whose rows 2 to 8 start a pointer frame
    byte_t       held         [ROWS] [TUG3_COLS];
    bit          have_held;

    // pointer interpretation, frames numbered by the VC-4 of their H3
    far_state_e  state;
    int unsigned ptr;
    int          cand;
    int unsigned cand_cnt;
    just_e       just;
    int          last_move;

    // VC-3 stream
    byte_t       stream       [$];
    bit          collecting;
    int          vc_frame;
    byte_t       prev_vc      [];
    bit          prev_valid;

    // add-side VC-3s and the windows, in add frames, where they are not
    // compared (skip) or must be unequipped (zero)
    fzo_tb_spe   ref_q        [$];
    bit          ref_synced;
    int          frame_offset;
    bit          offset_known;
    int          skip_from;
    int          skip_to;
    int          zero_from;
    int          zero_to;
    bit          skip_b3;
    int          exp_c2;

    // all-ones check of the pointer frames sent as AIS
    bit          prev_ais;
    bit          prev_all_ones;
    string       prev_odd;

    // results
    int unsigned frames_read;
    int unsigned vc_count;
    int unsigned vc_matched;
    int unsigned b3_checked;
    int unsigned b3_viol;
    int unsigned accept_count;
    int unsigned ais_frames;
    int unsigned ais_checked;
    int unsigned ais_not_ones;
    int unsigned zero_checked;
    int unsigned zero_bad;
    int unsigned inc_count;
    int unsigned dec_count;
    int unsigned ndf_count;
    int unsigned illegal;
    int unsigned payload_errors;
    byte_t       c2_last;
    byte_t       g1_last;
    byte_t       j1_seen      [$];

    function new(int unsigned slot);
      this.slot = slot;
      state     = FAR_HUNT;
      cand      = -1;
      last_move = -100;
      skip_from = -1;
      skip_to   = -1;
      zero_from = -1;
      zero_to   = -1;
      skip_b3   = 1;
      exp_c2    = -1;
    endfunction

    function void lose_sync();
      stream.delete();
      collecting = 0;
      prev_valid = 0;
      ref_synced = 0;
    endfunction

    function bit in_window(int frame, int from, int upto);
      int add_frame = frame + frame_offset;
      return offset_known && from >= 0 && add_frame >= from && add_frame <= upto;
    endfunction

    // TUG-3 columns of one VC-4 of n members, TUG-3 m in member m
    function void vc4_in(const ref byte_t spe[], input int unsigned member, input int frame,
                         ref string fault);
      byte_t rows[ROWS][TUG3_COLS];
      for (int unsigned r = 0; r < ROWS; r++)
      for (int unsigned j = 0; j < TUG3_COLS; j++)
      rows[r][j] = spe[r*3*SPE_COLS+(j+1)*3+member];
      if (have_held) pointer_frame(rows, frame - 1, fault);
      held      = rows;
      have_held = 1;
    endfunction

    function void pointer(bit [15:0] word, int frame, ref string fault);
      bit [9:0] value = word[9:0];
      just = JUST_NONE;
      if (word == AIS_WORD) begin
        state    = FAR_AIS;
        cand     = -1;
        cand_cnt = 0;
        ais_frames++;
        lose_sync();
        return;
      end
      if (word[11:10] != 2'b10 || (word[15:12] != NDF_ON && word[15:12] != NDF_OFF)) begin
        illegal++;
        if (fault == "") fault = $sformatf("TU-3 H1/H2 %04h badly coded", word);
      end
      if (state == FAR_NORM) begin
        if (word[15:12] == NDF_ON && value < TU3_POS) begin
          if (frame - last_move < 4) begin
            illegal++;
            if (fault == "") fault = $sformatf("TU-3 NDF %0d frames after a move", frame - last_move);
          end
          ptr       = value;
          last_move = frame;
          ndf_count++;
          lose_sync();
        end else if (word[15:12] == NDF_OFF && value == 10'(ptr)) begin
        end else if (word[15:12] == NDF_OFF && (value ^ 10'(ptr)) inside {I_MASK, D_MASK}) begin
          if (frame - last_move < 4) begin
            illegal++;
            if (fault == "")
              fault = $sformatf("TU-3 justification %0d frames after a move", frame - last_move);
          end
          if ((value ^ 10'(ptr)) == I_MASK) begin
            just = JUST_INC;
            ptr  = (ptr + 1) % TU3_POS;
            inc_count++;
          end else begin
            just = JUST_DEC;
            ptr  = (ptr + TU3_POS - 1) % TU3_POS;
            dec_count++;
          end
          last_move = frame;
        end else begin
          illegal++;
          if (fault == "") fault = $sformatf("TU-3 H1/H2 %04h against accepted %0d", word, ptr);
          state = FAR_HUNT;
          cand  = -1;
          lose_sync();
        end
        return;
      end
      if (word[15:12] == NDF_ON && value < TU3_POS) begin
        cand_cnt = 3;
        cand     = value;
      end else if (word[15:12] == NDF_OFF && value < TU3_POS) begin
        cand_cnt = (int'(value) == cand) ? cand_cnt + 1 : 1;
        cand     = value;
      end else begin
        cand_cnt = 0;
        cand     = -1;
      end
      if (cand_cnt < 3) return;
      state     = FAR_NORM;
      ptr       = cand;
      last_move = -100;
      accept_count++;
      lose_sync();
    endfunction

    // Pointer frame from the held H3 to the H2 of the next VC-4
    function void pointer_frame(const ref byte_t next[ROWS][TUG3_COLS], input int frame,
                                ref string fault);
      bit    [15:0] word = {held[0][0], held[1][0]};
      byte_t        pos  [TU3_POS + 1];
      bit           ones = (held[2][0] == 8'hFF);
      string        odd = ones ? "" : $sformatf("H3 %02h", held[2][0]);
      int           first;
      frames_read++;
      pos[0] = held[2][0];
      for (int unsigned k = 0; k < TU3_POS; k++) begin
        int unsigned r = tu3_row(k);
        pos[k+1] = (r >= 2) ? held[r][1+k%TU3_COLS] : next[r][1+k%TU3_COLS];
        if (pos[k+1] != 8'hFF && ones) odd = $sformatf("position %0d %02h", k, pos[k+1]);
        if (pos[k+1] != 8'hFF) ones = 0;
      end

      // Every frame sent as AIS but the last must be all ones. The last may
      // already carry the payload of the source, because the mode that
      // ends AIS is taken at the H3 after that frame's pointer left.
      if (word == AIS_WORD && prev_ais) begin
        ais_checked++;
        if (!prev_all_ones) begin
          ais_not_ones++;
          $display("far-end TU-3 slot %0d: frame %0d sent as AIS has %s", slot, frame - 1, prev_odd);
          if (fault == "")
            fault = $sformatf("TU-3 slot %0d frame %0d sent as AIS has %s", slot, frame - 1, prev_odd);
        end
      end
      prev_ais      = (word == AIS_WORD);
      prev_all_ones = ones;
      prev_odd      = odd;

      pointer(word, frame, fault);
      if (state != FAR_NORM) return;
      first = (just == JUST_DEC) ? -1 : (just == JUST_INC) ? 1 : 0;
      for (int k = first; k < int'(TU3_POS); k++) begin
        if (k == int'(ptr)) begin
          if (collecting && stream.size() != 0 && fault == "")
            fault = $sformatf("TU-3 J1 after %0d bytes of a VC-3", stream.size());
          stream.delete();
          collecting = 1;
          vc_frame   = frame;
        end
        if (!collecting) continue;
        stream.push_back(pos[k+1]);
        if (stream.size() == TU3_POS) begin
          byte_t vc[] = new[TU3_POS];
          foreach (vc[i]) vc[i] = stream[i];
          stream.delete();
          vc_done(vc, vc_frame, fault);
        end
      end
    endfunction

    function void vc_done(const ref byte_t vc[], input int frame, ref string fault);
      bit skip;
      vc_count++;
      j1_seen.push_back(vc[0]);
      if (j1_seen.size() > 64) void'(j1_seen.pop_front());
      c2_last = vc[2*TU3_COLS];
      g1_last = vc[3*TU3_COLS];
      skip = in_window(frame, skip_from, skip_to);
      if (prev_valid && !(skip && skip_b3)) begin
        b3_checked++;
        if (bip8(prev_vc, 0, TU3_POS) != vc[TU3_COLS]) begin
          b3_viol++;
          if (fault == "") fault = $sformatf("TU-3 VC-3 B3 %02h, expected %02h", vc[TU3_COLS],
                                             bip8(prev_vc, 0, TU3_POS));
        end
      end
      prev_vc    = vc;
      prev_valid = 1;
      if (in_window(frame, zero_from, zero_to)) begin
        zero_checked++;
        foreach (vc[i])
        if (i != TU3_COLS && vc[i] != 8'h00) begin
          zero_bad++;
          if (fault == "")
            fault = $sformatf("TU-3 unequipped VC-3 byte %0d is %02h", i, vc[i]);
          break;
        end
      end
      if (skip) begin
        ref_synced = 0;
        return;
      end
      if (exp_c2 >= 0 && vc[2*TU3_COLS] != byte_t'(exp_c2) && fault == "")
        fault = $sformatf("TU-3 C2 %02h, expected %02h", vc[2*TU3_COLS], exp_c2);
      compare(vc, frame, fault);
    endfunction

    // First VC-3 after a loss of alignment found among the add side's by its
    // payload, every later one the next
    function void compare(const ref byte_t vc[], input int frame, ref string fault);
      fzo_tb_spe ref_vc;
      if (!ref_synced) begin
        int found = -1;
        foreach (ref_q[q]) begin
          bit same = 1;
          for (int unsigned i = 1; i < TU3_POS && same; i += 5)
          if (i % TU3_COLS != 0 && ref_q[q].data[i] != vc[i]) same = 0;
          if (same) begin
            found = q;
            break;
          end
        end
        if (found < 0) begin
          payload_errors++;
          if (fault == "") fault = $sformatf("TU-3 VC-3 %0d matches no add-side VC-3", vc_count);
          return;
        end
        repeat (found) void'(ref_q.pop_front());
        ref_synced = 1;
        if (!offset_known) begin
          frame_offset = int'(ref_q[0].frame) - frame;
          offset_known = 1;
        end
      end
      if (ref_q.size() == 0) begin
        payload_errors++;
        if (fault == "") fault = "TU-3 VC-3 sent before the add side gave it";
        return;
      end
      ref_vc = ref_q.pop_front();
      foreach (vc[i]) begin
        if (i % TU3_COLS == 0 || ref_vc.data[i] == vc[i]) continue;
        payload_errors++;
        if (fault == "")
          fault = $sformatf("TU-3 VC-3 %0d byte %0d is %02h, add side sent %02h (add VC-3 %0d)",
                            vc_count, i, vc[i], ref_vc.data[i], ref_vc.number);
        return;
      end
      vc_matched++;
    endfunction
  endclass

  // ===========================================================================
  // Far-end path: pointer interpreter, SPE stream, POH and payload checks
  // ===========================================================================

  class fzo_tb_far_path;
    int unsigned head;
    int unsigned size;
    int unsigned slot           [ $];

    // pointer interpretation
    far_state_e  state;
    int unsigned ptr;
    int          cand;
    int unsigned cand_cnt;
    longint      last_move;
    just_e       just;
    bit          resync;

    // SPE stream from the last accepted J1
    byte_t       stream         [ $];
    bit          collecting;
    int unsigned j1_frame;
    byte_t       prev_spe       [];
    bit          prev_valid;

    // add-side SPEs, oldest first
    fzo_tb_spe   ref_q          [ $];
    bit          ref_synced;
    bit          compare_on;
    int          ais_from;
    int          ais_to;
    int          skip_from;
    int          skip_to;
    bit          skip_zero;
    int          exp_c2;
    byte_t       exp_j1         [ $];
    int          frame_offset;
    bit          offset_known;

    // results
    int unsigned spe_count;
    int unsigned spe_matched;
    int unsigned b3_checked;
    int unsigned b3_viol;
    int unsigned rei_sum;
    int unsigned rdi_frames;
    byte_t       g1_last;
    byte_t       c2_last;
    byte_t       j1_seen        [ $];
    int unsigned inc_count;
    int unsigned dec_count;
    int unsigned ndf_count;
    int unsigned accept_count;
    int unsigned ais_frames;
    int unsigned payload_errors;

    // TUG-3s of an AU-4: 0 none, 1 TU-3, 2 TUG-2s, per member
    bit             has_tug3;
    int unsigned    tug3_kind[3];
    fzo_tb_far_tu3  tu3[3];
    int             tug_col_trib[3][SPE_COLS];
    int unsigned    tug_col_v[3][SPE_COLS];
    fzo_tb_far_trib tug_trib[3][int unsigned];

    // VT structure of an STS-1
    bit             lo_vt;
    int             col_trib[SPE_COLS];
    int unsigned    col_v   [SPE_COLS];
    fzo_tb_far_trib trib[int unsigned];

    function new(int unsigned head, const ref int unsigned slots[$]);
      this.head  = head;
      this.slot  = slots;
      size       = slots.size();
      state      = FAR_HUNT;
      cand       = -1;
      last_move  = -100;
      compare_on = 1;
      skip_from  = -1;
      ais_from   = -1;
      ais_to     = -1;
      skip_to    = -1;
      exp_c2     = -1;
    endfunction

    // Whether the last J1 bytes are the expected message in some phase
    function bit j1_message_ok(int unsigned count);
      int unsigned len = exp_j1.size();
      if (j1_seen.size() < count) return 0;
      for (int unsigned phase = 0; phase < len; phase++) begin
        bit same = 1;
        for (int unsigned i = 0; i < count && same; i++)
        if (j1_seen[j1_seen.size()-count+i] != exp_j1[(phase+i)%len]) same = 0;
        if (same) return 1;
      end
      return 0;
    endfunction

    function void lose_sync();
      stream.delete();
      collecting = 0;
      prev_valid = 0;
      ref_synced = 0;
    endfunction

    // Column map and tributaries of the add side's VT structure
    function void set_vt(fzo_tb_path src);
      lo_vt    = 1;
      col_trib = src.col_trib;
      col_v    = src.col_v;
      trib.delete();
      foreach (src.trib[k]) trib[k] = new(k, src.trib[k].kind);
    endfunction

    // TU-3 in TUG-3 m of an AU-4
    function fzo_tb_far_tu3 set_tu3(int unsigned member);
      has_tug3          = 1;
      tug3_kind[member] = 1;
      tu3[member]       = new(slot[member]);
      return tu3[member];
    endfunction

    // TUG-2s in TUG-3 m, columns and tributaries of the add side's
    function void set_tug2(int unsigned member, int col_map[SPE_COLS], int unsigned v_map[SPE_COLS],
                           int unsigned kinds[int unsigned]);
      has_tug3             = 1;
      tug3_kind[member]    = 2;
      tug_col_trib[member] = col_map;
      tug_col_v[member]    = v_map;
      tug_trib[member].delete();
      foreach (kinds[k]) tug_trib[member][k] = new(k, kinds[k]);
    endfunction

    // TUG-3s of one VC-4. Its H4 gives the multiframe phase of the TUG-2s.
    function void au4_spe(const ref byte_t spe[], input int frame, ref string fault);
      int unsigned row = 3 * SPE_COLS;
      int unsigned phase = (spe[5*row][1:0] + 3) % 4;
      for (int unsigned m = 0; m < 3; m++) begin
        string where = "";
        if (tug3_kind[m] == 1) tu3[m].vc4_in(spe, m, frame, where);
        if (tug3_kind[m] == 2) begin
          for (int unsigned r = 0; r < ROWS; r++)
          for (int unsigned c = 0; c < SPE_COLS; c++) begin
            fzo_tb_far_trib t;
            int unsigned    v;
            if (tug_col_trib[m][c] < 0) continue;
            t = tug_trib[m][tug_col_trib[m][c]];
            v = tug_col_v[m][c];
            if (r == 0 && v == 0) t.vbyte[phase] = spe[r*row+c*3+m];
            else t.body[phase][t.width*r+v-1] = spe[r*row+c*3+m];
          end
          foreach (tug_trib[m][k]) begin
            string here = "";
            tug_trib[m][k].spe_in(phase, here);
            if (here != "" && where == "") where = $sformatf("tributary %0d: %s", k, here);
          end
        end
        if (where != "" && fault == "")
          fault = $sformatf("path %0d TUG-3 %0d: %s", head, m, where);
      end
    endfunction

    // Tributary bytes of one SPE. The H4 of an SPE carries the phase of the
    // next one.
    function void vt_spe(const ref byte_t spe[], ref string fault);
      int unsigned phase = (spe[5*SPE_COLS][1:0] + 3) % 4;
      for (int unsigned r = 0; r < ROWS; r++)
      for (int unsigned c = 0; c < SPE_COLS; c++) begin
        fzo_tb_far_trib t;
        int unsigned    v;
        if (col_trib[c] < 0) continue;
        t = trib[col_trib[c]];
        v = col_v[c];
        if (r == 0 && v == 0) t.vbyte[phase] = spe[r*SPE_COLS+c];
        else t.body[phase][t.width*r+v-1] = spe[r*SPE_COLS+c];
      end
      foreach (trib[k]) begin
        string where = "";
        trib[k].spe_in(phase, where);
        if (where != "" && fault == "")
          fault = $sformatf("path %0d tributary %0d: %s", head, k, where);
      end
    endfunction
  endclass

  // ===========================================================================
  // Far-end receiver
  // ===========================================================================

  class fzo_tb_far_end;
    int unsigned           sts_num;
    int unsigned           frame_bytes;
    int unsigned           row_bytes;
    int unsigned           frame_cycles;
    bit                    sdh;
    string                 error;

    // expected content
    bit                    dcc_on;
    bit                    dcc_check;
    bit                    m0m1_on;
    bit                    expect_ais_l;
    bit                    ais_l_now;
    bit                    toh_check;
    byte_t                 exp_k1;
    byte_t                 exp_k2;
    byte_t                 exp_s1;
    byte_t                 exp_z0;
    byte_t                 exp_j0;

    // framing
    bit                    in_frame;
    bit             [31:0] words                  [ $];
    longint                word_cycle             [ $];
    longint                frame_cycle;
    int unsigned           frame_number;
    byte_t                 cur                    [];
    byte_t                 prev                   [];
    byte_t                 prev_line              [];
    bit                    have_prev;
    int unsigned           valid_words;

    // paths and slot owners
    fzo_tb_far_path        path[int unsigned];
    int unsigned           slot_head              [];

    // results
    int unsigned           frames_checked;
    int unsigned           b1_checked;
    int unsigned           b1_viol;
    int unsigned           b2_viol;
    int unsigned           bip_history            [ $];
    int unsigned           rei_l_sum;
    int unsigned           rdi_l_frames;
    bit                    rdi_l_now;
    int unsigned           rdi_l_run;
    int unsigned           rdi_l_runs             [ $];
    int unsigned           ais_l_frames;
    int unsigned           illegal_ptr;
    int unsigned           dcc_checked;
    byte_t                 dcc_last[int unsigned];

    function new(int unsigned sts_num, bit sdh);
      this.sts_num = sts_num;
      this.sdh     = sdh;
      row_bytes    = COLS * sts_num;
      frame_bytes  = ROWS * row_bytes;
      frame_cycles = 250 * sts_num;
      slot_head    = new[sts_num];
      foreach (slot_head[i]) slot_head[i] = 'hFFFF;
      dcc_on    = 1;
      dcc_check = 1;
      toh_check = 1;
      scr_init();
    endfunction

    function int unsigned idx(int unsigned row, int unsigned col, int unsigned slot);
      return row * row_bytes + col * sts_num + slot;
    endfunction

    function void flag(string msg);
      if (error == "") error = $sformatf("far-end frame %0d: %s", frame_number, msg);
    endfunction

    function fzo_tb_far_path add_path(int unsigned head, const ref int unsigned slots[$]);
      fzo_tb_far_path p = new(head, slots);
      path[head] = p;
      foreach (slots[i]) slot_head[slots[i]] = head;
      return p;
    endfunction

    // Starts over after a reset of the transmitter
    function void restart();
      in_frame  = 0;
      have_prev = 0;
      words.delete();
      word_cycle.delete();
      dcc_last.delete();
      foreach (path[h]) begin
        path[h].state     = FAR_HUNT;
        path[h].cand      = -1;
        path[h].cand_cnt  = 0;
        path[h].last_move = -100;
        path[h].lose_sync();
        path[h].offset_known = 0;
        foreach (path[h].trib[k]) path[h].trib[k].restart();
      end
    endfunction

    // ---- word stream -------------------------------------------------------------

    // The frame is found from A1/A2 at a word boundary and then held. A wrong
    // A1/A2 in a later frame is an error, not a new search.
    function void sample (bit [31:0] data, longint cycle);
      int unsigned quarter = sts_num / 4;
      valid_words++;
      if (!in_frame) begin
        if (words.size() == 0 && data != 32'hF6F6F6F6) return;
        words.push_back(data);
        word_cycle.push_back(cycle);
        if (words.size() <= quarter) begin
          if (data != 32'hF6F6F6F6) hunt_again();
          return;
        end
        if (data == 32'h28282828) begin
          if (words.size() == 2 * quarter) in_frame = 1;
          return;
        end

        // an A1 run longer than one frame's: slide over it
        if (data == 32'hF6F6F6F6 && words.size() == quarter + 1) begin
          void'(words.pop_front());
          void'(word_cycle.pop_front());
          return;
        end
        hunt_again();
        return;
      end
      words.push_back(data);
      word_cycle.push_back(cycle);
      if (words.size() == frame_bytes / 4) begin
        int cut = have_prev ? 0 : restart_at();
        // The first sys_fp after reset re-phases the system timing and cuts
        // the frame in progress short (elastic store specification, section
        // 3.2), so a first frame that holds a second frame start is dropped
        // up to that start.
        if (cut > 0) begin
          words      = words[cut:$];
          word_cycle = word_cycle[cut:$];
          return;
        end
        cur = new[frame_bytes];
        foreach (words[w]) for (int b = 0; b < 4; b++) cur[4*w+b] = data_byte(words[w], b);
        if (have_prev && word_cycle[0] - frame_cycle != frame_cycles)
          flag($sformatf(
               "frame started %0d cycles after the last one, expected %0d",
               word_cycle[0] - frame_cycle,
               frame_cycles
               ));
        frame_cycle = word_cycle[0];
        words.delete();
        word_cycle.delete();
        frame();
        frame_number++;
      end
    endfunction

    // Word index of a frame start after word 0, or 0 if there is none
    function int restart_at();
      int unsigned quarter = sts_num / 4;
      for (int k = 1; k + 2 * quarter <= words.size(); k++) begin
        bit start = 1;
        for (int unsigned i = 0; i < quarter && start; i++)
        if (words[k+i] != 32'hF6F6F6F6 || words[k+quarter+i] != 32'h28282828) start = 0;
        if (start) return k;
      end
      return 0;
    endfunction

    function void hunt_again();
      words.delete();
      word_cycle.delete();
    endfunction

    static function byte_t data_byte(bit [31:0] word, int b);
      return word[31-8*b-:8];
    endfunction

    // ---- frame ---------------------------------------------------------------------

    function void frame();
      byte_t line [] = cur;
      byte_t plain[] = new[frame_bytes];
      foreach (line[i])
      plain[i] = (i < 3 * sts_num) ? line[i] : line[i] ^ scr_seq[(i-3*sts_num)%127];
      cur = plain;
      frames_checked++;
      ais_l_now = (cur[idx(4, 2, 0)][2:0] == 3'b111);
      check_framing();
      check_bips(line);
      check_line_oh();
      if (!ais_l_now && toh_check) check_toh_values();
      if (have_prev) foreach (path[h]) period(path[h]);
      prev      = cur;
      prev_line = line;
      have_prev = 1;
    endfunction

    function void check_framing();
      for (int unsigned s = 0; s < sts_num; s++)
      if (cur[idx(0, 0, s)] != A1_BYTE || cur[idx(0, 1, s)] != A2_BYTE)
        flag($sformatf("slot %0d A1/A2 %02h %02h", s, cur[idx(0, 0, s)], cur[idx(0, 1, s)]));
    endfunction

    // B1 over the whole previous frame as sent, B2 per slot over its line
    // overhead and SPE before scrambling
    function void check_bips(const ref byte_t line[]);
      byte_t b1 = '0;
      if (!have_prev) return;
      foreach (prev_line[i]) b1 ^= prev_line[i];
      b1_checked++;
      b1_viol += popcount8(b1 ^ cur[idx(1, 0, 0)]);
      bip_history.push_back(b1_viol * 1000 + b2_viol);
      if (bip_history.size() > 8) void'(bip_history.pop_front());
      if (ais_l_now) return;
      for (int unsigned s = 0; s < sts_num; s++) begin
        byte_t b2 = '0;
        for (int unsigned r = 0; r < ROWS; r++)
        for (int unsigned c = 0; c < COLS; c++)
        if (r >= 3 || c >= TOH_COLS) b2 ^= prev[idx(r, c, s)];
        b2_viol += popcount8(b2 ^ cur[idx(4, 0, s)]);
      end
    endfunction

    function void check_line_oh();
      byte_t       k2 = cur[idx(4, 2, 0)];
      int unsigned m0 = 2 * sts_num / 3 + 1;
      int unsigned m1 = 2 * sts_num / 3 + 2;
      int unsigned rei;

      // RDI-L and AIS-L in K2 bits 6 to 8
      rdi_l_now = (k2[2:0] == 3'b110);
      if (rdi_l_now) begin
        rdi_l_frames++;
        rdi_l_run++;
      end else if (rdi_l_run > 0) begin
        rdi_l_runs.push_back(rdi_l_run);
        rdi_l_run = 0;
      end
      if (k2[2:0] == 3'b111) begin
        ais_l_frames++;
        if (!expect_ais_l) flag("AIS-L in K2");
      end

      // REI-L
      rei = cur[idx(8, 1, m1)];
      if (sts_num == 12 && rei > 96) rei = 0;
      if (m0m1_on && sts_num == 192) rei = cur[idx(8, 1, m0)] * 256 + rei;
      rei_l_sum += rei;

      // DCC and order wire advance by one request per frame. AIS-L sets the
      // line overhead (D4 to D12 and E2) to all ones, and the check takes the
      // sequence up again after it.
      for (int unsigned i = 0; i < 12; i++) begin
        if (ais_l_now && i >= 3) dcc_last.delete(i);
        else check_dcc(i, dcc_at(i));
      end
      for (int unsigned i = 0; i < 3; i++) begin
        if (ais_l_now && i == 2) dcc_last.delete(16 + i);
        else check_dcc(16 + i, ow_at(i));
      end
    endfunction

    function byte_t dcc_at(int unsigned index);
      if (index < 3) return cur[idx(2, index, 0)];
      return cur[idx(5+(index-3)/3, (index-3)%3, 0)];
    endfunction

    function byte_t ow_at(int unsigned index);
      case (index)
        0:       return cur[idx(1, 1, 0)];
        1:       return cur[idx(1, 2, 0)];
        default: return cur[idx(8, 2, 0)];
      endcase
    endfunction

    function void check_dcc(int unsigned key, byte_t value);
      if (!dcc_check) return;
      if (!dcc_on) begin
        if (value != 8'hFF)
          flag($sformatf("DCC/order-wire byte %0d is %02h with the ports off", key, value));
        return;
      end
      if (!dcc_last.exists(key) && value == 8'hFF) return;
      if (dcc_last.exists(key) && value != byte_t'(dcc_last[key] + 1))
        flag($sformatf("DCC/order-wire byte %0d is %02h after %02h", key, value, dcc_last[key]));
      dcc_last[key] = value;
      dcc_checked++;
    endfunction

    // Bytes with content of their own, checked elsewhere
    function bit toh_varies(int unsigned row, int unsigned col, int unsigned slot);
      if (row == 0 && col < 2) return 1;
      if (row == 0 && col == 2 && slot == 0) return 1;
      if (row == 1 && col == 0 && slot == 0) return 1;
      if (row == 3) return 1;
      if (row == 4 && col == 0) return 1;
      if (row == 4 && col == 2 && slot == 0) return 1;
      if (row == 8 && col == 1 && slot == 2 * sts_num / 3 + 2) return 1;
      if (row == 8 && col == 1 && slot == 2 * sts_num / 3 + 1 && m0m1_on) return 1;
      if (slot == 0 && (row == 2 || (row >= 5 && row <= 7))) return 1;
      if (slot == 0 && ((row == 1 && col > 0) || (row == 8 && col == 2))) return 1;
      return 0;
    endfunction

    // K1, S1, Z0 and J0 as configured, every other unused byte 00h
    function void check_toh_values();
      for (int unsigned r = 0; r < ROWS; r++)
      for (int unsigned c = 0; c < TOH_COLS; c++)
      for (int unsigned s = 0; s < sts_num; s++) begin
        byte_t want = 8'h00;
        if (toh_varies(r, c, s)) continue;
        if (r == 0 && c == 2) want = exp_z0;
        if (r == 4 && c == 1 && s == 0) want = exp_k1;
        if (r == 8 && c == 0 && s == 0) want = exp_s1;
        if (cur[idx(r, c, s)] != want)
          flag($sformatf(
               "TOH row %0d column %0d slot %0d is %02h, expected %02h",
               r,
               c,
               s,
               cur[idx(
                   r, c, s
               )],
               want
               ));
      end
      if (cur[idx(0, 2, 0)] != exp_j0)
        flag($sformatf("J0 %02h, expected %02h", cur[idx(0, 2, 0)], exp_j0));
      if ((cur[idx(4, 2, 0)] & 8'hF8) != (exp_k2 & 8'hF8))
        flag($sformatf("K2 %02h, expected bits 1 to 5 of %02h", cur[idx(4, 2, 0)], exp_k2));
    endfunction

    // ---- pointers ------------------------------------------------------------------

    function bit [15:0] pointer_of(const ref byte_t fb[], input int unsigned slot);
      return {fb[idx(3, 0, slot)], fb[idx(3, 1, slot)]};
    endfunction

    // Interprets the pointer of the previous frame and reads its pointer
    // period, rows 3 to 8 of that frame and rows 0 to 2 of this one.
    function void period(fzo_tb_far_path p);
      bit     [15:0] word = pointer_of(prev, p.slot[0]);
      bit     [ 1:0] ss = sdh ? 2'b10 : 2'b00;
      bit     [ 9:0] value = word[9:0];
      longint        f = frame_number - 1;
      string         where = $sformatf("path %0d", p.head);

      // concatenation indication on every member
      for (int unsigned m = 1; m < p.size; m++) begin
        bit [15:0] member = pointer_of(prev, p.slot[m]);
        bit [15:0] concat = ptr_word(NDF_ON, sdh ? ss : member[11:10], 10'h3FF);
        if (word == AIS_WORD ? member != AIS_WORD : member != concat) begin
          illegal_ptr++;
          flag($sformatf(
               "%s member slot %0d pointer %04h with head %04h", where, p.slot[m], member, word));
        end
      end

      p.just   = JUST_NONE;
      p.resync = 0;
      if (word == AIS_WORD) begin
        p.state = FAR_AIS;
        p.cand  = -1;
        p.ais_frames++;
        p.lose_sync();
        return;
      end
      if ((sdh && word[11:10] != ss) || (word[15:12] != NDF_ON && word[15:12] != NDF_OFF)) begin
        illegal_ptr++;
        flag($sformatf("%s pointer %04h badly coded", where, word));
      end

      if (p.state == FAR_NORM) begin
        if (word[15:12] == NDF_ON && value < SPE_POS) begin
          if (f - p.last_move < 4) begin
            illegal_ptr++;
            flag($sformatf("%s NDF %0d frames after the last pointer move", where, f - p.last_move
                 ));
          end
          p.ptr       = value;
          p.last_move = f;
          p.resync    = 1;
          p.ndf_count++;
        end else if (word[15:12] == NDF_OFF && value == 10'(p.ptr)) begin
          // steady
        end else if (word[15:12] == NDF_OFF && (value ^ 10'(p.ptr)) inside {I_MASK, D_MASK}) begin
          if (f - p.last_move < 4) begin
            illegal_ptr++;
            flag($sformatf(
                 "%s justification %0d frames after the last pointer move", where, f - p.last_move
                 ));
          end
          if ((value ^ 10'(p.ptr)) == I_MASK) begin
            p.just = JUST_INC;
            p.ptr  = (p.ptr == SPE_POS - 1) ? 0 : p.ptr + 1;
            p.inc_count++;
          end else begin
            p.just = JUST_DEC;
            p.ptr  = (p.ptr == 0) ? SPE_POS - 1 : p.ptr - 1;
            p.dec_count++;
          end
          p.last_move = f;
        end else begin
          illegal_ptr++;
          flag($sformatf("%s pointer %04h against accepted %0d", where, word, p.ptr));
          p.state = FAR_HUNT;
          p.cand  = -1;
          p.lose_sync();
          return;
        end
      end else begin
        // Out of AIS or at start: one NDF, or three equal normal pointers.
        if (word[15:12] == NDF_ON && value < SPE_POS) begin
          p.cand_cnt = 3;
          p.cand     = value;
        end else if (word[15:12] == NDF_OFF && value < SPE_POS) begin
          p.cand_cnt = (int'(value) == p.cand) ? p.cand_cnt + 1 : 1;
          p.cand     = value;
        end else begin
          p.cand_cnt = 0;
          p.cand     = -1;
        end
        if (p.cand_cnt < 3) return;
        // spacing of later moves is counted from the transmitter's own moves only
        p.state     = FAR_NORM;
        p.ptr       = p.cand;
        p.last_move = -100;
        p.resync    = 1;
        p.accept_count++;
      end

      // Rows 0 to 2 of this period lie in the frame now arriving. In an
      // AIS-L frame they are all ones, so the SPE that runs into it is not
      // compared.
      if (ais_l_now) begin
        p.lose_sync();
        return;
      end
      read_period(p);
    endfunction

    // ---- SPE stream ----------------------------------------------------------------

    function byte_t at_offset(int k, int unsigned slot);
      if (k < 0) return prev[idx(3, 2, slot)];
      if (k < int'(ROW3_POS)) return prev[idx(3+k/SPE_COLS, 3+k%SPE_COLS, slot)];
      return cur[idx((k-ROW3_POS)/SPE_COLS, 3+(k-ROW3_POS)%SPE_COLS, slot)];
    endfunction

    function void read_period(fzo_tb_far_path p);
      int unsigned n = p.size;
      int          first = (p.just == JUST_DEC) ? -1 : (p.just == JUST_INC) ? 1 : 0;
      if (p.resync) p.lose_sync();
      for (int k = first; k < int'(SPE_POS); k++) begin
        if (k == int'(p.ptr)) begin
          if (p.collecting && p.stream.size() != 0)
            flag(
                $sformatf(
                "path %0d J1 after %0d bytes of an SPE of %0d", p.head, p.stream.size(), SPE_POS * n
                ));
          p.stream.delete();
          p.collecting = 1;
          p.j1_frame   = frame_number - 1;
        end
        if (!p.collecting) continue;
        for (int unsigned m = 0; m < n; m++) p.stream.push_back(at_offset(k, p.slot[m]));
        if (p.stream.size() == SPE_POS * n) begin
          byte_t spe[] = new[SPE_POS * n];
          foreach (spe[i]) spe[i] = p.stream[i];
          p.stream.delete();
          spe_done(p, spe, p.j1_frame);
        end
      end
    endfunction

    function void spe_done(fzo_tb_far_path p, const ref byte_t spe[], input int unsigned frame);
      int unsigned row = SPE_COLS * p.size;
      byte_t       g1 = spe[3*row];
      p.spe_count++;
      p.j1_seen.push_back(spe[0]);
      if (p.j1_seen.size() > 128) void'(p.j1_seen.pop_front());
      p.c2_last = spe[2*row];
      p.g1_last = g1;

      // B3 of the previous SPE
      if (p.prev_valid) begin
        p.b3_checked++;
        p.b3_viol += popcount8(bip8(p.prev_spe, 0, p.prev_spe.size()) ^ spe[row]);
      end
      p.prev_spe   = spe;
      p.prev_valid = 1;

      if (p.lo_vt) begin
        string fault = "";
        p.vt_spe(spe, fault);
        if (fault != "") flag(fault);
      end
      if (p.size == 3 && p.has_tug3) begin
        string fault = "";
        p.au4_spe(spe, int'(frame), fault);
        if (fault != "") flag(fault);
      end

      // G1 REI above 8 counts as none
      if (g1[7:4] <= 8) p.rei_sum += g1[7:4];
      else flag($sformatf("path %0d G1 REI field %0d", p.head, g1[7:4]));
      if (g1[3]) p.rdi_frames++;

      // SPEs inside a forced window, by the add-side pointer frame of their
      // J1. Only those wholly inside it are all zeros.
      if (p.offset_known && p.skip_from >= 0 && int'(frame) + p.frame_offset >= p.skip_from &&
          (p.skip_to < 0 || int'(frame) + p.frame_offset <= p.skip_to)) begin
        p.ref_synced = 0;
        if (p.skip_zero && int'(frame) + p.frame_offset > p.skip_from &&
            int'(frame) + p.frame_offset < p.skip_to)
          foreach (spe[i])
          if (i != row && spe[i] != 8'h00) begin
            flag($sformatf("path %0d unequipped SPE byte %0d is %02h", p.head, i, spe[i]));
            break;
          end
        return;
      end
      if (p.exp_c2 >= 0 && spe[2*row] != byte_t'(p.exp_c2))
        flag($sformatf("path %0d C2 %02h, expected %02h", p.head, spe[2*row], p.exp_c2));
      if (p.compare_on) compare(p, spe, frame);
    endfunction

    // The first SPE after a loss of alignment is found among the add-side
    // SPEs by its payload. Every later SPE must be the next one.
    function void compare(fzo_tb_far_path p, const ref byte_t spe[], input int unsigned frame);
      int unsigned n = p.size;
      int          found = -1;
      if (!p.ref_synced) begin
        foreach (p.ref_q[q]) begin
          bit same = 1;
          for (int unsigned i = 1; i < 4 * SPE_COLS * n && same; i += 7)
          if (spe_payload(i, n) && p.ref_q[q].data[i] != spe[i]) same = 0;
          if (same) begin
            found = q;
            break;
          end
        end
        if (found < 0) begin
          p.payload_errors++;
          flag($sformatf("path %0d SPE %0d matches no add-side SPE", p.head, p.spe_count));
          return;
        end
        repeat (found) void'(p.ref_q.pop_front());
        p.ref_synced = 1;
        if (!p.offset_known) begin
          p.frame_offset = int'(p.ref_q[0].frame) - int'(frame);
          p.offset_known = 1;
        end
      end
      if (p.ref_q.size() == 0) begin
        p.payload_errors++;
        flag($sformatf("path %0d SPE %0d sent before the add side gave it", p.head, p.spe_count));
        return;
      end
      begin
        fzo_tb_spe ref_spe = p.ref_q.pop_front();
        foreach (spe[i]) begin
          if (!spe_payload(i, n) || ref_spe.data[i] == spe[i]) continue;
          p.payload_errors++;
          flag($sformatf(
               "path %0d SPE %0d byte %0d is %02h, add side sent %02h (add SPE %0d)",
               p.head,
               p.spe_count,
               i,
               spe[i],
               ref_spe.data[i],
               ref_spe.number
               ));
          return;
        end
        p.spe_matched++;
      end
    endfunction
  endclass

endpackage
