// =============================================================================
// fzo_tx_h4.sv : H4 multiframe bits from the add V1 marks
// =============================================================================

module fzo_tx_h4
  import fzo_pkg::*;
  import fzo_tx_pkg::*;
#(
    parameter int unsigned STS_NUM = 192
) (
    input logic clk,
    input logic rst_n,

    // copy of the low-order interpreter's SLOT modes
    input logic            mode_write_i,
    input fzo_slot_t       mode_slot_i,
    input fzo_tx_lo_mode_e mode_i,

    input  fzo_tx_word_t hpi_h4_word_i,
    output fzo_tx_word_t h4_lpi_word_o
);

  localparam int unsigned GROUPS = STS_NUM / 3;
  localparam int unsigned GROUP_WORDS = GROUPS / LANE_NUM;

  typedef struct packed {
    logic [1:0] phase;
    logic       v1_seen;
  } mf_t;

  // ===========================================================================
  // Slot modes
  // ===========================================================================

  fzo_tx_lo_mode_e mode_q[STS_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < STS_MAX; p++) begin
        mode_q[p] <= LO_MODE_NONE;
      end
    end else if (mode_write_i && (32'(mode_slot_i) < STS_NUM)) begin
      mode_q[mode_slot_i] <= mode_i;
    end
  end

  // ===========================================================================
  // Per-path phase, one file per lane
  // ===========================================================================

  // Sized for the largest build, entries past STS_NUM/4 are never written
  mf_t                          mf_q     [LANE_NUM][WORD_MAX];
  fzo_tx_word_t                 word_d;
  fzo_tx_word_t                 word_q1;
  logic          [LANE_NUM-1:0] mf_write;
  fzo_word_idx_t [LANE_NUM-1:0] mf_entry;
  mf_t           [LANE_NUM-1:0] mf_new;

  always_comb begin
    word_d   = hpi_h4_word_i;
    mf_write = '0;
    mf_entry = '0;
    mf_new   = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      automatic fzo_word_idx_t word = hpi_h4_word_i.word_idx;
      automatic
      fzo_word_idx_t
      head_word = (hpi_h4_word_i.mark[l].conc == CONC_3C) ?
          word & fzo_word_idx_t'(GROUP_WORDS - 1) : word;
      automatic fzo_slot_t slot = fzo_slot_t'(LANE_NUM * word + l);
      automatic fzo_slot_t head_slot = fzo_slot_t'(LANE_NUM * head_word + l);
      automatic logic enabled = 1'b0;
      automatic mf_t entry;
      automatic logic [1:0] phase;

      // Paths that the low-order interpreter runs
      if (hpi_h4_word_i.mark[l].conc == CONC_1) begin
        enabled = (mode_q[slot] == LO_MODE_VT);
      end else if (hpi_h4_word_i.mark[l].conc == CONC_3C) begin
        enabled = (mode_q[head_slot] == LO_MODE_TU3) || (mode_q[head_slot] == LO_MODE_TUG2);
      end

      entry       = mf_q[l][head_word];
      phase       = entry.v1_seen ? 2'd0 : entry.phase;
      mf_entry[l] = head_word;
      mf_new[l]   = entry;

      if (hpi_h4_word_i.valid && enabled) begin
        if (hpi_h4_word_i.mark[l].hoj1) begin
          mf_new[l].v1_seen = 1'b0;
          mf_write[l]       = 1'b1;
        end else if (hpi_h4_word_i.mark[l].spe && hpi_h4_word_i.tx[l].add_v1) begin
          mf_new[l].v1_seen = 1'b1;
          mf_write[l]       = 1'b1;
        end else if (hpi_h4_word_i.mark[l].hopoh && (hpi_h4_word_i.mark[l].poh_row == 4'(H4_ROW))) begin
          mf_new[l].phase                       = phase + 2'd1;
          mf_write[l]                           = 1'b1;
          word_d.data[(LANE_NUM-1-l)*BYTE_W+:2] = phase + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANE_NUM; l++) begin
        for (int w = 0; w < WORD_MAX; w++) begin
          mf_q[l][w] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < LANE_NUM; l++) begin
        if (mf_write[l]) begin
          mf_q[l][mf_entry[l]] <= mf_new[l];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q1 <= '0;
    end else begin
      word_q1 <= word_d;
    end
  end

  assign h4_lpi_word_o = word_q1;

endmodule
