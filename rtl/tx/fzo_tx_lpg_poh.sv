// =============================================================================
// fzo_tx_lpg_poh.sv : low-order J2, V5 and BIP-2 of one lane
// =============================================================================

module fzo_tx_lpg_poh
  import fzo_pkg::*;
  import fzo_tx_lpg_pkg::*;
#(
    parameter  int unsigned STS_NUM     = 192,
    localparam int unsigned WORDS       = STS_NUM / LANE_NUM,
    localparam int unsigned MEM_DEPTH   = WORDS * 32,
    localparam int unsigned MEM_AW      = $clog2(MEM_DEPTH),
    localparam int unsigned REC_DEPTH   = WORDS * TRIB_PER_STS,
    localparam int unsigned REC_AW      = $clog2(REC_DEPTH),
    localparam int unsigned TRACE_DEPTH = REC_DEPTH * 4,
    localparam int unsigned TRACE_AW    = $clog2(TRACE_DEPTH),
    localparam int unsigned TRACE_ROW_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    // stage 1 byte after the mode decision
    input logic                   rec_rd_i,
    input logic      [REC_AW-1:0] rec_addr_i,
    input fzo_trib_t              trib_i,
    input lpg_size_e              size_i,
    input logic      [       2:0] label_i,
    input lpg_rec_t               rec_i,
    input fzo_byte_t              data_i,
    input lpg_mark_t              mark_i,
    input logic                   term_v5_i,
    input logic                   gen_v5_i,
    input logic                   restart_i,
    input logic                   acc_i,
    input logic                   j2_i,
    input logic      [       3:0] j2_pos_i,

    // byte out in stage 5
    output fzo_byte_t data_o,
    output lpg_mark_t mark_o,

    output fzo_back_req_t req_o,
    input  fzo_back_rsp_t rsp_i,

    input logic              sweep_i,
    input logic [MEM_AW-1:0] sweep_addr_i,

    // J2 message commit
    input  logic                   commit_lock_i,
    input  logic [     REC_AW-1:0] commit_rec_i,
    input  logic                   commit_rd_i,
    output logic                   commit_rd_grant_o,
    output logic                   commit_sel_o,
    input  logic                   commit_wr_i,
    input  logic                   commit_wr_sel_i,
    output logic                   commit_wr_grant_o,
    input  logic                   trace_wr_i,
    input  logic [   TRACE_AW-1:0] trace_wr_addr_i,
    input  logic [TRACE_ROW_W-1:0] trace_wr_data_i,

    // record writeback in stage 4
    output logic                  rec_wb_o,
    output logic     [REC_AW-1:0] rec_wb_addr_o,
    output lpg_rec_t              rec_wb_data_o
);

  localparam int unsigned PIPE = 5;

  typedef struct packed {
    logic              rec_rd;
    logic [REC_AW-1:0] rec;
    fzo_trib_t         trib;
    lpg_size_e         size;
    logic [2:0]        label;
  } poh_byte_t;

  // ===========================================================================
  // Stages 2 to 4
  // ===========================================================================

  poh_byte_t [PIPE-1:2] byte_q;
  lpg_rec_t  [PIPE-1:2] rec_q;
  logic      [PIPE-1:2] term_q;
  logic      [PIPE-1:2] gen_q;
  logic      [PIPE-1:2] restart_q;
  logic      [PIPE-1:2] acc_q;
  logic                 j2_q2;
  logic                 j2_first_q2;
  logic                 j2_half_q2;
  logic      [     2:0] j2_col_q2;
  logic                 j2_q3;
  logic                 j2_first_q3;
  logic                 j2_half_q3;
  logic      [     2:0] j2_col_q3;
  logic                 j2_q4;
  logic      [     2:0] j2_col_q4;
  fzo_byte_t            j2_byte;
  fzo_byte_t            data_q2;
  fzo_byte_t            data_q3;
  fzo_byte_t            data_q4;
  fzo_byte_t            data_out;
  fzo_byte_t            data_q5;
  lpg_mark_t [  PIPE:2] mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q      <= '0;
      rec_q       <= '0;
      term_q      <= '0;
      gen_q       <= '0;
      restart_q   <= '0;
      acc_q       <= '0;
      j2_q2       <= 1'b0;
      j2_first_q2 <= 1'b0;
      j2_half_q2  <= 1'b0;
      j2_col_q2   <= '0;
      j2_q3       <= 1'b0;
      j2_first_q3 <= 1'b0;
      j2_half_q3  <= 1'b0;
      j2_col_q3   <= '0;
      j2_q4       <= 1'b0;
      j2_col_q4   <= '0;
      data_q2     <= '0;
      data_q3     <= '0;
      data_q4     <= '0;
      data_q5     <= '0;
      mark_q      <= '0;
    end else begin
      byte_q[2] <= '{
          rec_rd: rec_rd_i,
          rec: rec_addr_i,
          trib: trib_i,
          size: size_i,
          label: label_i
      };
      rec_q[2] <= rec_i;
      term_q[2] <= term_v5_i;
      gen_q[2] <= gen_v5_i;
      restart_q[2] <= restart_i;
      acc_q[2] <= acc_i;
      j2_q2 <= j2_i;
      j2_first_q2 <= j2_pos_i == '0;
      j2_half_q2 <= j2_pos_i[3];
      j2_col_q2 <= j2_pos_i[2:0];
      for (int i = 3; i < PIPE; i++) begin
        byte_q[i]    <= byte_q[i-1];
        rec_q[i]     <= rec_q[i-1];
        term_q[i]    <= term_q[i-1];
        gen_q[i]     <= gen_q[i-1];
        restart_q[i] <= restart_q[i-1];
        acc_q[i]     <= acc_q[i-1];
      end
      data_q2     <= data_i;
      j2_q3       <= j2_q2;
      j2_first_q3 <= j2_first_q2;
      j2_half_q3  <= j2_half_q2;
      j2_col_q3   <= j2_col_q2;
      j2_q4       <= j2_q3;
      j2_col_q4   <= j2_col_q3;
      data_q3     <= data_q2;
      data_q4     <= data_q3;
      data_q5     <= data_out;
      mark_q      <= {mark_q[PIPE-1:2], mark_i};
    end
  end

  // ===========================================================================
  // J2 buffer state, read in stage 2 and swapped in stage 3
  // ===========================================================================

  // The state read, the trace read and the lock compare each take their own
  // copy of the record address, loaded only for the bytes that use it, so
  // synthesis keeps them apart. One shared register drove the write decode,
  // the lock compare and the writeback, and missed the clock before placement.
  logic    [REC_AW-1:0] j2_rd_rec_q2;
  logic    [REC_AW-1:0] j2_trace_rec_q3;
  logic    [REC_AW-1:0] j2_lock_rec_q3;
  lpg_j2_t              j2_state_q3;
  logic                 j2_swap;
  logic                 j2_sel;
  logic                 j2_locked;
  logic                 j2_rd;
  logic    [REC_AW-1:0] j2_rd_addr;
  logic                 j2_first_byte;

  assign j2_first_byte = j2_q2 && j2_first_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j2_rd_rec_q2    <= '0;
      j2_trace_rec_q3 <= '0;
      j2_lock_rec_q3  <= '0;
    end else begin
      if (j2_i) begin
        j2_rd_rec_q2 <= rec_addr_i;
      end
      if (j2_q2) begin
        j2_trace_rec_q3 <= byte_q[2].rec;
      end
      if (j2_first_byte) begin
        j2_lock_rec_q3 <= byte_q[2].rec;
      end
    end
  end

  // The host reads and writes only in cycles the datapath leaves free
  assign commit_rd_grant_o = commit_rd_i && !j2_q2 && !sweep_i;
  assign j2_rd             = j2_q2 || commit_rd_grant_o;
  assign j2_rd_addr        = j2_q2 ? j2_rd_rec_q2 : commit_rec_i;
  assign commit_sel_o      = j2_state_q3.sel;

  // A committed message is taken at the start of the next message sent. The
  // swap waits while the host commits to the same tributary, because the
  // host writes the buffer that it read as not selected.
  assign j2_locked         = commit_lock_i && (commit_rec_i == j2_lock_rec_q3);
  assign j2_swap           = j2_q3 && j2_first_q3 && j2_state_q3.swap && !j2_locked;
  assign j2_sel            = j2_state_q3.sel ^ j2_swap;

  assign commit_wr_grant_o = commit_wr_i && !j2_swap && !sweep_i;

  // A swap always turns to the buffer not selected
  fzo_tx_lpg_j2 #(
      .DEPTH   (REC_DEPTH),
      .SWEEP_AW(MEM_AW)
  ) u_j2_state (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en_i      (j2_rd),
      .rd_addr_i    (j2_rd_addr),
      .rd_data_o    (j2_state_q3),
      .swap_load_i  (j2_first_byte),
      .swap_addr_i  (byte_q[2].rec),
      .sweep_i      (sweep_i),
      .sweep_addr_i (sweep_addr_i),
      .commit_addr_i(commit_rec_i),
      .swap_i       (j2_swap),
      .swap_sel_i   (!j2_state_q3.sel),
      .commit_i     (commit_wr_grant_o),
      .commit_sel_i (commit_wr_sel_i)
  );

  // ===========================================================================
  // J2 trace memory
  // ===========================================================================

  logic [TRACE_ROW_W-1:0] trace_row_q4;

  logic                   trace_wr_q;
  logic [   TRACE_AW-1:0] trace_wr_addr_q;
  logic [TRACE_ROW_W-1:0] trace_wr_data_q;

  // The write port is registered in each lane to cut the fanout of the
  // sweep and commit signals to the macros. It lags the commit sequence by
  // one cycle, which is still before the swap can be taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_wr_q      <= 1'b0;
      trace_wr_addr_q <= '0;
      trace_wr_data_q <= '0;
    end else begin
      trace_wr_q <= trace_wr_i;
      if (trace_wr_i) begin
        trace_wr_addr_q <= trace_wr_addr_i;
        trace_wr_data_q <= trace_wr_data_i;
      end
    end
  end

  // Only the commit sequence and the sweep write, so the ports never meet
  fzo_ram_1r1w #(
      .DEPTH(TRACE_DEPTH),
      .WIDTH(TRACE_ROW_W)
  ) u_trace_ram (
      .clk      (clk),
      .rd_en_i  (j2_q3),
      .rd_addr_i({j2_trace_rec_q3, j2_sel, j2_half_q3}),
      .rd_data_o(trace_row_q4),
      .wr_en_i  (trace_wr_q),
      .wr_addr_i(trace_wr_addr_q),
      .wr_data_i(trace_wr_data_q)
  );

  // Row byte b sits in bits 8b+7:8b
  assign j2_byte = trace_row_q4[8*j2_col_q4+:8];

  // ===========================================================================
  // Back-reporting lookup and V5
  // ===========================================================================

  // Request one cycle after the configuration read, answered in stage 4
  assign req_o   = '{valid: term_q[2], take: term_q[2], chan: byte_q[2].trib};

  poh_byte_t       byte_q4;
  lpg_rec_t        rec_q4;
  lpg_rec_t        rec_out;
  logic            rdi_out;
  logic      [2:0] code_out;
  logic            rfi_out;

  assign byte_q4 = byte_q[PIPE-1];
  assign rec_q4  = rec_q[PIPE-1];

  // RDI-V hold and the ERDI code of Z7, decided at each terminated V5
  always_comb begin
    rec_out  = rec_q4;
    code_out = rec_q4.code;
    rdi_out  = 1'b0;
    if (term_q[PIPE-1]) begin
      if (rec_q4.z7_en) begin
        if (rsp_i.erdi[2]) begin
          code_out     = rsp_i.erdi;
          rec_out.hold = HOLD_SONET;
        end else if (rec_q4.hold != '0) begin
          rec_out.hold = rec_q4.hold - 5'd1;
        end else begin
          code_out = rsp_i.erdi;
        end
        rdi_out = code_out[2];
      end else begin
        rdi_out = rsp_i.rdi || (rec_q4.hold != '0);
        if (rsp_i.rdi) begin
          rec_out.hold = sdh_i ? '0 : HOLD_SONET;
        end else if (rec_q4.hold != '0) begin
          rec_out.hold = rec_q4.hold - 5'd1;
        end
      end
      rec_out.code = code_out;
    end
  end

  // RFI-V exists in a VT1.5 only, bit 4 is fixed 0 elsewhere
  assign rfi_out = rsp_i.rfi && (byte_q4.size == SIZE_VT15);

  always_comb begin
    data_out = j2_q4 ? j2_byte : data_q4;
    if (term_q[PIPE-1]) begin
      data_out = {rec_q4.bip, rsp_i.rei != '0, rfi_out, byte_q4.label, rdi_out};
    end else if (gen_q[PIPE-1]) begin
      data_out = {rec_q4.bip, 6'd0};
    end
  end

  // ===========================================================================
  // BIP-2 and record writeback
  // ===========================================================================

  // BIP-2 over the bytes as sent, restarted by each V5
  always_comb begin
    rec_wb_data_o = rec_out;
    if (restart_q[PIPE-1]) begin
      rec_wb_data_o.bip = bip_of(data_out);
    end else if (acc_q[PIPE-1]) begin
      rec_wb_data_o.bip = rec_q4.bip ^ bip_of(data_out);
    end
  end

  assign rec_wb_o      = byte_q4.rec_rd;
  assign rec_wb_addr_o = byte_q4.rec;

  assign data_o        = data_q5;
  assign mark_o        = mark_q[PIPE];

  logic unused_trib;
  assign unused_trib = ^byte_q4.trib;

endmodule
