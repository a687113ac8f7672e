#!/usr/bin/env bash
# Routed netlist against RTL on eqcheck
set -euo pipefail

usage() {
  echo "usage: $0 --top TOP --filelist FILE.f --netlist NET.v --stages DIR --out DIR [--budget S]" >&2
  echo "       EQ_CELL_LIBS and EQ_MACRO_LIBS name the Liberty files" >&2
  exit 2
}

top=""
filelist=""
netlist=""
stages=""
out=""
budget=1800
while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --filelist) filelist=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --stages) stages=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --budget) budget=$2; shift 2 ;;
    *) usage ;;
  esac
done
[[ -n $top && -n $filelist && -n $netlist && -n $stages && -n $out ]] || usage

export TMPDIR=/tmp

# Check the inputs
for tool in gatesyn eqcheck; do
  if ! command -v $tool >/dev/null; then
    echo "eqcheck: $tool is not on PATH" >&2
    exit 1
  fi
done
for input in "$filelist" "$netlist" $EQ_CELL_LIBS $EQ_MACRO_LIBS; do
  if [[ ! -f $input ]]; then
    echo "eqcheck: missing input $input" >&2
    exit 1
  fi
done
if [[ ! -f $stages/ladder.txt ]]; then
  echo "eqcheck: $stages holds no synthesis stages" >&2
  exit 1
fi

# The checker refuses linked paths and inputs beside the job, so copy them one folder below
filelist=$(realpath "$filelist")
netlist=$(realpath "$netlist")
stages=$(realpath "$stages")
mkdir -p "$out"
out=$(realpath "$out")
rm -rf "$out/in" "$out/job.yaml" "$out/report.json" "$out/eqcheck.log"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# Write the reference from the RTL
echo "eqcheck: reference of $top from $filelist"
library_options=()
for library in $EQ_CELL_LIBS $EQ_MACRO_LIBS; do
  library_options+=(--lib "$library")
done
gatesyn ref --top "$top" "${library_options[@]}" --ignore-assertions -o "$out/in/ref.v" \
  --findings "$out/findings.txt" -f "$filelist" >"$out/ref.log" 2>&1 ||
  { tail -n 20 "$out/ref.log"; echo "eqcheck: FAIL $top, no reference"; exit 1; }

# Let an x of the RTL take any value only where the findings name one
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$out/findings.txt"; then
  golden_x=dont_care
  echo "eqcheck: the RTL leaves values open, golden_x: dont_care"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$out/findings.txt" | head -n 10 | sed 's/^/  /'
fi

libraries=$(printf "'%s', " $EQ_CELL_LIBS $EQ_MACRO_LIBS)
cat >"$out/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
EOF

# Prove, where only exit 0 is a pass
echo "eqcheck: $top, routed netlist against RTL, $budget s budget, log in $out/eqcheck.log"
start=$SECONDS
set +e
(cd "$out" && eqcheck --config job.yaml) >"$out/eqcheck.log" 2>&1
status=$?
set -e
case $status in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  *) verdict="not run (exit $status)" ;;
esac
echo "$verdict" >"$out/result.txt"
echo "eqcheck: $top $verdict after $((SECONDS - start)) s"
tail -n 5 "$out/eqcheck.log" | sed 's/^/  /'
[[ $status -eq 0 ]]
