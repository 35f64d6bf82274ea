+incdir+rtl
rtl/bsu_pkg.sv
rtl/bsu_reset_sync.sv
rtl/bsu_fifo.sv
rtl/bsu_sram_1p.sv
rtl/bsu_ingress.sv
rtl/bsu_classifier.sv
rtl/bsu_line_store.sv
rtl/bsu_window_regs.sv
rtl/bsu_window_flush.sv
rtl/bsu_window_park.sv
rtl/bsu_window_former.sv
rtl/bsu_scheduler.sv
rtl/bsu_scorer_lane.sv
rtl/bsu_scorer.sv
rtl/bsu_egress_admit.sv
rtl/bsu_egress_pages.sv
rtl/bsu_egress_arbiter.sv
rtl/bsu_egress.sv
rtl/bsu_regfile_head.sv
rtl/bsu_regfile.sv
rtl/bsu_commit_check.sv
rtl/bsu_top.sv
