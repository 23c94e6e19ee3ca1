#!/usr/bin/env python3
"""Apply each selected mutant to a copy of rtl/ and run the test that should kill it."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]
WORK = Path("build/mutants")

# Repository entries that a mutant folder shares with the repository
SHARED = ["Makefile", "tools", "dv"]


def code_of(line):
    return line.split("//", 1)[0].strip()


def read_table(path):
    if not path.exists():
        sys.exit(f"run.py: no mutant table {path}")
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"run.py: {path} does not start with the header {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"run.py: {path}:{number} has {len(fields)} fields, not {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def prepare(row, folder):
    """Copy rtl/ into the mutant folder and apply the change, or return why not."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree("rtl", folder / "rtl")
    for entry in SHARED:
        os.symlink(os.path.relpath(Path(entry).resolve(), folder), folder / entry)

    target = folder / row["file"]
    if not target.is_file():
        return "line gone (no file)", None
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (0 < number <= len(lines) and code_of(lines[number - 1]) == row["old"]):
        matches = [i + 1 for i, line in enumerate(lines) if code_of(line) == row["old"]]
        if len(matches) != 1:
            return "line gone", None
        number = matches[0]
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None, number


def run_test(folder, test, sim, timeout):
    """Run one test in a folder and return (outcome, seconds)."""
    result = folder / "build" / "test" / sim / f"{test}.result"
    command = ["make", "--no-print-directory", f"test-{test}", f"SIM={sim}", "JOBS=1",
               "TOOL_THREADS=1"]
    return run_make(folder, command, result, timeout)


def run_make(folder, command, result, timeout):
    """Run a make command that writes one result file, and return (outcome, seconds)."""
    start = time.monotonic()
    with open(folder / "run.log", "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out", time.monotonic() - start
    seconds = time.monotonic() - start
    if not result.is_file():
        return "error: no result, see " + str(folder / "run.log"), seconds
    verdict = result.read_text().split("\n", 1)[0]
    word = verdict.split(":", 1)[0].split(" ", 1)[0]
    outcome = {"passed": "survived", "failed": "killed", "build-error": "build error",
               "time-out": "time-out"}.get(word, "error: " + verdict)
    return outcome, seconds


def mutant(row, sim, timeout):
    folder = WORK / row["id"]
    problem, number = prepare(row, folder)
    if problem:
        return row, problem, 0.0, None
    outcome, seconds = run_test(folder, row["test"], sim, timeout)
    return row, outcome, seconds, number


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="units to run, separated by spaces or commas")
    parser.add_argument("--ids", default="", help="only these mutant ids")
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/table.tsv"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600, help="wall-clock seconds a mutant")
    parser.add_argument("--sim", required=True, help="simulator, as make's SIM")
    args = parser.parse_args()

    units = set(args.units.replace(",", " ").split())
    ids = set(args.ids.replace(",", " ").split())
    if not units:
        print("No units are selected for mutants")
        return 0
    table = read_table(args.table)
    rows = [row for row in table if row["unit"] in units and (not ids or row["id"] in ids)]
    missing = units - {row["unit"] for row in table}
    if missing:
        print(f"run.py: the table holds no mutant of {' '.join(sorted(missing))}")
        return 1
    sim = args.sim

    # Check that each test passes on the unchanged design
    tests = sorted({row["test"] for row in rows})
    print(f"Baseline of {len(tests)} tests ({sim}, {args.jobs} jobs)")
    # Give each test its own folder, because tests of one testbench would share its build.
    baseline = WORK / "baseline"
    if baseline.exists():
        shutil.rmtree(baseline)
    for test in tests:
        folder = baseline / test
        folder.mkdir(parents=True)
        shutil.copytree("rtl", folder / "rtl")
        for entry in SHARED:
            os.symlink(os.path.relpath(Path(entry).resolve(), folder), folder / entry)
    broken = []
    durations = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_test, baseline / test, test, sim, args.timeout): test
                   for test in tests}
        for future in as_completed(futures):
            test = futures[future]
            outcome, seconds = future.result()
            durations[test] = seconds
            print(f"  {test}: {'passes' if outcome == 'survived' else outcome} ({seconds:.0f} s)",
                  flush=True)
            if outcome != "survived":
                broken.append(test)
    if broken:
        print(f"Mutants not run: {' '.join(sorted(broken))} fail on the unchanged design")
        return 1

    # Run the mutants, longest tests first so that the jobs end together
    print(f"Running {len(rows)} mutants with {args.jobs} jobs")
    order = sorted(rows, key=lambda row: -durations[row["test"]])
    counts = {}
    unresolved = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(mutant, row, sim, args.timeout) for row in order]
        for future in as_completed(futures):
            row, outcome, seconds, number = future.result()
            # A row that does not build is accepted only while it still fails to build
            waived = row["status"].startswith("waived:")
            stillborn = row["status"].startswith("does not build:")
            moved = f" (now line {number})" if number and str(number) != row["line"] else ""
            accepted = ((outcome == "survived" and waived)
                        or (outcome == "build error" and stillborn))
            label = outcome + (" (waived)" if accepted else "")
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}{moved} {row['class']} "
                  f"{row['test']}: {label} ({seconds:.0f} s)", flush=True)
            counts[label] = counts.get(label, 0) + 1
            if outcome != "killed" and not accepted:
                unresolved.append(row["id"])

    summary = ", ".join(f"{count} {label}" for label, count in sorted(counts.items()))
    print(f"Mutants: {len(rows)} run, {summary}")
    if unresolved:
        print(f"Not killed and not waived: {' '.join(sorted(unresolved))}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
