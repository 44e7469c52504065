#!/usr/bin/env python3
"""Formal reset check of a piece netlist"""
import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from xstart_tb import RESET_CLOCKS, module_ports  # noqa: E402

FLAT = "crz_reset_proof_piece"


def yosys(script, log):
    """Run a Yosys script, keep its log, and return the log text."""
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script],
                            capture_output=True, text=True)
    text = log.read_text() if log.exists() else ""
    return result.returncode, text + result.stdout + result.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True, help="netlist module of the piece")
    parser.add_argument("--liberty", nargs="+", required=True,
                        help="cell libraries whose functions give the cells their logic")
    parser.add_argument("--reset-clocks", type=int, default=RESET_CLOCKS)
    parser.add_argument("--run-clocks", type=int, default=1,
                        help="clocks of common inputs after reset, one for each stage of flops "
                        "without reset")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    libraries = " ".join(args.liberty)

    # Flatten the piece with the cells' liberty functions and bring every flop out as an output
    print(f"reset-proof: flattening {args.module} from {args.netlist}")
    code, log = yosys(
        f"read_liberty -ignore_miss_func {libraries}; read_verilog {args.netlist}; "
        f"hierarchy -check -top {args.module}; setattr -mod -unset keep_hierarchy; "
        f"flatten -noscopeinfo; opt_clean; expose -dff; rename {args.module} {FLAT}; "
        f"write_verilog -noattr {out / 'flat.v'}", out / "flatten.log")
    if code:
        print(log[-2000:])
        sys.exit("reset-proof: FAILED to flatten the netlist")
    ports = module_ports((out / "flat.v").read_text(), FLAT)
    names = [name for _, _, name in ports]
    if "clk" not in names or "rst_n" not in names:
        sys.exit("reset-proof: FAILED, the piece has no clk or rst_n port")
    inputs = [(width, name) for direction, width, name in ports
              if direction == "input" and name not in ("clk", "rst_n")]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    own = [name for direction, _, name in module_ports(pathlib.Path(args.netlist).read_text(),
                                                        args.module) if direction == "output"]
    print(f"reset-proof: {len(own)} outputs and {len(outputs) - len(own)} flops compared, "
          f"{len(inputs)} inputs")

    # Place two copies that see different inputs in reset and the same inputs after it
    def signal(prefix, name):
        return prefix + re.sub(r"\W", "_", name)

    lines = ["module crz_reset_proof (", "    input clk,", "    input rst_n,"]
    declarations = []
    for width, name in inputs:
        for prefix in ("reset_a_", "reset_b_", "run_"):
            declarations.append(f"    input [{width - 1}:0] {signal(prefix, name)}")
    lines += [",\n".join(declarations + [f"    output [{len(outputs) - 1}:0] apart",
                                          "    output differ"]), ");", ""]
    for copy in ("a", "b"):
        for width, name in outputs:
            lines.append(f"  wire [{width - 1}:0] {signal(copy + '_', name)};")
        connections = ["      .clk(clk)", "      .rst_n(rst_n)"]
        connections += [f"      .\\{name} (rst_n ? {signal('run_', name)} : "
                        f"{signal('reset_' + copy + '_', name)})" for width, name in inputs]
        connections += [f"      .\\{name} ({signal(copy + '_', name)})" for width, name in outputs]
        lines += [f"  {FLAT} u_{copy} (", ",\n".join(connections), "  );", ""]
    for index, (_, name) in enumerate(outputs):
        lines.append(f"  assign apart[{index}] = |({signal('a_', name)} ^ {signal('b_', name)});")
    lines += ["  assign differ = |apart;", "", "endmodule", ""]
    (out / "harness.v").write_text("\n".join(lines))

    # Prove that the copies agree in every flop and output once reset and the run clocks have passed
    steps = args.reset_clocks + args.run_clocks + 1
    held = " ".join(f"-set-at {step} rst_n 0" for step in range(1, args.reset_clocks + 1))
    released = " ".join(f"-set-at {step} rst_n 1"
                        for step in range(args.reset_clocks + 1, steps + 1))
    print(f"reset-proof: {args.reset_clocks} reset clocks from any state and inputs, then "
          f"{args.run_clocks} clock{'s' if args.run_clocks != 1 else ''} of common inputs")
    code, log = yosys(
        f"read_verilog {out / 'flat.v'} {out / 'harness.v'}; "
        f"hierarchy -check -top crz_reset_proof; proc; flatten; opt_clean; "
        f"sat -seq {steps} {held} {released} -prove-skip {steps - 1} "
        f"-prove differ 0 -show-inputs -show apart", out / "sat.log")
    if "SAT proof finished - no model found: SUCCESS!" in log and code == 0:
        print(f"reset-proof: every flop and output agrees in step {steps}, PASSED")
        return
    if "SAT proof finished - model found: FAIL!" in log:
        # Name the flops and outputs that the two copies hold apart in the last step
        found = re.findall(rf"^\s*{steps}\s+\\apart\s+\S+\s+\S+\s+([01]+)\s*$", log, flags=re.M)
        if found:
            bits = found[-1][::-1]
            apart = [name for index, (_, name) in enumerate(outputs) if bits[index] == "1"]
            print(f"reset-proof: {len(apart)} flops or outputs differ: {' '.join(apart[:20])}")
        print(f"reset-proof: the copies differ after reset, FAILED (model in {out / 'sat.log'})")
    else:
        print(log[-2000:])
        print("reset-proof: the proof did not finish, FAILED")
    sys.exit(1)


if __name__ == "__main__":
    main()
