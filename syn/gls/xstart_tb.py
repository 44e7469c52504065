#!/usr/bin/env python3
"""Reset check of unit netlists from unknown state"""
import argparse
import pathlib
import re
import sys

RESET_CLOCKS = 4
CHECK_CLOCKS = 64
REPORTS = 10


def module_ports(text, module):
    """Direction, width and name of every port of a netlist module, in declaration order."""
    found = re.search(r"^module\s+\\?" + re.escape(module) + r"\s*\(", text, flags=re.M)
    if not found:
        return None
    start = found.start()
    body = text[start:text.find("endmodule", start)]
    header = body[body.find("(") + 1:body.find(");")]
    listed = [port.strip().lstrip("\\") for port in header.split(",") if port.strip()]
    ports = []
    pattern = r"^\s*(input|output)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;"
    for match in re.finditer(pattern, body, flags=re.M):
        direction, high, low, name = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        # Skip the arguments of the functions that the netlist writer declares in the module
        if name.lstrip("\\") in listed and name.lstrip("\\") not in [port[2] for port in ports]:
            ports.append((direction, width, name.lstrip("\\")))
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--modules",
                        help="unit and netlist module per line, as written by stitch_units.py")
    parser.add_argument("--unit", nargs="+", action="append", metavar="NAME_OR_OUTPUT",
                        help="unit instance name followed by the outputs that must be 0 or 1")
    parser.add_argument("--module", help="netlist module of a single piece, without the escape")
    parser.add_argument("--check", nargs="+",
                        help="outputs of that piece, or bits of them (name[bit]), that must be 0 or 1")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    text = pathlib.Path(args.netlist).read_text()

    # Take one piece module, or the units that stitch_units.py placed
    if args.module:
        if not args.check or args.unit:
            sys.exit("xstart: give --check with --module, and no --unit")
        stitched = {args.module: args.module}
        args.unit = [[args.module] + args.check]
    else:
        if not args.modules or not args.unit:
            sys.exit("xstart: give --module with --check, or --modules with --unit")
        stitched = dict(line.split() for line in
                        pathlib.Path(args.modules).read_text().splitlines() if line.strip())

    # Find each unit's module and check that every listed output is one of its ports
    units = []
    for index, (unit, *outputs) in enumerate(args.unit):
        if not outputs:
            sys.exit(f"xstart: no control outputs listed for {unit}")
        if unit not in stitched:
            sys.exit(f"xstart: {unit} was not taken from the netlist")
        module = stitched[unit]
        ports = module_ports(text, module)
        if ports is None:
            sys.exit(f"xstart: no module {module} in {args.netlist}")
        names = {name: direction for direction, _, name in ports}
        # A checked output can name one bit of a port, such as the valid bit of a tag
        outputs = [re.fullmatch(r"(.+?)(\[\d+\])?", name).groups("") for name in outputs]
        missing = [name for name, _ in outputs if names.get(name) != "output"]
        if missing:
            sys.exit(f"xstart: {unit} has no output {' '.join(missing)}")
        if "clk" not in names or "rst_n" not in names:
            sys.exit(f"xstart: {unit} has no clk or rst_n port")
        units.append((unit, module, ports, outputs, f"u{index}_"))
        print(f"xstart: {unit} is {module}, {len(ports)} ports, {len(outputs)} outputs checked")

    def signal(prefix, name):
        return prefix + re.sub(r"\W", "_", name)

    lines = ["// Reset check from unknown state", "", "`timescale 1ns / 10ps", "",
             "module crz_gls_xstart_tb;", "",
             "  reg clk;", "  reg rst_n;", "  integer clocks;", ""]

    # Declare the ports of each unit and place it
    for unit, module, ports, outputs, prefix in units:
        lines.append(f"  // {unit}")
        for direction, width, name in ports:
            if name in ("clk", "rst_n"):
                continue
            kind = "reg" if direction == "input" else "wire"
            lines.append(f"  {kind} [{width - 1}:0] {signal(prefix, name)};")
        lines.append(f"  integer {prefix}unknown;")
        connections = ",\n".join(
            f"      .\\{name} ({name if name in ('clk', 'rst_n') else signal(prefix, name)})"
            for _, _, name in ports)
        lines += [f"  \\{module} {prefix}dut (\n{connections}\n  );", ""]
    lines += ["  initial clk = 1'b0;", "  always #1.1765 clk = !clk;", ""]

    # Check the listed outputs at every falling edge once reset has ended
    lines += ["  always @(negedge clk) begin", "    if (clocks >= 0) begin",
              "      clocks = clocks + 1;"]
    for unit, module, ports, outputs, prefix in units:
        checks = " || ".join(f"^{signal(prefix, name)}{bit} === 1'bx" for name, bit in outputs)
        lines += [f"      if ({checks}) begin",
                  f"        if ({prefix}unknown < {REPORTS}) begin"]
        for name, bit in outputs:
            lines.append(f"          if (^{signal(prefix, name)}{bit} === 1'bx) "
                         f"$display(\"clock %0d: {unit} output {name}{bit} unknown\", clocks);")
        lines += ["        end", f"        {prefix}unknown = {prefix}unknown + 1;", "      end"]
    lines += ["    end", "  end", ""]

    # Hold reset with every other input unknown, then release it with idle inputs
    lines += ["  initial begin", "    clocks = -1;", "    rst_n = 1'b0;"]
    for unit, module, ports, outputs, prefix in units:
        lines.append(f"    {prefix}unknown = 0;")
        lines += [f"    {signal(prefix, name)} = {{{width}{{1'bx}}}};"
                  for direction, width, name in ports
                  if direction == "input" and name not in ("clk", "rst_n")]
    lines += [f"    repeat ({RESET_CLOCKS}) @(negedge clk);", "    rst_n = 1'b1;"]
    for unit, module, ports, outputs, prefix in units:
        lines += [f"    {signal(prefix, name)} = {width}'d0;"
                  for direction, width, name in ports
                  if direction == "input" and name not in ("clk", "rst_n")]
    lines += ["    clocks = 0;", "    $display(\"gls: reset released\");",
              f"    repeat ({CHECK_CLOCKS}) @(negedge clk);"]

    # Report each unit, and pass only when every unit passed
    passed = " && ".join(f"{prefix}unknown == 0" for *_, prefix in units)
    for unit, module, ports, outputs, prefix in units:
        lines += [f"    $display(\"gls: {unit}: %0d clocks checked, %0d unknown control clocks, %s\",",
                  f"             clocks, {prefix}unknown, {prefix}unknown == 0 ? \"passed\" : \"FAILED\");"]
    lines += [f"    if (clocks == {CHECK_CLOCKS} && {passed}) $display(\"GLS PASSED\");",
              "    else $display(\"GLS FAILED\");",
              "    $finish;", "  end", "", "endmodule", ""]
    pathlib.Path(args.out).write_text("\n".join(lines))
    print(f"xstart: {len(units)} unit(s) in {args.out}")


if __name__ == "__main__":
    main()
