rtl/pkg/fzo_pkg.sv
-y rtl/asap7
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_cnt_table.sv
rtl/dcpm/fzo_dcpm_pkg.sv
rtl/dcpm/fzo_dcpm_ber.sv
rtl/dcpm/fzo_dcpm_degm.sv
rtl/dcpm/fzo_dcpm_line.sv
rtl/dcpm/fzo_dcpm_path.sv
rtl/dcpm/fzo_dcpm_prot.sv
rtl/dcpm/fzo_dcpm_pm.sv
rtl/dcpm/fzo_dcpm_back.sv
rtl/dcpm/fzo_dcpm_trib_back.sv
rtl/dcpm/fzo_dcpm_trib_lane.sv
rtl/dcpm/fzo_dcpm_trib_find.sv
rtl/dcpm/fzo_dcpm_trib.sv
rtl/dcpm/fzo_dcpm_win.sv
rtl/dcpm/fzo_dcpm.sv
dv/chk/fzo_cnt_table_chk.sv
dv/chk/fzo_dcpm_chk.sv
dv/chk/fzo_dcpm_cov.sv
dv/chk/fzo_dcpm_trib_cov.sv
dv/unit/dcpm/tb_dcpm.sv
