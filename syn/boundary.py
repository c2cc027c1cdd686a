#!/usr/bin/env python3
"""Check of the boundary rule between the layout units of the engine, kept as modules."""

import argparse
import fnmatch
import json
import math
import re
import sys
from collections import defaultdict

# WORD-LEVEL CELLS
# Word-level cells of the RTL. A bitwise cell joins bit i of its inputs to
# bit i of its output, every other cell joins all its input bits to all its
# output bits through one node. The weight is the depth in two-input gates.
BITWISE = {"$and", "$or", "$xor", "$xnor", "$_AND_", "$_OR_", "$_XOR_", "$_XNOR_", "$_NAND_", "$_NOR_",
           "$_ANDNOT_", "$_ORNOT_"}
TRANSPARENT = {"$buf", "$pos", "$not", "$_BUF_", "$_NOT_"}
MUXES = {"$mux", "$bwmux", "$_MUX_"}
REDUCING = {"$reduce_and", "$reduce_or", "$reduce_xor", "$reduce_xnor", "$reduce_bool", "$logic_not",
            "$logic_and", "$logic_or", "$eq", "$ne", "$eqx", "$nex"}
ARITHMETIC = {"$add", "$sub", "$neg", "$lt", "$le", "$gt", "$ge", "$mul", "$div", "$mod", "$divfloor",
              "$modfloor", "$shl", "$shr", "$sshl", "$sshr", "$shift", "$shiftx", "$alu", "$macc", "$pow"}
REGISTERS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
             "$dffsr", "$dffsre", "$dlatch", "$adlatch", "$dlatchsr", "$memwr", "$memwr_v2", "$ff"}
IGNORED = {"$scopeinfo", "$meminit", "$meminit_v2"}


def fail(message):
    print(f"boundary: {message}", file=sys.stderr)
    sys.exit(1)


def levels(count):
    """Levels of a tree of two-input gates over count inputs."""
    return math.ceil(math.log2(count)) if count > 1 else 0


# DEPTHS WITHIN A UNIT
class Graph:
    """Bits of one module with the gate nodes between them, numbered densely."""

    def __init__(self):
        self.index = {}      # bit -> node
        self.fanin = []      # node -> nodes feeding it
        self.weight = []     # node -> depth it adds
        self.sources = set()
        self.sinks = set()

    def node(self, bit):
        found = self.index.get(bit)
        if found is None:
            found = self.index[bit] = len(self.fanin)
            self.fanin.append([])
            self.weight.append(0)
        return found

    def gate(self, inputs, weight):
        feeding = [self.node(bit) for bit in inputs if isinstance(bit, int)]
        self.fanin.append(feeding)
        self.weight.append(weight)
        return len(self.fanin) - 1

    def drive(self, bit, gate):
        if isinstance(bit, int):
            self.fanin[self.node(bit)].append(gate)

    def source(self, bits):
        self.sources.update(self.node(bit) for bit in bits if isinstance(bit, int))

    def sink(self, bits):
        self.sinks.update(self.node(bit) for bit in bits if isinstance(bit, int))


def cell_width(cell, port):
    return len(cell["connections"].get(port, []))


def add_cell(graph, name, cell, library):
    kind = cell["type"]
    pins = cell["connections"]
    directions = cell.get("port_directions", {})
    params = cell.get("parameters", {})

    if kind in IGNORED:
        return
    if kind in TRANSPARENT or kind in BITWISE or kind in MUXES:
        output = pins["Y"]
        weight = 0 if kind in TRANSPARENT else 1
        for index, bit in enumerate(output):
            inputs = [pins[port][index] for port in ("A", "B") if port in pins and index < len(pins[port])]
            if "S" in pins:
                inputs += pins["S"] if kind != "$bwmux" else [pins["S"][index]]
            graph.drive(bit, graph.gate(inputs, weight))
        return
    if kind == "$pmux":
        width = cell_width(cell, "Y")
        cases = cell_width(cell, "S")
        for index, bit in enumerate(pins["Y"]):
            inputs = [pins["A"][index]] + [pins["B"][case * width + index] for case in range(cases)] + pins["S"]
            graph.drive(bit, graph.gate(inputs, max(1, levels(cases))))
        return
    if kind == "$bmux":
        width = cell_width(cell, "Y")
        selects = cell_width(cell, "S")
        for index, bit in enumerate(pins["Y"]):
            inputs = [pins["A"][word * width + index] for word in range(1 << selects)] + pins["S"]
            graph.drive(bit, graph.gate(inputs, selects))
        return
    if kind == "$demux":
        width = cell_width(cell, "A")
        selects = cell_width(cell, "S")
        for index, bit in enumerate(pins["Y"]):
            inputs = [pins["A"][index % width]] + pins["S"]
            graph.drive(bit, graph.gate(inputs, 1 + levels(selects)))
        return
    if kind in REDUCING or kind in ARITHMETIC:
        inputs = [bit for port, bits in pins.items() if port != "Y" for bit in bits]
        width = max([len(bits) for port, bits in pins.items() if port != "Y"] + [1])
        constant = any(all(not isinstance(bit, int) for bit in bits) for port, bits in pins.items() if port != "Y")
        if kind in REDUCING and kind.startswith(("$logic", "$reduce")):
            weight = max(1, levels(len(inputs)))
        elif kind in REDUCING:
            weight = max(1, levels(width) + (0 if constant else 1))
        else:
            weight = 2 + levels(width)
        hub = graph.gate(inputs, weight)
        for bit in pins["Y"]:
            graph.drive(bit, hub)
        return
    if kind in REGISTERS:
        for port, bits in pins.items():
            if port == "Q":
                graph.source(bits)
            else:
                graph.sink(bits)
        return
    if kind in ("$memrd", "$memrd_v2"):
        graph.sink([bit for port, bits in pins.items() if port != "DATA" for bit in bits])
        clocked = int(str(params.get("CLK_ENABLE", "0")), 2) if params.get("CLK_ENABLE") else 0
        if clocked:
            graph.source(pins["DATA"])
        else:
            hub = graph.gate(pins.get("ADDR", []) + pins.get("EN", []), max(1, len(pins.get("ADDR", []))))
            for bit in pins["DATA"]:
                graph.drive(bit, hub)
            graph.source(pins["DATA"])
        return

    # Cells of a library, classed by name
    klass = library(kind)
    if klass is None or not directions:
        fail(f"cell {name} of type {kind} has no known class or pin directions")
    outputs = [bit for port, bits in pins.items() if directions.get(port) == "output" for bit in bits]
    inputs = [bit for port, bits in pins.items() if directions.get(port) == "input" for bit in bits]
    if klass == "register":
        graph.source(outputs)
        graph.sink(inputs)
    elif klass == "constant":
        pass
    else:
        hub = graph.gate(inputs, 0 if klass == "buffer" else 1)
        for bit in outputs:
            graph.drive(bit, hub)


def order(graph):
    """Nodes in topological order, or a failure on a loop."""
    count = len(graph.fanin)
    fanout = [[] for _ in range(count)]
    pending = [len(inputs) for inputs in graph.fanin]
    for node, inputs in enumerate(graph.fanin):
        for source in inputs:
            fanout[source].append(node)
    ready = [node for node in range(count) if pending[node] == 0]
    result = []
    while ready:
        node = ready.pop()
        result.append(node)
        for target in fanout[node]:
            pending[target] -= 1
            if pending[target] == 0:
                ready.append(target)
    if len(result) != count:
        fail(f"combinational loop through {count - len(result)} nodes")
    return result, fanout


def port_bits(module):
    """Port bits, numbered as declared ([8:1] starts at 1)."""
    for port, entry in module["ports"].items():
        offset = entry.get("offset", module.get("netnames", {}).get(port, {}).get("offset", 0))
        for index, bit in enumerate(entry["bits"]):
            yield port, entry["direction"], index + offset, bit


def analyse(name, module, library):
    """Depths at the port bits of one unit module."""
    graph = Graph()
    for cell_name, cell in module["cells"].items():
        add_cell(graph, f"{name}/{cell_name}", cell, library)
    for _, _, _, bit in port_bits(module):
        if isinstance(bit, int):
            graph.node(bit)
    nodes, fanout = order(graph)
    count = len(graph.fanin)

    inputs = defaultdict(list)
    for port, direction, _, bit in port_bits(module):
        if direction == "input" and isinstance(bit, int):
            inputs[graph.index[bit]].append(port)
    input_ports = sorted({port for ports in inputs.values() for port in ports})
    input_index = {port: number for number, port in enumerate(input_ports)}

    # Forward: depth from a register, depth from an input, inputs reaching
    from_register = [-1] * count
    from_input = [-1] * count
    reaching = [0] * count
    weight = graph.weight
    sources = graph.sources
    for node in nodes:
        added = weight[node]
        best_register = 0 if node in sources else -1
        best_input = -1
        mask = 0
        if node in inputs:
            best_input = 0
            for port in inputs[node]:
                mask |= 1 << input_index[port]
        for source in graph.fanin[node]:
            if from_register[source] >= 0 and from_register[source] + added > best_register:
                best_register = from_register[source] + added
            if from_input[source] >= 0:
                if from_input[source] + added > best_input:
                    best_input = from_input[source] + added
                mask |= reaching[source]
        from_register[node] = best_register
        from_input[node] = best_input
        reaching[node] = mask

    # Backward: depth to a register, and whether an output is reached
    outputs = {graph.index[bit] for _, direction, _, bit in port_bits(module)
               if direction == "output" and isinstance(bit, int)}
    to_register = [-1] * count
    to_output = [False] * count
    sinks = graph.sinks
    for node in reversed(nodes):
        best = 0 if node in sinks else -1
        reached = node in outputs
        for target in fanout[node]:
            if to_register[target] >= 0 and to_register[target] + weight[target] > best:
                best = to_register[target] + weight[target]
            reached = reached or to_output[target]
        to_register[node] = best
        to_output[node] = reached

    # A constant port bit has no logic on either side.
    result = {}
    for port, direction, index, bit in port_bits(module):
        if not isinstance(bit, int):
            result[(port, index)] = ("output", -1, -1, []) if direction == "output" else ("input", -1, False)
            continue
        node = graph.index[bit]
        if direction == "output":
            ports = [input_ports[number] for number in range(len(input_ports)) if reaching[node] >> number & 1]
            result[(port, index)] = ("output", from_register[node], from_input[node], ports)
        else:
            result[(port, index)] = ("input", to_register[node], to_output[node])
    return result


def library_classes(args):
    def classify(kind):
        for klass, patterns in (("register", args.register), ("buffer", args.buffer), ("constant", args.constant),
                                ("logic", args.logic)):
            if any(fnmatch.fnmatchcase(kind, pattern) for pattern in patterns):
                return klass
        return None
    return classify


# ENGINE GLUE
def glue_drivers(top, units, library, offset):
    """For each unit input bit, the unit output bits and engine inputs behind it and the glue depth."""
    driven_by = defaultdict(list)   # bit -> (kind, item, weight, inputs)
    for name, cell in top["cells"].items():
        if name in units:
            continue
        kind = cell["type"]
        pins = cell["connections"]
        if kind in IGNORED:
            continue
        if kind in REGISTERS or library(kind) in ("register", "constant"):
            continue
        directions = cell.get("port_directions", {})
        if not directions and kind not in TRANSPARENT | BITWISE | MUXES | REDUCING | ARITHMETIC:
            fail(f"engine cell {name} of type {kind} has no known class or pin directions")
        outputs = [bit for port, bits in pins.items()
                   if directions.get(port, "output" if port == "Y" else "input") == "output" for bit in bits]
        inputs = [bit for port, bits in pins.items()
                  if directions.get(port, "output" if port == "Y" else "input") == "input" for bit in bits]
        weight = 0 if kind in TRANSPARENT or library(kind) == "buffer" else 1
        for bit in outputs:
            driven_by[bit].append((weight, [bit for bit in inputs if isinstance(bit, int)]))

    sources = {}
    for unit, (_, cell) in units.items():
        directions = cell["port_directions"]
        for port, bits in cell["connections"].items():
            if directions.get(port) == "output":
                first = offset(units[unit][0], port)
                for index, bit in enumerate(bits):
                    if isinstance(bit, int):
                        sources.setdefault(bit, []).append((f"unit:{unit}", port, index + first))
    for port, direction, index, bit in port_bits(top):
        if direction == "input" and isinstance(bit, int):
            sources.setdefault(bit, []).append(("engine", port, index))

    memo = {}

    def behind(bit):
        if bit in memo:
            return memo[bit]
        found = {}
        for source in sources.get(bit, ()):
            found[source] = 0
        for weight, inputs in driven_by.get(bit, ()):
            for other in inputs:
                for source, depth in behind(other).items():
                    found[source] = max(found.get(source, -1), depth + weight)
        memo[bit] = found
        return found

    loads = {}
    for unit, (_, cell) in units.items():
        directions = cell["port_directions"]
        for port, bits in cell["connections"].items():
            if directions.get(port) == "input":
                first = offset(units[unit][0], port)
                for index, bit in enumerate(bits):
                    if isinstance(bit, int):
                        loads[(unit, port, index + first)] = behind(bit)
    engine_outputs = {}
    for port, direction, index, bit in port_bits(top):
        if direction == "output" and isinstance(bit, int):
            engine_outputs[(port, index)] = behind(bit)
    return loads, engine_outputs


def exempt(rules, unit, input_peer, input_port, output_port, output_index, output_peer):
    for rule in rules:
        if (fnmatch.fnmatchcase(unit, rule["unit"]) and fnmatch.fnmatchcase(input_peer, rule["from"])
                and fnmatch.fnmatchcase(input_port, rule["input"]) and fnmatch.fnmatchcase(output_port, rule["output"])
                and fnmatch.fnmatchcase(output_peer, rule["to"])):
            element = rule.get("element")
            if element is None or output_index % element == element - 1:
                return True
    return False


# STRUCTURAL VERILOG
# A netlist of library cells is read into the form of Yosys JSON, one module
# at a time as it is asked for. Cell outputs are known by pin name.
MODULE_START = re.compile(r"^module\s+(\S+)\s*\(", re.M)
NAME = r"\\\S+|[A-Za-z_][\w$]*"
DECLARATION = re.compile(r"^(input|output|inout|wire|reg|tri|supply0|supply1)\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.*)$", re.S)
INSTANCE = re.compile(r"^(" + NAME + r")\s+(" + NAME + r")\s*\((.*)\)$", re.S)
CONNECTION = re.compile(r"\.(" + NAME + r")\s*\((.*?)\)\s*(?=,\s*\.|$)", re.S)
CELL_OUTPUTS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}


def plain(name):
    return name[1:] if name.startswith("\\") else name


class Netlist:
    def __init__(self, path):
        text = open(path).read()
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        self.texts = {}
        for block in re.split(r"^endmodule\b", text, flags=re.M):
            match = MODULE_START.search(block)
            if match:
                self.texts[plain(match.group(1))] = block[match.start():]
        self.parsed = {}
        self.headers = {}

    def __contains__(self, name):
        return name in self.texts

    def __getitem__(self, name):
        if name not in self.parsed:
            self.parsed[name] = self.parse(name)
        return self.parsed[name]

    def release(self, name):
        self.parsed.pop(name, None)

    def parse(self, name):
        body = self.texts[name].split(";", 1)[1]
        declared = {}
        directions = {}
        statements = [statement.strip() for statement in body.split(";") if statement.strip()]
        for statement in statements:
            match = DECLARATION.match(statement)
            if not match:
                continue
            kind, high, low, names = match.groups()
            bits = [None] if high is None else list(range(int(low), int(high) + 1)) if int(high) >= int(low) \
                else list(range(int(low), int(high) - 1, -1))
            for net in re.findall(NAME, names):
                declared[plain(net)] = bits
                if kind in ("input", "output", "inout"):
                    directions[plain(net)] = kind
        numbers = {}

        def number(net, bit):
            key = (net, bit)
            if key not in numbers:
                numbers[key] = len(numbers) + 2
            return numbers[key]

        def bits_of(term):
            """Bits of one net or part select, least significant first."""
            match = re.fullmatch(r"(" + NAME + r")\s*(?:\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?", term)
            if not match:
                return None
            net, high, low = plain(match.group(1)), match.group(2), match.group(3)
            if high is None:
                widths = declared.get(net, [None])
                return [number(net, bit) for bit in sorted(widths, key=lambda bit: -1 if bit is None else bit)]
            if low is None:
                return [number(net, int(high))]
            step = 1 if int(low) <= int(high) else -1
            return [number(net, bit) for bit in range(int(low), int(high) + step, step)]

        module = {"ports": {}, "cells": {}}
        for net, direction in directions.items():
            bits = declared[net]
            ordered = sorted(bits, key=lambda b: -1 if b is None else b)
            module["ports"][net] = {"direction": direction, "bits": [number(net, bit) for bit in ordered],
                                    "offset": ordered[0] or 0}
        for index, statement in enumerate(statements):
            if statement.startswith("assign"):
                target, source = statement[len("assign"):].split("=", 1)
                target_bits, source_bits = self.expression(target, bits_of), self.expression(source, bits_of)
                if len(target_bits) != len(source_bits):
                    fail(f"{name}: assign of unequal widths: {statement[:120]}")
                module["cells"][f"assign{index}"] = {"type": "$buf", "connections": {"A": source_bits, "Y": target_bits},
                                                     "port_directions": {"A": "input", "Y": "output"}}
                continue
            if DECLARATION.match(statement):
                continue
            match = INSTANCE.match(statement)
            if not match:
                fail(f"{name}: statement not understood: {statement[:120]}")
            kind, instance = plain(match.group(1)), plain(match.group(2))
            pins = CONNECTION.findall(match.group(3).strip())
            connections = {}
            pin_directions = {}
            for pin, expression in pins:
                pin = plain(pin)
                connections[pin] = self.expression(expression, bits_of)
                pin_directions[pin] = "output" if pin in CELL_OUTPUTS else "input"
            if kind in self.texts:
                pin_directions = {pin: self.header(kind).get(pin, ("input", 0))[0] for pin in connections}
            module["cells"][instance] = {"type": kind, "connections": connections, "port_directions": pin_directions}
        return module

    def expression(self, expression, bits_of):
        expression = expression.strip()
        if not expression:
            return []
        parts = self.split_concatenation(expression)
        result = []
        for part in reversed(parts):
            constant = re.fullmatch(r"(\d+)'([bBhHdD])([0-9a-fA-FxXzZ_]+)", part)
            if constant:
                width, base, value = int(constant.group(1)), constant.group(2).lower(), constant.group(3).replace("_", "")
                if base == "b":
                    digits = value
                elif base == "h":
                    digits = "".join("xxxx" if digit in "xXzZ" else f"{int(digit, 16):04b}" for digit in value)
                elif value.isdigit():
                    digits = f"{int(value):b}"
                else:
                    fail(f"constant {part} not understood")
                digits = digits.rjust(width, "0")[-width:]
                result += ["x" if digit in "xXzZ" else digit for digit in reversed(digits)]
                continue
            bits = bits_of(part)
            if bits is None:
                fail(f"expression not understood: {part[:120]}")
            result += bits
        return result

    @staticmethod
    def split_concatenation(expression):
        if expression.startswith("{") and expression.endswith("}"):
            return [part.strip() for part in expression[1:-1].split(",") if part.strip()]
        return [expression]

    def header(self, module):
        """Direction and lowest bit of every port, from the declarations alone."""
        if module not in self.headers:
            found = {}
            for match in re.finditer(r"^\s*(input|output|inout)\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([^;]*);",
                                     self.texts[module], re.M):
                low = min(int(match.group(2)), int(match.group(3))) if match.group(2) else 0
                for net in re.findall(NAME, match.group(4)):
                    found[plain(net)] = (match.group(1), low)
            self.headers[module] = found
        return self.headers[module]


# CHECK
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("design", help="the engine with every unit kept as a module, as Yosys JSON or a netlist")
    parser.add_argument("--netlist", action="store_true", help="the design is a structural Verilog netlist")
    parser.add_argument("--top", default="kv_engine")
    parser.add_argument("--allowance", type=int, required=True)
    parser.add_argument("--exceptions", required=True, help="JSON list of exempted paths through a unit")
    parser.add_argument("--register", nargs="*", default=[])
    parser.add_argument("--buffer", nargs="*", default=[])
    parser.add_argument("--constant", nargs="*", default=[])
    parser.add_argument("--logic", nargs="*", default=[])
    parser.add_argument("--widths", required=True,
                        help="Yosys JSON of kv_boundary_widths, whose ports give the element widths")
    parser.add_argument("--output", required=True)
    parser.add_argument("--bits", help="file for the depths at every unit port bit")
    parser.add_argument("--expect", nargs="+", required=True, help="unit instances that the engine's text holds")
    args = parser.parse_args()

    if args.netlist:
        modules = Netlist(args.design)
    else:
        with open(args.design) as handle:
            modules = json.load(handle)["modules"]
    if args.top not in modules:
        fail(f"no module {args.top} in {args.design}")
    with open(args.widths) as handle:
        probe = json.load(handle)["modules"]
    if len(probe) != 1:
        fail(f"{args.widths} holds {len(probe)} modules, not the probe alone")
    widths = {port: len(entry["bits"]) for module in probe.values() for port, entry in module["ports"].items()}

    with open(args.exceptions) as handle:
        rules = json.load(handle)
    for rule in rules:
        if not {"unit", "from", "input", "output", "to", "reason"} <= set(rule):
            fail(f"exception {rule} lacks a field")
        if "element" in rule:
            if rule["element"] not in widths:
                fail(f"exception {rule} names element {rule['element']} without a width")
            rule["element"] = widths[rule["element"]]

    top = modules[args.top]
    library = library_classes(args)

    def is_module(kind):
        if args.netlist:
            return kind in modules
        return kind in modules and not modules[kind].get("attributes", {}).get("blackbox")

    units = {}
    for name, cell in top["cells"].items():
        if is_module(cell["type"]):
            if not name.startswith("u_"):
                fail(f"module instance {name} of {args.top} is not a unit instance (u_*)")
            units[name] = (cell["type"], cell)
    if not units:
        fail(f"{args.top} keeps no unit as a module")
    missing = sorted(set(args.expect) - set(units))
    if missing:
        fail(f"units not kept as modules: {' '.join(missing)}")
    depths = {}
    for module in sorted({module for module, _ in units.values()}):
        if any(is_module(cell["type"]) for cell in modules[module]["cells"].values()):
            fail(f"unit module {module} still holds module instances, so it is not flattened")
        depths[module] = analyse(module, modules[module], library)
        if args.netlist:
            modules.release(module)
        print(f"boundary: {module} analysed", file=sys.stderr)
    def offset(module, port):
        if args.netlist:
            return modules.header(module).get(port, ("input", 0))[1]
        return modules[module].get("netnames", {}).get(port, {}).get("offset", 0)
    loads, engine_outputs = glue_drivers(top, units, library, offset)

    # Drivers of each unit input port, for the exceptions and the through paths
    input_peers = defaultdict(set)
    for (unit, port, index), found in loads.items():
        for (source, source_port, _), _ in found.items():
            peer = "engine:" + source_port if source == "engine" else f"{source}:{source_port}"
            input_peers[(unit, port)].add(peer)

    allowance = args.allowance
    both_sides = defaultdict(lambda: defaultdict(lambda: [0, 0, 0, 0]))
    through = defaultdict(lambda: defaultdict(lambda: [0, 0, set(), set()]))
    exempted = defaultdict(int)

    # Logic on both sides of one boundary
    for (load, port, index), found in loads.items():
        load_module = units[load][0]
        _, load_depth, _ = depths[load_module][(port, index)]
        for (source, source_port, source_index), glue in found.items():
            if source == "engine":
                continue
            driver = source.split(":", 1)[1]
            _, from_register, _, _ = depths[units[driver][0]][(source_port, source_index)]
            drive_depth = from_register + glue if from_register >= 0 else -1
            if drive_depth > allowance and load_depth > allowance:
                entry = both_sides[(driver, load)][(source_port, port)]
                entry[0] = max(entry[0], drive_depth)
                entry[1] = max(entry[1], load_depth)
                entry[2] += 1
                entry[3] = max(entry[3], glue)

    # Paths through a unit, so across two boundaries. A load counts only if
    # its input bit reaches a register or an output of its unit.
    bit_loads = defaultdict(set)
    for (load, port, index), found in loads.items():
        _, to_register, to_output = depths[units[load][0]][(port, index)]
        if to_register < 0 and not to_output:
            continue
        for (source, source_port, source_index), _ in found.items():
            if source != "engine":
                bit_loads[(source.split(":", 1)[1], source_port, source_index)].add(f"unit:{load}:{port}")
    for (port, _), found in engine_outputs.items():
        for (source, source_port, source_index), _ in found.items():
            if source != "engine":
                bit_loads[(source.split(":", 1)[1], source_port, source_index)].add("engine:" + port)
    for unit, (module, _) in sorted(units.items()):
        for (port, index), info in depths[module].items():
            if info[0] != "output" or info[2] < 0:
                continue
            outs = bit_loads.get((unit, port, index), set())
            for input_port in info[3]:
                ins = input_peers.get((unit, input_port), set())
                for before in sorted(ins):
                    for after in sorted(outs):
                        if exempt(rules, unit, before, input_port, port, index, after):
                            exempted[(unit, before, input_port, port, after)] += 1
                            continue
                        entry = through[unit][(before, input_port, port, after)]
                        entry[0] = max(entry[0], info[2])
                        entry[1] += 1

    if args.bits:
        with open(args.bits, "w") as handle:
            for unit, (module, _) in sorted(units.items()):
                for (port, index), info in sorted(depths[module].items()):
                    if info[0] == "output":
                        handle.write(f"bit {unit} {port} {index} output {info[1]} {info[2]}\n")
                    else:
                        handle.write(f"bit {unit} {port} {index} input {info[1]} {int(info[2])}\n")
            for (load, port, index), found in sorted(loads.items()):
                for (source, source_port, source_index), glue in sorted(found.items()):
                    if source != "engine":
                        driver = source.split(":", 1)[1]
                        handle.write(f"cross {driver} {source_port} {source_index} {load} {port} {index} {glue}\n")

    lines = [f"allowance {allowance}", ""]
    count = 0
    lines.append("LOGIC ON BOTH SIDES")
    lines.append("driver driver_port load load_port driver_depth load_depth glue_depth bits")
    for (driver, load) in sorted(both_sides):
        lines.append(f"== {driver} -> {load}")
        for (driver_port, load_port), (drive_depth, load_depth, bits, glue) in sorted(both_sides[(driver, load)].items()):
            lines.append(f"{driver} {driver_port} {load} {load_port} {drive_depth} {load_depth} {glue} {bits}")
            count += 1
    lines.append("")
    lines.append("TWO BOUNDARIES")
    lines.append("from unit input_port output_port to through_depth bits")
    for unit in sorted(through):
        lines.append(f"== through {unit}")
        for (before, input_port, port, after), (depth, bits, _, _) in sorted(through[unit].items()):
            lines.append(f"{before} {unit} {input_port} {port} {after} {depth} {bits}")
            count += 1
    lines.append("")
    lines.append("EXEMPTED")
    for (unit, before, input_port, port, after), bits in sorted(exempted.items()):
        lines.append(f"{before} {unit} {input_port} {port} {after} - {bits}")
    lines.append("")
    lines.append(f"offending {count}")
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"boundary: {count} offending port pairs, listed in {args.output}")
    return 1 if count else 0


if __name__ == "__main__":
    sys.exit(main())
