#!/usr/bin/env bash
# Usage: equiv.sh RUN_DIR JOB_PREFIX REFERENCE NETLIST HINTS TOP CLOCK RESET BUDGET_S IGNORED_CELLS LIBERTY_FILES..
# All paths but the Liberty files are relative to RUN_DIR and lie in folders below it, because eqcheck
# refuses inputs in its working folder. RESET is PORT=LEVEL, held for two clocks before the comparison
# starts. HINTS may be "-". IGNORED_CELLS is a space-separated list of cells without pins (taps,
# fillers), or "-". Writes JOB_PREFIX.yaml, .json, .log and .out, runs eqcheck in RUN_DIR and exits
# with its status: only 0 is a pass.
set -euo pipefail

run_dir=$1 prefix=$2 reference=$3 netlist=$4 hints=$5 top=$6 clock=$7 reset=$8 budget=$9 ignored=${10}
shift 10
[ $# -gt 0 ] || { echo "equiv.sh: no Liberty files" >&2; exit 4; }

run_dir=$(realpath "$run_dir")
cd "$run_dir"
for path in "$reference" "$netlist"; do
  [ -f "$path" ] || { echo "equiv.sh: $run_dir/$path is missing" >&2; exit 4; }
done

quote_list() {
  local out="" item
  for item in "$@"; do out+="${out:+, }'$item'"; done
  printf '[%s]' "$out"
}

job=$prefix.yaml
{
  echo "input_paths:"
  echo "  - ['$reference', '$reference.boxes']"
  echo "  - ['$netlist', '$reference.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quote_list "$@")"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['$clock']"
  echo "reset: {${reset%%=*}: ${reset#*=}}"
  echo "reset_cycles: 2"
  [ "$hints" = "-" ] || echo "hints: ['$hints']"
  # shellcheck disable=SC2086
  [ "$ignored" = "-" ] || echo "ignored_cells: $(quote_list $ignored)"
  echo "budget_wall_s: $budget"
  echo "report_json: '$prefix.json'"
  echo "log_file: '$prefix.log'"
} > "$job"

rm -f "$prefix.json"
start=$(date +%s)
status=0
eqcheck --config "$job" > "$prefix.out" 2>&1 || status=$?
wall=$(( $(date +%s) - start ))

verdict=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1])).get("verdict","none"))' "$prefix.json" 2>/dev/null || echo "no report")
echo "$(basename "$prefix"): eqcheck exit $status, verdict $verdict, ${wall} s wall (job $run_dir/$job, log $run_dir/$prefix.log)"
tail -n 5 "$prefix.out"
exit "$status"
