[tasks]
blocks1
blocks2
blocks4
blocks8

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
blocks1: read_slang -G BLOCKS=1 kd_pkg.sv kd_cpr_table_pkg.sv kd_cpr_pkg.sv kd_cpr_unwrap.sv kd_cpr_unwrap_ref.sv kd_cpr_unwrap_formal.sv --top kd_cpr_unwrap
blocks2: read_slang -G BLOCKS=2 kd_pkg.sv kd_cpr_table_pkg.sv kd_cpr_pkg.sv kd_cpr_unwrap.sv kd_cpr_unwrap_ref.sv kd_cpr_unwrap_formal.sv --top kd_cpr_unwrap
blocks4: read_slang -G BLOCKS=4 kd_pkg.sv kd_cpr_table_pkg.sv kd_cpr_pkg.sv kd_cpr_unwrap.sv kd_cpr_unwrap_ref.sv kd_cpr_unwrap_formal.sv --top kd_cpr_unwrap
blocks8: read_slang -G BLOCKS=8 kd_pkg.sv kd_cpr_table_pkg.sv kd_cpr_pkg.sv kd_cpr_unwrap.sv kd_cpr_unwrap_ref.sv kd_cpr_unwrap_formal.sv --top kd_cpr_unwrap
prep -top kd_cpr_unwrap

[files]
rtl/kd_pkg.sv
rtl/kd_cpr_table_pkg.sv
rtl/kd_cpr_pkg.sv
rtl/kd_cpr_unwrap.sv
dv/bind/kd_cpr_unwrap_ref.sv
dv/formal/kd_cpr_unwrap_formal.sv
