#!/usr/bin/env python3
"""Draw one-line RTL faults once, and run each against its test on a copy of rtl/."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
MAX_WAIVED = 2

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
    # nearest line holding that text. A text found on several lines, such as
    # a reset, may have landed on another register, so those moves are
    # listed for a check by hand. A row whose text is gone stays in the
    # table, because its job may now sit on a rewritten line, and the run
    # counts it as not run until it is placed by hand or its job is gone.
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        lines = []
        if os.path.exists(path):
            with open(path) as handle:
                lines = [line.strip() for line in handle]
        number = int(row["line"])
        places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if number in places:
            continue
        if places:
            place = min(places, key=lambda line: abs(line - number))
            note = "   check, the text is on lines " + " ".join(map(str, places)) if len(places) > 1 else ""
            print(f"moved    {row['id']} {row['file']}:{row['line']} -> {place}{note}")
            row["line"] = str(place)
        else:
            print(f"gone     {row['id']} {row['file']}:{row['line']}   find the line that does its job")
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_rows(path, width):
    rows = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    words = line.rstrip("\n").split("\t")
                    if len(words) != width:
                        raise SystemExit(f"{os.path.relpath(path, ROOT)}: not {width} columns: {line}")
                    rows[words[0]] = words[1:]
    return rows


def run(options):
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if options.units:
        rows = [row for row in rows if row["unit"] in options.units.split(",")]
    if options.rows:
        rows = [row for row in rows if row["id"] in options.rows.split(",")]
    waived = read_rows(os.path.join(ROOT, "dv/mutants/waivers.tsv"), 2)
    equivalent = read_rows(os.path.join(ROOT, "dv/mutants/equivalent.tsv"), 3)
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"{len(waived)} waivers, at most {MAX_WAIVED} are allowed")

    def prove(row, folder):
        # A proof that cannot start or ends without an answer leaves the row a survivor.
        words = shlex.split(os.environ.get("KV_PROVE", ""))
        if not words:
            return "SURVIVED"
        top = equivalent[row["id"]][0]
        result = subprocess.run(words + [os.path.join(ROOT, "rtl/kv_engine.f"),
                                         os.path.join(folder, "rtl/kv_engine.f"), top,
                                         os.path.join(folder, "proof")],
                                capture_output=True, text=True)
        with open(os.path.join(folder, "proof.log"), "w") as handle:
            handle.write(result.stdout + result.stderr)
        return "EQUIV" if result.returncode == 0 else "SURVIVED"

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
        result = subprocess.run(words, capture_output=True, text=True)
        if result.returncode != 0:
            return "KILLED"
        if row["id"] in equivalent:
            return prove(row, folder)
        return "WAIVED" if row["id"] in waived else "SURVIVED"

    counts = {"KILLED": 0, "EQUIV": 0, "WAIVED": 0, "SURVIVED": 0, "GONE": 0, "NOBUILD": 0}
    # Rows with a proof start first, because their proofs take longest.
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {}
        for row in sorted(rows, key=lambda row: row["id"] not in equivalent):
            futures[row["id"]] = pool.submit(attempt, row)
        for row in rows:
            state = futures[row["id"]].result()
            counts[state] += 1
            print(f"{state:8} {row['id']} {row['file']}:{row['line']} {row['test']}", flush=True)
    print(f"{len(rows)} rows: {counts['KILLED']} killed, {counts['EQUIV']} proved equivalent, "
          f"{counts['WAIVED']} waived, {counts['SURVIVED']} survived, "
          f"{counts['GONE'] + counts['NOBUILD']} not run")
    return 1 if counts["SURVIVED"] or counts["GONE"] or counts["NOBUILD"] else 0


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
    run_parser.add_argument("--rows", default="")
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
