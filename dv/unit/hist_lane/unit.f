+incdir+rtl
rtl/bsu_hist_pkg.sv
rtl/bsu_hist_log_pkg.sv
rtl/bsu_hist_lane.sv
rtl/bsu_hist_scan.sv
dv/unit/hist_lane/tb_hist_lane.sv
