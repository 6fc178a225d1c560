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

# READ
# RAM wrappers become PDK macros in layout, so they are black boxes here. Their ports are
# budgeted like any other module boundary.
read_slang -f $root/rtl/kd_p$p.f --top $unit --unroll-limit 1000000 \
  --blackboxed-module kd_ram_sp --blackboxed-module kd_ram_1r1w
hierarchy -check -top $unit

# MAP
# The hierarchy is kept, so a module instanced many times with the same parameters is mapped
# once. Adders and multipliers get the same architectures as in the layout flow.
synth -top $unit -noabc -booth -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
dfflibmap {*}$lib_args {*}$dont_use
abc {*}$lib_args {*}$dont_use -D $period -script $root/syn/abc_speed.script
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge

# REPORT
# The hierarchy section of stat counts every module once per instance.
tee -o $out/stat.txt stat {*}$lib_args -top $unit
write_verilog -noattr -noexpr $out/netlist.v

# TIMING COPY
# A module without a clock is inlined into its parent, because its paths start and end at the
# parent's registers. Every other instance is cut out and its pins become ports of the parent,
# so each unique module is timed once, on its own.
tee -q -o $out/rams.txt select -list t:kd_ram_*
tee -q -o $out/ports_mapped.txt portlist *
set clocked {}
set module {}
set file [open $out/ports_mapped.txt r]
while {[gets $file line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^input \S+ clk$} $line]} {
    lappend clocked $module
  }
}
close $file
foreach name $clocked {
  setattr -mod -set keep_hierarchy 1 =$name
}
flatten
hierarchy -top $unit
opt_clean -purge
expose -evert */c:*
opt_clean
tee -q -o $out/ports.txt portlist *
write_verilog -noattr -noexpr $out/timing.v
