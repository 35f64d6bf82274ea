# Configuration commit from the former's frame-start pixel to the scorer's end of the frame

[tasks]
prove_r1 prove r1
prove_r2 prove r2
cover_r1 cover r1

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
r1: read_slang -D BSU_NO_ASSERT -G ECHOES=1 -G KERNEL_RADIUS=1 bsu_pkg.sv bsu_regfile_head.sv bsu_regfile.sv bsu_window_regs.sv bsu_window_flush.sv bsu_window_park.sv bsu_window_former.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_back_check.sv --top bsu_commit_back_check
r2: read_slang -D BSU_NO_ASSERT -G ECHOES=1 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_regfile_head.sv bsu_regfile.sv bsu_window_regs.sv bsu_window_flush.sv bsu_window_park.sv bsu_window_former.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_back_check.sv --top bsu_commit_back_check
prep -top bsu_commit_back_check
cutpoint w:u_former.u_flush.pace_low_q w:u_former.u_flush.pace_high_q w:u_former.u_flush.pace_carry_q w:u_former.u_flush.line_left_q w:u_former.u_flush.credit_q w:u_former.u_flush.sweep_col_q w:u_former.u_flush.flush_last_col_q w:u_former.u_flush.dda_low_q w:u_former.u_flush.dda_high_q w:u_former.u_flush.dda_carry_q w:u_former.u_flush.dda_pair_low_q w:u_former.u_flush.dda_pair_high_q w:u_former.u_flush.dda_pair_carry_q

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_regfile_head.sv
../rtl/bsu_regfile.sv
../rtl/bsu_window_regs.sv
../rtl/bsu_window_flush.sv
../rtl/bsu_window_park.sv
../rtl/bsu_window_former.sv
bsu_commit_pkg.sv
bsu_commit_stream.sv
bsu_commit_back_check.sv
