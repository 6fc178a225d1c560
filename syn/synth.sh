#!/usr/bin/env bash
# usage: syn/synth.sh P OUT UNIT...   from the repository root, with FLOW_HOME set
set -u
p=$1 out=$2
shift 2
root=$(pwd)
limit=${SYNTH_TIMEOUT:-3600}

# SLOW CORNER LIBRARIES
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

# Peak resident memory of the tools run so far for a unit, in MB
peak_of() {
  cat "$1"/*.mem 2>/dev/null | awk '$1 ~ /^[0-9]+$/ && $1 > m {m = $1} END {print int(m / 1024)}'
}

# UNITS
# A unit that fails or runs out of time is reported as failed and never as a figure.
units=("$@")
status=0
for unit in "${units[@]}"; do
  dir=$out/$unit
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$(date +%s)
  revision=$(git describe --always --dirty 2>/dev/null || echo unknown)
  UNIT=$unit OUT=$dir /usr/bin/time -f %M -o "$dir/synth.mem" timeout "$limit" yosys -q -l "$dir/synth.log" -c syn/synth_unit.tcl \
    > "$dir/synth.out" 2>&1
  rc=$?
  if [ $rc -ne 0 ]; then
    reason="synthesis failed"
    [ $rc -eq 124 ] && reason="synthesis not finished in $limit s"
    echo "$unit failed ($reason) time $(($(date +%s) - start)) s peak $(peak_of "$dir") MB" \
      "source $revision" > "$dir/summary.txt"
    status=1
    continue
  fi

  left=$((limit - ($(date +%s) - start)))
  [ $left -lt 60 ] && left=60
  UNIT=$unit OUT=$dir /usr/bin/time -f %M -o "$dir/timing.mem" timeout "$left" openroad -no_init -no_splash -exit syn/timing_unit.tcl \
    > "$dir/timing.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || grep -q '^\[ERROR' "$dir/timing.log" || [ ! -s "$dir/timing.txt" ]; then
    reason="timing failed"
    [ $rc -eq 124 ] && reason="timing not finished"
    echo "$unit failed ($reason) time $(($(date +%s) - start)) s peak $(peak_of "$dir") MB" \
      "source $revision" > "$dir/summary.txt"
    status=1
    continue
  fi

  # Cells of the unit with every instance counted, the worst path that starts or ends at a
  # register of a module, and the worst path from an input straight to an output of a module
  cells=$(awk -v top="$unit" -f syn/cells.awk "$dir/stat.txt")
  worst=$(awk '$1 == "logic" && $3 ~ /^-?[0-9]+$/' "$dir/timing.txt" | sort -k3,3n | head -n 1)
  through=$(awk '$1 == "through" && $3 ~ /^-?[0-9]+$/' "$dir/timing.txt" | sort -k3,3n \
    | head -n 1)
  failing=$(awk '$1 == "logic" && $3 ~ /^-?[0-9]+$/ && $3 < 0' "$dir/timing.txt" | wc -l)
  modules=$(awk '$1 == "logic"' "$dir/timing.txt" | wc -l)
  if [ -z "$cells" ] || [ -z "$worst" ]; then
    echo "$unit failed (report not parsed) source $revision" > "$dir/summary.txt"
    status=1
    continue
  fi
  peak=$(peak_of "$dir")
  read -r _ worst_module worst_slack _ <<< "$worst"
  read -r _ through_module through_slack _ <<< "${through:-none none none}"
  echo "$unit cells $cells worst $worst_slack module $worst_module failing $failing of $modules" \
    "through $through_slack module $through_module" \
    "time $(($(date +%s) - start)) s peak $peak MB source $revision" > "$dir/summary.txt"
  [ "$failing" -gt 0 ] && status=1
done
for unit in "${units[@]}"; do
  cat "$out/$unit/summary.txt"
done
exit $status
