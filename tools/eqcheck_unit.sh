#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 9 ] && [ $# -ne 10 ]; then
  echo "usage: eqcheck_unit.sh UNIT TOP FILELIST NETLIST STAGES WORKDIR LIBERTY BUDGET_S THREADS [SYNTH_NETLIST]" >&2
  exit 2
fi
unit=$1 top=$2 filelist=$3 netlist=$4 stages=$5 work=$6 liberty=$7 budget=$8 threads=$9
synthesized=${10:-}

fail() {
  echo "EQCHECK $unit $(basename "$netlist"): FAIL, $1"
  exit 1
}

[ -s "$filelist" ] || fail "no file list $filelist"
[ -s "$netlist" ] || fail "no netlist $netlist"
[ -d "$stages" ] || fail "no synthesis stages in $stages"
[ -z "$synthesized" ] || [ -s "$synthesized" ] || fail "no synthesized netlist $synthesized"

# The stage hints name the gates of synthesis, which the router buffers, resizes and renames. A routed
# netlist is therefore proved against the synthesized one, and that one against the RTL. Both proofs are
# one-way in mode replace, so together they give the routed netlist against the RTL.
rtl_candidate=$netlist
if [ -n "$synthesized" ]; then
  rtl_candidate=$synthesized
fi

# INPUTS
# eqcheck refuses links and inputs in its working folder, so the inputs are copied one folder below it.
rm -rf "$work"
mkdir -p "$work/in"
cp "$rtl_candidate" "$work/in/netlist.v"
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

# JOBS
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

if [ -n "$synthesized" ]; then
  mkdir -p "$work/routed/in"
  cp "$synthesized" "$work/routed/in/synth.v"
  cp "$netlist" "$work/routed/in/netlist.v"
  cat > "$work/routed/job.yaml" << EOF
input_paths: ['in/synth.v', 'in/netlist.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$liberty']
mode: replace
golden_x: free
clock: ['clk']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: eqcheck.log
EOF
fi

# PROOF
# run_proof: folder, what is proved. Only exit 0 is a proof. The time-out covers a run that overstays its
# own budget.
run_proof() {
  local folder=$1 claim=$2 start seconds status verdict
  start=$(date +%s)
  status=0
  (cd "$folder" && timeout $((budget + 300)) eqcheck --config job.yaml > eqcheck.out 2>&1) || status=$?
  seconds=$(($(date +%s) - start))
  verdict=$(sed -n 's/.*Verdict: \([^:]*\).*/\1/p' "$folder/eqcheck.out" | tail -n 1)
  if [ "$status" -ne 0 ]; then
    tail -n 15 "$folder/eqcheck.out"
    fail "$claim: exit $status after ${seconds} s, ${verdict:-no verdict}, log in $folder/eqcheck.out"
  fi
  echo "$claim: ${verdict} in ${seconds} s"
  proof_seconds=$((proof_seconds + seconds))
}

proof_seconds=0
if [ -n "$synthesized" ]; then
  run_proof "$work/routed" "$(basename "$netlist") against $(basename "$synthesized")"
  run_proof "$work" "$(basename "$synthesized") against the RTL"
  echo "EQCHECK $unit $(basename "$netlist"): PASS in ${proof_seconds} s, EQUIVALENT through $(basename "$synthesized"), golden_x $golden_x"
else
  run_proof "$work" "$(basename "$netlist") against the RTL"
  echo "EQCHECK $unit $(basename "$netlist"): PASS in ${proof_seconds} s, EQUIVALENT (exit 0), golden_x $golden_x"
fi
