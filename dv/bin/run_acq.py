#!/usr/bin/env python3
"""Acquisition sweep of the read channel, one build at a time."""
import argparse
import json
import os
import pathlib
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
import threading

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT

# Corner points of the chip test, read in both builds on every seed of the sweep
CORNER_TEST = ROOT / "dv" / "top" / "rd_acq_corner_points_8"
CORNER_POINTS = next((line.split("=", 1)[1] for line in run_tests.read_list(CORNER_TEST / "plusargs")
                      if line.startswith("+gain_point=")), "")

POINTS_PER_BUILD = {"full": 45, "corners": 4, "steps": 18, "swing": 128, "gain_phase": 128,
                    "gain_phase_dense": 336, "corner_points": len(CORNER_POINTS.split(";"))}
PER_LANE_SWEEPS = ("steps", "gain_phase", "gain_phase_dense")
MODEL_SWEEPS = ("steps", "gain_phase")
PHASE_SWEEPS = ("gain_phase", "gain_phase_dense")

# Channels of the defect sweeps with their codes in the chip bench, and the kinds of a single point
DEFECT_CHANNELS = {"reference": 2, "pr4": 1, "lorentzian": 0, "narrow": 3}
POINT_KINDS = ("dropout", "asperity", "none")

# Preamble defect grid: two kinds, starts 0 to 159, gate leads 0 to 32 bits, two offsets
DEFECT_GRID = 2 * 160 * 33 * 2
DEFECT_BANDS = [(0, 30), (31, 60), (61, 90), (91, 129), (130, 159)]
DEFECT_ROW = re.compile(r"^defect row \|(.*)\|\s*(good|good, slipped|failed)\s*$")
PHASE_ROW = re.compile(r"^phase row \|(.*)$")
STATUS_LINE = re.compile(r"^sector (\d+): status seq (\d+) result (\d+) iters (\d+)/(\d+) "
                         r"corrected (\d+) erased (\d+), model seq (\d+) result (\d+) iters "
                         r"(\d+)/(\d+) corrected (\d+) erased (\d+) stopped (\d+)")
GAIN_STEP = re.compile(r"^defect gain: .*gain code (\d+) to (\d+) on the samples of gate clock "
                       r"(-?\d+)")
LOOP_TOTAL = re.compile(r"^loop codes: (\d+) clocks compared with the model, (\d+) differ")
MODEL_MISMATCH = re.compile(r"^TEST FAILED: (?!point ).*(model|expected [0-9a-f]{16})")

# Printed figures of a defect row after its point, and of the status line of its sector
ROW_FIGURES = ("phase", "gain lock", "phase lock", "jitter", "drift", "result", "LOOP_FREQ",
               "verdict")
STATUS_FIGURES = ("seq", "result", "global iterations", "local iterations", "corrected bits",
                  "erased bits")

# Sector bits of the fields that a coarse window can cover, the window's length in samples and
# the defect's length in bits
PREAMBLE_END = 159
GAP_FIELD = (192, 351)
COARSE_SAMPLES = 32
DEFECT_BITS = 128
GAIN_STEP_LAG = {8: 13, 4: 26}
POINT = re.compile(r"^point (\d+) lanes, (-?\d+) ppm, (-?\d+) dB, .*slip\s+(YES|no)")
ROW = re.compile(r"^acq row \|\s*(\d+)\s*\|\s*(-?\d+)\s*\|\s*(-?\d+)\s*\|\s*(-?[\d.]+)\s*\|"
                 r"\s*(\w+)\s*\|\s*(\w+)\s*\|\s*([\d.]+)\s*\|\s*(.+?)\s*$")
POINT_FAILURE = re.compile(r"TEST FAILED: (\d+ errors$|(point .* missed|sector \d+: "
                           r"(phase not locked|gain not locked|cycle slip|jitter)))")
STEP_ROW = re.compile(r"^step row \|(.*)\|\s*(good|good, slipped|failed)\s*$")
STEP_PAIR = re.compile(r"^step pair \|(.*)$")
SWING_ROW = re.compile(r"^swing row \|(.*)$")


def existing_binary(test):
    """The corner test's binary as run_tests.py left it, without rebuilding."""
    key = run_tests.build_key(test, False)
    binaries = sorted(run_tests.BUILD.glob(f"*_{key}/sim"))
    if not binaries:
        return False, run_tests.BUILD / f"{test.name}_{key}" / "sim"
    return True, binaries[0]


def build_binary(test, log):
    """Build the corner test's binary through run_tests.py without running its seeds."""
    pattern = f"{test.relative_to(ROOT)}$"
    done = subprocess.run([sys.executable, str(ROOT / "dv" / "bin" / "run_tests.py"), pattern,
                           "--jobs", "1", "--build-only"], cwd=ROOT, stdout=log,
                          stderr=subprocess.STDOUT)
    if done.returncode != 0:
        return False, run_tests.BUILD / f"{test.name}_{run_tests.build_key(test, False)}" / "sim"
    return existing_binary(test)


def sweep_build(lanes, sweep, seed, max_clocks, reuse):
    test = ROOT / "dv" / "top" / f"rd_acq_corners_{lanes}"
    log_path = ROOT / "build" / f"acq_{lanes}.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)

    # Build the corner test's binary, or take it as it is
    with open(log_path, "w") as log:
        if reuse:
            print(f"acq: reusing the binary of crz_rdc{lanes}", flush=True)
            ok, binary = existing_binary(test)
        else:
            print(f"acq: building crz_rdc{lanes}", flush=True)
            ok, binary = build_binary(test, log)
    if not ok:
        what = "no binary to reuse" if reuse else "build failed"
        print(f"acq: crz_rdc{lanes}: {what} (see {log_path.relative_to(ROOT)})", flush=True)
        return None, [f"crz_rdc{lanes}: {what}"]

    # Run the sweep and echo each point as it finishes
    print(f"acq: {sweep} sweep of crz_rdc{lanes}", flush=True)
    args = [str(binary), f"+verilator+seed+{seed}", f"+seed={seed}", "+scenario=acquisition",
            f"+sweep={sweep}", f"+max_clocks={max_clocks}"]
    return run_sweep(args, f"crz_rdc{lanes}", sweep, lanes, log_path)


def run_sweep(args, label, sweep, lanes, log_path):
    """Run one sweep binary, echo its points and collect its rows and slips."""
    rows = []
    slips = []
    steps = []
    pairs = []
    swings = []
    problems = []
    passed = False
    with open(log_path, "a") as log:
        proc = subprocess.Popen(args, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        for line in proc.stdout:
            log.write(line)
            line = line.rstrip("\n")
            if line.startswith(("point ", "acquisition:", "gain steps:", "gain swing:",
                                "gain phases:", "swing row")):
                print(f"  {line}", flush=True)
            match = SWING_ROW.match(line) or PHASE_ROW.match(line)
            if match:
                swings.append([field.strip() for field in match.group(1).split("|")])
            match = ROW.match(line)
            if match:
                rows.append(match.groups())
            match = STEP_ROW.match(line)
            if match:
                steps.append(match.groups())
            match = STEP_PAIR.match(line)
            if match:
                pairs.append([field.strip() for field in match.group(1).split("|")])
            match = POINT.match(line)
            if match:
                slips.append(match.groups())
            if line == "TEST PASSED":
                passed = True
            if line.startswith("TEST FAILED"):
                problems.append(f"{label}: {line}")
        proc.wait()
    if proc.returncode not in (0, 1) or (proc.returncode == 1 and not problems):
        problems.append(f"{label}: exit code {proc.returncode}")
    reported = {"steps": len(steps), "swing": len(swings), "gain_phase": len(swings),
                "gain_phase_dense": len(swings), "corner_points": len(swings)}.get(sweep, len(rows))
    # the step and phase sweeps take one preamble position per lane
    expected = POINTS_PER_BUILD[sweep] * (lanes if sweep in PER_LANE_SWEEPS else 1)
    if reported != expected:
        problems.append(f"{label}: {reported} points reported, {expected} expected")
    if not passed and not problems:
        problems.append(f"{label}: no TEST PASSED line")
    return (rows, slips, swings if sweep in ("swing", "corner_points") + PHASE_SWEEPS else pairs), \
        problems


def seed_list(text):
    """Seeds given as numbers and ranges separated by commas, such as 1-20,31."""
    seeds = []
    for item in text.split(","):
        first, _, last = item.partition("-")
        seeds += range(int(first), int(last or first) + 1)
    return seeds


def corner_points(builds, seeds, max_clocks, reuse):
    """The points of rd_acq_corner_points in every build and seed, on the design."""
    rows = []
    problems = []
    if not CORNER_POINTS:
        builds = []
        problems.append(f"no +gain_point in {(CORNER_TEST / 'plusargs').relative_to(ROOT)}")
    for lanes in builds:
        test = ROOT / "dv" / "top" / f"rd_acq_corners_{lanes}"
        log_path = ROOT / "build" / f"acq_corner_points_{lanes}.log"
        log_path.parent.mkdir(parents=True, exist_ok=True)

        # Build the shared chip binary, or take it as it is
        with open(log_path, "w") as log:
            print(f"acq: {'reusing' if reuse else 'building'} the binary of crz_rdc{lanes}",
                  flush=True)
            ok, binary = existing_binary(test) if reuse else build_binary(test, log)
        if not ok:
            problems.append(f"crz_rdc{lanes}: no binary (see {log_path.relative_to(ROOT)})")
            continue

        # Read every point on each seed, in the order of the list
        for seed in seeds:
            print(f"acq: corner points of crz_rdc{lanes}, seed {seed}", flush=True)
            args = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
                    f"+seed={seed}", "+scenario=gain_phase", "+model_write",
                    f"+gain_point={CORNER_POINTS}", f"+max_clocks={max_clocks}"]
            result, run_problems = run_sweep(args, f"crz_rdc{lanes} seed {seed}",
                                             "corner_points", lanes, log_path)
            rows += [[str(seed)] + row for row in result[2]]

            # Keep the failures that no point row accounts for, such as a decode or model mismatch
            problems += [problem for problem in run_problems if not POINT_FAILURE.search(problem)]

    # Print every point, then count the points that meet the lock criterion
    lines = ["| Seed | Channel | Lanes | Offset (ppm) | Gain error (dB) | Initial phase (T) | "
             "Gate lead (bits) | Gain error at the lock samples (dB) | Phase error (T) | "
             "Jitter (% T RMS) | Verdict |",
             "|---|---|---|---|---|---|---|---|---|---|---|"]
    passed = failed = 0
    for seed, channel, lanes, ppm, gain, phase, lead, _gap, error, _gain_lock, phase_error, \
            _phase_lock, jitter, verdict in rows:
        lines.append(f"| {seed} | {channel} | {lanes} | {ppm} | {gain} | {phase} | {lead} | "
                     f"{error} | {phase_error} | {jitter} | {verdict} |")
        passed += verdict == "locked"
        failed += verdict != "locked"
    for line in lines:
        print(line)
    for problem in problems:
        print(f"acq: {problem}")
    failed += len(problems)
    print(f"acq: {passed} passed, {failed} failed")
    return 1 if failed else 0


def build_model(log_path, name):
    """Compile a model sweep with the read model files that the tests compile."""
    out = ROOT / "build" / "acq_model" / name
    out.parent.mkdir(parents=True, exist_ok=True)
    root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                          text=True).stdout.strip()
    sources = [f"dv/model/{name}.c", "dv/model/read_closed.c"]
    sources += run_tests.read_list(ROOT / "dv/model/read_model.f")
    cmd = (["gcc", "-O2", f"-I{root}/include/vltstd", "-ffunction-sections",
            "-Wl,--gc-sections"] + sources + ["-lm", "-o", str(out)])
    with open(log_path, "w") as log:
        ok = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode == 0
    return ok and os.access(out, os.X_OK), out


def build_step(label, name, what):
    """Build a model program for a sweep, or print the failure as the sweep's count."""
    log_path = ROOT / "build" / f"{label}_build.log"
    print(f"{label}: building {what}", flush=True)
    ok, binary = build_model(log_path, name)
    if not ok:
        print(f"{label}: build failed (see {log_path.relative_to(ROOT)})")
        print(f"{label}: 0 passed, 1 failed")
    return binary if ok else None


def run_case(binary, args, log, row_prefix, summary):
    """Run one case of a model sweep and return its exit code, rows and last summary line."""
    done = subprocess.run([str(binary), *map(str, args)], cwd=ROOT, capture_output=True,
                          text=True)
    log.write(done.stdout)
    lines = done.stdout.splitlines()
    totals = [line for line in lines if re.match(summary, line)]
    return (done.returncode, [line for line in lines if line.startswith(row_prefix)],
            totals[-1] if totals else None)


def slices(builds, values, sectors, chunk):
    """Cut the sectors of every build and value into slices of at most chunk sectors."""
    return [(lanes, value, first, min(chunk, sectors - first))
            for lanes in (int(b) for b in builds.split(","))
            for value in values
            for first in range(0, sectors, chunk)]


def run_slices(run_chunk, binary, work, extra, jobs, log):
    """Run the slices jobs at a time and yield each result in order, with its output logged."""
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_chunk, binary, *piece, *extra) for piece in work]
        for index, future in enumerate(futures):
            result = future.result()
            log.write(result[-1])
            yield index, result


def finish(label, log_path, passed, failed):
    print(f"{label}: rows of every sector in {log_path.relative_to(ROOT)}")
    print(f"{label}: {passed} passed, {failed} failed")
    return 1 if failed else 0


def sweep_model(lanes, sweep, seed, binary):
    log_path = ROOT / "build" / f"acq_model_{lanes}.log"
    log_path.write_text("")
    print(f"acq: {sweep} sweep of the read model at {lanes} lanes", flush=True)
    return run_sweep([str(binary), str(lanes), sweep, str(seed)], f"model {lanes} lanes", sweep,
                     lanes, log_path)


def point_fields(spec):
    """The model's arguments of a point given as kind,start,lead,ppm,phase,channel[,gain dB]."""
    fields = spec.split(",")
    try:
        int(fields[1]), int(fields[2]), float(fields[3]), float(fields[4])
        if len(fields) == 7:
            float(fields[6])
    except (IndexError, ValueError):
        return None
    if len(fields) not in (6, 7) or fields[0] not in POINT_KINDS or \
            fields[5] not in DEFECT_CHANNELS:
        return None
    return fields


def point_model(spec, builds, seed):
    """One point on the read model in each build, with the trace of its acquisition."""
    label = "acq_point"
    fields = point_fields(spec)
    if not fields:
        print(f"{label}: cannot read the point {spec!r}, give kind,start,lead,ppm,phase,channel "
              f"with an optional gain error in dB (kinds {', '.join(POINT_KINDS)}, channels "
              f"{', '.join(DEFECT_CHANNELS)})")
        print(f"{label}: 0 passed, 1 failed")
        return 1
    binary = build_step(label, "read_acq_sweep", "the model sweep")
    if not binary:
        return 1

    # Read the point in each build and echo all but the per-clock trace
    log_path = ROOT / "build" / f"{label}.log"
    passed = failed = 0
    with open(log_path, "w") as log:
        for lanes in builds:
            print(f"{label}: {lanes} lanes, point {','.join(fields)}, seed {seed}", flush=True)
            done = subprocess.run([str(binary), str(lanes), "point", str(seed), *fields], cwd=ROOT,
                                  capture_output=True, text=True)
            log.write(done.stdout + done.stderr)
            lines = done.stdout.splitlines()
            for line in lines:
                if not line.startswith("trace:"):
                    print(f"  {line}", flush=True)
            if done.returncode == 0 and "TEST PASSED" in lines:
                passed += 1
            else:
                failed += 1
                if done.returncode not in (0, 1):
                    print(f"{label}: {lanes} lanes: exit code {done.returncode}", flush=True)
    print(f"{label}: per-clock trace in {log_path.relative_to(ROOT)}")
    print(f"{label}: {passed} passed, {failed} failed")
    return 1 if failed else 0


def phase_sweep(points, repeats, lead):
    """Noise-free phase sweep of the estimator, then the closed acquisition with noise."""
    log_path = ROOT / "build" / "acq_phase.log"
    binary = build_step("acq_phase", "read_acq_phase", "the phase sweep")
    if not binary:
        return 1

    # Echo everything but the per-sector rows, which stay in the log
    passed = False
    with open(log_path, "w") as log:
        proc = subprocess.Popen([str(binary), str(points), str(repeats), str(lead)], cwd=ROOT,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        for line in proc.stdout:
            log.write(line)
            if not line.startswith("loop row"):
                print(line.rstrip("\n"), flush=True)
            passed |= line.strip() == "TEST PASSED"
        proc.wait()
    failed = proc.returncode != 0 or not passed
    return finish("acq_phase", log_path, int(not failed), int(failed))


K_RUN_CASES = [(8, -1000, "k", 23), (8, 1000, "k", 23), (8, -1000, "k", 300),
               (8, -1000, "random", 23), (4, -1000, "k", 23), (4, 1000, "k", 23),
               (4, -1000, "random", 23)]


def k_run_sweep(sectors, seed):
    """Jitter of cold-started sectors whose data field repeats the longest k run."""
    log_path = ROOT / "build" / "acq_k_run.log"
    binary = build_step("acq_k_run", "read_k_run", "the k-run reads")
    if not binary:
        return 1

    # Run each case and judge every sector of it against the jitter target
    passed = failed = 0
    with open(log_path, "w") as log:
        for lanes, ppm, data, snr in K_RUN_CASES:
            code, rows, total = run_case(binary, [lanes, ppm, data, snr, 1, 6, sectors, seed], log,
                                         "k run row", "k run: ")
            jitters = [re.search(r"jitter ([\d.]+) ", row) for row in rows]
            # a sector without a jitter figure counts as one over the target
            over = sum(not j or not float(j.group(1)) < 3.0 for j in jitters)
            print(total or f"acq_k_run: {lanes} lanes {ppm} ppm: no summary", flush=True)
            if code != 0 or len(rows) != sectors or over:
                failed += 1
                print(f"acq_k_run: {lanes} lanes, {ppm:+d} ppm, {data} data, {snr} dB: {over} of "
                      f"{len(rows)} sectors at or over 3 % T RMS", flush=True)
            else:
                passed += 1
    return finish("acq_k_run", log_path, passed, failed)


def gain_settle(sectors, seed):
    """Gain code over back-to-back sectors against its zero-forcing level, LMS on and off."""
    log_path = ROOT / "build" / "gain_settle.log"
    binary = build_step("gain_settle", "read_gain_settle", "the back-to-back reads")
    if not binary:
        return 1

    # Run each build with the LMS on and off and judge the drift as lms_long_run does
    passed = failed = 0
    with open(log_path, "w") as log:
        for lanes in (8, 4):
            for lms in (1, 0):
                code, rows, total = run_case(binary, [lanes, sectors, seed, lms], log,
                                             "settle row", "gain settle: .*worst")
                print(total or f"gain_settle: {lanes} lanes: no summary", flush=True)
                over = re.search(r"(\d+) over", total) if total else None
                if code != 0 or len(rows) != sectors or not over or int(over.group(1)):
                    failed += 1
                    print(f"gain_settle: {lanes} lanes, LMS {'on' if lms else 'off'}: failed",
                          flush=True)
                else:
                    passed += 1
    return finish("gain_settle", log_path, passed, failed)


def defect_band(start):
    return next(f"{low} to {high}" for low, high in DEFECT_BANDS if low <= start <= high)


def defect_run(args, what, log, lock):
    """Run one part of a defect sweep, echo its missed points and return its rows and verdict.

    Each row carries what the design run printed about its point besides the row: the status
    line of its sector with the lockstep model's status, the bench's lines on a difference from
    that model, and the gain step that places its coarse window.
    """
    rows = []
    extras = []
    pending = []
    loop = None
    verdict = False
    proc = subprocess.Popen(args, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    for line in proc.stdout:
        line = line.rstrip("\n")
        with lock:
            log.write(line + "\n")

        # Gather the lines of a point until its row, and its gain step after it
        match = STATUS_LINE.match(line)
        if match:
            pending.append(("status", [int(value) for value in match.groups()]))
        elif MODEL_MISMATCH.match(line):
            pending.append(("mismatch", line))
        match = GAIN_STEP.match(line)
        if match and extras:
            extras[-1]["gain"] = [int(value) for value in match.groups()]
        match = LOOP_TOTAL.match(line)
        if match:
            loop = [int(value) for value in match.groups()]

        match = DEFECT_ROW.match(line)
        if match:
            fields = [f.strip() for f in match.group(1).split("|")] + [match.group(2)]
            rows.append(fields)
            statuses = [value for kind, value in pending if kind == "status"]
            extras.append({"status": statuses[-1] if statuses else None,
                           "mismatch": [value for kind, value in pending if kind == "mismatch"],
                           "gain": None})
            pending = []
            if fields[12] != "good" or not float(fields[8]) < 3.0:
                with lock:
                    print(f"  missed: {line}", flush=True)
            if len(rows) % 500 == 0:
                with lock:
                    print(f"  {what}: {len(rows)} points read", flush=True)
        elif line.startswith("preamble defects:"):
            with lock:
                print(f"  {what}: {line}", flush=True)
        verdict |= line == "TEST PASSED"
    proc.wait()
    tail = {"loop": loop, "mismatch": [value for kind, value in pending if kind == "mismatch"]}
    return rows, verdict, proc.returncode, extras, tail


def defect_log(label, model, lanes, channel):
    """Log of one build and channel of a defect sweep."""
    name = f"{channel}_" if channel != "reference" else ""
    return ROOT / "build" / f"{label}_{'model_' if model else ''}{name}{lanes}.log"


def defect_figures(model, lanes, channel):
    """Figures of every point of one side, build and channel, for the comparison."""
    side = "model" if model else "design"
    return ROOT / "build" / f"acq_defect_figures_{side}_{channel}_{lanes}.json"


def defect_sweep(builds, seeds, stride, model, max_clocks, reuse, jobs, channels=("reference",)):
    """128-bit defects over the preamble, on the design or on the read model."""
    label = "acq_defect"
    binary = None
    if model:
        binary = build_step(label, "read_acq_sweep", "the model sweep")
        if not binary:
            return 1

    # Share the points of the stride out among the jobs
    expected = (DEFECT_GRID + stride - 1) // stride
    jobs = min(jobs, expected)
    passed = failed = 0
    groups = {}
    bands = {}
    for lanes in builds:
        log_path = defect_log(label, model, lanes, "reference")
        for channel in channels:
            defect_log(label, model, lanes, channel).write_text("")
            defect_figures(model, lanes, channel).write_text(
                json.dumps({"stride": stride, "jobs": jobs}) + "\n")

        # Build the shared chip binary, or take it as it is
        if not model:
            test = ROOT / "dv" / "top" / f"rd_preamble_defect_{lanes}"
            with open(log_path, "a") as log:
                print(f"{label}: {'reusing' if reuse else 'building'} the binary of "
                      f"crz_rdc{lanes}", flush=True)
                ok, binary = existing_binary(test) if reuse else build_binary(test, log)
            if not ok:
                print(f"{label}: crz_rdc{lanes}: no binary (see {log_path.relative_to(ROOT)})")
                failed += len(seeds)
                continue

        for channel, seed in [(channel, seed) for channel in channels for seed in seeds]:
            what = f"{'model ' if model else 'crz_rdc'}{lanes}{' lanes' if model else ''}, seed {seed}"
            if channel != "reference":
                what += f", {channel} channel"
            commands = []
            for part in range(jobs):
                if model:
                    commands.append([str(binary), str(lanes), "defect", str(seed), "-1",
                                     str(stride), str(part), str(jobs)]
                                    + ([channel] if channel != "reference" else []))
                else:
                    # allow 25,000 clocks a point, about twice what a 4-lane point takes
                    clocks = max(max_clocks, 25000 * ((expected + jobs - 1) // jobs) + 100000)
                    commands.append([str(binary), f"+verilator+seed+{seed}", f"+seed={seed}",
                                     "+scenario=preamble_defect", "+sweep=full",
                                     f"+defect_stride={stride}", f"+defect_part={part}",
                                     f"+defect_parts={jobs}",
                                     f"+defect_channel={DEFECT_CHANNELS[channel]}",
                                     "+model_write",
                                     f"+max_clocks={clocks}"])
            print(f"{label}: {what}, {expected} points in {len(commands)} jobs", flush=True)

            # Run the parts side by side and keep every row
            lock = threading.Lock()
            results = [None] * len(commands)
            with open(defect_log(label, model, lanes, channel), "a") as log:
                def run(n):
                    results[n] = defect_run(commands[n], f"{what}, part {n + 1}", log, lock)
                threads = [threading.Thread(target=run, args=(n,)) for n in range(len(commands))]
                for thread in threads:
                    thread.start()
                for thread in threads:
                    thread.join()
            rows = [row for part in results for row in part[0]]

            # Keep the figures of every point and the run totals for the comparison
            with open(defect_figures(model, lanes, channel), "a") as figures:
                for number, part in enumerate(results):
                    for fields, extra in zip(part[0], part[3]):
                        figures.write(json.dumps({"seed": seed, "part": number, "row": fields,
                                                  **extra}) + "\n")
                    figures.write(json.dumps({"seed": seed, "part": number, "code": part[2],
                                              "passed": part[1], **part[4]}) + "\n")
            for fields in rows:
                start = int(fields[2])
                good = fields[12] == "good" and float(fields[8]) < 3.0
                entry = groups.setdefault((channel, int(fields[0]), fields[1], int(fields[4])),
                                          [0, 0, 0, 0.0])
                entry[0] += 1
                entry[1] += good
                entry[2] += fields[12] == "good, slipped"
                entry[3] = max(entry[3], float(fields[8]))
                band = bands.setdefault((channel, int(fields[0]), fields[1], defect_band(start)),
                                        [0, 0, 0, 0, 0, 0, 0.0])
                band[0] += 1
                band[1] += good
                band[2] += not good and int(fields[4]) < 0
                band[3] += not good and int(fields[4]) > 0
                band[4] += fields[12] == "good, slipped"
                band[5] += fields[10] != "GOOD"
                band[6] = max(band[6], float(fields[8]))
            verdict = all(part[1] and part[2] == 0 for part in results)
            if verdict and len(rows) == expected:
                passed += 1
            else:
                failed += 1
                codes = ", ".join(str(part[2]) for part in results)
                print(f"{label}: {what}: {len(rows)} of {expected} points reported, "
                      f"{'TEST PASSED in every part' if verdict else 'exit codes ' + codes}",
                      flush=True)

    # Print the tables of each channel, headed by its name when another channel was read
    order = [f"{low} to {high}" for low, high in DEFECT_BANDS]
    for channel in channels:
        if channels != ("reference",):
            print(f"{label}: {channel} channel, rows in "
                  f"{defect_log(label, model, '<lanes>', channel).relative_to(ROOT)}")
            print()
        print("| Lanes | Defect | Offset (ppm) | Points | Good, no slip, under 3 % T | Slipped | "
              "Worst jitter (% T RMS) |")
        print("|---|---|---|---|---|---|---|")
        for (_channel, lanes, kind, ppm), (count, good, slipped, worst) in sorted(
                (item for item in groups.items() if item[0][0] == channel),
                key=lambda item: (-item[0][1], item[0][2], item[0][3])):
            print(f"| {lanes} | {kind} | {ppm:+d} | {count} | {good} | {slipped} | {worst:.2f} |")
        print()
        print("| Lanes | Defect | Start (preamble bit) | Points | Good, no slip, under 3 % T | "
              "Missed at -1000 ppm | Missed at +1000 ppm | Slipped | Not GOOD | "
              "Worst jitter (% T RMS) |")
        print("|---|---|---|---|---|---|---|---|---|---|")
        for (_channel, lanes, kind, band), (count, good, minus, plus, slipped, bad, worst) in sorted(
                (item for item in bands.items() if item[0][0] == channel),
                key=lambda item: (-item[0][1], item[0][2], order.index(item[0][3]))):
            print(f"| {lanes} | {kind} | {band} | {count} | {good} | {minus} | {plus} | "
                  f"{slipped} | {bad} | {worst:.2f} |")
        if channel != channels[-1]:
            print()
    return finish(label, defect_log(label, model, "<lanes>",
                                    channels[0] if len(channels) == 1 else "<channel>"),
                  passed, failed)


def load_figures(model, lanes, channel):
    """Points and run totals of one side, or None when that sweep left no figures."""
    path = defect_figures(model, lanes, channel)
    if not path.exists():
        return None
    lines = [json.loads(line) for line in path.read_text().splitlines() if line.strip()]
    if not lines or "stride" not in lines[0]:
        return None
    points = {}
    runs = []
    for entry in lines[1:]:
        if "row" in entry:
            row = entry["row"]
            points[(entry["seed"], row[1], int(row[2]), int(row[3]), int(float(row[4])))] = entry
        else:
            runs.append(entry)
    return {"stride": lines[0]["stride"], "points": points, "runs": runs}


def same_figure(model_value, design_value):
    """Printed figures match when their text does, or their numbers do (so -0.00 is 0.00)."""
    if model_value == design_value:
        return True
    try:
        return float(model_value) == float(design_value)
    except (TypeError, ValueError):
        return False


def handover(lanes, key, sector):
    seed, kind, start, lead, ppm = key
    return (f"build {lanes}, {kind}, start {start}, lead {lead}, {ppm:+d} ppm, seed {seed}, "
            f"sector {sector}")


def coarse_window(lanes, lead, gain):
    """Sector bits of the coarse window from the gain step on the samples, when it stepped.

    A gain load equal to the starting code leaves no step, and the first step is then a later
    tracking one, so a window placed past the gap field is not taken.
    """
    if not gain or gain[2] < 0:
        return None
    end = gain[2] - GAIN_STEP_LAG[lanes]
    last = (end + 1) * lanes - 1 - lead
    return (last - COARSE_SAMPLES + 1, last) if last <= GAP_FIELD[1] else None


def miss_cause(lanes, key, entry):
    """Why a point misses, as its printed figures show it."""
    row = entry["row"]
    window = coarse_window(lanes, key[3], entry.get("gain"))
    if window and window[0] > PREAMBLE_END and window[1] >= GAP_FIELD[0]:
        return "coarse window on the gap field", window
    if row[6] != "yes":
        return "gain load", window
    if row[7] != "yes":
        return "lock", window
    return "locked, missed in the data field", window


def window_note(key, window):
    """Where the coarse window lies against the defect of the point."""
    if not window:
        return ", no gain step to place the window"
    start = key[2]
    overlap = window[0] <= start + DEFECT_BITS - 1 and window[1] >= start
    return (f", window bits {window[0]} to {window[1]}"
            + (" over the defect's start" if overlap and window[0] < start else
               " inside the defect" if overlap else ""))


def defect_compare(builds, channels):
    """Check every design point against its lockstep model, and set the two sweeps side by side."""
    label = "acq_defect_compare"
    passed = failed = 0
    for lanes in builds:
        for channel in channels:
            what = f"crz_rdc{lanes}, {channel} channel"
            design = load_figures(False, lanes, channel)
            model = load_figures(True, lanes, channel)
            if design is None or model is None:
                missing = " and ".join(name for name, side in (("make acq_defect", design),
                                                               ("make acq_defect_model", model))
                                       if side is None)
                print(f"{label}: {what}: no figures of {missing}, run it with the same "
                      "ACQ_DEFECT_ARGS first")
                failed += 1
                continue
            if design["stride"] != model["stride"]:
                print(f"{label}: {what}: stride {design['stride']} on the design and "
                      f"{model['stride']} on the model, so the points differ")
                failed += 1
                continue
            differences = 0
            apart = 0
            stimulus = 0

            # Compare every design point with the lockstep model that read its samples
            print(f"{label}: {what}: {len(design['points'])} design points against the lockstep "
                  "model", flush=True)
            for key, entry in sorted(design["points"].items()):
                status = entry["status"]
                if status is None:
                    print(f"  lockstep: {handover(lanes, key, '?')}, status line: model none, "
                          "design none")
                    differences += 1
                    continue
                # A pass cut at its stop time is matched by the bench over layer counts, and
                # only its lines tell a difference then
                for name, design_value, model_value in zip(STATUS_FIGURES, status[1:7],
                                                           status[7:13]):
                    if len(status) > 13 and status[13]:
                        break
                    if design_value != model_value:
                        print(f"  lockstep: {handover(lanes, key, status[0])}, {name}: model "
                              f"{model_value}, design {design_value}")
                        differences += 1
                        break
                for line in entry["mismatch"]:
                    print(f"  lockstep: {handover(lanes, key, status[0])}, {line[13:]}")
                    differences += 1
            for run in design["runs"]:
                loop = run.get("loop")
                if loop is None or loop[1] != 0:
                    print(f"  lockstep: build {lanes}, seed {run['seed']}, part {run['part'] + 1}: "
                          + ("no loop-code total" if loop is None else
                             f"{loop[1]} of {loop[0]} clocks of loop codes differ"))
                    differences += 1
                for line in run["mismatch"]:
                    print(f"  lockstep: build {lanes}, seed {run['seed']}, part "
                          f"{run['part'] + 1}, end of run, {line[13:]}")
                    differences += 1

            # Show where the two sweeps read a grid point apart. Each side draws its own sampling
            # phase and noise, so these lines are not a bit-exactness check and never fail.
            common = sorted(set(design["points"]) & set(model["points"]))
            only = len(set(design["points"]) ^ set(model["points"]))
            print(f"{label}: {what}: {len(common)} points on both sides, {only} on one side "
                  "alone", flush=True)
            for key in common:
                design_row = design["points"][key]["row"]
                model_row = model["points"][key]["row"]
                for name, model_value, design_value in zip(ROW_FIGURES, model_row[5:],
                                                           design_row[5:]):
                    if not same_figure(model_value, design_value):
                        print(f"  sweeps: {handover(lanes, key, 0)}, {name}: model {model_value}, "
                              f"design {design_value}")
                        apart += 1
                        stimulus += name == "phase"
                        break
            differences += only
            print(f"{label}: {what}: {apart} common points read apart by the two sweeps "
                  "(not counted)", flush=True)
            if stimulus:
                print(f"{label}: {what}: {stimulus} points differ first in the initial phase, "
                      "so the two sweeps read them at other sampling phases and noise")

            # List the misses of both sides by cause, with the design's coarse window
            for side, figures in (("design", design), ("model", model)):
                causes = {}
                for key, entry in sorted(figures["points"].items()):
                    row = entry["row"]
                    if row[12] == "good" and float(row[8]) < 3.0:
                        continue
                    cause, window = miss_cause(lanes, key, entry)
                    causes.setdefault(cause, []).append((key, row, window))
                total = sum(len(items) for items in causes.values())
                print(f"{label}: {what}, {side}: {total} of {len(figures['points'])} points miss "
                      "the requirement" + "".join(f", {len(items)} {cause}"
                                                  for cause, items in sorted(causes.items())))
                for cause, items in sorted(causes.items()):
                    for key, row, window in items:
                        place = window_note(key, window) if side == "design" else ""
                        print(f"  {side} miss ({cause}): {handover(lanes, key, 0)}, phase "
                              f"{row[5]}, gain lock {row[6]}, phase lock {row[7]}, jitter "
                              f"{row[8]} % T, {row[10]}, LOOP_FREQ {row[11]}, {row[12]}{place}")

            print(f"{label}: {what}: {differences} differences", flush=True)
            if differences:
                failed += 1
            else:
                passed += 1
    print(f"{label}: {passed} passed, {failed} failed")
    return 1 if failed else 0


def phase_summary(rows):
    """Gain error at the lock samples per channel, build, gain error and sampling phase."""
    groups = {}
    for channel, lanes, gain, _ppm, phase, _sample, error, gain_lock, _phase_error, \
            phase_lock, jitter, sector in rows:
        entry = groups.setdefault((channel, int(lanes), gain, float(phase)), [0, 0, 0, []])
        entry[0] += 1
        entry[1] += gain_lock == "yes"
        entry[2] += (gain_lock == "yes" and phase_lock == "yes" and sector == "good"
                     and float(jitter) < 3.0)
        entry[3].append(float(error))
    lines = ["| Channel | Lanes | Gain error (dB) | Initial phase (T) | Points | Gain locked | "
             "Locked, good, under 3 % T | Gain error at the lock samples (dB), mean | min | max |",
             "|---|---|---|---|---|---|---|---|---|---|"]
    for (channel, lanes, gain, phase), (count, gain_locked, locked, errors) in sorted(
            groups.items(), key=lambda item: (item[0][0], -item[0][1], item[0][2], item[0][3])):
        lines.append(f"| {channel} | {lanes} | {gain} | {phase:+.3f} | {count} | {gain_locked} | "
                     f"{locked} | {sum(errors) / count:+.2f} | {min(errors):+.2f} | "
                     f"{max(errors):+.2f} |")
    return lines


def corner_summary(rows):
    """Worst lock-sample phase per channel, build, gain error and offset."""
    groups = {}
    for channel, lanes, gain, ppm, phase, sample, _error, _gain_lock, phase_error, \
            phase_lock, _jitter, _sector in rows:
        entry = groups.setdefault((channel, int(lanes), gain, int(ppm)), [0, 0, None])
        entry[0] += 1
        entry[1] += phase_lock == "yes"
        if entry[2] is None or abs(float(phase_error)) > abs(float(entry[2][0])):
            entry[2] = (phase_error, phase, sample)
    lines = ["| Channel | Lanes | Gain error (dB) | Offset (ppm) | Points | Phase locked | "
             "Worst lock-sample phase (T) | Initial phase (T) | Preamble from gate sample |",
             "|---|---|---|---|---|---|---|---|---|"]
    for (channel, lanes, gain, ppm), (count, locked, (error, phase, sample)) in sorted(
            groups.items(), key=lambda item: (item[0][0], -item[0][1], item[0][2], item[0][3])):
        lines.append(f"| {channel} | {lanes} | {gain} | {ppm:+d} | {count} | {locked} | {error} | "
                     f"{phase} | {sample} |")
    return lines


def dense_summary(rows):
    """Gain error per phase, then the worst lock-sample phase per corner."""
    return phase_summary(rows) + [""] + corner_summary(rows)


def summary(result):
    """Points locked, sectors good and the jitter range per build, offset and gain error."""
    rows, slips, _pairs = result
    groups = {}
    for lanes, ppm, gain, _phase, gain_lock, phase_lock, jitter, sector in rows:
        key = (int(lanes), int(ppm), int(gain))
        entry = groups.setdefault(key, [0, 0, 0, [], 0])
        entry[0] += 1
        entry[1] += gain_lock == "yes" and phase_lock == "yes"
        entry[2] += sector.startswith("good")
        entry[3].append(float(jitter))
    for lanes, ppm, gain, slip in slips:
        groups.setdefault((int(lanes), int(ppm), int(gain)), [0, 0, 0, [0.0], 0])[4] += slip == "YES"
    lines = ["| Lanes | Offset (ppm) | Gain error (dB) | Points locked | Sectors good | "
             "Jitter (% T RMS) | Slipped |",
             "|---|---|---|---|---|---|---|"]
    for (lanes, ppm, gain), (count, locked, good, jitter, slips) in sorted(
            groups.items(), key=lambda item: (-item[0][0], item[0][1], item[0][2])):
        lines.append(f"| {lanes} | {ppm:+d} | {gain:+d} | {locked} of {count} | {good} of {count} | "
                     f"{min(jitter):.2f} to {max(jitter):.2f} | {slips} |")
    return lines


def swing_summary(swings):
    """Lock and gain error at the preamble end per channel, build, offset and gain error."""
    groups = {}
    for channel, lanes, ppm, gain, _phase, _lead, _gap, error, gain_lock, _phase_error, \
            phase_lock, _jitter, _sector in swings:
        entry = groups.setdefault((channel, int(lanes), int(ppm), gain), [0, 0, 0, []])
        entry[0] += 1
        entry[1] += gain_lock == "yes"
        entry[2] += phase_lock == "yes"
        entry[3].append(float(error))
    lines = ["| Channel | Lanes | Offset (ppm) | Gain error (dB) | Points | Gain locked | "
             "Phase locked | Gain error at the preamble end (dB), min | max |",
             "|---|---|---|---|---|---|---|---|---|"]
    for (channel, lanes, ppm, gain), (count, gain_locked, phase_locked, errors) in sorted(
            groups.items(), key=lambda item: (item[0][0], -item[0][1], item[0][2], item[0][3])):
        lines.append(f"| {channel} | {lanes} | {ppm:+d} | {gain} | {count} | {gain_locked} | "
                     f"{phase_locked} | {min(errors):+.1f} | {max(errors):+.1f} |")
    return lines


def step_summary(pairs):
    """Gain lock after a step in gain error, per build and pair of sectors."""
    lines = ["| Lanes | Before (dB) | After (dB) | Points | Settled before | Clipped in the first "
             "window (of 32) | Gain error at the preamble end (dB), mean | min | max | "
             "Points locked | Sectors good |",
             "|---|---|---|---|---|---|---|---|---|---|---|"]
    for pair in pairs:
        lines.append("| " + " | ".join(pair) + " |")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", default="8,4")
    parser.add_argument("--sweep", choices=sorted(set(POINTS_PER_BUILD) - {"gain_phase_dense"}),
                        default="full")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-clocks", type=int, default=4000000)
    parser.add_argument("--reuse", action="store_true",
                        help="run the binary already built for the corner test")
    parser.add_argument("--model", action="store_true",
                        help="sweep the C read model alone, without the design")
    parser.add_argument("--phase", action="store_true",
                        help="noise-free sweep of the estimator against the sampling phase")
    parser.add_argument("--points", type=int, default=256,
                        help="with --phase, offsets per bit period")
    parser.add_argument("--repeats", type=int, default=300,
                        help="with --phase, noisy sectors per offset bucket")
    parser.add_argument("--lead", type=int, default=4,
                        help="with --phase, clocks between the sector start and the preamble")
    parser.add_argument("--k-run", action="store_true",
                        help="jitter over the longest k run on the read model")
    parser.add_argument("--sectors", type=int, default=20,
                        help="with --k-run or --gain-settle, sectors per case")
    parser.add_argument("--gain-settle", action="store_true",
                        help="gain code against its zero-forcing level over back-to-back sectors")
    parser.add_argument("--defect", action="store_true",
                        help="128-bit defects over the start of the preamble")
    parser.add_argument("--seeds", default="1,2,3",
                        help="with --defect, the seeds to run in each build, and with --sweep "
                        "corner_points also ranges (1-20)")
    parser.add_argument("--stride", type=int, default=1,
                        help="with --defect, read every stride-th point of the grid")
    parser.add_argument("--jobs", type=int, default=1,
                        help="with --defect, runs at a time that share the grid of each seed")
    parser.add_argument("--compare", action="store_true",
                        help="with --defect, compare the figures that make acq_defect and "
                        "acq_defect_model left, point by point, and list the misses by cause")
    parser.add_argument("--channels", default="reference",
                        help="with --defect, the channels to read, from reference, pr4 (ideal PR4, "
                        "noise 0.5 codes), lorentzian (the loaded Lorentzian of the swing sweep) "
                        "and narrow (the narrow Lorentzian, PW50 2.0 T), separated by commas, or "
                        "all")
    parser.add_argument("--point", metavar="KIND,START,LEAD,PPM,PHASE,CHANNEL[,GAIN]",
                        help="with --model, read one point in each build and trace its "
                        "acquisition: dropout, asperity or none from sector bit START, the gate "
                        "LEAD bits early, the first sample PHASE T from its bit centre, a channel "
                        "of --channels and an optional gain error in dB")
    parser.add_argument("--dense-phases", action="store_true",
                        help="with --sweep gain_phase, first samples 0.40 to 0.50 T and -0.40 to "
                        "-0.49 T from the bit centre in steps of 0.01 T, and the worst "
                        "lock-sample phase per corner")
    opts = parser.parse_args()
    channels = tuple(DEFECT_CHANNELS) if opts.channels == "all" else tuple(opts.channels.split(","))
    if any(channel not in DEFECT_CHANNELS for channel in channels):
        print(f"acq: unknown channel in {opts.channels!r}, give {', '.join(DEFECT_CHANNELS)} "
              "or all")
        print("acq: 0 passed, 1 failed")
        return 1
    if channels != ("reference",) and not opts.defect:
        print("acq: --channels applies to the defect sweeps alone (make acq_defect and "
              "acq_defect_model)")
        print("acq: 0 passed, 1 failed")
        return 1
    if opts.point is not None:
        if not opts.model:
            print("acq: a point is read on the read model alone (add --model)")
            print("acq: 0 passed, 1 failed")
            return 1
        return point_model(opts.point, [int(b) for b in opts.builds.split(",")], opts.seed)
    if opts.dense_phases and opts.sweep != "gain_phase":
        print("acq: --dense-phases applies to the gain_phase sweep alone (make acq_gain_phase)")
        print("acq: 0 passed, 1 failed")
        return 1
    sweep = "gain_phase_dense" if opts.dense_phases else opts.sweep
    if opts.defect:
        # an even stride would read the grid at one offset only
        if opts.stride > 1 and opts.stride % 2 == 0:
            print(f"acq_defect: stride {opts.stride} is even and reads -1000 ppm alone, "
                  "give an odd stride")
            print("acq_defect: 0 passed, 1 failed")
            return 1
        builds = [int(b) for b in opts.builds.split(",")]
        seeds = [int(n) for n in opts.seeds.split(",")]
        if opts.compare:
            return defect_compare(builds, channels)
        return defect_sweep(builds, seeds, max(opts.stride, 1), opts.model, opts.max_clocks,
                            opts.reuse, max(opts.jobs, 1), channels)
    if opts.sweep == "corner_points":
        if opts.model:
            print("acq: the corner_points sweep runs on the design alone (drop --model)")
            print("acq: 0 passed, 1 failed")
            return 1
        return corner_points([int(b) for b in opts.builds.split(",")],
                             seed_list(opts.seeds), opts.max_clocks, opts.reuse)
    if opts.gain_settle:
        return gain_settle(opts.sectors, opts.seed)
    if opts.k_run:
        return k_run_sweep(opts.sectors, opts.seed)
    if opts.sweep in MODEL_SWEEPS and not opts.model:
        print(f"acq: the {opts.sweep} sweep runs on the read model alone (add --model)")
        print("acq: 0 passed, 1 failed")
        return 1
    if opts.phase:
        return phase_sweep(opts.points, opts.repeats, opts.lead)

    # Build the model sweep once for both builds
    model_binary = None
    if opts.model:
        model_binary = build_step("acq", "read_acq_sweep", "the model sweep")
        if not model_binary:
            return 1

    all_rows = []
    all_slips = []
    all_pairs = []
    problems = []
    passed = failed = 0
    for lanes in [int(b) for b in opts.builds.split(",")]:
        if opts.model:
            result, build_problems = sweep_model(lanes, sweep, opts.seed, model_binary)
        else:
            result, build_problems = sweep_build(lanes, opts.sweep, opts.seed, opts.max_clocks,
                                                 opts.reuse)
        if result:
            all_rows += result[0]
            all_slips += result[1]
            all_pairs += result[2]
        problems += build_problems
        if build_problems:
            failed += 1
        else:
            passed += 1

    # Print the pairs of a step or swing sweep, or the points and the summary by offset and gain
    # error
    pair_summaries = {"steps": step_summary, "swing": swing_summary, "gain_phase": phase_summary,
                      "gain_phase_dense": dense_summary}
    if sweep in pair_summaries:
        for line in pair_summaries[sweep](all_pairs):
            print(line)
        for problem in problems:
            print(f"acq: {problem}")
        print(f"acq: {passed} passed, {failed} failed")
        return 1 if failed else 0
    print("| Lanes | ppm | Gain error (dB) | Phase (T) | Gain lock | Phase lock | "
          "Jitter (% T RMS) | Sector |")
    print("|---|---|---|---|---|---|---|---|")
    for row in all_rows:
        print("| " + " | ".join(row) + " |")
    print()
    for line in summary((all_rows, all_slips, all_pairs)):
        print(line)
    for problem in problems:
        print(f"acq: {problem}")
    print(f"acq: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
