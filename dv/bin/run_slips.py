#!/usr/bin/env python3
"""Cycle-slip count of the closed loops on the bit-exact read model."""
import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_acq  # noqa: E402

ROOT = run_acq.ROOT
OFFSETS = [0, 1000, -1000]
ROW = re.compile(r"^slip row \|\s*(\d+)\s*\|\s*([-+]?\d+)\s*\|\s*(\d+)\s*\|\s*(YES|no)\s*\|"
                 r"\s*(-?\d+)\s*\|\s*([-+]?[\d.]+)\s*\|\s*([-+]?[\d.]+)\s*$")


def run_chunk(binary, lanes, ppm, first, count, seed, lead):
    """Run one slice of sectors and return its rows, or a problem."""
    done = subprocess.run([str(binary), str(lanes), str(ppm), str(first), str(count), str(seed),
                           str(lead)], cwd=ROOT, capture_output=True, text=True)
    rows = [ROW.match(line) for line in done.stdout.splitlines()]
    rows = [match.groups() for match in rows if match]
    problem = None
    if done.returncode != 0:
        problem = f"{lanes} lanes, {ppm:+d} ppm, sectors {first} on: exit code {done.returncode}"
    elif len(rows) != count:
        problem = f"{lanes} lanes, {ppm:+d} ppm, sectors {first} on: {len(rows)} of {count} rows"
    return lanes, ppm, rows, problem, done.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", default="8,4")
    parser.add_argument("--sectors", type=int, default=2000, help="sectors per build and offset")
    parser.add_argument("--chunk", type=int, default=250)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lead", type=int, default=4,
                        help="clocks between the sector start and the preamble, as the testbenches")
    opts = parser.parse_args()

    # Build the model binary with the read model files that the tests compile
    binary = run_acq.build_step("slips", "read_slips", "the model")
    if not binary:
        return 1

    # Cut every build and offset into slices and run two of them at a time
    work = run_acq.slices(opts.builds, OFFSETS, opts.sectors, opts.chunk)
    print(f"slips: {opts.sectors} sectors per build and offset, gate {opts.lead} clocks ahead of "
          f"the preamble, {len(work)} slices, {opts.jobs} jobs", flush=True)
    results = {}
    problems = []
    log_path = ROOT / "build" / "slips.log"
    with open(log_path, "w") as log:
        for index, (lanes, ppm, rows, problem, _) in run_acq.run_slices(
                run_chunk, binary, work, (opts.seed, opts.lead), opts.jobs, log):
            results.setdefault((lanes, ppm), []).extend(rows)
            if problem:
                problems.append(problem)
            slipped = sum(row[3] == "YES" for row in rows)
            print(f"slips: slice {index + 1} of {len(work)}, {lanes} lanes, {ppm:+d} ppm: "
                  f"{len(rows)} sectors, {slipped} slipped", flush=True)

    # Print the count per build and offset
    print()
    print("| Lanes | Offset (ppm) | Sectors | Slipped | Unlocked at the preamble end | "
          "Worst drift (T) |")
    print("|---|---|---|---|---|---|")
    total_slips = 0
    for (lanes, ppm), rows in sorted(results.items(), key=lambda item: (-item[0][0], item[0][1])):
        slipped = [row for row in rows if row[3] == "YES"]
        unlocked = sum(abs(float(row[6])) > 0.125 for row in rows)
        worst = max((abs(float(row[5])) for row in rows), default=0.0)
        total_slips += len(slipped)
        print(f"| {lanes} | {ppm:+d} | {len(rows)} | {len(slipped)} | {unlocked} | {worst:.3f} |")
        for row in slipped[:10]:
            print(f"slips: {lanes} lanes, {ppm:+d} ppm, sector {row[2]} slipped at bit {row[4]}, "
                  f"drift {row[5]} T")
    for problem in problems:
        print(f"slips: {problem}")
    failed = bool(problems) or total_slips > 0
    return run_acq.finish("slips", log_path, int(not failed), int(failed))


if __name__ == "__main__":
    sys.exit(main())
