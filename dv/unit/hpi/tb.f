rtl/pkg/fzo_pkg.sv
rtl/common/fzo_ptr_pkg.sv
rtl/hpi/fzo_rx_hpi_pkg.sv
rtl/common/fzo_irq_reg.sv
rtl/common/fzo_win_port.sv
rtl/hpi/fzo_rx_hpi_role.sv
rtl/common/fzo_ptr_class.sv
rtl/common/fzo_ptr_fsm.sv
rtl/hpi/fzo_rx_hpi_span.sv
rtl/hpi/fzo_rx_hpi_struct.sv
rtl/hpi/fzo_rx_hpi_lane.sv
rtl/hpi/fzo_rx_hpi_regs.sv
rtl/hpi/fzo_rx_hpi.sv
+incdir+dv/unit/hpi
dv/chk/fzo_rx_hpi_chk.sv
dv/chk/fzo_rx_hpi_cov.sv
dv/chk/fzo_rx_hpi_struct_cov.sv
dv/unit/hpi/tb_hpi.sv
