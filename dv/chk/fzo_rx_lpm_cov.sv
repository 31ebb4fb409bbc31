// =============================================================================
// fzo_rx_lpm_cov.sv : low-order path monitor cover points
// =============================================================================

module fzo_rx_lpm_cov
  import fzo_pkg::*;
  import fzo_rx_lpm_pkg::*;
#(
    parameter  int unsigned ENTRY_NUM = 28,
    localparam int unsigned ENTRY_W   = $clog2(ENTRY_NUM)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             sdh,
    input logic                             valid,
    input logic                             report,
    input fzo_ptr_state_e                   ho_state,
    input logic                             scrub,
    input logic                             live,
    input logic                             slot_fail,
    input logic           [    ENTRY_W-1:0] entry,
    input logic                             nim,
    input logic                             erdi_en,
    input lpm_def_t                         def_old,
    input lpm_def_t                         def_new,
    input logic                             j2_store,
    input logic           [TRACE_POS_W-1:0] j2_at,
    input fzo_byte_t                        j2_byte,
    input logic                             j2_accept
);

  // A point whose expression requires a record or pointer strobe is clocked
  // only in that strobe's cycles. Its hits are the same, and the simulator
  // skips it in every other cycle.

  logic erdi_old;
  logic erdi_new;

  assign erdi_old = def_old.rdis || def_old.rdic || def_old.rdip;
  assign erdi_new = def_new.rdis || def_new.rdic || def_new.rdip;

  // ===========================================================================
  // Signal label
  // ===========================================================================

  C43_uneq_v_pt :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && !nim && def_new.uneq && !def_old.uneq);

  C43_uneq_v_nim :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && nim && def_new.uneq && !def_old.uneq);

  C43_plm_v_sonet :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && !sdh && def_new.plm && !def_old.plm);

  C43_plm_v_sdh :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && sdh && def_new.plm && !def_old.plm);

  C43_vcais_v_sdh_nim :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && sdh && nim && def_new.vcais && !def_old.vcais);

  // ===========================================================================
  // RDI-V, RFI-V and ERDI-V
  // ===========================================================================

  C44_rdi_v_set :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && def_new.rdi && !def_old.rdi);

  C44_rdi_v_cleared :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && !def_new.rdi && def_old.rdi);

  C44_rfi_v_set :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && def_new.rfi && !def_old.rfi);

  C44_rfi_v_cleared :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && !def_new.rfi && def_old.rfi);

  C44_erdi_v_server :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && erdi_en && def_new.rdis && !def_old.rdis);

  C44_erdi_v_connectivity :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && erdi_en && def_new.rdic && !def_old.rdic);

  C44_erdi_v_payload :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && erdi_en && def_new.rdip && !def_old.rdip);

  C44_erdi_v_cleared :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && erdi_en && !erdi_new && erdi_old);

  // ===========================================================================
  // Near-end defect second under AIS-P
  // ===========================================================================

  // Both reports carry the server fail that the correlator counts as NDS. A
  // slot without SPE marks reports its tributaries only from the scrub.
  C48_trib_report_under_ais_p :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && report && ho_state == PTR_AIS);

  C48_trib_scrub_report_in_slot_fail :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && scrub && live && slot_fail);

  // ===========================================================================
  // J2 trace
  // ===========================================================================

  logic j2_returned;

  fzo_trace_return_cov #(
      .ENTRY_NUM(ENTRY_NUM),
      .POS_W    (TRACE_POS_W)
  ) u_j2_history (
      .clk     (clk),
      .rst_n   (rst_n),
      .store   (j2_store),
      .entry   (entry),
      .position(j2_at),
      .data    (j2_byte),
      .accept  (j2_accept),
      .returned(j2_returned)
  );

  C59_j2_earlier_message :
  cover property (@(posedge clk) disable iff (!rst_n) j2_returned);

  C59_tim_v_set :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && def_new.tim && !def_old.tim);

  C59_tim_v_cleared :
  cover property (@(posedge clk iff valid) disable iff (!rst_n)
      valid && !def_new.tim && def_old.tim);

endmodule

bind fzo_rx_lpm_record fzo_rx_lpm_cov #(
    .ENTRY_NUM(ENTRY_NUM)
) u_lpm_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .sdh      (sdh_i),
    .valid    (ev_q5.valid),
    .report   (ev_q5.ev.rep),
    .ho_state (ev_q5.info.ho_state),
    .scrub    (ev_q5.ev.scrub),
    .live     (rec_fin_q5.live),
    .slot_fail(ev_q5.slot_fail),
    .entry    (ev_q5.entry),
    .nim      (cfg_q5.nim),
    .erdi_en  (cfg_q5.erdi_en),
    .def_old  (def_old_q5),
    .def_new  (rec_fin_q5.def),
    .j2_store (record_trace_store_o),
    .j2_at    (j2_at_q5),
    .j2_byte  (record_trace_byte_o),
    .j2_accept(record_trace_swap_o)
);
