#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 9 ]; then
  echo "usage: eqcheck_unit.sh UNIT TOP FILELIST NETLIST STAGES WORKDIR LIBERTY BUDGET_S THREADS" >&2
  exit 2
fi
unit=$1 top=$2 filelist=$3 netlist=$4 stages=$5 work=$6 liberty=$7 budget=$8 threads=$9

fail() {
  echo "EQCHECK $unit $(basename "$netlist"): FAIL, $1"
  exit 1
}

[ -s "$filelist" ] || fail "no file list $filelist"
[ -s "$netlist" ] || fail "no netlist $netlist"
[ -d "$stages" ] || fail "no synthesis stages in $stages"

# INPUTS
# eqcheck refuses links and inputs in its working folder, so the inputs are copied one folder below it.
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/netlist.v"
cp -r "$stages" "$work/in/stages"

if ! gatesyn ref --top "$top" --lib "$liberty" -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  -f "$filelist" > "$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  fail "the reference was not written, log in $work/ref.log"
fi
if grep -q '^stop' "$work/in/findings.txt"; then
  fail "gatesyn ref stopped, see $work/in/findings.txt"
fi

# An x that the source leaves open may take any value in the netlist.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$liberty']
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
EOF

# PROOF
# Only exit 0 is a proof. The time-out covers a run that overstays its own budget.
start=$(date +%s)
status=0
(cd "$work" && timeout $((budget + 300)) eqcheck --config job.yaml > eqcheck.out 2>&1) || status=$?
seconds=$(($(date +%s) - start))
verdict=$(sed -n 's/.*Verdict: \([^:]*\).*/\1/p' "$work/eqcheck.out" | tail -n 1)
if [ "$status" -ne 0 ]; then
  tail -n 15 "$work/eqcheck.out"
  fail "exit $status after ${seconds} s, ${verdict:-no verdict}, log in $work/eqcheck.out"
fi
echo "EQCHECK $unit $(basename "$netlist"): PASS in ${seconds} s, ${verdict}, golden_x $golden_x"
