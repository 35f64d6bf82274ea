# Histogram evictions: a lane's evictions per group, and the scan's count that the echo stage samples

[tasks]
lane_b256 lane
lane_b512 lane
lane_b1024 lane
scan_g8 scan
scan_g16 scan
scan_g32 scan
echo_g16 echo
echo_g32 echo
lane_cover lane cover
scan_cover scan cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 40

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
lane_b256: read_slang -D BSU_NO_ASSERT -G BINS=256 -G ECHOES=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
lane_b512: read_slang -D BSU_NO_ASSERT -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
lane_b1024: read_slang -D BSU_NO_ASSERT -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
scan_g8: read_slang -D BSU_NO_ASSERT -G GROUP=8 -G BINS=256 -G ECHOES=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
scan_g16: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
scan_g32: read_slang -D BSU_NO_ASSERT -G GROUP=32 -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
lane_cover: read_slang -D BSU_NO_ASSERT -G BINS=16 -G ECHOES=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
scan_cover: read_slang -D BSU_NO_ASSERT -G GROUP=8 -G BINS=16 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
echo_g16: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_evict_echo_check.sv --top bsu_hist_evict_echo_check
echo_g32: read_slang -D BSU_NO_ASSERT -G GROUP=32 -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_evict_echo_check.sv --top bsu_hist_evict_echo_check
lane: prep -top bsu_hist_evict_lane_check
scan: prep -top bsu_hist_evict_scan_check
echo: prep -top bsu_hist_evict_echo_check
# The lane's window sums, counts and threshold are cut, so its proof holds for any pattern of
# passing windows.
lane: cutpoint w:u_lane.raw3_q w:u_lane.survive3_q w:u_lane.sum4_q w:u_lane.threshold_q
scan: cutpoint w:u_scan.g_lane*.u_lane.done_o w:u_scan.g_lane*.u_lane.evict_o w:u_scan.g_lane*.u_lane.ambient_o w:u_scan.g_lane*.u_lane.count_o w:u_scan.g_lane*.u_lane.head_o
setundef -anyseq

[files]
../rtl/bsu_hist_pkg.sv
../rtl/bsu_hist_log_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_hist_lane.sv
../rtl/bsu_hist_scan.sv
../rtl/bsu_fifo.sv
../rtl/bsu_sram_2p.sv
../rtl/bsu_hist_divider.sv
../rtl/bsu_hist_echo.sv
bsu_hist_evict_watch.sv
bsu_hist_evict_lane_check.sv
bsu_hist_evict_scan_check.sv
bsu_hist_evict_echo_check.sv
