+incdir+rtl
rtl/bsu_pkg.sv
rtl/bsu_reset_sync.sv
rtl/bsu_fifo.sv
rtl/bsu_ingress.sv
rtl/bsu_classifier.sv
dv/unit/ingress/tb_ingress.sv
