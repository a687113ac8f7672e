#!/usr/bin/env python3
# Coverage report

import re
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
CHECKERS = re.compile(r"(^|/)rtl/(common/)?chk/")


def reasons(name, fields):
    rows = [[field.strip() for field in text.split(" | ")]
            for text in (HERE / name).read_text().splitlines()
            if text.strip() and not text.lstrip().startswith("#")]
    for row in rows:
        if len(row) != fields or not row[-1]:
            sys.exit(f"error: {name}: expected {fields} fields, the last a reason: {row}")
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Lines and branches of the shipped RTL, less the excluded lines
def lines_and_branches(info, target, out):
    errors, excluded = [], defaultdict(set)
    for file, pattern, _ in reasons("exclusions", 3):
        source = Path(file).read_text().splitlines() if Path(file).is_file() else []
        numbers = {n for n, text in enumerate(source, 1) if re.search(pattern, text)}
        excluded[file] |= numbers
        if not numbers:
            errors.append(f"exclusion matches no line: {file} | {pattern}")

    counts, file = defaultdict(dict), None
    for kind, _, value in (text.partition(":") for text in Path(info).read_text().splitlines()):
        fields = value.split(",")
        if kind == "SF":
            match = re.search(r"(^|/)(rtl/.*)", value)
            file = match.group(2) if match and not CHECKERS.search(value) else None
        elif file and kind in ("DA", "BRDA") and int(fields[0]) not in excluded[file]:
            key = (kind, *fields[:-1])
            counts[file][key] = counts[file].get(key, 0) + int(fields[-1].replace("-", "0"))

    # Tabulate per file and in total
    table, totals = [], defaultdict(int)
    for file in sorted(counts):
        row = [file]
        for name, kind in (("lines", "DA"), ("branches", "BRDA")):
            points = [count for key, count in counts[file].items() if key[0] == kind]
            hit = sum(1 for count in points if count)
            totals[kind, "hit"] += hit
            totals[kind] += len(points)
            row.append(f"{name} {hit}/{len(points)} {percent(hit, len(points)):.1f}%")
        missed = sorted({int(key[1]) for key, count in counts[file].items()
                         if key[0] == "DA" and not count})
        table.append(", ".join(row) + (f", lines not hit: {' '.join(map(str, missed))}"
                                       if missed else ""))
    total = [f"{name} {totals[kind, 'hit']}/{totals[kind]} "
             f"{percent(totals[kind, 'hit'], totals[kind]):.1f}%"
             for name, kind in (("lines", "DA"), ("branches", "BRDA"))]
    (out / "summary.txt").write_text("\n".join(table + ["total, " + ", ".join(total)]) + "\n")
    print(f"RTL: {', '.join(total)} in {len(counts)} files ({out / 'summary.txt'})")

    if not totals["DA"] or not totals["BRDA"]:
        errors.append("no RTL lines or branches in the coverage data")
    elif min(percent(totals[kind, "hit"], totals[kind]) for kind in ("DA", "BRDA")) < target:
        errors.append(f"RTL lines or branches below {target}%")
    return errors


# Every item not hit has a reason, and every reason names an item not hit
def items(title, counts, name, out_file):
    rows = reasons(name, 2)
    missed = sorted(item for item, count in counts.items() if not count)
    out_file.write_text("".join(f"{'hit' if counts[item] else 'not-hit'} {item} {counts[item]}\n"
                                for item in sorted(counts)))
    print(f"{title}: {len(counts) - len(missed)} hit, {len(missed)} not hit ({out_file})")
    errors = [] if counts else [f"no {title} in the coverage data"]
    for item in missed:
        reason = next((reason for pattern, reason in rows if re.search(pattern, item)), None)
        print(f"  not hit: {item}: {reason or 'NO REASON GIVEN'}")
        if reason is None:
            errors.append(f"{title}: {item} not hit and has no reason")
    for pattern, _ in rows:
        hit = [item for item in counts if counts[item] and re.search(pattern, item)]
        if hit:
            errors.append(f"{title}: reason given for {hit[0]}, which is hit")
        elif not any(re.search(pattern, item) for item in missed):
            errors.append(f"{title}: reason matches nothing: {pattern}")
    return errors


def main(data, info, target, out):
    out = Path(out)
    errors = lines_and_branches(info, float(target), out)

    # Sum checker cover points and covergroup bins over their instances
    points, bins = defaultdict(int), defaultdict(int)
    for match in re.finditer(r"^C '(.*)' (\d+)$", Path(data).read_text(errors="replace"), re.M):
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        file = fields.get("f", "")
        if fields.get("t") == "user" and CHECKERS.search(file):
            file = file[file.find("rtl/"):]
            source = Path(file).read_text().splitlines()[int(fields["l"]) - 1].strip()
            points[f"{file}:{fields['l']} {source}"] += int(match.group(2))
        elif fields.get("t") == "covergroup":
            bins[fields["h"]] += int(match.group(2))

    errors += items("cover points", points, "cover_points", out / "cover_points.txt")
    errors += items("functional bins", bins, "bins", out / "bins.txt")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    if len(sys.argv) != 5:
        sys.exit("usage: report.py MERGED.dat MERGED.info TARGET_PERCENT OUT_DIR")
    sys.exit(main(*sys.argv[1:]))
