#!/usr/bin/env python3
"""Layout sign-off check of one unit"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

TIMING = re.compile(
    r"timing (\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+) failing (\d+) from (\S+) to (\S+)$")
NO_PATHS = re.compile(r"timing (\w+) (setup|hold) no_paths$")
NETS = re.compile(r"nets (\d+) unrouted (\d+)$")
CELLS = re.compile(r"cells (\d+) area ([\d.]+)$")
UNROUTED_NET = re.compile(r"unrouted_net \S+$")
DRC_ENTRY = re.compile(r"\s*violation type: ")
DRC_DETAIL = re.compile(r"\s*(srcs:|bbox = |congestion information|comment:)")


class CheckError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    figures = {"timing": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := TIMING.match(line):
            corner, check = match.group(1), match.group(2)
            figures["timing"][(corner, check)] = {
                "wns": float(match.group(3)),
                "tns": float(match.group(4)),
                "failing": int(match.group(5)),
                "start": match.group(6),
                "end": match.group(7),
            }
        elif match := NO_PATHS.match(line):
            raise CheckError(f"{path}:{number}: no timed path at {match.group(1)} {match.group(2)}")
        elif match := NETS.match(line):
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        elif match := CELLS.match(line):
            figures["cells"] = int(match.group(1))
            figures["area"] = float(match.group(2))
        elif UNROUTED_NET.match(line):
            continue
        else:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["timing"]:
                raise CheckError(f"{path} lacks the {check} figures of corner {corner}")
    for key in ("nets", "cells"):
        if key not in figures:
            raise CheckError(f"{path} lacks the '{key}' line")
    return figures


def count_drc(path, metrics_path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_ENTRY.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    if not metrics_path.is_file():
        raise CheckError(f"missing report {metrics_path}")
    try:
        metrics = json.loads(metrics_path.read_text())
    except ValueError as error:
        raise CheckError(f"{metrics_path} does not parse: {error}") from error
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise CheckError(f"{metrics_path} lacks '{key}'")
    if int(metrics[key]) != count:
        raise CheckError(f"{metrics_path} gives {metrics[key]} violations, {path} lists {count}")
    return count


def read_equivalence(path):
    if not path.is_file():
        raise CheckError(f"missing result {path}")
    verdict = path.read_text().strip()
    if not verdict:
        raise CheckError(f"{path} is empty")
    return verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--flow", required=True, type=Path, help="the flow's work folder")
    parser.add_argument("--equivalence", type=Path, help="result file of the equivalence check")
    parser.add_argument("--summary", type=Path, help="where the figures are written as JSON")
    args = parser.parse_args()

    reports = args.flow / "reports" / "asap7" / args.unit / "base"
    logs = args.flow / "logs" / "asap7" / args.unit / "base"
    failures = []
    try:
        figures = read_signoff(reports / "6_signoff.rpt")
        figures["drc"] = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
        if args.equivalence:
            figures["equivalence"] = read_equivalence(args.equivalence)
    except CheckError as error:
        print(f"check_layout: FAIL {args.unit}: {error}")
        return 1

    # Judge every figure
    print(f"check_layout: {args.unit}, {figures['cells']} cells, {figures['area']:.1f} um2")
    for (corner, check), timing in sorted(figures["timing"].items()):
        state = "met" if timing["wns"] >= 0 else "FAILED"
        print(f"  {corner} {check}: WNS {timing['wns']:.1f} ps, TNS {timing['tns']:.1f} ps, "
              f"{timing['failing']} failing, worst {timing['start']} -> {timing['end']} ({state})")
        if timing["wns"] < 0:
            failures.append(f"{corner} {check} slack {timing['wns']:.1f} ps")
    print(f"  routing: {figures['unrouted']} of {figures['nets']} nets unrouted, "
          f"{figures['drc']} DRC violations")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        failures.append(f"{figures['drc']} DRC violations")
    if "equivalence" in figures:
        print(f"  equivalence: {figures['equivalence']}")
        if figures["equivalence"] != "equivalent":
            failures.append(f"equivalence {figures['equivalence']}")

    if args.summary:
        timing = {f"{corner} {check}": value for (corner, check), value in figures["timing"].items()}
        args.summary.write_text(json.dumps({**figures, "timing": timing, "failures": failures},
                                           indent=2) + "\n")
    if failures:
        print(f"check_layout: FAIL {args.unit}: " + ", ".join(failures))
        return 1
    print(f"check_layout: PASS {args.unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
