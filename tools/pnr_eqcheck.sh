#!/usr/bin/env bash
# Proves the routed netlist of one unit's layout run equal to its RTL with eqcheck.
# usage: pnr_eqcheck.sh UNIT "NAME=VALUE.." RUN_DIR FILE_LIST "MACRO_MODELS.." LIBERTY..
set -euo pipefail

unit=$1
parameters=$2
run=$3
file_list=$4
models=$5
shift 5
libs=("$@")

nick=$(basename "$run")
netlist="$run/results/asap7/$nick/base/6_final.v"
stages="$run/synth/stages"
for input in "$netlist" "$stages" "$file_list"; do
  if [ ! -e "$input" ]; then
    echo "pnr_eqcheck: missing $input"
    exit 1
  fi
done

# eqcheck refuses inputs in its own folder, so they go one folder below
check="$(realpath "$run")/eq"
rm -rf "$check"
mkdir -p "$check/in"
cp "$netlist" "$check/in/net.v"
cp -r "$stages" "$check/in/stages"

ref_args=(--top "$unit")
for parameter in $parameters; do
  ref_args+=(-G "$parameter")
done
# macros are compared at their pins, so their models give only the ports
for model in $models; do
  ref_args+=(--blackbox "$(basename "$model" .sv)")
done
${SYNTH_REF:-gatesyn ref} "${ref_args[@]}" -o "$check/in/ref.v" --findings "$check/in/ref.found" -f "$file_list" \
  $models

# The stages name the macros but do not declare them, and eqcheck leaves out every stage that it
# cannot read, so the box declarations of the reference are added to the stages that use them.
boxes="$check/in/ref.v.boxes"
box_names=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$boxes")
if [ -n "$box_names" ]; then
  for stage in "$check/in/stages"/*.v "$check/in/stages"/*.v.gz; do
    [ -e "$stage" ] || continue
    if [[ $stage == *.gz ]]; then
      plain=${stage%.gz}
      gzip -dc "$stage" > "$plain"
    else
      plain=$stage
    fi
    if grep -q -w -F "$box_names" "$plain"; then
      grep -v '^/\*' "$boxes" >> "$plain"
    fi
    if [[ $stage == *.gz ]]; then
      gzip -f "$plain"
    fi
  done
fi

# an x, undriven net or case pragma of the reference may take any value in the netlist
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$check/in/ref.found"; then
  golden_x=dont_care
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$check/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
reset: {rst_n: 0}
reset_cycles: 2
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: 2
budget_wall_s: ${PNR_EQ_BUDGET_S:-3600}
report_json: 'report.json'
log_file: 'eq.log'
EOF

cd "$check"
${EQUIV:-eqcheck} --config job.yaml
