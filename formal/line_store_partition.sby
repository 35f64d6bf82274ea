# Line store: grants in the wheel slot, accesses inside the head's partition

[tasks]
prove_h2 prove h2
prove_h3 prove h3
cover_h3 cover h3

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
h2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G MAX_COLS=64 bsu_pkg.sv bsu_sram_1p.sv bsu_line_store.sv bsu_line_store_check.sv --top bsu_line_store_check
h3: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=3 -G MAX_COLS=64 bsu_pkg.sv bsu_sram_1p.sv bsu_line_store.sv bsu_line_store_check.sv --top bsu_line_store_check
prep -top bsu_line_store_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_sram_1p.sv
../rtl/bsu_line_store.sv
bsu_line_store_check.sv
