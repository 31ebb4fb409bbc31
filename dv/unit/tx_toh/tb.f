rtl/pkg/fzo_pkg.sv
rtl/common/fzo_trace_pkg.sv
rtl/common/fzo_irq_reg.sv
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
rtl/tx/fzo_tx_scr.sv
rtl/tx/fzo_tx_toh_regs.sv
rtl/tx/fzo_tx_toh_j0.sv
rtl/tx/fzo_tx_toh_add.sv
rtl/tx/fzo_tx_toh_b2.sv
rtl/tx/fzo_tx_toh.sv
dv/chk/fzo_rx_frm_chk.sv
dv/chk/fzo_rx_soh_chk.sv
dv/chk/fzo_rx_frm_cov.sv
dv/chk/fzo_rx_soh_cov.sv
dv/chk/fzo_tx_toh_chk.sv
dv/unit/tx_toh/tb_tx_toh.sv
