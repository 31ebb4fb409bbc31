// =============================================================================
// fzo_ptr_fsm.sv : pointer interpreter state machine of one record
// =============================================================================

// rec_t is the unit's own record. Every record has the fields state, off,
// cand, ais_cnt, inv_cnt, ndf_cnt, new_cnt, val_run and win_cnt, and with
// CONC_EN also member, ci_run, nci_run and ci. Other fields pass unchanged.
module fzo_ptr_fsm
  import fzo_pkg::*;
  import fzo_ptr_pkg::*;
#(
    parameter int unsigned OFF_W   = 10,
    parameter bit          CONC_EN = 1'b0,
    parameter type         rec_t   = logic
) (
    input  rec_t                     rec_i,
    input  fzo_ptr_ind_e             ind_i,
    input  logic         [OFF_W-1:0] rx_off_i,
    // Read only with concatenation
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     head_valid_i,
    input  logic                     conc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [OFF_W-1:0] off_inc_i,
    input  logic         [OFF_W-1:0] off_dec_i,
    input  logic                     sdh_i,
    output rec_t                     rec_o,
    output logic                     inc_o,
    output logic                     dec_o,
    output logic                     ndf_o,
    output logic                     fail_o
);

  // ===========================================================================
  // Consecutive counts
  // ===========================================================================

  logic                       member;
  logic                       lop_now;
  logic                       is_ais_ind;
  logic                       is_inv;
  logic                       is_valid;
  fzo_ptr_run_t               ais_next;
  fzo_ptr_limit_t             inv_next;
  fzo_ptr_limit_t             ndf_next;
  fzo_ptr_run_t               new_next;
  logic           [OFF_W-1:0] cand_next;
  fzo_ptr_run_t               val_next;
  logic                       run_done;
  logic                       win_on;
  fzo_ptr_limit_t             win_next;

  if (CONC_EN) begin : g_member
    assign member = rec_i.member;
  end else begin : g_head
    assign member = 1'b0;
  end

  assign lop_now    = (rec_i.state == PTR_LOP) || (CONC_EN && (rec_i.state == PTR_LOPC));
  assign is_ais_ind = ind_i == IND_AIS;
  assign is_inv     = (ind_i == IND_INV) || ((ind_i == IND_NEW) && (rec_i.state == PTR_NORM));
  assign is_valid   = (ind_i != IND_AIS) && (ind_i != IND_INV);

  assign ais_next   = is_ais_ind ? run_up(rec_i.ais_cnt) : '0;
  assign inv_next   = is_inv ? limit_up(rec_i.inv_cnt) : '0;
  assign ndf_next   = (ind_i == IND_NDF) ? limit_up(rec_i.ndf_cnt) : '0;
  assign val_next   = is_valid ? run_up(rec_i.val_run) : '0;

  // Equal new pointers for a head, conc_ind run for a member
  always_comb begin
    cand_next = rec_i.cand;
    new_next  = '0;
    if (member) begin
      if (ind_i == IND_CONC) new_next = run_up(rec_i.new_cnt);
    end else if (ind_i == IND_NEW) begin
      if ((rec_i.new_cnt != '0) && (rx_off_i == rec_i.cand)) begin
        new_next = run_up(rec_i.new_cnt);
      end else begin
        new_next  = 2'd1;
        cand_next = rx_off_i;
      end
    end
  end

  // Telcordia window, counted outside LOP and LOPC
  assign run_done = (val_next == RUN_W'(RUN_LIMIT)) || (ais_next == RUN_W'(RUN_LIMIT));
  assign win_on   = !sdh_i && !lop_now;
  assign win_next = (!win_on || run_done) ? '0 : limit_up(rec_i.win_cnt);

  // ===========================================================================
  // Persistent concatenation indicator
  // ===========================================================================

  // The transitions below never write the indicator fields, so they start
  // from the record with the indicator already updated.
  rec_t rec_base;

  if (CONC_EN) begin : g_ci
    fzo_ptr_run_t ci_run_next;
    fzo_ptr_run_t nci_run_next;

    assign ci_run_next  = conc_i ? run_up(rec_i.ci_run) : '0;
    assign nci_run_next = head_valid_i ? run_up(rec_i.nci_run) : '0;

    always_comb begin
      rec_base         = rec_i;
      rec_base.ci_run  = ci_run_next;
      rec_base.nci_run = nci_run_next;
      if (ci_run_next == RUN_W'(RUN_LIMIT)) rec_base.ci = 1'b1;
      else if (nci_run_next == RUN_W'(RUN_LIMIT)) rec_base.ci = 1'b0;
    end
  end else begin : g_no_ci
    assign rec_base = rec_i;
  end

  // ===========================================================================
  // Transitions
  // ===========================================================================

  logic new_full;
  logic ais_full;
  logic inv_full;
  logic member_state;

  assign new_full = new_next == RUN_W'(RUN_LIMIT);
  assign ais_full = ais_next == RUN_W'(RUN_LIMIT);
  assign inv_full = inv_next == LIMIT_W'(LOP_LIMIT);
  assign member_state = (rec_i.state == PTR_CONC) || (rec_i.state == PTR_AISC) ||
      (rec_i.state == PTR_LOPC);

  always_comb begin
    rec_o         = rec_base;
    rec_o.ais_cnt = ais_next;
    rec_o.inv_cnt = inv_next;
    rec_o.ndf_cnt = ndf_next;
    rec_o.new_cnt = new_next;
    rec_o.cand    = cand_next;
    rec_o.val_run = val_next;
    rec_o.win_cnt = win_next;
    inc_o         = 1'b0;
    dec_o         = 1'b0;
    ndf_o         = 1'b0;

    if (CONC_EN && member_state) begin
      unique case (rec_i.state)
        PTR_CONC: begin
          if (inv_full) rec_o.state = PTR_LOPC;
          else if (ais_full) rec_o.state = PTR_AISC;
        end
        PTR_AISC: begin
          if (ind_i == IND_CONC) rec_o.state = PTR_CONC;
          else if (inv_full) rec_o.state = PTR_LOPC;
        end
        PTR_LOPC: begin
          if (new_full) begin
            rec_o.state   = PTR_CONC;
            rec_o.new_cnt = '0;
          end else if (ais_full) begin
            rec_o.state = PTR_AISC;
          end
        end
        default: ;
      endcase
    end else begin
      unique case (rec_i.state)
        PTR_NORM: begin
          unique case (ind_i)
            IND_INC: begin
              rec_o.off = off_inc_i;
              inc_o     = 1'b1;
            end
            IND_DEC: begin
              rec_o.off = off_dec_i;
              dec_o     = 1'b1;
            end
            IND_NDF: begin
              if (ndf_next == LIMIT_W'(LOP_LIMIT)) begin
                rec_o.state = PTR_LOP;
              end else begin
                rec_o.off = rx_off_i;
                ndf_o     = 1'b1;
              end
            end
            IND_NEW: begin
              if (new_full) begin
                rec_o.off     = rx_off_i;
                rec_o.inv_cnt = '0;
                rec_o.new_cnt = '0;
              end else if (inv_full) begin
                rec_o.state = PTR_LOP;
              end
            end
            IND_INV: if (inv_full) rec_o.state = PTR_LOP;
            IND_AIS: if (ais_full) rec_o.state = PTR_AIS;
            default: ;
          endcase
        end
        PTR_AIS: begin
          unique case (ind_i)
            IND_NDF: begin
              rec_o.state = PTR_NORM;
              rec_o.off   = rx_off_i;
              ndf_o       = 1'b1;
            end
            IND_NEW: begin
              if (new_full) begin
                rec_o.state   = PTR_NORM;
                rec_o.off     = rx_off_i;
                rec_o.inv_cnt = '0;
                rec_o.new_cnt = '0;
              end
            end
            IND_INV: if (inv_full) rec_o.state = PTR_LOP;
            default: ;
          endcase
        end
        PTR_LOP: begin
          if ((ind_i == IND_NEW) && new_full) begin
            rec_o.state   = PTR_NORM;
            rec_o.off     = rx_off_i;
            rec_o.inv_cnt = '0;
            rec_o.new_cnt = '0;
          end else if (ais_full) begin
            rec_o.state = PTR_AIS;
          end
        end
        default: rec_o.state = member ? PTR_LOPC : PTR_LOP;
      endcase
    end

    // Window expiry wins over every other transition of the frame
    if (win_next == LIMIT_W'(WIN_LIMIT)) begin
      rec_o.state = member ? PTR_LOPC : PTR_LOP;
      rec_o.off   = rec_i.off;
      inc_o       = 1'b0;
      dec_o       = 1'b0;
      ndf_o       = 1'b0;
    end

    if (rec_o.state != rec_i.state) rec_o.win_cnt = '0;
  end

  assign fail_o = ((rec_o.state != PTR_NORM) && !(CONC_EN && (rec_o.state == PTR_CONC))) ||
      (!sdh_i && is_ais_ind);

endmodule
