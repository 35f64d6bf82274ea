+incdir+rtl
rtl/bsu_hist_pkg.sv
rtl/bsu_reset_sync.sv
rtl/bsu_fifo.sv
rtl/bsu_sram_2p.sv
rtl/bsu_hist_accum.sv
dv/unit/hist_accum/tb_hist_accum.sv
