#!/usr/bin/env python3
"""Run a command and stop it if its processes together grow past a memory cap."""

import argparse
import os
import signal
import subprocess
import sys
import time


def tree_rss_kb(root):
    children = {}
    rss = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as stat:
                fields = stat.read().rsplit(")", 1)[1].split()
            with open(f"/proc/{entry}/statm") as statm:
                pages = int(statm.read().split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(int(fields[1]), []).append(int(entry))
        rss[int(entry)] = pages * os.sysconf("SC_PAGE_SIZE") // 1024
    total = 0
    pending = [root]
    while pending:
        pid = pending.pop()
        total += rss.get(pid, 0)
        pending += children.get(pid, [])
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cap-mb", type=int, required=True)
    parser.add_argument("--peak", required=True, help="file for the peak in MB")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command")

    # The command gets a group of its own, so that a stop reaches all of it.
    process = subprocess.Popen(command, start_new_session=True)

    def stop(number, frame):
        os.killpg(process.pid, signal.SIGTERM)
        sys.exit(128 + number)
    signal.signal(signal.SIGTERM, stop)

    peak = 0
    stopped = False
    try:
        while process.poll() is None:
            peak = max(peak, tree_rss_kb(process.pid))
            if peak > args.cap_mb * 1024 and not stopped:
                print(f"run_capped: {peak // 1024} MB is over the cap of {args.cap_mb} MB, stopping",
                      file=sys.stderr)
                os.killpg(process.pid, signal.SIGTERM)
                stopped = True
            time.sleep(5)
    except KeyboardInterrupt:
        os.killpg(process.pid, signal.SIGTERM)
        raise
    finally:
        with open(args.peak, "w") as output:
            output.write(f"{peak // 1024}\n")
    sys.exit(process.returncode if not stopped else 3)


if __name__ == "__main__":
    main()
