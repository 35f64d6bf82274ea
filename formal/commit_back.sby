# Configuration commit from the former's frame-start pixel to the scorer's end of the frame

[tasks]
lemmas_r1 lemmas r1
lemmas_r2 lemmas r2
bmc_r1 bmc r1
cover_r1 cover r1

[options]
lemmas: mode prove
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
lemmas: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
lemmas_r1: read_slang -D BSU_NO_ASSERT -G ECHOES=1 -G KERNEL_RADIUS=1 bsu_pkg.sv bsu_regfile_head.sv bsu_regfile.sv bsu_window_regs.sv bsu_window_former.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_back_check.sv --top bsu_commit_back_check
lemmas_r2: read_slang -D BSU_NO_ASSERT -G ECHOES=1 -G KERNEL_RADIUS=2 bsu_pkg.sv bsu_regfile_head.sv bsu_regfile.sv bsu_window_regs.sv bsu_window_former.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_back_check.sv --top bsu_commit_back_check
bmc: read_slang -D COMMIT_BOUNDED -D BSU_NO_ASSERT -G ECHOES=1 -G KERNEL_RADIUS=1 bsu_pkg.sv bsu_regfile_head.sv bsu_regfile.sv bsu_window_regs.sv bsu_window_former.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_back_check.sv --top bsu_commit_back_check
cover: read_slang -D BSU_NO_ASSERT -G ECHOES=1 -G KERNEL_RADIUS=1 bsu_pkg.sv bsu_regfile_head.sv bsu_regfile.sv bsu_window_regs.sv bsu_window_former.sv bsu_commit_pkg.sv bsu_commit_stream.sv bsu_commit_back_check.sv --top bsu_commit_back_check
prep -top bsu_commit_back_check
cutpoint w:u_former.pace_low_q w:u_former.pace_high_q w:u_former.pace_carry_q w:u_former.line_left_q w:u_former.credit_q w:u_former.sweep_col_q w:u_former.flush_last_col_q w:u_former.dda_low_q w:u_former.dda_high_q w:u_former.dda_carry_q

[files]
../rtl/bsu_pkg.sv
../rtl/bsu_assert.svh
../rtl/bsu_regfile_head.sv
../rtl/bsu_regfile.sv
../rtl/bsu_window_regs.sv
../rtl/bsu_window_former.sv
bsu_commit_pkg.sv
bsu_commit_stream.sv
bsu_commit_back_check.sv
