+incdir+dv/tb
dv/tb/bsu_tb_pkg.sv
dv/tb/bsu_tb.sv
dv/tb/bsu_tb_cover.sv
