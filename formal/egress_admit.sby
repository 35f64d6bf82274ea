# Egress admission: record balance, order and last marking at the write port

[tasks]
prove_h2 prove h2
prove_h3 prove h3
cover_h2 cover h2

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
h2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 bsu_pkg.sv bsu_fifo.sv bsu_egress_admit.sv bsu_egress_items.sv bsu_egress_admit_check.sv --top bsu_egress_admit_check
h3: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=3 -G ECHOES=2 bsu_pkg.sv bsu_fifo.sv bsu_egress_admit.sv bsu_egress_items.sv bsu_egress_admit_check.sv --top bsu_egress_admit_check
prep -top bsu_egress_admit_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_fifo.sv
../rtl/bsu_egress_admit.sv
bsu_egress_items.sv
bsu_egress_admit_check.sv
