"""Stub boundaries in a flattened layout netlist"""
import re
import sys

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L"}


def fail(message):
    sys.exit(f"stitch: FAILED, {message}")


def is_buffer(kind):
    return kind.startswith(("BUF", "HB"))


def is_inverter(kind):
    return kind.startswith("INV")


def split_top(text):
    """Split a concatenation body at its top-level commas."""
    parts, depth, current = [], 0, ""
    for char in text:
        depth += char == "{"
        depth -= char == "}"
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    return parts + [current]


def expression_bits(expression, widths):
    """Bits of a netlist expression, most significant first. A bit is a name with an index,
    or with None for a scalar, and a constant bit is named 1'0 or 1'1."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        return [bit for part in split_top(expression[1:-1]) for bit in expression_bits(part, widths)]
    constant = re.fullmatch(r"(\d+)'([bh])([0-9a-fA-FxXzZ]+)", expression)
    if constant:
        size, base, digits = constant.groups()
        value = digits if base == "b" else "".join(f"{int(d, 16):04b}" for d in digits)
        return [(f"1'{bit}", None) for bit in value.zfill(int(size))[-int(size):]]
    match = re.fullmatch(r"(" + NAME + r")\s*(?:\[(\d+)(?::(\d+))?\])?", expression)
    if not match:
        fail(f"cannot read the netlist expression {expression}")
    name, high, low = match.groups()
    name = name.lstrip("\\")
    if high is None and name in widths:
        high, low = widths[name]
    elif high is None:
        return [(name, None)]
    high, low = int(high), int(low if low is not None else high)
    step = -1 if high >= low else 1
    return [(name, index) for index in range(high, low + step, step)]


def parse_module(text):
    """Widths, port directions, cells and assigns of one netlist module."""
    text = re.sub(r"\(\*.*?\*\)", "", text, flags=re.S)
    widths, directions, cells, assigns = {}, {}, {}, []
    declaration = (r"^\s*(input|output|inout|wire|reg)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?("
                   + NAME + r")\s*;")
    for match in re.finditer(declaration, text, flags=re.M):
        kind, high, low, name = match.groups()
        name = name.lstrip("\\")
        if high is not None:
            widths[name] = (int(high), int(low))
        if kind in ("input", "output", "inout"):
            directions[name] = kind
    for match in re.finditer(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;", text, flags=re.M):
        assigns.append((expression_bits(match.group(1), widths),
                        expression_bits(match.group(2), widths)))
    cell = r"^\s*(" + NAME + r")\s+(" + NAME + r")\s*\((.*?)\);"
    for match in re.finditer(cell, text, flags=re.M | re.S):
        kind, name, body = match.groups()
        if kind in ("module", "assign"):
            continue
        pins = {}
        for pin in re.finditer(r"\.(" + NAME + r")\s*\((.*?)\)\s*(?:,|$)", body, flags=re.S):
            pins[pin.group(1).strip().lstrip("\\")] = expression_bits(pin.group(2), widths)
        cells[name.lstrip("\\")] = (kind.lstrip("\\"), pins, match.span())
    return widths, directions, cells, assigns


def port_bits(module, port):
    """Bits of a module port, most significant first."""
    if port not in module[0]:
        return [(port, None)]
    high, low = module[0][port]
    step = -1 if high >= low else 1
    return [(port, index) for index in range(high, low + step, step)]


class Flat:
    """Nets of a hierarchical netlist below one top, joined across the module ports. The stubs
    are not entered, and their port bits are kept with the flat net they sit on."""

    def __init__(self, modules, top, stubs):
        self.parent = {}
        self.cells = {}
        self.stub_bits = {}
        self.modules = modules
        self.stubs = stubs
        self.stub_kind = {}
        self.visit(top, "")
        self.loads = {}
        self.drivers = {}
        for name, (kind, pins) in self.cells.items():
            for pin, node in pins.items():
                if pin in OUTPUT_PINS:
                    self.drivers[self.find(node)] = (name, pin)
                else:
                    self.loads.setdefault(self.find(node), []).append((name, pin))
        self.stub_inputs = {}
        for key, node in self.stub_bits.items():
            if modules[self.stub_kind[key[0]]][1].get(key[1]) == "input":
                self.stub_inputs.setdefault(self.find(node), []).append(key)
        self.outputs = {}
        self.inputs = {}
        for port, direction in modules[top][1].items():
            for bit in port_bits(modules[top], port):
                if direction == "output":
                    self.outputs.setdefault(self.find(("",) + bit), []).append(bit)
                else:
                    self.inputs[self.find(("",) + bit)] = bit

    def find(self, node):
        if node[1].startswith("1'"):
            return ("",) + node[1:]
        root = node
        while self.parent.get(root, root) != root:
            root = self.parent[root]
        self.parent[node] = root
        return root

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            if first[1].startswith("1'"):
                first, second = second, first
            self.parent[first] = second

    def visit(self, module, prefix):
        widths, directions, cells, assigns = self.modules[module]
        for left, right in assigns:
            for first, second in zip(left, right):
                self.join((prefix,) + first, (prefix,) + second)
        for name, (kind, pins, _) in cells.items():
            path = prefix + name
            if kind in self.stubs:
                self.stub_kind[path] = kind
                for port, bits in pins.items():
                    for inner, outer in zip(port_bits(self.modules[kind], port), bits):
                        self.stub_bits[(path, port, inner[1])] = (prefix,) + outer
            elif kind in self.modules:
                for port, bits in pins.items():
                    for inner, outer in zip(port_bits(self.modules[kind], port), bits):
                        self.join((path + "/",) + inner, (prefix,) + outer)
                self.visit(kind, path + "/")
            else:
                self.cells[path] = (kind, {pin: (prefix,) + bits[0] for pin, bits in pins.items()
                                           if bits})

    def source(self, node, stub_outputs):
        """Driver of a net through buffers and inverters, with its parity."""
        root, parity = self.find(node), 0
        while True:
            if root[1].startswith("1'"):
                return ("const", int(root[1][2:]) ^ parity), 0
            if root in stub_outputs:
                return ("stub",) + stub_outputs[root], parity
            if root in self.inputs:
                return ("port",) + self.inputs[root], parity
            if root not in self.drivers:
                return ("undriven",), parity
            name, pin = self.drivers[root]
            kind, pins = self.cells[name]
            if kind.startswith("TIE"):
                return ("const", int(kind.startswith("TIEHI")) ^ parity), 0
            if not (is_buffer(kind) or is_inverter(kind)):
                return (name, pin), parity
            root = self.find([node for pin, node in pins.items() if pin not in OUTPUT_PINS][0])
            parity ^= is_inverter(kind)

    def walk(self, node, parity, found):
        """Record every terminal below a net through buffers and inverters, with its parity."""
        root = self.find(node)
        for bit in self.outputs.get(root, []):
            found[("port",) + bit] = parity
        for name, pin in self.loads.get(root, []):
            kind, pins = self.cells[name]
            if is_buffer(kind) or is_inverter(kind):
                output = [node for pin, node in pins.items() if pin in OUTPUT_PINS][0]
                self.walk(output, parity ^ is_inverter(kind), found)
            else:
                found[(name, pin)] = parity
        for key in self.stub_inputs.get(root, []):
            found[("stub",) + key] = parity


def stub_cells(modules, stub):
    """Cells of a stub module other than buffers and inverters, the input bit that each cell pin
    takes from a stub port, and the output bits of every flop."""
    flat = Flat(modules, stub, set())
    inputs = {}
    for port, direction in modules[stub][1].items():
        if direction == "input" and port != "clk":
            for bit in port_bits(modules[stub], port):
                inputs[flat.find(("",) + bit)] = bit
    pins = {}
    flops = {}
    for name, (kind, cell_pins) in flat.cells.items():
        for pin, node in cell_pins.items():
            if pin not in OUTPUT_PINS and flat.find(node) in inputs:
                pins[(name, pin)] = inputs[flat.find(node)]
        if "CLK" in cell_pins:
            found = {}
            flat.walk(cell_pins["Q"], 0, found)
            outputs = [key[1:] for key, parity in found.items() if key[0] == "port" and not parity]
            if len(outputs) != len(found):
                fail(f"flop {name} of {stub} reaches more than its output ports")
            flops[name] = outputs
    missing = set(inputs.values()) - set(pins.values())
    if missing:
        fail(f"inputs of {stub} reach no cell: {sorted(missing, key=str)[:3]}")
    logic = {name for name, (kind, _) in flat.cells.items()
             if not (is_buffer(kind) or is_inverter(kind))}
    return logic, pins, flops


def net_text(bit):
    name, index = bit
    if name.startswith("1'"):
        return "1'b" + name[2:]
    base = name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name + " "
    return base if index is None else f"{base}[{index}]"


def bind(layout, modules, top, stubs):
    """Cut the cells of every stub out of a flattened netlist and place the stub module on the
    nets at their boundary. Returns the new netlist text and the counts of cells cut and loads
    moved."""
    widths, directions, cells, _ = parse_module(layout)
    loads = {}
    for name, (kind, pins, _) in cells.items():
        for pin, bits in pins.items():
            if pin not in OUTPUT_PINS and bits:
                loads.setdefault(bits[0], []).append((name, pin))
    module = (widths, directions)
    outputs = {bit for port, direction in directions.items() if direction == "output"
               for bit in port_bits(module, port)}
    if directions.get("clk") != "input":
        fail("the netlist has no clk port for the stubs")

    # Find the stub cells of the layout and what each stands for in the synthesis netlist
    flat = Flat(modules, top, set(stubs.values()))
    cut = set()
    stub_pins = {}
    flops = {}
    for path, kind in stubs.items():
        own, pins, own_flops = stub_cells(modules, kind)
        prefix = path + "/"
        for name, (kind_name, _, _) in cells.items():
            if name.startswith(prefix) and not (kind_name.startswith("TIE") or is_buffer(kind_name)
                                                or is_inverter(kind_name)):
                if name[len(prefix):] not in own:
                    fail(f"{name} ({kind_name}) is no cell of the stub {kind}")
                cut.add(name)
        missing = sorted(name for name in own if prefix + name not in cut)
        if missing:
            fail(f"{len(missing)} cells of the stub {kind} are not in the layout, {missing[0]} first")
        stub_pins.update({(prefix + name, pin): (path,) + bit for (name, pin), bit in pins.items()})
        flops.update({prefix + name: (path, outputs) for name, outputs in own_flops.items()})
        print(f"stitch: {path} has {len(own)} cells in the layout, {len(own_flops)} of them flops, "
              f"on {len(pins)} input bits")

    # Give every load of a stub output in the synthesis netlist its output bit and parity
    expected = {}
    terminals = {}
    for key, node in flat.stub_bits.items():
        if modules[flat.stub_kind[key[0]]][1].get(key[1]) != "output":
            continue
        found = {}
        flat.walk(node, 0, found)
        expected[key] = set(found)
        for terminal, parity in found.items():
            if terminal in terminals:
                fail(f"{terminal} loads both {terminals[terminal][0]} and {key}")
            terminals[terminal] = (key, parity)

    # Label each load below a stub flop with the output bit that it reads
    reached = {key: set() for key in expected}

    def label(net, parity):
        aliases, children = set(), []
        if net in outputs:
            aliases.add(lookup(("port",) + net, parity))
        for name, pin in loads.get(net, []):
            kind, pins, _ = cells[name]
            below = None
            if (name, pin) in stub_pins:
                sub = {lookup(("stub",) + stub_pins[(name, pin)], parity)}
            elif name in cut:
                fail(f"stub output reaches {name} pin {pin}")
            elif is_buffer(kind) or is_inverter(kind):
                output = [bits[0] for pin, bits in pins.items() if pin in OUTPUT_PINS][0]
                sub, below = label(output, parity ^ is_inverter(kind))
                below = (output, below)
            else:
                sub = {lookup((name, pin), parity)}
            children.append((name, pin, parity, sub, below))
            aliases |= sub
        return aliases, children

    def lookup(terminal, parity):
        if terminal not in terminals:
            fail(f"{terminal} hangs on a stub output in the layout but on none in the synthesis "
                 "netlist")
        key, expected_parity = terminals[terminal]
        if parity != expected_parity:
            fail(f"{terminal} sees {key} inverted against the synthesis netlist")
        reached[key].add(terminal)
        return key

    # Drive a flop's net from its one output bit, or move each load to the output bit it reads
    drivers = {}
    rewired = {}
    inverted = {}

    def output_net(key, parity):
        net = drivers.setdefault(key, (f"stitch/{key[0]}/{key[1]}[{key[2]}]", None))
        if parity:
            inverted[key] = (net[0] + "_n", None)
            return inverted[key]
        return net

    def move(children):
        for name, pin, parity, sub, below in children:
            if not sub:
                continue
            if len(sub) == 1:
                rewired[(name, pin)] = output_net(next(iter(sub)), parity)
            elif below[0] in outputs:
                fail(f"port {below[0]} carries more than one stub output")
            else:
                move(below[1])

    for name, (path, aliases) in sorted(flops.items()):
        net = cells[name][1]["Q"][0]
        sub, children = label(net, 0)
        stray = sub - {(path,) + alias for alias in aliases}
        if stray:
            fail(f"the loads of {name} read {sorted(stray)[0]}, which another flop drives")
        if len(sub) == 1:
            key = next(iter(sub))
            if key in drivers:
                fail(f"{key} is driven by two flops")
            drivers[key] = net
        elif net in outputs:
            fail(f"port {net} carries more than one stub output")
        else:
            move(children)

    # Check that every load of a stub output was found once, on the right output
    for key in expected:
        if reached[key] != expected[key]:
            missing = sorted(expected[key] - reached[key], key=str)
            extra = sorted(reached[key] - expected[key], key=str)
            fail(f"{key} has {len(expected[key])} loads in the synthesis netlist and "
                 f"{len(reached[key])} in the layout (missing {missing[:3]}, extra {extra[:3]})")

    # Take each stub input from the net at its cell pin, and check that the net has the driver
    # that the synthesis netlist gives the input
    bound = {}
    for (name, pin), key in stub_pins.items():
        bound.setdefault(key, set()).add(rewired.get((name, pin), cells[name][1][pin][0]))
    stitched = {net: (key, 0) for key, net in drivers.items()}
    stitched.update({net: (key, 1) for key, net in inverted.items()})
    stub_outputs = {flat.find(node): key for key, node in flat.stub_bits.items() if key in expected}
    layout_drivers = {bits[0]: (name, pin) for name, (_, pins, _) in cells.items()
                      for pin, bits in pins.items() if pin in OUTPUT_PINS and bits}

    def source(net):
        parity = 0
        while True:
            if net in stitched:
                return ("stub",) + stitched[net][0], parity ^ stitched[net][1]
            if directions.get(net[0]) == "input":
                return ("port",) + net, parity
            if net not in layout_drivers:
                return ("undriven",), parity
            name, pin = layout_drivers[net]
            kind, pins, _ = cells[name]
            if kind.startswith("TIE"):
                return ("const", int(kind.startswith("TIEHI")) ^ parity), 0
            if not (is_buffer(kind) or is_inverter(kind)):
                return (name, pin), parity
            net = [bits[0] for pin, bits in pins.items() if pin not in OUTPUT_PINS][0]
            parity ^= is_inverter(kind)

    inputs = {}
    for key, node in flat.stub_bits.items():
        if key in expected:
            continue
        if key[1] == "clk":
            inputs[key] = ("clk", None)
            continue
        nets = bound.get(key, set())
        if len(nets) != 1:
            fail(f"stub input {key} is found on {len(nets)} nets of the layout, expected one")
        inputs[key] = next(iter(nets))
        if source(inputs[key]) != flat.source(node, stub_outputs):
            fail(f"stub input {key} is driven by {source(inputs[key])} in the layout and by "
                 f"{flat.source(node, stub_outputs)} in the synthesis netlist")

    # Write the netlist without the stub cells and with the moved loads
    edits = []
    for name, (kind, pins, span) in cells.items():
        if name in cut:
            edits.append((span, ""))
        elif any((name, pin) in rewired for pin in pins):
            text = layout[span[0]:span[1]]
            for pin in pins:
                if (name, pin) in rewired:
                    net = net_text(rewired[(name, pin)])
                    text = re.sub(r"\.\\?" + re.escape(pin) + r"\s*\([^)]*\)",
                                  lambda match: f".{pin}({net})", text)
            edits.append((span, text))
    pieces, position = [], 0
    for (start, end), text in sorted(edits):
        pieces += [layout[position:start], text]
        position = end
    end = layout.rindex("endmodule")
    pieces.append(layout[position:end])

    # Declare the new nets and place every stub on its boundary
    for path, kind in stubs.items():
        for port, direction in modules[kind][1].items():
            if direction == "output":
                for bit in port_bits(modules[kind], port):
                    output_net((path, port, bit[1]), 0)
    new = [net for net in list(drivers.values()) + list(inverted.values())
           if net[0].startswith("stitch/")]
    pieces += [f" wire {net_text(net)};\n" for net in new]
    pieces += [f" assign {net_text(net)} = ~{net_text(drivers[key])};\n"
               for key, net in inverted.items()]
    for path, kind in stubs.items():
        connections = []
        for port in modules[kind][1]:
            table = inputs if modules[kind][1][port] == "input" else drivers
            bits = [net_text(table[(path, port, bit[1])]) for bit in port_bits(modules[kind], port)]
            connections.append(f"    .{net_text((port, None))}({{{', '.join(bits)}}})")
        pieces.append(f" {net_text((kind, None))} {net_text(('stitch/' + path, None))} (\n"
                      + ",\n".join(connections) + ");\n")
        print(f"stitch: {kind} placed on the boundary nets of {path}")
    return "".join(pieces) + layout[end:], len(cut), len(rewired)
