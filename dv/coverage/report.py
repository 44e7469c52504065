#!/usr/bin/env python3
"""Merge the tests' coverage data and report RTL line and branch coverage."""
import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
DATA = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.vlt"
COVERS = ROOT / "dv" / "coverage"
TEST_PLAN = ROOT / "doc" / "verification.rst"
GOAL = 90.0

sys.path.insert(0, str(ROOT / "dv" / "bin"))
import run_tests  # noqa: E402


def read_exclusions():
    """Read the coverage_off rules and the comment above each, which gives its reason."""
    rows = []
    reason = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("//"):
            reason.append(text.lstrip("/ "))
            continue
        match = re.match(r'coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:-(\d+))?)?$', text)
        if match:
            if not reason:
                sys.exit(f"coverage: {EXCLUSIONS.name} line {number} has no reason above it")
            span = None
            if match.group(2):
                span = (int(match.group(2)), int(match.group(3) or match.group(2)))
            rows.append((match.group(1), span, " ".join(reason)))
        elif text and not text.startswith("`verilator_config"):
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} is not understood")
        if not text:
            reason = []
    return rows


def excluded(rows, path, line):
    for pattern, span, _ in rows:
        if fnmatch.fnmatch(path, pattern) and (span is None or span[0] <= line <= span[1]):
            return True
    return False


def line_set(text, fallback):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


def read_points(path, bad):
    """Yield the fields and count of every point in a merged coverage file."""
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        body, _, count = raw[3:].rpartition("' ")
        if not raw.startswith("C '") or not count.isdigit():
            bad.append(f"{path.name} line {number}")
            continue
        fields = dict(p.split("\x02", 1) for p in body.split("\x01") if "\x02" in p)
        yield fields, int(count)


def declared(kind):
    """List every cover or assert property of the bound cover modules as module.label."""
    names = []
    for path in sorted(COVERS.glob("crz_*_cover.sv")):
        text = path.read_text()
        module = re.search(r"^module\s+(\w+)", text, re.M)
        for label in re.findall(rf"^\s*(\w+)\s*:\s*{kind}\s+property\b", text, re.M):
            names.append(f"{module.group(1)}.{label}")
    return names


def missing_data(pattern):
    """Name the test seeds that should have left a data file and did not."""
    known = set(run_tests.read_list(ROOT / "dv" / "known_failures.txt"))
    missing = []
    for test in run_tests.discover(pattern):
        rel = str(test.relative_to(ROOT))
        for seed in run_tests.read_list(test / "seeds") or ["1"]:
            name = f"{test.parent.name}_{test.name}_{seed}.dat"
            if (DATA / "data" / name).exists():
                continue
            if rel in known and (DATA / "failed" / name).exists():
                continue
            missing.append(f"{rel} seed {seed}")
    return missing


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "packages"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def list_reaching_tests(inputs):
    """Print, for every cover point, the tests whose own data file counts it."""
    reached = collections.defaultdict(set)
    bad = []
    for path in inputs:
        test = path.stem.rsplit("_", 1)[0].split("_", 1)[1]
        for fields, count in read_points(path, bad):
            if count and fields.get("f", "").startswith("dv/coverage/"):
                name = f"{fields.get('page', '').partition('/')[2]}.{fields.get('o', '')}"
                reached[name].add(test)
    for name in declared("cover"):
        tests = sorted(reached.get(name, ()))
        print(f"{name}: {' '.join(tests) if tests else 'none'}")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--uncovered", type=int, default=0,
                        help="list this many uncovered lines and branches per unit")
    parser.add_argument("--by-test", action="store_true",
                        help="name the tests that reach each cover point, then stop")
    parser.add_argument("--tests", default="",
                        help="pattern of the tests whose data must be present, as for run_tests.py")
    opts = parser.parse_args()
    rows = read_exclusions()

    # Merge the data of every test seed
    inputs = sorted((DATA / "data").glob("*.dat"))
    if not inputs:
        print("coverage: no coverage data, run the tests with --coverage first")
        print("coverage: 0 passed, 1 failed")
        return 1
    if opts.by_test:
        return list_reaching_tests(inputs)
    merged = DATA / "merged.dat"
    print(f"coverage: merging {len(inputs)} data files", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, inputs)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(DATA / "merged.info"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Check that every test seed left its data
    missing = missing_data(opts.tests)
    for name in missing[:20]:
        print(f"coverage: no data from {name}")
    if len(missing) > 20:
        print(f"coverage: {len(missing) - 20} more seeds without data")

    # Fold the instances of each point together
    bad = []
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    dropped = collections.Counter()
    for fields, count in read_points(merged, bad):
        path = fields.get("f", "")
        page = fields.get("page", "")
        kind = page.split("/")[0]
        first = int(fields.get("l", "0"))
        if kind == "v_user":
            if path.startswith("dv/coverage/"):
                covers[f"{page.partition('/')[2]}.{fields.get('o', '')}"] += count
            continue
        if not path.startswith("rtl/"):
            continue
        if excluded(rows, path, first):
            dropped[path] += 1
            continue
        comment = fields.get("o", "")
        if kind == "v_line":
            for number in line_set(fields.get("S", ""), first):
                if not excluded(rows, path, number):
                    lines[(path, number)] += count
            if comment.startswith("case"):
                branches[(path, first, comment, fields.get("S", ""))] += count
        elif kind == "v_branch":
            branches[(path, first, comment, fields.get("S", ""))] += count

    # Name the RTL files with always blocks that no covered build compiled
    seen = {path for path, _ in lines} | set(dropped)
    unseen = []
    for source in sorted(ROOT.glob("rtl/**/*.sv")):
        rel = str(source.relative_to(ROOT))
        text = source.read_text()
        has_process = re.search(r"^\s*always", text, re.M)
        if has_process and rel not in seen and not excluded(rows, rel, 0):
            unseen.append(rel)
    for rel in unseen:
        print(f"coverage: no data for {rel}")

    # Sum by unit
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        table[unit_of(path)][0] += count > 0
        table[unit_of(path)][1] += 1
    for (path, *_), count in branches.items():
        table[unit_of(path)][2] += count > 0
        table[unit_of(path)][3] += 1
    print(f"{'unit':12s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    low = []
    for unit in sorted(table):
        hit, total, bhit, btotal = table[unit]
        line_pct, branch_pct = percent(hit, total), percent(bhit, btotal)
        mark = ""
        if line_pct < GOAL or branch_pct < GOAL:
            low.append(unit)
            mark = "  below 90 %"
        print(f"{unit:12s} {hit:7d}/{total:<7d} {line_pct:6.1f} {bhit:7d}/{btotal:<7d} "
              f"{branch_pct:6.1f}{mark}")
        if opts.uncovered:
            missed = sorted(k for k, c in lines.items() if c == 0 and unit_of(k[0]) == unit)
            for path, number in missed[:opts.uncovered]:
                print(f"    line   {path}:{number}")
            missed = sorted(k for k, c in branches.items() if c == 0 and unit_of(k[0]) == unit)
            for path, number, comment, _ in missed[:opts.uncovered]:
                print(f"    branch {path}:{number} {comment}")
    hit = sum(v[0] for v in table.values())
    total = sum(v[1] for v in table.values())
    bhit = sum(v[2] for v in table.values())
    btotal = sum(v[3] for v in table.values())
    line_pct, branch_pct = percent(hit, total), percent(bhit, btotal)
    print(f"{'total':12s} {hit:7d}/{total:<7d} {line_pct:6.1f} {bhit:7d}/{btotal:<7d} "
          f"{branch_pct:6.1f}")
    for pattern, span, reason in rows:
        where = f" lines {span[0]}-{span[1]}" if span else ""
        print(f"excluded {pattern}{where}: {reason}")
    if dropped:
        print(f"coverage: {sum(dropped.values())} points dropped in {len(dropped)} excluded files")

    # Count the cover points, every one must be reached
    points = declared("cover")
    unknown = sorted(set(covers) - set(points))
    missed = []
    for name in points:
        count = covers.get(name, 0)
        if not count:
            missed.append(name)
        print(f"cover {'hit   ' if count else 'missed'} {name} ({count})")
    for name in unknown:
        print(f"coverage: cover point {name} is in the data but not in the cover modules")
    cover_hit = len(points) - len(missed)
    print(f"coverage: {cover_hit} of {len(points)} cover points hit, {len(missed)} missed")

    # Name the assertions that stand for cases that cannot occur, each with its reason in the plan
    plan = TEST_PLAN.read_text() if TEST_PLAN.exists() else ""
    unexplained = []
    for name in declared("assert"):
        if f"``{name}``" in plan:
            print(f"assert {name}: reason in the test plan")
        else:
            print(f"assert {name}: no reason in the test plan")
            unexplained.append(name)
    for name in bad[:10]:
        print(f"coverage: unparsed line in {name}")

    checks = [("data files", not missing), ("data format", not bad), ("RTL files", not unseen),
              ("lines", line_pct >= GOAL), ("branches", branch_pct >= GOAL),
              ("cover points", bool(points) and not missed and not unknown),
              ("assertion reasons", not unexplained)]
    for name, good in checks:
        if not good:
            print(f"coverage: {name} FAILED")
    if low:
        print(f"coverage: units below 90 %: {' '.join(low)}")
    passed = sum(good for _, good in checks)
    print(f"coverage: {passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
