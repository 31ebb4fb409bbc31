-f rtl/asap7/fzo_asap7_models.f
rtl/pkg/fzo_pkg.sv
rtl/common/fzo_trace_pkg.sv
rtl/common/fzo_ram_sp.sv
rtl/common/fzo_cnt_table.sv
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_lane_mem.sv
rtl/tx/fzo_tx_lpg_pkg.sv
rtl/tx/fzo_tx_lpg_flags.sv
rtl/tx/fzo_tx_lpg_j2.sv
rtl/tx/fzo_tx_lpg_poh.sv
rtl/tx/fzo_tx_lpg_lane.sv
rtl/tx/fzo_tx_lpg.sv
dv/chk/fzo_ptr_seq_pkg.sv
dv/chk/fzo_lane_mem_chk.sv
dv/chk/fzo_tx_lpg_chk.sv
dv/chk/fzo_tx_lpg_j2_chk.sv
dv/unit/tx_lpg/tb_tx_lpg.sv
