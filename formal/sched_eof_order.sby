# End-of-frame tokens leave behind every phase of their head's earlier jobs

[tasks]
prove_h2r2 prove h2r2
prove_h3r2 prove h3r2
prove_h2r1 prove h2r1
prove_h3r1 prove h3r1
cover_h3r2 cover h3r2

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
h2r2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_scheduler.sv bsu_sched_env.sv bsu_sched_eof_check.sv --top bsu_sched_eof_check
h3r2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=3 -G ECHOES=2 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_scheduler.sv bsu_sched_env.sv bsu_sched_eof_check.sv --top bsu_sched_eof_check
h2r1: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G KERNEL_RADIUS=1 bsu_pkg.sv bsu_scheduler.sv bsu_sched_env.sv bsu_sched_eof_check.sv --top bsu_sched_eof_check
h3r1: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=3 -G ECHOES=2 -G KERNEL_RADIUS=1 bsu_pkg.sv bsu_scheduler.sv bsu_sched_env.sv bsu_sched_eof_check.sv --top bsu_sched_eof_check
prep -top bsu_sched_eof_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_scheduler.sv
bsu_sched_env.sv
bsu_sched_eof_check.sv
