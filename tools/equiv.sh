#!/usr/bin/env bash
# =============================================================================
# equiv.sh
# eqcheck of one laid-out unit against its RTL
# =============================================================================
# usage: equiv.sh OUT MODULE FILELIST NETLIST STAGES "PARAMS" [SYNTH_NETLIST]
# OUT is the working folder. The reference, the netlist and the hints are
# copied into OUT/in, because eqcheck refuses inputs in its working folder
# and paths through symbolic links. Only exit 0 of eqcheck passes.
set -u
out=$1; module=$2; flist=$3; netlist=$4; stages=$5; params=$6; synth_netlist=${7:-}
wall=${EQ_WALL:-3600}
threads=${EQ_THREADS:-3}

fail() { echo "FAIL ($1)"; exit 1; }

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
command -v gatesyn > /dev/null || fail "gatesyn is not on the path"
command -v eqcheck > /dev/null || fail "eqcheck is not on the path"
[ -s "$netlist" ] || fail "no netlist $netlist"
[ -f "$stages/ladder.txt" ] || fail "no synthesis stages in $stages"
[ -z "$synth_netlist" ] || [ -s "$synth_netlist" ] || fail "no netlist $synth_netlist"

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=("$lib_dir/fakeregfile_32x46.lib" "$lib_dir/fakeregfile_128x64.lib")
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [ -f "$lib" ] || fail "no library $lib"
done

out=$(realpath -m "$out")
rm -rf "$out"
mkdir -p "$out/in"

# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------

# The macro models stay out of the reference, so each register file is a
# box compared at its pins, as the netlist holds it.
grep -v 'vhq_macros.f' "$flist" > "$out/in/rtl.f"

ref_options=(--top "$module" --ignore-assertions --threads "$threads")
for param in $params; do ref_options+=(-G "$param"); done
for lib in "${macro_libs[@]}"; do ref_options+=(--lib "$lib"); done

if ! gatesyn ref "${ref_options[@]}" -o "$out/in/ref.v" --findings "$out/ref_findings.txt" \
  -f "$out/in/rtl.f" > "$out/ref.log" 2>&1; then
  tail -5 "$out/ref.log"
  fail "reference not written"
fi

cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"
hints="'in/stages'"
if [ -n "$synth_netlist" ]; then
  cp "$synth_netlist" "$out/in/synth.v"
  hints="$hints, 'in/synth.v'"
fi
cd "$out" || fail "cannot enter $out"

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

libs=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")
cat > job.yaml << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: [$hints]
budget_wall_s: $wall
threads: $threads
report_json: report.json
log_file: eqcheck.log
EOF

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------

eqcheck --config job.yaml > run.log 2>&1
rc=$?
verdict=$(grep -o 'Verdict: .*' run.log | tail -1)
echo "$verdict" > verdict.txt
case $rc in
  0) echo "PASS" ;;
  1) fail "not equivalent" ;;
  2) fail "no answer within the budget" ;;
  3) fail "netlist refused" ;;
  4) fail "job, library or reference refused" ;;
  *) fail "eqcheck exit $rc" ;;
esac
