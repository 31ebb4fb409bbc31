-f rtl/asap7/fzo_asap7_models.f
rtl/pkg/fzo_pkg.sv
rtl/common/fzo_ram_sp.sv
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_lane_mem.sv
rtl/common/fzo_irq_reg.sv
rtl/common/fzo_win_port.sv
rtl/common/fzo_ptr_pkg.sv
rtl/lpi/fzo_rx_lpi_pkg.sv
rtl/common/fzo_ptr_class.sv
rtl/common/fzo_ptr_fsm.sv
rtl/lpi/fzo_rx_lpi_pos.sv
rtl/lpi/fzo_rx_lpi_lane.sv
rtl/lpi/fzo_rx_lpi_regs.sv
rtl/lpi/fzo_rx_lpi_clr.sv
rtl/lpi/fzo_rx_lpi.sv
dv/chk/fzo_lane_mem_chk.sv
dv/chk/fzo_rx_lpi_chk.sv
dv/chk/fzo_rx_lpi_cov.sv
dv/chk/fzo_rx_lpi_pos_cov.sv
+incdir+dv/unit/lpi
dv/unit/lpi/tb_lpi.sv
