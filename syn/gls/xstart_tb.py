#!/usr/bin/env python3
"""Reset check of a unit netlist from unknown state"""
import argparse
import pathlib
import re
import sys

RESET_CLOCKS = 4
CHECK_CLOCKS = 64


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True, help="netlist module, without the escape")
    parser.add_argument("--check", nargs="+", required=True, help="outputs that must be 0 or 1")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Read the port declarations of the module
    text = pathlib.Path(args.netlist).read_text()
    found = re.search(r"^module \\?" + re.escape(args.module) + r"\s*\(", text, flags=re.M)
    start = found.start() if found else -1
    if start < 0:
        sys.exit(f"xstart: no module {args.module} in {args.netlist}")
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
    names = [port[2] for port in ports]
    missing = [name for name in args.check if name not in names]
    if missing:
        sys.exit(f"xstart: {args.module} has no output {' '.join(missing)}")
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"xstart: {args.module} has no clk or rst_n port")

    # Declare one signal per port, with the port name made a plain identifier
    def signal(name):
        return "p_" + re.sub(r"\W", "_", name)

    lines = ["// Reset check from unknown state", "", "`timescale 1ns / 10ps", "",
             "module crz_gls_xstart_tb;", ""]
    for direction, width, name in ports:
        lines.append(f"  reg [{width - 1}:0] {signal(name)};" if direction == "input"
                     else f"  wire [{width - 1}:0] {signal(name)};")
    lines += ["  integer clocks;", "  integer unknown;", ""]
    connections = ",\n".join(f"      .\\{name} ({signal(name)})" for _, _, name in ports)
    lines += [f"  \\{args.module} u_dut (\n{connections}\n  );", ""]
    lines += ["  initial p_clk = 1'b0;", "  always #1.1765 p_clk = !p_clk;", ""]

    # Check the listed outputs at every falling edge once reset has ended
    checked = ", ".join(signal(name) for name in args.check)
    lines += ["  always @(negedge p_clk) begin",
              "    if (clocks >= 0) begin",
              "      clocks = clocks + 1;",
              f"      if (^{{{checked}}} === 1'bx) begin",
              "        if (unknown < 10) $display(\"clock %0d: unknown control output\", clocks);",
              "        unknown = unknown + 1;",
              "      end",
              "    end",
              "  end", ""]

    # Hold reset with every other input unknown, then release it with idle inputs
    inputs = [(width, name) for direction, width, name in ports
              if direction == "input" and name not in ("clk", "rst_n")]
    lines += ["  initial begin", "    clocks = -1;", "    unknown = 0;", "    p_rst_n = 1'b0;"]
    lines += [f"    {signal(name)} = {{{width}{{1'bx}}}};" for width, name in inputs]
    lines += [f"    repeat ({RESET_CLOCKS}) @(negedge p_clk);", "    p_rst_n = 1'b1;"]
    lines += [f"    {signal(name)} = {width}'d0;" for width, name in inputs]
    lines += ["    clocks = 0;",
              "    $display(\"gls: reset released\");",
              f"    repeat ({CHECK_CLOCKS}) @(negedge p_clk);",
              "    $display(\"gls: %0d clocks checked, %0d unknown control clocks\",",
              "             clocks, unknown);",
              "    if (unknown == 0 && clocks > 0) $display(\"GLS PASSED\");",
              "    else $display(\"GLS FAILED\");",
              "    $finish;", "  end", "", "endmodule", ""]
    pathlib.Path(args.out).write_text("\n".join(lines))
    print(f"xstart: {len(ports)} ports of {args.module}, {len(args.check)} outputs checked")


if __name__ == "__main__":
    main()
