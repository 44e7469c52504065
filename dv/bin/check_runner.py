#!/usr/bin/env python3
"""Test runner self-check"""
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

HERE = pathlib.Path(__file__).resolve().parent
CPU_LINE = re.compile(r"^tests: \d+ s wall, builds \d+ CPU s \(top level \d+\), seeds \d+ CPU s "
                      r"\(top level \d+\), runner \d+ CPU s$", re.M)

FAKE_VERILATOR = r"""#!/bin/bash
while [ $# -gt 0 ]; do
  case "$1" in --Mdir) mdir=$2; shift;; -f) list=$2; shift;; esac
  shift
done
grep -q BAD_BUILD "$list" && { echo "%Error: planted build error"; exit 1; }
cat > "$mdir/sim" <<'SIM'
#!/bin/bash
sleep 0.1
case "$*" in *+fail*) echo "TEST FAILED"; exit 1;; *+hang*) sleep 30;; esac
echo "TEST PASSED"
SIM
chmod +x "$mdir/sim"
"""


def make_tree(root, tests, known=()):
    (root / "dv" / "bin").mkdir(parents=True)
    (root / "rtl").mkdir()
    (root / "rtl" / "crz_pkgif.f").write_text("")
    shutil.copy(HERE / "run_tests.py", root / "dv" / "bin" / "run_tests.py")
    (root / "dv" / "known_failures.txt").write_text("".join(f"{k}\n" for k in known))
    for name, lines, seeds in tests:
        test = root / "dv" / name
        test.mkdir(parents=True)
        (test / "files.f").write_text(f"{name}.sv\n" + "".join(f"{l}\n" for l in lines
                                                               if not l.startswith("+")))
        (test / "plusargs").write_text("".join(f"{l}\n" for l in lines if l.startswith("+")))
        (test / "seeds").write_text("".join(f"{s}\n" for s in seeds))


def run(root, bin_dir, args):
    cmd = [sys.executable, "dv/bin/run_tests.py", "--no-cache", *args]
    try:
        proc = subprocess.run(cmd, cwd=root, env={"PATH": str(bin_dir)}, capture_output=True,
                              text=True, timeout=60)
    except subprocess.TimeoutExpired:
        return None, "runner did not return within 60 s"
    return proc.returncode, proc.stdout + proc.stderr


def main():
    failures = 0
    with tempfile.TemporaryDirectory() as scratch:
        scratch = pathlib.Path(scratch)
        fake = scratch / "fake"
        fake.mkdir()
        (fake / "verilator").write_text(FAKE_VERILATOR)
        (fake / "verilator").chmod(0o755)
        for tool in ("bash", "cat", "chmod", "grep", "sleep"):
            (fake / tool).symlink_to(shutil.which(tool))
        no_tools = scratch / "empty"
        no_tools.mkdir()

        # Each case: name, tests, listed failures, runner options, PATH, expected code, lines
        cases = [
            ("all pass", [("unit/a", [], [1, 2]), ("unit/b", [], [1])], (), ["--jobs", "2"],
             fake, 0, ["PASS       dv/unit/a", "PASS       dv/unit/b", "2 passed, 0 failed"]),
            ("failing seed stops", [("unit/a", [], [1]), ("unit/b", ["+fail"], [1, 2]),
                                    ("unit/c", [], [1])], (), ["--jobs", "1", "--stop-on-fail"],
             fake, 1, ["FAIL       dv/unit/b", "SKIPPED    dv/unit/c", "1 passed, 2 failed"]),
            ("failing build stops", [("unit/a", [], [1]), ("unit/b", ["BAD_BUILD"], [1]),
                                     ("unit/c", [], [1])], (), ["--jobs", "1", "--stop-on-fail"],
             fake, 1, ["FAIL       dv/unit/b (build,", "SKIPPED    dv/unit/c"]),
            ("listed failure goes on", [("unit/a", ["+fail"], [1]), ("unit/b", [], [1])],
             ("dv/unit/a",), ["--jobs", "1", "--stop-on-fail"], fake, 0,
             ["KNOWN-FAIL dv/unit/a", "PASS       dv/unit/b", "1 passed, 0 failed"]),
            ("listed test that passes is flagged", [("unit/a", [], [1]), ("unit/b", [], [1])],
             ("dv/unit/a",), ["--jobs", "1"], fake, 0,
             ["PASS (listed) dv/unit/a", "PASS       dv/unit/b",
              "1 tests listed in dv/known_failures.txt passed", "2 passed, 0 failed"]),
            ("time-out is not a failure", [("unit/a", [], [1]), ("unit/b", ["+hang"], [1]),
                                           ("unit/c", [], [1])], (),
             ["--jobs", "1", "--stop-on-fail", "--timeout", "2"], fake, 1,
             ["PASS       dv/unit/a", "TIMEOUT    dv/unit/b", "PASS       dv/unit/c",
              "2 passed, 1 failed"]),
            ("named test runs first", [("unit/a", [], [1]), ("unit/b", ["+fail"], [1]),
                                       ("unit/c", [], [1])], (),
             ["--jobs", "1", "--stop-on-fail", "--first", "unit/b$"], fake, 1,
             ["FAIL       dv/unit/b", "SKIPPED    dv/unit/a", "SKIPPED    dv/unit/c"]),
            ("missing tool returns", [("top/x", [], [1]), ("top/y", [], [1])], (),
             ["--jobs", "2", "--top-builds", "1", "--stop-on-fail"], no_tools, 1,
             ["FAIL       dv/top/x (build,", "0 passed, 2 failed"]),
        ]
        for number, (name, tests, known, args, path, code, expected) in enumerate(cases):
            root = scratch / f"tree{number}"
            make_tree(root, tests, known)
            got, output = run(root, path, args)
            missing = [line for line in expected if line not in output]
            if not CPU_LINE.search(output):
                missing.append("tests: ... CPU s line")
            good = got == code and not missing
            print(f"runner: {name}: {'ok' if good else 'FAILED'}", flush=True)
            if not good:
                failures += 1
                print(f"  exit code {got}, expected {code}, missing {missing}")
                print("  " + output.replace("\n", "\n  "))
    print(f"runner: {len(cases) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
