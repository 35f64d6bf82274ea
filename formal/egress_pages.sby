# Egress record buffer: every written record is queued or filled once, and
# comes back from the SRAM as it went in. The count proof runs at the shipped
# size, the data check at 4 pages of 2 records, where pages are reused soon.

[tasks]
prove_h2 prove count
cover_h2 cover count cover_count
bmc_data bmc data
cover_data cover data

[options]
prove: mode prove
bmc: mode bmc
cover: mode cover
cover_count: depth 24
data: depth 16

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
count: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 --blackboxed-module bsu_sram_1p bsu_pkg.sv bsu_sram_1p.sv bsu_egress_pages.sv bsu_egress_pages_check.sv --top bsu_egress_pages_check
count: cutpoint -blackbox
count: prep -top bsu_egress_pages_check
data: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G BUFFER_PAGES=4 -G PAGE_SIZE=2 bsu_pkg.sv bsu_sram_1p.sv bsu_egress_pages.sv bsu_egress_pages_data_check.sv --top bsu_egress_pages_data_check
data: prep -top bsu_egress_pages_data_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_sram_1p.sv
../rtl/bsu_egress_pages.sv
bsu_egress_pages_check.sv
bsu_egress_pages_data_check.sv
