#!/usr/bin/env python3
"""Table of the unit layouts and their proofs, failing on any miss, missing figure, unfit budget, or failed flat
synthesis or gate-level run."""

import argparse
import math
import pathlib
import sys

KEYS = ["cells", "area_um2", "utilization_pct", "nets", "routed_nets", "drc_markers", "run_time_s", "peak_mb",
        "verdict"] + [f"{kind}_wns_ps {corner}" for kind in ("setup", "hold") for corner in ("WC", "BC")]


def read_signoff(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = words[1]
        elif len(words) == 3 and words[0].endswith("_ps"):
            figures[f"{words[0]} {words[1]}"] = words[2]
    return figures


# A worst slack this large comes from a corner with no constrained path.
UNTIMED_PS = 1e6


def read_proofs(path):
    """Exit status of the check of each unit instance; eqcheck passes only on 0."""
    proofs = {}
    if not path.is_file():
        return proofs
    for line in path.read_text().splitlines()[1:]:
        words = line.split()
        if len(words) >= 8 and words[0] != "glue":
            proofs[words[1]] = "proved" if words[4] == "0" else f"exit {words[4]}"
    return proofs


def read_status(path):
    """Exit status that a make step wrote, or None if there is none."""
    if not path.is_file():
        return None
    words = path.read_text().split()
    return words[0] if len(words) == 1 else None


def read_budget(folder):
    """Misses of the budget between units, and a line on the boundary check, which is shown but not counted."""
    misses = []
    status = read_status(folder / "budget.status")
    table = folder / "budget.txt"
    if status is None:
        misses.append(f"budget: no exit status in {folder / 'budget.status'}")
    elif status != "0":
        misses.append(f"budget: exit {status}")
    if not table.is_file():
        misses.append(f"budget: no table {table}")
    else:
        lines = table.read_text().splitlines()
        if not lines or not lines[0].startswith("period ") or not any(line.startswith("crossing bits ") for line in lines):
            misses.append(f"budget: {table} has no head lines")
        misses += [f"budget {line[5:]}" for line in lines if line.startswith("miss ")]
    boundary = read_status(folder / "boundary.status")
    if boundary is None:
        note = "boundary check: no result"
    elif boundary == "0":
        note = "boundary check: passes"
    else:
        note = f"boundary check: exit {boundary}, not counted here"
    return misses, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sizes", required=True)
    parser.add_argument("--layouts", required=True)
    parser.add_argument("--proofs", required=True)
    parser.add_argument("--budget", required=True, help="folder of make pnr-budget")
    parser.add_argument("--flat", required=True, help="exit status of the flat synthesis of the reduced build")
    parser.add_argument("--gls", required=True, help="exit status of the gate-level tests")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    sizes = pathlib.Path(args.sizes)
    if not sizes.is_file():
        print(f"pnr: no unit list {sizes}")
        return 1
    instances = [line.split()[0] for line in sizes.read_text().splitlines() if line.strip()]
    proofs = read_proofs(pathlib.Path(args.proofs))
    glue = pathlib.Path(args.proofs).parent / "glue" / "result.txt"
    glue_proved = glue.is_file() and glue.read_text().split()[:1] == ["0"]

    header = ("unit cells area_um2 util_pct setup_wc setup_bc hold_wc hold_bc "
              "drc routed_nets equivalence run_s peak_mb setup_registers_wc setup_registers_bc")
    rows = [header]
    misses = []
    for instance in instances:
        path = pathlib.Path(args.layouts) / instance / "signoff.txt"
        proof = proofs.get(instance, "missing")
        if proof != "proved":
            misses.append(f"{instance}: equivalence {proof}")
        if not path.is_file():
            rows.append(f"{instance} unfinished - - - - - - - - {proof} - - - -")
            misses.append(f"{instance}: no layout figures")
            continue
        figures = read_signoff(path)
        absent = [key for key in KEYS if key not in figures]
        if absent:
            misses.append(f"{instance}: no {', '.join(absent)}")
        value = lambda key: figures.get(key, "-")
        for kind in ("setup", "hold"):
            for corner in ("WC", "BC"):
                slack = figures.get(f"{kind}_wns_ps {corner}")
                if slack is None:
                    continue
                try:
                    number = float(slack)
                except ValueError:
                    number = math.nan
                if not math.isfinite(number):
                    misses.append(f"{instance}: {kind} slack at {corner} is {slack}, not a figure")
                elif abs(number) >= UNTIMED_PS:
                    misses.append(f"{instance}: {kind} slack {slack} ps at {corner}, no timed path")
                elif number < 0:
                    misses.append(f"{instance}: {kind} slack {slack} ps at {corner}")
        if value("drc_markers") != "0":
            misses.append(f"{instance}: {value('drc_markers')} DRC markers")
        if value("nets") != value("routed_nets") or value("nets") == "-":
            misses.append(f"{instance}: {value('routed_nets')} of {value('nets')} nets routed")
        if value("verdict") != "pass":
            misses.append(f"{instance}: sign-off verdict {value('verdict')}")
        rows.append(" ".join([
            instance, value("cells"), value("area_um2"), value("utilization_pct"),
            value("setup_wns_ps WC"), value("setup_wns_ps BC"), value("hold_wns_ps WC"), value("hold_wns_ps BC"),
            value("drc_markers"), f"{value('routed_nets')}/{value('nets')}", proof,
            value("run_time_s"), value("peak_mb"),
            value("setup_registers_ps WC"), value("setup_registers_ps BC")]))
    if not glue_proved:
        misses.append("glue: equivalence not proved")
    budget_misses, boundary_note = read_budget(pathlib.Path(args.budget))
    misses += budget_misses
    for name, path in (("flat synthesis", args.flat), ("gate-level tests", args.gls)):
        status = read_status(pathlib.Path(path))
        if status is None:
            misses.append(f"{name}: no exit status in {path}")
        elif status != "0":
            misses.append(f"{name}: exit {status}")

    text = "\n".join(rows) + "\n" + f"{boundary_note}\n" + "".join(f"miss {miss}\n" for miss in misses)
    pathlib.Path(args.output).write_text(text)
    print(text, end="")
    if misses:
        print(f"pnr: {len(misses)} misses")
        return 1
    print("pnr: the budget fits, every unit is routed, met at WC and BC, and proved, the flat synthesis meets the clock "
              "and the gate-level tests pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
