#!/usr/bin/env bash
# =============================================================================
# run_test.sh
# Runs one simulation test and grades its log
# =============================================================================
# usage: run_test.sh LOG FILELIST TOP SEED [PLUSARGS...]
set -u
log=$1; flist=$2; top=$3; seed=$4; shift 4
mkdir -p "$(dirname "$log")"
if ! poppy sim --timescale 1ns/1ps -f "$flist" --top "$top" --lint-only "$@" > "$log" 2>&1; then
  echo "FAIL (compile)"; exit 1
fi
poppy sim --timescale 1ns/1ps -f "$flist" --top "$top" --seed "$seed" \
  -initreg "random:$seed" "$@" > "$log" 2>&1
rc=$?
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
