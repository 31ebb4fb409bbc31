-y rtl/asap7
-f rtl/fzo.f
dv/chk/fzo_trace_return_cov.sv
dv/chk/fzo_rx_lpm_cov.sv
dv/chk/fzo_rx_lpm_drop_cov.sv
dv/tb/fzo_tb_pkg.sv
+incdir+dv/unit/lpm
dv/unit/lpm/tb_lpm.sv
