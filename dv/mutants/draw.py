#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from the units' RTL, half from control logic and half from datapath
logic, and each line gets the first operator of a fixed list that applies to it. Rows already
in the table are kept; a new draw only adds rows.
"""
import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test"]

# Unit directories, and the test that each unit's faults run against
UNIT_TESTS = {
    "control": "dv/unit/control_(apb|zones|stats)$",
    "write": "dv/unit/write_path$",
    "modcode": "dv/unit/mod_exhaustive$",
    "frontend": "dv/unit/fe_defect_8$",
    "equalizer": "dv/unit/eq_(fir|lms)_8$",
    "fdts": "dv/unit/fdts_random_8$",
    "loops": "dv/unit/loop_random_8$",
    "soft": "dv/unit/sd_live_8$",
    "format": "dv/unit/fmt_(random|gates|missed)_8$",
    "manager": "dv/unit/mgr_(basic|deadline|replay|retain)$",
    "ldpc": "dv/unit/ldpc_(decoder|app_mem)$",
    "output": "dv/unit/out_sector$",
    "top": "dv/unit/gate_qual$",
}

# Top-level wiring and the status merge are checked only by top-level tests, so they are not drawn
SKIP_FILES = {"rtl/top/crz_core.sv", "rtl/top/crz_status_merge.sv", "rtl/top/crz_rdc8.sv",
              "rtl/top/crz_rdc4.sv", "rtl/ldpc/crz_ldpc_code_pkg.sv",
              "rtl/modcode/crz_mod_count_pkg.sv"}

CONTROL_HINT = re.compile(
    r"(state|valid|ready|start|last|first|busy|count|slot|req|ack|done|stop|gate|"
    r"enable|pending|active|free|abort|index|ptr|seq|rst_n|take|grant|full|empty)")
DATA_HINT = re.compile(r"[-+*^]|<<|>>|\bmax\b|\bmin\b|sum|metric|llr|sample|data|code|crc")

# Fixed operator list, tried in order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?=\s*[^=])", None),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r">=", ">"),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"\^", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"(?<![&])&(?![&])", "|"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]


def candidate_lines(path):
    lines = path.read_text().splitlines()
    result = []
    in_checker = "checker" in path.name
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if in_checker or not stripped or stripped.startswith("//"):
            continue
        if re.match(r"^(module|endmodule|import|localparam|parameter|typedef|logic|input|output|"
                    r"genvar|for\s*\(|end|begin|else\s*begin|default|case|endcase|\)|\(|`)", stripped):
            continue
        if not re.search(r"(assign|<=|=|if \(|\?)", stripped):
            continue
        result.append((number, text))
    return result


def outside_brackets(code, position):
    depth = 0
    for char in code[:position]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        for match in re.finditer(pattern, code):
            if outside_brackets(code, match.start()):
                new_code = code[:match.start()] + replacement + code[match.end():]
                return new_code + (("//" + comment) if comment else "")
    return None


def shuffled(items, seed):
    data = "\n".join(items) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True).stdout
    pathlib.Path("/tmp/crz_shuf_source").write_bytes(source)
    out = subprocess.run(["shuf", "--random-source=/tmp/crz_shuf_source"], input=data,
                         capture_output=True, text=True, check=True).stdout
    return [l for l in out.splitlines() if l]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2026)
    opts = parser.parse_args()

    rows = []
    if TABLE.exists():
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}

    pools = {"control": [], "data": []}
    for unit in UNIT_TESTS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            rel = str(path.relative_to(ROOT))
            if rel in SKIP_FILES:
                continue
            for number, text in candidate_lines(path):
                if (rel, str(number)) in taken or mutate(text) is None:
                    continue
                if CONTROL_HINT.search(text):
                    kind = "control"
                elif DATA_HINT.search(text):
                    kind = "data"
                else:
                    continue
                pools[kind].append(f"{unit}\t{rel}\t{number}")

    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for kind in ("control", "data"):
        for entry in shuffled(pools[kind], opts.seed)[: opts.count // 2]:
            unit, rel, number = entry.split("\t")
            old = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "class": kind, "file": rel,
                         "line": number, "old": old.strip(), "new": mutate(old).strip(),
                         "test": UNIT_TESTS[unit]})
            next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"mutant table: {len(rows)} rows")


if __name__ == "__main__":
    main()
