# Histogram evictions: a lane's evictions per group, the scan's count that the echo stage samples,
# and the word streams and echo limits that reach every head's scan

[tasks]
lane_b256 lane unit
lane_b512 lane unit
lane_b1024 lane unit
scan_g8 scan unit
scan_g16 scan unit
scan_g32 scan unit
echo_g16 echo unit
echo_g32 echo unit
top_default top system
top_largest_h0 top system
top_largest_h1 top system
top_largest_h2 top system
top_largest_h3 top system
lane_cover lane cover
scan_cover scan cover
top_cover top cover

[options]
~cover: mode prove
unit: depth 4
system: depth 2
cover: mode cover
cover: depth 40

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
lane_b256: read_slang -D BSU_NO_ASSERT -G BINS=256 -G ECHOES=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
lane_b512: read_slang -D BSU_NO_ASSERT -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
lane_b1024: read_slang -D BSU_NO_ASSERT -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
scan_g8: read_slang -D BSU_NO_ASSERT -G GROUP=8 -G BINS=256 -G ECHOES=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_feed.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
scan_g16: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_feed.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
scan_g32: read_slang -D BSU_NO_ASSERT -G GROUP=32 -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_feed.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
lane_cover: read_slang -D BSU_NO_ASSERT -G BINS=16 -G ECHOES=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_evict_watch.sv bsu_hist_evict_lane_check.sv --top bsu_hist_evict_lane_check
scan_cover: read_slang -D BSU_NO_ASSERT -G GROUP=8 -G BINS=16 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_evict_watch.sv bsu_hist_evict_feed.sv bsu_hist_evict_scan_check.sv --top bsu_hist_evict_scan_check
echo_g16: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_evict_echo_check.sv --top bsu_hist_evict_echo_check
echo_g32: read_slang -D BSU_NO_ASSERT -G GROUP=32 -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_evict_echo_check.sv --top bsu_hist_evict_echo_check
top_default: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G GROUP=16 -G BINS=512 -G ECHOES=3 -G MAX_COLS=512 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_evict_feed.sv bsu_hist_evict_top_check.sv --top bsu_hist_evict_top_check
top_cover: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G GROUP=16 -G BINS=512 -G ECHOES=3 -G MAX_COLS=512 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_evict_feed.sv bsu_hist_evict_top_check.sv --top bsu_hist_evict_top_check
top_largest_h0: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=4 -G GROUP=32 -G BINS=1024 -G ECHOES=4 -G MAX_COLS=1024 -G FIRST=0 -G LAST=0 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_evict_feed.sv bsu_hist_evict_top_check.sv --top bsu_hist_evict_top_check
top_largest_h1: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=4 -G GROUP=32 -G BINS=1024 -G ECHOES=4 -G MAX_COLS=1024 -G FIRST=1 -G LAST=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_evict_feed.sv bsu_hist_evict_top_check.sv --top bsu_hist_evict_top_check
top_largest_h2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=4 -G GROUP=32 -G BINS=1024 -G ECHOES=4 -G MAX_COLS=1024 -G FIRST=2 -G LAST=2 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_evict_feed.sv bsu_hist_evict_top_check.sv --top bsu_hist_evict_top_check
top_largest_h3: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=4 -G GROUP=32 -G BINS=1024 -G ECHOES=4 -G MAX_COLS=1024 -G FIRST=3 -G LAST=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_evict_feed.sv bsu_hist_evict_top_check.sv --top bsu_hist_evict_top_check
lane: prep -top bsu_hist_evict_lane_check
scan: prep -top bsu_hist_evict_scan_check
echo: prep -top bsu_hist_evict_echo_check
top: prep -top bsu_hist_evict_top_check
# The lane's window sums, counts and threshold are cut, so its proof holds for any pattern of
# passing windows.
lane: cutpoint w:u_lane.raw3_q w:u_lane.survive3_q w:u_lane.sum4_q w:u_lane.threshold_q
scan: cutpoint w:u_scan.g_lane*.u_lane.done_o w:u_scan.g_lane*.u_lane.evict_o w:u_scan.g_lane*.u_lane.ambient_o w:u_scan.g_lane*.u_lane.count_o w:u_scan.g_lane*.u_lane.head_o
# The top cuts the lanes and the bank RAMs' read data, neither of which steers the word stream.
top: cutpoint w:u_top.g_head*.u_scan.g_lane*.u_lane.done_o w:u_top.g_head*.u_scan.g_lane*.u_lane.evict_o w:u_top.g_head*.u_scan.g_lane*.u_lane.ambient_o w:u_top.g_head*.u_scan.g_lane*.u_lane.count_o w:u_top.g_head*.u_scan.g_lane*.u_lane.head_o
top: cutpoint w:u_top.g_head*.u_accum.g_bank*.u_ram.rdata_o
setundef -anyseq

[files]
../rtl/bsu_hist_pkg.sv
../rtl/bsu_hist_log_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_reset_sync.sv
../rtl/bsu_hist_hit_fifo.sv
../rtl/bsu_hist_ingress.sv
../rtl/bsu_hist_accum.sv
../rtl/bsu_hist_regfile_head.sv
../rtl/bsu_hist_regfile.sv
../rtl/bsu_hist_top.sv
../rtl/bsu_hist_lane.sv
../rtl/bsu_hist_scan.sv
../rtl/bsu_fifo.sv
../rtl/bsu_sram_2p.sv
../rtl/bsu_hist_divider.sv
../rtl/bsu_hist_echo.sv
bsu_hist_evict_watch.sv
bsu_hist_evict_feed.sv
bsu_hist_evict_lane_check.sv
bsu_hist_evict_scan_check.sv
bsu_hist_evict_echo_check.sv
bsu_hist_evict_top_check.sv
