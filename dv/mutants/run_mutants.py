#!/usr/bin/env python3
"""Apply each planted fault to a copy of the tree and run its test against it."""
import concurrent.futures
import csv
import pathlib
import shutil
import os
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
WORK = ROOT / "build" / "mutants"
TIMEOUT = 1200


def read_rows(name):
    path = HERE / name
    if not path.exists():
        return []
    with open(path) as handle:
        lines = [l for l in handle if not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def locate(lines, index, text):
    """Find the drawn line at its number, or else as the only line with its text."""
    if index < len(lines) and lines[index].strip() == text:
        return index
    matches = [i for i, line in enumerate(lines) if line.strip() == text]
    return matches[0] if len(matches) == 1 else None


def run_one(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv", "sw"):
        if (ROOT / part).exists():
            shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("build"))

    target = copy / row["file"]
    if not target.exists():
        return row, "line gone"
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return row, "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    try:
        result = subprocess.run(["python3", "dv/bin/run_tests.py", row["test"]], cwd=copy,
                                capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out"
    output = result.stdout
    if "(build," in output:
        return row, "does not build"
    if "no tests found" in output:
        return row, "no test"
    if result.returncode != 0 and "FAIL" in output:
        return row, "killed"
    return row, "survived"


def main():
    rows = read_rows("mutants.tsv")
    active = {l.split("#", 1)[0].strip() for l in (HERE / "active_units.txt").read_text().splitlines()}
    active.discard("")
    waived = {r["id"]: r["reason"] for r in read_rows("waivers.tsv")}
    listed = {r["id"]: r["reason"] for r in read_rows("known_survivors.tsv")}
    selected = [r for r in rows if r["unit"] in active]
    if len(sys.argv) > 1:
        selected = [r for r in selected if r["id"] in sys.argv[1:]]
    print(f"mutants: {len(selected)} of {len(rows)} rows belong to units in CI", flush=True)
    WORK.mkdir(parents=True, exist_ok=True)

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(4, (os.cpu_count() or 2) // 2))) as pool:
        for row, outcome in pool.map(run_one, selected):
            ok = outcome == "killed" or (outcome == "survived" and row["id"] in waived)
            note = f" (waived: {waived[row['id']]})" if outcome == "survived" and ok else ""
            if not ok and outcome == "survived" and row["id"] in listed:
                note = f" (known survivor: {listed[row['id']]})"
            print(f"{row['id']} {row['unit']:9s} {row['file']}:{row['line']} {outcome}{note}",
                  flush=True)
            if ok:
                passed += 1
            elif outcome == "survived" and row["id"] in listed:
                known += 1
            else:
                failed += 1
    print(f"mutants: {known} known survivors listed in dv/mutants/known_survivors.tsv")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
