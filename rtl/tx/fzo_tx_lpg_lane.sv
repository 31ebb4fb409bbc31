// =============================================================================
// fzo_tx_lpg_lane.sv : low-order generator datapath of one lane
// =============================================================================

module fzo_tx_lpg_lane
  import fzo_pkg::*;
#(
    parameter  int unsigned STS_NUM     = 192,
    parameter  int unsigned LANE        = 0,
    localparam int unsigned WORDS       = STS_NUM / LANE_NUM,
    localparam int unsigned WORD_AW     = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned MEM_DEPTH   = WORDS * 32,
    localparam int unsigned MEM_AW      = $clog2(MEM_DEPTH),
    localparam int unsigned REC_DEPTH   = WORDS * TRIB_PER_STS,
    localparam int unsigned REC_AW      = $clog2(REC_DEPTH),
    localparam int unsigned TRACE_DEPTH = REC_DEPTH * 4,
    localparam int unsigned TRACE_AW    = $clog2(TRACE_DEPTH),
    localparam int unsigned CFG_W       = 16,
    localparam int unsigned TRACE_ROW_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic sdh_i,

    input fzo_clr_t lpi_clr_i,
    input fzo_clr_t hpi_clr_i,

    // byte of this lane, cycle 0
    input logic           valid_i,
    input fzo_row_t       row_i,
    input fzo_word_idx_t  word_idx_i,
    input fzo_byte_t      data_i,
    input fzo_lane_mark_t mark_i,
    input logic           add_v1_i,

    // byte out, 5 cycles later, and whether it is a TU-3 byte sent as AIS
    output fzo_byte_t data_o,
    output logic      lo_ais_o,

    output fzo_back_req_t req_o,
    input  fzo_back_rsp_t rsp_i,

    // configuration memory, host and sweep side
    output logic              cfg_busy_o,
    input  logic              host_rd_i,
    input  logic [MEM_AW-1:0] host_addr_i,
    output logic [ CFG_W-1:0] host_rdata_o,
    input  logic              cfg_wr_i,
    input  logic [MEM_AW-1:0] cfg_wr_addr_i,
    input  logic [ CFG_W-1:0] cfg_wr_data_i,
    input  logic              sweep_i,
    input  logic [MEM_AW-1:0] sweep_addr_i,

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

    output logic rec_busy_o,
    output logic mark_err_o,

    // justifications of the add stream and those sent, one entry a cycle
    output logic              pj_valid_o,
    output logic [MEM_AW-1:0] pj_entry_o,
    output logic [       3:0] pj_count_o
);

  localparam int unsigned K_NUM = TRIB_PER_STS;
  localparam int unsigned PIPE = 5;
  localparam logic [4:0] HOLD_SONET = 5'd19;
  localparam logic [2:0] LABEL_EXT = 3'b101;

  // Consecutive words of a lane must alternate record banks
  if (WORDS % 2 != 0) begin : g_words_odd
    $error("fzo_tx_lpg_lane needs an even number of words per column");
  end

  typedef enum logic [1:0] {
    MODE_AIS  = 2'd0,
    MODE_PASS = 2'd1,
    MODE_UNEQ = 2'd2,
    MODE_OWN  = 2'd3
  } lpg_mode_e;

  // VC size of a tributary, from its provisioned type
  typedef enum logic [1:0] {
    SIZE_NONE = 2'd0,
    SIZE_VT15 = 2'd1,
    SIZE_VT2  = 2'd2,
    SIZE_VT6  = 2'd3
  } lpg_size_e;

  typedef struct packed {
    logic       erdi;
    logic [2:0] label;
    logic       force_uneq;
    logic       force_ais;
    logic       term;
  } lpg_cfg_low_t;

  typedef struct packed {
    logic [7:0]   ext_label;
    logic         unused;
    lpg_cfg_low_t low;
  } lpg_cfg_t;

  typedef struct packed {
    lpg_mode_e  mode;
    logic [1:0] bridge;
    logic [1:0] bip;
    logic       after_v;
    logic [1:0] vidx;
    logic       vc_run;
    logic [8:0] vc;
    logic       poh_gen;
    logic       k4_ext;
    logic       k4_bit;
    logic       z7_en;
    logic [2:0] code;
    logic [4:0] hold;
    logic [3:0] j2_pos;
    logic [4:0] k4_pos;
  } lpg_rec_t;

  localparam int unsigned REC_W = $bits(lpg_rec_t);

  // J2 buffer state of one tributary
  typedef struct packed {
    logic swap;
    logic sel;
  } lpg_j2_t;

  typedef struct packed {
    logic              valid;
    logic              in_trib;
    logic              rec_rd;
    logic              decide;
    logic              tu3;
    logic              tu3_byte;
    logic              tu3_h1;
    logic              vbyte;
    logic [1:0]        vbyte_idx;
    logic              v5;
    logic              v3;
    logic              lo_inc;
    logic              lo_dec;
    logic              v1;
    logic              vt_spe;
    logic              srv_fail;
    logic              add_v1;
    fzo_byte_t         data;
    fzo_trib_t         trib;
    lpg_size_e         size;
    logic [MEM_AW-1:0] entry;
    logic [REC_AW-1:0] rec;
    logic              pend;
  } lpg_byte_t;

  function automatic logic [1:0] bip_of(fzo_byte_t b);
    return {b[7] ^ b[5] ^ b[3] ^ b[1], b[6] ^ b[4] ^ b[2] ^ b[0]};
  endfunction

  function automatic lpg_size_e size_of(fzo_trib_type_e lo_type);
    unique case (lo_type)
      TRIB_VT15: return SIZE_VT15;
      TRIB_VT2:  return SIZE_VT2;
      TRIB_VT6:  return SIZE_VT6;
      default:   return SIZE_NONE;
    endcase
  endfunction

  // VC bytes from V5 to J2
  function automatic logic [8:0] step_of(lpg_size_e size);
    unique case (size)
      SIZE_VT15: return 9'd26;
      SIZE_VT2:  return 9'd35;
      SIZE_VT6:  return 9'd107;
      default:   return 9'd0;
    endcase
  endfunction

  // Own TU-3 H1: NDF disabled, SS bits 10, offset 0
  localparam fzo_byte_t OWN_TU3_H1 = 8'b0110_1000;

  // Own pointer V1: NDF disabled, SS bits of the size, offset 0
  function automatic fzo_byte_t own_v1(lpg_size_e size);
    unique case (size)
      SIZE_VT15: return 8'b0110_1100;
      SIZE_VT2:  return 8'b0110_1000;
      default:   return 8'b0110_0000;
    endcase
  endfunction

  // K4 bit 1 of multiframe position p: alignment signal, 0, label, 0, reserved
  function automatic logic ext_bit(logic [4:0] p, logic [7:0] label);
    if (p == 5'd0 || p == 5'd10 || p == 5'd11) return 1'b0;
    if (p < 5'd10) return 1'b1;
    if (p >= 5'd12 && p < 5'd20) return label[3'(5'd19-p)];
    return 1'b0;
  endfunction

  // ===========================================================================
  // Cycle 0, tributary position and reads
  // ===========================================================================

  fzo_slot_t               slot;
  fzo_trib_t               trib_base;
  fzo_trib_t               trib_k;
  logic      [WORD_AW-1:0] word;
  logic      [        4:0] k;
  lpg_byte_t               byte_in;
  logic                    dp_rd;
  logic                    lm_busy;
  logic                    pend;

  assign slot      = fzo_slot_t'({word_idx_i, LANE_W'(LANE)});
  assign trib_base = fzo_trib_t'(slot) * fzo_trib_t'(K_NUM);
  assign trib_k    = mark_i.trib - trib_base;
  assign word      = word_idx_i[WORD_AW-1:0];
  assign k         = trib_k[4:0];

  // The only V byte of a TU-3 is its H3, and V bytes lie in the SPE's first
  // row wherever the STS pointer puts it
  logic tu3_byte;

  assign tu3_byte = mark_i.lo_type == TRIB_TU3;

  always_comb begin
    byte_in = '0;
    byte_in.valid = valid_i;
    byte_in.in_trib  = valid_i && (mark_i.lo_ptr_state != PTR_INIT) &&
        (32'(word_idx_i) < WORDS) && (32'(trib_k) < K_NUM);
    byte_in.rec_rd = byte_in.in_trib && !sweep_i && !lm_busy;
    byte_in.v1 = byte_in.in_trib && mark_i.vbyte && (mark_i.vbyte_idx == 2'd0) && !tu3_byte;
    byte_in.tu3 = byte_in.in_trib && mark_i.vbyte && tu3_byte;
    byte_in.tu3_byte = byte_in.in_trib && tu3_byte;
    byte_in.tu3_h1 = byte_in.in_trib && tu3_byte && !mark_i.vbyte && !mark_i.vt_spe &&
        (row_i == '0);
    byte_in.vbyte = byte_in.in_trib && mark_i.vbyte && !tu3_byte;
    byte_in.vbyte_idx = mark_i.vbyte_idx;
    byte_in.decide = byte_in.v1 || byte_in.tu3;
    byte_in.v5 = byte_in.in_trib && mark_i.lo_start && !mark_i.lopoh;
    byte_in.v3 = byte_in.in_trib && mark_i.vbyte && (mark_i.vbyte_idx == 2'd2);
    byte_in.lo_inc = mark_i.lo_inc;
    byte_in.lo_dec = mark_i.lo_dec;
    byte_in.vt_spe = byte_in.in_trib && mark_i.vt_spe;
    byte_in.srv_fail = mark_i.lo_srv_fail;
    byte_in.add_v1 = add_v1_i;
    byte_in.data = data_i;
    byte_in.trib = mark_i.trib;
    byte_in.size = size_of(mark_i.lo_type);
    byte_in.entry = {word, k};
    byte_in.rec = REC_AW'(32'(k) * WORDS + 32'(word));
    byte_in.pend = byte_in.in_trib && pend;
  end

  assign dp_rd      = byte_in.decide || byte_in.v5;
  assign cfg_busy_o = dp_rd;

  // ===========================================================================
  // Configuration memory and tributary records
  // ===========================================================================

  lpg_cfg_t cfg_q1;

  // Host and sweep accesses take only cycles without a datapath read
  fzo_ram_sp #(
      .DEPTH(MEM_DEPTH),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk(clk),
      .en_i(dp_rd || host_rd_i || cfg_wr_i || sweep_i),
      .write_i(!dp_rd && (cfg_wr_i || sweep_i)),
      .addr_i (dp_rd ? byte_in.entry : sweep_i ? sweep_addr_i : cfg_wr_i ? cfg_wr_addr_i :
               host_addr_i),
      .wdata_i(sweep_i ? '0 : cfg_wr_data_i),
      .rdata_o(cfg_q1)
  );

  assign host_rdata_o = cfg_q1;

  lpg_rec_t              rec_rd_data;
  logic                  rec_rd_valid;
  logic                  rec_rd_ready;
  logic                  rec_drop;
  logic     [REC_AW-1:0] rec_drop_addr;
  logic                  rec_host_ack;
  lpg_rec_t              rec_host_rdata;
  logic                  rec_wb;
  logic     [REC_AW-1:0] rec_wb_addr;
  lpg_rec_t              rec_wb_data;

  // Every tributary byte reads its record and writes it back 4 cycles later.
  // The next byte of the same tributary is at least WORDS cycles away.
  fzo_lane_mem #(
      .DEPTH   (REC_DEPTH),
      .WIDTH   (REC_W),
      .INFLIGHT(8)
  ) u_rec_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid_i    (byte_in.rec_rd),
      .rd_rmw_i      (1'b1),
      .rd_scrub_i    (1'b0),
      .rd_addr_i     (byte_in.rec),
      .rd_ready_o    (rec_rd_ready),
      .rd_valid_o    (rec_rd_valid),
      .rd_data_o     (rec_rd_data),
      .wb_valid_i    (rec_wb),
      .wb_addr_i     (rec_wb_addr),
      .wb_data_i     (rec_wb_data),
      .wb_drop_o     (rec_drop),
      .wb_drop_addr_o(rec_drop_addr),
      .host_req_i    (1'b0),
      .host_write_i  (1'b0),
      .host_addr_i   ('0),
      .host_wdata_i  ('0),
      .host_ack_o    (rec_host_ack),
      .host_rdata_o  (rec_host_rdata),
      .init_busy_o   (lm_busy)
  );

  assign rec_busy_o = lm_busy;

  // ===========================================================================
  // Stage 1, mode decision, record update and byte substitution
  // ===========================================================================

  lpg_byte_t       byte_q1;
  lpg_rec_t        rec_q1;
  lpg_rec_t        rec_next;
  lpg_mode_e       mode_new;
  lpg_mode_e       mode_q1;
  logic            src_ok;
  logic            own_v5;
  logic            restart;
  logic            acc_byte;
  logic      [8:0] vc_pos;
  logic      [8:0] step;
  logic            j2;
  logic            k4;
  logic            poh_send;
  fzo_byte_t       data_sub;
  logic            gen_v5;
  logic            term_v5;
  logic            mark_err;
  logic            lo_ais;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q1 <= '0;
    end else begin
      byte_q1 <= byte_in;
    end
  end

  assign rec_q1 = (byte_q1.rec_rd && rec_rd_valid) ? rec_rd_data : '0;
  assign src_ok = !byte_q1.srv_fail;

  always_comb begin
    if (byte_q1.pend || cfg_q1.low.force_ais) begin
      mode_new = MODE_AIS;
    end else if (cfg_q1.low.force_uneq) begin
      mode_new = src_ok ? MODE_UNEQ : MODE_OWN;
    end else if (!src_ok) begin
      mode_new = MODE_AIS;
    end else begin
      mode_new = MODE_PASS;
    end
    // A source pointer never follows the own pointer directly
    if ((mode_new == MODE_PASS || mode_new == MODE_UNEQ) && rec_q1.bridge != '0) begin
      mode_new = MODE_AIS;
    end
  end

  assign mode_q1 = byte_q1.decide ? mode_new : rec_q1.mode;

  // Own V5 is the first tributary byte after V2, offset 0
  assign own_v5 = (mode_q1 == MODE_OWN) && !byte_q1.vbyte && rec_q1.after_v &&
      (rec_q1.vidx == 2'd1);
  assign restart = (mode_q1 == MODE_OWN) ? own_v5 : byte_q1.v5;
  assign acc_byte = (mode_q1 == MODE_OWN) ? !byte_q1.vbyte : byte_q1.vt_spe;

  // POH positions counted in VC bytes from V5
  assign step = step_of(byte_q1.size);
  assign vc_pos = byte_q1.v5 ? '0 : rec_q1.vc + 9'd1;
  assign j2 = byte_q1.vt_spe && !byte_q1.v5 && rec_q1.vc_run && (step != '0) && (vc_pos == step);
  assign k4 = byte_q1.vt_spe && !byte_q1.v5 && rec_q1.vc_run && (step != '0) &&
      (vc_pos == 9'(3 * step));
  assign poh_send = rec_q1.poh_gen && (mode_q1 == MODE_PASS) && src_ok;

  always_comb begin
    rec_next = rec_q1;
    if (byte_q1.decide) begin
      rec_next.mode = mode_new;
      if (mode_new == MODE_OWN) begin
        rec_next.bridge = 2'd3;
      end else if (mode_new == MODE_AIS && rec_q1.bridge != '0) begin
        rec_next.bridge = rec_q1.bridge - 2'd1;
      end
    end

    rec_next.after_v = byte_q1.vbyte;
    if (byte_q1.vbyte) begin
      rec_next.vidx = byte_q1.vbyte_idx;
    end

    if (byte_q1.v5) begin
      rec_next.vc      = '0;
      rec_next.vc_run  = 1'b1;
      rec_next.poh_gen = term_v5;
      rec_next.k4_ext  = cfg_q1.low.label == LABEL_EXT;
      rec_next.k4_bit  = ext_bit(rec_q1.k4_pos, cfg_q1.ext_label);
      rec_next.z7_en   = cfg_q1.low.erdi && !sdh_i;
    end else if (byte_q1.vt_spe && rec_q1.vc != '1) begin
      rec_next.vc = vc_pos;
    end

    if (j2 && poh_send) begin
      rec_next.j2_pos = rec_q1.j2_pos + 4'd1;
    end
    if (k4) begin
      rec_next.k4_pos = rec_q1.k4_pos + 5'd1;
    end
  end

  always_comb begin
    data_sub = byte_q1.data;
    if (byte_q1.in_trib) begin
      unique case (mode_q1)
        MODE_PASS: begin
          if (byte_q1.srv_fail) begin
            data_sub = '1;
          end else if (k4 && poh_send) begin
            if (rec_q1.k4_ext) begin
              data_sub[7] = rec_q1.k4_bit;
            end
            if (rec_q1.z7_en) begin
              data_sub[3:1] = rec_q1.code;
            end
          end
        end
        MODE_UNEQ: if (byte_q1.vt_spe) data_sub = '0;
        MODE_OWN: begin
          if (byte_q1.tu3_h1) begin
            data_sub = OWN_TU3_H1;
          end else if (byte_q1.vbyte && byte_q1.vbyte_idx == 2'd0) begin
            data_sub = own_v1(byte_q1.size);
          end else begin
            data_sub = '0;
          end
        end
        default:   data_sub = '1;
      endcase
    end
  end

  // A TU-3 byte leaves as AIS in mode AIS, and in mode PASS from a failed source
  assign lo_ais = byte_q1.tu3_byte &&
      ((mode_q1 == MODE_AIS) || ((mode_q1 == MODE_PASS) && byte_q1.srv_fail));

  assign term_v5 = byte_q1.v5 && (mode_q1 == MODE_PASS) && src_ok && cfg_q1.low.term;
  assign gen_v5 = term_v5 || (byte_q1.v5 && (mode_q1 == MODE_UNEQ)) || own_v5;
  assign mark_err = byte_q1.in_trib && (mode_q1 == MODE_PASS || mode_q1 == MODE_UNEQ) &&
      src_ok && (byte_q1.add_v1 != byte_q1.v1);

  // ===========================================================================
  // Posted clears
  // ===========================================================================

  fzo_tx_lpg_flags #(
      .STS_NUM(STS_NUM),
      .LANE   (LANE)
  ) u_flags (
      .clk        (clk),
      .rst_n      (rst_n),
      .lpi_clr_i  (lpi_clr_i),
      .hpi_clr_i  (hpi_clr_i),
      .rd_word_i  (word),
      .rd_k_i     (k),
      .pend_o     (pend),
      .take_i     (byte_q1.decide),
      .take_word_i(byte_q1.entry[MEM_AW-1:5]),
      .take_k_i   (byte_q1.entry[4:0])
  );

  // ===========================================================================
  // Stages 2 to 4, J2 insertion, back-reporting lookup and V5
  // ===========================================================================

  lpg_byte_t [PIPE-1:2] byte_q;
  lpg_rec_t  [PIPE-1:2] rec_q;
  logic      [PIPE-1:2] term_q;
  logic      [PIPE-1:2] gen_q;
  logic      [PIPE-1:2] restart_q;
  logic      [PIPE-1:2] acc_q;
  lpg_cfg_t  [PIPE-1:2] cfg_q;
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
  logic      [  PIPE:2] lo_ais_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q      <= '0;
      rec_q       <= '0;
      term_q      <= '0;
      gen_q       <= '0;
      restart_q   <= '0;
      acc_q       <= '0;
      cfg_q       <= '0;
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
      lo_ais_q    <= '0;
    end else begin
      byte_q[2]    <= byte_q1;
      rec_q[2]     <= rec_next;
      term_q[2]    <= term_v5;
      gen_q[2]     <= gen_v5;
      restart_q[2] <= restart;
      acc_q[2]     <= acc_byte;
      cfg_q[2]     <= cfg_q1;
      j2_q2        <= j2 && poh_send;
      j2_first_q2  <= rec_q1.j2_pos == '0;
      j2_half_q2   <= rec_q1.j2_pos[3];
      j2_col_q2    <= rec_q1.j2_pos[2:0];
      for (int i = 3; i < PIPE; i++) begin
        byte_q[i]    <= byte_q[i-1];
        rec_q[i]     <= rec_q[i-1];
        term_q[i]    <= term_q[i-1];
        gen_q[i]     <= gen_q[i-1];
        restart_q[i] <= restart_q[i-1];
        acc_q[i]     <= acc_q[i-1];
        cfg_q[i]     <= cfg_q[i-1];
      end
      data_q2     <= data_sub;
      j2_q3       <= j2_q2;
      j2_first_q3 <= j2_first_q2;
      j2_half_q3  <= j2_half_q2;
      j2_col_q3   <= j2_col_q2;
      j2_q4       <= j2_q3;
      j2_col_q4   <= j2_col_q3;
      data_q3     <= data_q2;
      data_q4     <= data_q3;
      data_q5     <= data_out;
      lo_ais_q    <= {lo_ais_q[PIPE-1:2], lo_ais};
    end
  end

  // ===========================================================================
  // J2 buffer state, read in stage 2 and written in stage 3
  // ===========================================================================

  lpg_j2_t              j2_state_q3;
  logic                 j2_swap;
  logic                 j2_sel;
  logic                 j2_locked;
  logic                 j2_rd;
  logic    [REC_AW-1:0] j2_rd_addr;
  logic                 j2_wr;
  logic    [REC_AW-1:0] j2_wr_addr;
  lpg_j2_t              j2_wr_data;

  // The host reads and writes only in cycles the datapath leaves free
  assign commit_rd_grant_o = commit_rd_i && !j2_q2 && !sweep_i;
  assign j2_rd             = j2_q2 || commit_rd_grant_o;
  assign j2_rd_addr        = j2_q2 ? byte_q[2].rec : commit_rec_i;
  assign commit_sel_o      = j2_state_q3.sel;

  // A committed message is taken at the start of the next message sent. The
  // swap waits while the host commits to the same tributary, because the
  // host writes the buffer that it read as not selected.
  assign j2_locked         = commit_lock_i && (commit_rec_i == byte_q[3].rec);
  assign j2_swap           = j2_q3 && j2_first_q3 && j2_state_q3.swap && !j2_locked;
  assign j2_sel            = j2_state_q3.sel ^ j2_swap;

  assign commit_wr_grant_o = commit_wr_i && !j2_swap && !sweep_i;

  always_comb begin
    j2_wr      = 1'b0;
    j2_wr_addr = byte_q[3].rec;
    j2_wr_data = '{swap: 1'b0, sel: j2_sel};
    if (sweep_i) begin
      j2_wr      = 32'(sweep_addr_i) < REC_DEPTH;
      j2_wr_addr = REC_AW'(sweep_addr_i);
      j2_wr_data = '0;
    end else if (j2_swap) begin
      j2_wr = 1'b1;
    end else if (commit_wr_grant_o) begin
      j2_wr      = 1'b1;
      j2_wr_addr = commit_rec_i;
      j2_wr_data = '{swap: 1'b1, sel: commit_wr_sel_i};
    end
  end

  fzo_ram_1r1w #(
      .DEPTH(REC_DEPTH),
      .WIDTH($bits(lpg_j2_t))
  ) u_j2_state_ram (
      .clk      (clk),
      .rd_en_i  (j2_rd),
      .rd_addr_i(j2_rd_addr),
      .rd_data_o(j2_state_q3),
      .wr_en_i  (j2_wr),
      .wr_addr_i(j2_wr_addr),
      .wr_data_i(j2_wr_data)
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
      .rd_addr_i({byte_q[3].rec, j2_sel, j2_half_q3}),
      .rd_data_o(trace_row_q4),
      .wr_en_i  (trace_wr_q),
      .wr_addr_i(trace_wr_addr_q),
      .wr_data_i(trace_wr_data_q)
  );

  // Row byte b sits in bits 8b+7:8b
  assign j2_byte = trace_row_q4[8*j2_col_q4+:8];

  // Request one cycle after the configuration read, answered in stage 4
  assign req_o   = '{valid: term_q[2], take: term_q[2], chan: byte_q[2].trib};

  lpg_byte_t       byte_q4;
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
      data_out = {rec_q4.bip, rsp_i.rei != '0, rfi_out, cfg_q[PIPE-1].low.label, rdi_out};
    end else if (gen_q[PIPE-1]) begin
      data_out = {rec_q4.bip, 6'd0};
    end
  end

  // BIP-2 over the bytes as sent, restarted by each V5
  always_comb begin
    rec_wb_data = rec_out;
    if (restart_q[PIPE-1]) begin
      rec_wb_data.bip = bip_of(data_out);
    end else if (acc_q[PIPE-1]) begin
      rec_wb_data.bip = rec_q4.bip ^ bip_of(data_out);
    end
  end

  assign rec_wb      = byte_q4.rec_rd;
  assign rec_wb_addr = byte_q4.rec;

  assign data_o      = data_q5;
  assign lo_ais_o    = lo_ais_q[PIPE];
  assign mark_err_o  = mark_err;

  // ===========================================================================
  // Justification counts
  // ===========================================================================

  logic              pj_valid_q2;
  logic [MEM_AW-1:0] pj_entry_q2;
  logic [       3:0] pj_count_q2;
  logic              pj_sent;

  assign pj_sent = (mode_q1 == MODE_PASS || mode_q1 == MODE_UNEQ) && src_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pj_valid_q2 <= 1'b0;
      pj_entry_q2 <= '0;
      pj_count_q2 <= '0;
    end else begin
      pj_valid_q2 <= byte_q1.v3 && (byte_q1.lo_inc || byte_q1.lo_dec);
      pj_entry_q2 <= byte_q1.entry;
      pj_count_q2 <= {
        byte_q1.lo_inc && pj_sent, byte_q1.lo_dec && pj_sent, byte_q1.lo_inc, byte_q1.lo_dec
      };
    end
  end

  assign pj_valid_o = pj_valid_q2;
  assign pj_entry_o = pj_entry_q2;
  assign pj_count_o = pj_count_q2;

  // No scrub and no host access, so nothing is refused or dropped
  logic unused_mark;
  assign unused_mark = ^{mark_i, rec_rd_ready, rec_drop, rec_drop_addr, rec_host_ack,
      rec_host_rdata};

  logic unused_stage;
  assign unused_stage = ^{byte_q4, cfg_q[PIPE-1].ext_label,
      cfg_q[PIPE-1].unused, cfg_q[PIPE-1].low.term, cfg_q[PIPE-1].low.force_ais,
      cfg_q[PIPE-1].low.force_uneq, cfg_q[PIPE-1].low.erdi};

endmodule
