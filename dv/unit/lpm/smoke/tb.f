rtl/pkg/fzo_pkg.sv
-f rtl/asap7/fzo_asap7_models.f
rtl/common/fzo_ram_sp.sv
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_lane_mem.sv
rtl/common/fzo_trace_mem.sv
rtl/common/fzo_trace_pkg.sv
rtl/common/fzo_trace_frame.sv
rtl/common/fzo_trace_check.sv
rtl/common/fzo_irq_reg.sv
rtl/hpm/fzo_rx_hpm_filt.sv
rtl/lpm/fzo_rx_lpm_pkg.sv
rtl/lpm/fzo_rx_lpm_upd.sv
rtl/lpm/fzo_rx_lpm_record.sv
rtl/lpm/fzo_rx_lpm_lane.sv
rtl/lpm/fzo_rx_lpm_host.sv
rtl/lpm/fzo_rx_lpm.sv
dv/chk/fzo_lane_mem_chk.sv
dv/chk/fzo_rx_lpm_chk.sv
dv/unit/lpm/smoke/tb_lpm_smoke.sv
