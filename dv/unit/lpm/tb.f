-y rtl/asap7
-f rtl/fzo.f
dv/tb/fzo_tb_pkg.sv
+incdir+dv/unit/lpm
dv/unit/lpm/tb_lpm.sv
