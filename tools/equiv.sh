#!/bin/bash
# usage: equiv.sh TOP WORK ROUTED SYNTHESIZED STAGES FILELIST "UNITS" "PARAMS" LIBS..
# run from the folder that FILELIST's paths start from
set -eu
export LC_ALL=C

top=$1
work=$(realpath -m "$2")
routed=$3
netlist=$4
stages=$5
files=$6
units=" $7 "
params=$8
shift 8

rm -rf "$work"
mkdir -p "$work/lib" "$work/ref" "$work/net" "$work/job"

# libraries, unpacked once
ram_libs=()
lib_names=()
for lib in "$@"; do
  name=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" >"$work/lib/$name" ;;
    *) cp "$lib" "$work/lib/$name" ;;
  esac
  lib_names+=("$name")
  case "$name" in
    fakeram* | fakeregfile*) ram_libs+=(--lib "$work/lib/$name") ;;
  esac
done

cp "$netlist" "$work/net/full.v"

base_of() {
  sed -E 's/(__[0-9a-f]+|\$v?[0-9]+)$//' <<<"$1"
}

# text of one module of the netlist
module_text() {
  awk -v name="$1" '
    $1 == "module" && ($2 == name || index($2, name "(") == 1) { on = 1 }
    on { print }
    on && $1 == "endmodule" { exit }
  ' "$work/net/full.v"
}

# instances of kept units in a module text: type and name
unit_instances() {
  awk -v units="$units" '
    /^  [^ ]+ [^ ].* \($/ || /^  [^ ]+ [^ ]+ \($/ {
      type = $1
      base = type
      sub(/(__[0-9a-f]+|\$v?[0-9]+)$/, "", base)
      if (index(units, " " base " ") > 0) print type, $2
    }
  ' "$1"
}

# parameters of a box of the reference, from the comment that names it
box_params() {
  sed -n -E "s|^// $1: [^ ]+ #\((.*)\)$|\1|p" "$2" | tr ',' '\n' | sed -n -E \
    "s/^ *\.([A-Za-z_0-9]+)\(32'sh([0-9a-fA-F]+)\)$/\1 \2/p" | while read -r key value; do
    printf -- '-G%s=%d ' "$key" $((16#$value))
  done
}

summary="$work/summary.txt"
: >"$summary"
failed=0
declare -A seen
queue=("$top|$top|$params")

while [ ${#queue[@]} -gt 0 ]; do
  entry=${queue[0]}
  queue=("${queue[@]:1}")
  IFS='|' read -r module name module_params <<<"$entry"
  if [ -n "${seen[$name]:-}" ]; then
    continue
  fi
  seen[$name]=1

  job="$work/job/$name"
  mkdir -p "$job/in/lib"
  module_text "$name" >"$job/module.v"
  if [ ! -s "$job/module.v" ]; then
    echo "$module ($name): not in the netlist" | tee -a "$summary"
    failed=1
    continue
  fi

  # kept units below this one are boxes on both sides
  unit_instances "$job/module.v" >"$job/children.txt"
  boxes=()
  for child in $(awk '{print $1}' "$job/children.txt" | sort -u); do
    boxes+=(--blackbox "$(base_of "$child")")
  done
  # shellcheck disable=SC2086
  if ! gatesyn ref --top "$module" -f "$files" $module_params "${ram_libs[@]}" "${boxes[@]}" \
    --boxes-by-parameters -o "$job/in/ref.v" >"$job/ref.log" 2>&1; then
    echo "$module ($name): no reference, see $job/ref.log" | tee -a "$summary"
    failed=1
    continue
  fi

  # box names of the reference by instance, so the netlist's variants can take them
  unit_instances "$job/in/ref.v" | awk '{print $2, $1}' | sort >"$job/ref_types.txt"
  awk '{print $2, $1}' "$job/children.txt" | sort >"$job/net_types.txt"
  join "$job/net_types.txt" "$job/ref_types.txt" >"$job/types.txt"
  if [ "$(wc -l <"$job/types.txt")" -ne "$(wc -l <"$job/net_types.txt")" ] ||
    [ "$(wc -l <"$job/types.txt")" -ne "$(wc -l <"$job/ref_types.txt")" ]; then
    echo "$module ($name): its units differ from the reference's" | tee -a "$summary"
    failed=1
    continue
  fi
  if [ "$(awk '{print $2, $3}' "$job/types.txt" | sort -u | awk '{print $1}' | uniq -d | wc -l)" -ne 0 ]; then
    echo "$module ($name): one netlist variant stands for several of the reference" | tee -a "$summary"
    failed=1
    continue
  fi
  awk 'FILENAME == ARGV[1] { type[$1] = $3; next }
       /^  [^ ]+ [^ ].* \($/ && ($2 in type) { sub(/^  [^ ]+ /, "  " type[$2] " ") }
       { print }' "$job/types.txt" "$job/module.v" >"$job/in/net.v"

  for child in $(awk '{print $2 "|" $3}' "$job/types.txt" | sort -u); do
    IFS='|' read -r net_type ref_type <<<"$child"
    queue+=("$(base_of "$net_type")|$net_type|$(box_params "$ref_type" "$job/in/ref.v.boxes")")
  done

  libs=""
  for lib in "${lib_names[@]}"; do
    ln "$work/lib/$lib" "$job/in/lib/$lib"
    libs="$libs${libs:+, }'in/lib/$lib'"
  done
  clock=""
  if grep -q -E '^ *input +clk *;' "$job/module.v"; then
    clock="clock: ['clk']"
  fi
  cp -r "$stages" "$job/in/stages"

  cat >"$job/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$name'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
$clock
hints: ['in/stages']
budget_wall_s: ${EQ_BUDGET:-3600}
threads: ${EQ_THREADS:-3}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

  start=$(date +%s)
  set +e
  (cd "$job" && eqcheck --config job.yaml >run.log 2>&1)
  code=$?
  set -e
  seconds=$(($(date +%s) - start))
  case $code in
    0) verdict="equivalent" ;;
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    *) verdict="not run" ;;
  esac
  echo "$module ($name) $module_params: $verdict, exit $code, ${seconds} s" | tee -a "$summary"
  if [ $code -ne 0 ]; then
    failed=1
  fi
done

# The router adds ports to the units when it removes and inserts buffers across their borders,
# so the routed netlist is proved flat, register by register, against the synthesized one.
job="$work/job/routed"
mkdir -p "$job/in/lib"
cp "$netlist" "$job/in/synth.v"
# physical cells have no function and no liberty model
grep -Ev '^ *(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]* [^ ]+ \(\);$' "$routed" >"$job/in/routed.v"
libs=""
for lib in "${lib_names[@]}"; do
  ln "$work/lib/$lib" "$job/in/lib/$lib"
  libs="$libs${libs:+, }'in/lib/$lib'"
done
cat >"$job/job.yaml" <<JOB
input_paths:
  - ['in/synth.v']
  - ['in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
registers: paired
clock: ['clk']
budget_wall_s: ${EQ_BUDGET:-3600}
threads: ${EQ_THREADS:-3}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
start=$(date +%s)
set +e
(cd "$job" && eqcheck --config job.yaml >run.log 2>&1)
code=$?
set -e
seconds=$(($(date +%s) - start))
case $code in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  *) verdict="not run" ;;
esac
echo "routed $top against the synthesized netlist: $verdict, exit $code, ${seconds} s" | tee -a "$summary"
if [ $code -ne 0 ]; then
  failed=1
fi

echo "checks: $(wc -l <"$summary"), failed: $(grep -vc ': equivalent, exit 0,' "$summary" || true)"
exit $failed
