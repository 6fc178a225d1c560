[gold]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_foe_rotate.sv --top kd_foe_rotate
hierarchy -top kd_foe_rotate
proc

[gate]
read_slang -DKD_P=16 rtl/kd_pkg.sv rtl/kd_foe_rotate_mutant.sv --top kd_foe_rotate
hierarchy -top kd_foe_rotate
proc

[strategy pdr]
use sby
engine abc pdr
