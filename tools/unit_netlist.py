#!/usr/bin/env python3
"""Units of the engine top, and the netlist slices and result table of the unit proofs."""

import argparse
import json
import pathlib
import re
import sys

MODULE_START = re.compile(r"^module\s+(\S+)\s*\(")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}


def fail(message):
    print(f"unit_netlist: {message}", file=sys.stderr)
    sys.exit(1)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def base_name(module):
    """Module of the source that a synthesized variant (m__hash, m$1) was built from."""
    return re.split(r"__|\$", module, maxsplit=1)[0]


def source_units(top_file, source_dir):
    """Pairs of module and instance for every module instance of the top source."""
    modules = set()
    for path in pathlib.Path(source_dir).glob("*.sv"):
        modules.update(re.findall(r"^\s*module\s+(\w+)", strip_comments(path.read_text()), re.M))
    text = strip_comments(pathlib.Path(top_file).read_text())
    pairs = re.findall(r"\b(\w+)\s*(?:#\s*\(.*?\)\s*)?\b(u_\w+)\s*\(", text, re.S)
    return [(module, instance) for module, instance in pairs if module in modules]


def read_modules(path, wanted):
    """Text of the modules that wanted() accepts, and the cell count of every module."""
    texts = {}
    cells = {}
    name = None
    lines = None
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE_START.match(line)
                if match:
                    name = match.group(1)
                    cells[name] = 0
                    lines = [line] if wanted(name) else None
                continue
            if lines is not None:
                lines.append(line)
            if line.startswith("endmodule"):
                if lines is not None:
                    texts[name] = "".join(lines)
                name = None
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                cells[name] += 1
    if name is not None:
        fail(f"{path}: module {name} has no end")
    return texts, cells


def instances(text):
    found = {}
    for line in text.splitlines()[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            found[match.group(2)] = match.group(1)
    return found


def command_units(args):
    for module, instance in source_units(args.top_file, args.source_dir):
        print(module if args.modules else f"{module} {instance}")


def command_slice(args):
    unit = None if args.unit == "glue" else args.unit
    expected = source_units(args.top_file, args.source_dir)
    unit_modules = {module for module, _ in expected}
    if unit is not None and unit not in unit_modules:
        fail(f"{unit} is no unit of {args.top}")

    netlist_texts, netlist_cells = read_modules(
        args.netlist, lambda name: name == args.top or base_name(name) == unit)
    if args.top not in netlist_texts:
        fail(f"{args.netlist}: no module {args.top}")
    reference_texts, _ = read_modules(args.reference, lambda name: name == args.top)
    boxes = set(re.findall(r"^module\s+(\S+)\s*\(", pathlib.Path(args.boxes).read_text(), re.M))

    netlist_instances = instances(netlist_texts[args.top])
    reference_instances = instances(reference_texts[args.top])
    top_text = netlist_texts[args.top]
    rows = []
    for module, instance in expected:
        kept = netlist_instances.get(instance)
        box = reference_instances.get(instance)
        if kept is not None and kept == box and box in boxes and module != unit:
            continue
        if kept is None or kept not in netlist_cells:
            fail(f"{instance} ({module}) is not kept as a module in {args.netlist}")
        if base_name(kept) != module:
            fail(f"{instance} is {kept} in {args.netlist}, not {module}")
        if module == unit:
            if reference_instances.get(instance) in boxes:
                fail(f"{instance} is a black box of the reference")
            rows.append(f"{instance} {kept} {netlist_cells[kept]}")
            continue
        if box not in boxes:
            fail(f"{instance} is no black box of the reference")
        top_text = re.sub(rf"^(\s*){re.escape(kept)}(\s+{re.escape(instance)}\s*\()",
                          rf"\g<1>{box}\g<2>", top_text, count=1, flags=re.M)
    if unit is None:
        rows.append(f"{args.top} {args.top} {netlist_cells[args.top]}")

    with open(args.output, "w") as output:
        output.write(top_text)
        for name, text in netlist_texts.items():
            if name != args.top:
                output.write(text)
    with open(args.cells, "w") as table:
        table.write("\n".join(rows) + "\n")


def command_join(args):
    expected = source_units(args.top_file, args.source_dir)
    glue_texts, _ = read_modules(args.glue, lambda name: name == args.top)
    if args.top not in glue_texts:
        fail(f"{args.glue}: no module {args.top}")
    top_text = glue_texts[args.top]
    joined = {}
    for path in args.units:
        texts, _ = read_modules(path, lambda name: True)
        if args.top not in texts:
            fail(f"{path}: no module {args.top}")
        run_top = texts.pop(args.top)
        for instance, module in instances(run_top).items():
            if module not in texts:
                continue
            top_text, count = re.subn(rf"^(\s*)\S+(\s+{re.escape(instance)}\s*\()",
                                      rf"\g<1>{module}\g<2>", top_text, count=1, flags=re.M)
            if count != 1:
                fail(f"{instance} of {path} is not in {args.glue}")
        for name, text in texts.items():
            if joined.setdefault(name, text) != text:
                fail(f"{name} differs between the runs")
    top_instances = instances(top_text)
    for module, instance in expected:
        if base_name(top_instances.get(instance, "")) != module or top_instances[instance] not in joined:
            fail(f"no run keeps {instance} ({module})")
    with open(args.output, "w") as output:
        output.write(top_text)
        for text in joined.values():
            output.write(text)


def command_report(args):
    modules = sorted({module for module, _ in source_units(args.top_file, args.source_dir)})
    expected = ["glue"] + modules
    if args.own_glue:
        expected += [f"{module}/glue" for module in modules]
    status = 0
    lines = ["unit instance module cells exit check_s peak_mb synthesis_s"]
    for unit in expected:
        folder = pathlib.Path(args.folder) / unit
        result = folder / "result.txt"
        cells = folder / "cells.txt"
        if not result.is_file() or not cells.is_file():
            lines.append(f"{unit} - - - missing - - -")
            status = 1
            continue
        words = result.read_text().split()
        if len(words) != 2 or not all(word.isdigit() for word in words):
            lines.append(f"{unit} - - - unreadable - - -")
            status = 1
            continue
        exit_code, seconds = words
        if exit_code != "0":
            status = 1
        summary = folder / "synth" / "summary.txt"
        synthesis = "-"
        if summary.is_file():
            found = re.findall(r"^run_time_s (\d+)$", summary.read_text(), re.M)
            synthesis = found[-1] if found else "-"
        peak = "-"
        report = folder / "report.json"
        if report.is_file():
            try:
                peak = str(json.loads(report.read_text())["resources"]["peak_rss_mb"])
            except (ValueError, KeyError, TypeError):
                peak = "-"
        for row in cells.read_text().split("\n"):
            if row.strip():
                lines.append(f"{unit} {row} {exit_code} {seconds} {peak} {synthesis}")
    text = "\n".join(lines) + "\n"
    pathlib.Path(args.folder, "units.txt").write_text(text)
    print(text, end="")
    if status:
        print("unit equivalence: not every unit is proved (only exit 0 passes)")
    return status


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)

    units = sub.add_parser("units")
    units.add_argument("top_file")
    units.add_argument("source_dir")
    units.add_argument("--modules", action="store_true")

    slicer = sub.add_parser("slice")
    slicer.add_argument("top_file")
    slicer.add_argument("source_dir")
    slicer.add_argument("--top", required=True)
    slicer.add_argument("--unit", required=True)
    slicer.add_argument("--netlist", required=True)
    slicer.add_argument("--reference", required=True)
    slicer.add_argument("--boxes", required=True)
    slicer.add_argument("--output", required=True)
    slicer.add_argument("--cells", required=True)

    joiner = sub.add_parser("join")
    joiner.add_argument("top_file")
    joiner.add_argument("source_dir")
    joiner.add_argument("--top", required=True)
    joiner.add_argument("--glue", required=True)
    joiner.add_argument("--output", required=True)
    joiner.add_argument("units", nargs="+")

    report = sub.add_parser("report")
    report.add_argument("top_file")
    report.add_argument("source_dir")
    report.add_argument("folder")
    report.add_argument("--own-glue", action="store_true")

    args = parser.parse_args()
    if args.command == "units":
        command_units(args)
    elif args.command == "slice":
        command_slice(args)
    elif args.command == "join":
        command_join(args)
    else:
        sys.exit(command_report(args))


if __name__ == "__main__":
    main()
