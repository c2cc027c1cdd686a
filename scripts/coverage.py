#!/usr/bin/env python3
"""Build the test lists under Verilator with line, branch and cover point coverage, run them, merge and report."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

from regress import read_known, read_list, take_seed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
GOAL = 90.0
VLT = os.path.join(ROOT, "dv/coverage/verilator.vlt")
EXCLUSIONS = os.path.join(ROOT, "dv/coverage/exclusions.list")
UNHIT_BINS = os.path.join(ROOT, "dv/coverage/unhit_bins.list")
COVER_POINTS = "dv/tb/tb_cover.sv"
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
             "--x-assign", "fast", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}


# BUILD AND RUN
def build_key(test):
    defines = tuple(sorted(arg.split("=", 1)[1] for arg in test["args"] if arg.startswith("@define=")))
    return test["top"], test["list"], defines


def build_name(key):
    top, _, defines = key
    return "_".join([top] + [define.lower() for define in defines])


def build(key, folder, build_jobs, cflags, reuse):
    top, file_list, defines = key
    obj = os.path.join(folder, "obj", build_name(key))
    binary = os.path.join(obj, "V" + top)
    if reuse:
        return key, binary if os.path.exists(binary) else None, 0.0
    os.makedirs(obj, exist_ok=True)
    words = VERILATOR + ["--top-module", top, "-Mdir", obj, "--build-jobs", str(build_jobs),
                         "-CFLAGS", cflags, VLT]
    words += ["+define+" + define for define in defines]
    words += ["-F", "rtl/kv_engine.f", "-F", "rtl/chk/kv_chk.f", "-F", file_list]
    if top == "tb":
        words.append(COVER_POINTS)
    start = time.time()
    with open(os.path.join(obj, "build.log"), "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in words) + "\n")
        handle.flush()
        code = subprocess.run(words, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    if code != 0 or not os.path.exists(binary):
        return key, None, time.time() - start
    return key, binary, time.time() - start


def run(test, binary, folder, seed, timeout):
    os.makedirs(folder, exist_ok=True)
    data = os.path.join(folder, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    args = [arg for arg in test["args"] if not arg.startswith("@define=")]
    args, seed = take_seed(args, seed)
    if "@random_init" in args:
        args.remove("@random_init")
        args.append("+verilator+rand+reset+2")
    words = [binary, f"+verilator+seed+{seed}", "+verilator+coverage+file+coverage.dat"] + args
    start = time.time()
    with open(os.path.join(folder, "sim.log"), "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in words) + "\n")
        handle.flush()
        try:
            code = subprocess.run(words, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    with open(os.path.join(folder, "sim.log"), errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and any(line.startswith("TEST PASSED") for line in text.splitlines())
    reason = ""
    if not passed:
        reason = f"wall-clock limit of {timeout} s" if code == "timeout" else f"exit {code}"
        for line in text.splitlines():
            if "Error" in line or "ERROR" in line or "FAIL" in line:
                reason += ": " + line.strip()[:160]
                break
    elif not os.path.exists(data):
        passed, reason = False, "no coverage.dat written"
    return passed, reason, time.time() - start


# MERGE
def read_points(path, points, bins):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("t") == "covergroup":
                bins[fields["h"]] = bins.get(fields["h"], 0) + int(match.group(2))
                continue
            name = os.path.relpath(os.path.normpath(os.path.join(ROOT, fields["f"])), ROOT)
            key = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            entry = points.setdefault(key, {"count": 0, "span": fields.get("S", "")})
            entry["count"] += int(match.group(2))


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, points):
    # Entries are found by their text, because line numbers move as the RTL changes. Entries
    # that share a file and text take that text's lines in order, and the counts must agree.
    excluded, errors = {}, []
    if not os.path.exists(path):
        return excluded, errors
    pattern = re.compile(r'^(\S+)\s+(\S+)\s+"([^"]*)"\s+(\S.*)$')
    entries = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                errors.append(f"{os.path.relpath(path, ROOT)}:{number}: expected file kind \"text\" reason")
                continue
            name, kind, text, reason = match.groups()
            entries.setdefault((name, text), []).append((kind, reason))
    for (name, text), kinds in entries.items():
        source_path = os.path.join(ROOT, name)
        if not os.path.exists(source_path):
            errors.append(f"{name}: excluded file does not exist")
            continue
        with open(source_path, errors="replace") as source:
            lines = [number for number, line in enumerate(source.read().splitlines(), 1) if text in line]
        if len(lines) != len(kinds):
            errors.append(f"{name}: exclusion text \"{text}\" is on {len(lines)} lines, {len(kinds)} entries")
            continue
        if not any(key[0] == name for key in points):
            continue
        for line_number, (kind, reason) in zip(lines, kinds):
            keys = [key for key in points if key[0] == name and key[1] == line_number and key[4] == kind]
            if not keys:
                errors.append(f"{name}:{line_number}: no {kind} point to exclude")
                continue
            for key in keys:
                excluded[key] = reason
    return excluded, errors


def summarize(points, excluded):
    files = {}
    for key, entry in points.items():
        name, _, _, kind, comment = key
        if not (name.startswith("rtl/") and name.endswith(".sv")) or name.startswith("rtl/chk/"):
            continue
        record = files.setdefault(name, {"lines": {}, "branches": [0, 0], "excluded": 0, "missed": []})
        if key in excluded:
            record["excluded"] += 1
            continue
        hit = entry["count"] > 0
        if kind == "branch" or (kind == "line" and comment == "case"):
            record["branches"][0] += hit
            record["branches"][1] += 1
        for line in span_lines(entry["span"]):
            record["lines"][line] = record["lines"].get(line, False) or hit
        if not hit:
            record["missed"].append(key)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, handle):
    handle.write(f"{'file':34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excl':>5}\n")
    rows = []
    sources = sorted(os.path.join("rtl", name) for name in os.listdir(os.path.join(ROOT, "rtl"))
                     if name.endswith(".sv"))
    for name in sorted(set(sources) | set(files)):
        if name not in files:
            rows.append((name, None, None, None, None, None))
            continue
        record = files[name]
        lines_hit = sum(record["lines"].values())
        lines_total = len(record["lines"])
        rows.append((name, lines_hit, lines_total, record["branches"][0], record["branches"][1],
                     record["excluded"]))
    counted = [row for row in rows if row[1] is not None]
    line_hit = sum(row[1] for row in counted)
    line_total = sum(row[2] for row in counted)
    branch_hit = sum(row[3] for row in counted)
    branch_total = sum(row[4] for row in counted)
    for name, lhit, ltotal, bhit, btotal, excl in rows:
        if lhit is None:
            handle.write(f"{name:34} {'no statements or branches':>27}\n")
            continue
        handle.write(f"{name:34} {lhit:6}/{ltotal:<6} {percent(lhit, ltotal):6.1f} "
                     f"{bhit:6}/{btotal:<6} {percent(bhit, btotal):6.1f} {excl:5}\n")
    handle.write(f"{'total':34} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                 f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}\n")
    return percent(line_hit, line_total), percent(branch_hit, branch_total), line_total + branch_total


# COVER POINTS
def read_unhit_list(path):
    listed, errors = {}, []
    if not os.path.exists(path):
        return listed, [f"{os.path.relpath(path, ROOT)} is missing"]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                errors.append(f"{os.path.relpath(path, ROOT)}:{number}: bin {name} has no reason")
                continue
            listed[name] = reason.strip()
    return listed, errors


def check_bins(bins, listed, handle):
    errors = []
    handle.write(f"{'bin':64} {'hits':>10}\n")
    for name in sorted(bins):
        state = ""
        if bins[name] == 0:
            state = "unhit, listed" if name in listed else "UNHIT"
            if name not in listed:
                errors.append(f"cover bin {name} unhit and not in {os.path.relpath(UNHIT_BINS, ROOT)}")
        elif name in listed:
            state = "HIT BUT LISTED"
            errors.append(f"cover bin {name} is hit but still listed as unhit")
        handle.write(f"{name:64} {bins[name]:10} {state}\n")
    for name in sorted(set(listed) - set(bins)):
        errors.append(f"listed cover bin {name} does not exist")
    hit = sum(1 for count in bins.values() if count)
    handle.write(f"{hit} of {len(bins)} bins hit, {len(listed)} listed as unhit\n")
    return errors


def write_missed(files, path):
    sources = {}
    with open(path, "w") as handle:
        for name in sorted(files):
            if name not in sources:
                with open(os.path.join(ROOT, name), errors="replace") as source:
                    sources[name] = source.read().splitlines()
            for key in sorted(files[name]["missed"], key=lambda key: (key[1], key[2])):
                text = sources[name][key[1] - 1].strip() if key[1] <= len(sources[name]) else ""
                handle.write(f"{name}:{key[1]} {key[4]:9} {text[:100]}\n")


# MAIN
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, default=4)
    parser.add_argument("--builds", type=int, default=2, help="Verilator builds at once")
    parser.add_argument("--cflags", default="-O1", help="C++ flags of the top-level build")
    parser.add_argument("--unit-cflags", default="-O0",
                        help="C++ flags of the unit builds, whose testbench processes compile slowly")
    parser.add_argument("--build", default=os.path.join(ROOT, "build/cov"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv/tests/known_issues.list"))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="")
    parser.add_argument("--no-build", action="store_true", help="run the binaries already built")
    parser.add_argument("--report-only", action="store_true")
    options, extra = parser.parse_known_args()
    extra = [word for word in extra if word.startswith("+")]
    folder = os.path.abspath(options.build)
    start = time.time()

    tests = []
    for path in options.lists:
        tests += read_list(path)
    if options.only:
        tests = [test for test in tests if re.search(options.only, test["name"])]
    if not tests:
        sys.exit("no test selected")
    known = read_known(options.known)

    # Run folders sit two levels below the build folder, as the lists' relative paths expect.
    runs = [(test, test["name"], extra if test["top"] == "tb" else []) for test in tests]

    failed = []
    if not options.report_only:
        keys = list(dict.fromkeys(build_key(test) for test, _, _ in runs))
        results = []
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.builds) as builds, \
                concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            pending = [builds.submit(build, key, folder, options.build_jobs,
                                     options.cflags if key[0] == "tb" else options.unit_cflags,
                                     options.no_build) for key in keys]
            jobs = {}
            for job in concurrent.futures.as_completed(pending):
                key, binary, seconds = job.result()
                if binary is None:
                    print(f"BUILD FAILED {build_name(key):28} {seconds:7.1f} s "
                          f"see {os.path.relpath(folder, ROOT)}/obj/{build_name(key)}/build.log", flush=True)
                    failed.append(f"build {build_name(key)}")
                    continue
                print(f"BUILT  {build_name(key):34} {seconds:7.1f} s", flush=True)
                for test, name, args in runs:
                    if build_key(test) == key:
                        run_test = dict(test, args=test["args"] + args)
                        jobs[pool.submit(run, run_test, binary, os.path.join(folder, name),
                                         options.seed, options.timeout)] = (test["name"], name)
            for job in concurrent.futures.as_completed(jobs):
                test_name, name = jobs[job]
                passed, reason, seconds = job.result()
                state = "PASS" if passed else ("KNOWN" if test_name in known else "FAIL")
                print(f"{state:6} {name:34} {seconds:7.1f} s {reason}", flush=True)
                results.append((name, passed))
                if not passed and test_name not in known:
                    failed.append(f"test {name}")
        not_run = [name for _, name, _ in runs if name not in {result[0] for result in results}]
        failed += [f"test {name} (not run)" for name in not_run]

    # Only passing runs count.
    points, bins, merged = {}, {}, []
    for _, name, _ in runs:
        data = os.path.join(folder, name, "coverage.dat")
        log = os.path.join(folder, name, "sim.log")
        if not os.path.exists(data) or not os.path.exists(log):
            continue
        with open(log, errors="replace") as handle:
            if not any(line.startswith("TEST PASSED") for line in handle):
                continue
        read_points(data, points, bins)
        merged.append(data)
    if not merged:
        sys.exit("no coverage data from a passing test")
    subprocess.run(["verilator_coverage", "--write", os.path.join(folder, "merged.dat")] + merged, check=True,
                   stdout=subprocess.DEVNULL)

    excluded, errors = read_exclusions(EXCLUSIONS, points)
    failed += errors
    files = summarize(points, excluded)
    with open(os.path.join(folder, "report.txt"), "w") as handle:
        line_pct, branch_pct, total = report(files, handle)
    write_missed(files, os.path.join(folder, "missed.txt"))
    with open(os.path.join(folder, "report.txt")) as handle:
        sys.stdout.write(handle.read())
    print(f"{len(merged)} runs merged, {len(excluded)} points excluded, "
          f"uncovered points in {os.path.relpath(folder, ROOT)}/missed.txt")
    if total == 0:
        failed.append("no RTL coverage points")

    # Cover points exist only in the top-level testbench.
    if any(test["top"] == "tb" for test, _, _ in runs):
        listed, errors = read_unhit_list(UNHIT_BINS)
        failed += errors
        if not bins:
            failed.append("no cover point data from a passing top-level test")
        with open(os.path.join(folder, "cover_report.txt"), "w") as handle:
            failed += check_bins(bins, listed, handle)
        with open(os.path.join(folder, "cover_report.txt")) as handle:
            sys.stdout.write(handle.read())
    if line_pct < GOAL:
        failed.append(f"line coverage {line_pct:.1f}% below {GOAL:.0f}%")
    if branch_pct < GOAL:
        failed.append(f"branch coverage {branch_pct:.1f}% below {GOAL:.0f}%")
    print(f"{time.time() - start:.0f} s in all")
    for reason in failed:
        print("FAIL " + reason)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
