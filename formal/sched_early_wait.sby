# Early jobs: weighted wait bound, phase order, handshake on the last phase

[tasks]
prove_h2r2 prove h2r2
prove_h3r2 prove h3r2
prove_h2r2_any prove h2r2_any
cover_h3r2 cover h3r2

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
h2r2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_scheduler.sv bsu_sched_env.sv bsu_sched_early_check.sv --top bsu_sched_early_check
h2r2_any: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=2 -G KERNEL_RADIUS=2 -G WEIGHT_HOLD=0 bsu_pkg.sv bsu_scheduler.sv bsu_sched_env.sv bsu_sched_early_check.sv --top bsu_sched_early_check
h3r2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=3 -G ECHOES=2 -G KERNEL_RADIUS=2 -G WEIGHT_MAX=3 bsu_pkg.sv bsu_scheduler.sv bsu_sched_env.sv bsu_sched_early_check.sv --top bsu_sched_early_check
prep -top bsu_sched_early_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_scheduler.sv
bsu_sched_env.sv
bsu_sched_early_check.sv
