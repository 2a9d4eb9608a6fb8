#!/bin/sh
set -eu

top=$1
work=$2
netlist=$3
reference=$4
stages=$5
shift 5

# the checker refuses inputs in its own folder and paths through links, so
# every input is copied one folder below the job
rm -rf "$work"
mkdir -p "$work/in/lib"
cp "$reference" "$work/in/ref.v"
cp "$reference.boxes" "$work/in/ref.v.boxes"
cp -r "$stages" "$work/in/stages"

# physical cells have no function and no Liberty model
grep -Ev '^ *(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]* [^ ]+ \(\);$' "$netlist" > "$work/in/net.v"

libs=""
for lib in "$@"; do
  name=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" > "$work/in/lib/$name" ;;
    *) cp "$lib" "$work/in/lib/$name" ;;
  esac
  libs="$libs${libs:+, }'in/lib/$name'"
done

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 3000
threads: $(nproc)
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
eqcheck --config job.yaml
