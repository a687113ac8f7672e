#!/usr/bin/env bash
# Elaboration check on the gatesyn front end
set -euo pipefail

top=""
filelist=""
macros=""
out=""
blackboxes=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --filelist) filelist=$2; shift 2 ;;
    --macros) macros=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --blackbox) blackboxes+=(--blackbox "$2"); shift 2 ;;
    *) echo "elab: unknown option $1" >&2; exit 2 ;;
  esac
done
if [[ -z $top || -z $filelist || -z $macros || -z $out ]]; then
  echo "usage: $0 --top TOP --filelist FILE.f --macros MACROS.f --out DIR [--blackbox MODULE]..." >&2
  exit 2
fi

export TMPDIR=/tmp
[[ ${TERM:-dumb} == dumb ]] && export TERM=xterm
command -v gatesyn >/dev/null || { echo "elab: gatesyn is not on PATH" >&2; exit 1; }
for input in "$filelist" "$macros"; do
  [[ -f $input ]] || { echo "elab: missing file list $input" >&2; exit 1; }
done

# Read the macro models but do not judge them
ours=()
while read -r model; do
  [[ -z $model || $model == \#* || $model == //* ]] || ours+=(--ours "$model")
done <"$macros"

mkdir -p "$out"
record="$out/$top.run.json"
log="$out/$top.log"
rm -f "$record"
echo "elab: $top from $filelist"
status=0
gatesyn --run-record "$record" lint --top "$top" --rules chip --no-latches \
  "${blackboxes[@]}" "${ours[@]}" -f "$filelist" >"$log" 2>&1 || status=$?
cat "$log"

# Take the verdict from the run record, where a record that does not parse fails
verdict=$(python3 - "$record" "$status" 2>&1 <<'PYTHON'
import json
import sys

try:
    record = json.load(open(sys.argv[1]))
except (OSError, ValueError) as error:
    sys.exit(f"unreadable run record: {error}")
status, end, code = int(sys.argv[2]), record.get("end"), record.get("exit_code")
reasons = [f"{reason.get('code', '')} {reason.get('detail', '')}".strip()
           for reason in record.get("reasons", [])]
rules = {check.get("name"): check.get("state") for check in record.get("checks", [])}
if code != status:
    print(f"run record says exit {code}, the run exited {status}")
elif end != "pass" or status:
    print(f"end {end}, exit {status}: {'; '.join(reasons) or record.get('native', '')}")
elif rules.get("lint_rules") != "pass":
    print(f"lint rules state {rules.get('lint_rules')}")
else:
    print("pass")
PYTHON
) || true

# Fail on warnings too, because each marks text that synthesis and simulation may read apart
warnings=$(grep -c '^Warning:' "$log" || true)
if [[ $verdict != pass ]]; then
  echo "elab: FAIL $top: $verdict" >&2
  exit 1
elif [[ $warnings -gt 0 ]]; then
  echo "elab: FAIL $top: $warnings warnings" >&2
  exit 1
fi
echo "elab: PASS $top"
