-f rtl/fzo.f
dv/chk/fzo_cnt_table_chk.sv
dv/chk/fzo_lane_mem_chk.sv
dv/chk/fzo_ptr_seq_pkg.sv
dv/chk/fzo_tx_chk.sv
dv/chk/fzo_tx_hptr_chk.sv
dv/chk/fzo_tx_lpg_chk.sv
dv/chk/fzo_tx_lpg_j2_chk.sv
+incdir+dv/unit/tx
dv/unit/tx/tb_tx.sv
