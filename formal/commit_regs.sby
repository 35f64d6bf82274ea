# Configuration commit in the register file: arm, whole copies, banks

[tasks]
prove_h2 prove h2
cover_h2 cover h2

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
h2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G MAX_COLS=64 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_regfile_head.sv bsu_regfile.sv bsu_commit_regs_check.sv --top bsu_commit_regs_check
prep -top bsu_commit_regs_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_regfile_head.sv
../rtl/bsu_regfile.sv
bsu_commit_regs_check.sv
