# Histogram accumulator proofs

[tasks]
prove_count prove count
prove_desc prove desc
cover count

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
count: read_slang -D BSU_NO_ASSERT -G GROUP=2 -G BINS=8 -G CHECK_DESC=0 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_accum.sv bsu_hist_accum_check.sv --top bsu_hist_accum_check
desc: read_slang -D BSU_NO_ASSERT -G GROUP=2 -G BINS=8 -G CHECK_DESC=1 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_accum.sv bsu_hist_accum_check.sv --top bsu_hist_accum_check
prep -top bsu_hist_accum_check
setundef -anyseq

[files]
../rtl/bsu_hist_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_fifo.sv
../rtl/bsu_sram_2p.sv
../rtl/bsu_hist_accum.sv
bsu_hist_accum_check.sv
