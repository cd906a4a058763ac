#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Runs one simulation test and grades its log
# =============================================================================
# usage: SIM_DUT="MODULE..." run_test.sh LOG FILELIST TOP SEED [PLUSARGS...]
# A testbench top with a clk gets the cycle watchdog bound in. A run past the
# wall-clock limit is reported apart, because it is no test verdict.
# Every instance of the modules in SIM_DUT starts from random two-state values
# drawn from the seed; -initreg reaches only sequential UDPs, which the RTL
# does not have.
set -u
log=$1; flist=$2; top=$3; seed=$4; shift 4
mkdir -p "$(dirname "$log")"
if [ -z "${SIM_DUT:-}" ]; then
  echo "no design module named for the random start of $top" > "$log"
  echo "FAIL (no random-start module)"; exit 1
fi
random_start=(--two-state="random:$seed")
for module in $SIM_DUT; do
  random_start+=(--two-state-module "$module")
done
wall_limit=${SIM_WALL_LIMIT:-3600}
# make test runs one simulation per core, so each takes one thread unless
# SIM_THREADS says otherwise; more threads per run oversubscribe the cores.
threads=${SIM_THREADS:-1}

extra=()
top_file=$(grep -v '^[-+]' "$flist" | xargs grep -l "^module $top\b" 2>/dev/null | head -n 1)
if [ -n "$top_file" ] && grep -q '\bclk\b' "$top_file"; then
  bind_file=${log%.log}.bind.sv
  printf 'bind %s vhq_tb_watchdog u_cycle_watchdog (.clk(clk));\n' "$top" > "$bind_file"
  extra=(dv/common/vhq_tb_watchdog.sv "$bind_file")
fi

design=(--timescale 1ns/1ps -f "$flist" "${extra[@]}" --top "$top" --threads "$threads"
  --build-threads "$threads")
if ! poppy sim "${design[@]}" --lint-only "$@" > "$log" 2>&1; then
  echo "FAIL (compile)"; exit 1
fi
timeout "$wall_limit" poppy sim "${design[@]}" --seed "$seed" "${random_start[@]}" "$@" \
  > "$log" 2>&1
rc=$?
if [ $rc -eq 124 ]; then
  echo "FAIL (wall-clock time-out)"; exit 1
fi
if [ $rc -ne 0 ]; then
  echo "FAIL (simulator exit $rc)"; exit 1
fi
if grep -q -E '^(ERROR|FATAL|%Error)|\[ProcAssertFail\]|TEST FAILED' "$log"; then
  echo "FAIL (error in log)"; exit 1
fi
if ! grep -q 'TEST PASSED' "$log"; then
  echo "FAIL (no pass line)"; exit 1
fi
echo PASS
