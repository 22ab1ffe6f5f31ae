#!/usr/bin/env python3
# =============================================================================
# mutant_copy.py : one mutant applied to a renamed module copy
# =============================================================================
"""Write a copy of a mutant row's file with the row applied and its module renamed.

The copy's module takes the suffix _<id>, so that a proof can hold the
original and the mutated module side by side.

Usage: mutant_copy.py ID OUTPUT
"""

import csv
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"


def main():
    row_id, output = sys.argv[1], Path(sys.argv[2])
    rows = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    row = next((r for r in csv.DictReader(rows) if r["id"] == row_id), None)
    if row is None:
        sys.exit(f"mutant_copy: no row {row_id} in the table")
    lines = (ROOT / row["file"]).read_text().split("\n")

    # The row's own line, or the one place its text moved to
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old_text"]:
        places = [number for number, text in enumerate(lines) if text == row["old_text"]]
        if len(places) != 1:
            sys.exit(f"mutant_copy: the old text of {row_id} is not in {row['file']} once")
        index = places[0]
    lines[index] = row["new_text"]

    module = Path(row["file"]).stem
    header = re.compile(rf"^module {module}\b")
    heads = [number for number, text in enumerate(lines) if header.match(text)]
    if len(heads) != 1:
        sys.exit(f"mutant_copy: module {module} not found once in {row['file']}")
    lines[heads[0]] = header.sub(f"module {module}_{row_id}", lines[heads[0]])

    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
