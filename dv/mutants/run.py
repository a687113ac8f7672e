#!/usr/bin/env python3
# Mutant runner

import argparse
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.dont_write_bytecode = True
import mutant_table  # noqa: E402

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
DESIGN = ["-f", "rtl/chx_dcoh.f", "-f", "dv/macros/macros.f", "--top", "chx_dcoh"]


def run_test(tree, build, name, timeout):
    command = ["tools/run_tests.sh", "--list", "dv/tests/tests.list", "--tests", f"^{name}$",
               "--build", str(build), "--jobs", "1", "--timeout", str(timeout)]
    output = subprocess.run(command, cwd=tree, capture_output=True, text=True).stdout
    log = tree / build / "tests" / name / "sim.log"
    text = log.read_text() if log.is_file() else ""
    if re.search(r"^# timeout after", text, re.M):
        return "timeout", text
    return ("pass" if re.search(rf"^PASS {name} ", output, re.M) else "fail"), text


# Lines the testbench printed, without commands and compiler messages
def testbench_lines(text):
    return {line for line in text.splitlines() if line and not re.match(r"#|\S+:\d+:", line)}


# Copy the tree's files that git does not ignore. Other jobs write and remove scratch files
# in the tree meanwhile: an untracked file that is gone by the time it is copied is skipped.
def copy_tree(copy):
    def listing(*options):
        result = subprocess.run(["git", "ls-files", "-z", *options], cwd=ROOT, capture_output=True)
        if result.returncode:
            raise SystemExit(f"mutants: git ls-files failed in {ROOT}: {result.stderr.decode()}")
        return [name for name in result.stdout.decode().split("\0") if name]
    tracked = set(listing("--cached"))
    for name in sorted(tracked | set(listing("--others", "--exclude-standard"))):
        (copy / name).parent.mkdir(parents=True, exist_ok=True)
        try:
            shutil.copy2(ROOT / name, copy / name, follow_symlinks=False)
        except FileNotFoundError:
            if name in tracked:
                raise


def mutant(row, out, timeout):
    copy = out / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy_tree(copy)

    # Take the old text nearest its recorded line
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return "line gone", row["line"], ""
    index = min(hits, key=lambda i: abs(i + 1 - row["line"]))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    if subprocess.run(["slang", "-q", *DESIGN], cwd=copy, capture_output=True).returncode:
        return "does not build", index + 1, ""
    verdict, text = run_test(copy, Path("build"), row["test"], timeout)
    return verdict, index + 1, text


def main():
    parser = argparse.ArgumentParser(description="Run each mutant of the table against its test.")
    parser.add_argument("--table", default=str(HERE / "mutants.rst"))
    parser.add_argument("--ids", help="comma-separated ids, instead of every enabled unit")
    parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="processor seconds a test")
    parser.add_argument("--costs", help="processor seconds of each test, to start long tests first")
    parser.add_argument("--record", action="store_true", help="write the statuses to the table")
    args = parser.parse_args()

    rows = mutant_table.read_table(args.table)
    tests = mutant_table.read_tests(ROOT / "dv/tests/tests.list")
    enabled = (HERE / "enabled_units.txt").read_text().split()
    selected = [row for row in rows if (row["id"] in args.ids.split(",") if args.ids
                                        else row["unit"] in enabled)]
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {len(selected)} of {len(rows)} rows, {args.jobs} jobs, "
          f"{args.timeout} processor seconds a test")

    # Order every run longest test first, each test's own run ahead of its mutants
    seconds = {}
    if args.costs and Path(args.costs).is_file():
        for match in re.finditer(r"^test (\S+) (\d+)$", Path(args.costs).read_text(), re.M):
            seconds[match.group(1)] = int(match.group(2))
    names = sorted({row["test"] for row in selected if row["test"] in tests})
    runs = [(name, None) for name in names] + [(row["test"], row) for row in selected
                                               if row["test"] in tests]
    runs.sort(key=lambda run: (-seconds.get(run[0], 0), run[1] is not None))

    # Run each test once as it is, and each mutant in a copy of its own, in one pool
    def start(run):
        name, row = run
        if row is None:
            verdict, text = run_test(ROOT, out / "base" / name, name, args.timeout)
            print(f"base {name}: {verdict}", flush=True)
            return verdict, 0, text
        result = mutant(row, out, args.timeout)
        print(f"{row['id']} {row['file']}:{result[1]} {row['test']}: {result[0]}", flush=True)
        return result

    with ThreadPoolExecutor(args.jobs) as pool:
        finished = dict(zip([(name, row and row["id"]) for name, row in runs],
                            pool.map(start, runs)))

    # Judge each mutant against its test's own run, and count with the waivers of the table
    counts, results = {}, {}
    for row in selected:
        base = finished.get((row["test"], None), ("fail", 0, ""))
        verdict, line, text = finished.get((row["test"], row["id"]), ("fail", row["line"], ""))
        status = {"pass": "survived", "timeout": "timed out", "fail": "not judged"}.get(verdict,
                                                                                  verdict)
        if base[0] != "pass":
            status = "not judged"
        elif verdict == "fail" and testbench_lines(text) & testbench_lines(base[2]):
            status = f"killed by {row['test']}"
        results[row["id"]] = status
        print(f"{row['id']} {row['file']}:{line} {status}")
        if status == "survived" and row["reason"]:
            status = "equivalent" if row["reason"].startswith("Equivalent") else "waived"
        key = status.split()[0] if status.startswith("killed") else status
        counts[key] = counts.get(key, 0) + 1
    waivers = [row["id"] for row in rows
               if row["reason"] and not row["reason"].startswith("Equivalent")]
    if args.record:
        for row in rows:
            row["status"] = results.get(row["id"], row["status"])
        mutant_table.write_table(args.table, rows)
    print(", ".join(f"{count} {key}" for key, count in sorted(counts.items())))

    if len(waivers) > 2:
        print(f"error: {len(waivers)} waivers in the table, at most two are allowed")
    bad = set(counts) - {"killed", "equivalent", "waived"}
    return int(not selected or bool(bad) or len(waivers) > 2)


if __name__ == "__main__":
    sys.exit(main())
