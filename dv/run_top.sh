#!/usr/bin/env bash
# Runs a list of top-level tests on one binary through run_test.sh.
# usage: run_top.sh LABEL DIR TIMEOUT SEED "KNOWN_FAIL" "TESTS" [PLUSARG ...]
# An entry of TESTS is a test name, or name:plusarg=value for a variant. With COVERAGE_DIR set,
# each run writes its coverage data there.
set -u
label=$1 dir=$2 limit=$3 seed=$4 known_fail=$5 tests=$6
shift 6
fail=0
for entry in $tests; do
  name=${entry%%:*}
  args=()
  [ "$entry" != "$name" ] && args+=("+${entry#*:}")
  [ "$name" = random_init ] && args+=(+verilator+rand+reset+2 +verilator+seed+7)
  log=${entry//[:=]/_}
  [ -n "${COVERAGE_DIR:-}" ] && args+=("+verilator+coverage+file+$COVERAGE_DIR/${label}_$log.dat")
  known=0
  [[ " $known_fail " == *" $label:$entry "* ]] && known=1
  dv/run_test.sh "$label:$entry" "$dir/$log.log" $known "$limit" "$dir/Vtb" +test="$name" \
    +seed="$seed" "$@" "${args[@]}" || fail=1
done
exit $fail
