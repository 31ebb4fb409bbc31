rtl/pkg/fzo_pkg.sv
rtl/common/fzo_irq_reg.sv
rtl/frm/fzo_rx_frm_hunt.sv
rtl/frm/fzo_rx_frm_fsm.sv
rtl/frm/fzo_rx_frm_descr.sv
rtl/frm/fzo_rx_frm.sv
dv/chk/fzo_rx_frm_chk.sv
dv/chk/fzo_rx_frm_cov.sv
dv/unit/frm/tb_frm.sv
