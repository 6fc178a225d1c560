# Hierarchical synthesis of one unit for timing, each unique module once.
yosys -import

set root $::env(ROOT)
set unit $::env(UNIT)
set p $::env(P)
set out $::env(OUT)
set libs [split $::env(LIBS) " "]
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
# The flow's own exclusions for ASAP7
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set period $::env(PERIOD)

# RAM wrappers become PDK macros in layout, so they are black boxes here and paths through
# them are not timed.
read_slang -f $root/rtl/kd_p$p.f --top $unit \
  --blackboxed-module kd_ram_sp --blackboxed-module kd_ram_1r1w
hierarchy -check -top $unit

synth -top $unit -noabc
dfflibmap {*}$lib_args {*}$dont_use
abc {*}$lib_args {*}$dont_use -D $period -script $root/syn/abc_speed.script
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge

tee -o $out/stat.txt stat {*}$lib_args -top $unit
write_verilog -noattr -noexpr $out/netlist.v
tee -q -o $out/modules.txt ls
