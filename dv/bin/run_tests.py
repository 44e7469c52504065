#!/usr/bin/env python3
"""Build and run the self-checking simulation tests."""
import argparse
import hashlib
import threading
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "sim"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-j", "2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-DECLFILENAME",
    "-CFLAGS", "-O1",
]


def read_list(path):
    if not path.exists():
        return []
    lines = [l.split("#", 1)[0].strip() for l in path.read_text().splitlines()]
    return [l for l in lines if l]


def discover(pattern):
    tests = sorted(p.parent for p in ROOT.glob("dv/*/*/files.f"))
    return [t for t in tests if re.search(pattern, str(t.relative_to(ROOT)))]


BUILD_LOCKS = {}
BUILD_RESULTS = {}
LOCKS_GUARD = threading.Lock()


def build(test, log):
    """Build a test's binary once for every test with the same file list."""
    text = (test / "files.f").read_text()
    key = hashlib.sha1(text.encode()).hexdigest()[:12]
    with LOCKS_GUARD:
        lock = BUILD_LOCKS.setdefault(key, threading.Lock())
    with lock:
        if key in BUILD_RESULTS:
            log.write(f"reusing the build in {BUILD_RESULTS[key][1].parent}\n")
            return BUILD_RESULTS[key]
        mdir = BUILD / f"{test.name}_{key}"
        mdir.mkdir(parents=True, exist_ok=True)
        cmd = ["verilator", *VERILATOR_FLAGS, "--Mdir", str(mdir), "-o", "sim",
               "-f", str(test / "files.f")]
        result = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, timeout=3600)
        BUILD_RESULTS[key] = (result.returncode == 0, mdir / "sim")
        return BUILD_RESULTS[key]


def run(binary, test, seed, log, timeout):
    args = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+seed={seed}"]
    args += read_list(test / "plusargs")
    try:
        result = subprocess.run(args, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True)
    except subprocess.TimeoutExpired:
        log.write(f"timeout after {timeout} s\n")
        return False
    log.write(result.stdout)
    return result.returncode == 0 and "TEST PASSED" in result.stdout and "TEST FAILED" not in result.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pattern", nargs="?", default="")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=min(6, os.cpu_count() or 2))
    opts = parser.parse_args()
    known = set(read_list(ROOT / "dv" / "known_failures.txt"))
    tests = discover(opts.pattern)
    if not tests:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1
    passed = failed = known_failed = 0
    (ROOT / "build").mkdir(exist_ok=True)

    def run_test(test):
        seeds = read_list(test / "seeds") or ["1"]
        log_path = BUILD / f"{test.name}.log"
        log_path.parent.mkdir(parents=True, exist_ok=True)
        start = time.time()
        results = []
        with open(log_path, "w") as log:
            ok, binary = build(test, log)
            log.flush()
            if ok:
                for seed in seeds:
                    results.append(run(binary, test, seed, log, opts.timeout))
                    log.flush()
        return test, ok, results, time.time() - start, log_path

    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run_test, t) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, results, elapsed, log_path = future.result()
            rel = str(test.relative_to(ROOT))
            good = ok and all(results)
            tag = "PASS" if good else ("KNOWN-FAIL" if rel in known else "FAIL")
            what = "build" if not ok else f"{sum(results)}/{len(results)} seeds"
            print(f"{tag:10s} {rel} ({what}, {elapsed:.0f} s)", flush=True)
            if good:
                passed += 1
            elif rel in known:
                known_failed += 1
            else:
                failed += 1
                print(f"           log: {log_path.relative_to(ROOT)}", flush=True)
    print(f"{known_failed} known failures listed in dv/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
