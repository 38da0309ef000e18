#!/usr/bin/env python3
# Coverage report

import argparse
import os
import re
import subprocess
import sys

# Verilator's line coverage marks each arm of an if, a case and a conditional operator; those
# points count as branches, and every point counts for the lines it spans
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_COMMENTS = {"block"}


def fail(message):
    print(f"coverage: FAIL {message}")
    return 1


def run_name(path, runs):
    """Name a run as make test does: TEST.SEED for a top-level run, unit/NAME/SET.SEED for a unit run."""
    name = os.path.relpath(path, runs)
    if name.startswith("top/"):
        return os.path.dirname(name)[len("top/"):]
    return name[: -len(".result")]


def read_results(paths, runs, known_fail):
    """Read the run results; return the runs that failed unexpectedly and the known ones."""
    failed = []
    known = []
    passed = 0
    for path in paths:
        if not os.path.exists(path):
            failed.append(f"{path} (no result)")
            continue
        words = open(path).read().split()
        if not words:
            failed.append(f"{path} (empty result)")
            continue
        name = " ".join(words[1:])
        is_known = run_name(path, runs) in known_fail
        if words[0] == "PASS":
            passed += 1
            if is_known:
                print(f"coverage: known issue now passes: {name}")
        elif is_known:
            known.append(name)
        else:
            failed.append(name)
    return passed, failed, known


def merge(data_files, merged):
    """Merge the runs' counts into one file with verilator_coverage."""
    os.makedirs(os.path.dirname(os.path.abspath(merged)), exist_ok=True)
    command = ["verilator_coverage", "--write", merged] + data_files
    status = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if status.returncode != 0 or not os.path.exists(merged):
        print(status.stdout)
        return False
    return True


def parse_points(path):
    """Yield the fields and count of every point in a coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def span_lines(fields):
    """Return the source lines a point stands for."""
    span = fields.get("S")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
        else:
            lines.append(int(part))
    return lines


def read_rtl_list(path, root):
    """Expand a file list into the RTL files it names, relative to the repository."""
    files = []
    base = os.path.dirname(path)
    for text in open(path):
        text = text.split("//")[0].strip()
        if not text:
            continue
        if text.startswith("-F") or text.startswith("-f"):
            files += read_rtl_list(os.path.join(base, text[2:].strip()), root)
        elif text.endswith(".sv") or text.endswith(".v"):
            files.append(os.path.relpath(os.path.normpath(os.path.join(base, text)), root))
    return files


def read_exclusions(path):
    """Read the exclusion list: FILE LINE[-LAST] REASON, or cover NAME REASON."""
    lines = {}
    covers = {}
    problems = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or len(parts[2]) < 10:
            problems.append(f"{path}:{number}: an exclusion needs a place and a reason")
            continue
        if parts[0] == "cover":
            covers[parts[1]] = (parts[2], number)
            continue
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1])
        if not match:
            problems.append(f"{path}:{number}: unparsed line range {parts[1]}")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines[(parts[0], first, last)] = (parts[2], number)
    return lines, covers, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--runs", required=True, help="the folder that holds the runs")
    parser.add_argument("--known-fail", default="", help="runs that fail today, named as in make test")
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()
    root = os.getcwd()
    status = 0

    # Check the runs
    passed, failed, known = read_results(args.results, args.runs, set(args.known_fail.split()))
    print(f"coverage: {passed} runs passed, {len(failed)} failed, {len(known)} known issues")
    for name in known:
        print(f"coverage: known issue, still failing: {name}")
    for name in failed:
        status = fail(f"run {name}")

    # Merge every run that wrote counts; a failed run stops before writing them
    data_files = []
    for path in args.results:
        if not os.path.exists(path) or not open(path).read().startswith("PASS"):
            continue
        folder = os.path.dirname(path)
        stem = os.path.basename(path)
        if stem == "result":
            data = os.path.join(folder, "coverage.dat")
        else:
            data = os.path.join(folder, stem[: -len(".result")] + ".dat")
        if os.path.exists(data):
            data_files.append(data)
        else:
            status = fail(f"no counts from {path}")
    if not data_files or not merge(data_files, args.merged):
        return fail("merging the counts")

    # Collect the points of the RTL by file, line and kind, over every instance and run
    rtl_files = [name for name in read_rtl_list(args.rtl_list, root) if not name.startswith("rtl/check/")]
    rtl_set = set(rtl_files)
    lines = {}
    branches = {}
    covers = {}
    kinds = set()
    try:
        for fields, count in parse_points(args.merged):
            name = os.path.relpath(os.path.normpath(fields.get("f", "")), root)
            kind = fields.get("t", "")
            comment = fields.get("o", "")
            if kind == "covergroup":
                comment = fields.get("h", "")
                kind = "user"
            if kind == "user" or fields.get("page", "").startswith("v_user"):
                # A named cover point counts over every file and build that holds it
                label = comment if comment != "cover" else f"cover at {name}:{fields.get('l')}"
                key = (label, label, label)
                covers.setdefault(key, [label, 0])
                covers[key][1] += count
                continue
            if name not in rtl_set:
                continue
            if kind in ("line", "branch") and comment in BRANCH_COMMENTS:
                key = (name, int(fields["l"]), fields.get("n"), comment)
                branches[key] = branches.get(key, 0) + count
            elif kind != "line" or comment not in LINE_COMMENTS:
                kinds.add((kind, comment))
                continue
            for line in span_lines(fields):
                lines[(name, line)] = lines.get((name, line), 0) + count
    except (ValueError, KeyError) as error:
        return fail(f"reading {args.merged}: {error}")
    for kind, comment in sorted(kinds):
        status = fail(f"point of unknown kind {kind}/{comment}")

    # Apply the exclusions; an entry that matches nothing is stale
    excluded_lines, excluded_covers, problems = read_exclusions(args.exclude)
    for problem in problems:
        status = fail(problem)
    used = set()
    for key in list(lines) + list(branches):
        for (name, first, last) in excluded_lines:
            if key[0] == name and first <= key[1] <= last:
                used.add((name, first, last))
                lines.pop(key, None)
                branches.pop(key, None)

    # Tally per file
    report = []
    report.append(f"{'file':32} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total = [0, 0, 0, 0]
    missed = []
    for name in rtl_files:
        file_lines = [count for key, count in lines.items() if key[0] == name]
        file_branches = [count for key, count in branches.items() if key[0] == name]
        if not file_lines and not file_branches:
            # Only a package, or a module of wiring and instances, has no points of its own
            text = open(name).read()
            if not re.search(r"^\s*package\b", text, re.M) and \
                    re.search(r"^\s*(always|always_ff|always_comb|function|initial)\b", text, re.M):
                status = fail(f"{name} has no coverage points: no test builds it")
            continue
        line_hit = sum(1 for count in file_lines if count)
        branch_hit = sum(1 for count in file_branches if count)
        total[0] += line_hit
        total[1] += len(file_lines)
        total[2] += branch_hit
        total[3] += len(file_branches)
        line_pct = 100.0 * line_hit / len(file_lines) if file_lines else 100.0
        branch_pct = 100.0 * branch_hit / len(file_branches) if file_branches else 100.0
        report.append(f"{name:32} {line_hit:>7}/{len(file_lines):<7} {line_pct:6.1f} "
                      f"{branch_hit:>7}/{len(file_branches):<7} {branch_pct:6.1f}")
        missed += [f"line {key[0]}:{key[1]}" for key, count in sorted(lines.items())
                   if key[0] == name and not count]
        missed += [f"branch {key[0]}:{key[1]} {key[3]}" for key, count in sorted(branches.items())
                   if key[0] == name and not count]
    line_total = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_total = 100.0 * total[2] / total[3] if total[3] else 0.0
    report.append(f"{'total':32} {total[0]:>7}/{total[1]:<7} {line_total:6.1f} "
                  f"{total[2]:>7}/{total[3]:<7} {branch_total:6.1f}")

    # Cover points of the testbench and the checkers
    report.append("")
    report.append("cover points (hits, point)")
    cover_missed = []
    cover_names = set()
    for key, (label, count) in sorted(covers.items(), key=lambda item: item[1][0]):
        cover_names.add(key[2])
        report.append(f"{count:>10}  {label}")
        if count == 0:
            cover_missed.append(key[2])
    report.append("")
    report.append("not covered")
    report += missed
    open(args.report, "w").write("\n".join(report) + "\n")
    print("\n".join(report[: report.index("not covered")]))

    for entry in excluded_lines:
        if entry not in used:
            status = fail(f"exclusion {entry[0]} {entry[1]}-{entry[2]} matches no point")
    for name in excluded_covers:
        if name not in cover_names:
            status = fail(f"known issue for cover point {name}, which does not exist")
    for name in sorted(set(cover_missed)):
        if name in excluded_covers:
            print(f"coverage: cover point never hit, known issue: {name}")
        else:
            status = fail(f"cover point never hit: {name}")
    if not covers:
        status = fail("no cover points found")
    if total[1] == 0 or total[3] == 0:
        return fail("no RTL lines or branches counted")
    if line_total < args.goal:
        status = fail(f"line coverage {line_total:.1f}% is below {args.goal:g}%")
    if branch_total < args.goal:
        status = fail(f"branch coverage {branch_total:.1f}% is below {args.goal:g}%")
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, report {args.report}")
    print(f"coverage: {'PASS' if status == 0 else 'FAIL'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
