[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 72

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -G CD_SCAN_BOUND=5 -G TIMING_BOUND=4 -G CMA_BOUND=6 -G FOE_BOUND=3 -G FOE_RETRY=4 -G FRAME_BOUND=3 -G REINIT_BOUND=5 -G DD_BOUND=8 -G PICK_END=1 -G LOAD_AT=2 -G RUN_FROM=3 kd_pkg.sv kd_regs_pkg.sv kd_ctrl_seq.sv kd_ctrl_seq_props.sv --top kd_ctrl_seq
prep -top kd_ctrl_seq

[files]
rtl/kd_pkg.sv
rtl/kd_regs_pkg.sv
rtl/kd_ctrl_seq.sv
dv/formal/kd_ctrl_seq_props.sv
