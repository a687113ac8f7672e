#!/usr/bin/env python3
# Coverage report

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
CHECKERS = re.compile(r"(^|/)rtl/(common/)?chk/")


def read_reasons(path, fields):
    rows = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if text.strip() and not text.lstrip().startswith("#"):
            row = [field.strip() for field in text.split(" | ")]
            if len(row) != fields or not row[-1]:
                sys.exit(f"error: {path}:{number}: expected {fields} fields, the last a reason")
            rows.append(row)
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def rtl_name(path):
    path = path[path.find("rtl/"):] if "rtl/" in path else path
    return path if path.startswith("rtl/") and not CHECKERS.search(path) else None


# Lines and branches of the shipped RTL, less the exclusions
def lines_and_branches(info, target, out):
    exclusions = read_reasons(HERE / "exclusions", 3)
    errors, excluded = [], defaultdict(set)
    for file, pattern, _ in exclusions:
        source = Path(file).read_text().splitlines() if Path(file).is_file() else []
        numbers = {n for n, text in enumerate(source, 1) if re.search(pattern, text)}
        if not numbers:
            errors.append(f"exclusion matches no line: {file} | {pattern}")
        excluded[file] |= numbers

    lines, branches, file = defaultdict(dict), defaultdict(dict), None
    for text in Path(info).read_text().splitlines():
        kind, _, value = text.partition(":")
        if kind == "SF":
            file = rtl_name(value)
        elif file and kind in ("DA", "BRDA"):
            fields = value.split(",")
            if int(fields[0]) in excluded[file]:
                continue
            table, key = (lines, fields[0]) if kind == "DA" else (branches, tuple(fields[:3]))
            count = 0 if fields[-1] == "-" else int(fields[-1])
            table[file][key] = table[file].get(key, 0) + count

    # Tabulate per file
    table = [f"{'file':<40} {'lines':>19} {'branches':>19}"]
    totals, missed = [0, 0, 0, 0], []
    for file in sorted(set(lines) | set(branches)):
        counts = [sum(1 for count in lines[file].values() if count), len(lines[file]),
                  sum(1 for count in branches[file].values() if count), len(branches[file])]
        totals = [total + count for total, count in zip(totals, counts)]
        table.append(f"{file:<40} {row(*counts)}")
        numbers = sorted(int(number) for number, count in lines[file].items() if not count)
        if numbers:
            missed.append(f"{file}: {' '.join(map(str, numbers))}")
    table.append(f"{'total':<40} {row(*totals)}")
    (out / "summary.txt").write_text("\n".join(table) + "\n")
    (out / "uncovered_lines.txt").write_text("\n".join(missed) + "\n")
    print("\n".join(table))

    if not totals[1] or not totals[3]:
        errors.append("no RTL lines or branches in the coverage data")
    elif percent(totals[0], totals[1]) < target or percent(totals[2], totals[3]) < target:
        errors.append(f"RTL lines or branches below {target}%")
    return errors


def row(lines_hit, lines, branches_hit, branches):
    return (f"{lines_hit:>6}/{lines:<5} {percent(lines_hit, lines):5.1f}% "
            f"{branches_hit:>6}/{branches:<5} {percent(branches_hit, branches):5.1f}%")


# Every item not hit has a reason, and every reason names an item not hit
def items(title, counts, reasons_file, out_file):
    reasons = read_reasons(reasons_file, 2)
    missed = sorted(name for name, count in counts.items() if not count)
    out_file.write_text("".join(f"{'hit' if counts[name] else 'not-hit'} {name} {counts[name]}\n"
                                for name in sorted(counts)))
    print(f"{title}: {len(counts) - len(missed)} hit, {len(missed)} not hit ({out_file})")
    errors = [] if counts else [f"no {title} in the coverage data"]
    for name in missed:
        reason = next((reason for pattern, reason in reasons if re.search(pattern, name)), None)
        print(f"  not hit: {name}: {reason or 'NO REASON GIVEN'}")
        if reason is None:
            errors.append(f"{title}: {name} not hit and has no reason")
    for pattern, _ in reasons:
        hit = [name for name in counts if counts[name] and re.search(pattern, name)]
        if hit:
            errors.append(f"{title}: reason given for {hit[0]}, which is hit")
        elif not any(re.search(pattern, name) for name in missed):
            errors.append(f"{title}: reason matches nothing: {pattern}")
    return errors


def main():
    parser = argparse.ArgumentParser(description="Check merged coverage against the targets")
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--info", required=True, help="the same data as lcov info")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()
    out = Path(arguments.out)
    errors = lines_and_branches(arguments.info, arguments.target, out)

    # Count checker cover points and covergroup bins
    points, bins = defaultdict(int), defaultdict(int)
    for text in Path(arguments.data).read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        count = int(match.group(2))
        file = fields.get("f", "")
        if fields.get("t") == "user" and CHECKERS.search(file):
            file = file[file.find("rtl/"):]
            source = Path(file).read_text().splitlines()[int(fields["l"]) - 1].strip()
            points[f"{file}:{fields['l']} {source}"] += count
        elif fields.get("t") == "covergroup":
            bins[fields["h"]] += count

    errors += items("cover points", points, HERE / "cover_points", out / "cover_points.txt")
    errors += items("functional bins", bins, HERE / "bins", out / "bins.txt")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
