# The phase, rotation and detector slices are the same files in both designs, so they stay
# black boxes.
[gold]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_regs_pkg.sv rtl/kd_foe_table_pkg.sv rtl/kd_frame_cordic_pipe.sv rtl/kd_foe_detect_term.sv rtl/kd_foe_detect_sum.sv rtl/kd_foe_phase.sv rtl/kd_foe_rotate.sv rtl/kd_foe_detect.sv rtl/kd_foe.sv --top kd_foe --blackboxed-module kd_foe_phase --blackboxed-module kd_foe_rotate --blackboxed-module kd_foe_detect
hierarchy -top kd_foe
proc

[gate]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_regs_pkg.sv rtl/kd_foe_table_pkg.sv rtl/kd_frame_cordic_pipe.sv rtl/kd_foe_detect_term.sv rtl/kd_foe_detect_sum.sv rtl/kd_foe_phase.sv rtl/kd_foe_rotate.sv rtl/kd_foe_detect.sv rtl/kd_foe_mutant.sv --top kd_foe --blackboxed-module kd_foe_phase --blackboxed-module kd_foe_rotate --blackboxed-module kd_foe_detect
hierarchy -top kd_foe
proc

[strategy pdr]
use sby
engine abc pdr
