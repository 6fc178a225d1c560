#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

export TMPDIR=/tmp
out=${BUILD:-build}/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-1200}  # seconds per proof, past it the proof counts as undecided
mkdir -p "$out"

# PROOF LIST
# One entry per sby task, so the two-at-a-time limit applies to tasks and not to files.
entries=()
for file in dv/formal/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(sby --dumptasks "$file" 2>/dev/null)
  if [ -z "$tasks" ]; then
    entries+=("$file:$name:")
  else
    for task in $tasks; do
      entries+=("$file:${name}_$task:$task")
    done
  fi
done

run_proof() {
  local file=$1 label=$2 task=$3 start=$SECONDS
  timeout "$limit" sby -f -d "$out/$label" "$file" $task > "$out/$label.log" 2>&1
  echo $((SECONDS - start)) > "$out/$label.seconds"
}

# PROOFS
for entry in "${entries[@]}"; do
  IFS=: read -r file label task <<< "$entry"
  rm -f "$out/$label.seconds"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_proof "$file" "$label" "$task" &
done
wait

# RESULTS
fail=0
for entry in "${entries[@]}"; do
  IFS=: read -r file label task <<< "$entry"
  config=$(sby --dumpcfg "$file" $task 2>/dev/null)
  engine=$(sed -n '/^\[engines\]/{n;p;}' <<< "$config")
  mode=$(sed -n 's/^mode  *//p' <<< "$config")
  depth=$(sed -n 's/^depth  *//p' <<< "$config")
  case "$mode:$engine" in
    bmc:*) bound="bounded, depth ${depth:-20}" ;;
    cover:*) bound="cover, depth ${depth:-20}" ;;
    prove:smtbmc*) bound="unbounded, k-induction depth ${depth:-20}" ;;
    *) bound="unbounded" ;;
  esac

  status=$(awk '{print $1}' "$out/$label/status" 2>/dev/null)
  case "$status" in
    PASS) result=PASS ;;
    FAIL) result=FAIL ;;
    *) result=UNDECIDED ;;
  esac
  [ "$result" = PASS ] || fail=1
  printf '%-10s %-28s %-16s %-36s %5s s\n' "$result" "$label" "$engine" "$bound" \
    "$(cat "$out/$label.seconds" 2>/dev/null || echo -)"
done

# SIMULATION OF THE SAME PROPERTIES
# Each testbench drives one module with its bound checker from dv/bind.
for bench in dv/formal/tb_*.sv; do
  top=$(basename "$bench" .sv)
  unit=${top#tb_}
  start=$SECONDS
  sources=("dv/bind/${unit}_props_checker.sv")
  [ -f "dv/bind/${unit}_ref.sv" ] && sources+=("dv/bind/${unit}_ref.sv")
  if verilator --binary --timing --assert -Wno-fatal -j "$jobs" -Mdir "$out/sim_$unit" \
      -f rtl/kd_p16.f "${sources[@]}" "$bench" --top-module "$top" \
      > "$out/sim_$unit.log" 2>&1 &&
      "$out/sim_$unit/V$top" >> "$out/sim_$unit.log" 2>&1 &&
      grep -q '^TEST PASSED' "$out/sim_$unit.log"; then
    result=PASS
  else
    result=FAIL
    fail=1
  fi
  printf '%-10s %-28s %-16s %-36s %5s s\n' "$result" "sim_$unit" verilator "fixed seed" \
    $((SECONDS - start))
done

exit $fail
