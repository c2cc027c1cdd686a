#!/usr/bin/env python3
"""Units of the engine top, and the netlist slices and result table of the unit proofs."""

import argparse
import fnmatch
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


def command_budget(args):
    """Settle time of every path between units, by driving port and loading unit."""
    arrival = {}
    required = {}
    for line in pathlib.Path(args.pins).read_text().splitlines():
        words = line.split()
        if len(words) != 7 or words[0] != "pin":
            continue
        instance, name, direction, latest, needed = words[1:6]
        port = (instance, re.sub(r"\[\d+\]$", "", name))
        if latest != "-":
            arrival[port] = max(arrival.get(port, float("-inf")), float(latest))
        if needed != "-":
            required[port] = min(required.get(port, float("inf")), float(needed))

    pairs = {}
    for table in sorted(pathlib.Path(args.ports).glob("u_*.txt")):
        load = table.stem
        for line in table.read_text().splitlines():
            words = line.split()
            if len(words) < 2 or words[1] != "input":
                continue
            port = words[0].strip("{}")
            for peer in words[2:]:
                kind, _, rest = peer.partition(":")
                if kind != "unit":
                    continue
                driver, _, driver_port = rest.partition(":")
                key = (driver, driver_port, load)
                entry = pairs.setdefault(key, [float("-inf"), float("inf"), []])
                entry[0] = max(entry[0], arrival.get((driver, driver_port), float("-inf")))
                entry[1] = min(entry[1], required.get((load, port), float("inf")))
                entry[2].append(port)

    print("PAIRS")
    print("driver driver_port load arrival_ps required_ps slack_ps load_ports")
    for (driver, driver_port, load), (latest, needed, ports) in sorted(pairs.items()):
        shown = [f"{value:.1f}" if abs(value) != float("inf") else "-" for value in (latest, needed, needed - latest)]
        print(" ".join([driver, driver_port, load] + shown + [",".join(sorted(ports))]))

    # Proposed shares. The times hold the wire allowance and a floor for
    # every unit boundary behind them (make pnr-budget). Each worst path
    # through a unit output is a chain of units, and the cycle left on it
    # after its fixed input delay and its wire allowances is split among its
    # units in proportion to their synthesized delay plus the floor. Chains
    # are placed tightest first, each keeping the boundaries that a tighter
    # one placed. Then each boundary in turn moves to where the units on
    # either side of it, over every chain that crosses it, keep the largest
    # common fraction of their weight. A driving unit never gains more than
    # the margin over its own settle time, so that a path from an early
    # input through a unit to a late output keeps its time.
    paths = read_paths(args.pins)
    floor = args.crossing - args.wire
    if floor < 0:
        fail(f"the crossing ({args.crossing:.0f} ps) holds the wire allowance ({args.wire:.0f} ps), so it is no smaller")
    chains = []
    for _, _, slack, visits in paths:
        start, units, end = chain_of(visits)
        if slack is None or len(units) < 2:
            continue
        leaves = [start] + [leave for _, leave, _ in units]
        weights = [leaves[1] - start + floor] + [after - before - args.wire
                                                  for before, after in zip(leaves[1:], leaves[2:])]
        weights = [max(weight, floor) for weight in weights]
        boundaries = [(owner, port) for owner, _, port in units[:-1]]
        required = end + slack
        available = required - start - (len(units) - 1) * args.wire
        chains.append((available / sum(weights), start, required, boundaries, weights))

    def latest(boundary):
        settle = arrival.get(boundary)
        return float("inf") if settle is None else settle + args.margin

    shares = {}
    for _, start, required, boundaries, weights in sorted(chains, key=lambda chain: chain[0]):
        points = [(0, start)]
        for index, boundary in enumerate(boundaries):
            if boundary in shares:
                points.append((index + 1, shares[boundary] + args.wire))
        points.append((len(weights), required + args.wire))
        for (first, begin), (last, finish) in zip(points, points[1:]):
            span = finish - begin - (last - first) * args.wire
            total = sum(weights[first:last])
            elapsed = 0.0
            for index in range(first, last - 1):
                elapsed += weights[index]
                share = begin + span * elapsed / total + (index - first) * args.wire
                shares[boundaries[index]] = max(min(share, latest(boundaries[index])), 0.0)

    crossing_chains = {}
    for number, (_, _, _, boundaries, _) in enumerate(chains):
        for index, boundary in enumerate(boundaries):
            crossing_chains.setdefault(boundary, []).append((number, index))
    for _ in range(args.passes):
        for boundary, places in sorted(crossing_chains.items()):
            bounds = []
            for number, index in places:
                _, start, required, boundaries, weights = chains[number]
                before = start if index == 0 else shares[boundaries[index - 1]] + args.wire
                after = required if index == len(boundaries) - 1 else shares[boundaries[index + 1]]
                bounds.append((before, after - args.wire, weights[index], weights[index + 1]))

            def worst(share):
                return min(min((share - before) / weight_before, (after - share) / weight_after)
                           for before, after, weight_before, weight_after in bounds)
            low = max(min(before for before, _, _, _ in bounds), 0.0)
            high = max(min(max(after for _, after, _, _ in bounds), latest(boundary)), low)
            for _ in range(40):
                middle = (low + high) / 2
                if worst(middle + 0.5) > worst(middle - 0.5):
                    low = middle
                else:
                    high = middle
            shares[boundary] = (low + high) / 2

    print("SHARES")
    print("driver driver_port arrival_ps share_ps")
    for (driver, driver_port), share in sorted(shares.items()):
        settle = arrival.get((driver, driver_port))
        print(f"{driver} {driver_port} {'-' if settle is None else f'{settle:.1f}'} {share:.0f}")

    if args.sdc is None:
        return 0
    period, table = read_budget(args.sdc)
    status = 0
    print("CHAINS")
    print("driver driver_port slack_ps fits worst_unit_budget_ps chain")
    for driver, driver_port, slack, visits in paths:
        start, units, end = chain_of(visits)
        if len(units) < 2 or slack is None:
            continue
        shares = []
        for (owner, _, port), (load, _, _) in zip(units, units[1:]):
            entry = budget_lookup(table, owner, port, load)
            if entry is None:
                print(f"{driver} {driver_port} - no-entry {owner}:{port}:{load}")
                status = 1
                break
            shares.append(entry)
        else:
            budgets = [shares[0][0] - start]
            for (share_in, wire_in), (share_out, _) in zip(shares, shares[1:]):
                budgets.append(share_out - share_in - wire_in)
            budgets.append(end + slack - shares[-1][0] - shares[-1][1])
            fits = all(budget >= 0 for budget in budgets[1:-1])
            status |= not fits
            # Each unit's budget against its synthesized delay, less the
            # crossing that the timing added in front of it.
            delays = [units[0][1] - start] + [after[1] - before[1] - args.crossing
                                              for before, after in zip(units, units[1:])]
            chain = " ".join(f"{owner}:{budget:.0f}/{delay:.0f}"
                             for (owner, _, _), budget, delay in zip(units, budgets, delays))
            print(f"{driver} {driver_port} {slack:.1f} {'yes' if fits else 'no'} {min(budgets):.0f} {chain}")
    if status:
        print("budget: a chain between units gets more port delay than the period, or has no entry")
    return status


def read_paths(path):
    """Worst path through each unit output: driver, port, slack and the visits along it."""
    paths = []
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if not words or words[0] != "path":
            continue
        visits = []
        for visit in words[4:]:
            owner, leave, net = visit.split(":", 2)
            port = re.sub(r"\[\d+\]$", "", net.split("/", 1)[1]) if "/" in net else net
            visits.append((owner, float(leave), port))
        paths.append((words[1], words[2], None if words[3] == "-" else float(words[3]), visits))
    return paths


def chain_of(visits):
    """Fixed input delay at the start, the unit visits, and the arrival at the end."""
    start = visits[0][1] if visits[0][0] == "engine" else 0.0
    units = [visit for visit in visits if visit[0] != "engine"]
    return start, units, visits[-1][1]


def read_budget(sdc):
    text = pathlib.Path(sdc).read_text()
    period = float(re.search(r"^set clock_period (\d+)", text, re.M).group(1))
    block = re.search(r"^set budget \{(.*?)^\}", text, re.M | re.S)
    if block is None:
        fail(f"{sdc}: no budget table")
    table = []
    for line in block.group(1).splitlines():
        words = line.strip().strip("{}").split()
        if len(words) == 5:
            table.append((words[0], words[1], words[2], float(words[3]), float(words[4])))
    return period, table


def budget_lookup(table, driver, port, load):
    for driver_pattern, port_pattern, load_pattern, share, wire in table:
        if (fnmatch.fnmatchcase(driver, driver_pattern) and fnmatch.fnmatchcase(port, port_pattern)
                and fnmatch.fnmatchcase(load, load_pattern)):
            return share, wire
    return None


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
    budget.add_argument("--ports", required=True)
    budget.add_argument("--crossing", type=float, default=0.0, help="delay that the timing put at each unit input (ps)")
    budget.add_argument("--passes", type=int, default=20, help="passes that balance the boundaries")
    budget.add_argument("--wire", type=float, default=150.0, help="wire allowance between units (ps)")
    budget.add_argument("--margin", type=float, default=150.0, help="largest margin of a driving unit (ps)")
    budget.add_argument("--sdc", help="unit constraints whose budget table is checked against every chain")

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
