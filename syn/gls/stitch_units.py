#!/usr/bin/env python3
"""Unit netlists under the RTL top"""
import argparse
import pathlib
import re
import sys

import flat_stubs

ROOT = pathlib.Path(__file__).resolve().parents[2]
NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def expand_list(path, out, seen):
    """Expand a Verilator file list into options and absolute sources, in order."""
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            expand_list(line[3:].strip(), out, seen)
        elif line.endswith((".sv", ".v")):
            full = ROOT / line
            if full not in seen:
                seen.add(full)
                out.append(full)
        else:
            out.append(line)


def netlist_modules(text):
    """Split a Yosys netlist into its modules, keyed by name without the escape."""
    modules = {}
    for match in re.finditer(r"^module\s+(" + NAME + r")\s*\((.*?)\);(.*?)^endmodule\s*$",
                             text, flags=re.S | re.M):
        name = match.group(1).lstrip("\\")
        ports = [port.strip().lstrip("\\") for port in match.group(2).split(",") if port.strip()]
        body = match.group(3)
        children = set()
        for child in re.finditer(r"^\s+(" + NAME + r")\s+(?:#\s*\(.*?\)\s*)?" + NAME + r"\s*\(",
                                 body, flags=re.M | re.S):
            children.add(child.group(1).lstrip("\\"))
        modules[name] = (match.group(0), ports, children)
    return modules


def port_declarations(module_text):
    """Direction and width of every port of a netlist module."""
    declared = {}
    pattern = r"^\s*(input|output|inout)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(" + NAME + r")\s*;"
    for match in re.finditer(pattern, module_text, flags=re.M):
        direction, high, low, port = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        declared.setdefault(port.lstrip("\\"), (direction, width))
    return declared


def rtl_header(module, sources):
    """Return the header of an RTL module up to the end of its port list, and its file."""
    for path in sources:
        text = strip_comments(path.read_text())
        match = re.search(r"\bmodule\s+" + re.escape(module) + r"\b", text)
        if not match:
            continue

        # Skip the package imports and the parameter list, then take the port list
        position = match.end()
        while True:
            imported = re.match(r"\s*import\s+[^;]+;", text[position:])
            if not imported:
                break
            position += imported.end()
        depth = 0
        for index in range(position, len(text)):
            if text[index] == "(":
                depth += 1
            elif text[index] == ")":
                depth -= 1
                if depth == 0:
                    rest = text[index + 1:].lstrip()
                    if rest.startswith(";"):
                        return text[match.start():index + 1] + ";", path
        sys.exit(f"stitch: no port list found for {module} in {path}")
    sys.exit(f"stitch: no RTL source defines {module}")


def netlist_instance(modules, name):
    """Body of an adapter module that places netlist module name behind the RTL ports of the
    same names. The front end flattens an unpacked array into one vector with element 0 at the
    top, which is the order of a left-to-right stream, so every vector port goes through one."""
    declared = port_declarations(modules[name][0])
    wires = []
    connections = []
    for port in modules[name][1]:
        direction, width = declared[port]
        if width == 1:
            connections.append(f"      .\\{port} ({port})")
        elif direction == "input":
            connections.append(f"      .\\{port} ({{>>{{{port}}}}})")
        else:
            bits = "out_" + re.sub(r"\W", "_", port)
            wires.append(f"  wire [{width - 1}:0] {bits};\n  assign {{>>{{{port}}}}} = {bits};")
            connections.append(f"      .\\{port} ({bits})")
    return ("\n".join(wires) + f"\n\n  \\{name} u_netlist (\n" + ",\n".join(connections)
            + "\n  );\n\nendmodule\n")


def reachable(modules, roots):
    found = []
    stack = list(roots)
    while stack:
        name = stack.pop()
        if name in found or name not in modules:
            continue
        found.append(name)
        stack.extend(sorted(modules[name][2]))
    return found


def rtl_parts(modules, kept, args):
    """Adapters that place the RTL module of every stubbed part under the stub's name."""
    if not args.rtl_parts:
        return {}
    params = args.part_params or []
    if len(params) % 2:
        sys.exit("stitch: --part-params takes names and values in pairs")
    overrides = ", ".join(f".{name}({value})" for name, value in zip(params[::2], params[1::2]))
    parts = {}
    for part in args.rtl_parts:
        levels = [re.escape(level) + r"(?:\[\d+\])?" for level in part.split(".")]
        pattern = re.compile(r"^(\w+)\$" + re.escape(args.top) + r"\.u_core\..*\."
                             + r"\.".join(levels) + r"$")
        for name in kept:
            match = pattern.match(name)
            if not match:
                continue
            ports = modules[name][1]
            if any("." in port for port in ports):
                sys.exit(f"stitch: stub {name} has interface ports, which are not supported")
            declared = port_declarations(modules[name][0])
            lines = [f"  {declared[port][0]} [{declared[port][1] - 1}:0] {port};" for port in ports]
            connections = ",\n".join(f"      .{port}({port})" for port in ports)
            parameters = f" #({overrides})" if overrides else ""
            parts[name] = (f"module \\{name} ({', '.join(ports)});\n" + "\n".join(lines)
                           + f"\n\n  {match.group(1)}{parameters} u_rtl (\n{connections}\n  );\n\n"
                           "endmodule\n")
            print(f"stitch: stub {name} replaced by RTL {match.group(1)}{parameters}")
    if not parts:
        sys.exit(f"stitch: no netlist module of {' '.join(args.rtl_parts)} below the units, "
                 "so the stubs were merged into their unit")
    return parts


def stitch_top(args):
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Read the netlist of each unit, given as unit=netlist or by --netlist
    netlists = {}
    unit_netlist = {}
    for entry in args.units:
        unit, _, path = entry.partition("=")
        path = path or args.netlist
        if not path:
            sys.exit(f"stitch: no netlist for {unit}")
        if path not in netlists:
            netlists[path] = netlist_modules(pathlib.Path(path).read_text())
            print(f"stitch: {len(netlists[path])} modules in {path}")
        unit_netlist[unit] = path

    entries = []
    expand_list(args.files, entries, set())
    sources = [entry for entry in entries if isinstance(entry, pathlib.Path)]

    # Find the netlist module of each unit, named by the front end after its instance path
    adapters = []
    found = []
    dropped = set()
    kept = []
    modules = {}
    for unit, path in unit_netlist.items():
        netlist = netlists[path]
        pattern = re.compile(r"^(\w+)\$" + re.escape(args.top) + r"\.u_core\.(?:g_\w+\.)?"
                             + re.escape(unit) + r"$")
        names = [name for name in netlist if pattern.match(name)]
        if len(names) != 1:
            sys.exit(f"stitch: {unit} has {len(names)} netlist modules, expected one")
        name = names[0]
        rtl = pattern.match(name).group(1)
        header, path = rtl_header(rtl, sources)
        dropped.add(path)

        # Drop the checker bound to the RTL module, because it reads internal signals
        for source in sources:
            if re.search(r"\bbind\s+" + re.escape(rtl) + r"\b", source.read_text()):
                dropped.add(source)

        # Take the unit's modules from its netlist. Their names hold the instance path, so the
        # modules of units from different netlists never clash.
        for module in reachable(netlist, [name]):
            if module in modules and modules[module][0] != netlist[module][0]:
                sys.exit(f"stitch: {module} differs between the netlists")
            if module not in modules:
                modules[module] = netlist[module]
                kept.append(module)

        # Connect every netlist port to the RTL port or interface signal of the same name
        ports = modules[name][1]
        adapters.append(f"{header}\n\n" + netlist_instance(modules, name))
        found.append(f"{unit} {name}")
        print(f"stitch: {unit} is {rtl}, netlist module {name} with {len(ports)} ports, "
              f"replaces {path.relative_to(ROOT)}")

    # Put the RTL module back in place of each stubbed part, under the stub's name
    parts = rtl_parts(modules, kept, args)
    for name, part in parts.items():
        adapters.append(part)
    kept = [name for name in kept if name not in parts]

    # Write the unit modules with every module they instantiate, and leave the synthesized top out
    with open(out / "units.v", "w") as handle:
        for name in kept:
            handle.write(modules[name][0] + "\n\n")
    (out / "adapters.sv").write_text("// Unit netlists behind their RTL ports\n\n"
                                     + "\n".join(adapters))
    (out / "modules.txt").write_text("\n".join(found) + "\n")

    # Write the parts for the reset check from their elaborated models, because Icarus cannot
    # read the RTL parts. Every stub takes the model of its part under its own name.
    models = {}
    for path in args.part_models or []:
        models.update(netlist_modules(pathlib.Path(path).read_text()))
    with open(out / "parts.v", "w") as handle:
        for name in models:
            handle.write(models[name][0] + "\n\n")
        for name in parts:
            if name in models:
                continue
            rtl = name.split("$", 1)[0]
            model = [model for model in models if model.split("$", 1)[0] == rtl
                     and sorted(models[model][1]) == sorted(modules[name][1])]
            if not model:
                sys.exit(f"stitch: no elaborated model with the ports of {name}")
            declared = port_declarations(modules[name][0])
            ports = modules[name][1]
            lines = [f"  {declared[port][0]} [{declared[port][1] - 1}:0] {port};" for port in ports]
            connections = ",\n".join(f"      .{port}({port})" for port in ports)
            handle.write(f"module \\{name} ({', '.join(ports)});\n" + "\n".join(lines)
                         + f"\n\n  \\{model[0]} u_model (\n{connections}\n  );\n\nendmodule\n\n")
    print(f"stitch: {len(kept)} netlist modules kept")

    # Write the test's file list without the replaced sources
    lines = []
    for entry in entries:
        if isinstance(entry, pathlib.Path):
            if entry not in dropped:
                lines.append(str(entry))
        else:
            lines.append(entry)
    lines += [str(out / "adapters.sv"), str(out / "units.v")]
    (out / "files.f").write_text("\n".join(lines) + "\n")
    for path in sorted(dropped):
        print(f"stitch: left out {path.relative_to(ROOT)}")



def stitch_module(args):
    """Put one netlist copy of a sub-module of a piece in place of every RTL instance of it."""
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    modules = netlist_modules(pathlib.Path(args.netlist).read_text())
    print(f"stitch: {len(modules)} modules in {args.netlist}")

    entries = []
    expand_list(args.files, entries, set())
    sources = [entry for entry in entries if isinstance(entry, pathlib.Path)]

    # Take the first copy in name order, which the front end names after its instance path
    pattern = re.compile(r"^" + re.escape(args.module) + r"(\$.*)?$")
    names = sorted(name for name in modules if pattern.match(name))
    if not names:
        sys.exit(f"stitch: {args.module} has no netlist module, so the synthesis flattened it")
    name = names[0]
    header, path = rtl_header(args.module, sources)
    dropped = {path} | {source for source in sources
                        if re.search(r"\bbind\s+" + re.escape(args.module) + r"\b",
                                     source.read_text())}

    # Connect every netlist port to the RTL port of the same name. Verilate the copy once as a
    # hierarchical block, because every instance inlined took more than 9 GB for the eight BMU
    # slices of six engines.
    ports = modules[name][1]
    adapter = (f"// Written by syn/gls/stitch_units.py from {name}\n\n{header}\n\n"
               + "  /*verilator hier_block*/\n\n" + netlist_instance(modules, name))
    (out / "adapter.sv").write_text(adapter)
    kept = reachable(modules, [name])
    with open(out / "units.v", "w") as handle:
        for module in kept:
            handle.write(modules[module][0] + "\n\n")
    print(f"stitch: {args.module} is netlist module {name} with {len(ports)} ports, "
          f"{len(names)} copies in the netlist, {len(kept)} netlist modules kept")

    lines = [str(entry) for entry in entries if entry not in dropped]
    lines += [str(out / "adapter.sv"), str(out / "units.v")]
    (out / "files.f").write_text("\n".join(lines) + "\n")
    for source in sorted(dropped):
        print(f"stitch: left out {source.relative_to(ROOT)}")


def header_ports(header):
    """Port names of an ANSI module header, in order."""
    depth = 0
    for index in range(len(header) - 1, -1, -1):
        if header[index] == ")":
            depth += 1
        elif header[index] == "(":
            depth -= 1
            if depth == 0:
                break
    chunks, depth, current = [], 0, ""
    for char in header[index + 1:header.rindex(")")]:
        depth += char in "([{"
        depth -= char in ")]}"
        if char == "," and depth == 0:
            chunks.append(current)
            current = ""
        else:
            current += char
    chunks.append(current)
    names = []
    for chunk in chunks:
        chunk = re.sub(r"(\s*\[[^\]]*\])*\s*$", "", chunk)
        names.append(re.search(r"(\w+)$", chunk).group(1))
    return names


def matching_paren(text, start):
    """Index of the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        depth += text[index] == "("
        depth -= text[index] == ")"
        if depth == 0:
            return index
    sys.exit("stitch: unbalanced parentheses")


def stitch_piece(args):
    entries = []
    expand_list(args.files, entries, set())
    sources = [entry for entry in entries if isinstance(entry, pathlib.Path)]
    piece_entries = []
    expand_list(args.piece, piece_entries, set())
    known = sources + [entry for entry in piece_entries
                       if isinstance(entry, pathlib.Path) and entry not in sources]
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Read the ports of the piece wrapper, which are the ports of its netlist
    piece = pathlib.Path(args.piece).stem
    header, wrapper = rtl_header(piece, known)
    text = strip_comments(wrapper.read_text())
    ports = header_ports(header)
    body = text[text.index(header) + len(header):]

    # Find the interface instances and the one RTL unit placed in the wrapper
    interfaces = {}
    units = []
    instance = r"^\s*(\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?(\w+)\s*\("
    for match in re.finditer(instance, body, flags=re.M):
        kind, name = match.groups()
        defined = [source for source in known
                   if re.search(r"^\s*(interface|module)\s+" + re.escape(kind) + r"\b",
                                source.read_text(), flags=re.M)]
        if not defined:
            sys.exit(f"stitch: {kind} in {piece} is defined in no source")
        if re.search(r"^\s*interface\s+" + re.escape(kind) + r"\b", defined[0].read_text(),
                     flags=re.M):
            interfaces[name] = None
        else:
            end = matching_paren(body, match.end() - 1)
            units.append((kind, body[match.end():end], defined[0]))
    if len(units) != 1:
        sys.exit(f"stitch: {piece} places {len(units)} RTL units, expected one")
    unit, connections, path = units[0]

    # Follow each wrapper port to the unit port or interface signal that it stands for
    mapping = {}
    for match in re.finditer(r"\.(\w+)\s*\(\s*(\w*)\s*\)", connections):
        port, signal = match.groups()
        if signal in interfaces:
            interfaces[signal] = port
        elif signal in ports:
            mapping[signal] = port
        else:
            sys.exit(f"stitch: {unit} port {port} is tied to {signal or 'nothing'}, not a port")
    for match in re.finditer(r"\bassign\s+([\w.\[\]]+)\s*=\s*([\w.\[\]]+)\s*;", body):
        left, right = match.groups()
        port, signal = (left, right) if left in ports else (right, left)
        interface, _, member = signal.partition(".")
        if port not in ports or interfaces.get(interface) is None or not member:
            sys.exit(f"stitch: cannot follow assign {left} = {right} in {piece}")
        mapping[port] = f"{interfaces[interface]}.{member}"
    missing = [port for port in ports if port not in mapping]
    if missing:
        sys.exit(f"stitch: ports of {piece} reach no port of {unit}: {' '.join(missing)}")

    # Write the unit module around the netlist
    unit_header, _ = rtl_header(unit, sources)
    width = max(len(port) for port in ports)
    lines = [f"      .{port:<{width}} ({mapping[port]})" for port in ports]
    adapter = (f"// Written by syn/gls/stitch_units.py from {wrapper.relative_to(ROOT)}\n\n"
               f"{unit_header}\n\n  {piece} u_netlist (\n" + ",\n".join(lines)
               + "\n  );\n\nendmodule\n")
    (out / "adapter.sv").write_text(adapter)
    print(f"stitch: {unit} is netlist module {piece} with {len(ports)} ports, "
          f"{len(interfaces)} interfaces")

    # Write the unit's file list without its RTL source, the checker bound to it and any checker
    # given with --drop that reads signals inside it from the unit above
    dropped = {path} | {source for source in sources
                        if re.search(r"\bbind\s+" + re.escape(unit) + r"\b", source.read_text())}
    dropped |= {ROOT / source for source in args.drop or []}
    lines = [str(entry) for entry in entries if entry not in dropped]
    (out / "files.f").write_text("\n".join(lines + [str(out / "adapter.sv")]) + "\n")
    for source in sorted(dropped):
        print(f"stitch: left out {source.relative_to(ROOT)}")


def escaped(name):
    """Escaped identifier of a netlist name, with the blank that ends it."""
    return "\\" + name + " "


def parameter_overrides(header, params):
    """Overrides of the given parameters that a module or interface header declares."""
    declared = [(name, value) for name, value in params
                if re.search(r"\b" + re.escape(name) + r"\s*=", header)]
    return f" #({', '.join(f'.{name}({value})' for name, value in declared)})" if declared else ""


def interface_header(kind, sources):
    """Parameter list of an interface, or nothing when it has none."""
    for path in sources:
        text = strip_comments(path.read_text())
        match = re.search(r"\binterface\s+" + re.escape(kind) + r"\b(.*?)\)\s*;", text, flags=re.S)
        if match:
            return match.group(0)
    sys.exit(f"stitch: no RTL source defines interface {kind}")


def stitch_stubs(args):
    """Put the RTL sub-unit back in place of each stub of a piece netlist. A stub has the
    flattened ports of its sub-unit, so an interface port is rebuilt from its members."""
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    text = pathlib.Path(args.netlist).read_text()
    modules = netlist_modules(text)
    print(f"stitch: {len(modules)} modules in {args.netlist}")

    # Take the stubs of a flattened layout netlist from the synthesis netlist of the same run
    layout = None
    if len(modules) == 1:
        if not args.synthesis or not pathlib.Path(args.synthesis).is_file():
            sys.exit(f"stitch: FAILED, {args.netlist} is flat, and its synthesis netlist "
                     f"{args.synthesis} is not there")
        layout = text
        modules = netlist_modules(pathlib.Path(args.synthesis).read_text())
        print(f"stitch: stubs taken from {len(modules)} modules in {args.synthesis}")
    params = args.part_params or []
    if len(params) % 2:
        sys.exit("stitch: --part-params takes names and values in pairs")
    params = list(zip(params[::2], params[1::2]))

    entries = []
    expand_list(args.files, entries, set())
    sources = [entry for entry in entries if isinstance(entry, pathlib.Path)]

    # Find each stub, named by the front end after its RTL module and instance path
    parts = {}
    paths = {}
    for part in args.rtl_parts:
        suffix = "$" + args.top + "." + part
        names = [name for name in modules if name.endswith(suffix)]
        if len(names) != 1:
            sys.exit(f"stitch: {part} has {len(names)} netlist modules, expected one stub")
        name = names[0]
        paths[part.replace(".", "/")] = name
        rtl = name[:-len(suffix)]
        header, _ = rtl_header(rtl, sources)
        rtl_ports = header_ports(header)
        ports = modules[name][1]
        declared = port_declarations(modules[name][0])

        # Declare every flattened port and connect it to the RTL port or interface member
        lines = [f"module {escaped(name)}({', '.join(escaped(port) for port in ports)});"]
        lines += [f"  {declared[port][0]} [{declared[port][1] - 1}:0] {escaped(port)};"
                  for port in ports]
        interfaces = sorted({port.split(".")[0] for port in ports if "." in port})
        for interface in interfaces:
            kind = re.search(r"(\w+)(?:\.\w+)?\s+" + re.escape(interface) + r"\s*[,)]", header)
            if not kind:
                sys.exit(f"stitch: {rtl} has no interface port {interface}")
            kind = kind.group(1)
            overrides = parameter_overrides(interface_header(kind, sources), params)
            lines.append(f"  {kind}{overrides} {interface} (.clk(clk));")
        for port in ports:
            if "." not in port:
                continue
            if declared[port][0] == "output":
                lines.append(f"  assign {escaped(port)}= {port};")
            else:
                lines.append(f"  assign {port} = {escaped(port)};")
        missing = [port for port in rtl_ports if port not in ports and port not in interfaces]
        if missing:
            sys.exit(f"stitch: ports of {rtl} missing on the stub {name}: {' '.join(missing)}")
        connections = ",\n".join(
            f"      .{port}({port if port in interfaces else escaped(port)})" for port in rtl_ports)
        overrides = parameter_overrides(header, params)
        lines.append(f"\n  {rtl}{overrides} u_rtl (\n{connections}\n  );\n\nendmodule\n")
        parts[name] = "\n".join(lines)
        print(f"stitch: stub {name} replaced by RTL {rtl}{overrides}")

    # Write the netlist without the stubs, and the RTL sub-units under the stubs' names
    if layout:
        parsed = {name: flat_stubs.parse_module(module[0]) for name, module in modules.items()}
        text, cut, moved = flat_stubs.bind(layout, parsed, args.top, paths)
        (out / "units.v").write_text(text)
        print(f"stitch: {cut} stub cells cut from the layout netlist, {moved} loads moved to the "
              "output bit that they read")
    else:
        with open(out / "units.v", "w") as handle:
            for name, module in modules.items():
                if name not in parts:
                    handle.write(module[0] + "\n\n")
        print(f"stitch: {len(modules) - len(parts)} netlist modules kept")
    (out / "parts.sv").write_text("// RTL sub-units in place of the stubs of a piece netlist\n\n"
                                  + "\n".join(parts.values()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist")
    parser.add_argument("--top", help="top module of the synthesized build or piece")
    parser.add_argument("--units", nargs="+", help="instance names below u_core, each "
                        "optionally followed by = and its netlist")
    parser.add_argument("--rtl-parts", nargs="*", help="instance paths below a unit, such as "
                        "g_engine.u_engine, whose stubs are replaced by their RTL modules")
    parser.add_argument("--part-params", nargs="*", help="parameter names and values of the "
                        "RTL parts, in pairs")
    parser.add_argument("--part-models", nargs="*", help="elaborated netlists of the RTL parts, "
                        "which stand in for them in the reset check")
    parser.add_argument("--piece", help="file list of a layout piece, whose netlist takes the "
                        "place of the one RTL unit in its wrapper")
    parser.add_argument("--module", help="RTL module inside a piece whose netlist copy takes "
                        "the place of each of its RTL instances")
    parser.add_argument("--drop", nargs="*", help="sources left out of a piece's file list "
                        "besides the unit and its own checker")
    parser.add_argument("--synthesis", help="synthesis netlist of a flattened layout netlist, "
                        "which keeps the stubs as modules")
    parser.add_argument("--files", required=True, help="file list of the test, from the tree")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.module and args.netlist:
        stitch_module(args)
    elif args.netlist and args.rtl_parts and args.top and not args.units:
        stitch_stubs(args)
    elif args.piece:
        stitch_piece(args)
    elif args.top and args.units:
        stitch_top(args)
    else:
        parser.error("give --piece, --netlist and --module, --netlist, --top and --rtl-parts, "
                     "or --top and --units")


if __name__ == "__main__":
    main()
