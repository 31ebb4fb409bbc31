// =============================================================================
// fzo_rx_lpm_host.sv : host window decode for the low-order path monitor
// =============================================================================

module fzo_rx_lpm_host
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    localparam int unsigned WORD_NUM  = STS_NUM / 4,
    localparam int unsigned WORD_IW   = $clog2(WORD_NUM),
    localparam int unsigned WORD_SPAN = (WORD_NUM % 2 == 0) ? WORD_NUM : 2 ** WORD_IW,
    localparam int unsigned ENTRY_NUM = TRIB_PER_STS * WORD_SPAN,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic clk,
    input logic rst_n,

    input  fzo_win_req_t win_req_i,
    output fzo_win_rsp_t win_rsp_o,
    input  logic         init_busy_i,

    // lane tables
    output logic     [LANE_NUM-1:0]              host_lane_cfg_req_o,
    output logic                                 host_lane_cfg_write_o,
    output logic     [LANE_NUM-1:0][ENTRY_W-1:0] host_lane_entry_o,
    output lpm_cfg_t                             host_lane_cfg_wdata_o,
    input  logic     [LANE_NUM-1:0]              lane_host_cfg_ack_i,
    input  lpm_cfg_t [LANE_NUM-1:0]              lane_host_cfg_rdata_i,
    output logic     [LANE_NUM-1:0]              host_lane_rec_req_o,
    input  logic     [LANE_NUM-1:0]              lane_host_rec_ack_i,
    input  lpm_rec_t [LANE_NUM-1:0]              lane_host_rec_rdata_i,

    // trace memory
    output logic                         host_trace_req_o,
    output logic                         host_trace_write_o,
    output logic                         host_trace_acc_o,
    output logic      [      LANE_W-1:0] host_trace_lane_o,
    output logic      [     ENTRY_W-1:0] host_trace_entry_o,
    output logic      [TRACE_WORD_W-1:0] host_trace_word_o,
    output fzo_data_t                    host_trace_wdata_o,
    input  logic                         trace_host_ack_i,
    input  fzo_data_t                    trace_host_rdata_i,

    // interrupts
    input  logic [IRQ_NUM-1:0] lane_host_irq_change_i,
    output logic               irq_o
);

  localparam int unsigned TRIB_ADDR_W = 13;

  typedef enum logic [1:0] {
    HOST_IDLE = 2'd0,
    HOST_WAIT = 2'd1,
    HOST_ACK  = 2'd2
  } host_state_e;

  typedef enum logic [2:0] {
    TGT_NONE   = 3'd0,
    TGT_REG    = 3'd1,
    TGT_CFG    = 3'd2,
    TGT_STATUS = 3'd3,
    TGT_EXP    = 3'd4,
    TGT_ACC    = 3'd5,
    TGT_CRC    = 3'd6
  } host_target_e;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  host_target_e                   target;
  logic         [TRIB_ADDR_W-1:0] trib_addr;
  logic         [            7:0] slot;
  logic         [   TRIB_K_W-1:0] column;
  logic                           trib_ok;
  logic         [            3:0] word;
  logic                           write_ok;
  logic         [     WIN_AW-1:0] addr;

  assign addr = win_req_i.addr;

  always_comb begin
    target    = TGT_NONE;
    trib_addr = '0;
    word      = '0;
    write_ok  = 1'b0;
    if (addr <= WIN_STATUS) begin
      target   = TGT_REG;
      word     = addr[3:0];
      write_ok = addr != WIN_STATUS;
    end else if (addr[WIN_AW-1:13] == WIN_CFG_SEL) begin
      target    = TGT_CFG;
      trib_addr = addr[12:0];
      write_ok  = 1'b1;
    end else if (addr[WIN_AW-1:13] == WIN_TRIB_STS_SEL) begin
      target    = TGT_STATUS;
      trib_addr = addr[12:0];
    end else if (addr[WIN_AW-1:13] == WIN_CRC_CNT_SEL) begin
      target    = TGT_CRC;
      trib_addr = addr[12:0];
    end else if (addr[WIN_AW-1:15] == WIN_EXP_J2_SEL) begin
      target    = TGT_EXP;
      trib_addr = addr[14:2];
      word      = {2'b00, addr[1:0]};
      write_ok  = 1'b1;
    end else if (addr[WIN_AW-1:15] == WIN_ACC_J2_SEL) begin
      target    = TGT_ACC;
      trib_addr = addr[14:2];
      word      = {2'b00, addr[1:0]};
    end
  end

  assign slot    = trib_addr[12:5];
  assign column  = trib_addr[4:0];
  assign trib_ok = target == TGT_REG || (slot < 8'(STS_NUM) && column < TRIB_K_W'(TRIB_PER_STS));

  // ===========================================================================
  // Request sequencing
  // ===========================================================================

  host_state_e                 state_q;
  host_target_e                target_q;
  logic         [LANE_NUM-1:0] lane_sel_q;
  logic         [ ENTRY_W-1:0] entry_q;
  logic         [         3:0] word_q;
  logic                        write_q;
  fzo_data_t                   wdata_q;
  fzo_win_rsp_t                rsp_q;
  logic                        bad;
  logic                        start;
  logic         [LANE_NUM-1:0] lane_sel;
  logic         [ ENTRY_W-1:0] entry;
  fzo_data_t                   rdata_d;
  logic                        done_d;
  logic         [ IRQ_NUM-1:0] irq_change;
  logic         [ IRQ_NUM-1:0] irq_mask;
  logic                        irq_clear;
  logic                        irq_mask_write;

  assign bad   = target == TGT_NONE || !trib_ok || (win_req_i.write && !write_ok);
  assign start = state_q == HOST_IDLE && win_req_i.req;
  assign entry = ENTRY_W'(column) * ENTRY_W'(WORD_SPAN) + ENTRY_W'(slot[WORD_IW+LANE_W-1:LANE_W]);

  always_comb begin
    lane_sel                   = '0;
    lane_sel[slot[LANE_W-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= HOST_IDLE;
      target_q   <= TGT_NONE;
      lane_sel_q <= '0;
      entry_q    <= '0;
      word_q     <= '0;
      write_q    <= 1'b0;
      wdata_q    <= '0;
    end else begin
      unique case (state_q)
        HOST_IDLE: begin
          if (start) begin
            state_q    <= HOST_WAIT;
            target_q   <= bad ? TGT_NONE : target;
            lane_sel_q <= lane_sel;
            entry_q    <= entry;
            word_q     <= word;
            write_q    <= win_req_i.write;
            wdata_q    <= win_req_i.wdata;
          end
        end
        HOST_WAIT: begin
          if (done_d) begin
            state_q <= HOST_ACK;
          end
        end
        default: state_q <= HOST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Lane access
  // ===========================================================================

  logic                  waiting;
  lpm_rec_t              rec;
  lpm_cfg_t              cfg;
  logic     [LANE_W-1:0] lane_idx;

  assign waiting = state_q == HOST_WAIT;

  always_comb begin
    lane_idx = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      if (lane_sel_q[l]) begin
        lane_idx = LANE_W'(l);
      end
    end
  end

  assign rec = lane_host_rec_rdata_i[lane_idx];
  assign cfg = lane_host_cfg_rdata_i[lane_idx];

  // Only whole words are written, and the record is read in part
  logic unused_host;
  assign unused_host = ^{win_req_i.wstrb, rec};

  assign host_lane_cfg_req_o = (waiting && target_q == TGT_CFG) ? lane_sel_q : '0;
  assign host_lane_cfg_write_o = write_q;
  assign host_lane_cfg_wdata_o = '{
          plm_ais: fzo_ais_mode_e'(wdata_q[21:20]),
          uneq_ais: fzo_ais_mode_e'(wdata_q[19:18]),
          tim_ais: fzo_ais_mode_e'(wdata_q[17:16]),
          exp_ext: wdata_q[15:8],
          exp_label: wdata_q[6:4],
          j2_crc_off: wdata_q[3],
          erdi_en: wdata_q[2],
          tim_en: wdata_q[1],
          nim: wdata_q[0]
      };
  assign host_trace_req_o = waiting && (target_q == TGT_EXP || target_q == TGT_ACC);
  assign host_trace_write_o = write_q;
  assign host_trace_acc_o = target_q == TGT_ACC;
  assign host_trace_lane_o = lane_idx;
  assign host_trace_entry_o = entry_q;
  assign host_trace_word_o = TRACE_WORD_W'(word_q);
  assign host_trace_wdata_o = wdata_q;
  assign host_lane_rec_req_o = (waiting && !init_busy_i
                              && (target_q == TGT_STATUS || target_q == TGT_CRC)) ? lane_sel_q : '0;

  // Every lane keeps its own copy of the entry, loaded only for its own
  // requests, so entry_q drives the trace memory alone
  for (genvar l = 0; l < LANE_NUM; l++) begin : g_entry
    logic [ENTRY_W-1:0] lane_entry_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_entry_q <= '0;
      end else if (start && lane_sel[l]) begin
        lane_entry_q <= entry;
      end
    end

    assign host_lane_entry_o[l] = lane_entry_q;
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  lpm_status_t status;

  assign status = '{
          reserved: '0,
          def: rec.def,
          live: rec.live,
          rdi_code: rec.rdi_acc,
          j2_ok: rec.j2.ok,
          ext_align: rec.ext_align,
          ext_ok: rec.ext_ok,
          ext: rec.ext_acc,
          label_ok: rec.label_ok,
          label: rec.label_acc
      };

  always_comb begin
    rdata_d = '0;
    done_d  = 1'b0;
    unique case (target_q)
      TGT_REG: begin
        done_d = 1'b1;
        unique case (word_q)
          WIN_IRQ_CHG[3:0]:  rdata_d = DATA_W'(irq_change);
          WIN_IRQ_MASK[3:0]: rdata_d = DATA_W'(irq_mask);
          default:           rdata_d = DATA_W'(init_busy_i);
        endcase
      end
      TGT_CFG: begin
        done_d = |(lane_host_cfg_ack_i & lane_sel_q);
        rdata_d = DATA_W'({
          cfg.plm_ais,
          cfg.uneq_ais,
          cfg.tim_ais,
          cfg.exp_ext,
          1'b0,
          cfg.exp_label,
          cfg.j2_crc_off,
          cfg.erdi_en,
          cfg.tim_en,
          cfg.nim
        });
      end
      TGT_STATUS: begin
        done_d  = |(lane_host_rec_ack_i & lane_sel_q);
        rdata_d = DATA_W'(status);
      end
      TGT_CRC: begin
        done_d  = |(lane_host_rec_ack_i & lane_sel_q);
        rdata_d = DATA_W'(rec.crc_err_cnt);
      end
      TGT_EXP, TGT_ACC: begin
        done_d  = trace_host_ack_i;
        rdata_d = trace_host_rdata_i;
      end
      default: done_d = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ack <= waiting && done_d;
      if (waiting && done_d) begin
        rsp_q.err   <= target_q == TGT_NONE;
        rsp_q.rdata <= write_q ? '0 : rdata_d;
      end
    end
  end

  assign win_rsp_o = rsp_q;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQ_NUM-1:0] irq_level_q;

  // Each change toggles a level, which the interrupt register latches
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_level_q <= '0;
    end else begin
      irq_level_q <= irq_level_q ^ lane_host_irq_change_i;
    end
  end

  assign irq_clear      = waiting && target_q == TGT_REG && write_q && word_q == WIN_IRQ_CHG[3:0];
  assign irq_mask_write = waiting && target_q == TGT_REG && write_q && word_q == WIN_IRQ_MASK[3:0];

  fzo_irq_reg #(
      .WIDTH(IRQ_NUM)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .level_i     (irq_level_q),
      .clear_i     (irq_clear),
      .clear_mask_i(wdata_q[IRQ_NUM-1:0]),
      .mask_write_i(irq_mask_write),
      .mask_wdata_i(wdata_q[IRQ_NUM-1:0]),
      .change_o    (irq_change),
      .mask_o      (irq_mask),
      .irq_o       (irq_o)
  );

endmodule
