#!/usr/bin/env bash
# Runs every entry of TESTS at every seed of SEEDS on one binary, TOP_JOBS at a time, through
# run_test.sh, and prints one line per run and the worst figure of each entry over the seeds.
# Runs start seed by seed, each seed's entries in list order.
# usage: run_seeds.sh DIR TIMEOUT "SEEDS" "TESTS" "FIGURES"
# An entry is written as for run_top.sh. FIGURES holds name=key[,key] pairs: each key is read
# from the first RESULT line that carries key=value, and its worst value is the largest magnitude.
# A run whose figure is missing shows it as "none".
set -u
dir=$1 limit=$2 seeds=$3 tests=$4 figures=$5
parallel=${TOP_JOBS:-1}
mkdir -p "$dir/seeds"

keys_of() {
  local pair
  for pair in $figures; do
    [ "${pair%%=*}" = "$1" ] && echo "${pair#*=}" | tr ',' ' '
  done
}

# RUNS
for seed in $seeds; do
  for entry in $tests; do
    name=${entry%%:*}
    args=()
    if [ "$entry" != "$name" ]; then
      IFS=: read -ra extra <<< "${entry#*:}"
      for arg in "${extra[@]}"; do args+=("+$arg"); done
    fi
    log="$dir/seeds/${entry//[:=]/_}_seed$seed"
    rm -f "$log.status"
    (
      dv/run_test.sh "seeds:$entry:seed=$seed" "$log.log" 0 "$limit" "$dir/Vtb" +test="$name" \
        +seed="$seed" "${args[@]}" > "$log.verdict" 2>&1
      echo $? > "$log.status"
    ) &
    while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  done
done
wait

# ONE LINE PER RUN
fail=0
summary=()
for entry in $tests; do
  name=${entry%%:*}
  keys=$(keys_of "$name")
  declare -A worst=() worst_seed=()
  failing=""
  for seed in $seeds; do
    log="$dir/seeds/${entry//[:=]/_}_seed$seed"
    verdict=$(awk 'NF >= 3 && $1 ~ /^(PASS|FAIL|TIMEOUT)$/ { print $1, $3 }' "$log.verdict" | head -n 1)
    [ -n "$verdict" ] || verdict="FAIL none"
    if [ "$(cat "$log.status" 2>/dev/null)" != 0 ]; then
      fail=1
      failing="$failing $seed"
    fi
    line=$(printf '%-44s seed %-3s %s' "$entry" "$seed" "$verdict")
    for key in $keys; do
      value=$(grep -h '^RESULT' "$log.log" 2>/dev/null | grep -o "\(^\| \)$key=[^ ]*" | head -n 1 |
        sed 's/^ //; s/^[^=]*=//')
      line="$line $key=${value:-none}"
      [ -n "$value" ] || continue
      if [ -z "${worst[$key]:-}" ] || awk -v a="$value" -v b="${worst[$key]}" \
        'BEGIN { a = a < 0 ? -a : a; b = b < 0 ? -b : b; exit !(a + 0 > b + 0) }'; then
        worst[$key]=$value
        worst_seed[$key]=$seed
      fi
    done
    echo "$line"
  done
  text=$(printf '%-44s' "$entry")
  for key in $keys; do
    text="$text worst $key=${worst[$key]:-none}${worst_seed[$key]:+ (seed ${worst_seed[$key]})}"
  done
  text="$text  failing seeds:${failing:- none}"
  summary+=("$text")
  unset worst worst_seed
done

# WORST OVER SEEDS
echo "worst over seeds $seeds:"
printf '%s\n' "${summary[@]}"
exit $fail
