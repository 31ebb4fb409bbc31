rtl/pkg/fzo_pkg.sv
rtl/common/fzo_irq_reg.sv
rtl/soh/fzo_rx_soh_b2.sv
rtl/soh/fzo_rx_soh_j0.sv
rtl/soh/fzo_rx_soh_aps.sv
rtl/soh/fzo_rx_soh_s1.sv
rtl/soh/fzo_rx_soh_evt.sv
rtl/soh/fzo_rx_soh_regs.sv
rtl/soh/fzo_rx_soh.sv
dv/chk/fzo_rx_soh_chk.sv
dv/chk/fzo_rx_soh_cov.sv
+incdir+dv/unit/soh
dv/unit/soh/tb_soh.sv
