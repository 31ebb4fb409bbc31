rtl/pkg/fzo_pkg.sv
rtl/es/fzo_es_pkg.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/common/fzo_ram_1r1w.sv
rtl/common/fzo_irq_reg.sv
rtl/common/fzo_cnt_table.sv
rtl/es/fzo_es_timing.sv
rtl/es/fzo_es_mem.sv
rtl/es/fzo_es_wr.sv
rtl/es/fzo_es_rd.sv
rtl/es/fzo_es_drop.sv
rtl/es/fzo_es_pm.sv
rtl/es/fzo_es.sv
dv/chk/fzo_es_chk.sv
dv/chk/fzo_es_cov.sv
dv/unit/es/tb_es.sv
