#!/usr/bin/env python3
"""Generate syn/pvl_port_splits.sdc from the block netlists of make synth.

A unit-to-unit connection is split when the driving unit's output comes from
logic rather than straight from a flip-flop or macro output, and the receiving
unit's input goes into logic rather than straight into flip-flops or macro
pins. Buffers and inverters count as wire. Each split output ends where the
longest path through it divides the period in the ratio of the time before
and after it, so every unit on that path keeps a share of the spare time in
proportion to its own logic depth. The time after an output includes the
wire across the block and each unit's own setup uncertainty.
"""

import argparse
import collections
import math
import os
import re
import sys

# Port values of syn/pvl_ports.sdc
CLOCK_PERIOD = 1875
SETUP_UNCERTAINTY = 50
INPUT_MAX = 375
OUTPUT_MAX = 375

# Wire across the block, from the platform's signal wire RC
CORE_SIDE_UM = math.sqrt(87000 / 0.40)
WIRE_OHM_PER_UM = 32.3
WIRE_FF_PER_UM = 0.173
WIRE_SEGMENTS = 4

# Depth weights at the slow corner, in picoseconds. A level is the mean cell
# delay of the worst synthesis paths, and the macro figures are their Liberty
# access and setup times. An output drives the block-crossing load through a
# BUFx12f (70 ps into 81 fF) and the stage before it, and an input is driven
# by the BUFx2 of syn/pvl_ports.sdc.
LEVEL_PS = 45
FLOP_LAUNCH_PS = 80
FLOP_SETUP_PS = 30
MACRO_LAUNCH_PS = 218
MACRO_SETUP_PS = 50
PORT_DRIVE_PS = 100
INPUT_DRIVE_PS = 40
BUDGET_STEP_PS = 5

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "H", "L", "rd_out"}
WIRE_CELL = re.compile(r"^(BUF|INV|HB)\w*_ASAP7")
FLOP_CELL = re.compile(r"^(DFF|DHL|DLL|ASYNC_DFF)\w*_ASAP7")
TIE_CELL = re.compile(r"^TIE(HI|LO)\w*_ASAP7")
MACRO_CELL = re.compile(r"^fakeram")


def wire_delay_ps():
    """Distributed RC of the block-crossing wire, cut into segments by repeaters."""
    segment = CORE_SIDE_UM / WIRE_SEGMENTS
    resistance = WIRE_OHM_PER_UM * segment
    capacitance = WIRE_FF_PER_UM * segment * 1e-15
    return WIRE_SEGMENTS * 0.5 * resistance * capacitance * 1e12


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []
        self.directions = {}
        self.widths = {}
        self.cells = []


def unescape(name):
    name = name.strip()
    if name.startswith("\\"):
        return name[1:].strip()
    return name


def read_netlist(path):
    """Read a gate netlist into modules of ports, widths and cells."""
    modules = {}
    module = None
    cell = None
    statement = ""
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if module is None:
                match = re.match(r"module\s+(\S+)\s*\(", text)
                if match:
                    module = Module(match.group(1))
                    statement = text
                    if not text.endswith(");"):
                        cell = "header"
                continue
            if cell == "header":
                statement += " " + text
                if text.endswith(");"):
                    cell = None
                continue
            if cell is not None:
                if text == ");":
                    module.cells.append(cell)
                    cell = None
                    continue
                statement += text
                if statement.endswith(",") or statement.endswith(")"):
                    match = re.match(r"\.(\\\S+\s|\w+)\s*\((.*)\),?$", statement)
                    if match is None:
                        sys.exit(f"gen_port_splits: cannot read pin '{statement}' in {module.name}")
                    cell[2][unescape(match.group(1))] = match.group(2).strip()
                    statement = ""
                continue
            if text == "endmodule":
                modules[module.name] = module
                module = None
                continue
            match = re.match(r"(input|output|inout|wire)\s+(\[(\d+):(\d+)\]\s+)?(\\\S+\s|\w+)\s*;", text)
            if match:
                kind, _, msb, lsb, name = match.groups()
                name = unescape(name)
                if msb is not None:
                    module.widths[name] = (int(msb), int(lsb))
                if kind in ("input", "output", "inout"):
                    module.ports.append(name)
                    module.directions[name] = kind
                continue
            match = re.match(r"(\S+)\s+(\\\S+\s|\S+)\s*\($", text)
            if match:
                cell = (match.group(1), unescape(match.group(2)), {})
                statement = ""
                continue
            if text.startswith("assign"):
                sys.exit(f"gen_port_splits: assign statements are not read ({module.name})")
    return modules


def split_concat(text):
    items = []
    depth = 0
    current = ""
    for char in text:
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
    if current.strip():
        items.append(current.strip())
    return items


def expand(text, widths):
    """Expand a connection to its bits, most significant first."""
    text = text.strip()
    if text == "":
        return []
    if text.startswith("{"):
        bits = []
        for item in split_concat(text[1:-1]):
            bits.extend(expand(item, widths))
        return bits
    match = re.match(r"^(\d+)'([bhd])([0-9a-fA-FxXzZ_]+)$", text)
    if match:
        width = int(match.group(1))
        return ["<const>"] * width
    if text.startswith("\\"):
        return [unescape(text)]
    match = re.match(r"^(\w+)\[(\d+)(:(\d+))?\]$", text)
    if match:
        name, high, _, low = match.groups()
        high = int(high)
        low = high if low is None else int(low)
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]
    if text in widths:
        msb, lsb = widths[text]
        step = -1 if msb >= lsb else 1
        return [f"{text}[{index}]" for index in range(msb, lsb + step, step)]
    return [text]


def port_bits(module, port):
    if port in module.widths:
        return expand(port, module.widths)
    return [port]


def rtl_port(bit):
    """Name the RTL port of a port bit (cfg_new[235] is a bit of cfg_new)."""
    return re.sub(r"\[\d+\]$", "", bit)


class UnitGraph:
    """Drivers and loads of one unit module, for the depth of its port bits."""

    def __init__(self, module):
        self.module = module
        self.driver = {}
        self.loads = collections.defaultdict(list)
        self.cell_inputs = {}
        for index, (kind, _, pins) in enumerate(module.cells):
            inputs = []
            for pin, text in pins.items():
                bits = expand(text, module.widths)
                if pin in OUTPUT_PINS:
                    for bit in bits:
                        self.driver[bit] = index
                else:
                    if kind.startswith("DFF") and pin == "CLK":
                        continue
                    if MACRO_CELL.match(kind) and pin == "clk":
                        continue
                    for bit in bits:
                        inputs.append(bit)
                        self.loads[bit].append(index)
            self.cell_inputs[index] = inputs
        self.inputs = set()
        for port in module.ports:
            if module.directions[port] == "input":
                self.inputs.update(port_bits(module, port))
        self.outputs = set()
        for port in module.ports:
            if module.directions[port] == "output":
                self.outputs.update(port_bits(module, port))

    def kind(self, index):
        return self.module.cells[index][0]

    def straight_output(self, bit):
        """Whether an output bit comes from a flop or macro through wire cells alone."""
        net = bit
        while True:
            if net not in self.driver:
                return net not in self.inputs
            index = self.driver[net]
            kind = self.kind(index)
            if FLOP_CELL.match(kind) or MACRO_CELL.match(kind) or TIE_CELL.match(kind):
                return True
            if not WIRE_CELL.match(kind):
                return False
            net = self.cell_inputs[index][0]

    def straight_input(self, bit):
        """Whether an input bit reaches only flop D pins and macro pins through wire cells."""
        pending = [bit]
        seen = set()
        while pending:
            net = pending.pop()
            if net in seen:
                continue
            seen.add(net)
            if net in self.outputs:
                return False
            for index in self.loads.get(net, []):
                kind = self.kind(index)
                if FLOP_CELL.match(kind) or MACRO_CELL.match(kind):
                    continue
                if not WIRE_CELL.match(kind):
                    return False
                for pin, text in self.module.cells[index][2].items():
                    if pin in OUTPUT_PINS:
                        pending.extend(expand(text, self.module.widths))
        return True

    def arrival(self, net, input_arrival, memo, launch=True):
        """Latest arrival at a net from inputs and, with launch, from flops and macros, in picoseconds."""
        never = float("-inf")
        stack = [net]
        while stack:
            current = stack[-1]
            if current in memo:
                stack.pop()
                continue
            if current in self.inputs:
                memo[current] = input_arrival(current)
                stack.pop()
                continue
            if current not in self.driver:
                memo[current] = never
                stack.pop()
                continue
            index = self.driver[current]
            kind = self.kind(index)
            if FLOP_CELL.match(kind):
                memo[current] = FLOP_LAUNCH_PS if launch else never
                stack.pop()
                continue
            if MACRO_CELL.match(kind):
                memo[current] = MACRO_LAUNCH_PS if launch else never
                stack.pop()
                continue
            if TIE_CELL.match(kind):
                memo[current] = never
                stack.pop()
                continue
            missing = [bit for bit in self.cell_inputs[index] if bit not in memo]
            if missing:
                stack.extend(missing)
                continue
            latest = max((memo[bit] for bit in self.cell_inputs[index]), default=never)
            memo[current] = latest + LEVEL_PS
            stack.pop()
        return memo[net]

    def remaining(self, net, output_required, memo):
        """Time that a net needs from its change to the capturing edge, in picoseconds."""
        stack = [net]
        while stack:
            current = stack[-1]
            if current in memo:
                stack.pop()
                continue
            needs = []
            missing = []
            if current in self.outputs:
                needs.append(output_required(current))
            for index in self.loads.get(current, []):
                kind = self.kind(index)
                if FLOP_CELL.match(kind):
                    needs.append(FLOP_SETUP_PS)
                    continue
                if MACRO_CELL.match(kind):
                    needs.append(MACRO_SETUP_PS)
                    continue
                for pin, text in self.module.cells[index][2].items():
                    if pin not in OUTPUT_PINS:
                        continue
                    for bit in expand(text, self.module.widths):
                        if bit in memo:
                            needs.append(memo[bit] + LEVEL_PS)
                        else:
                            missing.append(bit)
            if missing:
                stack.extend(missing)
                continue
            memo[current] = max(needs, default=0)
            stack.pop()
        return memo[net]


def find_units(top, modules):
    units = {}
    for kind, name, pins in top.cells:
        if kind in modules:
            units[name] = (kind, pins)
    return units


def rtl_module(name):
    return re.split(r"__|\$", name)[0]


def connections_of(path):
    """List the split connections of one block netlist with the depth of each side."""
    modules = read_netlist(path)
    top = modules.get("pvl_top")
    if top is None:
        sys.exit(f"gen_port_splits: {path} holds no module pvl_top")
    units = find_units(top, modules)
    print(f"gen_port_splits: {path}: {len(units)} units")

    # Map top nets to unit pins and follow wire cells of the top
    drivers = {}
    readers = collections.defaultdict(list)
    wire_cells = collections.defaultdict(list)
    for kind, name, pins in top.cells:
        if kind in modules:
            module = modules[kind]
            for pin, text in pins.items():
                if module.directions.get(pin) is None:
                    sys.exit(f"gen_port_splits: {kind} has no port {pin}")
                bits = expand(text, top.widths)
                port = port_bits(module, pin)
                if len(bits) != len(port):
                    sys.exit(f"gen_port_splits: width of {name}.{pin} is {len(port)}, connected to {len(bits)} bits")
                for net, bit in zip(bits, port):
                    if module.directions[pin] == "output":
                        drivers[net] = (name, bit)
                    else:
                        readers[net].append((name, bit))
        elif WIRE_CELL.match(kind):
            source = expand(pins["A"], top.widths)[0]
            wire_cells[source].append(expand(pins["Y"], top.widths)[0])
        elif not TIE_CELL.match(kind) and not MACRO_CELL.match(kind):
            sys.exit(f"gen_port_splits: logic cell {name} ({kind}) in the top is not handled")

    graphs = {}
    for name, (kind, _) in units.items():
        graphs[name] = UnitGraph(modules[kind])

    # Pair every unit output bit with the unit input bits it reaches
    pairs = []
    for net, (sender, out_bit) in drivers.items():
        pending = [net]
        while pending:
            current = pending.pop()
            for receiver, in_bit in readers.get(current, []):
                pairs.append((sender, out_bit, receiver, in_bit))
            pending.extend(wire_cells.get(current, []))

    # Keep the pairs with logic on both sides
    split = []
    for sender, out_bit, receiver, in_bit in pairs:
        if rtl_port(out_bit).startswith("_") or rtl_port(in_bit).startswith("_"):
            continue
        if in_bit == "clk" or in_bit == "rst_n":
            continue
        if graphs[sender].straight_output(out_bit):
            continue
        if graphs[receiver].straight_input(in_bit):
            continue
        split.append((sender, out_bit, receiver, in_bit))

    # Measure each side with the other ports register-facing. A split input
    # that reaches a split output of its own unit gives a path through it.
    split_outputs = {(sender, out_bit) for sender, out_bit, _, _ in split}
    split_inputs = {(receiver, in_bit) for _, _, receiver, in_bit in split}
    never = float("-inf")
    result = {"connections": set(), "launch": {}, "capture": {}, "through": {}}
    memos = {name: {} for name in graphs}
    capture_memos = {name: {} for name in graphs}
    for sender, out_bit in sorted(split_outputs):
        arrival = graphs[sender].arrival(
            out_bit, lambda bit, unit=sender: never if (unit, bit) in split_inputs else INPUT_MAX + INPUT_DRIVE_PS,
            memos[sender])
        key = (rtl_module(units[sender][0]), rtl_port(out_bit))
        result["launch"][key] = max(result["launch"].get(key, never), arrival + PORT_DRIVE_PS)
    for receiver, in_bit in sorted(split_inputs):
        graph = graphs[receiver]
        remaining = graph.remaining(
            in_bit, lambda bit, unit=receiver: never if (unit, bit) in split_outputs else OUTPUT_MAX + PORT_DRIVE_PS,
            capture_memos[receiver])
        module = rtl_module(units[receiver][0])
        key = (module, rtl_port(in_bit))
        result["capture"][key] = max(result["capture"].get(key, never), remaining + INPUT_DRIVE_PS)
        memo = {}
        for sender, out_bit in sorted(split_outputs):
            if sender != receiver:
                continue
            arrival = graph.arrival(out_bit, lambda bit, start=in_bit: INPUT_DRIVE_PS if bit == start else never, memo,
                                    launch=False)
            if arrival > never:
                through = (module, rtl_port(in_bit), rtl_port(out_bit))
                result["through"][through] = max(result["through"].get(through, never), arrival + PORT_DRIVE_PS)
    for sender, out_bit, receiver, in_bit in split:
        result["connections"].add((rtl_module(units[sender][0]), rtl_port(out_bit),
                                   rtl_module(units[receiver][0]), rtl_port(in_bit)))
    return result


def round_down(value):
    return int(BUDGET_STEP_PS * math.floor(value / BUDGET_STEP_PS))


def round_up(value):
    return int(BUDGET_STEP_PS * math.ceil(value / BUDGET_STEP_PS))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlists", nargs="+", help="block netlists of make synth, one a build")
    parser.add_argument("--out", default="syn/pvl_port_splits.sdc")
    args = parser.parse_args()

    wire = wire_delay_ps()
    print(f"gen_port_splits: wire across the block {CORE_SIDE_UM:.0f} um, {wire:.0f} ps")

    # Join both builds, keeping the deeper figure of each side
    connections = {}
    launch = {}
    capture = {}
    through = {}
    for path in args.netlists:
        build = os.path.basename(os.path.dirname(path))
        found = connections_of(path)
        for key in found["connections"]:
            connections.setdefault(key, set()).add(build)
        for table, joined in ((found["launch"], launch), (found["capture"], capture), (found["through"], through)):
            for key, value in table.items():
                joined[key] = max(joined.get(key, value), value)

    # Longest time before each split output (ahead) and after each split input
    # (behind), each unit's part with its own setup uncertainty
    drivers = collections.defaultdict(set)
    readers = collections.defaultdict(set)
    for sender, output, receiver, port in connections:
        drivers[(receiver, port)].add((sender, output))
        readers[(sender, output)].add((receiver, port))
    ahead = {}
    behind = {}

    def time_ahead(output):
        if output not in ahead:
            module, port = output
            value = launch.get(output, float("-inf")) + SETUP_UNCERTAINTY
            for (through_module, start, end), delay in through.items():
                if through_module == module and end == port:
                    for driver in drivers[(module, start)]:
                        value = max(value, time_ahead(driver) + wire + delay + SETUP_UNCERTAINTY)
            ahead[output] = value
        return ahead[output]

    def time_behind(input_port):
        if input_port not in behind:
            module, port = input_port
            value = capture.get(input_port, float("-inf")) + SETUP_UNCERTAINTY
            for (through_module, start, end), delay in through.items():
                if through_module == module and start == port:
                    for reader in readers[(module, end)]:
                        value = max(value, delay + SETUP_UNCERTAINTY + wire + time_behind(reader))
            behind[input_port] = value
        return behind[input_port]

    # Place each output's end in proportion to the parts of its longest path.
    # Synthesis of the whole block slows logic that has spare time to save
    # area, so a path may look longer than the period here and still be split
    # in proportion. It is reported, and the layouts of its units decide.
    ends = {}
    over = []
    for output in sorted(readers):
        before = time_ahead(output)
        after = wire + max(time_behind(reader) for reader in readers[output])
        if before + after > CLOCK_PERIOD:
            over.append((output, before + after))
        ends[output] = round_down(CLOCK_PERIOD * before / (before + after))
    starts = {}
    for input_port in sorted(drivers):
        starts[input_port] = round_up(max(ends[driver] for driver in drivers[input_port]) + wire)

    budgets = collections.defaultdict(dict)
    for (module, port), end in ends.items():
        budgets[module][port] = ("output_max", CLOCK_PERIOD - end)
    for (module, port), start in starts.items():
        budgets[module][port] = ("input_max", start)

    # Print the connections
    print(f"gen_port_splits: {len(connections)} split connections")
    print(f"{'driving unit':<18} {'output':<16} {'receiving unit':<18} {'input':<16} "
          f"{'ahead':>6} {'behind':>6} {'end':>5} {'start':>5}  builds")
    for sender, output, receiver, port in sorted(connections):
        builds = ",".join(sorted(connections[(sender, output, receiver, port)]))
        print(f"{sender:<18} {output:<16} {receiver:<18} {port:<16} "
              f"{time_ahead((sender, output)):>6.0f} {time_behind((receiver, port)):>6.0f} "
              f"{ends[(sender, output)]:>5} {starts[(receiver, port)]:>5}  {builds}")

    # Write the budgets
    with open(args.out, "w") as handle:
        handle.write("# Budgets of split unit ports, generated by scripts/gen_port_splits.py from\n")
        handle.write("# the block netlists of make synth in both builds. Do not edit; run the\n")
        handle.write("# script again after make synth. The driving unit must finish by the\n")
        handle.write(f"# output's end (period less output_max), and the receiving unit may start\n")
        handle.write(f"# at input_max, which is that end plus {round_up(wire)} ps of wire across the block.\n\n")
        handle.write("set port_splits {\n")
        for module in sorted(budgets):
            handle.write(f"  {module} {{\n")
            for port in sorted(budgets[module]):
                kind, value = budgets[module][port]
                handle.write(f"    {port} {{{kind} {value}}}\n")
            handle.write("  }\n")
        handle.write("}\n")
    print(f"gen_port_splits: wrote {args.out}")
    for (module, port), length in over:
        print(f"gen_port_splits: note: {module}.{port} lies on a path of {length:.0f} ps by this estimate, "
              f"longer than the period; check both layouts of the split")
    return 0


if __name__ == "__main__":
    sys.exit(main())
