+incdir+dv/tb
+incdir+dv/tb_hist
rtl/bsu_pkg.sv
dv/tb/bsu_tb_pkg.sv
dv/tb_hist/bsu_hist_tb_pkg.sv
dv/tb_hist/tb_hist.sv
