# Whole egress at the formal buffer size (4 pages of 2 records, reserve 1):
# record balance, raster order and whole pixels from items to m_axis

[tasks]
prove_admit prove balance admit
prove_output prove balance output
bmc_balance bmc balance total
bmc_free bmc free
bmc_stream bmc stream
cover_h2 cover stream
cover_reuse cover balance guide

[options]
prove: mode prove
bmc: mode bmc
balance: depth 20
free: depth 17
stream: depth 11
cover: mode cover
cover_h2: depth 16
cover_reuse: depth 17

[engines]
prove: abc pdr
bmc_balance: abc bmc3
bmc_free: smtbmc bitwuzla
bmc_stream: smtbmc bitwuzla
cover_h2: smtbmc yices
cover_reuse: smtbmc bitwuzla

[script]
admit: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G BUFFER_PAGES=4 -G PAGE_SIZE=2 -G RESERVE=1 -G STREAM=0 -G BALANCE_PART=1 -G FREE_LIST=0 -G NARROW=1 --blackboxed-module bsu_sram_1p bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
total: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G BUFFER_PAGES=4 -G PAGE_SIZE=2 -G RESERVE=1 -G STREAM=0 -G BALANCE_PART=0 -G FREE_LIST=0 -G NARROW=1 --blackboxed-module bsu_sram_1p bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
guide: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G BUFFER_PAGES=4 -G PAGE_SIZE=2 -G RESERVE=1 -G STREAM=0 -G BALANCE_PART=0 -G FREE_LIST=0 -G NARROW=1 -G GUIDE=1 --blackboxed-module bsu_sram_1p bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
free: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G BUFFER_PAGES=4 -G PAGE_SIZE=2 -G RESERVE=1 -G BALANCE=0 -G STREAM=0 -G FREE_LIST=1 -G NARROW=1 --blackboxed-module bsu_sram_1p bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
output: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G BUFFER_PAGES=4 -G PAGE_SIZE=2 -G RESERVE=1 -G STREAM=0 -G BALANCE_PART=3 -G FREE_LIST=0 -G NARROW=1 --blackboxed-module bsu_sram_1p bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
balance: cutpoint -blackbox
free: cutpoint -blackbox
stream: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G BUFFER_PAGES=4 -G PAGE_SIZE=2 -G RESERVE=1 -G BALANCE=0 -G FREE_LIST=0 -G NARROW=1 bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
prep -top bsu_egress_path_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_fifo.sv
../rtl/bsu_sram_1p.sv
../rtl/bsu_egress_admit.sv
../rtl/bsu_egress_pages.sv
../rtl/bsu_egress_arbiter.sv
../rtl/bsu_egress.sv
bsu_egress_items.sv
bsu_egress_path_check.sv
