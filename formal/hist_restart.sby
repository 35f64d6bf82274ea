# Histogram statistics: every counter restarts on a zero increment

[tasks]
scan_default scan pdr
scan_smallest scan pdr
scan_largest scan pdr
echo_default echo induction
echo_smallest echo induction
echo_largest echo induction
top_default top pdr
top_largest top pdr
cover_scan scan cover
cover_echo echo cover
cover_top top cover

[options]
pdr: mode prove
induction: mode prove
induction: depth 3
cover: mode cover
cover: depth 40

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla
cover: smtbmc yices

[script]
scan_default: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_restart_scan_check.sv --top bsu_hist_restart_scan_check
scan_smallest: read_slang -D BSU_NO_ASSERT -G GROUP=8 -G BINS=256 -G ECHOES=1 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_restart_scan_check.sv --top bsu_hist_restart_scan_check
scan_largest: read_slang -D BSU_NO_ASSERT -G GROUP=32 -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_restart_scan_check.sv --top bsu_hist_restart_scan_check
cover_scan: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_restart_scan_check.sv --top bsu_hist_restart_scan_check
scan: prep -top bsu_hist_restart_scan_check
scan: cutpoint w:u_scan.g_lane*.u_lane.done_o w:u_scan.g_lane*.u_lane.evict_o w:u_scan.g_lane*.u_lane.ambient_o w:u_scan.g_lane*.u_lane.count_o w:u_scan.g_lane*.u_lane.head_o
echo_default: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_restart_echo_check.sv --top bsu_hist_restart_echo_check
echo_smallest: read_slang -D BSU_NO_ASSERT -G GROUP=8 -G BINS=256 -G ECHOES=1 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_restart_echo_check.sv --top bsu_hist_restart_echo_check
echo_largest: read_slang -D BSU_NO_ASSERT -G GROUP=32 -G BINS=1024 -G ECHOES=4 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_restart_echo_check.sv --top bsu_hist_restart_echo_check
cover_echo: read_slang -D BSU_NO_ASSERT -G GROUP=16 -G BINS=512 -G ECHOES=3 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_restart_echo_check.sv --top bsu_hist_restart_echo_check
echo: prep -top bsu_hist_restart_echo_check
top_default: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G GROUP=16 -G BINS=512 -G ECHOES=3 -G MAX_COLS=512 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_restart_top_check.sv --top bsu_hist_restart_top_check
top_largest: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=4 -G GROUP=32 -G BINS=1024 -G ECHOES=4 -G MAX_COLS=1024 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_restart_top_check.sv --top bsu_hist_restart_top_check
cover_top: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G GROUP=16 -G BINS=512 -G ECHOES=3 -G MAX_COLS=512 bsu_hist_pkg.sv bsu_hist_log_pkg.sv bsu_reset_sync.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_hit_fifo.sv bsu_hist_ingress.sv bsu_hist_accum.sv bsu_hist_lane.sv bsu_hist_scan.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_regfile_head.sv bsu_hist_regfile.sv bsu_hist_top.sv bsu_hist_restart_top_check.sv --top bsu_hist_restart_top_check
top: prep -top bsu_hist_restart_top_check
top: cutpoint w:u_top.g_head*.u_accum.word_valid_o w:u_top.g_head*.u_accum.word_first_o w:u_top.g_head*.u_accum.word_last_o w:u_top.g_head*.u_accum.word_o w:u_top.g_head*.u_accum.word_desc_o w:u_top.g_head*.u_accum.word_merged_o
top: cutpoint w:u_top.g_head*.u_scan.g_lane*.u_lane.done_o w:u_top.g_head*.u_scan.g_lane*.u_lane.evict_o w:u_top.g_head*.u_scan.g_lane*.u_lane.ambient_o w:u_top.g_head*.u_scan.g_lane*.u_lane.count_o w:u_top.g_head*.u_scan.g_lane*.u_lane.head_o
setundef -anyseq

[files]
../rtl/bsu_hist_pkg.sv
../rtl/bsu_hist_log_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_reset_sync.sv
../rtl/bsu_fifo.sv
../rtl/bsu_sram_2p.sv
../rtl/bsu_hist_hit_fifo.sv
../rtl/bsu_hist_ingress.sv
../rtl/bsu_hist_accum.sv
../rtl/bsu_hist_lane.sv
../rtl/bsu_hist_scan.sv
../rtl/bsu_hist_divider.sv
../rtl/bsu_hist_echo.sv
../rtl/bsu_hist_regfile_head.sv
../rtl/bsu_hist_regfile.sv
../rtl/bsu_hist_top.sv
bsu_hist_restart_scan_check.sv
bsu_hist_restart_echo_check.sv
bsu_hist_restart_top_check.sv
