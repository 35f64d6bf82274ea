# Histogram scan: group descriptor held to the last item, item hand-over shape

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D BSU_NO_ASSERT -G GROUP=2 -G BINS=8 -G ECHOES=2 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_scan_check.sv --top bsu_hist_scan_check
prep -top bsu_hist_scan_check
cutpoint w:u_scan.g_lane*.u_lane.done_o w:u_scan.g_lane*.u_lane.evict_o w:u_scan.g_lane*.u_lane.ambient_o w:u_scan.g_lane*.u_lane.count_o w:u_scan.g_lane*.u_lane.head_o
setundef -anyseq

[files]
../rtl/bsu_hist_pkg.sv
../rtl/bsu_hist_log_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_hist_lane.sv
../rtl/bsu_hist_scan.sv
bsu_hist_scan_check.sv
