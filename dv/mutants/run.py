#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPIED = ["Makefile", "tools", "rtl", "dv"]
MAX_WAIVED = 2
RESULT_COLUMNS = ["id", "file", "line", "kind", "operator", "test", "params", "seed", "result",
                  "seconds", "waived", "detail"]


def unit_of(row):
    return Path(row["test"]).name


def run_name(row):
    return f"{row['params'].replace(',', '+').replace('=', '-')}.{row['seed']}"


def make_environment():
    # Keep the caller's make flags away from the copy's own make
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    return environment


def copy_tree(source, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        origin = source / name
        if origin.is_dir():
            shutil.copytree(origin, target / name,
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy2(origin, target / name)


def rtl_files(copy, unit):
    # Read the testbench list and keep the RTL, checkers included
    files = []

    def read(listing):
        for line in listing.read_text().splitlines():
            entry = line.split("//")[0].strip()
            if entry.startswith("-F") or entry.startswith("-f"):
                read((listing.parent / entry[2:].strip()).resolve())
            elif entry:
                path = (listing.parent / entry).resolve()
                if (copy / "rtl").resolve() in path.parents:
                    files.append(str(path))

    read(copy / "dv" / "unit" / unit / "tb.f")
    return files


def builds(copy, unit):
    # Elaborate the unit's RTL alone; the simulator run follows only if this passes
    command = ["slang", "--quiet", "--error-limit", "5"] + rtl_files(copy, unit)
    result = subprocess.run(command, capture_output=True, text=True)
    return result.returncode == 0, (result.stdout + result.stderr).strip()


def run_test(copy, row, timeout):
    # Run one unit test in a copy through the Makefile's own rule
    name = run_name(row)
    folder = Path("build") / "test" / "unit" / unit_of(row)
    target = folder / f"{name}.result"
    log = copy / folder / f"{name}.log"
    command = ["make", "-C", str(copy), "--no-print-directory", "BUILD_DIR=build",
               f"TEST_TIMEOUT={timeout}", str(target)]
    start = time.monotonic()
    try:
        subprocess.run(command, capture_output=True, text=True, env=make_environment(),
                       timeout=timeout + 120)
    except subprocess.TimeoutExpired:
        return "timeout", time.monotonic() - start, log
    seconds = time.monotonic() - start
    result_file = copy / target
    outcome = result_file.read_text().strip() if result_file.exists() else "FAIL"
    text = log.read_text(errors="replace") if log.exists() else ""
    if outcome == "PASS":
        return "pass", seconds, log
    if "timed out after" in text:
        return "timeout", seconds, log
    return "fail", seconds, log


def apply(copy, row):
    # Find the line by its text, the nearest to the recorded number, and replace it
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None
    index = min(matches, key=lambda index: abs(index + 1 - int(row["line"])))
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def run_mutant(row, pristine, work, baseline, factor, minimum):
    copy = work / row["id"]
    copy_tree(pristine, copy)
    found = apply(copy, row)
    result = {"line": row["line"], "seconds": "0", "detail": ""}
    if found is None:
        return {**result, "result": "line gone", "detail": "no line with the old text"}
    result["line"] = str(found)
    ok, message = builds(copy, unit_of(row))
    if not ok:
        first = message.splitlines()[0] if message else ""
        return {**result, "result": "no build", "detail": first}
    timeout = int(max(minimum, factor * baseline))
    outcome, seconds, log = run_test(copy, row, timeout)
    result["seconds"] = f"{seconds:.1f}"
    result["detail"] = str(log.relative_to(ROOT)) if log.is_relative_to(ROOT) else str(log)
    if outcome == "fail":
        return {**result, "result": "killed"}
    if outcome == "timeout":
        return {**result, "result": "timeout", "detail": f"over {timeout} s, {result['detail']}"}
    return {**result, "result": "survived"}


def main():
    parser = argparse.ArgumentParser(description="Apply and run mutants from the table")
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "table.csv"))
    parser.add_argument("--unit", action="append", default=[], help="unit test folder to run")
    parser.add_argument("--id", action="append", default=[], help="mutant to run")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout-factor", type=float, default=5.0)
    parser.add_argument("--timeout-min", type=float, default=60.0)
    arguments = parser.parse_args()
    began = time.monotonic()

    with open(arguments.table, newline="") as stream:
        rows = list(csv.DictReader(stream))
    waived = [row["id"] for row in rows if row["waived"]]
    if len(waived) > MAX_WAIVED:
        print(f"FAIL: {len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED}")
        return 1
    units = {unit for item in arguments.unit for unit in item.replace(",", " ").split()}
    selected = [row for row in rows if not row["removed"]
                and (unit_of(row) in units or row["id"] in arguments.id)]
    if not selected:
        print("FAIL: no mutant selected")
        return 1
    print(f"mutants: {len(selected)} of {len(rows)} rows, {arguments.jobs} jobs")

    # Copy the tree once; every mutant starts from this copy
    work = Path(arguments.work).resolve()
    pristine = work / "pristine"
    copy_tree(ROOT, pristine)

    # Run each unmodified test once; its time sets the mutants' limit
    tests = sorted({(unit_of(row), row["params"], row["seed"]) for row in selected})
    samples = {test: next(row for row in selected
                          if (unit_of(row), row["params"], row["seed"]) == test) for test in tests}
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {pool.submit(run_test, pristine, samples[test], 1800): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            outcome, seconds, log = future.result()
            ok, message = builds(pristine, test[0])
            baseline[test] = (outcome == "pass" and ok, seconds)
            state = "passes" if baseline[test][0] else f"FAILS, see {log}"
            print(f"mutants: baseline {test[0]} {test[1]} seed {test[2]} {state} ({seconds:.1f} s)")

    # Run the mutants
    results = {}
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {}
        for row in selected:
            test = (unit_of(row), row["params"], row["seed"])
            if not baseline[test][0]:
                results[row["id"]] = {"line": row["line"], "seconds": "0",
                                      "result": "baseline fails",
                                      "detail": "unit test fails unmodified"}
                continue
            futures[pool.submit(run_mutant, row, pristine, work, baseline[test][1],
                                arguments.timeout_factor, arguments.timeout_min)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            outcome = results[row["id"]]
            print(f"mutants: {row['id']} {row['operator']} {row['file']}:{outcome['line']} "
                  f"{outcome['result']} ({outcome['seconds']} s)")

    # Write the results and judge them
    failures = []
    with open(work / "results.csv", "w", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=RESULT_COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in selected:
            outcome = results[row["id"]]
            writer.writerow({**{name: row[name] for name in RESULT_COLUMNS if name in row},
                             **outcome})
            excused = outcome["result"] in ("survived", "timeout") and row["waived"]
            if outcome["result"] != "killed" and not excused:
                failures.append(f"{row['id']} {outcome['result']}")
    counts = {}
    for outcome in results.values():
        counts[outcome["result"]] = counts.get(outcome["result"], 0) + 1
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {summary} in {time.monotonic() - began:.0f} s, "
          f"results in {work / 'results.csv'}")
    if failures:
        print("FAIL: " + ", ".join(failures))
        return 1
    print("PASS: every mutant killed or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
