-f rtl/asap7/fzo_asap7_models.f
rtl/pkg/fzo_pkg.sv
rtl/common/fzo_sync.sv
rtl/common/fzo_rst_sync.sv
rtl/common/fzo_ram_sp.sv
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_lane_mem.sv
rtl/common/fzo_trace_mem.sv
rtl/common/fzo_trace_pkg.sv
rtl/common/fzo_trace_frame.sv
rtl/common/fzo_trace_check.sv
rtl/common/fzo_irq_reg.sv
rtl/common/fzo_cnt_table.sv
rtl/common/fzo_win_mux.sv
rtl/common/fzo_win_port.sv
rtl/common/fzo_ptr_pkg.sv
rtl/common/fzo_ptr_class.sv
rtl/common/fzo_ptr_fsm.sv
rtl/frm/fzo_rx_frm_hunt.sv
rtl/frm/fzo_rx_frm_fsm.sv
rtl/frm/fzo_rx_frm_descr.sv
rtl/frm/fzo_rx_frm.sv
rtl/soh/fzo_rx_soh_b2.sv
rtl/soh/fzo_rx_soh_j0.sv
rtl/soh/fzo_rx_soh_aps.sv
rtl/soh/fzo_rx_soh_s1.sv
rtl/soh/fzo_rx_soh_evt.sv
rtl/soh/fzo_rx_soh_regs.sv
rtl/soh/fzo_rx_soh.sv
rtl/hpi/fzo_rx_hpi_pkg.sv
rtl/hpi/fzo_rx_hpi_role.sv
rtl/hpi/fzo_rx_hpi_span.sv
rtl/hpi/fzo_rx_hpi_struct.sv
rtl/hpi/fzo_rx_hpi_lane.sv
rtl/hpi/fzo_rx_hpi_regs.sv
rtl/hpi/fzo_rx_hpi.sv
rtl/lpi/fzo_rx_lpi_pkg.sv
rtl/lpi/fzo_rx_lpi_pos.sv
rtl/lpi/fzo_rx_lpi_lane.sv
rtl/lpi/fzo_rx_lpi_regs.sv
rtl/lpi/fzo_rx_lpi_clr.sv
rtl/lpi/fzo_rx_lpi.sv
rtl/hpm/fzo_rx_hpm_pkg.sv
rtl/hpm/fzo_rx_hpm_filt.sv
rtl/hpm/fzo_rx_hpm_upd.sv
rtl/hpm/fzo_rx_hpm_b3.sv
rtl/hpm/fzo_rx_hpm_lane.sv
rtl/hpm/fzo_rx_hpm_host.sv
rtl/hpm/fzo_rx_hpm.sv
rtl/lpm/fzo_rx_lpm_pkg.sv
rtl/lpm/fzo_rx_lpm_upd.sv
rtl/lpm/fzo_rx_lpm_record.sv
rtl/lpm/fzo_rx_lpm_lane.sv
rtl/lpm/fzo_rx_lpm_host.sv
rtl/lpm/fzo_rx_lpm.sv
rtl/es/fzo_es_pkg.sv
rtl/es/fzo_es_timing.sv
rtl/es/fzo_es_mem.sv
rtl/es/fzo_es_wr.sv
rtl/es/fzo_es_rd.sv
rtl/es/fzo_es_drop.sv
rtl/es/fzo_es_pm.sv
rtl/es/fzo_es.sv
rtl/dcpm/fzo_dcpm_pkg.sv
rtl/dcpm/fzo_dcpm_ber.sv
rtl/dcpm/fzo_dcpm_degm.sv
rtl/dcpm/fzo_dcpm_line.sv
rtl/dcpm/fzo_dcpm_path.sv
rtl/dcpm/fzo_dcpm_prot.sv
rtl/dcpm/fzo_dcpm_pm.sv
rtl/dcpm/fzo_dcpm_back.sv
rtl/dcpm/fzo_dcpm_trib_back.sv
rtl/dcpm/fzo_dcpm_trib_lane.sv
rtl/dcpm/fzo_dcpm_trib_find.sv
rtl/dcpm/fzo_dcpm_trib.sv
rtl/dcpm/fzo_dcpm_win.sv
rtl/dcpm/fzo_dcpm.sv
rtl/tx/fzo_tx_hpoh_pkg.sv
rtl/tx/fzo_tx_hpoh_lane.sv
rtl/tx/fzo_tx_hpoh_b3.sv
rtl/tx/fzo_tx_hpoh_host.sv
rtl/tx/fzo_tx_pkg.sv
rtl/tx/fzo_tx_add.sv
rtl/tx/fzo_tx_h4.sv
rtl/tx/fzo_tx_hptr.sv
rtl/tx/fzo_tx_regs.sv
rtl/tx/fzo_tx_hpoh.sv
rtl/tx/fzo_tx_scr.sv
rtl/tx/fzo_tx_toh_regs.sv
rtl/tx/fzo_tx_toh_j0.sv
rtl/tx/fzo_tx_toh_add.sv
rtl/tx/fzo_tx_toh_b2.sv
rtl/tx/fzo_tx_toh.sv
rtl/tx/fzo_tx_lpg_pkg.sv
rtl/tx/fzo_tx_lpg_flags.sv
rtl/tx/fzo_tx_lpg_j2.sv
rtl/tx/fzo_tx_lpg_poh.sv
rtl/tx/fzo_tx_lpg_lane.sv
rtl/tx/fzo_tx_lpg.sv
rtl/tx/fzo_tx.sv
rtl/host/fzo_host_apb.sv
rtl/host/fzo_host_link.sv
rtl/host/fzo_host_regs.sv
rtl/host/fzo_host_tick.sv
rtl/host/fzo_host.sv
rtl/top/fzo_top.sv
