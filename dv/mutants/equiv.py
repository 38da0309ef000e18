#!/usr/bin/env python3
# Mutant equivalence proofs

import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

from run import ROOT, apply

# Unit in which each equivalence is proved: top module, file list and reader options. A mutant
# whose line only matters through another block is proved in a harness that holds both. The
# reduced PSN width and table sizes shorten the run and do not touch the mutated logic.
SCOPES = {
    "M15": ("rcz_resp_modify_store", "dv/mutants/resp_modify_store.f", "-D RCZ_PSN_W=5 -G NUM_QP=2 "),
    "M29": ("rcz_csr", "rtl/rcz.f", "-G NUM_QP=64 "),
}

# Extra match and partition rules. M15 forces the write enable of an unchanged row, so the
# enable differs by design and is left unmatched. Each stored row bit is proved with its whole
# read-modify-write loop: the read row, the new row and the modify stage's nets stay unmatched,
# and the outputs that alias fields of the read row (generation, RQ base and size) are amended
# with their gold logic, so no partition sees the read row as a free input.
SECTIONS = {
    "M15": "[match *]\n"
           "gold-nomatch *write\ngate-nomatch *write\n"
           "gold-nomatch row\ngate-nomatch row\n"
           "gold-nomatch row_new\ngate-nomatch row_new\n"
           "gold-nomatch u_modify.*\ngate-nomatch u_modify.*\n\n"
           "[partition *]\n"
           "amend modify_fx\n\n",
}

EQY_TEMPLATE = """[gold]
read_slang {options}-F {gold_list} --top {top}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang {options}-F {gate_list} --top {top}
prep -top {top}
memory_map
opt_clean

{sections}[strategy sat]
use sat
depth 1
"""


def prove(row, work, jobs):
    # Write the mutated copy beside the original and compare the two with eqy
    top, listing, options = SCOPES[row["id"]]
    folder = work / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    gate_root = folder / "gate"
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, gate_root / name,
                        ignore=shutil.ignore_patterns("build", "__pycache__"))
    line = apply(gate_root, row)
    if line is None:
        return "line gone", "no line with the old text"
    config = folder / "equiv.eqy"
    config.write_text(EQY_TEMPLATE.format(options=options, top=top,
                                          sections=SECTIONS.get(row["id"], ""),
                                          gold_list=ROOT / listing,
                                          gate_list=gate_root / listing))
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(folder / "run"), str(config)]
    result = subprocess.run(command, capture_output=True, text=True, cwd=folder)
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and (folder / "run" / "PASS").exists():
        return "equivalent", f"{top}, line {line}"
    tail = (result.stdout + result.stderr).strip().splitlines()[-1:]
    return "not proved", f"{top}, see {folder / 'eqy.log'}: {' '.join(tail)}"


def main():
    parser = argparse.ArgumentParser(description="Prove waived mutants equivalent with eqy")
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "table.csv"))
    parser.add_argument("--id", action="append", default=[], help="mutant to prove")
    parser.add_argument("--work", default=str(ROOT / "build" / "equiv"))
    parser.add_argument("--jobs", type=int, default=2)
    arguments = parser.parse_args()

    with open(arguments.table, newline="") as stream:
        rows = {row["id"]: row for row in csv.DictReader(stream)}
    wanted = arguments.id or sorted(row["id"] for row in rows.values()
                                    if row["waived"] and not row["removed"])
    work = Path(arguments.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    failures = []
    for name in wanted:
        if name not in rows:
            failures.append(f"{name} not in the table")
            continue
        if name not in SCOPES:
            failures.append(f"{name} has no proof scope")
            continue
        print(f"equiv: {name} {rows[name]['file']}:{rows[name]['line']}", flush=True)
        outcome, detail = prove(rows[name], work, arguments.jobs)
        print(f"equiv: {name} {outcome} ({detail})", flush=True)
        if outcome != "equivalent":
            failures.append(f"{name} {outcome}")

    if failures:
        print("FAIL: " + ", ".join(failures))
        return 1
    print(f"PASS: {len(wanted)} mutants proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
