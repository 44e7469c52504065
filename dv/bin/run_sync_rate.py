#!/usr/bin/env python3
"""Sectors lost to framing with the loops closed, on the bit-exact read model."""
import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import run_acq  # noqa: E402
import sync_distance as marks  # noqa: E402

ROOT = run_acq.ROOT
SNRS = [23.0, 24.0]
REFERENCE_SNR = 23.0
ROW = re.compile(r"^sync row \|\s*(\d+)\s*\|\s*([\d.]+)\s*\|\s*(\d+)\s*\|\s*(framed|LOST)\s*\|"
                 r"\s*(-?\d+)\s*\|\s*(-?\d+)\s*\|\s*(-?\d+)\s*\|\s*(-?\d+)\s*\|\s*([-+]\d+)\s*\|"
                 r"\s*([-+]\d+)\s*\|\s*(\d+)\s*\|\s*(\d+)\s*$")
ERRORS = re.compile(r"^sync errors \|\s*(\d+)\s*\|\s*([\d.]+)\s*\|\s*(\d+)\s*\|(.*)$")
MARK_A_END = marks.MARK_A_END
MARK_B_END = marks.MARK_B_END
DATA_START = marks.MARK_B_START + marks.MARK_BITS
EARLY = 8
LATE = 16
SEARCHED = marks.searched(marks.MARK_A_END, EARLY, LATE)
SHOWN = 1e-12


def run_chunk(binary, lanes, snr, first, count, seed):
    """Run one slice of sectors and return its rows and error counts, or a problem."""
    done = subprocess.run([str(binary), str(lanes), f"{snr:.1f}", str(first), str(count),
                           str(seed)], cwd=ROOT, capture_output=True, text=True)
    rows = []
    errors = None
    for line in done.stdout.splitlines():
        match = ROW.match(line)
        if match:
            rows.append(match.groups())
        match = ERRORS.match(line)
        if match:
            errors = [int(v) for v in match.group(4).split()]
    problem = None
    if done.returncode != 0:
        problem = f"{lanes} lanes, {snr:.1f} dB, sectors {first} on: exit code {done.returncode}"
    elif len(rows) != count or errors is None:
        problem = f"{lanes} lanes, {snr:.1f} dB, sectors {first} on: {len(rows)} of {count} rows"
    return lanes, snr, rows, errors, problem, done.stdout


def match_chance(code, reference, end, rates, limit):
    """Chance that the window ending at end lies within limit of the mark's transition pattern,
    each code bit being wrong on its own with its measured rate. Unknown bits are random data."""
    first = end - marks.MARK_BITS
    rate = rates[first] if code[first] is not None else 0.0
    states = {(0, 0): 1.0 - rate, (1, 0): rate}
    for i in range(marks.MARK_BITS):
        b = first + 1 + i
        known = code[b] is not None and code[b - 1] is not None
        rate = rates[b] if code[b] is not None else 0.0
        step = {}
        for (before, diff), chance in states.items():
            for wrong, weight in ((0, 1.0 - rate), (1, rate)):
                if known:
                    outcomes = [(((code[b] ^ wrong) ^ (code[b - 1] ^ before)) != reference[i], 1.0)]
                else:
                    outcomes = [(0, 0.5), (1, 0.5)]
                for differs, half in outcomes:
                    key = (wrong, min(diff + differs, limit + 1))
                    step[key] = step.get(key, 0.0) + chance * weight * half
        states = step
    return sum(chance for (_, diff), chance in states.items() if diff <= limit)


def position_table(errors, sectors, limit):
    """False-match chance of each mark at every other end position that a detected sector
    searches for it, with the default sync registers."""
    code = marks.written_sector(marks.NEAREST_LAST)
    reference = {name: marks.window(code, end, "transition")
                 for name, end in (("A", MARK_A_END), ("B", MARK_B_END))}
    chances = {}
    for key, counts in errors.items():
        rates = [count / sectors[key] for count in counts]
        rates += [0.5] * (len(code) - len(rates))
        for end, name in SEARCHED:
            if end == (MARK_A_END if name == "A" else MARK_B_END):
                continue
            chances.setdefault((end, name), {})[key] = match_chance(
                code, reference[name], end, rates, limit)
    return chances


def header(first, keys):
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for index, title in enumerate(first + [f"{k[0]} lanes, {k[1]:.0f} dB" for k in keys]):
        print(f"   {'* -' if index == 0 else '  -'} {title}")


def print_offsets(chances, keys, limit):
    """Distance and false-match chance of each mark at each offset of the search windows."""
    code = marks.written_sector(marks.NEAREST_LAST)
    reference = [k for k in keys if k[1] == REFERENCE_SNR]
    print()
    print(f"sync_rate: false match by offset from the written mark at {REFERENCE_SNR:.0f} dB, "
          f"sync_max_distance {limit}")
    print()
    titles = ["Offset"]
    for name in ("A", "B"):
        titles += [f"Mark {name} distance"] + [f"Mark {name}, {k[0]} lanes" for k in reference]
    header(titles, [])
    for offset in range(-8, 17):
        if offset == 0:
            continue
        cells = [f"{offset:+d}"]
        for name, nominal in (("A", MARK_A_END), ("B", MARK_B_END)):
            diff, known = marks.distance(marks.window(code, nominal + offset, "transition"),
                                         marks.window(code, nominal, "transition"))
            cells.append(f"{diff} of {known}")
            cells += [f"{chances[(nominal + offset, name)][k]:.1e}" for k in reference]
        for index, cell in enumerate(cells):
            print(f"   {'* -' if index == 0 else '  -'} {cell}")


def print_regions(chances, keys):
    """Sum of the false-match chances over the searched end positions past the offset table."""
    last = max(end for end, _ in SEARCHED)
    far_a = range(MARK_A_END + 17, last - (MARK_B_END - MARK_A_END) + 1)
    far_b = range(MARK_B_END + 17, last + 1)
    regions = [(f"Mark A, gap field, end {far_a[0]} to {far_a[-1]}", far_a, "A"),
               (f"Mark B, data, end {far_b[0]} to {far_b[-1]}", far_b, "B"),
               ("Every searched end but the written marks", range(last + 1), None)]
    print()
    print("sync_rate: false match summed over the searched end positions")
    print()
    header(["Positions"], keys)
    for title, ends, only in regions:
        cells = [title]
        for key in keys:
            total = sum(value[key] for (end, name), value in chances.items()
                        if end in ends and only in (None, name))
            cells.append(f"{total:.1e}")
        for index, cell in enumerate(cells):
            print(f"   {'* -' if index == 0 else '  -'} {cell}")


def report(results, errors, problems, limit, log_path):
    """Print the outcome counts and the false-match tables, and the pass and fail count."""
    # Count the outcomes per build and SNR
    print()
    print("| Lanes | SNR (dB) | Sectors | On mark A | On mark B | Both missed | Framed away | "
          "Locked a bit off | Code bit error rate, marks and gap | Data |")
    print("|---|---|---|---|---|---|---|---|---|---|")
    sectors = {}
    failed_cases = 0
    for (lanes, snr), rows in sorted(results.items(), key=lambda item: (-item[0][0], item[0][1])):
        sectors[(lanes, snr)] = len(rows)
        on_a = sum(int(row[5]) >= 0 for row in rows)
        on_b = sum(int(row[5]) < 0 and int(row[6]) >= 0 for row in rows)
        missed = sum(int(row[5]) < 0 and int(row[6]) < 0 for row in rows)
        lost = [row for row in rows if row[3] == "LOST"]
        away = len(lost) - missed
        shifted = sum(int(row[9]) != 0 for row in rows)
        counts = errors.get((lanes, snr), [0] * (DATA_START + 1))
        field = sum(counts[marks.MARK_A_START:DATA_START])
        data = sum(counts[DATA_START:])
        field_rate = field / max(1, len(rows) * (DATA_START - marks.MARK_A_START))
        data_rate = data / max(1, len(rows) * (len(counts) - DATA_START))
        print(f"| {lanes} | {snr:.1f} | {len(rows)} | {on_a} | {on_b} | {missed} | {away} | "
              f"{shifted} | {field_rate:.2e} | {data_rate:.2e} |")
        for row in lost[:10]:
            print(f"sync_rate: {lanes} lanes, {snr:.1f} dB, sector {row[2]} lost: preamble at "
                  f"{row[4]}, mark A at {row[5]}, mark B at {row[6]}, frame at {row[7]}, written "
                  f"frame at {360 + int(row[9])}")
        failed_cases += bool(lost)

    # Give the false-match chance of each search offset and of the other windows
    chances = position_table(errors, sectors, limit)
    keys = sorted(errors, key=lambda key: (-key[0], key[1]))
    print_offsets(chances, keys, limit)
    print_regions(chances, keys)

    for problem in problems:
        print(f"sync_rate: {problem}")
    print(f"sync_rate: rows of every sector in {log_path.relative_to(ROOT)}")
    failed = failed_cases + len(problems)
    print(f"sync_rate: {len(results) - failed_cases} passed, {failed} failed")
    return 1 if failed else 0


def report_log(log_path, limit):
    """Read the rows and error counts of the last run back from its log."""
    results = {}
    errors = {}
    if not log_path.exists():
        print(f"sync_rate: no log at {log_path.relative_to(ROOT)}")
        print("sync_rate: 0 passed, 1 failed")
        return 1
    for line in log_path.read_text().splitlines():
        match = ROW.match(line)
        if match:
            row = match.groups()
            results.setdefault((int(row[0]), float(row[1])), []).append(row)
        match = ERRORS.match(line)
        if match:
            key = (int(match.group(1)), float(match.group(2)))
            counts = [int(v) for v in match.group(4).split()]
            total = errors.setdefault(key, [0] * len(counts))
            errors[key] = [a + b for a, b in zip(total, counts)]
    return report(results, errors, [], limit, log_path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", default="8,4")
    parser.add_argument("--sectors", type=int, default=10000, help="sectors per build and SNR")
    parser.add_argument("--chunk", type=int, default=1000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--limit", type=int, default=4, help="sync_max_distance of the zone")
    parser.add_argument("--from-log", action="store_true",
                        help="print the tables again from the log of the last run")
    opts = parser.parse_args()
    log_path = ROOT / "build" / "sync_rate.log"
    if opts.from_log:
        return report_log(log_path, opts.limit)

    # Build the model binary with the read model files that the tests compile
    binary = run_acq.build_step("sync_rate", "read_sync_rate", "the model")
    if not binary:
        return 1

    # Cut every build and SNR into slices and run them two at a time
    work = run_acq.slices(opts.builds, SNRS, opts.sectors, opts.chunk)
    print(f"sync_rate: {opts.sectors} sectors per build and SNR, {len(work)} slices, "
          f"{opts.jobs} jobs", flush=True)
    results = {}
    errors = {}
    problems = []
    with open(log_path, "w") as log:
        for index, (lanes, snr, rows, counts, problem, _) in run_acq.run_slices(
                run_chunk, binary, work, (opts.seed,), opts.jobs, log):
            results.setdefault((lanes, snr), []).extend(rows)
            if counts:
                total = errors.setdefault((lanes, snr), [0] * len(counts))
                errors[(lanes, snr)] = [a + b for a, b in zip(total, counts)]
            if problem:
                problems.append(problem)
            lost = sum(row[3] == "LOST" for row in rows)
            print(f"sync_rate: slice {index + 1} of {len(work)}, {lanes} lanes, {snr:.1f} dB: "
                  f"{len(rows)} sectors, {lost} lost", flush=True)

    return report(results, errors, problems, opts.limit, log_path)


if __name__ == "__main__":
    sys.exit(main())
