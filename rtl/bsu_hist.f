+incdir+rtl
rtl/bsu_hist_pkg.sv
rtl/bsu_hist_log_pkg.sv
rtl/bsu_reset_sync.sv
rtl/bsu_fifo.sv
rtl/bsu_sram_2p.sv
rtl/bsu_hist_hit_fifo.sv
rtl/bsu_hist_ingress.sv
rtl/bsu_hist_accum.sv
rtl/bsu_hist_lane.sv
rtl/bsu_hist_scan.sv
rtl/bsu_hist_divider.sv
rtl/bsu_hist_echo.sv
rtl/bsu_hist_regfile_head.sv
rtl/bsu_hist_regfile.sv
rtl/bsu_hist_top.sv
