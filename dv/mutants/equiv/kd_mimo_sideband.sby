[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DKD_P=16 kd_pkg.sv kd_mimo_sample.sv kd_mimo_symbol.sv kd_mimo_align.sv kd_mimo.sv kd_mimo_mutant.sv kd_mimo_miter.sv --top kd_mimo_miter --blackboxed-module kd_mimo_sample --blackboxed-module kd_mimo_symbol --blackboxed-module kd_mimo_align
cutpoint -blackbox
prep -top kd_mimo_miter

[files]
rtl/kd_pkg.sv
rtl/kd_mimo_sample.sv
rtl/kd_mimo_symbol.sv
rtl/kd_mimo_align.sv
rtl/kd_mimo.sv
rtl/kd_mimo_mutant.sv
dv/mutants/equiv/kd_mimo_miter.sv
