# Scorer bank lookups only ever see a head below NUM_HEADS

[tasks]
prove_h1 h1
prove_h2 h2
prove_h3 h3
prove_h4 h4

[options]
mode prove

[engines]
abc pdr

[script]
h1: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=1 -G ECHOES=1 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_scheduler.sv bsu_scorer_lane.sv bsu_scorer.sv bsu_scorer_heads_check.sv --top bsu_scorer_heads_check
h2: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=2 -G ECHOES=1 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_scheduler.sv bsu_scorer_lane.sv bsu_scorer.sv bsu_scorer_heads_check.sv --top bsu_scorer_heads_check
h3: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=3 -G ECHOES=1 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_scheduler.sv bsu_scorer_lane.sv bsu_scorer.sv bsu_scorer_heads_check.sv --top bsu_scorer_heads_check
h4: read_slang -D BSU_NO_ASSERT -G NUM_HEADS=4 -G ECHOES=1 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_scheduler.sv bsu_scorer_lane.sv bsu_scorer.sv bsu_scorer_heads_check.sv --top bsu_scorer_heads_check
prep -top bsu_scorer_heads_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_scheduler.sv
../rtl/bsu_scorer_lane.sv
../rtl/bsu_scorer.sv
bsu_scorer_heads_check.sv
