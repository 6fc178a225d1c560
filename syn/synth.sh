#!/usr/bin/env bash
# usage: syn/synth.sh P OUT UNIT...   from the repository root, with FLOW_HOME set
set -u
p=$1 out=$2
shift 2
root=$(pwd)
limit=${SYNTH_TIMEOUT:-3600}
batch_limit=${TIMING_BATCH:-500000}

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

  # TIMING BATCHES
  # Every unique module is timed on its own, so the modules are cut into batches of about
  # TIMING_BATCH cells and port flops, in the order of ports.txt, and each batch gets an openroad
  # run of its own. One run over a wide unit held all its modules at once and outgrew the memory.
  mkdir -p "$dir/modules"
  awk -v dir="$dir/modules" -f syn/modules.awk "$dir/timing.v" > "$dir/modules.txt"
  awk -v limit="$batch_limit" '
    FNR == NR { cells[$1] = $2; next }
    /^module / { name = $2; order[++count] = name; weight[name] = cells[name]; next }
    $1 != "" && $3 != "clk" && $3 != "rst_n" && $3 !~ /\.(clk|rst_n)$/ {
      split(substr($2, 2, length($2) - 2), range, ":")
      weight[name] += (range[1] > range[2] ? range[1] - range[2] : range[2] - range[1]) + 1
    }
    END {
      for (i = 1; i <= count; i++) {
        if (line != "" && total + weight[order[i]] > limit) { print line; line = ""; total = 0 }
        line = line (line == "" ? "" : " ") order[i]
        total += weight[order[i]]
      }
      if (line != "") print line
    }' "$dir/modules.txt" "$dir/ports.txt" > "$dir/batches.txt"

  reason=""
  batch=0
  : > "$dir/timing.txt"
  while read -r modules; do
    batch=$((batch + 1))
    left=$((limit - ($(date +%s) - start)))
    [ $left -lt 60 ] && left=60
    UNIT=$unit OUT=$dir BATCH=$batch MODULES=$modules /usr/bin/time -f %M -o "$dir/timing_$batch.mem" \
      timeout "$left" openroad -no_init -no_splash -exit syn/timing_unit.tcl \
      > "$dir/timing_$batch.log" 2>&1 < /dev/null
    rc=$?
    lines=$(cat "$dir/timing_$batch.txt" 2>/dev/null | wc -l)
    if [ $rc -ne 0 ] || grep -q '^\[ERROR' "$dir/timing_$batch.log" \
      || [ "$lines" -ne $((2 * $(wc -w <<< "$modules"))) ]; then
      reason="timing failed in batch $batch"
      [ $rc -eq 124 ] && reason="timing not finished in batch $batch"
      break
    fi
    cat "$dir/timing_$batch.txt" >> "$dir/timing.txt"
  done < "$dir/batches.txt"
  cat "$dir"/timing_*.log > "$dir/timing.log" 2>/dev/null
  timed=$(awk '$1 == "logic"' "$dir/timing.txt" | wc -l)
  listed=$(grep -c '^module ' "$dir/ports.txt")
  if [ -z "$reason" ] && [ "$timed" -ne "$listed" ]; then
    reason="timing failed, $timed of $listed modules reported"
  fi
  if [ -n "$reason" ]; then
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
