# Configuration commit: the pixel FIFO keeps the order and form of its entries

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D BSU_NO_ASSERT bsu_pkg.sv bsu_fifo.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_fifo_check.sv --top bsu_commit_fifo_check
prep -top bsu_commit_fifo_check

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_fifo.sv
bsu_commit_pkg.sv
bsu_commit_stream.sv
bsu_commit_fifo_check.sv
