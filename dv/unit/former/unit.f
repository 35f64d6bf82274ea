+incdir+rtl
rtl/bsu_pkg.sv
rtl/bsu_sram_1p.sv
rtl/bsu_line_store.sv
rtl/bsu_window_regs.sv
rtl/bsu_window_flush.sv
rtl/bsu_window_park.sv
rtl/bsu_window_former.sv
dv/unit/former/tb_former.sv
