#!/usr/bin/env python3
"""Expand a Verilator-style file list into absolute source paths."""
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]


def expand(path, seen):
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line or line.startswith("+") or line.startswith("--"):
            continue
        if line.startswith("-f "):
            expand(line[3:].strip(), seen)
        elif line.endswith((".sv", ".v")) and "checker" not in pathlib.Path(line).name:
            full = str(ROOT / line)
            if full not in seen:
                seen.append(full)


files = []
for arg in sys.argv[1:]:
    expand(arg, files)
print(" ".join(files))
