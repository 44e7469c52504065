#!/usr/bin/env python3
"""Apply each planted fault to a copy of the tree and run its test against it."""
import concurrent.futures
import os
import re
import pathlib
import resource
import shutil
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "bin"))
import run_tests  # noqa: E402
import plant  # noqa: E402

ROOT = run_tests.ROOT
HERE = ROOT / "dv" / "mutants"
WORK = ROOT / "build" / "mutants"
TIMEOUT = 1200
RUNNER_CPU = re.compile(r"^tests: .*builds (\d+) CPU s .*seeds (\d+) CPU s", re.M)


def read_rows(name):
    return plant.read_rows(HERE / name)


def proof_modes(setup, tasks):
    """Return the mode of every task that make formal runs from a SymbiYosys file."""
    section = ""
    tags = {}
    modes = {}
    for line in setup.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif section == "[tasks]" and line:
            name, *rest = line.split()
            tags[name] = {name, *rest}
        elif section == "[options]" and re.fullmatch(r"(?:(\w+):\s*)?mode\s+(\w+)", line):
            prefix, mode = re.fullmatch(r"(?:(\w+):\s*)?mode\s+(\w+)", line).groups()
            for name in tasks:
                if prefix is None or prefix in tags.get(name, {name}):
                    modes[name] = mode
    return [modes.get(name, "") for name in tasks]


def check_proof(row, proof):
    """Check that the named proof exists, plants this row, proves and is not listed as failing."""
    setup = ROOT / proof / (pathlib.PurePosixPath(proof).name + ".sby")
    if not setup.exists():
        return row, "proof missing", 0.0
    if not re.search(rf"plant\.py mutants\.tsv {row['id']} ", setup.read_text()):
        return row, "proof does not plant this row", 0.0

    # Accept only unbounded tasks, because a bounded check does not show equivalence
    tasks = run_tests.read_list(ROOT / proof / "tasks")
    modes = proof_modes(setup, tasks) if tasks else []
    if not modes or any(mode != "prove" for mode in modes):
        return row, "proof is not unbounded", 0.0
    if proof in LISTED_FAILURES:
        return row, "proof listed as failing", 0.0
    return row, "proved equivalent", 0.0


def run_test(copy, pattern, env, killer):
    """Run the row's tests in the copy until the first failure, and time them."""
    cmd = ["python3", "dv/bin/run_tests.py", pattern, "--jobs", "1", "--stop-on-fail"]

    # Start with the test that killed the row last time
    if killer:
        cmd += ["--first", f"^{re.escape(killer)}$"]

    # Build with the flags of make test, so ccache reuses its objects of every unchanged file
    if COVERAGE_TESTS:
        cmd += ["--coverage", "--coverage-tests", COVERAGE_TESTS]

    log_path = copy / "mutant.log"
    with open(log_path, "wb") as log:
        code, _, cpu = run_tests.execute(cmd, log, TIMEOUT, env, cwd=copy)
    return code, log_path.read_text(errors="replace"), cpu


LISTED_FAILURES = run_tests.read_list(ROOT / "dv" / "known_failures.txt")
COVERAGE_TESTS = ""
COSTS = run_tests.load_costs()
KILLERS = {}
RAN = set()
SPLITS = {}


def last_killer(row):
    """Name the test that killed the row in the run that recorded the costs."""
    for (name, what), _ in COSTS.items():
        if name == f"dv/mutants/{row['id']}" and what.startswith("killed by "):
            return what[len("killed by "):]
    return None


def run_one(row):
    # Refuse a row whose test fails on the design, because its failure would read as a kill
    if any(re.search(row["test"], test) for test in LISTED_FAILURES):
        return row, "test listed as failing", 0.0

    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv", "sw"):
        if (ROOT / part).exists():
            shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("build"))

    # Plant the fault
    target = copy / row["file"]
    if not target.exists():
        return row, "line gone", 0.0
    text = plant.plant(target.read_text(), row)
    if text is None:
        return row, "line gone", 0.0
    target.write_text(text)

    # Share the compiler cache of the main tree, so only the changed C++ is compiled again
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    RAN.add(row["id"])
    code, output, cpu = run_test(copy, row["test"], env, last_killer(row))
    split = RUNNER_CPU.search(output)
    if split:
        SPLITS[row["id"]] = (float(split.group(1)), float(split.group(2)))
    if code is None:
        return row, "wall-clock time-out", cpu
    if "(build," in output:
        return row, "does not build", cpu
    if "no tests found" in output:
        return row, "no test", cpu
    killer = re.search(r"^FAIL +(\S+) ", output, re.M)
    if code != 0 and killer:
        shutil.rmtree(copy, ignore_errors=True)
        KILLERS[row["id"]] = killer.group(1)
        return row, "killed", cpu
    if "\nTIMEOUT " in output:
        return row, "wall-clock time-out", cpu
    return row, "survived", cpu


def main():
    global COVERAGE_TESTS
    rows = read_rows("mutants.tsv")
    active = {l.split("#", 1)[0].strip() for l in (HERE / "active_units.txt").read_text().splitlines()}
    active.discard("")
    waived = {r["id"]: r["reason"] for r in read_rows("waivers.tsv")}
    listed = {r["id"]: r["reason"] for r in read_rows("known_survivors.tsv")}
    equivalent = {r["id"]: r["proof"] for r in read_rows("equivalent.tsv")}
    selected = [r for r in rows if r["unit"] in active]
    ids = [a for a in sys.argv[1:] if a.startswith("M")]
    if ids:
        selected = [r for r in selected if r["id"] in ids]
    jobs = max(1, (os.cpu_count() or 2) // 2)
    for arg in sys.argv[1:]:
        if arg.startswith("--jobs="):
            jobs = int(arg.split("=", 1)[1])
        if arg.startswith("--coverage-tests="):
            COVERAGE_TESTS = arg.split("=", 1)[1]
    print(f"mutants: {len(selected)} of {len(rows)} rows belong to units in CI, {jobs} at a time",
          flush=True)
    WORK.mkdir(parents=True, exist_ok=True)

    # Start the costliest rows first
    selected.sort(key=lambda r: -COSTS.get((f"dv/mutants/{r['id']}", "mutant"), 0.0))

    start = time.time()
    measured = {}
    passed = failed = known = proved = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # Take a row proved equivalent from its proof, which make formal runs
        def judge(row):
            if row["id"] in equivalent:
                return check_proof(row, equivalent[row["id"]])
            return run_one(row)

        for row, outcome, cpu in pool.map(judge, selected):
            if row["id"] not in equivalent:
                measured[(f"dv/mutants/{row['id']}", "mutant")] = cpu
            if row["id"] in KILLERS:
                measured[(f"dv/mutants/{row['id']}", f"killed by {KILLERS[row['id']]}")] = cpu
            ok = outcome in ("killed", "proved equivalent") or (outcome == "survived"
                                                                and row["id"] in waived)
            note = f" (waived: {waived[row['id']]})" if outcome == "survived" and ok else ""
            if outcome == "proved equivalent":
                note = f" (by {equivalent[row['id']]} in make formal)"
                proved += 1
            if not ok and outcome == "survived" and row["id"] in listed:
                note = f" (known survivor: {listed[row['id']]})"
            print(f"{row['id']} {row['unit']:9s} {row['file']}:{row['line']} {outcome}{note}"
                  f" ({cpu:.0f} CPU s)", flush=True)
            if ok:
                passed += 1
            elif outcome == "survived" and row["id"] in listed:
                known += 1
            else:
                failed += 1

    # Split the CPU time into the test builds and seeds of the copies and the rest
    builds = sum(split[0] for split in SPLITS.values())
    seeds = sum(split[1] for split in SPLITS.values())
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    total = own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime
    unsplit = len(RAN - set(SPLITS))
    if "--record-costs" in sys.argv:
        kept = {key: value for key, value in run_tests.load_costs().items()
                if not (key[1].startswith("killed by ") and key[0] in
                        {f"dv/mutants/{row_id}" for row_id in KILLERS})}
        run_tests.save_costs({**kept, **measured})
    print(f"mutants: {time.time() - start:.0f} s wall, builds {builds:.0f} CPU s, seeds "
          f"{seeds:.0f} CPU s, copies and runners {total - builds - seeds:.0f} CPU s")
    if unsplit:
        print(f"mutants: {unsplit} rows ran without a CPU split from their runner, so their "
              "builds and seeds count as copies and runners")
    print(f"mutants: {proved} proved equivalent, listed in dv/mutants/equivalent.tsv")
    print(f"mutants: {known} known survivors listed in dv/mutants/known_survivors.tsv")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
