# Histogram echo stage: beat order, tuser markers and the gap of every group place

[tasks]
prove_e1 prove e1
prove_e2 prove e2
cover_e2 cover e2

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
e1: read_slang -D BSU_NO_ASSERT -G GROUP=2 -G BINS=8 -G ECHOES=1 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_echo_check.sv --top bsu_hist_echo_check
e2: read_slang -D BSU_NO_ASSERT -G GROUP=2 -G BINS=8 -G ECHOES=2 bsu_hist_pkg.sv bsu_fifo.sv bsu_sram_2p.sv bsu_hist_divider.sv bsu_hist_echo.sv bsu_hist_echo_check.sv --top bsu_hist_echo_check
prep -top bsu_hist_echo_check
cutpoint w:u_echo.u_divider.g_stage*.quotient_q w:u_echo.u_divider.g_stage*.g_carry.remainder_q w:u_echo.u_divider.g_stage*.g_carry.divisor_q
setundef -anyseq

[files]
../rtl/bsu_hist_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_fifo.sv
../rtl/bsu_sram_2p.sv
../rtl/bsu_hist_divider.sv
../rtl/bsu_hist_echo.sv
bsu_hist_echo_check.sv
