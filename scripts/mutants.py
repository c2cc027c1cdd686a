#!/usr/bin/env python3
"""Draw one-line RTL faults once, and run each against its test on a copy of rtl/."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list: pattern, replacement, applied to the first match on the line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])& (?!&)", "| "),
    (r"\|(?![|=])", "&"),
    (r"!(?!=)", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|kill|state|stall|grant|free|busy|done|take|last)\b")


def unit_files(units):
    files = []
    for unit, patterns in units.items():
        for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
            if any(re.fullmatch(pattern, name) for pattern in patterns):
                files.append((unit, os.path.join("rtl", name)))
    return files


def candidates(units):
    lines = []
    for unit, path in unit_files(units):
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//", 1)[0]
                if not code.strip() or code.strip().startswith(("import", "localparam", "parameter",
                                                                 "for ")):
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL.search(code) else "data"
                        lines.append((unit, path, number, kind, pattern, replacement, text.rstrip("\n")))
                        break
    return lines


def shuffled(items, seed):
    # shuf draws from a byte stream made from the seed, so a draw can be repeated.
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = os.path.join(ROOT, "build/mutants/random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    stream = random.Random(seed)
    with open(source, "wb") as handle:
        handle.write(bytes(stream.getrandbits(8) for _ in range(1 << 16)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input=data, text=True,
                            capture_output=True, check=True)
    return [items[int(word)] for word in result.stdout.split()]


def draw(options):
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    else:
        rows = []
    taken = {(row["file"], row["line"]) for row in rows}
    units = {}
    for spec in options.unit:
        name, _, patterns = spec.partition("=")
        units[name] = patterns.split(",")
    tests = dict(spec.split("=", 1) for spec in options.test)
    pool = [item for item in candidates(units) if (item[1], str(item[2])) not in taken]
    pool = shuffled(pool, options.seed)
    control = [item for item in pool if item[3] == "control"]
    data = [item for item in pool if item[3] == "data"]
    chosen = control[: options.count // 2] + data[: options.count - options.count // 2]
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for unit, path, number, kind, pattern, replacement, text in chosen:
        new = re.sub(pattern, replacement, text, count=1)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                     "kind": kind, "old": text.strip(), "new": new.strip(), "test": tests[unit]})
        next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(chosen)} rows added to {os.path.relpath(TABLE, ROOT)}")


def relocate(options):
    # A row follows its text when edits above it move the line, to the
    # nearest line holding that text. A row whose text is gone leaves the
    # table.
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    kept = []
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        lines = []
        if os.path.exists(path):
            with open(path) as handle:
                lines = [line.strip() for line in handle]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            kept.append(row)
            continue
        places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if places:
            place = min(places, key=lambda line: abs(line - number))
            print(f"moved    {row['id']} {row['file']}:{row['line']} -> {place}")
            row["line"] = str(place)
            kept.append(row)
        else:
            print(f"gone     {row['id']} {row['file']}:{row['line']}")
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(kept)
    print(f"{len(rows) - len(kept)} rows gone, {len(kept)} kept")


def run(options):
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if options.units:
        rows = [row for row in rows if row["unit"] in options.units.split(",")]
    waived = {}
    waiver_file = os.path.join(ROOT, "dv/mutants/waivers.tsv")
    if os.path.exists(waiver_file):
        with open(waiver_file) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, _, reason = line.rstrip("\n").partition("\t")
                    waived[name] = reason
    equivalent = {}
    equivalent_file = os.path.join(ROOT, "dv/mutants/equivalent.tsv")
    if os.path.exists(equivalent_file):
        with open(equivalent_file) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, top, files = line.rstrip("\n").split("\t")
                    equivalent[name] = (top, files.split())

    def prove(row, folder):
        top, files = equivalent[row["id"]]
        gold = " ".join(os.path.join(ROOT, "rtl", name) for name in files)
        gate = " ".join(os.path.join(folder, "rtl", name) for name in files)
        config = os.path.join(folder, "equivalence.eqy")
        with open(config, "w") as handle:
            handle.write(f"[gold]\nread_slang {gold} --top {top}\nprep -top {top}\n\n"
                         f"[gate]\nread_slang {gate} --top {top}\nprep -top {top}\n\n"
                         "[partition *]\nmerge *\n\n[strategy sat]\nuse sat\ndepth 1\n")
        result = subprocess.run(["eqy", "-f", "-d", os.path.join(folder, "equivalence"), config],
                                cwd=folder, capture_output=True, text=True)
        return "EQUIV" if result.returncode == 0 and "DONE (PASS" in result.stdout else "SURVIVED"

    def attempt(row):
        folder = os.path.join(ROOT, "build/mutants", row["id"])
        shutil.rmtree(folder, ignore_errors=True)
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
        target = os.path.join(folder, row["file"])
        with open(target) as handle:
            lines = handle.readlines()
        number = int(row["line"]) - 1
        if number >= len(lines) or lines[number].strip() != row["old"]:
            return "GONE"
        indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"] + "\n"
        with open(target, "w") as handle:
            handle.writelines(lines)
        elab = os.environ["KV_SIM"].split() + os.environ["KV_ELAB_OPT"].split() + [
            os.environ["KV_FILES_OPT"], os.path.join(folder, "rtl/kv_engine.f"),
            os.environ["KV_TOP_OPT"], "kv_engine"]
        if subprocess.run(elab, cwd=folder, capture_output=True).returncode != 0:
            return "NOBUILD"
        words = [sys.executable, os.path.join(ROOT, "scripts/regress.py"), *options.lists,
                 "--rtl", os.path.join(folder, "rtl"), "--only-exact", row["test"],
                 "--build", os.path.join(folder, "run"), "--jobs", "1", "--known", "/dev/null",
                 "--seed", str(options.seed)]
        if row["id"] in equivalent:
            return prove(row, folder)
        result = subprocess.run(words, capture_output=True, text=True)
        if result.returncode != 0:
            return "KILLED"
        return "WAIVED" if row["id"] in waived else "SURVIVED"

    killed = survived = broken = equal = excused = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        outcomes = pool.map(attempt, rows)
        for row, state in zip(rows, outcomes):
            if state == "KILLED":
                killed += 1
            elif state == "SURVIVED":
                survived += 1
            elif state in ("GONE", "NOBUILD"):
                broken += 1
            elif state == "EQUIV":
                equal += 1
            elif state == "WAIVED":
                excused += 1
            print(f"{state:8} {row['id']} {row['file']}:{row['line']} {row['test']}", flush=True)
    print(f"{killed} killed, {equal} proved equivalent, {excused} waived, {survived} survived, "
          f"{broken} not run")
    return 1 if survived or broken else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--unit", action="append", default=[], help="name=regex,regex")
    draw_parser.add_argument("--test", action="append", default=[], help="unit=test name")
    sub.add_parser("relocate")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("lists", nargs="+")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--seed", type=int, default=1)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    options = parser.parse_args()
    if options.command == "draw":
        draw(options)
        return 0
    if options.command == "relocate":
        relocate(options)
        return 0
    return run(options)


if __name__ == "__main__":
    sys.exit(main())
