#!/usr/bin/env python3
# Coverage under Verilator

import argparse
import hashlib
import itertools
import os
import queue
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
    "--timescale", "1ns/1ps",
]
# Compile without optimization: the top-level test code is one coroutine of several megabytes,
# which the compiler takes far longer to optimize than the runs gain
OPTIMIZATION = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
CONFIG = "dv/coverage/verilator.vlt"
CHECKER_FILE = re.compile(r"(^|/)rtl/(common/)?chk/")
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def digest(text):
    return hashlib.sha256(text.encode()).hexdigest()


def file_digest(path):
    return hashlib.sha256(Path(path).read_bytes()).hexdigest()


def read_tests(path, pattern):
    tests = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        words = text.split()
        if not words or words[0].startswith("#"):
            continue
        name, known = words[0], words[0].startswith("known:")
        name = name.removeprefix("known:")
        if pattern and not re.search(pattern, name):
            continue
        test = {"name": name, "known": known, "filelist": words[1], "top": words[2],
                "seed": words[3], "options": [], "plusargs": [], "verdict": "FAIL"}
        for word in words[4:]:
            if word.startswith("-G") or word.endswith(".c"):
                test["options"].append(word)
            elif word.startswith("+"):
                test["plusargs"].append(word)
            elif word.startswith("random-init="):
                test["seed"] = word.split("=", 1)[1].split("/")[0]
            else:
                sys.exit(f"error: {path}:{number}: unknown word '{word}'")
        tests.append(test)
    return tests


def read_table(path, fields):
    rows = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        row = [field.strip() for field in text.split(" | ")]
        if len(row) != fields or not row[-1]:
            sys.exit(f"error: {path}:{number}: expected {fields} fields, the last a reason")
        rows.append({"fields": row[:-1], "reason": row[-1], "used": 0})
    return rows


class Build:
    def __init__(self, test, out, tool_version, jobs):
        self.filelist, self.top, self.options = test["filelist"], test["top"], test["options"]
        key = "\n".join([tool_version, *VERILATOR_FLAGS, "-MAKEFLAGS", OPTIMIZATION, CONFIG,
                         self.filelist, self.top, *self.options])
        self.directory = out / "builds" / f"{self.top}-{digest(key)[:12]}"
        self.key, self.jobs, self.runs, self.ok = key, jobs, [], False

    # Hash every file the last build read, so a reused build is never stale
    def inputs_digest(self, since=None):
        listing = self.directory / "obj" / f"V{self.top}__verFiles.dat"
        paths = re.findall(r'^S .* "([^"]+)"$', listing.read_text(), re.MULTILINE)
        paths += [option for option in self.options if option.endswith(".c")]
        if not paths or not all(Path(path).is_file() for path in paths):
            return None
        if since is not None and any(Path(path).stat().st_mtime >= since for path in paths):
            return None
        return digest(self.key + "".join(f"{file_digest(path)} {path}\n" for path in paths))

    def reusable(self):
        stamp = self.directory / "inputs.sha256"
        try:
            return (self.directory / "obj" / "sim").is_file() and \
                stamp.read_text() == self.inputs_digest()
        except OSError:
            return False

    def run(self):
        start = time.time()
        if self.reusable():
            say(f"REUSED {self.directory.name}")
            self.ok = True
            return
        (self.directory / "inputs.sha256").unlink(missing_ok=True)
        self.directory.mkdir(parents=True, exist_ok=True)
        makeflags = OPTIMIZATION + (" OBJCACHE=ccache" if shutil.which("ccache") else "")
        command = ["verilator", *VERILATOR_FLAGS, "-MAKEFLAGS", makeflags, CONFIG, "-f",
                   self.filelist, "--top-module", self.top, *self.options, "-j", str(self.jobs),
                   "--Mdir", str(self.directory / "obj"), "-o", "sim"]
        with open(self.directory / "build.log", "w") as log:
            log.write(" ".join(command) + "\n")
            log.flush()
            self.ok = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode == 0
        seconds = time.time() - start
        if self.ok:
            # Leave no stamp when a file changed during the build, so the next run rebuilds
            (self.directory / "inputs.sha256").write_text(self.inputs_digest(start) or "")
            say(f"BUILT {self.directory.name} ({seconds:.0f}s)")
        else:
            say(f"FAIL {self.directory.name} (build, {seconds:.0f}s, {self.directory}/build.log)")


def run_test(test, build, out, timeout):
    directory = out / "runs" / test["name"]
    directory.mkdir(parents=True, exist_ok=True)
    data = directory / "coverage.dat"
    data.unlink(missing_ok=True)
    command = [str((build.directory / "obj" / "sim").resolve()), f"+verilator+seed+{test['seed']}",
               "+verilator+rand+reset+2", "+verilator+coverage+file+coverage.dat",
               *test["plusargs"]]
    start = time.time()
    passed = False
    if build.ok:
        with open(directory / "sim.log", "w") as log:
            log.write(" ".join(command) + "\n")
            log.flush()
            # Limit the processor time rather than the wall time, so a loaded machine does not
            # fail a run that would pass, and keep a wall limit for a run that stops progressing
            try:
                status = subprocess.run(
                    command, cwd=directory, stdout=log, stderr=subprocess.STDOUT,
                    timeout=8 * timeout,
                    preexec_fn=lambda: resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout))
                ).returncode
            except subprocess.TimeoutExpired:
                status = "timeout"
        text = (directory / "sim.log").read_text(errors="replace")
        passed = status == 0 and re.search(r"^TEST PASSED", text, re.MULTILINE) is not None and \
            re.search(r"^%(Error|Fatal)|TEST FAILED|Assertion failed", text, re.MULTILINE) is None \
            and data.is_file() and data.stat().st_size > 0
    verdict = ("KNOWN-PASS" if passed else "KNOWN-FAIL") if test["known"] else \
        ("PASS" if passed else "FAIL")
    detail = "" if passed else (", " + str(directory / "sim.log") if build.ok else ", no build")
    say(f"{verdict} {test['name']} ({time.time() - start:.0f}s{detail})")
    test["verdict"] = verdict
    return data if passed else None


def read_points(path):
    points = []
    for text in Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            points.append((fields, int(match.group(2))))
    return points


sources = {}


def source_line(file, line):
    lines = sources.setdefault(file, Path(file).read_text().splitlines())
    return lines[line - 1] if 0 < line <= len(lines) else ""


# Line and branch figures of the shipped RTL, less the exclusions
def line_report(info, exclusions, target, out):
    files, record = {}, None
    excluded_lines = {}
    for text in Path(info).read_text().splitlines():
        if text.startswith("SF:"):
            name = os.path.relpath(text[3:]) if os.path.isabs(text[3:]) else text[3:]
            keep = name.startswith("rtl/") and not CHECKER_FILE.search(name)
            record = files.setdefault(name, {"lines": {}, "branches": {}}) if keep else None
            if keep and name not in excluded_lines:
                excluded_lines[name] = set()
                for number, source in enumerate(Path(name).read_text().splitlines(), 1):
                    for rule in exclusions:
                        if rule["fields"][0] == name and re.search(rule["fields"][1], source):
                            excluded_lines[name].add(number)
                            rule["used"] += 1
        elif record is not None and text.startswith("DA:"):
            number, count = (int(value) for value in text[3:].split(",")[:2])
            if number not in excluded_lines[name]:
                record["lines"][number] = record["lines"].get(number, 0) + count
        elif record is not None and text.startswith("BRDA:"):
            number, block, branch, taken = text[5:].split(",")
            if int(number) not in excluded_lines[name]:
                key = (int(number), block, branch)
                record["branches"][key] = record["branches"].get(key, 0) + \
                    (0 if taken == "-" else int(taken))
    rows, uncovered, totals = [], [], [0, 0, 0, 0]
    for name in sorted(files):
        lines, branches = files[name]["lines"], files[name]["branches"]
        counts = [sum(1 for count in lines.values() if count), len(lines),
                  sum(1 for count in branches.values() if count), len(branches)]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((name, *counts))
        missed = sorted(number for number, count in lines.items() if not count)
        if missed:
            uncovered.append(f"{name}: {' '.join(map(str, missed))}")
    rows.append(("total", *totals))
    table = [f"{'file':<36} {'lines':>18} {'branches':>18}"]
    for name, lines_hit, lines, branches_hit, branches in rows:
        table.append(f"{name:<36} {lines_hit:>6}/{lines:<5} {percent(lines_hit, lines):>5.1f}% "
                     f"{branches_hit:>6}/{branches:<5} {percent(branches_hit, branches):>5.1f}%")
    (out / "summary.txt").write_text("\n".join(table) + "\n")
    (out / "uncovered_lines.txt").write_text("\n".join(uncovered) + "\n")
    say("\n".join(table))
    errors = [f"exclusion matches no line: {' | '.join(rule['fields'])}"
              for rule in exclusions if rule["fields"][0] in files and not rule["used"]]
    if not totals[1] or not totals[3]:
        errors.append("no RTL lines or branches in the coverage data")
    elif percent(totals[0], totals[1]) < target or percent(totals[2], totals[3]) < target:
        errors.append(f"RTL coverage below {target}%")
    return errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Hit or not hit, and every item not hit has a reason
def item_report(title, items, reasons, out_file):
    hit = [name for name, count in items.items() if count]
    missed = sorted(name for name, count in items.items() if not count)
    lines, errors = [], []
    for name in sorted(items):
        lines.append(f"{'hit' if items[name] else 'not-hit'} {name} {items[name]}")
    out_file.write_text("\n".join(lines) + "\n")
    say(f"{title}: {len(hit)} hit, {len(missed)} not hit (listed in {out_file})")
    for name in missed:
        matching = [rule for rule in reasons if re.search(rule["fields"][0], name)]
        for rule in matching:
            rule["used"] += 1
        say(f"  not hit: {name}: {matching[0]['reason'] if matching else 'NO REASON GIVEN'}")
        if not matching:
            errors.append(f"{title}: {name} not hit and has no reason")
    for rule in reasons:
        stale = [name for name in hit if re.search(rule["fields"][0], name)]
        if stale:
            errors.append(f"{title}: reason given for {stale[0]}, which is hit")
        elif not rule["used"]:
            errors.append(f"{title}: reason matches nothing: {rule['fields'][0]}")
    return errors


def main():
    parser = argparse.ArgumentParser(description="Build, run and merge the coverage tests")
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--tests", default="")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600, help="processor seconds per run")
    parser.add_argument("--target", type=float, default=90)
    arguments = parser.parse_args()
    out = Path(arguments.out)

    # Share the Verilator runtime objects between builds through the compiler cache, if any
    os.environ.setdefault("CCACHE_DIR", str((out / "ccache").resolve()))
    for tool in ("verilator", "verilator_coverage"):
        if subprocess.run(["which", tool], capture_output=True).returncode != 0:
            sys.exit(f"error: {tool} is not on PATH")

    # Group the tests by build
    tests = read_tests(arguments.list, arguments.tests)
    if not tests:
        sys.exit("error: no test selected")
    tool_version = subprocess.run(["verilator", "--version"], capture_output=True,
                                  text=True).stdout + subprocess.run(
        ["c++", "--version"], capture_output=True, text=True).stdout
    builds = {}
    for test in tests:
        build = Build(test, out, tool_version, 1)
        build = builds.setdefault(build.directory, build)
        build.runs.append(test)
    order = sorted(builds.values(), key=lambda build: -len(build.runs))
    order[0].jobs = arguments.jobs
    say(f"coverage: {len(tests)} tests on {len(builds)} builds, {arguments.jobs} jobs")

    # Build, and queue each build's runs as soon as it is done. Runs go ahead of the builds
    # still waiting, so the other cores run tests while the large build compiles.
    start = time.time()
    work, sequence, lock = queue.PriorityQueue(), itertools.count(), threading.Lock()
    outstanding, data = [len(order)], []
    for build in order:
        work.put((1, next(sequence), build))

    def done(runs=()):
        with lock:
            outstanding[0] += len(runs) - 1
            for run in runs:
                work.put((0, next(sequence), run))
            if outstanding[0] == 0:
                for _ in range(arguments.jobs):
                    work.put((2, next(sequence), None))

    def worker():
        while (task := work.get()[2]) is not None:
            runs = []
            try:
                if isinstance(task, Build):
                    task.run()
                    runs = [(test, task) for test in task.runs]
                else:
                    data.append(run_test(*task, out, arguments.timeout))
            finally:
                done(runs)

    workers = [threading.Thread(target=worker) for _ in range(arguments.jobs)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    say(f"coverage: builds and runs took {time.time() - start:.0f}s")
    errors = []
    verdicts = [test["verdict"] for test in tests]
    passed, failed = verdicts.count("PASS"), verdicts.count("FAIL")
    known = [f"{test['name']} {test['verdict']}" for test in tests if test["known"]]
    say(f"{len(known)} known ({verdicts.count('KNOWN-FAIL')} failed, "
        f"{verdicts.count('KNOWN-PASS')} passed)")
    say(f"{passed} passed, {failed} failed")
    if failed or not all(build.ok for build in builds.values()):
        errors.append("coverage builds or runs failed")
    data = [str(path) for path in data if path is not None]
    if not data:
        sys.exit("error: no coverage data")

    # Merge
    merged, info = out / "merged.dat", out / "coverage.info"
    for command in (["--write", str(merged), *data], ["--write-info", str(info), str(merged)],
                    ["--annotate", str(out / "annotated"), str(merged)]):
        subprocess.run(["verilator_coverage", *command], check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # Report
    errors += line_report(info, read_table("dv/coverage/exclusions", 3), arguments.target, out)
    cover_points, bins = {}, {}
    for fields, count in points:
        if fields.get("t") == "user" and CHECKER_FILE.search(fields.get("f", "")):
            file = fields["f"][fields["f"].find("rtl/"):]
            text = source_line(file, int(fields["l"])).strip()
            name = f"{file}:{fields['l']} {text}"
            cover_points[name] = cover_points.get(name, 0) + count
        elif fields.get("t") == "covergroup":
            bins[fields["h"]] = bins.get(fields["h"], 0) + count
    errors += item_report("cover points", cover_points,
                          read_table("dv/coverage/cover_points", 2), out / "cover_points.txt")
    errors += item_report("functional bins", bins, read_table("dv/coverage/bins", 2),
                          out / "bins.txt")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
