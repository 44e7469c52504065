#!/usr/bin/env python3
"""Build and run the self-checking simulation tests."""
import argparse
import hashlib
import os
import pathlib
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "sim"
COSTS = ROOT / "dv" / "bin" / "costs.tsv"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-j", "2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-DECLFILENAME",
]

# Compile unit binaries at -O0, which builds in about 40 % of the CPU time of -O1 and runs about
# four times slower. Their seeds take seconds, so the build dominates. Top-level binaries keep -O1
# because each runs many long seeds, and so do tests without design RTL, whose C models take most
# of the run and whose generated code is small.
TOP_OPT = ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
UNIT_OPT = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0"]
# A planted fault rebuilds its test in a copy of the tree, and ccache hands back the objects of
# every generated file that the fault leaves unchanged. The -j 2 default packs the generated code
# into two objects, so a fault recompiled half of it. Builds that a fault runs against pack it
# into eight, which costs a few seconds more when cold and leaves about an eighth for the fault.
FAULT_GROUPS = ["--output-groups", "8"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/exclusions.vlt",
                  "dv/bin/benches.vlt", "-f", "dv/coverage/covers.f"]


def read_list(path):
    if not path.exists():
        return []
    lines = [l.split("#", 1)[0].strip() for l in path.read_text().splitlines()]
    return [l for l in lines if l]


def discover(pattern):
    tests = sorted(p.parent for p in ROOT.glob("dv/*/*/files.f"))
    return [t for t in tests if re.search(pattern, str(t.relative_to(ROOT)))]


def expand(path, seen=None):
    """Flatten a file list, following -f, and drop repeated source files."""
    seen = set() if seen is None else seen
    items = []
    for line in read_list(path):
        words = line.split()
        if words[0] == "-f" and len(words) == 2:
            items += expand(ROOT / words[1], seen)
        elif line not in seen:
            seen.add(line)
            items.append(line)
    return items


def model_only(test):
    """Tell whether a test compiles no RTL but the shared packages and interfaces."""
    shared = set(expand(ROOT / "rtl" / "crz_pkgif.f"))
    return not any(i.startswith("rtl/") and i not in shared for i in expand(test / "files.f"))


def fault_patterns():
    """Read the test pattern of every planted fault."""
    path = ROOT / "dv" / "mutants" / "mutants.tsv"
    if not path.exists():
        return []
    rows = [l.rstrip("\n").split("\t") for l in path.read_text().splitlines()
            if l.strip() and not l.startswith("#")]
    if not rows or "test" not in rows[0]:
        return []
    column = rows[0].index("test")
    return [r[column] for r in rows[1:] if len(r) > column]


def build_key(test, coverage):
    """Name a build by what it compiles, so lists that expand alike share one binary."""
    items = expand(test / "files.f")
    sources = [i for i in items if not i.startswith(("-", "+"))]
    options = sorted(i for i in items if i.startswith(("-", "+")))
    text = "\n".join(sources + options + (COVERAGE_FLAGS if coverage else []))
    return hashlib.sha1(text.encode()).hexdigest()[:12]


def load_costs():
    """Read the measured CPU seconds of each build and each test seed."""
    costs = {}
    for line in read_list(COSTS):
        fields = line.split("\t")
        if len(fields) == 3:
            costs[(fields[0], fields[1])] = float(fields[2])
    return costs


def save_costs(costs):
    lines = ["# CPU seconds of each build, test seed and planted fault. Written by --record-costs",
             "# of dv/bin/run_tests.py and dv/mutants/run_mutants.py, which start the longest first.",
             "# Only the order matters, so figures from a loaded machine or a coverage build serve."]
    for (test, what), seconds in sorted(costs.items()):
        lines.append(f"{test}\t{what}\t{seconds:.0f}")
    COSTS.write_text("\n".join(lines) + "\n")


def execute(cmd, log, timeout, env=None, cwd=ROOT):
    """Run one command and return its exit code (None on a time-out), wall seconds and CPU
    seconds."""
    start = time.time()
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, env=env,
                            start_new_session=True)
    timer = threading.Timer(timeout, lambda: os.killpg(proc.pid, signal.SIGKILL))
    timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    expired = not timer.is_alive()
    timer.cancel()
    cpu = usage.ru_utime + usage.ru_stime
    if expired:
        log.write(f"\ntimeout after {timeout} s\n".encode())
        return None, time.time() - start, cpu
    return proc.returncode, time.time() - start, cpu


class Job:
    def __init__(self, kind, cost, test=None, seed=None, key=None):
        self.kind = kind
        self.cost = cost
        self.test = test
        self.seed = seed
        self.key = key
        self.priority = cost
        self.first = False
        self.ready = kind == "build"
        self.waiting = []


class Runner:
    def __init__(self, opts, tests):
        self.opts = opts
        self.costs = load_costs()
        self.known = set(read_list(ROOT / "dv" / "known_failures.txt"))
        self.lock = threading.Condition()
        self.pending = []
        self.running_top_builds = 0
        self.stopped = False
        self.results = {}
        self.measured = {}
        self.spent = {"build": 0.0, "top build": 0.0, "seed": 0.0, "top seed": 0.0}
        self.env = dict(os.environ)
        cache = shutil.which("ccache")
        if cache and not opts.no_cache:
            self.env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
            self.env["CCACHE_BASEDIR"] = str(ROOT)
            self.env["CCACHE_NOHASHDIR"] = "1"
            self.env["CCACHE_MAXSIZE"] = self.env.get("CCACHE_MAXSIZE", "5G")
            self.env["OBJCACHE"] = "ccache"
        else:
            print("tests: no ccache, so every build compiles in full", flush=True)
        self.plan(tests)

    def cost(self, test, what, default):
        return self.costs.get((str(test.relative_to(ROOT)), what), default)

    def covered(self, test):
        rel = str(test.relative_to(ROOT))
        return self.opts.coverage and re.search(self.opts.coverage_tests, rel) is not None

    def plan(self, tests):
        builds = {}
        faults = fault_patterns()
        for test in tests:
            key = build_key(test, self.covered(test))
            seeds = [] if self.opts.build_only else read_list(test / "seeds") or ["1"]
            top = test.parent.name == "top"
            whole_chip = "rtl/top/crz_rdc8.sv" in expand(test / "files.f")
            if top and whole_chip and "-f dv/tb/chip_tb.f" not in read_list(test / "files.f"):
                print(f"tests: {test.relative_to(ROOT)} compiles the whole chip on its own, so it "
                      "costs a whole-chip build (use -f dv/tb/chip_tb.f)", flush=True)
            self.results[test] = {"seeds": seeds, "done": {}, "build": None, "key": key,
                                  "start": None, "elapsed": 0.0, "timed_out": []}
            first = bool(self.opts.first) and re.search(
                self.opts.first, str(test.relative_to(ROOT))) is not None
            if key not in builds:
                default = 300 if top else 40
                build = Job("build", self.cost(test, "build", default), test=test, key=key)
                build.top = top
                build.optimized = top or model_only(test)
                build.tests = []
                build.faulted = False
                builds[key] = build
                self.pending.append(build)
            build = builds[key]
            build.tests.append(test)
            build.first = build.first or first
            build.faulted = build.faulted or any(
                re.search(pattern, str(test.relative_to(ROOT))) for pattern in faults)
            for seed in seeds:
                run = Job("run", self.cost(test, f"seed {seed}", 60 if top else 10), test=test,
                          seed=seed, key=key)
                run.first = first
                build.waiting.append(run)
                build.priority = max(build.priority, build.cost + run.cost)
                self.pending.append(run)
        self.builds = builds

    def take(self):
        """Pick the ready job with the longest path ahead of it, or the cheapest one when stopping
        on the first failure."""
        with self.lock:
            while True:
                if self.stopped or not self.pending:
                    return None
                ready = [j for j in self.pending if j.ready and not (
                    j.kind == "build" and j.top
                    and self.running_top_builds >= self.opts.top_builds)]
                if ready:
                    job = max(ready, key=lambda j: (j.first, j.priority))

                    # Run the seeds of a built test before the next build, cheapest first, so
                    # that the first failure saves the most work
                    if self.opts.stop_on_fail:
                        job = min(ready, key=lambda j: (not j.first, j.kind == "build",
                                                        j.priority))
                    self.pending.remove(job)
                    if job.kind == "build" and job.top:
                        self.running_top_builds += 1
                    return job
                self.lock.wait()

    def worker(self):
        while True:
            job = self.take()
            if job is None:
                return
            try:
                if job.kind == "build":
                    self.do_build(job)
                else:
                    self.do_run(job)
            except Exception as error:
                self.abandon(job, error)

    def abandon(self, job, error):
        """Count a job that raised as failed and free what it held, because the other workers
        would otherwise wait for it forever."""
        print(f"tests: {job.kind} of {job.test.relative_to(ROOT)} raised {error!r}", flush=True)
        with self.lock:
            if job.kind == "build":
                if job.top:
                    self.running_top_builds -= 1
                for test in job.tests:
                    self.results[test]["build"] = (False, None, BUILD / "missing.log")
                for run in job.waiting:
                    if run in self.pending:
                        self.pending.remove(run)
                    self.results[run.test]["done"].setdefault(run.seed, (False, 0.0, 0.0))
                for test in job.tests:
                    self.finish_test(test)
            else:
                self.results[job.test]["done"][job.seed] = (False, 0.0, 0.0)
                self.finish_test(job.test)
            if self.opts.stop_on_fail:
                self.stopped = True
            self.lock.notify_all()

    def do_build(self, job):
        mdir = BUILD / f"{job.test.name}_{job.key}"
        mdir.mkdir(parents=True, exist_ok=True)
        log_path = mdir / "build.log"
        binary = mdir / "sim"
        flags = VERILATOR_FLAGS + (TOP_OPT if job.optimized else UNIT_OPT)
        flags += COVERAGE_FLAGS if self.covered(job.test) else []
        flags += FAULT_GROUPS if job.faulted else []
        cmd = ["verilator", *flags, "--Mdir", str(mdir), "-o", "sim",
               "-f", str(job.test / "files.f")]
        with open(log_path, "wb") as log:
            code, wall, cpu = execute(cmd, log, 3600, self.env)
        ok = code == 0 and binary.exists()
        print(f"build      {job.test.relative_to(ROOT)} ({wall:.0f} s, {cpu:.0f} CPU s"
              f"{'' if ok else ', FAILED'})", flush=True)
        with self.lock:
            if job.top:
                self.running_top_builds -= 1
            self.measured[(str(job.test.relative_to(ROOT)), "build")] = cpu
            self.spent["build"] += cpu
            self.spent["top build"] += cpu if job.top else 0.0
            for test in job.tests:
                self.results[test]["build"] = (ok, binary, log_path)
            for run in job.waiting:
                if ok:
                    run.ready = True
                else:
                    self.pending.remove(run)
                    self.results[run.test]["done"][run.seed] = (False, 0.0, 0.0)
            for test in job.tests:
                self.finish_test(test)

            # Stop on a failed build too, or a planted fault that breaks the build goes on to
            # build every other test of its row
            if not ok and self.opts.stop_on_fail and any(
                    str(test.relative_to(ROOT)) not in self.known for test in job.tests):
                self.stopped = True
            self.lock.notify_all()

    def do_run(self, job):
        _, binary, _ = self.results[job.test]["build"]
        args = [str(binary), f"+verilator+seed+{job.seed}", "+verilator+rand+reset+2",
                f"+seed={job.seed}"]
        args += read_list(job.test / "plusargs")
        covered = self.covered(job.test)
        if covered:
            cov = ROOT / "build" / "coverage" / "data"
            cov.mkdir(parents=True, exist_ok=True)
            name = f"{job.test.parent.name}_{job.test.name}_{job.seed}.dat"
            (cov / name).unlink(missing_ok=True)
            (cov.parent / "failed" / name).unlink(missing_ok=True)
            args.append(f"+verilator+coverage+file+{cov / name}")
        log_path = BUILD / "seeds" / f"{job.test.name}_{job.seed}.log"
        log_path.parent.mkdir(parents=True, exist_ok=True)
        with open(log_path, "wb") as log:
            code, wall, cpu = execute(args, log, self.opts.timeout, self.env)
        text = log_path.read_text(errors="replace")
        ok = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text

        # Keep the coverage of passing seeds only
        if covered and not ok and (cov / name).exists():
            failed = ROOT / "build" / "coverage" / "failed"
            failed.mkdir(parents=True, exist_ok=True)
            (cov / name).replace(failed / name)
        if self.opts.verbose:
            print(f"seed {job.seed:5s} {job.test.relative_to(ROOT)} "
                  f"({'pass' if ok else 'fail'}, {wall:.0f} s)", flush=True)
        with self.lock:
            self.measured[(str(job.test.relative_to(ROOT)), f"seed {job.seed}")] = cpu
            self.spent["seed"] += cpu
            self.spent["top seed"] += cpu if job.test.parent.name == "top" else 0.0
            self.results[job.test]["done"][job.seed] = (ok, wall, cpu)
            if code is None:
                self.results[job.test]["timed_out"].append(job.seed)
            self.finish_test(job.test)

            # Go on after a time-out, because a wall-clock limit says nothing about the design
            # and a later test can still fail on it
            rel = str(job.test.relative_to(ROOT))
            if not ok and code is not None and self.opts.stop_on_fail and rel not in self.known:
                self.stopped = True
            self.lock.notify_all()

    def finish_test(self, test):
        """Report a test once its build and every seed have finished."""
        state = self.results[test]
        if state.get("reported") or len(state["done"]) < len(state["seeds"]):
            return
        state["reported"] = True
        built, _, build_log = state["build"]
        log_path = BUILD / f"{test.name}.log"
        with open(log_path, "w") as log:
            log.write(build_log.read_text(errors="replace") if build_log.exists() else "")
            for seed in state["seeds"]:
                seed_log = BUILD / "seeds" / f"{test.name}_{seed}.log"
                if seed_log.exists():
                    log.write(f"==== seed {seed}\n" + seed_log.read_text(errors="replace"))
        results = [state["done"][s][0] for s in state["seeds"]]
        cpu = sum(state["done"][s][2] for s in state["seeds"])
        rel = str(test.relative_to(ROOT))
        good = built and all(results)
        tag = "PASS" if good else ("KNOWN-FAIL" if rel in self.known else "FAIL")
        what = "build" if not built else f"{sum(results)}/{len(results)} seeds"

        # Tell a wall-clock time-out from a failure, because only the testbench's own cycle
        # watchdog judges the design
        timed_out = state["timed_out"]
        if tag == "FAIL" and built and timed_out and all(
                state["done"][s][0] or s in timed_out for s in state["seeds"]):
            tag = "TIMEOUT"
            what += f", seed {' '.join(timed_out)} stopped after {self.opts.timeout} s"

        # Flag a listed failure that now passes, so that it can be taken off the list
        if good and rel in self.known:
            tag = "PASS (listed)"

        # Judge a build-only test by its build alone, because a listed failure may build well
        if self.opts.build_only:
            tag = "BUILT" if built else "FAIL"
            what = "build only"
        state["tag"] = tag
        print(f"{tag:10s} {rel} ({what}, {cpu:.0f} CPU s)", flush=True)
        if tag == "PASS (listed)":
            print(f"           {rel} passes, so take it off dv/known_failures.txt", flush=True)
        if tag in ("FAIL", "TIMEOUT"):
            print(f"           log: {log_path.relative_to(ROOT)}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pattern", nargs="?", default="")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=min(6, len(os.sched_getaffinity(0))),
                        help="jobs at a time, by default one per usable core up to 6")
    parser.add_argument("--top-builds", type=int, default=1,
                        help="top-level builds at a time, each takes 2 to 4 GB")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--coverage-tests", default="",
                        help="with --coverage, build only the tests that match with coverage")
    parser.add_argument("--stop-on-fail", action="store_true")
    parser.add_argument("--first", default="",
                        help="build and run the tests that match this pattern before the others")
    parser.add_argument("--no-cache", action="store_true")
    parser.add_argument("--record-costs", action="store_true")
    parser.add_argument("--build-only", action="store_true",
                        help="build the binaries of the selected tests and run no seed")
    parser.add_argument("--binary", action="store_true",
                        help="print the binary path of each selected test")
    parser.add_argument("--verbose", action="store_true")
    opts = parser.parse_args()
    tests = discover(opts.pattern)
    if opts.binary:
        for test in tests:
            covered = opts.coverage and re.search(opts.coverage_tests, str(test.relative_to(ROOT)))
            print(BUILD / f"*_{build_key(test, bool(covered))}" / "sim")
        return 0
    if not tests:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1
    (ROOT / "build").mkdir(exist_ok=True)

    # Start the longest jobs first
    runner = Runner(opts, tests)
    print(f"tests: {len(tests)} tests, {len(runner.builds)} builds, {opts.jobs} jobs", flush=True)
    start = time.time()
    threads = [threading.Thread(target=runner.worker) for _ in range(opts.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Count the results
    passed = failed = known = skipped = listed_passed = 0
    for test, state in runner.results.items():
        tag = state.get("tag")
        if tag in ("PASS", "BUILT"):
            passed += 1
        elif tag == "PASS (listed)":
            passed += 1
            listed_passed += 1
        elif tag == "KNOWN-FAIL":
            known += 1
        elif tag in ("FAIL", "TIMEOUT"):
            failed += 1
        elif any(not done[0] for done in state["done"].values()):
            # Report a test cut short by --stop-on-fail as failed, because one of its seeds failed
            rel = str(test.relative_to(ROOT))
            if rel in runner.known:
                known += 1
                print(f"KNOWN-FAIL {rel} (stopped after a failing seed)", flush=True)
            else:
                failed += 1
                print(f"FAIL       {rel} (stopped after a failing seed)", flush=True)
        else:
            skipped += 1
            print(f"SKIPPED    {test.relative_to(ROOT)} (after the first failure)", flush=True)
    if opts.record_costs:
        costs = load_costs()
        costs.update(runner.measured)
        save_costs(costs)

    # Give the CPU time of the builds and seeds from their rusage, and the runner's own
    spent = runner.spent
    own = resource.getrusage(resource.RUSAGE_SELF)
    print(f"tests: {time.time() - start:.0f} s wall, builds {spent['build']:.0f} CPU s (top level "
          f"{spent['top build']:.0f}), seeds {spent['seed']:.0f} CPU s (top level "
          f"{spent['top seed']:.0f}), runner {own.ru_utime + own.ru_stime:.0f} CPU s")
    if opts.build_only:
        print(f"{passed} built, {failed} failed to build")
        return 1 if failed else 0
    print(f"{known} known failures listed in dv/known_failures.txt")
    if listed_passed:
        print(f"{listed_passed} tests listed in dv/known_failures.txt passed")
    print(f"{passed} passed, {failed + skipped} failed")
    return 1 if failed or skipped else 0


if __name__ == "__main__":
    sys.exit(main())
