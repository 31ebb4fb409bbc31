// =============================================================================
// fzo_tb_env_pkg.sv : APB driver, drivers, monitors and environment
// =============================================================================

package fzo_tb_env_pkg;

  import fzo_tb_pkg::*;
  import fzo_tb_model_pkg::*;

  // ===========================================================================
  // Register map as given by the unit specifications
  // ===========================================================================

  localparam bit [3:0] U_GLOB = 4'd0;
  localparam bit [3:0] U_FRM = 4'd1;
  localparam bit [3:0] U_SOH = 4'd2;
  localparam bit [3:0] U_HPI = 4'd3;
  localparam bit [3:0] U_LPI = 4'd4;
  localparam bit [3:0] U_HPM = 4'd5;
  localparam bit [3:0] U_LPM = 4'd6;
  localparam bit [3:0] U_ES = 4'd7;
  localparam bit [3:0] U_DCPM = 4'd8;

  // global
  localparam int unsigned G_ID = 'h000;
  localparam int unsigned G_VERSION = 'h001;
  localparam int unsigned G_BUILD = 'h002;
  localparam int unsigned G_MODE = 'h003;
  localparam int unsigned G_SEC_LEN = 'h004;
  localparam int unsigned G_SCRATCH = 'h005;
  localparam int unsigned G_IRQ_SUMMARY = 'h006;
  localparam int unsigned G_IRQ_MASK = 'h007;
  localparam int unsigned G_ERR_STATUS = 'h008;
  localparam int unsigned G_ERR_MASK = 'h009;
  localparam int unsigned G_ERR_ADDR = 'h00A;
  localparam bit [31:0] ID_VALUE = 32'h465A4F50;
  localparam bit [31:0] VERSION_VALUE = 32'h00010000;

  // framer
  localparam int unsigned FRM_STATUS = 'h000;
  localparam int unsigned FRM_OOF_COUNT = 'h001;
  localparam int unsigned FRM_LOF_COUNT = 'h002;
  localparam int unsigned FRM_IRQ_CHANGE = 'h003;
  localparam int unsigned FRM_IRQ_MASK = 'h004;

  // section and line monitor
  localparam int unsigned SOH_CFG = 'h000;
  localparam int unsigned SOH_STATUS = 'h001;
  localparam int unsigned SOH_APS = 'h002;
  localparam int unsigned SOH_SYNC = 'h003;
  localparam int unsigned SOH_IRQ_CHANGE = 'h004;
  localparam int unsigned SOH_IRQ_MASK = 'h005;
  localparam int unsigned SOH_B1_VIOL = 'h010;
  localparam int unsigned SOH_B1_EB = 'h011;
  localparam int unsigned SOH_B2_VIOL = 'h012;
  localparam int unsigned SOH_B2_EB = 'h013;
  localparam int unsigned SOH_REI_VIOL = 'h014;
  localparam int unsigned SOH_REI_EB = 'h015;
  localparam int unsigned SOH_J0_CRC_ERR = 'h016;
  localparam int unsigned SOH_B2_SLOT = 'h1000;
  localparam int unsigned SOH_J0_EXP = 'h1100;
  localparam int unsigned SOH_J0_ACC = 'h1140;

  // high-order pointer interpreter
  localparam int unsigned HPI_CTRL = 'h000;
  localparam int unsigned HPI_STATUS = 'h003;
  localparam int unsigned HPI_CONC = 'h040;
  localparam int unsigned HPI_SLOT = 'h1000;

  // low-order pointer interpreter
  localparam int unsigned LPI_CTRL = 'h000;
  localparam int unsigned LPI_IRQ_CHG = 'h001;
  localparam int unsigned LPI_STATUS = 'h003;
  localparam int unsigned LPI_SLOT = 'h100;
  localparam int unsigned LPI_ACTIVE = 'h200;
  localparam int unsigned LPI_PATH = 'h300;
  localparam int unsigned LPI_TRIB = 'h2000;

  // low-order path monitor
  localparam int unsigned LPM_CFG = 'h2000;
  localparam int unsigned LPM_STATUS = 'h4000;

  // high-order path monitor
  localparam int unsigned HPM_IRQ_CHANGE = 'h000;
  localparam int unsigned HPM_INIT = 'h002;
  localparam int unsigned HPM_CFG = 'h1000;
  localparam int unsigned HPM_STATUS = 'h1400;
  localparam int unsigned HPM_EXP = 'h2000;
  localparam int unsigned HPM_ACC = 'h3000;
  localparam int unsigned HPM_J1_CRC_ERR = 'h1800;

  // AIS choices in the path configuration word, coded as fzo_ais_mode_e
  localparam int unsigned HPM_CFG_TIM_AIS = 16;
  localparam int unsigned HPM_CFG_UNEQ_AIS = 18;
  localparam int unsigned HPM_CFG_PLM_AIS = 20;

  // elastic store
  localparam int unsigned ES_STATUS = 'h000;
  localparam int unsigned ES_SYSFP_MISPLACED = 'h001;
  localparam int unsigned ES_SYSFP_REPHASE = 'h002;
  localparam int unsigned ES_RECENTRE_COUNT = 'h003;
  localparam int unsigned ES_SLOT = 'h1000;
  localparam int unsigned ES_JUST = 'h2000;

  // defect correlator and performance monitor
  localparam int unsigned DCPM_RS_PM0 = 'h020;
  localparam int unsigned DCPM_MS_PM0 = 'h024;
  localparam int unsigned DCPM_PATH_STATUS = 'h1000;
  localparam int unsigned DCPM_PATH_PM0 = 'h2000;
  localparam int unsigned DCPM_IRQ_SUMMARY = 'h000;
  localparam int unsigned DCPM_IRQ_MASK_LP = 'h018;
  localparam int unsigned DCPM_TRIB_NEXT = 'h01B;
  localparam int unsigned DCPM_TRIB_STATUS = 'h8000;
  localparam int unsigned DCPM_TRIB_CHANGE = 'hC000;
  localparam int unsigned DCPM_TRIB_PM0 = 'h20000;

  // far-end one-second count keys, above every path record
  localparam int FAR_KEY_BASE = 'h10000;

  function automatic bit [23:0] reg_addr(bit [3:0] unit, int unsigned offset);
    return {unit, 18'(offset), 2'b00};
  endfunction

  // ===========================================================================
  // APB4 master in the pclk domain
  // ===========================================================================

  class fzo_tb_apb;
    virtual fzo_tb_if vif;
    int unsigned      max_wait;
    int unsigned      transfers;
    int unsigned      aborted;

    function new(virtual fzo_tb_if vif);
      this.vif = vif;
      max_wait = 20000;
    endfunction

    function void idle();
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endfunction

    // One transfer, driven and sampled on the falling edge of pclk, so no
    // race with the slave's rising-edge registers.
    task automatic access (bit write, bit [23:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                           output bit err, input bit aligned_start = 1);
      int unsigned waits = 0;
      if (aligned_start) @(negedge vif.pclk);
      vif.psel    = 1;
      vif.penable = 0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = write ? wdata : 32'h0;
      vif.pstrb   = write ? 4'hF : 4'h0;
      @(negedge vif.pclk);
      vif.penable = 1;
      // PREADY comes from a register, so a high level seen on the falling
      // edge completes the transfer on the next rising edge.
      forever begin
        @(negedge vif.pclk);
        if (vif.pready === 1'b1) break;
        if (vif.presetn !== 1'b1) begin
          // host reset aborts the transfer on the APB side
          idle();
          rdata = '0;
          err   = 1;
          aborted++;
          return;
        end
        waits++;
        if (waits > max_wait)
          $fatal(
              1, "TEST FAILED: APB transfer to %06h got no PREADY in %0d pclk cycles", addr, waits
          );
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      @(posedge vif.pclk);
      @(negedge vif.pclk);
      idle();
      transfers++;
    endtask

    task automatic read(bit [3:0] unit, int unsigned offset, output bit [31:0] rdata);
      bit err;
      access (0, reg_addr(unit, offset), '0, rdata, err);
      if (err)
        $fatal(1, "TEST FAILED: read of unit %0d offset %03h ended with PSLVERR", unit, offset);
    endtask

    task automatic write(bit [3:0] unit, int unsigned offset, bit [31:0] wdata);
      bit [31:0] rdata;
      bit        err;
      access (1, reg_addr(unit, offset), wdata, rdata, err);
      if (err)
        $fatal(1, "TEST FAILED: write of unit %0d offset %03h ended with PSLVERR", unit, offset);
    endtask

    // Reads ID until the sweep after a core reset has ended
    task automatic wait_ready(int unsigned limit);
      bit [31:0] rdata;
      bit        err;
      for (int unsigned i = 0; i < limit; i++) begin
        access (0, reg_addr(U_GLOB, G_ID), '0, rdata, err);
        if (!err) begin
          if (rdata != ID_VALUE)
            $fatal(1, "TEST FAILED: ID reads %08h, expected %08h", rdata, ID_VALUE);
          return;
        end
      end
      $fatal(1, "TEST FAILED: block still answers PSLVERR after %0d ID reads", limit);
    endtask
  endclass

  // ===========================================================================
  // Drop bus sink with the elastic-store invariants
  // ===========================================================================

  typedef class fzo_tb_drop_lo;

  class fzo_tb_drop_head;
    fzo_tb_path  path;
    int unsigned head;
    // announced pointer
    int          p_now;
    bit          p_known;
    int unsigned frames_since_adj;
    int          just;
    bit          ais;
    int          expect_ndf;
    // payload alignment with the source
    bit          sync;
    byte_t       buf_q            [$];
    longint      pos;
    longint      spe_len;
    longint      sync_start;
    longint      spe_base;
    int unsigned bytes_checked;
    int unsigned j1_checked;
    int unsigned inc_seen;
    int unsigned dec_seen;
    int unsigned ndf_seen;
    int unsigned ais_frames;
    int unsigned late_ndf;
    byte_t       h1;
    // byte accounting against the source
    int unsigned lost;
    int unsigned duplicated;
    int unsigned mismatched;
    // tributaries of a VT-structured STS-1
    fzo_tb_drop_lo lo;
    // TU-3 H1 of each TUG-3 of an AU-4 in the current drop SPE, the VC-4
    // byte count from the J1 mark and the V1 marks seen
    byte_t       tu3_h1           [3];
    int          au4_byte;
    int unsigned v1_marks;
  endclass

  // One VT or TU-3 pointer word seen on the drop bus
  class fzo_tb_lo_word;
    int unsigned trib;
    longint      cycle;
    bit          ais;
  endclass

  class fzo_tb_drop_sink;
    int unsigned     sts_num;
    int unsigned     words_per_row;
    int unsigned     words_per_col;
    fzo_tb_drop_head head[int unsigned];
    int unsigned     head_of            [];
    bit              framed;
    longint          word;
    int unsigned     frames;
    string           error;
    bit              adopt_first;
    int unsigned     settle_frames;
    int              trace_head;
    // count payload faults instead of stopping at the first one
    bit              tally;
    // latency probes: time a byte left, keyed by SPE byte index of slot 0's path
    longint          out_time[longint];
    // TU-3 pointer words of every AU-4, for the tests that compare TU-3 AIS
    bit              keep_tu3;
    fzo_tb_lo_word   tu3_words          [$];

    function new(int unsigned sts_num, fzo_tb_line_src src);
      this.sts_num  = sts_num;
      words_per_col = sts_num / 4;
      words_per_row = sts_num * 90 / 4;
      trace_head    = -1;
      settle_frames = 8;
      void'($value$plusargs("trace_head=%d", trace_head));
      head_of = new[sts_num];
      foreach (head_of[i]) head_of[i] = 'hFFFF;
      foreach (src.path[h]) begin
        fzo_tb_drop_head d = new();
        d.path                 = src.path[h];
        d.head                 = h;
        d.expect_ndf           = -1;
        d.au4_byte             = -1;
        d.spe_len              = SPE_POS * src.path[h].size;
        d.frames_since_adj     = 4;
        src.path[h].keep_bytes = 1;
        if (src.path[h].lo_vt && src.path[h].size == 1) d.lo = new(src.path[h]);
        head[h] = d;
        foreach (src.path[h].slot[m]) head_of[src.path[h].slot[m]] = h;
      end
    endfunction

    function void flag(string msg);
      if (error == "") error = msg;
    endfunction

    static function longint abs_diff(longint a, longint b);
      return (a > b) ? a - b : b - a;
    endfunction

    // A tributary byte of a VT-structured STS-1 or of a TUG-3 may read all
    // ones (AIS-V, TU-3 AIS) instead of the byte sent. The tributary sink and
    // the TU-3 pointer check look at it against their own AIS state.
    static function bit same_byte(fzo_tb_path p, longint offset, byte_t sent, byte_t value);
      int unsigned i;
      if (sent == value) return 1;
      if (value != 8'hFF || offset < 0) return 0;
      if (p.lo_vt && p.size == 1) return p.col_trib[offset%SPE_COLS] >= 0;
      if (!p.lo_au4) return 0;
      i = offset % (3 * SPE_COLS);
      return i >= 3 && p.tug_col_trib[i%3][i/3] >= 0;
    endfunction

    // Pointer word of a head at H2, checked against the announced pointer
    function void pointer(fzo_tb_drop_head d, byte_t h1, byte_t h2);
      bit [15:0] w = {h1, h2};
      bit [ 9:0] value = w[9:0];
      bit [ 9:0] diff;
      d.just = 0;
      if (trace_head == int'(d.head))
        $display("DROP head %0d frame %0d pointer %04h", d.head, frames, w);
      if (w == 16'hFFFF) begin
        d.ais = 1;
        d.ais_frames++;
        d.expect_ndf = -1;
        d.sync       = 0;
        d.buf_q.delete();
        return;
      end
      if (w[11:10] != 2'b10)
        flag($sformatf("head %0d drop pointer %04h has SS %b", d.head, w, w[11:10]));
      if (w[15:12] == NDF_ON) begin
        // A new pointer restarts the payload comparison at the next J1. Only
        // the first frames after reset may carry one without a cause upstream.
        if (frames > settle_frames && !d.ais) d.late_ndf++;
        d.sync = 0;
        d.buf_q.delete();
        if (d.expect_ndf >= 0 && value != 10'(d.expect_ndf))
          flag($sformatf("head %0d NDF to %0d, J1 was found at %0d", d.head, value, d.expect_ndf));
        if (value > 782) flag($sformatf("head %0d NDF offset %0d out of range", d.head, value));
        d.p_now            = value;
        d.p_known          = 1;
        d.frames_since_adj = 0;
        d.expect_ndf       = -1;
        d.ndf_seen++;
        d.ais = 0;
        return;
      end
      if (w[15:12] != NDF_OFF)
        flag($sformatf("head %0d drop pointer %04h has N bits %b", d.head, w, w[15:12]));
      if (d.ais) flag($sformatf("head %0d left AIS-P without NDF", d.head));
      if (d.expect_ndf >= 0)
        flag($sformatf("head %0d J1 at %0d but no NDF followed", d.head, d.expect_ndf));
      d.frames_since_adj++;
      if (!d.p_known && adopt_first) begin
        d.p_now   = value;
        d.p_known = 1;
      end
      if (!d.p_known) return;
      diff = value ^ 10'(d.p_now);
      if (diff == 0) return;
      if (d.frames_since_adj <= 3)
        flag($sformatf(
             "head %0d adjustment %0d frames after the last", d.head, d.frames_since_adj - 1));
      if (diff == I_MASK) begin
        d.just  = 1;
        d.p_now = (d.p_now == 782) ? 0 : d.p_now + 1;
        d.inc_seen++;
      end else if (diff == D_MASK) begin
        d.just  = -1;
        d.p_now = (d.p_now == 0) ? 782 : d.p_now - 1;
        d.dec_seen++;
      end else begin
        flag($sformatf(
             "head %0d drop pointer %03h against announced %0d is no legal change",
             d.head,
             value,
             d.p_now
             ));
      end
      d.frames_since_adj = 0;
    endfunction

    // One payload byte of a path, in order
    function void payload(fzo_tb_drop_head d, byte_t value, bit j1, int q, longint now);
      fzo_tb_path p = d.path;
      if (j1) begin
        d.j1_checked++;
        if (d.p_known && q != d.p_now && !d.ais) d.expect_ndf = q;
        if (d.sync) begin
          bit     at_start = 0;
          longint nearest = -1;
          foreach (p.spe_start[i]) begin
            if (p.spe_start[i] == d.pos) at_start = 1;
            if (nearest < 0 || abs_diff(p.spe_start[i], d.pos) < abs_diff(nearest, d.pos))
              nearest = p.spe_start[i];
          end
          // A J1 away from the expected byte shows how many bytes went missing
          // or came twice since the last J1.
          if (!at_start && tally && nearest >= 0) begin
            if (nearest > d.pos) d.lost += int'(nearest - d.pos);
            else d.duplicated += int'(d.pos - nearest);
            d.pos = nearest;
          end else if (!at_start)
            flag($sformatf("head %0d J1 mark on byte %0d, which starts no SPE sent", d.head, d.pos
                 ));
          d.spe_base = d.pos;
        end
        if (!d.sync) d.buf_q.delete();
      end
      if (!d.sync) begin
        if (j1 || d.buf_q.size() > 0) d.buf_q.push_back(value);
        if (d.buf_q.size() == 12) begin
          foreach (p.spe_start[i]) begin
            longint at = p.spe_start[i] - p.sent_base;
            bit     same = (at >= 0 && at + 12 <= p.sent.size());
            for (int k = 0; k < 12 && same; k++)
            if (!same_byte(p, k, p.sent[at+k], d.buf_q[k])) same = 0;
            if (same) begin
              d.sync       = 1;
              d.pos        = p.spe_start[i] + 12;
              d.sync_start = p.spe_start[i];
              d.spe_base   = p.spe_start[i];
              break;
            end
          end
          if (!d.sync) flag($sformatf("head %0d drop SPE start matches no SPE sent", d.head));
          d.buf_q.delete();
        end
        return;
      end
      begin
        longint at = d.pos - p.sent_base;
        if (at < 0 || at >= p.sent.size()) begin
          flag($sformatf("head %0d drop byte %0d outside the source window", d.head, d.pos));
          d.sync = 0;
          return;
        end
        if (!same_byte(p, d.pos - d.spe_base, p.sent[at], value) && tally) begin
          d.mismatched++;
          if (d.mismatched == 1)
            $display("DROP head %0d frame %0d word %0d: first wrong byte %0d is %02h, sent %02h",
                     d.head, frames, word, d.pos, value, p.sent[at]);
        end else if (!same_byte(p, d.pos - d.spe_base, p.sent[at], value))
          flag($sformatf(
               "head %0d drop frame %0d word %0d: payload byte %0d is %02h, sent %02h",
               d.head,
               frames,
               word,
               d.pos,
               value,
               p.sent[at]
               ));
        if (d.head == 0) out_time[d.pos] = now;
        if (keep_tu3 && p.lo_au4) tu3_pointer(d, d.pos - d.spe_base, value, now);
        d.pos++;
        d.bytes_checked++;
      end
    endfunction

    // TU-3 H1 and H2 lie in slot column 1 of SPE rows 0 and 1 of the member
    // that carries the TUG-3.
    function void tu3_pointer(fzo_tb_drop_head d, longint offset, byte_t value, longint now);
      int unsigned   i;
      int unsigned   r;
      int unsigned   c;
      int unsigned   m;
      fzo_tb_lo_word w;
      if (offset < 0 || offset >= 2 * 3 * SPE_COLS) return;
      i = offset % (3 * SPE_COLS);
      r = offset / (3 * SPE_COLS);
      c = i / 3;
      m = i % 3;
      if (c != 1 || d.path.tug3_mode[m] != TUG3_TU3) return;
      if (r == 0) begin
        d.tu3_h1[m] = value;
        return;
      end
      w       = new();
      w.trib  = TRIBS_PER_SLOT * d.path.slot[m];
      w.cycle = now;
      w.ais   = ({d.tu3_h1[m], value} == AIS_WORD);
      tu3_words.push_back(w);
    endfunction

    // A V1 mark in an AU-4 must lie on the V byte in row 0 of a TUG-2
    // tributary. The multiframe phase is not followed here.
    function void au4_v1(fzo_tb_drop_head d, bit j1, bit v1);
      int unsigned i, r, c, m;
      int          key;
      if (j1) d.au4_byte = 0;
      if (d.au4_byte < 0) return;
      i = d.au4_byte;
      d.au4_byte++;
      if (d.au4_byte >= int'(3 * SPE_POS)) d.au4_byte = -1;
      if (!v1) return;
      r   = i / (3 * SPE_COLS);
      c   = (i % (3 * SPE_COLS)) / 3;
      m   = i % 3;
      key = d.path.tug_col_trib[m][c];
      d.v1_marks++;
      if (r != 0 || key < 0 || d.path.tug3_mode[m] != TUG3_TUG2 || d.path.tug_col_v[m][c] != 0)
        flag($sformatf("AU-4 %0d V1 mark on VC-4 byte %0d (row %0d, TUG-3 %0d column %0d)", d.head, i,
                       r, m, c));
    endfunction

    // One drop word
    function void sample (bit fs, bit [31:0] data, bit [3:0] spe, bit [3:0] j1, longint now,
                          bit [3:0] v1 = '0);
      int unsigned row, col, wi;
      if (fs) begin
        framed = 1;
        word   = 0;
        frames++;
      end
      if (!framed) return;
      row = word / words_per_row;
      col = (word / words_per_col) % 90;
      wi  = word % words_per_col;
      word++;
      for (int b = 0; b < 4; b++) begin
        int unsigned     slot = 4 * wi + b;
        byte_t           value = data[31-8*b-:8];
        bit              is_spe = spe[3-b];
        bit              is_j1 = j1[3-b];
        bit              is_v1 = v1[3-b];
        int unsigned     h = head_of[slot];
        fzo_tb_drop_head d;
        bit              expect_spe;
        int              q;
        if (h == 'hFFFF) continue;
        d = head[h];
        // pointer bytes
        if (row == 3 && col == 0 && slot == h) d.h1 = value;
        if (row == 3 && col == 1) begin
          if (slot == h) pointer(d, d.h1, value);
          else if (!d.ais && value != 8'hFF) flag($sformatf("member %0d H2 %02h", slot, value));
        end
        if (row == 3 && col == 0 && slot != h && value != 8'h9B && value != 8'hFF)
          flag($sformatf("member %0d H1 %02h", slot, value));
        // SPE marks follow the announced justification
        if (col < 3) expect_spe = (row == 3 && col == 2 && d.just < 0);
        else expect_spe = !(row == 3 && col == 3 && d.just > 0);
        if (d.ais) begin
          if (is_v1) flag($sformatf("slot %0d has a V1 mark in AIS-P", slot));
          if (d.lo != null) begin
            d.lo.spe_byte = -1;
            d.lo.phase    = -1;
          end
          if (is_j1) flag($sformatf("slot %0d has a J1 mark in AIS-P", slot));
          if (((row == 3 && col > 0) || col >= 3) && value != 8'hFF)
            flag($sformatf("slot %0d byte %02h in AIS-P", slot, value));
          continue;
        end
        if (!d.p_known) continue;
        if (is_spe != expect_spe)
          flag($sformatf(
               "slot %0d row %0d col %0d SPE mark %0d, expected %0d (justification %0d)",
               slot,
               row,
               col,
               is_spe,
               expect_spe,
               d.just
               ));
        if (is_j1 && slot != h) flag($sformatf("J1 mark on member slot %0d", slot));
        if (!is_spe) begin
          if (is_v1) flag($sformatf("slot %0d V1 mark on a byte outside the SPE", slot));
          continue;
        end
        if (d.lo != null) begin
          d.lo.frames   = frames;
          d.lo.now      = now;
          d.lo.tally    = tally;
          d.lo.checking = (frames > settle_frames + 4);
          if (is_j1) d.lo.j1_seen();
          d.lo.spe_in(value, is_v1);
          if (d.lo.error != "") flag(d.lo.error);
        end else if (d.path.lo_au4) begin
          au4_v1(d, is_j1 && slot == h, is_v1);
        end else if (is_v1) begin
          flag($sformatf("slot %0d V1 mark on an STS without VT structure", slot));
        end
        if (col == 2) q = 782;
        else q = ((row + 6) % 9) * 87 + col - 3;
        payload(d, value, is_j1 && slot == h, q, now);
      end
    endfunction
  endclass

  // ===========================================================================
  // Drop bus sink for the tributaries of a VT-structured STS-1
  // ===========================================================================

  class fzo_tb_drop_trib;
    fzo_tb_trib  src;
    byte_t       v1;
    int          ptr;
    int          ptr_old;
    int          just;
    bit          sync;
    byte_t       buf_q        [$];
    longint      pos;
    int unsigned bytes_checked;
    int unsigned v5_checked;
    int unsigned inc_seen;
    int unsigned dec_seen;
    int unsigned ndf_seen;
    int unsigned lost;
    int unsigned duplicated;
    int unsigned mismatched;
    // AIS-V as the drop bus carries it
    bit          ais;
    bit          ais_lifted;
    int unsigned ais_entries;
    int unsigned ais_bytes;
    int unsigned ais_entry_frame;
    int unsigned ais_exit_frame;
    longint      ais_entry_cycle;
    int unsigned invalid_words;

    function new(fzo_tb_trib src);
      this.src       = src;
      ptr            = -1;
      src.keep_bytes = 1;
    endfunction
  endclass

  class fzo_tb_drop_lo;
    fzo_tb_path      path;
    fzo_tb_drop_trib trib[int unsigned];
    int              spe_byte;
    int              phase;
    int unsigned     v1_checked;
    int unsigned     v1_faults;
    string           error;
    bit              tally;
    bit              checking;
    int unsigned     frames;
    longint          now;
    // every V1 and V2 pair seen, for checks against the model's AIS action
    bit              keep_words;
    fzo_tb_lo_word   words      [$];

    function new(fzo_tb_path path);
      this.path = path;
      spe_byte  = -1;
      phase     = -1;
      foreach (path.trib[k]) begin
        fzo_tb_drop_trib t = new(path.trib[k]);
        trib[k] = t;
      end
    endfunction

    function void flag(string msg);
      if (error == "") error = $sformatf("STS-1 %0d: %s", path.head, msg);
    endfunction

    // The correlator's AIS action replaces a tributary from the byte after
    // the V3 of its record, so AIS-V starts inside a multiframe and ends
    // before the V1 of a later one.
    function void enter_ais(fzo_tb_drop_trib t);
      if (t.ais) return;
      t.ais             = 1;
      t.ais_lifted      = 0;
      t.sync            = 0;
      t.ais_entry_frame = frames;
      t.ais_entry_cycle = now;
      t.ais_entries++;
      t.buf_q.delete();
    endfunction

    // V1 and V2 as the drop bus carries them
    function void pointer(fzo_tb_drop_trib t, byte_t v2);
      bit [15:0] w = {t.v1, v2};
      bit [ 9:0] value = w[9:0];
      bit [ 9:0] diff;
      t.just = 0;
      if (keep_words) begin
        fzo_tb_lo_word seen = new();
        seen.trib  = t.src.index;
        seen.cycle = now;
        seen.ais   = (w == AIS_WORD);
        words.push_back(seen);
      end
      if (w == AIS_WORD) begin
        enter_ais(t);
        t.ptr = -1;
        return;
      end
      if (t.ais) begin
        t.ais            = 0;
        t.ais_exit_frame = frames;
      end
      if (w[15:12] == NDF_ON && value < t.src.range) begin
        t.ptr     = value;
        t.ptr_old = value;
        t.sync    = 0;
        t.ndf_seen++;
        return;
      end
      // An invalid word passes from the line unchanged until the pointer
      // is lost, so the tributary is followed again from its next pointer.
      if (w[15:12] != NDF_OFF || w[11:10] != trib_ss(t.src.kind)) begin
        t.invalid_words++;
        t.ptr  = -1;
        t.sync = 0;
        return;
      end
      if (t.ptr < 0) begin
        if (value < t.src.range) t.ptr = value;
        t.ptr_old = t.ptr;
        return;
      end
      t.ptr_old = t.ptr;
      diff      = value ^ 10'(t.ptr);
      if (diff == 0) return;
      if (diff == I_MASK) begin
        t.just = 1;
        t.ptr  = (t.ptr + 1) % t.src.range;
        t.inc_seen++;
      end else if (diff == D_MASK) begin
        t.just = -1;
        t.ptr  = (t.ptr + t.src.range - 1) % t.src.range;
        t.dec_seen++;
      end else begin
        flag($sformatf("tributary %0d pointer %0d after %0d is no legal change", t.src.index,
                       value, t.ptr));
      end
    endfunction

    // One data byte of a tributary, compared with the bytes the source sent
    function void data(fzo_tb_drop_trib t, byte_t value, bit v5);
      fzo_tb_trib s = t.src;
      if (v5) begin
        t.v5_checked++;
        if (t.sync) begin
          bit     at_start = 0;
          longint nearest = -1;
          foreach (s.spe_start[i]) begin
            if (s.spe_start[i] == t.pos) at_start = 1;
            if (nearest < 0 || fzo_tb_drop_sink::abs_diff(s.spe_start[i], t.pos) <
                fzo_tb_drop_sink::abs_diff(nearest, t.pos))
              nearest = s.spe_start[i];
          end
          if (!at_start && tally && nearest >= 0) begin
            if (nearest > t.pos) begin
              t.lost += int'(nearest - t.pos);
              fzo_tb_cov_pkg::trib_lost++;
            end else begin
              t.duplicated += int'(t.pos - nearest);
              fzo_tb_cov_pkg::trib_repeated++;
            end
            t.pos = nearest;
          end else if (!at_start) begin
            flag($sformatf("tributary %0d V5 on byte %0d, which starts no VT SPE sent", s.index,
                           t.pos));
          end
        end
        if (!t.sync) t.buf_q.delete();
      end
      if (!t.sync) begin
        if (v5 || t.buf_q.size() > 0) t.buf_q.push_back(value);
        if (t.buf_q.size() == 8) begin
          foreach (s.spe_start[i]) begin
            longint at = s.spe_start[i] - s.sent_base;
            bit     same = (at >= 0 && at + 8 <= s.sent.size());
            for (int k = 0; k < 8 && same; k++) if (s.sent[at+k] != t.buf_q[k]) same = 0;
            if (same) begin
              t.sync = 1;
              t.pos  = s.spe_start[i] + 8;
              break;
            end
          end
          if (!t.sync && t.buf_q[0] == 8'hFF) enter_ais(t);
          else if (!t.sync) flag($sformatf("tributary %0d VT SPE start matches none sent", s.index));
          t.buf_q.delete();
        end
        return;
      end
      begin
        longint at = t.pos - s.sent_base;
        // AIS-V sent by the source itself stops the tributary's byte stream
        if (value == 8'hFF && (at < 0 || at >= s.sent.size() || s.sent[at] != value)) begin
          enter_ais(t);
          t.ais_bytes++;
          return;
        end
        if (at < 0 || at >= s.sent.size()) begin
          flag($sformatf(
               "tributary %0d byte %0d outside the source window %0d to %0d, drop frame %0d, pointer %0d, AIS-V entries %0d",
               s.index, t.pos, s.sent_base, s.sent_base + s.sent.size(), frames, t.ptr, t.ais_entries));
          t.sync = 0;
          return;
        end
        if (s.sent[at] != value) begin
          if (tally) begin
            t.mismatched++;
            fzo_tb_cov_pkg::trib_misplaced++;
            if (t.mismatched == 1)
              $display("DROP tributary %0d: first wrong byte %0d is %02h, sent %02h", s.index,
                       t.pos, value, s.sent[at]);
          end else
            flag($sformatf("tributary %0d byte %0d is %02h, sent %02h", s.index, t.pos, value,
                           s.sent[at]));
        end
        t.pos++;
        t.bytes_checked++;
      end
    endfunction

    // J1 of the STS-1 as the drop bus marks it
    function void j1_seen();
      spe_byte = 0;
      if (phase >= 0) phase = (phase + 1) % 4;
    endfunction

    // One SPE byte of the STS-1 after its J1, with its V1 mark
    function void spe_in(byte_t value, bit v1_mark);
      int unsigned     r, c, v, n, pos;
      int              key;
      bit              v_byte;
      fzo_tb_drop_trib t;
      if (spe_byte < 0) begin
        if (v1_mark) flag("V1 mark before the first J1");
        return;
      end
      r = spe_byte / SPE_COLS;
      c = spe_byte % SPE_COLS;
      spe_byte++;
      if (spe_byte >= int'(SPE_POS)) spe_byte = -1;
      key    = path.col_trib[c];
      v      = path.col_v[c];
      v_byte = (key >= 0 && r == 0 && v == 0);
      // The interpreter's multiframe is not aligned until the sink settles,
      // so the phase is only learnt from the V1 marks until then.
      if (!checking) begin
        if (v1_mark && v_byte) phase = 0;
        return;
      end
      if (phase < 0 && v1_mark && v_byte) phase = 0;
      if (phase >= 0 && v1_mark != (v_byte && phase == 0)) begin
        v1_faults++;
        fzo_tb_cov_pkg::trib_v1_faults++;
        if (!tally)
          flag($sformatf("V1 mark %0d on SPE row %0d column %0d of phase %0d", v1_mark, r, c,
                         phase));
      end
      if (v_byte && phase == 0) v1_checked++;
      if (key < 0 || phase < 0) return;
      t = trib[key];

      // AIS-V lasts until the next pointer word that is not all ones. Once a
      // byte is not all ones the action has ended and the rest of the
      // multiframe is not compared.
      if (t.ais && !(v_byte && phase <= 1)) begin
        if (value != 8'hFF) t.ais_lifted = 1;
        else if (!t.ais_lifted) t.ais_bytes++;
        return;
      end

      if (v_byte) begin
        case (phase)
          0: t.v1 = value;
          1: pointer(t, value);
          2: if (t.ptr >= 0 && t.just < 0) data(t, value, t.ptr == int'(t.src.size) - 1);
          default: ;
        endcase
        return;
      end
      if (t.ptr < 0) return;
      n   = t.src.width * r + v - 1;
      pos = t.src.size * ((phase + 3) % 4) + n;
      if (phase == 2 && n == 0 && t.just > 0) return;
      data(t, value, int'(pos) == ((pos < t.src.size) ? t.ptr_old : t.ptr));
    endfunction
  endclass

  // ===========================================================================
  // Drop-bus fault hook
  // ===========================================================================

  // Changes a drop word between the design and the sink, for the tests that
  // show the sink's checks failing on purpose
  class fzo_tb_drop_fault;
    virtual function void apply(bit fs, ref bit [31:0] data, ref bit [3:0] spe, ref bit [3:0] j1,
                                ref bit [3:0] v1);
    endfunction
  endclass

  // ===========================================================================
  // AIS-P expected per slot
  // ===========================================================================

  // Changes of the model's AIS-P action of one slot. A change made by a model
  // event reaches the design between early and late.
  class fzo_tb_ais_track;
    int     value;
    longint early [$];
    longint late  [$];
    int     state [$];

    function new();
      value = -1;
    endfunction

    function void note(int now, longint earliest, longint latest);
      if (now == value) return;
      value = now;
      early.push_back(earliest);
      late.push_back(latest);
      state.push_back(now);
    endfunction

    // 1 when AIS-P must be on the drop frame whose H1 leaves at a cycle, 0 when
    // it must not be, 2 when either is allowed
    function int expect_at(longint cycle, longint set_lag, longint clear_lag);
      int last = -1;
      foreach (early[i]) if (early[i] <= cycle) last = i;
      if (last < 0) return 2;
      if (state[last] == 1 && late[last] + set_lag <= cycle) return 1;
      if (state[last] == 0 && late[last] + clear_lag <= cycle) return 0;
      return 2;
    endfunction
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================

  class fzo_tb_env;
    virtual fzo_tb_if        vif;
    int unsigned             sts_num;
    int unsigned             frame_cycles;
    bit                      sdh;
    fzo_tb_apb               apb;
    fzo_tb_line_src          src;
    fzo_tb_gearbox           gear;
    fzo_tb_frm_model         frm;
    fzo_tb_soh_model         soh;
    fzo_tb_hpi_model         hpi;
    fzo_tb_hpm_model         hpm;
    fzo_tb_drop_sink         sink;
    fzo_tb_drop_fault        drop_fault;

    // line control
    bit                      line_on;
    bit                      los_pin;
    int unsigned             slip_at_frame;
    int unsigned             slip_bits;
    bit                      slip_armed;

    // system timing
    int unsigned             sys_phase;
    longint                  tick_delay;
    bit                      sys_on;
    longint                  tick_q                 [ $];
    // system ticks applied to the model since the last core reset
    int unsigned             ticks;

    // model scheduling
    fzo_tb_frame             frame_q                [ $];
    // the last frames sent, by number, for models that need the line bytes
    bit                      keep_frames;
    fzo_tb_frame             frame_of[int unsigned];
    bit                      slipped_q              [ $];
    longint                  start_of[int unsigned];
    longint                  check_offset;

    // overhead port and drop bus checks
    bit                      oh_check;
    bit                      drop_check;
    bit                      path_model;
    bit               [11:0] dcc_q                  [ $];
    bit               [ 9:0] ow_q                   [ $];
    int unsigned             dcc_seen;
    int unsigned             add_words;
    int unsigned             add_frames;
    int unsigned             drop_words;
    int unsigned             drop_frames;
    int unsigned             add_latency;

    // one-second counts: key -3 RS, -2 MS, -1 MS far end, a path record for
    // its near end and far_key(record) for its far end
    int unsigned             sec_len;
    longint                  sec_start;
    int unsigned             sec_ticks;
    int unsigned             seconds;
    int unsigned             sec_open[int];
    int unsigned             sec_done[int];
    int unsigned             pending[int];
    int unsigned             seen[int];
    int unsigned             ow_seen;

    // print every compared status word (+verbose=1)
    bit                      verbose;

    // AIS-P on the drop bus against the model's actions
    bit                      ais_check;
    fzo_tb_ais_track         ais_track              [];
    longint                  ais_set_lag;
    longint                  ais_clear_lag;
    bit                      pointer_framed;
    longint                  pointer_word;
    longint                  pointer_h1_cycle;
    byte_t                   pointer_h1             [];
    int unsigned             pointer_frames;
    int unsigned             ais_seen               [];
    int unsigned             ndf_seen               [];
    int unsigned             ais_checked;
    string                   ais_problem;

    function new(virtual fzo_tb_if vif, int unsigned sts_num);
      this.vif     = vif;
      this.sts_num = sts_num;
      frame_cycles = 250 * sts_num;
      apb          = new(vif);
      frm          = new(sts_num);
      soh          = new(sts_num);
      hpi          = new(sts_num);
      hpm          = new(sts_num, hpi);
      tick_delay   = 4;
      add_latency  = 2;
      void'($value$plusargs("add_latency=%d", add_latency));
      sys_phase = frame_cycles / 4;
      void'($value$plusargs("verbose=%d", verbose));
      ais_track = new[sts_num];
      foreach (ais_track[i]) ais_track[i] = new();
      pointer_h1    = new[sts_num];
      ais_seen      = new[sts_num];
      ndf_seen      = new[sts_num];
      ais_set_lag   = 64;
      ais_clear_lag = 3 * longint'(frame_cycles) + 64;
      // check word: one column of words after frame start, plus the framer
      check_offset  = longint'((sts_num / 4 + 2) * 100 / 81) + 12;
    endfunction

    // ---- construction ------------------------------------------------------------

    function void make_line(bit sdh, int unsigned bit_offset, int ppm);
      this.sdh = sdh;
      src      = new(sts_num, sdh);
      gear     = new(src, bit_offset, ppm);
      frm.sdh  = sdh;
      soh.sdh  = sdh;
      hpi.sdh  = sdh;
      hpm.sdh  = sdh;
    endfunction

    // ---- drivers -----------------------------------------------------------------

    task automatic drive_line();
      bit [31:0] word;
      forever begin
        @(negedge vif.clk);
        vif.line_rx_los = los_pin;
        if (line_on) begin
          if (slip_armed && src.frame_count == slip_at_frame + 1) begin
            gear.skip_bits(slip_bits, vif.cycle);
            slip_armed = 0;
          end
          vif.line_rx_valid = gear.tick(vif.cycle, word);
          vif.line_rx_data  = word;
          while (src.done_q.size() > 0) begin
            fzo_tb_frame f = src.done_q.pop_front();
            frame_q.push_back(f);
            if (keep_frames) begin
              frame_of[f.number] = f;
              if (f.number >= 8) frame_of.delete(f.number - 8);
            end
            start_of[f.number] = f.start_cycle;
            if (oh_check) expect_oh(f);
            slipped_q.push_back(f.number == slip_at_frame && slip_bits != 0);
          end
        end else begin
          vif.line_rx_valid = 0;
          vif.line_rx_data  = '0;
        end
      end
    endtask

    task automatic drive_sys();
      longint next = -1;
      forever begin
        @(negedge vif.clk);
        vif.sys_fp = 0;
        if (sys_on) begin
          if (next < 0) next = vif.cycle + sys_phase;
          if (vif.cycle == next) begin
            vif.sys_fp = 1;
            tick_q.push_back(vif.cycle + tick_delay);
            next += frame_cycles;
          end
        end else begin
          next = -1;
        end
      end
    endtask

    // ---- overhead drop ports -----------------------------------------------------

    function void expect_oh(fzo_tb_frame f);
      int unsigned rb = COLS * sts_num;
      for (int unsigned c = 0; c < 3; c++) dcc_q.push_back({4'(c), f.plain[2*rb+c*sts_num]});
      for (int unsigned r = 5; r < 8; r++)
      for (int unsigned c = 0; c < 3; c++)
      dcc_q.push_back({4'(3 + 3 * (r - 5) + c), f.plain[r*rb+c*sts_num]});
      ow_q.push_back({2'd0, f.plain[rb+sts_num]});
      ow_q.push_back({2'd1, f.plain[rb+2*sts_num]});
      ow_q.push_back({2'd2, f.plain[8*rb+2*sts_num]});
    endfunction

    task automatic monitor();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) continue;
        if (vif.dcc_drop_strobe === 1'b1 && oh_check) begin
          bit [11:0] got = {vif.dcc_drop_index, vif.dcc_drop_data};
          if (dcc_q.size() == 0) fail($sformatf("DCC strobe %03h with none expected", got));
          else if (dcc_q[0] != got)
            fail($sformatf(
                 "DCC strobe index %0d data %02h, expected index %0d data %02h",
                 got[11:8],
                 got[7:0],
                 dcc_q[0][11:8],
                 dcc_q[0][7:0]
                 ));
          void'(dcc_q.pop_front());
          dcc_seen++;
        end
        if (vif.ow_drop_strobe === 1'b1 && oh_check) begin
          bit [9:0] got = {vif.ow_drop_index, vif.ow_drop_data};
          if (ow_q.size() == 0) fail($sformatf("order-wire strobe %03h with none expected", got));
          else if (ow_q[0] != got)
            fail($sformatf(
                 "order-wire strobe index %0d data %02h, expected index %0d data %02h",
                 got[9:8],
                 got[7:0],
                 ow_q[0][9:8],
                 ow_q[0][7:0]
                 ));
          void'(ow_q.pop_front());
          ow_seen++;
        end
        if (drop_check) drop_sample();
        if (ais_check) drop_pointer_sample();
        count_system_words();
      end
    endtask

    // Every system frame carries STS_NUM*810/4 add requests and drop words.
    // The first frame after a reset or re-phase may be cut short.
    function void count_system_words();
      int unsigned words = sts_num * 810 / 4;
      if (vif.add_fs_req === 1'b1) begin
        if (add_frames > 1 && add_words != words)
          fail($sformatf("system frame with %0d add requests, expected %0d", add_words, words));
        add_frames++;
        add_words = 0;
      end
      if (vif.add_req === 1'b1) add_words++;
      if (vif.drop_valid === 1'b1 && vif.drop_fs === 1'b1) begin
        if (drop_frames > 1 && drop_words != words)
          fail($sformatf("drop frame with %0d words, expected %0d", drop_words, words));
        drop_frames++;
        drop_words = 0;
      end
      if (vif.drop_valid === 1'b1) drop_words++;
    endfunction

    // Idle add-bus source: answers every request after a fixed latency, or
    // none with add_silent set
    bit add_silent;

    task automatic drive_add();
      bit pipe[$];
      repeat (add_latency) pipe.push_back(0);
      forever begin
        @(negedge vif.clk);
        pipe.push_back(vif.add_req === 1'b1);
        vif.add_valid = pipe.pop_front() && !add_silent;
        vif.add_data  = '0;
        vif.add_spe   = '0;
        vif.add_j1    = '0;
        vif.add_v1    = '0;
      end
    endtask

    // ---- AIS-P on the drop bus ---------------------------------------------------

    // Line-level action: 1 for LOS, LOF and AIS-L, 2 while out of frame
    // without LOF, when pointers are not defined
    function int line_action();
      if (frm.los || frm.lof || soh.ais_l) return 1;
      if (frm.oof) return 2;
      return 0;
    endfunction

    // New action of every slot after a model event
    function void note_ais(longint earliest, longint latest);
      int line = line_action();
      int value                [] = new[sts_num];
      foreach (value[s]) value[s] = (line == 1) ? 1 : 2;
      if (line != 1 && path_model) begin
        foreach (hpm.path[h]) begin
          bit act = hpm.action(hpm.path[h]);
          foreach (hpm.path[h].slots[m]) value[hpm.path[h].slots[m]] = act ? 1 : line;
        end
      end
      foreach (value[s]) ais_track[s].note(value[s], earliest, latest);
    endfunction

    // LOS pin and the model's LOS together
    function void set_los(bit value);
      los_pin = value;
      frm.los = value;
      if (ais_check) note_ais(vif.cycle, vif.cycle + frame_cycles + 200);
    endfunction

    function bit slot_is_head(int unsigned slot);
      return path_model && hpm.path.exists(slot);
    endfunction

    // The first drop fault is kept for the end of the test, so that the
    // register checks of later frames still run.
    function void ais_fault(string msg);
      if (ais_problem == "") begin
        $display("DEFERRED FAILURE: %s", msg);
        ais_problem = msg;
      end
    endfunction

    // H1 and H2 of every slot, checked against the expected AIS-P
    function void drop_pointer_sample();
      int unsigned per_col = sts_num / 4;
      int unsigned row;
      int unsigned col;
      int unsigned wi;
      if (vif.drop_valid !== 1'b1) return;
      if (vif.drop_fs === 1'b1) begin
        pointer_framed = 1;
        pointer_word   = 0;
        pointer_frames++;
      end
      if (!pointer_framed) return;
      row = pointer_word / (sts_num * 90 / 4);
      col = (pointer_word / per_col) % 90;
      wi  = pointer_word % per_col;
      pointer_word++;
      if (row != 3 || col > 1) return;
      // Bring the model up to this H1 first, so every change that can
      // already show on the drop bus is known.
      if (col == 0 && wi == 0) begin
        pointer_h1_cycle = vif.cycle;
        advance(vif.cycle);
      end
      for (int b = 0; b < 4; b++) begin
        int unsigned        slot = 4 * wi + b;
        byte_t              value = vif.drop_data[31-8*b-:8];
        bit          [15:0] word;
        int                 expected;
        if (col == 0) begin
          pointer_h1[slot] = value;
          continue;
        end
        word     = {pointer_h1[slot], value};
        expected = ais_track[slot].expect_at(pointer_h1_cycle, ais_set_lag, ais_clear_lag);
        if (word == AIS_WORD) ais_seen[slot]++;
        else if (word[15:12] == NDF_ON && slot_is_head(slot)) ndf_seen[slot]++;
        if (expected == 2) continue;
        ais_checked++;
        if (expected == 1 && word != AIS_WORD)
          ais_fault($sformatf(
                    "drop frame %0d slot %0d: pointer %04h, model has AIS-P since cycle %0d",
                    pointer_frames,
                    slot,
                    word,
                    ais_track[slot].late[$]
                    ));
        if (expected == 0 && word == AIS_WORD)
          ais_fault($sformatf(
                    "drop frame %0d slot %0d: AIS-P, model action ended by cycle %0d",
                    pointer_frames,
                    slot,
                    ais_track[slot].late[$]
                    ));
      end
    endfunction

    function void drop_sample();
      bit [31:0] data = vif.drop_data;
      bit [ 3:0] spe = vif.drop_spe;
      bit [ 3:0] j1 = vif.drop_j1;
      bit [ 3:0] v1 = vif.drop_v1;
      if (vif.drop_valid !== 1'b1) return;
      if (drop_fault != null) drop_fault.apply(vif.drop_fs, data, spe, j1, v1);
      sink.sample(vif.drop_fs, data, spe, j1, vif.cycle, v1);
      if (sink.error != "") fail({"drop bus: ", sink.error});
    endfunction

    // Mirrors the source's paths in the path models and the sink
    function void provision_models(bit with_sink);
      foreach (src.path[h]) begin
        fzo_tb_path p = src.path[h];
        if (p.size > 1) hpi.set_group(p.slot);
        void'(hpm.add(h, p.slot));
      end
      path_model = 1;
      if (with_sink) begin
        sink       = new(sts_num, src);
        drop_check = 1;
      end
    endfunction

    virtual function void finish();
      if (oh_check && (dcc_seen == 0 || ow_seen == 0))
        fail($sformatf(
             "overhead drop ports checked %0d DCC and %0d order-wire bytes", dcc_seen, ow_seen));
      if (oh_check) $display("FIGURE top_dcc_bytes_checked %0d", dcc_seen);
    endfunction

    // ---- model scheduling --------------------------------------------------------

    // Feeds the model every frame check and system tick up to a cycle, in order
    function void advance(longint upto);
      forever begin
        longint t_frame = (frame_q.size() > 0) ? frame_q[0].start_cycle + check_offset : -1;
        longint t_tick = (tick_q.size() > 0) ? tick_q[0] : -1;
        if (t_frame >= 0 && t_frame <= upto && (t_tick < 0 || t_frame <= t_tick)) begin
          fzo_tb_frame f = frame_q.pop_front();
          bit          slipped = slipped_q.pop_front();
          frm.check(f, slipped);
          soh.frame(f, frm);
          hpi.line_fail = frm.los || frm.lof;
          if (path_model) hpm.frame(f);
          second_frame();
          if (ais_check)
            note_ais(f.start_cycle + frame_cycles / 4,
                     f.start_cycle + longint'(frame_cycles) * 4 / 3 + 200);
        end else if (t_tick >= 0 && t_tick <= upto) begin
          void'(tick_q.pop_front());
          ticks++;
          frm.tick();
          second_tick(t_tick);
          if (ais_check) note_ais(t_tick, t_tick + frame_cycles + 200);
        end else begin
          break;
        end
      end
    endfunction

    // ---- one-second counts -------------------------------------------------------

    // The results of a frame reach the correlator late in that frame, after
    // the system tick at mid-frame, so they join the open second at the
    // next frame event.
    function void second_frame();
      int unsigned now[int];
      now[-3] = sdh ? soh.b1_eb : soh.b1_viol;
      now[-2] = sdh ? soh.b2_eb : soh.b2_viol;
      now[-1] = sdh ? soh.rei_eb : soh.rei_viol;
      if (path_model)
        foreach (hpm.path[h]) begin
          now[hpm.path[h].record]          = hpm.path[h].b3_sum;
          now[far_key(hpm.path[h].record)] = hpm.path[h].rei_sum;
        end
      foreach (pending[k]) sec_open[k] += pending[k];
      foreach (now[k]) pending[k] = now[k] - (seen.exists(k) ? seen[k] : 0);
      seen = now;
    endfunction

    static function int far_key(int unsigned record);
      return FAR_KEY_BASE + int'(record);
    endfunction

    function void second_tick(longint t);
      if (sec_len == 0 || t <= sec_start) return;
      sec_ticks++;
      if (sec_ticks < sec_len) return;
      sec_ticks = 0;
      sec_done  = sec_open;
      sec_open.delete();
      seconds++;
    endfunction

    function void fail(string msg);
      $display("TEST FAILED: %s", msg);
      $fatal(1, "TEST FAILED: %s", msg);
    endfunction

    // ---- waiting -----------------------------------------------------------------

    task automatic wait_cycles(longint n);
      repeat (n) @(negedge vif.clk);
    endtask

    task automatic wait_until(longint cycle);
      while (vif.cycle < cycle) @(negedge vif.clk);
    endtask

    // Waits until a point of the given line frame, as a percentage of the
    // frame period. At 91 every overhead byte of the frame has been processed
    // and the next check word is still far away.
    task automatic wait_frame(int unsigned number, int unsigned percent = 91);
      while (!start_of.exists(number)) @(negedge vif.clk);
      wait_until(start_of[number] + longint'(frame_cycles) * percent / 100);
    endtask

    // ---- status checks -----------------------------------------------------------

    task automatic check_frm(string where);
      bit        [31:0] status;
      frm_view_t        v;
      longint           t0 = vif.cycle;
      apb.read(U_FRM, FRM_STATUS, status);
      advance(t0);
      v = frm.view();
      if (status[0] != v.los || status[1] != v.oof || status[2] != v.lof || status[3] != !v.oof)
        fail($sformatf(
             "%s frame %0d: framer STATUS %08h, model LOS %0d OOF %0d LOF %0d",
             where,
             frm.frames_seen,
             status,
             v.los,
             v.oof,
             v.lof
             ));
    endtask

    task automatic check_frm_counts(string where);
      bit [31:0] oof_count;
      bit [31:0] lof_count;
      apb.read(U_FRM, FRM_OOF_COUNT, oof_count);
      apb.read(U_FRM, FRM_LOF_COUNT, lof_count);
      advance(vif.cycle);
      if (oof_count != frm.oof_count || lof_count != frm.lof_count)
        fail($sformatf(
             "%s: OOF_COUNT %0d LOF_COUNT %0d, model %0d %0d",
             where,
             oof_count,
             lof_count,
             frm.oof_count,
             frm.lof_count
             ));
    endtask

    function int unsigned ql(byte_t s1);
      case (s1[3:0])
        4'b0000: return 0;
        4'b0001: return sdh ? 15 : 1;
        4'b0010: return sdh ? 1 : 15;
        4'b0100: return sdh ? 2 : 7;
        4'b0111: return sdh ? 15 : 6;
        4'b1000: return sdh ? 3 : 15;
        4'b1010: return sdh ? 15 : 9;
        4'b1011: return sdh ? 4 : 15;
        4'b1100: return sdh ? 15 : 10;
        4'b1101: return sdh ? 15 : 8;
        4'b1110: return sdh ? 15 : 11;
        4'b1111: return 5;
        default: return 15;
      endcase
    endfunction

    task automatic check_soh(string where);
      bit [31:0] status;
      bit [31:0] aps;
      bit [31:0] sync;
      bit [31:0] expect_status;
      apb.read(U_SOH, SOH_STATUS, status);
      apb.read(U_SOH, SOH_APS, aps);
      apb.read(U_SOH, SOH_SYNC, sync);
      advance(vif.cycle);
      expect_status = {
        16'b0,
        soh.j0_acc[0],
        soh.fop_mode,
        soh.fop_code,
        soh.fop_incons,
        soh.j0_valid,
        soh.fop(),
        soh.tim,
        soh.rdi_l,
        soh.ais_l
      };
      if (status != expect_status)
        fail($sformatf("%s: SOH STATUS %08h, model %08h", where, status, expect_status));
      if (aps != {15'b0, soh.fop(), soh.k2_acc, soh.k1_acc})
        fail($sformatf(
             "%s: SOH APS %08h, model K1 %02h K2 %02h FOP %0d",
             where,
             aps,
             soh.k1_acc,
             soh.k2_acc,
             soh.fop()
             ));
      if (sync != {19'b0, soh.s1_valid, 4'(ql(soh.s1_acc)), soh.s1_acc})
        fail($sformatf(
             "%s: SOH SYNC %08h, model S1 %02h valid %0d", where, sync, soh.s1_acc, soh.s1_valid));
    endtask

    task automatic check_soh_counts(string where);
      bit          [31:0] value      [7];
      int unsigned        model_value[7];
      for (int i = 0; i < 7; i++) apb.read(U_SOH, SOH_B1_VIOL + i, value[i]);
      advance(vif.cycle);
      model_value = '{
          soh.b1_viol,
          soh.b1_eb,
          soh.b2_viol,
          soh.b2_eb,
          soh.rei_viol,
          soh.rei_eb,
          soh.j0_crc_err
      };
      for (int i = 0; i < 7; i++)
        if (value[i] != model_value[i])
          fail($sformatf(
               "%s: SOH counter %03h reads %0d, model %0d",
               where,
               SOH_B1_VIOL + i,
               value[i],
               model_value[i]
               ));
    endtask

    // The model takes a whole frame at its check word, B2 included, while the
    // design counts B2 in row 4. A read that ends after the next check word
    // would compare the next frame's model count with this frame's, so it
    // fails as a read that came too late.
    task automatic check_b2_slot(int unsigned slot, string where);
      bit          [31:0] value;
      int unsigned        frame_before;
      advance(vif.cycle);
      frame_before = frm.frames_seen;
      apb.read(U_SOH, SOH_B2_SLOT + slot, value);
      advance(vif.cycle);
      if (frm.frames_seen != frame_before)
        fail($sformatf(
             "%s: B2_SLOT %0d read ended in cycle %0d, after the check word of the next frame",
             where,
             slot,
             vif.cycle
             ));
      if (value != soh.b2_slot[slot])
        fail($sformatf("%s: B2_SLOT %0d reads %0d, model %0d", where, slot, value, soh.b2_slot[slot]
             ));
    endtask

    task automatic check_hpi(int unsigned slot, string where);
      bit               [31:0] rec;
      fzo_tb_slot_model        m = hpi.slot[slot];
      apb.read(U_HPI, HPI_SLOT + slot, rec);
      advance(vif.cycle);
      if (rec[12:10] != 3'(m.state) || (!m.member && rec[9:0] != 10'(m.offset)) || rec[16] != m.member ||
          rec[18] != hpi.fail[hpi.head_of[slot]])
        fail($sformatf(
             "%s: HPI slot %0d record %08h (state %0d offset %0d), model state %0d offset %0d fail %0d",
             where,
             slot,
             rec,
             rec[12:10],
             rec[9:0],
             m.state,
             m.offset,
             hpi.fail[hpi.head_of[slot]]
             ));
    endtask

    task automatic check_hpm(int unsigned head, string where);
      bit               [31:0] st;
      fzo_tb_path_model        p = hpm.path[head];
      apb.read(U_HPM, HPM_STATUS + p.record, st);
      advance(vif.cycle);
      if (verbose)
        $display(
            "%s: HPM path %0d status %08h, model defects %03h C2 %0d/%02h (candidate %02h x%0d)",
            where,
            p.record,
            st,
            p.defects(),
            p.c2_valid,
            p.c2_acc,
            p.c2_cand,
            p.c2_cnt
        );
      if (st[31:16] != {7'b0, p.defects()} || st[8] != p.c2_valid || (p.c2_valid && st[7:0] != p.c2_acc) ||
          st[9] != p.j1_valid || st[12:10] != p.g1_acc)
        fail($sformatf(
             "%s: HPM path %0d status %08h, model defects %03h C2 %0d/%02h J1 %0d G1 %03b",
             where,
             p.record,
             st,
             p.defects(),
             p.c2_valid,
             p.c2_acc,
             p.j1_valid,
             p.g1_acc
             ));
    endtask

    // ---- bring-up ----------------------------------------------------------------

    // Fresh models after a core reset. Frames whose check word passed before
    // the release are dropped, and the drop sink starts over.
    function void reset_models();
      fzo_tb_frm_model frm_new = new(sts_num);
      fzo_tb_soh_model soh_new = new(sts_num);
      fzo_tb_hpi_model hpi_new = new(sts_num);
      frm_new.sdh     = sdh;
      soh_new.sdh     = sdh;
      hpi_new.sdh     = sdh;
      frm_new.los     = frm.los;
      soh_new.j0_mode = 0;
      frm             = frm_new;
      soh             = soh_new;
      hpi             = hpi_new;
      hpm             = new(sts_num, hpi);
      path_model      = 0;
      while (frame_q.size() > 0 && frame_q[0].start_cycle + check_offset <= vif.cycle) begin
        void'(frame_q.pop_front());
        void'(slipped_q.pop_front());
      end
      tick_q.delete();
      ticks       = 0;
      add_frames  = 0;
      drop_frames = 0;
      if (drop_check) sink = new(sts_num, src);
    endfunction

    task automatic set_mode(bit sdh_mode);
      apb.write(U_GLOB, G_MODE, {31'b0, sdh_mode});
    endtask
  endclass

endpackage
