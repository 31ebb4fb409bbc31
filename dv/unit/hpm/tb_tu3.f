rtl/pkg/fzo_pkg.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeram7_2048x39.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeram7_256x34.sv
rtl/asap7/fakeram7_64x21.sv
rtl/asap7/fakeram7_64x25.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/common/fzo_ram_sp.sv
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_lane_mem.sv
rtl/common/fzo_trace_mem.sv
rtl/common/fzo_trace_pkg.sv
rtl/common/fzo_trace_frame.sv
rtl/common/fzo_trace_check.sv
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
rtl/hpm/fzo_rx_hpm_pkg.sv
rtl/hpm/fzo_rx_hpm_filt.sv
rtl/hpm/fzo_rx_hpm_upd.sv
rtl/hpm/fzo_rx_hpm_b3.sv
rtl/hpm/fzo_rx_hpm_lane.sv
rtl/hpm/fzo_rx_hpm_host.sv
rtl/hpm/fzo_rx_hpm.sv
dv/chk/fzo_lane_mem_chk.sv
dv/chk/fzo_rx_lpi_chk.sv
dv/chk/fzo_rx_hpm_chk.sv
dv/chk/fzo_trace_return_cov.sv
dv/chk/fzo_rx_hpm_cov.sv
dv/chk/fzo_rx_lpi_cov.sv
dv/chk/fzo_rx_lpi_pos_cov.sv
dv/unit/hpm/tb_hpm_tu3.sv
