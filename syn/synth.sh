#!/usr/bin/env bash
# Hierarchical synthesis and pre-placement timing of every unit, each unique module once.
# usage: syn/synth.sh P OUT UNIT...   from the repository root, with FLOW_HOME set
set -u
p=$1 out=$2
shift 2
root=$(pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  [ -s "$out/lib/$name.lib" ] || zcat "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$out/lib/$name.lib"
done
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/SEQ_RVT_SS_nldm_220123.lib"
export ROOT=$root P=$p PERIOD=2604 TMPDIR=/tmp
LIBS=$(ls "$out"/lib/*.lib | tr '\n' ' ' | sed 's/ $//')
export LIBS

status=0
for unit in "$@"; do
  dir=$out/$unit
  mkdir -p "$dir"
  if ! UNIT=$unit OUT=$dir yosys -q -l "$dir/synth.log" -c syn/synth_unit.tcl > "$dir/synth.out" 2>&1
  then
    echo "$unit synthesis failed" > "$dir/summary.txt"
    status=1
    continue
  fi
  sed -n '/modules:/,$p' "$dir/modules.txt" | tail -n +2 | sed 's/^ *//; s/^\\//' \
    | grep -v '^$' > "$dir/module_list.txt"
  : > "$dir/timing.txt"
  while read -r module; do
    log=$dir/timing_${module//[^A-Za-z0-9_]/_}.log
    MODULE=$module NETLIST=$dir/netlist.v openroad -no_init -no_splash -exit \
      syn/timing_module.tcl > "$log" 2>&1
    grep -h '^RESULT' "$log" >> "$dir/timing.txt" || { echo "RESULT $module failed" \
      >> "$dir/timing.txt"; status=1; }
  done < "$dir/module_list.txt"
  cells=$(awk '/design hierarchy/ {h=1} /cells$/ {last=$1} END {print last}' "$dir/stat.txt")
  worst=$(awk '$3 ~ /^-?[0-9]+$/ {print $3, $2}' "$dir/timing.txt" | sort -n | head -n 1)
  echo "$unit cells $cells worst $worst" > "$dir/summary.txt"
  grep -q failed "$dir/timing.txt" && status=1
done
cat "$out"/*/summary.txt
exit $status
