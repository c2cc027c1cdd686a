#!/usr/bin/env python3
"""Run a test list on the simulator named by the environment and summarise."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected name, top and file list")
            tests.append({"name": words[0], "top": words[1], "list": words[2], "args": words[3:]})
    return tests


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def take_seed(args, seed):
    # A list line's @seed=N replaces the seed of the call.
    for word in [arg for arg in args if arg.startswith("@seed=")]:
        args.remove(word)
        seed = int(word.split("=", 1)[1])
    return args, seed


def command(test, seed, extra, defines, rtl):
    env = os.environ
    words = shlex.split(env["KV_SIM"])
    for define in defines:
        words.append(env["KV_DEFINE_OPT"] + define)
    files_opt = env["KV_FILES_OPT"]
    words += [files_opt, os.path.join(rtl, "kv_engine.f")]
    words += [files_opt, os.path.join(rtl, "chk/kv_chk.f")]
    words += [files_opt, os.path.join(ROOT, test["list"])]
    args, seed = take_seed(list(test["args"]), seed)
    words += [env["KV_TOP_OPT"], test["top"], env["KV_SEED_OPT"], str(seed)]
    for word in [arg for arg in args if arg.startswith("@define=")]:
        args.remove(word)
        words.insert(len(shlex.split(env["KV_SIM"])), env["KV_DEFINE_OPT"] + word.split("=", 1)[1])
    if "@random_init" in args:
        args.remove("@random_init")
        words += shlex.split(env["KV_RANDOM_INIT"].format(seed=seed, module="kv_engine"))
    if test["top"] == "tb":
        args += extra
    return words + args


def run(test, seed, extra, defines, build, timeout, rtl):
    folder = os.path.join(build, test["name"])
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "sim.log")
    words = command(test, seed, extra, defines, rtl)
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(w) for w in words) + "\n")
        handle.flush()
        try:
            result = subprocess.run(words, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and f"TEST PASSED {test['name']}" in text
    if code == 0 and not passed and "TEST PASSED" in text:
        passed = any(line.startswith("TEST PASSED") for line in text.splitlines())
    reason = ""
    if not passed:
        if code == "timeout":
            reason = f"wall-clock limit of {timeout} s"
        elif code != 0:
            reason = f"exit {code}"
        else:
            reason = "no TEST PASSED line"
        for line in text.splitlines():
            if "Error" in line or "ERROR" in line or "FAIL" in line:
                reason += ": " + line.strip()[:160]
                break
    return test["name"], passed, reason, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build/regress"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv/tests/known_issues.list"))
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="")
    parser.add_argument("--only-exact", default="")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"))
    parser.add_argument("plusargs", nargs="*", default=[])
    options, extra = parser.parse_known_args()
    extra = [word for word in extra if word.startswith("+")]
    tests = []
    for path in options.lists:
        tests += read_list(path)
    if options.only:
        tests = [test for test in tests if options.only in test["name"]]
    if options.only_exact:
        tests = [test for test in tests if test["name"] == options.only_exact]
    if not tests:
        sys.exit("no test selected")
    known = read_known(options.known)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        jobs = [pool.submit(run, test, options.seed, extra, options.define, options.build,
                            options.timeout, options.rtl) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            name, passed, reason, seconds = job.result()
            if passed:
                state = "PASS" if name not in known else "PASS (listed as known issue)"
            else:
                state = "KNOWN" if name in known else "FAIL"
            print(f"{state:6} {name:34} {seconds:7.1f} s {reason}", flush=True)
            results.append((name, passed))

    passed = sum(1 for _, ok in results if ok)
    known_failed = sum(1 for name, ok in results if not ok and name in known)
    failed = sum(1 for name, ok in results if not ok and name not in known)
    if known_failed:
        print(f"{known_failed} known issues failed as listed in {os.path.relpath(options.known, ROOT)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
