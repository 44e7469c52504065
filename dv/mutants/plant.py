#!/usr/bin/env python3
"""Plant one row of the fault table."""
import argparse
import csv
import pathlib
import re
import sys


def read_rows(path):
    path = pathlib.Path(path)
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


def plant(text, row):
    """Return the text with the row's line replaced, or None when the line is gone."""
    lines = text.splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table")
    parser.add_argument("id")
    parser.add_argument("source")
    parser.add_argument("output")
    parser.add_argument("--module", help="rename the module declared in the file")
    args = parser.parse_args()

    # Find the row and check that it belongs to the given file
    rows = [r for r in read_rows(args.table) if r["id"] == args.id]
    if len(rows) != 1:
        print(f"plant: {args.id} is not a single row of {args.table}")
        return 1
    row = rows[0]
    source = pathlib.Path(args.source)
    if pathlib.PurePosixPath(row["file"]).name != source.name:
        print(f"plant: {args.id} belongs to {row['file']}, not {source.name}")
        return 1

    # Plant the fault
    text = plant(source.read_text(), row)
    if text is None:
        print(f"plant: {args.id} line gone from {row['file']}")
        return 1

    # Rename the module so the copy can sit beside the original
    if args.module:
        text, count = re.subn(r"^module\s+\w+", f"module {args.module}", text, count=1,
                              flags=re.MULTILINE)
        if count != 1:
            print(f"plant: no module declaration in {source.name}")
            return 1

    pathlib.Path(args.output).write_text(text)
    print(f"plant: {args.id} {row['file']}:{row['line']} planted in {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
