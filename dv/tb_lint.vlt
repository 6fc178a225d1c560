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
lint_off -rule PROCASSINIT -file "*dv/tb/*"
lint_off -rule PROCASSINIT -file "*dv/unit/*"
lint_off -rule PROCASSINIT -file "*dv/bitexact/*"
lint_off -rule PROCASSINIT -file "*dv/formal/tb_*"
lint_off -rule PROCASSINIT -file "*dv/bind/kd_top*"
lint_off -rule PROCASSINIT -file "*dv/bind/kd_cpr_unwrap_props_checker.sv"

// Scoreboards, models and drivers update their own variables with blocking assignments on the
// clock edge and read them back in the same process.
lint_off -rule BLKSEQ -file "*dv/tb/*"
lint_off -rule BLKSEQ -file "*dv/unit/*"

// The design resets asynchronously, and the testbench and checker processes sample the same
// reset on the clock.
lint_off -rule SYNCASYNCNET -file "*dv/tb/*"
lint_off -rule SYNCASYNCNET -file "*dv/unit/*"
lint_off -rule SYNCASYNCNET -file "*dv/bitexact/*"
lint_off -rule SYNCASYNCNET -file "*dv/formal/*"

// Outputs that a testbench does not read are left open by name.
lint_off -rule PINCONNECTEMPTY -file "*dv/bitexact/*"
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/tb_*"

// TESTBENCH ARITHMETIC
// Test code mixes int parameters of the packages with longint counters, real-valued models and
// DPI words, and takes the low bits of a wider value on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
lint_off -rule WIDTHEXPAND -file "*dv/bitexact/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/*"
lint_off -rule WIDTHTRUNC -file "*dv/bitexact/*"

// Task outputs such as read data, error flags and wait counts are not needed by every caller,
// and packed words and loop variables are read in part.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/bitexact/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/*"

// BOUND CHECKERS
// A checker bound with .* takes the whole port list of its unit and checks only some of it.
lint_off -rule UNUSEDSIGNAL -file "*dv/bind/*"

// The kd_cpr checker compares outputs with inputs one pipeline depth earlier.
lint_off -rule TICKCOUNT -file "*dv/bind/kd_cpr_checker.sv"
