`verilator_config

// ONE RUN FOR EVERY TESTBENCH
// make lint elaborates all testbench tops in one Verilator run to keep it cheap, so several tops
// are expected.
lint_off -rule MULTITOP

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

// In the eight-block instance of the unwrap simulation testbench these checkers are bound with
// the default BLOCKS, so there they see block 0 only (README known issues).
lint_off -rule WIDTHTRUNC -file "*dv/bind/kd_cpr_unwrap_props_checker.sv"
lint_off -rule WIDTHTRUNC -file "*dv/formal/kd_cpr_unwrap_formal.sv"
