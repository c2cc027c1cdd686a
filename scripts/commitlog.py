#!/usr/bin/env python3
"""Compare a testbench commit log with an emulator's CPU-state log."""
import argparse
import re
import sys

STATE_PC = re.compile(r"^\s*pc\s+([0-9a-f]+)\s*$")
STATE_REG = re.compile(r"([xf])(\d+)/\S+\s+([0-9a-f]{16})")


def read_states(path):
    """Yield (pc, registers) for every instruction in a one-instruction-per-block state log."""
    pc = None
    regs = {}
    with open(path) as log:
        for line in log:
            match = STATE_PC.match(line)
            if match:
                if pc is not None:
                    yield pc, regs
                pc = int(match.group(1), 16)
                regs = {}
                continue
            for kind, number, value in STATE_REG.findall(line):
                regs[f"{kind}{number}"] = int(value, 16)
    if pc is not None:
        yield pc, regs


def reduce_emulator(path):
    """Reduce the state log to (pc, changed registers, registers after) per instruction."""
    states = list(read_states(path))
    steps = []
    for index, (pc, regs) in enumerate(states):
        after = states[index + 1][1] if index + 1 < len(states) else regs
        written = {name: value for name, value in after.items() if name != "x0" and regs.get(name) != value}
        steps.append((pc, written, after))
    return steps


def read_commits(path):
    """Read the testbench log: pc, then nothing, 'trap N' or a register write."""
    steps = []
    with open(path) as log:
        for number, line in enumerate(log, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                pc = int(fields[0], 16)
                if len(fields) == 1:
                    steps.append((pc, None, None))
                elif fields[1] == "trap":
                    steps.append((pc, "trap", int(fields[2])))
                else:
                    name, value = fields[1].split("=")
                    steps.append((pc, name, int(value, 16)))
            except (ValueError, IndexError):
                sys.exit(f"{path}:{number}: cannot parse '{line.strip()}'")
    return steps


def compare(commit_path, emulator_path):
    commits = read_commits(commit_path)
    emulated = reduce_emulator(emulator_path)
    if not commits:
        return f"{commit_path}: empty"
    limit = min(len(commits), len(emulated))
    for index in range(limit):
        pc, name, value = commits[index]
        emu_pc, written, after = emulated[index]
        if pc != emu_pc:
            return f"instruction {index}: pc {pc:x}, emulator {emu_pc:x}"
        if name == "trap":
            if index != len(emulated) - 1:
                return f"instruction {index}: trap at {pc:x} before the emulator's end"
            continue
        extra = sorted(reg for reg in written if reg != name)
        if extra:
            return f"instruction {index} at {pc:x}: emulator also writes {extra}"
        if name is not None and after.get(name) != value:
            return f"instruction {index} at {pc:x}: {name}={value:x}, emulator {after.get(name, 0):x}"
    if len(commits) != len(emulated):
        return f"{len(commits)} commits, emulator ran {len(emulated)} instructions"
    if commits[-1][1] != "trap":
        return "commit log does not end with the exit trap"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("commits", help="testbench commit log of one thread")
    parser.add_argument("emulator", help="emulator log written with -one-insn-per-tb -d cpu,fpu")
    args = parser.parse_args()
    error = compare(args.commits, args.emulator)
    if error:
        print(f"MISMATCH {args.commits}: {error}")
        return 1
    print(f"MATCH {args.commits}: {len(read_commits(args.commits))} instructions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
