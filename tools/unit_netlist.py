#!/usr/bin/env python3
"""Units of the engine top, and the netlist slices and result table of the unit proofs."""

import argparse
import json
import math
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


# PORT TABLE OF A UNIT
TOKEN = re.compile(r"(\\\S+)\s*(\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?|([A-Za-z_][\w$]*)\s*(\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?|\d*'[bhdo][0-9a-fA-FxXzZ_]+")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.*)$", re.S)
CONNECTION = re.compile(r"\.(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\)\s*(?=,\s*\.|$)", re.S)
CELL_OUTPUTS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}


def plain(name):
    return name[1:] if name.startswith("\\") else name


def statements(text):
    body = text.split(";", 1)[1] if text.startswith("module") else text
    return [statement.strip() for statement in body.split(";") if statement.strip()]


def module_declarations(text):
    """Direction and bit list of every declared name of a module."""
    found = {}
    for statement in statements(text):
        match = DECLARATION.match(statement)
        if not match:
            continue
        kind, high, low, names = match.groups()
        if high is None:
            bits = [None]
        else:
            step = 1 if int(high) >= int(low) else -1
            bits = list(range(int(high), int(low) - step, -step))
        for name in re.findall(r"\\\S+|[A-Za-z_][\w$]*", names):
            found[plain(name)] = (kind, bits)
    return found


def expression_bits(expression, declared):
    bits = []
    for match in TOKEN.finditer(expression):
        name = match.group(1) or match.group(5)
        if name is None:
            continue
        name = plain(name)
        high = match.group(3) or match.group(7)
        low = match.group(4) or match.group(8)
        if high is None:
            widths = declared.get(name, (None, [None]))[1]
            bits += [f"{name}[{bit}]" if bit is not None else name for bit in widths]
        elif low is None:
            bits.append(f"{name}[{high}]")
        else:
            step = 1 if int(high) >= int(low) else -1
            bits += [f"{name}[{bit}]" for bit in range(int(high), int(low) - step, -step)]
    return bits


def read_declarations(path, top):
    """Text of the top module and the declarations of every other module."""
    top_text = None
    headers = {}
    name = None
    lines = []
    declaring = False
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE_START.match(line)
                if match:
                    name = match.group(1)
                    lines = [line] if name == top else []
                continue
            if line.startswith("endmodule"):
                if name == top:
                    top_text = "".join(lines)
                else:
                    headers[name] = module_declarations("".join(lines))
                name = None
                continue
            if name != top and not declaring:
                declaring = re.match(r"^\s*(input|output|inout)\b", line) is not None
            if name == top or declaring:
                lines.append(line)
                declaring = declaring and not line.rstrip().endswith(";")
    if top_text is None:
        fail(f"{path}: no module {top}")
    return top_text, headers


def command_ports(args):
    top_text, headers = read_declarations(args.netlist, args.top)
    declared = module_declarations(top_text)
    drivers = {}
    loads = {}
    units = {}
    cells = {}

    for name, (kind, bits) in declared.items():
        for bit in bits:
            node = f"{name}[{bit}]" if bit is not None else name
            if kind == "input":
                drivers.setdefault(node, []).append(("engine", name))
            elif kind == "output":
                loads.setdefault(node, []).append(("engine", name))

    for statement in statements(top_text):
        if statement.startswith("assign"):
            target, source = statement[len("assign"):].split("=", 1)
            for sink, origin in zip(expression_bits(target, declared), expression_bits(source, declared)):
                drivers.setdefault(sink, []).append(("net", origin))
                loads.setdefault(origin, []).append(("net", sink))
            continue
        match = INSTANCE.match(statement)
        if not match or match.group(1) in KEYWORDS:
            continue
        module, instance = match.group(1), plain(match.group(2))
        pins = CONNECTION.findall(statement[match.end() - 1:].strip()[1:].rsplit(")", 1)[0])
        if module in headers and headers[module] and instance.startswith("u_"):
            units[instance] = (module, pins)
            for pin, expression in pins:
                direction = headers[module].get(plain(pin), ("input", None))[0]
                for bit in expression_bits(expression, declared):
                    table = drivers if direction == "output" else loads
                    table.setdefault(bit, []).append(("unit", (instance, plain(pin))))
        else:
            cells[instance] = pins
            outputs = [bit for pin, expression in pins if plain(pin) in CELL_OUTPUTS
                       for bit in expression_bits(expression, declared)]
            inputs = [bit for pin, expression in pins if plain(pin) not in CELL_OUTPUTS
                      for bit in expression_bits(expression, declared)]
            for bit in outputs:
                drivers.setdefault(bit, []).append(("cells", inputs))
            for bit in inputs:
                loads.setdefault(bit, []).append(("cells", outputs))

    def ends(bit, table, unit, seen):
        if bit in seen:
            return set()
        seen.add(bit)
        found = set()
        for kind, item in table.get(bit, []):
            if kind == "engine":
                found.add(f"engine:{item}")
            elif kind == "unit":
                if item[0] != unit:
                    found.add(f"unit:{item[0]}:{item[1]}")
            elif kind == "net":
                found |= ends(item, table, unit, seen)
            else:
                for other in item:
                    found |= ends(other, table, unit, seen)
        return found

    def table_of(unit):
        module, pins = units[unit]
        connected = {plain(pin): expression for pin, expression in pins}
        rows = []
        for port, (direction, _) in headers[module].items():
            if direction not in ("input", "output"):
                continue
            peers = set()
            for bit in expression_bits(connected.get(port, ""), declared):
                peers |= ends(bit, drivers if direction == "input" else loads, unit, set())
            rows.append(" ".join([f"{{{port}}}", direction] + sorted(peers)))
        return module, "\n".join(rows) + "\n"

    # With --unit all the output is a folder with one table per unit instance.
    if args.unit == "all":
        folder = pathlib.Path(args.output)
        folder.mkdir(parents=True, exist_ok=True)
        for unit in sorted(units):
            module, text = table_of(unit)
            (folder / f"{unit}.txt").write_text(text)
            print(f"{unit} {module}")
        return
    if args.unit not in units:
        fail(f"{args.unit} is not kept as a module in {args.netlist}")
    module, text = table_of(args.unit)
    pathlib.Path(args.output).write_text(text)
    print(module)


def bit_runs(indices):
    """Sorted bit indices as runs: 0-7,12."""
    runs = []
    for index in sorted(indices):
        if runs and runs[-1][1] == index - 1:
            runs[-1][1] = index
        else:
            runs.append([index, index])
    return ",".join(f"{low}" if low == high else f"{low}-{high}" for low, high in runs)


def command_budget(args):
    """Share of every bit that crosses between units, by the side its logic is on."""
    arrival = {}
    required = {}
    for line in pathlib.Path(args.pins).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] != "pin" or len(words) != 7:
            fail(f"{args.pins}: line not understood: {line[:120]}")
        instance, name, _, latest, needed = words[1:6]
        match = re.fullmatch(r"(.*?)(?:\[(\d+)\])?", name)
        key = (instance, match.group(1), int(match.group(2) or 0))
        if latest != "-":
            arrival[key] = float(latest)
        if needed != "-":
            required[key] = float(needed)

    outputs = {}
    inputs = {}
    crossings = []
    for line in pathlib.Path(args.bits).read_text().splitlines():
        words = line.split()
        if words and words[0] == "bit" and words[4] == "output" and len(words) == 7:
            outputs[(words[1], words[2], int(words[3]))] = (int(words[5]), int(words[6]))
        elif words and words[0] == "bit" and words[4] == "input" and len(words) == 7:
            inputs[(words[1], words[2], int(words[3]))] = (int(words[5]), words[6] == "1")
        elif words and words[0] == "cross" and len(words) == 8:
            crossings.append(((words[1], words[2], int(words[3])), (words[4], words[5], int(words[6])), int(words[7])))
        else:
            fail(f"{args.bits}: line not understood: {line[:120]}")
    if not crossings:
        fail(f"{args.bits}: no bit crosses between units")

    # An output launched from a register, with at most the allowance of
    # logic and no path from an input, settles early: at its synthesized
    # arrival, plus the floor for the buffers and wire of its layout and the
    # room that its hold buffers take at WC. Any other crossing ends at a
    # register of the loading unit and settles late: where the loading unit
    # needs it, less its floor and the wire.
    rows = {}
    misses = []
    unused = 0
    for driver, load, glue in crossings:
        from_register, from_input = outputs.get(driver, (-1, -1))
        to_register, to_output = inputs.get(load, (-1, False))
        if (to_register < 0 and not to_output) or (from_register < 0 and from_input < 0):
            unused += 1
            continue
        settle = arrival.get(driver)
        needed = required.get(load)
        if settle is None and needed is None:
            misses.append(f"{driver[0]} {driver[1]}[{driver[2]}] -> {load[0]} {load[1]}[{load[2]}]: not timed")
            continue
        if 0 <= from_register and from_register + glue <= args.allowance and from_input < 0 and settle is not None:
            kind = "early"
            share = math.ceil((settle + args.floor + args.hold_room) / 10) * 10
            reason = f"registered output (depth {from_register + glue}) settles at {settle:.0f} ps"
        elif 0 <= to_register <= args.allowance and needed is not None:
            kind = "late"
            share = math.floor((needed - args.floor - args.wire) / 10) * 10
            reason = f"ends at a register (depth {to_register}) needed at {needed:.0f} ps"
        else:
            kind = "both"
            share = math.floor((needed - args.floor - args.wire) / 10) * 10 if needed is not None else \
                math.ceil((settle + args.floor + args.hold_room) / 10) * 10
            reason = "logic on both sides, breaks the boundary rule"
        fits = True
        if settle is not None and settle + args.floor > share:
            fits = False
        if needed is not None and share + args.wire + args.floor > needed:
            fits = False
        if not fits:
            misses.append(f"{driver[0]} {driver[1]}[{driver[2]}] -> {load[0]} {load[1]}[{load[2]}]: {kind} share "
                          f"{share} ps, settles at {'-' if settle is None else f'{settle:.0f}'} ps, "
                          f"needed at {'-' if needed is None else f'{needed:.0f}'} ps")
        key = (driver[0], driver[1], load[0], load[1], kind, share, reason if kind != "early" else reason.split(" settles")[0])
        rows.setdefault(key, [set(), set(), []])
        rows[key][0].add(driver[2])
        rows[key][1].add(load[2])
        rows[key][2].append(settle if kind == "early" else needed)

    # Delays of each unit port bit. An input takes the latest share of its
    # drivers plus the wire, an output the period less its earliest share.
    delays = {}
    for (driver, driver_port, load, load_port, kind, share, _), (driver_bits, load_bits, _) in rows.items():
        for bit in driver_bits:
            key = (driver, "output", driver_port, bit)
            delays[key] = max(delays.get(key, 0), args.period - share)
        for bit in load_bits:
            key = (load, "input", load_port, bit)
            delays[key] = max(delays.get(key, 0), share + args.wire)
    folder = pathlib.Path(args.delays)
    folder.mkdir(parents=True, exist_ok=True)
    per_unit = {unit: {} for unit, _, _ in list(outputs) + list(inputs)}
    for (unit, direction, port, bit), delay in delays.items():
        per_unit.setdefault(unit, {}).setdefault((direction, port, delay), set()).add(bit)
    for unit, groups in sorted(per_unit.items()):
        lines = [f"{direction} {{{port}}} {bit_runs(bits)} {delay:.0f}"
                 for (direction, port, delay), bits in sorted(groups.items())]
        (folder / f"{unit}.txt").write_text("\n".join(lines) + "\n")

    print(f"period {args.period:.0f} wire {args.wire:.0f} floor {args.floor:.0f} hold_room {args.hold_room:.0f} "
          f"allowance {args.allowance}")
    print(f"crossing bits {len(crossings)}, of which {unused} are constant or load a bit that reaches nothing "
          f"and have no share")
    print("driver driver_port driver_bits load load_port load_bits kind share_ps reason")
    for key, (driver_bits, load_bits, times) in sorted(rows.items()):
        driver, driver_port, load, load_port, kind, share, reason = key
        if kind == "early":
            reason += f" settles by {max(times):.0f} ps"
        print(f"{driver} {driver_port} {bit_runs(driver_bits)} {load} {load_port} {bit_runs(load_bits)} "
              f"{kind} {share} {reason}")
    both = sum(1 for key in rows if key[4] == "both")
    if misses or both:
        for miss in misses:
            print(f"miss {miss}")
        print(f"budget: {len(misses)} crossing bits do not fit, {both} rows have logic on both sides")
        return 1
    return 0


def command_extract(args):
    """The unit's own module alone, as the netlist of its layout."""
    top_text, _ = read_declarations(args.netlist, args.top)
    for line in top_text.splitlines():
        match = INSTANCE.match(line)
        if match and plain(match.group(2)) == args.unit:
            module = match.group(1)
            break
    else:
        fail(f"{args.unit} is not an instance of {args.top} in {args.netlist}")
    texts, _ = read_modules(args.netlist, lambda name: name == module)
    if module not in texts:
        fail(f"{args.netlist}: no module {module}")
    pathlib.Path(args.output).write_text(texts[module])
    print(module)


def unit_instances(path, top):
    """Module of every unit instance of the top, from the netlist."""
    top_text, _ = read_declarations(path, top)
    found = {}
    for statement in statements(top_text):
        match = INSTANCE.match(statement)
        if match and match.group(1) not in KEYWORDS and plain(match.group(2)).startswith("u_"):
            found[plain(match.group(2))] = match.group(1)
    return found


def command_sizes(args):
    modules = unit_instances(args.netlist, args.top)
    _, cells = read_modules(args.netlist, lambda name: False)
    for instance, module in sorted(modules.items()):
        if module not in cells:
            fail(f"{instance} ({module}) is not kept as a module in {args.netlist}")
        print(f"{instance} {cells[module]}")


def command_routed(args):
    """The engine module of the synthesis with every unit module that a layout routed.

    A module whose instances are not all routed keeps its synthesized text, and
    only the modules routed for every instance are listed for the proofs.
    """
    modules = unit_instances(args.netlist, args.top)
    texts, _ = read_modules(args.netlist, lambda name: True)
    routed = {}
    for instance, module in sorted(modules.items()):
        final = pathlib.Path(args.layouts) / instance / "flow" / "results" / "asap7" / instance / "base" / "6_final.v"
        signoff = pathlib.Path(args.layouts) / instance / "signoff.txt"
        if not final.is_file() or not signoff.is_file():
            routed.setdefault(module, False)
            continue
        layout_texts, _ = read_modules(final, lambda name: True)
        if set(layout_texts) != {module}:
            fail(f"{final} holds {sorted(layout_texts)}, not {module} alone")
        if routed.get(module) and texts[module] != layout_texts[module]:
            fail(f"{module} is laid out twice with different results")
        texts[module] = layout_texts[module]
        routed.setdefault(module, True)
    whole = {base_name(module) for module, done in routed.items() if done}
    whole -= {base_name(module) for module, done in routed.items() if not done}
    with open(args.output, "w") as output:
        output.write(texts.pop(args.top))
        for text in texts.values():
            output.write(text)
    pathlib.Path(args.modules).write_text("".join(f"{module}\n" for module in sorted(whole)))
    for module, done in sorted(routed.items()):
        print(f"{module} {'routed' if done else 'synthesized'}")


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

    ports = sub.add_parser("ports")
    ports.add_argument("netlist")
    ports.add_argument("--top", required=True)
    ports.add_argument("--unit", required=True)
    ports.add_argument("--output", required=True)

    extract = sub.add_parser("extract")
    extract.add_argument("netlist")
    extract.add_argument("--top", required=True)
    extract.add_argument("--unit", required=True)
    extract.add_argument("--output", required=True)

    budget = sub.add_parser("budget")
    budget.add_argument("--pins", required=True)
    budget.add_argument("--bits", required=True, help="depths at the unit port bits and the crossing bits")
    budget.add_argument("--delays", required=True, help="folder for the port delays of each unit")
    budget.add_argument("--period", type=float, required=True)
    budget.add_argument("--wire", type=float, required=True, help="wire allowance between units (ps)")
    budget.add_argument("--floor", type=float, required=True, help="ports, buffers and wire a layout adds (ps)")
    budget.add_argument("--hold-room", type=float, required=True, help="delay of an output's hold buffers at WC (ps)")
    budget.add_argument("--allowance", type=int, required=True, help="depth of a mask or mux on a register")

    sizes = sub.add_parser("sizes")
    sizes.add_argument("netlist")
    sizes.add_argument("--top", required=True)

    routed = sub.add_parser("routed")
    routed.add_argument("netlist")
    routed.add_argument("--top", required=True)
    routed.add_argument("--layouts", required=True)
    routed.add_argument("--output", required=True)
    routed.add_argument("--modules", required=True)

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
    elif args.command == "ports":
        command_ports(args)
    elif args.command == "extract":
        command_extract(args)
    elif args.command == "budget":
        sys.exit(command_budget(args))
    elif args.command == "sizes":
        command_sizes(args)
    elif args.command == "routed":
        command_routed(args)
    else:
        sys.exit(command_report(args))


if __name__ == "__main__":
    main()
