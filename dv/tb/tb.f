-y rtl/asap7
-f rtl/fzo.f
dv/chk/fzo_cnt_table_chk.sv
dv/chk/fzo_dcpm_chk.sv
dv/chk/fzo_es_chk.sv
dv/chk/fzo_host_chk.sv
dv/chk/fzo_lane_mem_chk.sv
dv/chk/fzo_rx_frm_chk.sv
dv/chk/fzo_rx_hpi_chk.sv
dv/chk/fzo_rx_hpm_chk.sv
dv/chk/fzo_rx_lpi_chk.sv
dv/chk/fzo_rx_lpm_chk.sv
dv/chk/fzo_rx_soh_chk.sv
dv/chk/fzo_ptr_seq_pkg.sv
dv/chk/fzo_tx_chk.sv
dv/chk/fzo_tx_hptr_chk.sv
dv/chk/fzo_tx_hpoh_chk.sv
dv/chk/fzo_tx_lpg_chk.sv
dv/chk/fzo_tx_lpg_j2_chk.sv
dv/chk/fzo_tx_toh_chk.sv
dv/chk/fzo_trace_return_cov.sv
dv/chk/fzo_rx_frm_cov.sv
dv/chk/fzo_rx_soh_cov.sv
dv/chk/fzo_rx_hpi_cov.sv
dv/chk/fzo_rx_hpi_struct_cov.sv
dv/chk/fzo_rx_hpm_cov.sv
dv/chk/fzo_rx_lpi_cov.sv
dv/chk/fzo_rx_lpi_pos_cov.sv
dv/chk/fzo_rx_lpm_cov.sv
dv/chk/fzo_rx_lpm_drop_cov.sv
dv/chk/fzo_es_cov.sv
dv/chk/fzo_dcpm_cov.sv
dv/chk/fzo_dcpm_trib_cov.sv
dv/tb/fzo_tb_if.sv
dv/tb/fzo_tb_cov_pkg.sv
dv/tb/fzo_tb_pkg.sv
dv/tb/fzo_tb_model_pkg.sv
dv/tb/fzo_tb_env_pkg.sv
+incdir+dv/unit/lpm
dv/tb/fzo_tb_lpm_pkg.sv
dv/tb/fzo_tb_far_pkg.sv
dv/tb/fzo_tb_tx_pkg.sv
+incdir+dv/tb
dv/tb/fzo_tb_test_pkg.sv
dv/tb/fzo_tb_cov.sv
dv/tb/tb_top.sv
dv/tb/tb_top_regs.c
