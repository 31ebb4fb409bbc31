// =============================================================================
// fzo_ptr_class.sv : pointer word indication of one record
// =============================================================================

// rec_t is the unit's own record. The state and offset are read, and with
// CONC_EN the role restart also writes the counts and member.
module fzo_ptr_class
  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
#(
    parameter int unsigned OFF_W   = 10,
    parameter bit          CONC_EN = 1'b0,
    parameter type         rec_t   = logic
) (
    input  rec_t                     rec_i,
    // Read only with concatenation
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     member_i,
    // verilator lint_on UNUSEDSIGNAL
    input  fzo_byte_t                ptr1_i,
    input  fzo_byte_t                ptr2_i,
    input  logic         [OFF_W-1:0] off_max_i,
    input  logic         [      1:0] ss_i,
    input  logic                     ss_check_i,
    input  logic                     vote_i,
    output rec_t                     rec_o,
    output fzo_ptr_ind_e             ind_o,
    output logic         [OFF_W-1:0] rx_off_o,
    output logic                     head_valid_o,
    output logic                     conc_o,
    output logic         [OFF_W-1:0] off_inc_o,
    output logic         [OFF_W-1:0] off_dec_o
);

  localparam logic [3:0] NDF_ON = 4'b1001;
  localparam logic [3:0] NDF_OFF = 4'b0110;
  localparam int unsigned VOTE_BITS = 5;
  localparam int unsigned VOTE_MAJ = 3;
  localparam int unsigned VOTE_8OF10 = 8;

  // ===========================================================================
  // Role change restart
  // ===========================================================================

  // A slot that changes between head and member restarts in its loss state,
  // keeping its offset and its concatenation indicator.
  if (CONC_EN) begin : g_role
    always_comb begin
      rec_o = rec_i;
      if (member_i != rec_i.member) begin
        rec_o.state   = member_i ? PTR_LOPC : PTR_LOP;
        rec_o.ais_cnt = '0;
        rec_o.inv_cnt = '0;
        rec_o.ndf_cnt = '0;
        rec_o.new_cnt = '0;
        rec_o.val_run = '0;
        rec_o.win_cnt = '0;
        rec_o.member  = member_i;
      end
    end
  end else begin : g_no_role
    assign rec_o = rec_i;
  end

  // ===========================================================================
  // Pointer fields
  // ===========================================================================

  function automatic logic [2:0] ones4(logic [3:0] bits);
    return 3'(bits[0]) + 3'(bits[1]) + 3'(bits[2]) + 3'(bits[3]);
  endfunction

  function automatic logic [2:0] ones5(logic [4:0] bits);
    return 3'(bits[0]) + 3'(bits[1]) + 3'(bits[2]) + 3'(bits[3]) + 3'(bits[4]);
  endfunction

  logic [OFF_W-1:0] rx_off;
  logic             ndf_on;
  logic             ndf_off;
  logic             in_range;
  logic             ais_seen;
  logic             conc_seen;
  logic             ss_bad;

  assign rx_off    = {ptr1_i[1:0], ptr2_i};
  assign ndf_on    = ones4(ptr1_i[7:4] ^ NDF_ON) <= 3'd1;
  assign ndf_off   = ones4(ptr1_i[7:4] ^ NDF_OFF) <= 3'd1;
  assign in_range  = rx_off <= off_max_i;
  assign ais_seen  = (ptr1_i == 8'hFF) && (ptr2_i == 8'hFF);
  assign conc_seen = ndf_on && (rx_off == OFF_W'(OFF_CONC));
  assign ss_bad    = ss_check_i && (ptr1_i[3:2] != ss_i);

  // ===========================================================================
  // Increment and decrement votes
  // ===========================================================================

  logic [4:0] i_flip;
  logic [4:0] d_flip;
  logic [2:0] i_flip_num;
  logic [2:0] d_flip_num;
  logic [3:0] inc_match;
  logic [3:0] dec_match;
  logic       inc_vote;
  logic       dec_vote;

  always_comb begin
    for (int b = 0; b < VOTE_BITS; b++) begin
      i_flip[b] = rx_off[2*b+1] ^ rec_o.off[2*b+1];
      d_flip[b] = rx_off[2*b] ^ rec_o.off[2*b];
    end
  end

  assign i_flip_num = ones5(i_flip);
  assign d_flip_num = ones5(d_flip);
  assign inc_match  = 4'(i_flip_num) + 4'(3'(VOTE_BITS) - d_flip_num);
  assign dec_match  = 4'(d_flip_num) + 4'(3'(VOTE_BITS) - i_flip_num);

  always_comb begin
    if (vote_i) begin
      inc_vote = inc_match >= 4'(VOTE_8OF10);
      dec_vote = dec_match >= 4'(VOTE_8OF10);
    end else begin
      inc_vote = (i_flip_num >= 3'(VOTE_MAJ)) && (d_flip_num < 3'(VOTE_MAJ));
      dec_vote = (d_flip_num >= 3'(VOTE_MAJ)) && (i_flip_num < 3'(VOTE_MAJ));
    end
  end

  // ===========================================================================
  // Indication
  // ===========================================================================

  logic in_norm;
  logic ndf_off_ok;

  assign in_norm    = rec_o.state == PTR_NORM;
  assign ndf_off_ok = ndf_off && !ss_bad;

  always_comb begin
    if (CONC_EN && member_i) begin
      if (ais_seen) ind_o = IND_AIS;
      else if (conc_seen) ind_o = IND_CONC;
      else ind_o = IND_INV;
    end else begin
      if (ais_seen) ind_o = IND_AIS;
      else if (ndf_on && !ss_bad && in_range) ind_o = IND_NDF;
      else if (in_norm && ndf_off_ok && (rx_off == rec_o.off)) ind_o = IND_NORM;
      else if (in_norm && ndf_off_ok && inc_vote) ind_o = IND_INC;
      else if (in_norm && ndf_off_ok && dec_vote) ind_o = IND_DEC;
      else if (ndf_off_ok && in_range) ind_o = IND_NEW;
      else ind_o = IND_INV;
    end
  end

  // An offset past the limit wraps into range on either step
  assign rx_off_o     = rx_off;
  assign head_valid_o = (ndf_on || ndf_off) && in_range;
  assign conc_o       = conc_seen;
  assign off_inc_o    = (rec_o.off >= off_max_i) ? '0 : rec_o.off + 1'b1;
  assign off_dec_o    = (rec_o.off == '0 || rec_o.off > off_max_i) ? off_max_i : rec_o.off - 1'b1;

endmodule
