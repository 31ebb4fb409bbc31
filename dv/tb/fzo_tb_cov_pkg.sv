// =============================================================================
// fzo_tb_cov_pkg.sv : testbench event counts for the cover points
// =============================================================================

package fzo_tb_cov_pkg;

  // Faults that the tributary sink has found on the drop bus
  int unsigned trib_lost;
  int unsigned trib_repeated;
  int unsigned trib_misplaced;
  int unsigned trib_v1_faults;

  // AIS-V and TU-3 AIS on the drop bus from TIM, UNEQ and PLM, matched with
  // the model: starts by cause, ends, changes made by a choice written in
  // service, and pointer words held clear while a defect's choice is off
  int unsigned trib_ais_tim;
  int unsigned trib_ais_uneq;
  int unsigned trib_ais_plm;
  int unsigned trib_ais_poh_ends;
  int unsigned trib_ais_by_choice;
  int unsigned trib_ais_withheld;
  int unsigned tu3_ais_tim;
  int unsigned tu3_ais_uneq;
  int unsigned tu3_ais_plm;
  int unsigned tu3_ais_poh_ends;
  int unsigned tu3_ais_by_choice;
  int unsigned tu3_ais_withheld;

  // Latency fits that met the single-delay criterion
  int unsigned latency_fits;

endpackage
