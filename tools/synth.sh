#!/usr/bin/env bash
# Synthesis and timing on gatesyn
set -euo pipefail

usage() {
  echo "usage: $0 --top TOP --filelist FILE.f --sdc FILE.sdc --out DIR [--threads N] [--stages DIR]" >&2
  echo "       SYNTH_LIBS and SYNTH_DONT_USE name the Liberty files and the barred cells" >&2
  exit 2
}

top=""
filelist=""
constraints=""
out=""
threads=1
stages=""
while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --filelist) filelist=$2; shift 2 ;;
    --sdc) constraints=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    --stages) stages=$2; shift 2 ;;
    *) usage ;;
  esac
done
[[ -n $top && -n $filelist && -n $constraints && -n $out ]] || usage

export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[[ $TERM == dumb ]] && export TERM=xterm

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)

# Check the inputs
if ! command -v gatesyn >/dev/null; then
  echo "synth: gatesyn is not on PATH" >&2
  exit 1
fi
if [[ -z ${SYNTH_LIBS:-} ]]; then
  echo "synth: SYNTH_LIBS names no Liberty file" >&2
  exit 1
fi
for input in "$filelist" "$constraints" $SYNTH_LIBS; do
  if [[ ! -f $input ]]; then
    echo "synth: missing input $input" >&2
    exit 1
  fi
done

mkdir -p "$out"
record="$out/$top.run.json"
log="$out/$top.log"
summary="$out/summary.txt"
rm -f "$record" "$summary" "$out"/*.txt "$out/$top.v"

# Run synthesis, showing its notes as they come
echo "synth: $top from $filelist with $constraints, $threads threads, log in $log"
start=$SECONDS
set +e
gatesyn --run-record "$record" "$script_dir/synth.tcl" "$top" "$filelist" "$constraints" \
  "$out" "$threads" "$stages" 2>&1 | tee "$log" |
  grep --line-buffered -E '^(ERROR|Warning|Note: \[(FLOW|BASE-010))'
status=${PIPESTATUS[0]}
set -e
elapsed=$((SECONDS - start))
echo "synth: gatesyn exited $status after $elapsed s"

# Read the run record, the log and the reports into the summary
python3 - "$top" "$out" "$record" "$log" "$status" "$elapsed" >"$summary.tmp" <<'PYTHON'
import json
import re
import sys
from collections import defaultdict

top, out, record_path, log_path, status, elapsed = sys.argv[1:7]
status = int(status)


def fail(message):
    print(f"synth: FAIL {top}: {message}", file=sys.stderr)
    sys.exit(1)


def read(name):
    try:
        with open(f"{out}/{name}") as handle:
            return handle.read()
    except OSError as error:
        fail(f"missing report: {error}")


# Verdict of the run
try:
    with open(record_path) as handle:
        record = json.load(handle)
except (OSError, ValueError) as error:
    fail(f"unreadable run record {record_path}: {error}")
if record.get("exit_code") != status:
    fail(f"run record says exit {record.get('exit_code')}, the run exited {status}")
if record.get("end") != "pass" or status != 0:
    reasons = "; ".join(
        f"{reason.get('code', '')} {reason.get('detail', '')}".strip()
        for reason in record.get("reasons", [])
    )
    fail(f"end {record.get('end')}, exit {status}: {reasons or record.get('native', '')}")
with open(log_path) as handle:
    log = handle.read()

# A clock out of reach is relaxed by the tool, so every figure after it is void
if "[FLOW-042]" in log:
    line = next(line for line in log.splitlines() if "[FLOW-042]" in line)
    fail(f"the clock was relaxed, mend the path of FLOW-046 first: {line}")

estimate = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                     r"the clock of ([\d.]+) ps is (met with|missed by) ([\d.]+) ps", log)
if not estimate:
    fail("no FLOW-040 line with cells, area and slack in the log")
estimate_slack = float(estimate.group(6)) * (1 if estimate.group(5) == "met with" else -1)
latest = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?);", log)

results = {}
for line in read("results.txt").splitlines():
    match = re.match(r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (.+)$",
                     line)
    if match:
        results[match.group(1)] = match.group(2)
for key in ("cells", "registers", "area", "worst slack", "total negative slack", "peak memory"):
    if key not in results:
        fail(f"results report lacks '{key}'")


def unit_of(name):
    match = re.match(r"((?:g_\w+\[\d+\]\.)?u_\w+)\.", name)
    return match.group(1) if match else "(top)"


def paths_of(text):
    """Endpoint, startpoint, slack and depth of each full path report."""
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        head = re.match(r"Endpoint (\S+), slack (\S+)\nStartpoint (\S+),", block)
        if not head:
            continue
        arcs = len(re.findall(r" -> \S+ \(", block))
        # The launch of a register or macro is no logic level
        depth = arcs - (1 if "/" in head.group(3) else 0)
        paths.append((head.group(1), head.group(3), float(head.group(2)), depth))
    return paths


worst = paths_of(read("worst_paths.txt"))
if results["worst slack"] != "none" and not worst:
    fail("worst path report does not parse")

ends = []
for line in read("failing_ends.txt").splitlines():
    match = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)$", line)
    if match:
        ends.append((match.group(1), match.group(3), float(match.group(2))))
    elif line.strip() and not (line.strip() == "no path is found" and not ends):
        fail(f"failing endpoint report does not parse: {line}")
if float(results["worst slack"] if results["worst slack"] != "none" else 0) < 0 and not ends:
    fail("negative worst slack but no failing endpoint listed")


def family(name):
    return re.sub(r"\[\d+\]", "[*]", re.sub(r"\$_\w+/\w+$", "", name))


units = defaultdict(lambda: [0.0, 0.0, 0])
groups = defaultdict(lambda: [0.0, 0])
for end, start, slack in ends:
    entry = units[unit_of(end)]
    entry[0] = min(entry[0], slack)
    entry[1] += slack
    entry[2] += 1
    group = groups[(family(start), family(end))]
    group[0] = min(group[0], slack)
    group[1] += 1
depths = {(family(start), family(end)): depth
          for end, start, _, depth in paths_of(read("family_paths.txt"))}

boxes = read("boxes.txt").split("\n")
macros = defaultdict(int)
unmapped = []
for line in boxes:
    words = line.split()
    if len(words) == 3 and words[0] == "macro":
        macros[words[2]] += 1
    elif len(words) == 3 and words[0] == "unmapped":
        unmapped.append(f"{words[1]} ({words[2]})")

# Summary
print(f"Synthesis of {top}")
print()
print(f"run time {elapsed} s, cpu {results.get('cpu', '?')}, peak memory {results['peak memory']}")
print(f"cells {results['cells']}, registers {results['registers']}, "
      f"area {results['area']} um2")
print("macros " + (", ".join(f"{name} x{count}" for name, count in sorted(macros.items()))
                   or "none"))
print("unmapped " + (", ".join(unmapped) if unmapped else "none"))
print()
print(f"estimate with layout wires, clock tree and port buffers: slack {estimate_slack:.0f} ps "
      f"at {estimate.group(4)} ps ({'met' if estimate_slack >= 0 else 'MISSED'})")
if latest:
    print(f"  latest path {latest.group(1)} -> {latest.group(2)}")
print(f"netlist timing with ideal clock and fan-out wires, before repair: "
      f"WNS {results['worst slack']} ps, TNS {results['total negative slack']} ps, "
      f"{len(ends)} failing endpoints")
print()
print("Failing endpoints by unit")
print(f"{'unit':<24} {'WNS ps':>10} {'TNS ps':>14} {'endpoints':>10}")
for unit, (unit_worst, unit_total, count) in sorted(units.items(), key=lambda item: item[1][0]):
    print(f"{unit:<24} {unit_worst:>10.1f} {unit_total:>14.1f} {count:>10}")
if not units:
    print("none")
print()
print("Worst paths")
print(f"{'slack ps':>9} {'depth':>5}  startpoint -> endpoint")
for end, start, slack, depth in worst:
    print(f"{slack:>9.1f} {depth:>5}  {start} -> {end}")
print()
print("Failing path families, indexes dropped, worst first")
print(f"{'slack ps':>9} {'depth':>5} {'ends':>6}  startpoint -> endpoint")
for (start, end), (slack, count) in sorted(groups.items(), key=lambda item: item[1][0]):
    depth = depths.get((start, end))
    print(f"{slack:>9.1f} {depth if depth is not None else '-':>5} {count:>6}  {start} -> {end}")
if not groups:
    print("none")
PYTHON
mv "$summary.tmp" "$summary"
cat "$summary"
echo "synth: PASS $top (summary in $summary)"
