#!/bin/bash
# tools/equiv_unit.sh FOLDER UNIT FILELIST NETLIST [NETLIST_TOP [HINTS]]
# proves a unit's netlist equal to its RTL in the configuration EQUIV_CFG; NETLIST "synth" synthesizes
# the unit first and takes its stages as hints; the file list is read below EQUIV_RTL_ROOT; SYNTH_LIBS,
# SYNTH_LEFS, SYNTH_MEMORY_MAX_BITS, EQUIV_THREADS, EQUIV_WALL and EQUIV_RESET come from tools/equiv.mk
set -u

folder=$(realpath -m "$1")
unit=$2
root=$(realpath "${EQUIV_RTL_ROOT:-.}")
netlist=$4
netlist_top=${5:-$unit}
hints=${6:-}
mkdir -p "$folder/out"
rm -rf "$folder/out/st" "$folder/report.json"

# file list with the paths made absolute, so that the RTL of another checkout can be read
expand_list() {
  local word
  local next_is_list=0
  for word in $(sed -e 's|//.*||' "$1"); do
    if [ $next_is_list = 1 ]; then
      expand_list "$root/$word"
      next_is_list=0
    elif [ "$word" = -f ]; then
      next_is_list=1
    elif [[ $word == +incdir+* ]]; then
      echo "+incdir+$root/${word#+incdir+}"
    elif [[ $word == +* ]]; then
      echo "$word"
    else
      echo "$root/$word"
    fi
  done
}
files=$folder/out/files.f
expand_list "$(realpath "$3")" > "$files" || exit 5

lib_args=()
for lib in $SYNTH_LIBS; do
  lib_args+=(--lib "$lib")
done
lef_args=()
for lef in $SYNTH_LEFS; do
  lef_args+=(--lef "$lef")
done

# the unit's netlist, or a copy of the given one, one folder below where the checker runs, because it
# refuses inputs in its own folder and paths through links
start=$(date +%s)
if [ "$netlist" = synth ]; then
  gatesyn --top "$unit" -G "Cfg=$EQUIV_CFG" "${lib_args[@]}" "${lef_args[@]}" --threads "$EQUIV_THREADS" \
    --mem-max-bits "$SYNTH_MEMORY_MAX_BITS" --same-polarity --stages "$folder/out/st" -o "$folder/out/net.v" \
    -f "$files" > "$folder/synth.log" 2>&1 || { tail -n 30 "$folder/synth.log"; exit 5; }
  hints=out/st
else
  cp "$(realpath "$netlist")" "$folder/out/net.v" || exit 5
  if [ -n "$hints" ]; then
    cp -r "$(realpath "$hints")" "$folder/out/st" || exit 5
    hints=out/st
  fi
fi
echo "netlist ready after $(( $(date +%s) - start )) s"

gatesyn ref --top "$unit" -G "Cfg=$EQUIV_CFG" "${lib_args[@]}" --threads "$EQUIV_THREADS" \
  --findings "$folder/out/ref.findings" -o "$folder/out/ref.v" -f "$files" > "$folder/ref.log" 2>&1 \
  || { tail -n 30 "$folder/ref.log"; exit 5; }
cd "$folder" || exit 5

# an x of the reference may take any value only where the findings name one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' out/ref.findings; then
  golden_x=dont_care
  echo "reference findings that set golden_x to dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case)\b' out/ref.findings | head -n 20
fi

libraries=$(printf "'%s', " $SYNTH_LIBS)
{
  echo "input_paths:"
  echo "  - ['out/ref.v', 'out/ref.v.boxes']"
  echo "  - ['out/net.v', 'out/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$netlist_top'"
  echo "liberty_files: [${libraries%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  if [ -n "${EQUIV_RESET:-}" ]; then
    echo "reset: {$EQUIV_RESET}"
    echo "reset_cycles: ${EQUIV_RESET_CYCLES:-2}"
  fi
  if [ -n "$hints" ]; then
    echo "hints: ['$hints']"
  fi
  echo "threads: $EQUIV_THREADS"
  echo "budget_wall_s: $EQUIV_WALL"
  echo "report_json: 'report.json'"
} > job.yaml

eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
tail -n 6 eqcheck.log
echo "eqcheck exit $status after $(( $(date +%s) - start )) s"
exit $status
