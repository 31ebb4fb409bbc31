rtl/pkg/fzo_pkg.sv
rtl/common/fzo_trace_pkg.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeram7_2048x39.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeram7_256x34.sv
rtl/asap7/fakeram7_64x21.sv
rtl/asap7/fakeram7_64x25.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/common/fzo_ram_sp.sv
rtl/tx/fzo_tx_hpoh_pkg.sv
rtl/tx/fzo_tx_hpoh_lane.sv
rtl/tx/fzo_tx_hpoh_b3.sv
rtl/tx/fzo_tx_hpoh_host.sv
rtl/tx/fzo_tx_hpoh.sv
dv/chk/fzo_tx_hpoh_chk.sv
dv/unit/tx_hpoh/tb_tx_hpoh.sv
