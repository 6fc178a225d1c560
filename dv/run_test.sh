#!/usr/bin/env bash
# Runs one simulation binary and classifies the result.
# usage: run_test.sh NAME LOG KNOWN_FAIL(0|1) TIMEOUT_S COMMAND...
set -u
name=$1 log=$2 known=$3 limit=$4
shift 4
start=$(date +%s)
timeout "$limit" "$@" >"$log" 2>&1
rc=$?
took=$(( $(date +%s) - start ))
if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
  verdict=PASS
elif [ $rc -eq 124 ]; then
  verdict=TIMEOUT
else
  verdict=FAIL
fi
if [ "$known" = 1 ]; then
  case $verdict in
    PASS) verdict=XPASS ;;
    *) verdict=XFAIL ;;
  esac
fi
grep -h '^RESULT' "$log" | sed "s/^/$name: /"
printf '%-8s %-40s %4ss\n' "$verdict" "$name" "$took"
case $verdict in
  PASS|XFAIL|XPASS) exit 0 ;;
  *) tail -n 20 "$log"; exit 1 ;;
esac
