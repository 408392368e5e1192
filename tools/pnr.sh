#!/usr/bin/env bash
# tools/pnr.sh BUILD RTL_FILES JOBS UNITS LIBS...
set -uo pipefail

build=$(realpath -m "$1")
rtl_files=$2
jobs=$3
units=$4
shift 4
libs=("$@")

repo=$(pwd)
max_cells=${PNR_MAX_CELLS:-40000}
read -r -a parameters <<<"${PNR_PARAMS:-}"
parameter_words=()
for parameter in "${parameters[@]}"; do
  parameter_words+=(-G "$parameter")
done
summary="$build/pnr/summary.txt"

# one line of the summary, kept beside the unit's own results
write_row() {
  local unit=$1
  shift
  printf '%s\n' "$*" >"$build/pnr/$unit/row.txt"
}

fail_unit() {
  local unit=$1 stage=$2 log=$3
  local first
  first=$(grep -m1 -E '\[ERROR|Error|ERROR|error:|\bfail' "$log" 2>/dev/null | cut -c1-160)
  write_row "$unit" "${row[cells]}|${row[area]}|${row[wc_setup]}|${row[wc_hold]}|${row[bc_setup]}|${row[bc_hold]}|${row[routed]}|${row[drc]}|${row[equivalence]}|$(($(date +%s) - start))|fail at $stage: ${first:-see $log}"
  echo "pnr: $unit fails at $stage: ${first:-see $log}" >&2
}

run_unit() {
  local unit=$1
  local dir="$build/pnr/$unit"
  local synth="$dir/synth"
  local flow="$dir/flow"
  local equivalence="$dir/eq"
  local sources="$dir/src"
  local top=$unit
  local files=$rtl_files
  declare -gA row=([cells]=- [area]=- [wc_setup]=- [wc_hold]=- [bc_setup]=- [bc_hold]=- [routed]=- [drc]=- [equivalence]=-)
  start=$(date +%s)

  rm -rf "$dir"
  mkdir -p "$synth" "$flow" "$sources/syn"

  # synthesis and the reference read one copy of the sources, taken at the start
  cp -r rtl "$sources/"
  cp -r syn/wrappers "$sources/syn/"

  # a unit with ports of parameterized interfaces is laid out inside its wrapper with flat ports
  if [ -f "syn/wrappers/${unit}_flat.sv" ]; then
    top=${unit}_flat
    files="files.f"
    printf '%s\n' "-f $rtl_files" "syn/wrappers/$top.sv" >"$sources/$files"
  fi

  # synthesis of the unit alone
  echo "pnr: $unit synthesis"
  if ! (cd "$sources" && SYNTH_PARAMETERS="${parameters[*]}" gatesyn "$repo/tools/synth.tcl" "$top" "$files" "$repo/syn/lgn_iommu.sdc" \
    "$synth" "$jobs" "${libs[@]}") >"$synth/synth.log" 2>&1; then
    fail_unit "$unit" synthesis "$synth/synth.log"
    return 1
  fi
  row[cells]=$(awk '$1 == "cells" { print $2 }' "$synth/results.txt")
  echo "pnr: $unit has ${row[cells]} cells"

  if [ "${row[cells]:-0}" -gt "$max_cells" ]; then
    write_row "$unit" "${row[cells]}|-|-|-|-|-|-|-|-|$(($(date +%s) - start))|not laid out: past $max_cells cells"
    echo "pnr: $unit not laid out, ${row[cells]} cells is past $max_cells" >&2
    return 1
  fi

  # layout on laypnr under the stock flow
  echo "pnr: $unit layout"
  if ! make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$repo/syn/config.mk" \
    PNR_UNIT="$top" \
    WORK_HOME="$flow" \
    OPENROAD_EXE="$(command -v laypnr)" \
    PNR_TOOL=laypnr \
    SYNTH_NETLIST_FILES="$synth/$top.v" \
    POST_DETAIL_ROUTE_TCL="$repo/tools/route_check.tcl" \
    NUM_CORES="$jobs" \
    >"$dir/flow.log" 2>&1; then
    local failed_log
    failed_log=$(grep -l -E '\[ERROR|^Error' "$flow"/logs/asap7/"$top"/base/*.log 2>/dev/null | head -n 1)
    fail_unit "$unit" layout "${failed_log:-$dir/flow.log}"
    return 1
  fi

  local logs="$flow/logs/asap7/$top/base"
  if grep -q "route check: every net is wired" "$logs/5_2_route.log"; then
    row[routed]=yes
  else
    row[routed]=no
  fi
  python3 syn/check_layout.py "$logs" >"$dir/layout.txt" 2>&1
  local layout_status=$?
  cat "$dir/layout.txt"
  row[drc]=$(awk '/router DRC violations/ { print $NF }' "$dir/layout.txt")
  row[area]=$(awk '/instance area/ { print $NF }' "$dir/layout.txt")
  for corner in WC BC; do
    for check in setup hold; do
      local key
      key="$(tr '[:upper:]' '[:lower:]' <<<"$corner")_$check"
      row[$key]=$(awk -v corner="$corner" -v check="$check" \
        '$2 == "corner" && $3 == corner && $4 == check { print $6 }' "$dir/layout.txt")
      row[$key]=${row[$key]:--}
    done
  done

  # routed netlist against the unit's RTL
  echo "pnr: $unit equivalence"
  mkdir -p "$equivalence/in"
  local lib_words=()
  for lib in "${libs[@]}"; do
    lib_words+=(--lib "$lib")
  done
  if ! (cd "$sources" && gatesyn ref --top "$top" "${parameter_words[@]}" "${lib_words[@]}" -D LGN_ASAP7_MACROS -D LGN_ASAP7_CELLS \
    --findings "$equivalence/in/ref.found" -o "$equivalence/in/ref.v" -f "$files") \
    >"$equivalence/ref.log" 2>&1; then
    row[equivalence]=error
    fail_unit "$unit" "equivalence reference" "$equivalence/ref.log"
    return 1
  fi
  cp "$flow/results/asap7/$top/base/6_final.v" "$equivalence/in/net.v"
  cp -r "$synth/stages" "$equivalence/in/stages"

  local dont_care=""
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$equivalence/in/ref.found"; then
    dont_care="golden_x: dont_care"
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ["
    printf "'%s', " "${libs[@]::${#libs[@]}-1}"
    printf "'%s']\n" "${libs[-1]}"
    echo "mode: replace"
    echo "${dont_care:-golden_x: free}"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: 1800"
    echo "report_json: 'report.json'"
  } >"$equivalence/job.yaml"

  local equivalence_status=0
  (cd "$equivalence" && eqcheck --config job.yaml >eqcheck.log 2>&1) || equivalence_status=$?
  grep -h "Verdict:" "$equivalence/eqcheck.log" || tail -n 5 "$equivalence/eqcheck.log"
  if [ "$equivalence_status" -eq 0 ]; then
    row[equivalence]=equal
  else
    row[equivalence]="exit $equivalence_status"
  fi

  local verdict=pass
  local reasons=()
  [ "${row[routed]}" = yes ] || reasons+=("open nets")
  [ "$layout_status" -eq 0 ] || reasons+=("$(sed -n 's/^layout: fail (\(.*\))/\1/p' "$dir/layout.txt")")
  [ "$equivalence_status" -eq 0 ] || reasons+=("equivalence exit code $equivalence_status")
  if [ ${#reasons[@]} -gt 0 ]; then
    verdict="fail: $(
      IFS=,
      echo "${reasons[*]}"
    )"
  fi
  write_row "$unit" "${row[cells]}|${row[area]}|${row[wc_setup]}|${row[wc_hold]}|${row[bc_setup]}|${row[bc_hold]}|${row[routed]}|${row[drc]}|${row[equivalence]}|$(($(date +%s) - start))|$verdict"
  echo "pnr: $unit $verdict"
  [ "$verdict" = pass ]
}

mkdir -p "$build/pnr"
status=0
for unit in $units; do
  run_unit "$unit" || status=1
done

# summary of every unit run so far, smallest first
{
  printf '%-16s %8s %9s %9s %9s %9s %9s %6s %4s %11s %6s  %s\n' \
    unit cells area wc_setup wc_hold bc_setup bc_hold routed drc equivalence wall_s result
  for row_file in "$build"/pnr/*/row.txt; do
    [ -f "$row_file" ] || continue
    printf '%s|%s\n' "$(basename "$(dirname "$row_file")")" "$(cat "$row_file")"
  done | sort -t'|' -k2,2n |
    awk -F'|' '{ printf "%-16s %8s %9s %9s %9s %9s %9s %6s %4s %11s %6s  %s\n", $1, $2, $3, $4, $5, $6, $7, $8, $9, $10, $11, $12 }'
} >"$summary"
cat "$summary"

if [ "$status" -ne 0 ]; then
  echo "pnr: fail"
  exit 1
fi
echo "pnr: pass"
