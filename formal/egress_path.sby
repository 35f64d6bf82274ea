# Whole egress: record balance, raster order and whole pixels from items to m_axis

[tasks]
bmc_balance bmc balance
bmc_stream bmc stream
cover_h2 cover stream

[options]
bmc: mode bmc
balance: depth 13
stream: depth 11
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
balance: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G STREAM=0 -G NARROW=1 bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
stream: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G BALANCE=0 -G NARROW=1 bsu_pkg.sv bsu_fifo.sv bsu_sram_1p.sv bsu_egress_admit.sv bsu_egress_pages.sv bsu_egress_arbiter.sv bsu_egress.sv bsu_egress_items.sv bsu_egress_path_check.sv --top bsu_egress_path_check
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
