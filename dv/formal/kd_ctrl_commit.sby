[options]
mode prove
depth 24

[engines]
abc pdr

[script]
read_slang -DKD_P=16 --top kd_ctrl --blackboxed-module kd_ctrl_converge --blackboxed-module kd_ram_sp kd_pkg.sv kd_regs_pkg.sv kd_ram_sp.sv kd_ctrl_apb.sv kd_ctrl_regs.sv kd_ctrl_commit.sv kd_ctrl_converge.sv kd_ctrl_counter.sv kd_ctrl_counters.sv kd_ctrl_capture.sv kd_ctrl_seq.sv kd_ctrl.sv kd_ctrl_commit_props.sv kd_ctrl_commit_bind.sv
hierarchy -top kd_ctrl
cutpoint -blackbox
prep -top kd_ctrl
setundef -undriven -anyseq

[files]
rtl/kd_pkg.sv
rtl/kd_regs_pkg.sv
rtl/kd_ram_sp.sv
rtl/kd_ctrl_apb.sv
rtl/kd_ctrl_regs.sv
rtl/kd_ctrl_commit.sv
rtl/kd_ctrl_converge.sv
rtl/kd_ctrl_counter.sv
rtl/kd_ctrl_counters.sv
rtl/kd_ctrl_capture.sv
rtl/kd_ctrl_seq.sv
rtl/kd_ctrl.sv
dv/formal/kd_ctrl_commit_props.sv
dv/formal/kd_ctrl_commit_bind.sv
