#!/usr/bin/env python3
"""Netlist simulation of one unit test"""
import argparse
import json
import itertools
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CELL_DIR = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7", "verilog", "stdcell")
CELL_MODELS = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v"]
TIMEOUT_S = 3600


def fail(message):
    print(f"netlist-sim: FAILED: {message}", flush=True)
    sys.exit(1)


def read_test(name):
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) >= 4 and words[0] == name:
                return words[1], words[2], words[3:]
    fail(f"no test {name} in dv/tests.list")


def read_netlist(path):
    with open(path) as handle:
        text = handle.read()
    return text


def module_ports(text, unit):
    match = re.search(r"^module\s+" + re.escape(unit) + r"\s*\(([^;]*)\);", text, re.M)
    if not match:
        fail(f"no module {unit} in the netlist")
    return set(word.strip() for word in match.group(1).replace("\n", " ").split(","))


def scalar_outputs(text):
    return re.findall(r"^\s*output\s+(\w+)\s*;", text, re.M)


def unknown_census(text, registers):
    """Lines that count the registers left unknown by the reset and refuse an unknown valid output."""
    nets = [f"{'~' if pin == 'QN' else ''}{net} " for bits in registers.values() for pin, net in bits.values()]
    valids = [name for name in scalar_outputs(text) if name.endswith("valid")]
    lines = ["", "// Unknown values after the reset",
             "reg netlist_reset_seen = 1'b0;",
             "reg netlist_census_done = 1'b0;",
             f"wire [{len(nets) - 1}:0] netlist_registers = {{{', '.join(nets)}}};",
             "always @(posedge clk) if (!rst_n) netlist_reset_seen <= 1'b1;",
             "always @(negedge clk) begin",
             "  if (netlist_reset_seen && !netlist_census_done && rst_n) begin",
             "    netlist_census_done <= 1'b1;",
             f"    $display(\"netlist census: %0d of {len(nets)} register bits unknown after the reset\", "
             "$countbits(netlist_registers, 1'bx, 1'bz));"]
    for name, bits in sorted(registers.items()):
        word = ", ".join(f"{'~' if pin == 'QN' else ''}{net} " for pin, net in bits.values())
        lines.append(f"    if ($isunknown({{{word}}})) $display(\"netlist census: {name} unknown after the reset\");")
    lines.append("  end")
    for name in valids:
        lines.append(f"  if (netlist_reset_seen && $isunknown({name})) $error(\"{name} is unknown after the reset\");")
    lines.append("end")
    return lines


def register_bits(text, inputs=None):
    """Map each register of the netlist to its bits: name -> {indices: (pin, net)}, and the flip-flop and
    D net of each bit into inputs: name -> {indices: (instance, net)}."""
    registers = {}
    pattern = re.compile(r"^\s*(\w+)\s+\\?(\S+)\s*\(\s*\n((?:\s*\.\w+\s*\([^)]*\)\s*,?\s*\n)+)\s*\);", re.M)
    for match in pattern.finditer(text):
        cell, instance, pins = match.groups()
        if "DFF" not in cell:
            continue
        name_match = re.match(r"^([A-Za-z_][\w.\[\]]*?)((?:\[\d+\])*)\$", instance)
        if not name_match:
            continue
        connections = dict(re.findall(r"\.(\w+)\s*\(\s*(\S+)\s*\)", pins))
        if "QN" in connections:
            bit = ("QN", connections["QN"])
        elif "Q" in connections:
            bit = ("Q", connections["Q"])
        else:
            continue
        indices = tuple(int(index) for index in re.findall(r"\d+", name_match.group(2)))
        registers.setdefault(name_match.group(1), {})[indices] = bit
        if inputs is not None and "D" in connections:
            inputs.setdefault(name_match.group(1), {})[indices] = (instance, connections["D"])
    return registers


def net_bits(text, name):
    """Bits of a kept net written as scalar wires: {indices: ("", net)}."""
    bits = {}
    if re.search(r"^\s*wire\s+\\" + re.escape(name) + r"\s+;", text, re.M):
        return {(): ("", "\\" + name + " ")}
    for match in re.finditer(r"^\s*wire\s+\\" + re.escape(name) + r"((?:\[\d+\])+)\s*;", text, re.M):
        indices = tuple(int(index) for index in re.findall(r"\d+", match.group(1)))
        bits[indices] = ("", "\\" + name + match.group(1))
    return bits


def checker_taps(unit, sources, testbench=True):
    """Names that the bound checkers and the testbench read inside the unit, each with the
    constant bit selects it is read through (None where it is read whole)."""
    names = {}
    for path in sources:
        if not path.endswith(".sv") or not os.path.exists(path):
            continue
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        binds = r"\bbind\s+" + re.escape(unit) + r"\s+\w+\s*(?:#\s*\(((?:[^()]|\([^()]*\))*)\))?\s*\w+\s*\((.*?)\);"
        for match in re.finditer(binds, text, re.S):
            for name in re.findall(r"\(\s*([A-Z][A-Z0-9_]*)\s*\)", match.group(1) or ""):
                names.setdefault(name, set()).add(None)
            for expression in re.findall(r"\.\w+\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", match.group(2)):
                expression = re.sub(r"[`$]\w+", "", expression)
                expression = re.sub(r"\d*'s?[bdhoBDHO][0-9a-fA-F_xXzZ]+", "", expression)
                for name, select in re.findall(r"\b([A-Za-z_]\w*(?:\.[A-Za-z_]\w*)*)(\s*\[\s*\d+\s*\](?!\s*\[))?",
                                               expression):
                    names.setdefault(name, set()).add(int(select.strip(" []")) if select else None)
        for name in re.findall(r"\bdut\.(\w+(?:\.[A-Za-z_]\w*)*)", text) if testbench else []:
            if not name.startswith("netlist_write_"):
                names.setdefault(name, set()).add(None)
    return names


def bound_modules(sources):
    """The bind statements of the checkers: [(target, statement)]."""
    binds = []
    for path in sources:
        if not path.endswith(".sv") or not os.path.exists(path):
            continue
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        for match in re.finditer(r"\bbind\s+(\w+)\s+\w+\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*\w+\s*\(.*?\);",
                                 text, re.S):
            binds.append((match.group(1), match.group(0)))
    return binds


def wrapper_targets(unit, sources, rtl_files):
    """Modules that the unit instantiates and a checker binds to, which synthesis would flatten."""
    defined = {unit}
    for path in sources:
        if path.endswith((".sv", ".v")) and os.path.exists(path):
            with open(path) as handle:
                defined.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    used = set()
    for path in rtl_files:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        used.update(re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M))
    return sorted({target for target, _ in bound_modules(sources) if target not in defined and target in used})


def hierarchy(unit, rtl_files, params, out):
    """Instances below the unit by the open elaborator: {path: (module, {parameter: value})}, paths named
    as synthesis names them (u_a.g_loop[2].u_b)."""
    json_path = os.path.join(out, "hierarchy.json")
    command = ["slang", "--top", unit, "-I", os.path.join(ROOT, "rtl"), "--ignore-unknown-modules", "-q",
               "--disable-instance-caching", "--ast-json", json_path] + rtl_files
    command += [f"-G{param}" for param in params]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(json_path):
        fail(f"the elaborator could not list the hierarchy of {unit}:\n{result.stdout[-2000:]}")
    with open(json_path) as handle:
        tree = json.load(handle)
    tree = tree.get("design", tree)
    found = {}

    def parameters(members):
        return {member["name"]: member.get("value") for member in members
                if member.get("kind") == "Parameter" and member.get("value") is not None}

    def truth(value):
        """Truth of a constant as the elaborator prints it (1'b1, 32'sd0, 5), None where it holds x or z."""
        digits = re.sub(r"^\d*'s?[bodh]", "", value.strip().lower())
        if re.search(r"[xz?]", digits):
            return None
        return bool(re.search(r"[1-9a-f]", digits))

    def folded(expression):
        """Value of an expression that the elaborator folds, or of a choice on a constant condition."""
        if "constant" in expression:
            return expression["constant"]
        conditions = expression.get("conditions", [])
        if expression.get("kind") == "ConditionalOp" and len(conditions) == 1:
            condition = folded(conditions[0].get("expr", {}))
            chosen = truth(condition) if condition is not None else None
            if chosen is not None:
                return folded(expression.get("left" if chosen else "right", {}))
        return None

    def tied(node):
        """Nets of one instance that the RTL ties to a constant: {name: (type, value)}."""
        nets = {}
        if isinstance(node, list):
            for item in node:
                nets.update(tied(item))
        elif isinstance(node, dict) and node.get("kind") != "Instance" and not node.get("isUninstantiated"):
            assignment = node.get("assignment", {}) if node.get("kind") == "ContinuousAssign" else {}
            left, right = assignment.get("left", {}), assignment.get("right", {})
            value = folded(right) if left.get("kind") == "NamedValue" else None
            if value is not None:
                nets[left["symbol"].split()[-1]] = (left.get("type", "logic"), value)
            for key in ("members", "body"):
                if key in node and node.get("kind") != "ContinuousAssign":
                    nets.update(tied(node[key]))
        return nets

    def walk(node, path):
        if isinstance(node, list):
            for item in node:
                walk(item, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if kind == "Instance":
            body = node.get("body", {})
            name = f"{path}.{node['name']}" if path else node["name"]
            found[name] = (body.get("name"), parameters(body.get("members", [])), tied(body.get("members", [])))
            walk(body.get("members", []), name)
            return
        if kind == "GenerateBlockArray":
            variable = node.get("loopVariable", "").split()[-1] if node.get("loopVariable") else ""
            for block in node.get("members", []):
                if block.get("isUninstantiated"):
                    continue
                index = parameters(block.get("members", [])).get(variable, block.get("constructIndex"))
                walk(block.get("members", []), f"{path}.{node['name']}[{index}]" if path else f"{node['name']}[{index}]")
            return
        if kind == "GenerateBlock":
            if node.get("isUninstantiated"):
                return
            name = node.get("name")
            walk(node.get("members", []), (f"{path}.{name}" if path else name) if name else path)
            return
        for key, value in node.items():
            if key in ("members", "body"):
                walk(value, path)

    for member in tree.get("members", []):
        if member.get("kind") == "Instance" and member.get("name") == unit:
            walk(member.get("body", {}).get("members", []), "")
    return found


def modules_of(text):
    """Module texts of a netlist: {name: text}, escaped names without their backslash."""
    modules = {}
    for match in re.finditer(r"^module\s+(\\\S+|\w+)\s*\(.*?^endmodule", text, re.M | re.S):
        modules[match.group(1).lstrip("\\")] = match.group(0)
    return modules


def verilog_name(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def register_writes(path):
    """Assignments of the testbench to registers inside the unit: [(statement, register, index, value)]."""
    with open(path) as handle:
        text = handle.read()
    pattern = r"\bdut\.([A-Za-z_][\w.]*)((?:\[\d+\])*)\s*=(?!=)\s*([^;]+);"
    return [(match.group(0), match.group(1), tuple(int(index) for index in re.findall(r"\d+", match.group(2))),
             match.group(3).strip()) for match in re.finditer(pattern, text)]


def write_lines(registers, inputs, writes):
    """A task for each register write of the testbench, and the D pins it takes over:
    (declarations, lines, {instance: net}).
    The D pin of each flip-flop of the register is fed through a multiplexer of the copy, which gives the
    written value from the write until the falling edge after the next rising edge (a later one than that of
    the write's own time step). The value is therefore taken at that rising edge instead of at once, and is
    then checked."""
    lines = ["", "// Register writes of the testbench"]
    declarations = []
    rewired = {}
    for number, (_, name, index, _) in enumerate(writes):
        bits = registers.get(name)
        if not bits:
            fail(f"the testbench writes register {name}, which is not in the netlist")
        chosen = {key[len(index):]: key for key in bits if key[:len(index)] == index}
        ranks = {len(rest) for rest in chosen}
        if not chosen or len(ranks) != 1 or max(ranks) > 1:
            fail(f"the testbench writes {name}{list(index)}, which is not one word of the netlist")
        width = max(rest[0] for rest in chosen) + 1 if ranks == {1} else 1
        positions = [(position,) for position in range(width)] if ranks == {1} else [()]
        if set(positions) != set(chosen):
            fail(f"bits of {name}{list(index)} are not in the netlist, so the write cannot be made")
        wires, checks = [], []
        for position, key in enumerate(positions):
            instance, data = inputs[name][chosen[key]]
            if instance in rewired:
                fail(f"the testbench writes {name}{list(index)} twice")
            rewired[instance] = f"netlist_write_d_{number}_{position}"
            wires.append(f"assign netlist_write_d_{number}_{position} = netlist_write_pending_{number} ? "
                         f"netlist_write_value_{number}[{position}] : {data};")
            pin, net = bits[chosen[key]]
            checks.append(f"{'~' if pin == 'QN' else ''}{net} ")
        declarations += [f"  reg [{width - 1}:0] netlist_write_value_{number};",
                         f"  reg netlist_write_pending_{number} = 1'b0;",
                         f"  reg netlist_write_taken_{number} = 1'b0;",
                         f"  time netlist_write_time_{number};"]
        declarations += [f"  wire netlist_write_d_{number}_{position};" for position in range(len(positions))]
        lines += wires + [
                  f"task netlist_write_{number}(input [{width - 1}:0] value);",
                  "  begin",
                  f"    netlist_write_value_{number} = value;",
                  f"    netlist_write_pending_{number} = 1'b1;",
                  f"    netlist_write_time_{number} = $time;",
                  "  end",
                  "endtask",
                  f"always @(posedge clk) if (netlist_write_pending_{number} && $time > netlist_write_time_{number})",
                  f"  netlist_write_taken_{number} = 1'b1;",
                  "always @(negedge clk) begin",
                  f"  if (netlist_write_taken_{number}) begin",
                  f"    netlist_write_pending_{number} = 1'b0;",
                  f"    netlist_write_taken_{number} = 1'b0;",
                  f"    if ({{{', '.join(reversed(checks))}}} !== netlist_write_value_{number})",
                  f"      $error(\"netlist write of {name}{''.join(f'[{i}]' for i in index)} not taken\");",
                  "  end",
                  "end"]
    return declarations, lines, rewired


def localparam_value(name, rtl_files):
    for path in rtl_files:
        with open(path) as handle:
            text = handle.read()
        match = re.search(r"\b(?:localparam|parameter)\b[^;]*?\b" + name + r"\s*=\s*([^,;)]+)", text)
        if match:
            value = match.group(1).strip()
            if not re.fullmatch(r"\d*'?[sbdhoBDHO]?[0-9a-fA-F_]+", value):
                fail(f"the value of {name} ({value}) is not a plain number")
            return value
    fail(f"{name} is read by a checker, but the unit defines no such localparam")


def declared_low(name, rtl_files):
    """Lowest index of a vector register as the RTL declares it ([4:1] gives 1), or 0 where the
    declaration is not found once with a plain number there."""
    leaf = name.split(".")[-1]
    lows = set()
    for path in rtl_files:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        for match in re.finditer(r"\breg\s+(?:signed\s+)?\[[^\]:]+:\s*(\d+)\s*\]\s*" + re.escape(leaf) + r"\b", text):
            lows.add(int(match.group(1)))
    return lows.pop() if len(lows) == 1 else 0


def bit_ranges(bits, low):
    """Index ranges of a vector or array from its bits, the vector starting at its declared low index."""
    rank = len(next(iter(bits)))
    starts = [low if rank == 1 else 0] + [0] * (rank - 1)
    return [range(starts[position], max(indices[position] for indices in bits) + 1) for position in range(rank)]


def missing_bits(bits, low=0):
    """Indices of the bits of a vector or array that synthesis left out, below its highest index."""
    ranks = {len(indices) for indices in bits}
    if len(ranks) != 1:
        return []
    return [indices for indices in itertools.product(*bit_ranges(bits, low)) if indices not in bits]


def tap_lines(name, bits, selects, low=0):
    """Declare a tap and drive it from its bits, as lines of the scope that its dotted name gives."""
    leaf = name.split(".")[-1]
    ranks = {len(indices) for indices in bits}
    if len(ranks) != 1 or max(ranks) > 2:
        fail(f"the bits of {name} do not form a vector or an array of vectors")
    rank = ranks.pop()
    shape = [max(indices[position] for indices in bits) + 1 for position in range(rank)]
    missing = missing_bits(bits, low)
    # A bit that synthesis removed is unknown in the tap, which only a checker that never reads it may allow
    if missing and (rank != 1 or None in selects or any((index,) in missing for index in selects)):
        fail(f"bits {missing[:8]} of {name} are not in the netlist")
    if rank == 0:
        lines = [f"wire {leaf};"]
    elif rank == 1:
        lines = [f"wire [{shape[0] - 1}:{low}] {leaf};"]
    else:
        lines = [f"wire [{shape[1] - 1}:0] {leaf} [0:{shape[0] - 1}];"]
    for indices in sorted(bits):
        pin, net = bits[indices]
        select = "".join(f"[{index}]" for index in indices)
        lines.append(f"assign {leaf}{select} = {'~' if pin == 'QN' else ''}{net} ;")
    for indices in missing:
        lines.append(f"assign {leaf}[{indices[0]}] = 1'bx;")
    return lines


def scope_lines(tree, depth=1):
    """Write a tree of scopes, {"lines": [...], "scopes": {name: tree}}, as named generate blocks."""
    indent = "  " * depth
    lines = [indent + line for line in tree["lines"]]
    for name, subtree in sorted(tree["scopes"].items()):
        lines.append(f"{indent}if (1) begin : {name}")
        lines += scope_lines(subtree, depth + 1)
        lines.append(f"{indent}end")
    return lines


def add_tap(tree, name, lines):
    for scope in name.split(".")[:-1]:
        tree = tree["scopes"].setdefault(scope, {"lines": [], "scopes": {}})
    tree["lines"] += lines


def run_synthesis(unit, out, params, libs, jobs, keep, hier, keep_registers=False):
    command = ["gatesyn", os.path.join(ROOT, "tools", "synth.tcl"), f"top={unit}", "files=rtl/pvl.f",
               "sdc=syn/pvl_top.sdc", "units=0", f"out={out}", f"threads={jobs}", f"libs={libs}",
               f"keep={' '.join(sorted(keep))}", f"hier={' '.join(hier)}", f"keep_registers={int(keep_registers)}"]
    command += [f"param={param}" for param in params]
    with open(os.path.join(out, "synth.log"), "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        fail(f"synthesis with kept nets and modules failed, see {out}/synth.log")


def kept_path(place, instances):
    """The name of a place as synthesis names it, with a slash after each kept module on the way."""
    path = place
    for ancestor in [name for name in instances if place.startswith(name + ".")]:
        path = path[:len(ancestor)] + "/" + path[len(ancestor) + 1:]
    return path


def rtl_ports(module, rtl_files):
    for path in rtl_files:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        match = re.search(r"^\s*module\s+" + re.escape(module) + r"\b(.*?)\);", text, re.M | re.S)
        if match:
            return set(re.findall(r"\b(?:input|output|inout)\s+(?:wire\s+|reg\s+|logic\s+)?(?:signed\s+)?"
                                  r"(?:\[[^\]]*\]\s*)?(\w+)", match.group(1)))
    fail(f"no module {module} in the RTL of the test")


def port_aliases(name, rtl_files, unit):
    """Names of a unit net at the ports of the instances it connects, for a net that elaboration merges
    into the port of an instance."""
    aliases = []
    for path in rtl_files:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        if not re.search(r"^\s*module\s+" + re.escape(unit) + r"\b", text, re.M):
            continue
        for match in re.finditer(r"\.(\w+)\s*\(\s*" + re.escape(name) + r"\s*\)", text):
            instances = re.findall(r"\b(u_\w+)\s*\(", text[:match.start()])
            if instances:
                aliases.append(f"{instances[-1]}.{match.group(1)}")
    return aliases


def port_wiring(module, name, rtl_files, ports):
    """The declaration and the select of a port that the RTL writes as a plain wire, which synthesis
    leaves without a name: (range, expression, constants), or None."""
    for path in rtl_files:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        body = re.search(r"^\s*module\s+" + re.escape(module) + r"\b.*?^\s*endmodule", text, re.M | re.S)
        if not body:
            continue
        declared = re.search(r"\bwire\s*(\[[^\]]*\])?\s*" + re.escape(name) + r"\s*[;=]", body.group(0))
        assigned = re.search(r"(?:\bassign\s+|\bwire\s*(?:\[[^\]]*\])?\s*)" + re.escape(name)
                             + r"\s*=\s*(\w+)\s*(\[[^\]]*\])?\s*;", body.group(0))
        if declared and assigned and assigned.group(1) in ports:
            expression = assigned.group(1) + (assigned.group(2) or "")
            words = re.findall(r"(?<!`)\b[A-Za-z_]\w*", (declared.group(1) or "") + expression)
            return declared.group(1) or "", expression, sorted({word for word in words if word.isupper()})
    return None


def port_terms(alias, rtl_files, unit):
    """For an alias INSTANCE.PORT whose module writes the port as a plain logic expression of its own nets,
    the expression and those nets, so the tap can be rebuilt where synthesis drops the port's net."""
    instance, port = alias.split(".", 1)
    module = None
    texts = {}
    for path in rtl_files:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        for match in re.finditer(r"^\s*module\s+(\w+)\b.*?^\s*endmodule", text, re.M | re.S):
            texts[match.group(1)] = match.group(0)
    match = re.search(r"^\s*(\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?" + re.escape(instance) + r"\s*\(",
                      texts.get(unit, ""), re.M)
    if match:
        module = match.group(1)
    assigned = re.search(r"\bassign\s+" + re.escape(port) + r"\s*=\s*([^;]+);", texts.get(module, ""))
    if not assigned or not re.fullmatch(r"[\w\s!~&|()]+", assigned.group(1)):
        return None
    terms = sorted(set(re.findall(r"[A-Za-z_]\w*", assigned.group(1))))
    return assigned.group(1).strip(), terms


def tap_tree(text, registers, selects, names, constants, rtl_files, values, aliases, module=None, tied_nets=None,
             rebuilt=None, lows=None):
    """Declare the taps of one netlist module: registers, kept nets, nets tied to a constant and constants."""
    tree = {"lines": [], "scopes": {}}
    wiring = {}
    if module is not None:
        ports = rtl_ports(module, rtl_files)
        for name in names:
            if name not in registers and not net_bits(text, name) and not re.search(
                    r"^\s*wire\s+(\[[^\]]*\]\s*)?" + re.escape(name) + r"\s*;", text, re.M):
                wiring[name] = port_wiring(module, name, rtl_files, ports)
        constants = sorted(set(constants).union(*[entry[2] for entry in wiring.values() if entry]))
    for name in constants:
        value = values.get(name) if values is not None else localparam_value(name, rtl_files)
        if value is None:
            fail(f"{name} is read by a checker, but the elaborator gives it no value")
        tree["lines"].append(f"localparam {name} = {value};")
    for name in names:
        if "." not in name and re.search(r"^\s*(?:wire|input|output)\s+(\[[^\]]*\]\s*)?" + re.escape(name) + r"\s*;",
                                         text, re.M):
            continue
        if name in registers:
            add_tap(tree, name, tap_lines(name, registers[name], selects[name], (lows or {}).get(name, 0)))
            continue
        if name in (tied_nets or {}) and not net_bits(text, name):
            kind, value = tied_nets[name]
            select = re.search(r"\[[^\]]*\]", kind)
            tree["lines"].append(f"wire {select.group(0) if select else ''} {name} = {value};")
            continue
        if wiring.get(name):
            declared, expression, _ = wiring[name]
            tree["lines"].append(f"wire {declared} {name} = {expression};")
            continue
        for candidate in [name] + aliases.get(name, []):
            bits = net_bits(text, candidate)
            if bits:
                break
        if not bits:
            for alias in aliases.get(name, []):
                if rebuilt is None or alias not in rebuilt:
                    continue
                expression, terms = rebuilt[alias]
                instance = alias.split(".", 1)[0]
                found = {term: net_bits(text, f"{instance}.{term}") for term in terms}
                if all(bits_of and list(bits_of) == [()] for bits_of in found.values()):
                    for term, bits_of in found.items():
                        expression = re.sub(r"\b" + term + r"\b", bits_of[()][1].replace("\\", "\\\\"), expression)
                    tree["lines"].append(f"wire {name} = {expression};")
                    bits = {(): None}
                    break
            if bits:
                continue
        if not bits:
            fail(f"net {name} is not in the netlist with kept nets")
        add_tap(tree, name, tap_lines(name, bits, selects[name]))
    return tree


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the synthesized unit")
    parser.add_argument("--libs", required=True, help="Liberty files of synthesis, cells first")
    parser.add_argument("--jobs", default="3")
    args = parser.parse_args()
    unit = args.unit

    top, seed, words = read_test(args.test)
    print(f"netlist-sim: {unit} in test {args.test} (top {top}, seed {seed})", flush=True)

    # Run three folders below the root, as the test runner does, because some tests open files relative to it
    run_dir = os.path.join(ROOT, "build", "netlist", args.test)
    os.makedirs(run_dir, exist_ok=True)
    for name in ("result", "log"):
        if os.path.exists(os.path.join(run_dir, name)):
            os.remove(os.path.join(run_dir, name))
    if "rtl/pvl.f" in words:
        fail("the test reads the whole RTL list, so the unit cannot be swapped for its netlist")

    # Split the test sources into RTL and the rest
    rtl_files = [os.path.join(ROOT, word) for word in words if word.startswith("rtl/") and word.endswith(".v")]
    kept = []
    previous = ""
    for word in words:
        if word.startswith("rtl/") and word.endswith(".v"):
            continue
        if previous in ("-f", "-F") or not (word.startswith(("+", "-", "@")) or "=" in word):
            word = os.path.join(ROOT, word)
        kept.append(word)
        previous = word
    print(f"netlist-sim: {len(rtl_files)} RTL files replaced by the netlist", flush=True)
    # Name the folder by the parameters too, so runs of one unit in two builds can go side by side
    out = os.path.join(ROOT, "build", "netlist", "_".join([unit] + [param.replace("=", "") for param in args.param]))
    os.makedirs(out, exist_ok=True)

    # Copy each testbench that writes registers of the unit, with the writes turned into tasks of the netlist
    writes = []
    for position, path in enumerate(kept):
        if not path.endswith(".sv") or not os.path.exists(path):
            continue
        found = register_writes(path)
        if not found:
            continue
        with open(path) as handle:
            text = handle.read()
        for number, (statement, name, index, value) in enumerate(found, start=len(writes)):
            text = text.replace(statement, f"dut.netlist_write_{number}({value});", 1)
        writes += found
        copy = os.path.join(run_dir, os.path.basename(path))
        with open(copy, "w") as handle:
            handle.write(text)
        kept[position] = copy
        kept.append(f"+incdir+{os.path.dirname(path)}")
        print(f"netlist-sim: {len(found)} register writes of {os.path.basename(path)} made by forcing D pins",
              flush=True)

    # Find the wrappers that checkers bind to, which synthesis keeps as modules of their own for this run
    targets = wrapper_targets(unit, kept, rtl_files)
    instances = {}
    if targets:
        instances = {path: entry for path, entry in hierarchy(unit, rtl_files, args.param, out).items()
                     if entry[0] in targets}
    hier = sorted({entry[0] for entry in instances.values()})
    if hier:
        print(f"netlist-sim: checkers bound to {', '.join(hier)}, kept as modules at {len(instances)} places",
              flush=True)

    # Read the production netlist
    production = os.path.join(ROOT, "build", "synth", "_".join([unit] + [param.replace("=", "") for param in args.param]), f"{unit}.v")
    if not os.path.exists(production):
        fail(f"{production} is missing, run synthesis of the unit first")
    text = read_netlist(production)
    ports = module_ports(text, unit)
    registers = register_bits(text)

    # Sort the checker taps of the unit into ports, registers, localparams and nets
    selects = checker_taps(unit, kept)
    taps = set(selects) - ports
    given = {param.split("=", 1)[0] for param in args.param}
    constants = sorted(name for name in taps if name.isupper() and name not in given)
    register_taps = sorted(name for name in taps if name in registers)
    lows = {name: declared_low(name, rtl_files) for name in register_taps}
    net_taps = sorted(taps - set(constants) - set(register_taps) - given)
    aliases = {name: port_aliases(name, rtl_files, unit) for name in net_taps}
    keep = ["|".join([name] + aliases[name]) for name in net_taps]
    rebuilt = {}
    merged = []
    print(f"netlist-sim: checker taps: registers {register_taps or '-'}, nets {net_taps or '-'}, "
          f"constants {constants or '-'}", flush=True)

    # Sort the taps of each wrapper's checkers the same way, by the registers of its first place
    wrapper_taps = {}
    for module in hier:
        places = sorted(path for path, entry in instances.items() if entry[0] == module)
        statements = [statement for target, statement in bound_modules(kept) if target == module]
        names = checker_taps(module, kept, testbench=False)
        inner = set(names) - rtl_ports(module, rtl_files)
        for statement in statements:
            overrides = re.match(r"bind\s+\w+\s+\w+\s*#\s*\(((?:[^()]|\([^()]*\))*)\)", statement)
            if overrides:
                inner.update(re.findall(r"\(\s*([A-Z][A-Z0-9_]*)\s*\)", overrides.group(1)))
        wrapper_constants = sorted(name for name in inner if name.isupper())
        wrapper_registers = sorted(name for name in inner if f"{places[0]}.{name}" in registers)
        wrapper_nets = sorted(inner - set(wrapper_constants) - set(wrapper_registers))
        keep += [f"{kept_path(place, instances)}/{name}" for place in places for name in wrapper_nets
                 if name not in instances[place][2]]
        wrapper_taps[module] = (statements, names, wrapper_constants, wrapper_registers, wrapper_nets)
        print(f"netlist-sim: {module} checker taps: registers {wrapper_registers or '-'}, "
              f"nets {wrapper_nets or '-'}, constants {wrapper_constants or '-'}", flush=True)

    # Synthesize again with the tapped nets and the wrappers kept, or use the production netlist
    if keep or hier:
        print(f"netlist-sim: synthesizing {unit} with nets {' '.join(keep) or '-'} and modules "
              f"{' '.join(hier) or '-'} kept", flush=True)
        run_synthesis(unit, out, args.param, args.libs, args.jobs, keep, hier)

        # Rebuild a tap that synthesis dropped, where an instance writes it as logic of nets that can be kept
        text = read_netlist(os.path.join(out, f"{unit}.v"))
        dropped = [name for name in net_taps
                   if not re.search(r"^\s*(?:wire|input|output)\s+(\[[^\]]*\]\s*)?" + re.escape(name) + r"\s*;", text, re.M)
                   and not any(net_bits(text, candidate) for candidate in [name] + aliases[name])]
        for alias in [alias for name in dropped for alias in aliases[name]]:
            terms = port_terms(alias, rtl_files, unit)
            if terms:
                rebuilt[alias] = terms
                keep += [f"{alias.split('.', 1)[0]}.{term}" for term in terms[1]]
        if rebuilt:
            print(f"netlist-sim: synthesizing again to rebuild {', '.join(sorted(rebuilt))} from "
                  f"{', '.join(f'{alias}: {terms[0]}' for alias, terms in sorted(rebuilt.items()))}", flush=True)

        # Keep a register whose bits synthesis merged into others, where the checker reads it whole
        merged = [name for name in register_taps if missing_bits(register_bits(text).get(name, {}), lows[name])]
        if merged:
            print(f"netlist-sim: synthesizing again with constant and equal registers kept, for "
                  f"{' '.join(merged)}", flush=True)
        if rebuilt or merged:
            run_synthesis(unit, out, args.param, args.libs, args.jobs, keep, hier, bool(merged))

        # Keep by its net a register whose bits nothing reads, because set_keep_registers lets those go
        if merged:
            text = read_netlist(os.path.join(out, f"{unit}.v"))
            unread = [name for name in merged if missing_bits(register_bits(text).get(name, {}), lows[name])]
            if unread:
                print(f"netlist-sim: synthesizing again with the unread bits of {' '.join(unread)} kept",
                      flush=True)
                keep += unread
                run_synthesis(unit, out, args.param, args.libs, args.jobs, keep, hier, True)
        line = f"make equiv UNIT={unit}"
        line += f" KEEP=\"{' '.join(keep)}\"" if keep else ""
        line += f" HIER=\"{' '.join(hier)}\"" if hier else ""
        line += " KEEP_REGISTERS=1" if merged else ""
        line += f" UNIT_PARAM={args.param[0]}" if args.param else ""
        print(f"netlist-sim: prove this netlist with {line}", flush=True)
        text = read_netlist(os.path.join(out, f"{unit}.v"))
    else:
        print("netlist-sim: simulating the production netlist", flush=True)
    modules = modules_of(text)
    preamble = text[:re.search(r"^module\s", text, re.M).start()]
    if unit not in modules:
        fail(f"no module {unit} in the netlist")
    unit_text = modules[unit]
    inputs = {}
    registers = register_bits(unit_text, inputs)

    # Find the places of the kept modules, from the unit down
    variants = {module: sorted(name for name in modules if name == module or name.startswith((module + "__", module + "$")))
                for module in hier}
    module_places = {unit: [""]}
    pending = [unit]
    while pending:
        parent = pending.pop()
        for variant in [variant for names in variants.values() for variant in names]:
            pattern = r"^\s*" + re.escape(verilog_name(variant).strip()) + r"\s+(\\\S+|\w+)\s*\("
            for name in re.findall(pattern, modules[parent], re.M):
                for place in module_places[parent]:
                    module_places.setdefault(variant, []).append(f"{place}.{name.strip().lstrip(chr(92))}".lstrip("."))
                if variant not in pending:
                    pending.append(variant)

    # Move a tap that lies inside a kept module into the taps of that module, or drop it where it
    # names a port, which the netlist keeps as in the RTL
    place_variant = {place: variant for variant, places in module_places.items() for place in places if place}
    inner_taps = {}
    unit_taps = []
    for name in register_taps + net_taps:
        inside = [place for place in place_variant if name.startswith(place + ".")]
        if not inside:
            unit_taps.append(name)
            continue
        place = max(inside, key=len)
        variant, inner = place_variant[place], name[len(place) + 1:]
        module = next(module for module, names in variants.items() if variant in names)
        if inner not in rtl_ports(module, rtl_files):
            inner_taps.setdefault(variant, {})[inner] = selects[name]
        print(f"netlist-sim: {name} is read inside the kept {place} as "
              f"{'a port' if inner not in inner_taps.get(variant, {}) else 'a tap'} of {variant}", flush=True)

    # Tap each wrapper module and bind its checkers to every form that synthesis wrote of it
    binds = []
    for module, (statements, names, wrapper_constants, wrapper_registers, wrapper_nets) in wrapper_taps.items():
        placed = set()
        for variant in variants[module]:
            places = sorted(set(module_places.get(variant, [])))
            values = {(tuple(sorted(instances[place][1].items())), tuple(sorted(instances[place][2].items())))
                      for place in places if place in instances}
            if len(places) == 0 or len(values) != 1 or any(place not in instances for place in places):
                fail(f"the places of {variant} in the netlist ({places}) do not match the RTL")
            placed.update(places)
            variant_text = modules[variant]
            variant_registers = register_bits(variant_text)
            parameter_values, tied_nets = values.pop()
            extra = inner_taps.get(variant, {})
            tree = tap_tree(variant_text, variant_registers, {**names, **extra},
                            wrapper_registers + wrapper_nets + sorted(set(extra) - set(wrapper_registers + wrapper_nets)),
                            wrapper_constants, rtl_files, dict(parameter_values), {}, module, dict(tied_nets))
            lines = ["", "  // Checker taps of the netlist simulation"] + scope_lines(tree)
            modules[variant] = variant_text[:-len("endmodule")] + "\n".join(lines) + "\nendmodule"
            if variant != module:
                binds += [re.sub(r"\bbind\s+\w+", f"bind {verilog_name(variant)}", statement, count=1)
                          for statement in statements]
        missing = sorted(path for path, entry in instances.items() if entry[0] == module and path not in placed)
        if missing:
            fail(f"{module} is not kept at {', '.join(missing)}, so its checkers would not run there")

    # Add the taps that the checkers of the unit read
    tree = tap_tree(unit_text, registers, selects, unit_taps, constants, rtl_files, None, aliases,
                    module=unit, rebuilt=rebuilt, lows=lows)
    if any("`" in line for line in tree["lines"]):
        preamble += '`include "pvl_defs.vh"\n'
    for param in args.param:
        name, value = param.split("=", 1)
        tree["lines"].insert(0, f"parameter {name} = {value};")
        tree["lines"].insert(1, f"initial if ({name} != {value}) $fatal(1, \"netlist built with {name}={value}\");")
    tree["lines"] += unknown_census(unit_text, registers)
    declarations, lines, rewired = write_lines(registers, inputs, writes)
    tree["lines"] += lines
    if declarations:
        unit_text = re.sub(r"^(module\s.*?\);)", lambda match: match.group(1) + "\n" + "\n".join(declarations),
                           unit_text, count=1, flags=re.S)
    for instance, net in rewired.items():
        unit_text, count = re.subn(r"(\\?" + re.escape(instance) + r"\s*\((?:\s*\.\w+\s*\([^)]*\)\s*,?)*?\s*\.D\s*\()[^)]*\)",
                                   lambda match: match.group(1) + net + ")", unit_text, count=1)
        if count != 1:
            fail(f"the D pin of {instance} was not found")
    lines = ["", "  // Checker taps of the netlist simulation"] + scope_lines(tree)
    modules[unit] = unit_text[:-len("endmodule")] + "\n".join(lines) + "\nendmodule"

    netlist = os.path.join(run_dir, f"{unit}_tapped.v")
    with open(netlist, "w") as handle:
        handle.write(preamble + "\n\n".join(modules.values()) + "\n")
    extra = []
    if binds:
        extra = [os.path.join(run_dir, "netlist_binds.sv")]
        with open(extra[0], "w") as handle:
            handle.write("// Binds of the wrapper checkers to the forms of the netlist\n\n" + "\n\n".join(binds) + "\n")

    # Simulate without timing, every register of the cells starting unknown
    command = [os.path.join(ROOT, "tools", "sim.sh"), top, seed, "-nospecify"] + kept + [netlist] + extra
    for model in CELL_MODELS:
        command += ["-v", os.path.join(CELL_DIR, model)]
    with open(os.path.join(run_dir, "command"), "w") as handle:
        handle.write(" ".join(command) + "\n")
    print(f"netlist-sim: simulating, log in {run_dir}/log", flush=True)
    start = time.time()
    try:
        result = subprocess.run(command, cwd=run_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=TIMEOUT_S)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        partial = error.stdout or ""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        output, code = partial + "\nwall-clock time-out\n", 124
    seconds = time.time() - start
    with open(os.path.join(run_dir, "log"), "w") as handle:
        handle.write(output)
    passed = code == 0 and re.search(r"^TEST PASSED", output, re.M) is not None
    verdict = "PASSED" if passed else "FAILED"
    summary = f"{unit} {args.test} {verdict} in {seconds:.0f}s"
    if hier:
        summary += f", checkers of {', '.join(hier)} bound at {len(instances)} places"
    if writes:
        summary += f", {len(writes)} register writes forced"
    with open(os.path.join(run_dir, "result"), "w") as handle:
        handle.write(summary + "\n")
    if not passed:
        print("\n".join(output.splitlines()[-20:]))
    print(f"netlist-sim: {summary}", flush=True)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
