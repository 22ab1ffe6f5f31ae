#!/usr/bin/env python3
# =============================================================================
# check_synth.py : checks of a gatesyn run on its log and reports
# =============================================================================
"""Fails a synthesis run that misses setup, relaxed its clock, left a macro
input net on logic that reaches several macros, or merged a register copy of
the RTL.

Usage: check_synth.py RUN_DIR COPIES_LIST UNIT RTL_DIR
UNIT is "full" for the whole design or the name of one unit.
Exit 0 when every check passes, 1 when one fails, 2 when an input cannot be
read or parsed.
"""

import math
import re
import sys
from collections import Counter
from pathlib import Path

MACRO_HEADER = ["net", "driver", "cell", "kind", "macros", "pins", "fanout", "load_ff",
                "pin_names"]

# A logic cell of the smallest drive may reach the input pins of this many
# macros. The replay index write data, one full-adder cell of drive 1 on 16
# macros (87 fF), took about 2,700 ps; four pins of the register file are
# about 22 fF.
SMALL_DRIVE_MACROS = 4
DRIVE = re.compile(r"x(\d+)(?:p(\d+))?_")
DRIVER_KINDS = {"register", "buffer", "inverter", "tie", "port", "macro", "logic"}
FATES = {"kept", "merged", "copied", "removed", "moved", "made", "unknown"}


class Unreadable(Exception):
    pass


def read_lines(path):
    try:
        return Path(path).read_text().splitlines()
    except OSError as error:
        raise Unreadable(f"{path}: {error.strerror}") from error


# =============================================================================
# Setup slack
# =============================================================================

def summary_figure(lines, key, kind):
    found = [line.split() for line in lines if line.split()[:1] == [key]]
    if len(found) != 1 or len(found[0]) != 2:
        raise Unreadable(f"summary.txt has no single '{key}' figure")
    try:
        value = kind(found[0][1])
    except ValueError:
        raise Unreadable(f"summary.txt: {key} is '{found[0][1]}', not a number") from None
    if not math.isfinite(value):
        raise Unreadable(f"summary.txt: {key} is '{found[0][1]}', not a finite number")
    return value


def check_slack(run):
    """The worst setup slack must be 0 or more and no endpoint may fail. The
    count of failing.txt must agree with the summary."""
    summary = read_lines(run / "summary.txt")
    wns = summary_figure(summary, "wns_ps", float)
    tns = summary_figure(summary, "tns_ps", float)
    failing = summary_figure(summary, "failing_endpoints", int)
    listed = sum(1 for line in read_lines(run / "failing.txt") if line.startswith("Endpoint "))
    if listed != failing:
        raise Unreadable(f"failing.txt lists {listed} endpoints, summary.txt gives {failing}")

    problems = []
    if wns < 0:
        problems.append(f"setup slack {wns} ps, total {tns} ps")
    if failing:
        problems.append(f"{failing} failing endpoints")
    return problems, [f"setup: wns {wns} ps, tns {tns} ps, {failing} failing endpoints"]


# =============================================================================
# Clock
# =============================================================================

def check_clock(run):
    """FLOW-040 must be present; FLOW-042 means the tool relaxed the clock."""
    lines = read_lines(run / "synth.log")
    final = [line for line in lines if "[FLOW-040]" in line]
    relaxed = [line for line in lines if "[FLOW-042]" in line]
    if not final:
        raise Unreadable("synth.log holds no FLOW-040 note, so the run did not end")
    problems = [f"clock relaxed: {line.strip()}" for line in relaxed]
    return problems, [f"final note: {final[-1].strip()}",
                      f"clock relaxed: {'yes' if relaxed else 'no'}"]


# =============================================================================
# Macro input nets
# =============================================================================

def drive_of(cell):
    """Drive strength from the cell name (AO21x1_..: 1, AND2x4_..: 4)."""
    match = DRIVE.search(cell)
    if not match:
        raise Unreadable(f"macro_inputs.txt: no drive strength in cell name {cell}")
    return float(f"{match.group(1)}.{match.group(2) or 0}")


def check_macro_inputs(run):
    """A net into macro pins that reaches more than SMALL_DRIVE_MACROS macros
    must not be driven by a logic cell of drive 1 or less. Registers, buffers
    and inverters of a tree, tie cells, (in unit runs) ports and logic cells
    that synthesis sized up may drive any number."""
    lines = read_lines(run / "macro_inputs.txt")
    if not lines or lines[0].split("\t") != MACRO_HEADER:
        raise Unreadable("macro_inputs.txt has no header line")
    summary = read_lines(run / "summary.txt")
    macro_line = [line for line in summary if line.startswith("macros ")]
    if len(macro_line) != 1:
        raise Unreadable("summary.txt has no macros line")
    macro_count = int(macro_line[0].split()[1])

    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(MACRO_HEADER) or fields[3] not in DRIVER_KINDS:
            raise Unreadable(f"macro_inputs.txt line {number} cannot be parsed: {line!r}")
        try:
            row = dict(zip(MACRO_HEADER, fields))
            row["macros"] = int(row["macros"])
            row["pins"] = int(row["pins"])
            row["fanout"] = int(row["fanout"])
            row["load_ff"] = float(row["load_ff"])
        except ValueError as error:
            raise Unreadable(f"macro_inputs.txt line {number}: {error}") from error
        rows.append(row)
    if macro_count > 0 and not rows:
        raise Unreadable(f"{macro_count} macros but no macro input net is listed")

    problems = []
    for row in rows:
        if (row["kind"] == "logic" and row["macros"] > SMALL_DRIVE_MACROS
                and drive_of(row["cell"]) <= 1):
            problems.append(
                f"macro input net {row['net']} is driven by {row['cell']} ({row['driver']}) "
                f"and reaches {row['macros']} macros, {row['load_ff']} fF")

    kinds = Counter(row["kind"] for row in rows)
    notes = [f"macro input nets: {len(rows)} on {macro_count} macros, by driver: "
             + ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items()))]
    spread = Counter(row["macros"] for row in rows if row["kind"] == "logic")
    notes.append("  logic-driven nets by macros reached: "
                 + ", ".join(f"{macros}: {count}" for macros, count in sorted(spread.items())))
    for kind in sorted(kinds):
        worst = max((row for row in rows if row["kind"] == kind),
                    key=lambda row: (row["macros"], row["load_ff"]))
        notes.append(f"  {kind:9s} most macros on one net: {worst['macros']} "
                     f"({worst['net']}, {worst['cell']}, {worst['load_ff']} fF)")
    return problems, notes


# =============================================================================
# Register copies
# =============================================================================

def read_copies(path, unit):
    """Entries of the copies list that apply to this run: (unit, path)."""
    entries = []
    for number, line in enumerate(read_lines(path), start=1):
        text = line.split("#")[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) != 2:
            raise Unreadable(f"{path} line {number} is not 'unit path': {line!r}")
        entries.append((fields[0], fields[1]))
    if not entries:
        raise Unreadable(f"{path} lists no register copy")
    return [entry for entry in entries if unit == "full" or entry[0] == unit], entries


def keep_registers(rtl):
    """Bare names of registers (named *_q) that the RTL declares with the keep
    attribute. Kept nets of other names hold logic apart and are not copies."""
    names = set()
    pattern = re.compile(r"\(\*\s*keep\s*\*\)\s*logic\b[^;]*?(\w+)\s*;")
    files = sorted(Path(rtl).rglob("*.sv"))
    if not files:
        raise Unreadable(f"no RTL source under {rtl}")
    for path in files:
        for match in pattern.finditer(path.read_text()):
            if match.group(1).endswith("_q"):
                names.add(match.group(1))
    return names


def bit_matches(source, unit, path, run_unit):
    """The record names a bit by its hierarchical source name; the list gives
    the register's path inside its unit, whose instance in the top is u_UNIT."""
    base = re.sub(r"(\[[^]]*\])+$", "", source).replace("/", ".")
    return base == (f"u_{unit}.{path}" if run_unit == "full" else path)


def check_copies(run, copies_path, unit, rtl):
    applicable, entries = read_copies(copies_path, unit)
    listed = {path.split(".")[-1] for _, path in entries}
    problems = [f"register {name} has the keep attribute but is not in the copies list"
                for name in sorted(keep_registers(rtl) - listed)]

    lines = read_lines(run / "registers.txt")
    record = []
    for number, line in enumerate(lines, start=1):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) < 6 or fields[1] not in FATES:
            raise Unreadable(f"registers.txt line {number} cannot be parsed: {line!r}")
        record.append(fields)
    if not record:
        raise Unreadable("registers.txt lists no register")

    notes = []
    for entry_unit, path in applicable:
        bits = [fields for fields in record if bit_matches(fields[0], entry_unit, path, unit)]
        if not bits:
            raise Unreadable(f"register {entry_unit} {path} is not in registers.txt")
        merged = [fields for fields in bits if fields[1] != "kept"]
        for fields in merged:
            problems.append(f"register copy {fields[0]} is {fields[1]} ({fields[5]})")
        notes.append(f"copy {entry_unit} {path}: {len(bits) - len(merged)} of {len(bits)} bits kept")
    if not applicable:
        notes.append(f"no register copy listed for {unit}")
    return problems, notes


# =============================================================================
# Main
# =============================================================================

def main(argv):
    if len(argv) != 5:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    run, copies, unit, rtl = Path(argv[1]), Path(argv[2]), argv[3], Path(argv[4])
    problems, notes = [], []
    try:
        for found, told in (check_slack(run), check_clock(run), check_macro_inputs(run),
                            check_copies(run, copies, unit, rtl)):
            problems += found
            notes += told
    except Unreadable as error:
        print(f"check_synth: cannot check: {error}", file=sys.stderr)
        return 2
    report = notes + [f"FAIL {problem}" for problem in problems]
    report.append(f"checks: {'failed, ' + str(len(problems)) + ' findings' if problems else 'passed'}")
    (run / "checks.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
