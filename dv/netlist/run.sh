#!/usr/bin/env bash
# Tests one synthesized or routed netlist of a unit at P = 16.
# usage: dv/netlist/run.sh UNIT NETLIST OUT TIMEOUT_S "TESTS" "CHECKERS" RTL_VTB
# SIM_FLAGS holds the Verilator flags of the unit builds, and SEED the seed of the unit tests.
# RTL_VTB is the unit testbench built on the RTL, which runs every test with the same seed.
set -u -o pipefail
unit=$1 netlist=$2 out=$3 limit=$4 tests=$5 checkers=$6 rtl_vtb=$7
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells"/empty.v)
mkdir -p "$out"

# NETLIST
# A black-boxed RAM wrapper keeps its localparams and genvars as overrides, which no simulator
# takes, so only WIDTH and DEPTH are left on it.
[ -s "$netlist" ] || { echo "netlist: $netlist missing"; exit 1; }
awk '
  /^ *kd_ram_(sp|1r1w) #\($/ { print; keep = ""; inside = 1; next }
  inside && /^ *\) / { print keep; print; inside = 0; next }
  inside && /^ *\.(WIDTH|DEPTH)\(/ { sub(/,$/, ""); keep = keep (keep == "" ? "" : ",\n") $0; next }
  inside { next }
  { print }
' "$netlist" > "$out/netlist.v"
rams=()
for ram in kd_ram_sp kd_ram_1r1w; do
  if grep -q "^ *$ram #(" "$out/netlist.v"; then rams+=("rtl/$ram.sv"); fi
done

# Verilator runs only the flop models of kd_netlist_cells.sv correctly, so every flop cell
# of the netlist must have one there.
for cell in $(grep -o '^ *[A-Za-z0-9]*_ASAP7_75t_R ' "$out/netlist.v" | sort -u | grep -E 'DFF|DHL|DLL|ICG|SDF'); do
  grep -q "^module $cell " dv/netlist/kd_netlist_cells.sv || { echo "netlist: no model of $cell"; exit 1; }
done

# X TEST IN ICARUS
iverilog -g2012 -DKD_P=16 -Idv/netlist -o "$out/x.vvp" rtl/kd_pkg.sv \
  "dv/netlist/tb_x_$unit.sv" "$out/netlist.v" "${rams[@]}" "${models[@]}" > "$out/x_build.log" 2>&1 ||
  { tail -n 20 "$out/x_build.log"; exit 1; }
dv/run_test.sh "netlist:$unit:x" "$out/x.log" 0 "$limit" vvp -n "$out/x.vvp" || exit 1

# UNIT TESTS IN VERILATOR
[ -n "$tests" ] || { echo "netlist: $unit has no unit test"; exit 1; }
# shellcheck disable=SC2086
verilator $SIM_FLAGS -Wno-SPECIFYIGN -Wno-MODDUP --timescale 1ps/1ps +define+KD_P=16 \
  +define+KD_NETLIST -Mdir "$out/obj" -o ../Vtb $(grep '_pkg\.sv$' rtl/kd_units.f) \
  dv/netlist/kd_netlist_cells.sv "$out/netlist.v" "${rams[@]}" "${models[@]}" $checkers \
  $(ls "dv/unit/$unit"/*.sv "dv/unit/$unit"/*.c 2>/dev/null) --top-module "tb_$unit" \
  > "$out/build.log" 2>&1 || { tail -n 40 "$out/build.log"; exit 1; }
[ -x "$rtl_vtb" ] || { echo "netlist: no RTL testbench $rtl_vtb"; exit 1; }
fail=0
for test in $tests; do
  dv/run_test.sh "netlist:$unit:$test" "$out/$test.log" 0 "$limit" "$out/Vtb" +test="$test" \
    +seed="${SEED:-1}" || fail=1
  dv/run_test.sh "rtl:$unit:$test" "$out/rtl_$test.log" 0 "$limit" "$rtl_vtb" +test="$test" \
    +seed="${SEED:-1}" +verilator+coverage+file+"$out/rtl_$test.dat" || fail=1

  # Both transcripts must match line for line, apart from the simulator's closing report.
  if ! diff <(grep -v '^- ' "$out/rtl_$test.log") <(grep -v '^- ' "$out/$test.log") \
      > "$out/$test.diff"; then
    echo "netlist: $unit:$test transcript differs from the RTL run, seed ${SEED:-1}"
    head -n 20 "$out/$test.diff"
    fail=1
  fi
done
exit $fail
