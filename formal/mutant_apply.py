#!/usr/bin/env python3
"""Write the file of one mutant table row, with the row applied, to a folder."""

import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: mutant_apply.py ROW_ID OUTPUT_FOLDER")
    row_id, output = sys.argv[1], pathlib.Path(sys.argv[2])
    rows = [dict(zip(FIELDS, line.split("\t")))
            for line in TABLE.read_text().splitlines()
            if line and not line.startswith("#") and line.split("\t")[0] == row_id]
    if len(rows) != 1:
        sys.exit(f"mutant_apply: {len(rows)} rows named {row_id}")
    row = rows[0]

    # the same rule as the mutant runner: the line as drawn, else its only copy
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            sys.exit(f"mutant_apply: line of {row_id} not found in {row['file']}")
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"

    output.mkdir(parents=True, exist_ok=True)
    (output / pathlib.Path(row["file"]).name).write_text("".join(lines))


if __name__ == "__main__":
    main()
