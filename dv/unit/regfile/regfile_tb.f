rtl/bsu_pkg.sv
rtl/bsu_regfile_head.sv
rtl/bsu_regfile.sv
rtl/bsu_ingress.sv
dv/unit/regfile/tb_bsu_regfile.sv
