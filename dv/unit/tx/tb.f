-f rtl/asap7/fzo_asap7_models.f
rtl/pkg/fzo_pkg.sv
rtl/common/fzo_ram_sp.sv
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_lane_mem.sv
rtl/common/fzo_irq_reg.sv
rtl/common/fzo_cnt_table.sv
rtl/common/fzo_win_mux.sv
rtl/hpi/fzo_rx_hpi_pkg.sv
rtl/hpi/fzo_rx_hpi_role.sv
rtl/hpi/fzo_rx_hpi_ptr_class.sv
rtl/hpi/fzo_rx_hpi_ptr_fsm.sv
rtl/hpi/fzo_rx_hpi_span.sv
rtl/hpi/fzo_rx_hpi_struct.sv
rtl/hpi/fzo_rx_hpi_lane.sv
rtl/hpi/fzo_rx_hpi_regs.sv
rtl/hpi/fzo_rx_hpi.sv
rtl/lpi/fzo_rx_lpi_pkg.sv
rtl/lpi/fzo_rx_lpi_ptr_class.sv
rtl/lpi/fzo_rx_lpi_ptr_fsm.sv
rtl/lpi/fzo_rx_lpi_pos.sv
rtl/lpi/fzo_rx_lpi_lane.sv
rtl/lpi/fzo_rx_lpi_regs.sv
rtl/lpi/fzo_rx_lpi_clr.sv
rtl/lpi/fzo_rx_lpi.sv
rtl/tx/fzo_tx_pkg.sv
rtl/tx/fzo_tx_add.sv
rtl/tx/fzo_tx_h4.sv
rtl/tx/fzo_tx_hptr.sv
rtl/tx/fzo_tx_regs.sv
rtl/tx/fzo_tx_hpoh.sv
rtl/tx/fzo_tx_toh.sv
rtl/tx/fzo_tx_lpg_lane.sv
rtl/tx/fzo_tx_lpg.sv
rtl/tx/fzo_tx.sv
dv/chk/fzo_cnt_table_chk.sv
dv/chk/fzo_lane_mem_chk.sv
dv/chk/fzo_tx_chk.sv
dv/chk/fzo_tx_lpg_chk.sv
+incdir+dv/unit/tx
dv/unit/tx/tb_tx.sv
