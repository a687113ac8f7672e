#!/usr/bin/env python3
# CI job costs

import argparse
import re
import sys
from pathlib import Path

HEADER = """\
# Processor seconds of each CI job, which the runners use to start the longest jobs first.
# Written by .ci/costs.py from the results of make test, make coverage and make formal.
# A job that is not listed starts after the listed ones.
"""

RESULT = re.compile(r"^(?:KNOWN-)?(?:PASS|FAIL) (\S+) (?:(\S+) )?\(\d+s, (\d+)s processor[,)]")


def read_results(path, stage):
    costs = {}
    if not path.is_file():
        print(f"costs: no {stage} results at {path}, keeping the old figures", flush=True)
        return costs
    for line in path.read_text().splitlines():
        match = RESULT.match(line)
        if match:
            name = match.group(1) + ("/" + match.group(2) if match.group(2) else "")
            costs[name] = int(match.group(3))
    print(f"costs: {len(costs)} {stage} jobs from {path}", flush=True)
    return costs


def listed_tests(path):
    names = set()
    for line in path.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            names.add(words[0].removeprefix("known:"))
    return names


def main():
    parser = argparse.ArgumentParser(description="Write the processor seconds of the CI jobs.")
    parser.add_argument("--build", default="build")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent / "costs.txt"))
    parser.add_argument("--list", default="dv/tests/tests.list")
    args = parser.parse_args()

    # Keep the figures of stages that did not run
    out = Path(args.out)
    costs = {}
    if out.is_file():
        for line in out.read_text().splitlines():
            words = line.split()
            if len(words) == 3 and not line.startswith("#"):
                costs.setdefault(words[0], {})[words[1]] = int(words[2])

    # Take the figure of every job that ran, so a run of a few tests updates only those
    build = Path(args.build)
    for stage, path in (("test", build / "tests/results.txt"),
                        ("coverage", build / "coverage/results.txt"),
                        ("formal", build / "formal/results.txt")):
        costs.setdefault(stage, {}).update(read_results(path, stage))

    # Drop the tests that are no longer listed
    listed = listed_tests(Path(args.list))
    for stage in ("test", "coverage"):
        gone = [name for name in costs.get(stage, {}) if name not in listed]
        for name in gone:
            del costs[stage][name]
        if gone:
            print(f"costs: dropped {len(gone)} {stage} jobs no longer listed", flush=True)

    lines = [HEADER]
    for stage in ("test", "coverage", "formal"):
        for name, seconds in sorted(costs.get(stage, {}).items(), key=lambda item: -item[1]):
            lines.append(f"{stage} {name} {seconds}\n")
    out.write_text("".join(lines))
    total = {stage: sum(found.values()) for stage, found in costs.items() if found}
    print("costs: " + ", ".join(f"{stage} {seconds}s" for stage, seconds in total.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
