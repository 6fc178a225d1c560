rtl/kd_pkg.sv
rtl/kd_seq_pkg.sv
rtl/kd_reset_sync.sv
rtl/kd_ram_sp.sv
rtl/kd_ram_1r1w.sv
rtl/kd_sb_pipe.sv
rtl/kd_top.sv
