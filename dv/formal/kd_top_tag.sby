[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DKD_P=16 -f rtl/kd_units.f kd_top_tag_formal.sv --top kd_top_tag_formal
hierarchy -top kd_top_tag_formal
proc
flatten
simplemap t:$*dff*
opt_clean
stat
prep -top kd_top_tag_formal

[files]
rtl
dv/formal/kd_top_tag_formal.sv
