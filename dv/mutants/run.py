#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.dont_write_bytecode = True
import mutant_table  # noqa: E402

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
DESIGN = ["-f", "rtl/chx_dcoh.f", "-f", "dv/macros/macros.f", "--top", "chx_dcoh"]


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=shutil.ignore_patterns(".git", "build"))


def find_line(lines, row):
    """Index of the row's old text nearest its recorded line, or None when it is gone."""
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return min(hits, key=lambda i: abs(i + 1 - row["line"])) if hits else None


def run_test(copy, name, timeout):
    """Verdict of one listed test in a copy: pass, fail or timeout, and its log."""
    command = ["tools/run_tests.sh", "--list", "dv/tests/tests.list", "--tests", f"^{name}$",
               "--build", "build", "--jobs", "1", "--timeout", str(timeout)]
    output = subprocess.run(command, cwd=copy, capture_output=True, text=True).stdout
    log = copy / "build/tests" / name / "sim.log"
    text = log.read_text() if log.is_file() else ""
    if re.search(r"^# timeout after", text, re.M):
        return "timeout", text
    return ("pass" if re.search(rf"^PASS {name} ", output, re.M) else "fail"), text


def testbench_lines(text):
    """Lines the testbench printed, without commands and compiler messages."""
    return {line for line in text.splitlines() if line and not re.match(r"#|\S+:\d+:", line)}


def judge(row, out, baselines, timeout):
    copy = out / row["id"]
    copy_tree(copy)
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    index = find_line(lines, row)
    if index is None:
        return "line gone", None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # A mutant that the front end refuses does not build
    if subprocess.run(["slang", "-q", *DESIGN], cwd=copy, capture_output=True).returncode:
        return "does not build", index + 1
    verdict, text = run_test(copy, row["test"], timeout)
    if verdict == "pass":
        return "survived", index + 1
    if verdict == "timeout":
        return "timed out", index + 1
    if testbench_lines(text) & baselines[row["test"]]:
        return f"killed by {row['test']}", index + 1
    return "not judged", index + 1


def main():
    parser = argparse.ArgumentParser(description="Run each mutant of the table against its test.")
    parser.add_argument("--table", default=str(HERE / "mutants.rst"))
    parser.add_argument("--ids", help="comma-separated ids, instead of every enabled unit")
    parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds a test")
    parser.add_argument("--record", action="store_true", help="write the statuses to the table")
    args = parser.parse_args()

    rows = mutant_table.read_table(args.table)
    tests = mutant_table.read_tests(ROOT / "dv/tests/tests.list")
    enabled = (HERE / "enabled_units.txt").read_text().split()
    selected = [row for row in rows if (row["id"] in args.ids.split(",") if args.ids
                                        else row["unit"] in enabled)]
    out = Path(args.out).resolve()
    print(f"mutants: {len(selected)} of {len(rows)} rows, {args.jobs} jobs, {args.timeout}s a test")

    # Run each test once without a mutant
    baselines, results = {}, {}
    names = sorted({row["test"] for row in selected if row["test"] in tests})

    def baseline(name):
        copy_tree(out / "base" / name)
        return name, *run_test(out / "base" / name, name, args.timeout)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for name, verdict, text in pool.map(baseline, names):
            print(f"base {name}: {verdict}", flush=True)
            if verdict == "pass":
                baselines[name] = testbench_lines(text)

    # Run the mutants whose test passes alone
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = {pool.submit(judge, row, out, baselines, args.timeout): row
                for row in selected if row["test"] in baselines}
        for job in concurrent.futures.as_completed(jobs):
            row = jobs[job]
            results[row["id"]], line = job.result()
            print(f"{row['id']} {row['file']}:{line or row['line']} {results[row['id']]}", flush=True)
    for row in selected:
        if row["id"] not in results:
            results[row["id"]] = "not judged"
            print(f"{row['id']} not judged: {row['test']} fails without the mutant or is not listed")

    # Count, with waivers taken from the Reason column
    counts = {}
    for row in selected:
        status = results[row["id"]]
        if status == "survived" and row["reason"]:
            status = "equivalent" if row["reason"].startswith("Equivalent") else "waived"
        key = "killed" if status.startswith("killed") else status
        counts[key] = counts.get(key, 0) + 1
    waivers = [row["id"] for row in rows if row["reason"] and not row["reason"].startswith("Equivalent")]
    if args.record:
        for row in rows:
            row["status"] = results.get(row["id"], row["status"])
        mutant_table.write_table(args.table, rows)
    for key in sorted(set(counts) - {"killed", "survived"}):
        print(f"{counts[key]} {key}")
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived")

    if len(waivers) > 2:
        print(f"error: {len(waivers)} waivers in the table, at most two are allowed")
    bad = set(counts) - {"killed", "equivalent", "waived"}
    return int(not selected or bool(bad) or len(waivers) > 2)


if __name__ == "__main__":
    sys.exit(main())
