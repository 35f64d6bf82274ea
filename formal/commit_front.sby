# Configuration commit from the ingress into the pixel FIFO

[tasks]
prove_r1 prove r1
prove_r2 prove r2
cover_r1 cover r1

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
r1: read_slang -D BSU_NO_ASSERT -G MAX_COLS=16 -G ECHOES=1 -G KERNEL_RADIUS=1 bsu_pkg.sv bsu_fifo.sv bsu_regfile_head.sv bsu_regfile.sv bsu_ingress.sv bsu_classifier.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_front_check.sv --top bsu_commit_front_check
r2: read_slang -D BSU_NO_ASSERT -G MAX_COLS=16 -G ECHOES=2 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_fifo.sv bsu_regfile_head.sv bsu_regfile.sv bsu_ingress.sv bsu_classifier.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_front_check.sv --top bsu_commit_front_check
prep -top bsu_commit_front_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_fifo.sv
../rtl/bsu_regfile_head.sv
../rtl/bsu_regfile.sv
../rtl/bsu_ingress.sv
../rtl/bsu_classifier.sv
bsu_commit_pkg.sv
bsu_commit_stream.sv
bsu_commit_front_check.sv
