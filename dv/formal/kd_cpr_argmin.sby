[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang kd_pkg.sv kd_cpr_table_pkg.sv kd_cpr_pkg.sv kd_cpr_argmin.sv kd_cpr_argmin_formal.sv --top kd_cpr_argmin
prep -top kd_cpr_argmin

[files]
rtl/kd_pkg.sv
rtl/kd_cpr_table_pkg.sv
rtl/kd_cpr_pkg.sv
rtl/kd_cpr_argmin.sv
dv/formal/kd_cpr_argmin_formal.sv
