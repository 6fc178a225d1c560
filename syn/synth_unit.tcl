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

# MERGE IDENTICAL COPIES
# The frontend keeps the hierarchy by making one module per instance. Copies of one module with
# the same body are merged here, bottom up, so each unique module is mapped once and counted once
# per instance.
proc merge_copies {file} {
  for {set pass 0} {$pass < 8} {incr pass} {
    write_rtlil $file
    set text [read [set channel [open $file r]]]
    close $channel
    set bodies [dict create]
    set name {}
    foreach line [split $text "\n"] {
      if {$name eq {}} {
        if {[regexp {^module \\?(\S+)$} $line -> name]} {
          set lines {}
        }
        continue
      }
      if {$line eq "end"} {
        dict set bodies $name [join $lines "\n"]
        set name {}
        continue
      }
      if {![regexp {^\s*attribute } $line]} {
        lappend lines $line
      }
    }

    # Private names are numbered in order of first use, so two copies of one body compare equal.
    set keep [dict create]
    set merged 0
    dict for {name body} $bodies {
      set base [lindex [split $name $] 0]
      set count 0
      set numbers [dict create]
      set normal {}
      set position 0
      foreach {start end} [join [regexp -all -inline -indices {\s\$\S+} $body]] {
        incr start
        append normal [string range $body $position [expr {$start - 1}]]
        set token [string range $body $start $end]
        if {![dict exists $numbers $token]} {
          dict set numbers $token [incr count]
        }
        append normal "\$[dict get $numbers $token]"
        set position [expr {$end + 1}]
      }
      append normal [string range $body $position end]
      set key "$base\n$normal"
      if {[dict exists $keep $key]} {
        chtype -map $name [dict get $keep $key]
        incr merged
      } else {
        dict set keep $key $name
      }
    }
    if {$merged == 0} {
      break
    }
    hierarchy -top $::unit
  }

  # Plain names, numbered where one module has several different bodies
  set used [dict create]
  foreach name [dict keys $bodies] {
    set base [regsub -all {[^A-Za-z0-9_]} [lindex [split $name $] 0] _]
    set new $base
    set number 0
    while {[dict exists $used $new]} {
      set new ${base}_[incr number]
    }
    dict set used $new 1
    if {$new ne $name} {
      yosys rename $name $new
      chtype -map $name $new
    }
  }
}

# READ
# RAM wrappers become PDK macros in layout, so they are black boxes here. Their ports are
# budgeted like any other module boundary. The frontend flattens unless told to keep the
# hierarchy, and its hierarchy mode is experimental, so the best-effort mode is the fallback.
# The lane loops at P = 128 unroll past the frontend's default limit.
set read_args [list -f $root/rtl/kd_p$p.f --top $unit --unroll-limit 1000000 \
  --blackboxed-module kd_ram_sp --blackboxed-module kd_ram_1r1w]
if {[catch {read_slang {*}$read_args --keep-hierarchy}]} {
  design -reset
  read_slang {*}$read_args --best-effort-hierarchy
}
hierarchy -check -top $unit
merge_copies $out/elaborated.il
hierarchy -check -top $unit

# MAP
# Adders and multipliers get the same architectures as in the layout flow. Resource sharing is
# left out to keep the run time of the wide units down.
synth -top $unit -noabc -noshare -booth \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
dfflibmap {*}$lib_args {*}$dont_use
abc {*}$lib_args {*}$dont_use -D $period -script $root/syn/abc_speed.script
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge

# REPORT
# The hierarchy section of stat counts the cells of every module once per instance.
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

# Every remaining assign gets a buffer. The timer's link walks all names of a net once for each
# name, and kd_cpr's top, with thousands of port-to-port assigns, did not link in 16 minutes.
# The buffers sit on feedthroughs and constants only and are left out of the cell figures.
insbuf -buf BUFx2_ASAP7_75t_R A Y
tee -q -o $out/ports.txt portlist *
write_verilog -noattr -noexpr $out/timing.v
