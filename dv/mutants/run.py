#!/usr/bin/env python3
"""Apply each selected mutant to a copy of rtl/ and run the test that should kill it."""

import argparse
import os
import re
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
SHARED = ["Makefile", "tools", "dv", "syn"]

# Rows of one block share its limit of waived rows
WAIVED_LIMIT = 2
BLOCKS = [("bhr_jeq", "bhr_jeq"), ("bhr_ddnp", "")]

# Forms of a proved status
PROVED_AT = re.compile(r"proved: equivalent at (?P<top>\w+) from reset; \S")
PROVED_FORMAL = re.compile(r"proved: formal (?P<sby>formal/mutants/[\w.]+\.sby); \S")


def code_of(line):
    return line.split("//", 1)[0].strip()


def block_of(row):
    return next(name for name, prefix in BLOCKS if row["unit"].startswith(prefix))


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


def fresh_copy(folder):
    """Make a folder that holds its own copy of rtl/ and links to the shared entries."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree("rtl", folder / "rtl")
    for entry in SHARED:
        os.symlink(os.path.relpath(Path(entry).resolve(), folder), folder / entry)


def prepare(row, folder):
    """Copy rtl/ into the mutant folder and apply the change, or return why not."""
    fresh_copy(folder)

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


def run_command(folder, command, timeout, log_name="run.log"):
    """Run a command in a folder with a wall-clock limit, and return (exit status, seconds)."""
    start = time.monotonic()
    with open(folder / log_name, "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, time.monotonic() - start
    return process.returncode, time.monotonic() - start


def run_make(folder, command, result, timeout):
    """Run a make command that writes one result file, and return (outcome, seconds)."""
    status, seconds = run_command(folder, command, timeout)
    if status is None:
        return "time-out", seconds
    if not result.is_file():
        return "error: no result, see " + str(folder / "run.log"), seconds
    verdict = result.read_text().split("\n", 1)[0]
    word = verdict.split(":", 1)[0].split(" ", 1)[0]
    outcome = {"passed": "survived", "failed": "killed", "build-error": "build error",
               "time-out": "time-out"}.get(word, "error: " + verdict)
    return outcome, seconds


def ends_of(log, size=1 << 20):
    """Read the first and last megabyte of a log, which a failing run can make huge."""
    with open(log, "rb") as handle:
        head = handle.read(size)
        handle.seek(0, os.SEEK_END)
        length = handle.tell()
        handle.seek(max(length - size, len(head)))
        tail = handle.read(size)
    return (head + b"\n" + tail).decode(errors="replace"), length


def ran(log):
    """Tell whether the simulation ran, so that a compile error or a crash is no kill."""
    if not log.is_file():
        return False
    text, _ = ends_of(log)
    if "TEST FAILED" in text or "TEST PASSED" in text:
        return True
    return bool(re.search(r"^(ERROR|FATAL|%Error|%Fatal)\b.*(assert|_A\b|\$error|\$fatal)", text,
                          re.M | re.I))


def run_proof(row, folder, timeout):
    """Run the proof that a proved row names, and return (outcome, seconds)."""
    status = row["status"]
    at = PROVED_AT.match(status)
    formal = PROVED_FORMAL.match(status)
    if at:
        top = at.group("top")
        result = folder / "build" / "equiv" / f"mutant-{top}.result"
        command = ["make", "--no-print-directory", "mutant-equiv", f"UNIT={top}", f"TOP={top}",
                   f"EQUIV_REF_ROOT={Path.cwd()}", "TOOL_THREADS=2"]
        code, seconds = run_command(folder, command, timeout, "proof.log")
        verdict = result.read_text().split("\n", 1)[0] if result.is_file() else ""
    elif formal:
        # Give the harness the mutated RTL at ../../rtl and the unchanged RTL at ../../rtl_orig
        sby = formal.group("sby")
        if not Path(sby).is_file():
            return f"proof error: no {sby}", 0.0
        shutil.copytree("formal/mutants", folder / "formal" / "mutants", dirs_exist_ok=True)
        shutil.copytree("rtl", folder / "rtl_orig", dirs_exist_ok=True)
        command = [str(Path("formal/run_proofs.sh").resolve()), str(folder.resolve() / "proof"),
                   "1", "ci", str((folder / sby).resolve())]
        code, seconds = run_command(folder, command, timeout, "proof.log")
        verdict = "passed" if code == 0 else f"failed: exit status {code}"
    else:
        return "proof error: the status names no proof in a known form", 0.0
    if code is None:
        return "proof time-out", seconds
    if code == 0 and verdict.startswith("passed"):
        return "proved", seconds
    return f"proof failed ({verdict or 'no result'}, see {folder / 'proof.log'})", seconds


def mutant(row, sim, timeout, proof_timeout):
    folder = WORK / row["id"]
    problem, number = prepare(row, folder)
    if problem:
        return row, problem, 0.0, None
    outcome, seconds = run_test(folder, row["test"], sim, timeout)
    if outcome == "killed" and not ran(folder / "build" / "test" / sim / f"{row['test']}.log"):
        outcome = "error: failed before the simulation ran, or without a check that failed"
    if outcome == "survived" and row["status"].startswith("proved:"):
        outcome, proof_seconds = run_proof(row, folder, proof_timeout)
        seconds += proof_seconds
    return row, outcome, seconds, number


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="",
                        help="units to run, separated by spaces or commas (default every unit)")
    parser.add_argument("--ids", default="", help="only these mutant ids")
    parser.add_argument("--block", default="", choices=["", "bhr_ddnp", "bhr_jeq"],
                        help="only the rows of this block")
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/table.tsv"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600, help="wall-clock seconds a test")
    parser.add_argument("--proof-timeout", type=float, default=1800,
                        help="wall-clock seconds a proof")
    parser.add_argument("--sim", required=True, help="simulator, as make's SIM")
    args = parser.parse_args()

    table = read_table(args.table)
    units = set(args.units.replace(",", " ").split())
    ids = set(args.ids.replace(",", " ").split())
    whole = not units and not ids
    missing = units - {row["unit"] for row in table}
    if missing:
        print(f"run.py: the table holds no mutant of {' '.join(sorted(missing))}")
        return 1
    rows = [row for row in table
            if (not units or row["unit"] in units) and (not ids or row["id"] in ids)
            and (not args.block or block_of(row) == args.block)]
    if not rows:
        print("run.py: no row of the table is selected")
        return 1

    # Check the waivers of each block's whole table
    over = []
    for block, _ in BLOCKS:
        waived = [row["id"] for row in table
                  if block_of(row) == block and row["status"].startswith("waived:")]
        print(f"{block}: {len(waived)} rows waived{': ' + ' '.join(waived) if waived else ''}")
        if len(waived) > WAIVED_LIMIT:
            over.append(block)
    sim = args.sim

    # Check that each test passes on the unchanged design
    tests = sorted({row["test"] for row in rows})
    print(f"Baseline of {len(tests)} tests ({sim}, {args.jobs} jobs)")
    # Give each test its own folder, because tests of one testbench would share its build.
    baseline = WORK / "baseline"
    if baseline.exists():
        shutil.rmtree(baseline)
    for test in tests:
        fresh_copy(baseline / test)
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

    # Run the mutants, proofs and longest tests first so that the jobs end together
    print(f"Running {len(rows)} mutants with {args.jobs} jobs")
    order = sorted(rows, key=lambda row: (not row["status"].startswith("proved:"),
                                          -durations[row["test"]]))
    counts = {}
    unresolved = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(mutant, row, sim, args.timeout, args.proof_timeout)
                   for row in order]
        for future in as_completed(futures):
            row, outcome, seconds, number = future.result()
            # A row that does not build is accepted only while it still fails to build
            waived = row["status"].startswith("waived:")
            stillborn = row["status"].startswith("does not build:")
            if outcome == "killed" and row["status"].startswith("proved:"):
                outcome = "killed, though its status says proved"
            moved = f" (now line {number})" if number and str(number) != row["line"] else ""
            accepted = ((outcome == "survived" and waived)
                        or (outcome == "build error" and stillborn))
            if accepted:
                outcome += " (waived)" if waived else " (accepted)"
            label = re.split(r" \(|: ", outcome, maxsplit=1)[0]
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}{moved} {row['class']} "
                  f"{row['test']}: {outcome} ({seconds:.0f} s)", flush=True)
            key = (block_of(row), outcome if accepted else label)
            counts[key] = counts.get(key, 0) + 1
            if label not in ("killed", "proved") and not accepted:
                unresolved.append(row["id"])

    # Report the counts of each block
    for block, _ in BLOCKS:
        run_rows = [row for row in rows if block_of(row) == block]
        if not run_rows:
            continue
        summary = ", ".join(f"{count} {label}" for (name, label), count in sorted(counts.items())
                            if name == block)
        print(f"Mutants of {block}: {len(run_rows)} run, {summary}")
    total = sum(counts.values())
    scope = f" (every row of {args.block})" if args.block else " (the whole table)"
    print(f"Mutants: {total} run{scope if whole else ''}, "
          f"{len(unresolved)} neither killed, proved nor accepted")
    status = 0
    if unresolved:
        print(f"Not killed, proved or accepted: {' '.join(sorted(unresolved))}")
        status = 1
    if over:
        print(f"More than {WAIVED_LIMIT} rows waived in {' '.join(over)}")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
