-y rtl/asap7
-f rtl/fzo.f
dv/tb/fzo_tb_if.sv
dv/tb/fzo_tb_pkg.sv
dv/tb/fzo_tb_model_pkg.sv
dv/tb/fzo_tb_env_pkg.sv
+incdir+dv/unit/lpm
dv/tb/fzo_tb_lpm_pkg.sv
dv/tb/fzo_tb_test_pkg.sv
dv/tb/fzo_tb_far_pkg.sv
dv/tb/fzo_tb_tx_pkg.sv
dv/tb/tb_top.sv
dv/tb/tb_top_regs.c
