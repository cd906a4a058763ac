#!/usr/bin/env bash
# =============================================================================
# netsim.sh
# Poppy runs of the synthesized top from unknown state
# =============================================================================
# usage: netsim.sh reset|test DIR NETLIST WALL [TEST]
# The netlist's top is renamed vhq_top_netlist, and dv/netsim/vhq_top.sv
# stands in for vhq_top around it. Registers start unknown: no two-state
# start is asked for, and the cells' own flops begin at x.
set -u
mode=$1; dir=$2; netlist=$3; wall=$4; test=${5:-smoke}
threads=${SIM_THREADS:-1}

fail() { echo "FAIL ($1)"; exit 1; }

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
command -v poppy > /dev/null || fail "poppy is not on the path"
[ -s "$netlist" ] || fail "no netlist $netlist"

cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=("$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v "$cell_dir/empty.v")
for file in "${cells[@]}"; do
  [ -f "$file" ] || fail "no cell model $file"
done

mkdir -p "$dir"
renamed=$dir/vhq_top_netlist.v
if [ ! -s "$renamed" ] || [ "$netlist" -nt "$renamed" ]; then
  sed -e 's/^module vhq_top(/module vhq_top_netlist(/' "$netlist" > "$renamed.tmp" \
    && grep -q '^module vhq_top_netlist(' "$renamed.tmp" \
    && mv "$renamed.tmp" "$renamed" || fail "netlist top not renamed"
fi

# Packages of the testbench and the shell, then the design as gates
design=(--timescale 1ns/1ps -nospecify --threads "$threads" --build-threads "$threads"
  -v "${cells[0]}")
for file in "${cells[@]:1}"; do design+=(-v "$file"); done
design+=(-f dv/netsim/design.f "$renamed")

case $mode in
  reset)
    log=$dir/reset.log
    sources=(dv/netsim/tb_netsim_reset.sv)
    top=tb_netsim_reset
    args=()
    ;;
  test)
    log=$dir/$test.log
    sources=(-f dv/netsim/tb_top.f)
    top=tb_top
    args=(+define+VHQ_NETLIST -GNUM_SUBS=128 +test="$test" +outdir="$dir/top_$test")
    ;;
  *) fail "mode $mode" ;;
esac

start=$(date +%s)
timeout "$wall" poppy sim "${design[@]}" "${sources[@]}" --top "$top" --seed 1 "${args[@]}" \
  > "$log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

verdict() {
  if [ $rc -eq 124 ]; then echo "FAIL (wall-clock time-out)"
  elif [ $rc -ne 0 ]; then echo "FAIL (simulator exit $rc)"
  elif grep -q -E '^(ERROR|FATAL|%Error)|\[ProcAssertFail\]|TEST FAILED' "$log"; then
    echo "FAIL (error in log)"
  elif ! grep -q 'TEST PASSED' "$log"; then echo "FAIL (no pass line)"
  else echo "PASS"; fi
}
result=$(verdict)
echo "$result" > "${log%.log}.result"
printf '%-40s %-30s %6d s\n' "netlist $mode: $top" "$result" "$seconds"
grep '^RESULT ' "$log" || true
case "$result" in PASS*) ;; *) tail -20 "$log"; exit 1 ;; esac
