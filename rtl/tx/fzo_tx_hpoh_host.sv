// =============================================================================
// fzo_tx_hpoh_host.sv : path configuration, trace memory and window
// =============================================================================

module fzo_tx_hpoh_host
  import fzo_pkg::*;
  import fzo_tx_hpoh_pkg::*;
#(
    parameter  int unsigned STS_NUM   = 192,
    localparam int unsigned ENTRY_NUM = STS_NUM / 3,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM),
    localparam int unsigned TRACE_AW  = $clog2(ENTRY_NUM * TRACE_WORDS)
) (
    input logic clk,
    input logic rst_n,

    output hpoh_cfg_t [LANE_NUM-1:0][ENTRY_NUM-1:0]            cfg_o,
    output logic      [LANE_NUM-1:0][ENTRY_NUM-1:0][CRC_W-1:0] crc_o,

    // datapath reads of the trace memory
    input  logic      [LANE_NUM-1:0]               rd_en_i,
    input  logic      [LANE_NUM-1:0]               rd_next_i,
    input  logic      [LANE_NUM-1:0][TRACE_AW-1:0] rd_addr_i,
    output fzo_data_t [LANE_NUM-1:0]               rd_data_o,

    // Byte strobes are ignored, every write stores the whole word
    // verilator lint_off UNUSEDSIGNAL
    input  fzo_win_req_t win_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output fzo_win_rsp_t win_rsp_o,
    output logic         init_busy_o
);

  localparam int unsigned PATH_NUM = STS_NUM * 4 / 3;
  localparam int unsigned TRACE_DEPTH = ENTRY_NUM * TRACE_WORDS;

  typedef enum logic [1:0] {
    ACC_ERR,
    ACC_STATUS,
    ACC_CFG,
    ACC_TRACE
  } access_e;

  // ===========================================================================
  // Trace memory sweep
  // ===========================================================================

  logic                init_busy_q;
  logic [TRACE_AW-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + TRACE_AW'(1);
      if (init_addr_q == TRACE_AW'(TRACE_DEPTH - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = init_busy_q;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  logic    [      SUB_AW-1:0] addr;
  logic    [             9:0] path_field;
  logic    [      PATH_W-1:0] path;
  access_e                    access;
  logic    [     ENTRY_W-1:0] entry;
  logic    [      LANE_W-1:0] lane;
  logic    [TRACE_WORD_W-1:0] word;

  assign addr = win_req_i.addr[SUB_AW-1:0];
  assign word = TRACE_WORD_W'(addr);
  assign path = PATH_W'(path_field);

  // A path past the last record is an error
  always_comb begin
    access     = ACC_ERR;
    path_field = '0;
    if (addr == ADDR_STATUS) begin
      access = win_req_i.write ? ACC_ERR : ACC_STATUS;
    end else if (addr[SUB_AW-1:10] == ADDR_CFG[SUB_AW-1:10]) begin
      access     = ACC_CFG;
      path_field = addr[9:0];
    end else if (addr[SUB_AW-1:12] == ADDR_TRACE[SUB_AW-1:12]) begin
      access     = ACC_TRACE;
      path_field = 10'(addr[11:TRACE_WORD_W]);
    end
    if (32'(path_field) >= PATH_NUM) begin
      access = ACC_ERR;
    end
  end

  assign lane  = path[LANE_W-1:0];
  assign entry = ENTRY_W'(path >> 2);

  // ===========================================================================
  // Request sequencing
  // ===========================================================================

  logic                                           take;
  logic                                           taken_q;
  access_e                                        access_q;
  logic                                           write_q;
  logic         [      LANE_W-1:0]                lane_q;
  logic         [     ENTRY_W-1:0]                entry_q;
  logic         [TRACE_WORD_W-1:0]                word_q;
  fzo_data_t                                      wdata_q;
  hpoh_cfg_t                                      cfg_read_q;
  fzo_win_rsp_t                                   rsp_q;

  hpoh_cfg_t    [    LANE_NUM-1:0][ENTRY_NUM-1:0] cfg_q;

  // A trace access needs its lane's memory port for two cycles, because a
  // write reads the old word first to move the message CRC-7
  always_comb begin
    take = win_req_i.req && !taken_q && !rsp_q.ack;
    if (access == ACC_TRACE && (init_busy_q || rd_en_i[lane] || rd_next_i[lane])) begin
      take = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q    <= 1'b0;
      access_q   <= ACC_ERR;
      write_q    <= 1'b0;
      lane_q     <= '0;
      entry_q    <= '0;
      word_q     <= '0;
      wdata_q    <= '0;
      cfg_read_q <= CFG_RESET;
    end else begin
      taken_q <= take;
      if (take) begin
        access_q   <= access;
        write_q    <= win_req_i.write;
        lane_q     <= lane;
        entry_q    <= entry;
        word_q     <= word;
        wdata_q    <= win_req_i.wdata;
        cfg_read_q <= cfg_q[lane][entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (taken_q) begin
        rsp_q.ack <= 1'b1;
        rsp_q.err <= access_q == ACC_ERR;
        if (!write_q) begin
          case (access_q)
            ACC_STATUS: rsp_q.rdata <= DATA_W'(init_busy_q);
            ACC_CFG:    rsp_q.rdata <= cfg_to_word(cfg_read_q);
            ACC_TRACE:  rsp_q.rdata <= rd_data_o[lane_q];
            default:    rsp_q.rdata <= '0;
          endcase
        end
      end
    end
  end

  assign win_rsp_o = rsp_q;

  // ===========================================================================
  // Path configuration
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= {(LANE_NUM * ENTRY_NUM) {CFG_RESET}};
    end else if (take && access == ACC_CFG && win_req_i.write) begin
      cfg_q[lane][entry] <= cfg_from_word(win_req_i.wdata);
    end
  end

  assign cfg_o = cfg_q;

  // ===========================================================================
  // Trace memory, one single-port RAM per lane
  // ===========================================================================

  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    logic                     host_here;
    logic                     host_store;
    logic                     en;
    logic                     write;
    logic      [TRACE_AW-1:0] ram_addr;
    fzo_data_t                wdata;

    // A host write reads the old word when taken and stores the new one in
    // the next cycle
    assign host_here  = take && access == ACC_TRACE && lane == LANE_W'(l);
    assign host_store = taken_q && access_q == ACC_TRACE && write_q && lane_q == LANE_W'(l);

    always_comb begin
      en       = rd_en_i[l] || host_here || host_store;
      write    = 1'b0;
      ram_addr = rd_addr_i[l];
      wdata    = wdata_q;
      if (init_busy_q) begin
        en       = 1'b1;
        write    = 1'b1;
        ram_addr = init_addr_q;
        wdata    = '0;
      end else if (host_store) begin
        write    = 1'b1;
        ram_addr = TRACE_AW'({entry_q, word_q});
      end else if (host_here) begin
        ram_addr = TRACE_AW'({entry, word});
      end
    end

    fzo_ram_sp #(
        .DEPTH(TRACE_DEPTH),
        .WIDTH(DATA_W)
    ) u_trace (
        .clk    (clk),
        .en_i   (en),
        .write_i(write),
        .addr_i (ram_addr),
        .wdata_i(wdata),
        .rdata_o(rd_data_o[l])
    );
  end

  // ===========================================================================
  // Message CRC-7 of every path
  // ===========================================================================

  logic      [LANE_NUM-1:0][ENTRY_NUM-1:0][CRC_W-1:0] crc_q;
  logic                                               crc_store;
  fzo_data_t                                          crc_diff;
  logic      [   CRC_W-1:0]                           crc_step;

  // Words 0 to 3 hold the 16-byte message
  assign crc_store = taken_q && access_q == ACC_TRACE && write_q && word_q[TRACE_WORD_W-1:2] == '0;
  assign crc_diff  = crc7_mask(word_q[1:0], rd_data_o[lane_q]) ^ crc7_mask(word_q[1:0], wdata_q);
  assign crc_step  = crc7_word(word_q[1:0], crc_diff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= {(LANE_NUM * ENTRY_NUM) {CRC_EMPTY}};
    end else if (crc_store) begin
      crc_q[lane_q][entry_q] <= crc_q[lane_q][entry_q] ^ crc_step;
    end
  end

  assign crc_o = crc_q;

endmodule
