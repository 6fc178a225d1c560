# The sample, symbol and aligner slices are cut to free values and the data and saturation outputs dropped, because
# the mutated register reaches neither of them. What is left is the sideband pipeline.
[gold]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_mimo_sample.sv rtl/kd_mimo_product.sv rtl/kd_mimo_symbol.sv rtl/kd_mimo_tree.sv rtl/kd_mimo_clamp.sv rtl/kd_mimo_align.sv rtl/kd_mimo.sv --top kd_mimo --blackboxed-module kd_mimo_sample --blackboxed-module kd_mimo_symbol --blackboxed-module kd_mimo_align
hierarchy -top kd_mimo
proc
cutpoint -blackbox
flatten
delete -port kd_mimo/mimo_foe_data kd_mimo/mimo_ctrl_sat
opt_clean

[gate]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_mimo_sample.sv rtl/kd_mimo_product.sv rtl/kd_mimo_symbol.sv rtl/kd_mimo_tree.sv rtl/kd_mimo_clamp.sv rtl/kd_mimo_align.sv rtl/kd_mimo_mutant.sv --top kd_mimo --blackboxed-module kd_mimo_sample --blackboxed-module kd_mimo_symbol --blackboxed-module kd_mimo_align
hierarchy -top kd_mimo
proc
cutpoint -blackbox
flatten
delete -port kd_mimo/mimo_foe_data kd_mimo/mimo_ctrl_sat
opt_clean

# The two copies differ only in a reset value, so the tail flag and the sideband stages are left
# unmatched. Their partitions then keep the reset of every stage, which the proof needs.
[match kd_mimo]
gold-nomatch clean_tail_s6
gold-nomatch sb_q

[strategy pdr]
use sby
engine abc pdr
