// =============================================================================
// fzo_ptr_seq_pkg.sv : legal sequences of sent pointer words
// =============================================================================

// A sent pointer word is {H1, H2} or {V1, V2}: NDF in bits 15:12, SS in 11:10
// and the offset in 9:0. The tracker follows one channel from word to word
// as a far end would see it. It locks on an NDF with an offset in range or
// on three equal normal pointers, and all ones unlocks it. While it is
// unlocked no word is judged.
package fzo_ptr_seq_pkg;

  localparam int unsigned SEQ_OFF_W = 10;
  localparam int unsigned SEQ_GAP = 3;

  localparam logic [3:0] NDF_OFF = 4'b0110;
  localparam logic [3:0] NDF_ON = 4'b1001;
  localparam logic [9:0] I_BITS = 10'h2AA;
  localparam logic [9:0] D_BITS = 10'h155;

  typedef enum logic [2:0] {
    SEQ_FREE = 3'd0,
    SEQ_AIS  = 3'd1,
    SEQ_NORM = 3'd2,
    SEQ_INC  = 3'd3,
    SEQ_DEC  = 3'd4,
    SEQ_NDF  = 3'd5,
    SEQ_BAD  = 3'd6
  } seq_kind_e;

  typedef struct packed {
    logic                 locked;
    logic [SEQ_OFF_W-1:0] off;
    logic [1:0]           since;
    logic [1:0]           equal;
    logic [SEQ_OFF_W-1:0] cand;
  } seq_t;

  localparam seq_t SEQ_RESET = '0;

  function automatic logic [SEQ_OFF_W-1:0] off_up(logic [SEQ_OFF_W-1:0] off,
                                                  logic [SEQ_OFF_W-1:0] max);
    return (off == max) ? '0 : off + 1'b1;
  endfunction

  function automatic logic [SEQ_OFF_W-1:0] off_down(logic [SEQ_OFF_W-1:0] off,
                                                    logic [SEQ_OFF_W-1:0] max);
    return (off == '0) ? max : off - 1'b1;
  endfunction

  // ===========================================================================
  // Kind of one word
  // ===========================================================================

  function automatic seq_kind_e seq_kind(seq_t s, logic [15:0] w, logic [SEQ_OFF_W-1:0] max);
    logic [3:0] ndf;
    logic [9:0] off;
    ndf = w[15:12];
    off = w[9:0];
    if (w == 16'hFFFF) begin
      return SEQ_AIS;
    end
    if (!s.locked) begin
      return SEQ_FREE;
    end
    if (ndf == NDF_OFF && off == s.off) begin
      return SEQ_NORM;
    end
    if (ndf == NDF_OFF && off == (s.off ^ I_BITS) && s.since == 2'(SEQ_GAP)) begin
      return SEQ_INC;
    end
    if (ndf == NDF_OFF && off == (s.off ^ D_BITS) && s.since == 2'(SEQ_GAP)) begin
      return SEQ_DEC;
    end
    if (ndf == NDF_ON && off <= max) begin
      return SEQ_NDF;
    end
    return SEQ_BAD;
  endfunction

  // ===========================================================================
  // Tracker after one word
  // ===========================================================================

  function automatic seq_t seq_next(seq_t s, logic [15:0] w, logic [SEQ_OFF_W-1:0] max);
    seq_t            n;
    seq_kind_e       kind;
    logic      [3:0] ndf;
    logic      [9:0] off;
    n    = s;
    kind = seq_kind(s, w, max);
    ndf  = w[15:12];
    off  = w[9:0];
    unique case (kind)
      SEQ_AIS, SEQ_BAD: begin
        n = SEQ_RESET;
      end

      SEQ_NORM: begin
        if (s.since != 2'(SEQ_GAP)) begin
          n.since = s.since + 2'd1;
        end
      end

      SEQ_INC: begin
        n.off   = off_up(s.off, max);
        n.since = '0;
      end

      SEQ_DEC: begin
        n.off   = off_down(s.off, max);
        n.since = '0;
      end

      SEQ_NDF: begin
        n.off   = off;
        n.since = '0;
      end

      default: begin
        // Unlocked: an NDF locks at once, three equal normal pointers lock
        if (ndf == NDF_ON && off <= max) begin
          n        = SEQ_RESET;
          n.locked = 1'b1;
          n.off    = off;
        end else if (ndf == NDF_OFF && off <= max) begin
          if (s.equal != '0 && off == s.cand) begin
            n.equal = s.equal + 2'd1;
            if (s.equal == 2'd2) begin
              n        = SEQ_RESET;
              n.locked = 1'b1;
              n.off    = off;
              n.since  = 2'(SEQ_GAP);
            end
          end else begin
            n.equal = 2'd1;
            n.cand  = off;
          end
        end else begin
          n.equal = '0;
        end
      end
    endcase
    return n;
  endfunction

endpackage
