`verilator_config

// SHARED PACKAGES
// Every testbench top reads the whole file list and uses the constants of its own unit only.
// The lint of kd_top checks the packages.
lint_off -rule UNUSEDPARAM -file "*rtl/kd_cdcomp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_cdcomp_table_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_cpr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_cpr_table_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_foe_table_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_frame_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_ingest_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_ingest_skew_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_timing_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kd_timing_ted_pkg.sv"

// TESTBENCH PROCESSES
// Clock generators, counters and reset models are declared with their start value and then
// driven from initial blocks and clocked processes.
lint_off -rule PROCASSINIT -file "*dv/tb/tb_top.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_adapt/tb_kd_adapt.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_ctrl/tb_kd_ctrl.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_demap/tb_kd_demap.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_dgd/tb_kd_dgd.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_foe/tb_kd_foe.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_frame/tb_kd_frame.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_frame_noise/tb_kd_frame_noise.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_ingest/tb_kd_ingest.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/kd_mimo/tb_kd_mimo.sv"
lint_off -rule PROCASSINIT -file "*dv/bitexact/tb_bx_cpr.sv"
lint_off -rule PROCASSINIT -file "*dv/bitexact/tb_bx_demap.sv"
lint_off -rule PROCASSINIT -file "*dv/bitexact/tb_bx_foe.sv"
lint_off -rule PROCASSINIT -file "*dv/bitexact/tb_bx_mimo.sv"
lint_off -rule PROCASSINIT -file "*dv/formal/tb_kd_ctrl_seq.sv"
lint_off -rule PROCASSINIT -file "*dv/bind/kd_top_checker.sv"
lint_off -rule PROCASSINIT -file "*dv/bind/kd_top_props_checker.sv"
lint_off -rule PROCASSINIT -file "*dv/bind/kd_cpr_unwrap_props_checker.sv"

// These scoreboards and models update their own variables with blocking assignments on the clock
// edge and read them back in the same process.
lint_off -rule BLKSEQ -file "*dv/tb/kd_tb_chain.sv"
lint_off -rule BLKSEQ -file "*dv/tb/tb_top.sv"
lint_off -rule BLKSEQ -file "*dv/unit/kd_adapt/tb_kd_adapt.sv"
lint_off -rule BLKSEQ -file "*dv/unit/kd_cdcomp/tb_kd_cdcomp.sv"
lint_off -rule BLKSEQ -file "*dv/unit/kd_ctrl/tb_kd_ctrl.sv"
lint_off -rule BLKSEQ -file "*dv/unit/kd_frame/tb_kd_frame.sv"
lint_off -rule BLKSEQ -file "*dv/unit/kd_mimo/tb_kd_mimo.sv"
lint_off -rule BLKSEQ -file "*dv/unit/kd_timing/tb_kd_timing.sv"

// The design resets asynchronously, and the testbench and checker processes sample the same
// reset on the clock.
lint_off -rule SYNCASYNCNET -file "*dv/tb/tb_top.sv"
lint_off -rule SYNCASYNCNET -file "*dv/unit/kd_adapt/tb_kd_adapt.sv"
lint_off -rule SYNCASYNCNET -file "*dv/unit/kd_cdcomp/tb_kd_cdcomp.sv"
lint_off -rule SYNCASYNCNET -file "*dv/unit/kd_cpr/tb_kd_cpr.sv"
lint_off -rule SYNCASYNCNET -file "*dv/unit/kd_ctrl/tb_kd_ctrl.sv"
lint_off -rule SYNCASYNCNET -file "*dv/unit/kd_frame/tb_kd_frame.sv"
lint_off -rule SYNCASYNCNET -file "*dv/unit/kd_timing/tb_kd_timing.sv"
lint_off -rule SYNCASYNCNET -file "*dv/bitexact/tb_bx_cdcomp.sv"
lint_off -rule SYNCASYNCNET -file "*dv/bitexact/tb_bx_cpr.sv"
lint_off -rule SYNCASYNCNET -file "*dv/bitexact/tb_bx_timing.sv"
lint_off -rule SYNCASYNCNET -file "*dv/formal/tb_kd_cpr_unwrap.sv"
lint_off -rule SYNCASYNCNET -file "*dv/formal/tb_kd_ctrl_seq.sv"

// Outputs that a testbench or the formal wrapper does not read are left open by name.
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/kd_cdcomp/tb_kd_cdcomp.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/kd_frame/tb_kd_frame.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/kd_mimo/tb_kd_mimo.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/bitexact/tb_bx_cdcomp.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/tb_kd_cpr_argmin.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/tb_kd_cpr_unwrap.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/tb_kd_ctrl_seq.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/kd_cpr_unwrap_formal.sv"

// TESTBENCH ARITHMETIC
// These testbenches mix int parameters of the packages with longint counters, DPI words and
// packed fields throughout their models, and take the low bits of a wider value on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/tb/tb_top.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tb/kd_tb_tests.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tb/kd_tb_tests_acq.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tb/kd_tb_tests_carrier.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tb/kd_tb_tests_seeds.svh"
lint_off -rule WIDTHEXPAND -file "*dv/unit/kd_cpr/tb_kd_cpr.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/kd_ctrl/tb_kd_ctrl.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/kd_frame/tb_kd_frame.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/kd_timing/tb_kd_timing.sv"
lint_off -rule WIDTHTRUNC -file "*dv/tb/kd_tb_tests_carrier.svh"
lint_off -rule WIDTHTRUNC -file "*dv/unit/kd_cpr/tb_kd_cpr.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/kd_ctrl/tb_kd_ctrl.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/kd_frame/tb_kd_frame.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/kd_timing/tb_kd_timing.sv"

// PARTLY READ VARIABLES
// int arguments and loop variables used as small indices, and packed structs and command words
// of which a check reads some fields, are reported bit by bit. A variable that is not read at all
// is still reported.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/kd_tb_chain.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/kd_tb_tests.svh" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/kd_tb_tests_acq.svh" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/kd_tb_tests_carrier.svh" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/kd_tb_tests_seeds.svh" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_adapt/tb_kd_adapt.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_cdcomp/tb_kd_cdcomp.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_cdcomp_twiddle/tb_kd_cdcomp_twiddle.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_cpr/tb_kd_cpr.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_ctrl/tb_kd_ctrl.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_demap/tb_kd_demap.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_dgd/tb_kd_dgd.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_foe/tb_kd_foe.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_frame/tb_kd_frame.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_ingest/tb_kd_ingest.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_mimo/tb_kd_mimo.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kd_timing/tb_kd_timing.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/bitexact/tb_bx_cdcomp.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/bitexact/tb_bx_cpr.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/bitexact/tb_bx_ingest.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/bitexact/tb_bx_mimo.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/bitexact/tb_bx_timing.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/tb_kd_ctrl_seq.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/kd_ctrl_commit_props.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/kd_ctrl_seq_props.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/bind/kd_ctrl_checker.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/bind/kd_ctrl_seq_props_checker.sv" -match "Bits of *"

// BOUND CHECKERS
// The kd_cpr checker compares outputs with inputs one pipeline depth earlier.
lint_off -rule TICKCOUNT -file "*dv/bind/kd_cpr_checker.sv"

// RESET FROM THE CLOCK PROCESS
// tb_kd_mimo drives the reset from its falling-edge process, which Verilator counts as a flop,
// and kd_adapt takes it as an asynchronous reset. The warning appeared when the kd_adapt taps
// took their registered leak part.
lint_off -rule SYNCASYNCNET -file "*dv/unit/kd_mimo/tb_kd_mimo.sv"
