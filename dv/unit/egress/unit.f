+incdir+rtl
rtl/bsu_pkg.sv
rtl/bsu_fifo.sv
rtl/bsu_sram_1p.sv
rtl/bsu_egress_admit.sv
rtl/bsu_egress_pages.sv
rtl/bsu_egress_arbiter.sv
rtl/bsu_egress.sv
dv/unit/egress/tb_egress_bench.sv
dv/unit/egress/tb_egress.sv
