#!/usr/bin/env python3
# =============================================================================
# draw.py : draws the mutant lines and their faults
# =============================================================================
"""Draw one-line RTL faults into mutants.csv.

The first draw writes the table. A later draw keeps every row and only adds
new ones (--add N), so a row never changes once it has been run.

With --unit, the new rows are drawn from that unit's lines only, for a unit
whose rows have all left the table because their lines are gone.

Usage: draw.py [--add N] [--unit UNIT]
"""

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
SEED = "forcola-rp mutants"
COUNT = 30
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that run.py applies to a copy "
          "of the RTL under build/mutants, never to the design itself.")
COLUMNS = ["id", "unit", "file", "line", "old_text", "new_text", "operator", "class", "test", "note"]

# Skipped: the shared package and blocks, the top, and constant tables
EXCLUDED_DIRS = {"common", "top"}
EXCLUDED_FILES = re.compile(r"_pkg\.sv$")

CONTROL_WORDS = re.compile(
    r"state|cnt|count|ptr|timer|seq|valid|ready|req|sent|active|open|held|hold|owed|sched|busy|full|"
    r"empty|credit|stamp|phase|first|last|pending|grant|sel|turn|wait", re.I)


# =============================================================================
# Candidate lines
# =============================================================================

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|input|output|inout|localparam|parameter|typedef|genvar|import|module|"
    r"endmodule|function|endfunction|task|endtask|package|endpackage|`|int\b|integer|for\s*\(|"
    r"generate|endgenerate|always|initial|end\b|begin|case\s*\(|unique|endcase|default\s*:\s*begin|\.)")
ASSERTION = re.compile(r"FRP_ASSERT|FRP_COVER|\bassert\b|\bassume\b|\bcover\b|\$error|\$fatal|\$display")
INSTANCE = re.compile(r"^\s*\w+\s+(#\s*\(|u_\w+|i_\w+)")


def logic_lines(path):
    """(number, text) of every line that holds one whole statement of logic."""
    out = []
    in_block_comment = False
    macro_depth = 0
    # Lines under `ifdef FRP_ASSERT_ON hold the checkers' own state, not design
    checker_depth = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw
        directive = raw.strip()
        if checker_depth > 0:
            if directive.startswith(("`ifdef", "`ifndef")):
                checker_depth += 1
            elif directive.startswith("`endif"):
                checker_depth -= 1
            continue
        if directive.startswith("`ifdef FRP_ASSERT_ON"):
            checker_depth = 1
            continue
        if in_block_comment:
            if "*/" not in text:
                continue
            in_block_comment = False
            text = text.split("*/", 1)[1]
        if "/*" in text:
            in_block_comment = "*/" not in text.split("/*", 1)[1]
            text = text.split("/*", 1)[0]
        code = text.split("//", 1)[0].rstrip()
        if macro_depth > 0:
            macro_depth += code.count("(") - code.count(")")
            continue
        if ASSERTION.search(code):
            macro_depth = max(0, code.count("(") - code.count(")"))
            continue
        if not code.strip() or DECLARATION.match(code) or INSTANCE.match(code) or "rst_ni" in code:
            continue
        if code.count("(") != code.count(")") or code.count("[") != code.count("]"):
            continue
        stripped = code.strip()
        is_if = re.match(r"^(end\s+)?(else\s+)?if\s*\(", stripped) is not None
        is_assign = (stripped.endswith(";") and re.search(r"(?<![=!<>])(<=|=)(?!=)", stripped) is not None)
        if is_if or is_assign:
            out.append((number, raw))
    return out


# =============================================================================
# Fault operators
# =============================================================================

def _outside_brackets(text):
    """Mask of positions that lie outside [...] selects."""
    depth, mask = 0, []
    for char in text:
        if char == "[":
            depth += 1
        mask.append(depth == 0)
        if char == "]":
            depth -= 1
    return mask


def op_invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:start] + "(!" + text[start:index + 1] + ")" + text[index + 1:]
    return None


def op_eq_to_ne(text):
    match = re.search(r"(?<![=!<>])==(?!=)", text)
    return text[:match.start()] + "!=" + text[match.end():] if match else None


def op_plus_to_minus(text):
    mask = _outside_brackets(text)
    for match in re.finditer(r"(?<![+:'])\+(?![+:=])", text):
        if mask[match.start()]:
            return text[:match.start()] + "-" + text[match.end():]
    return None


def op_off_by_one(text):
    mask = _outside_brackets(text)
    for match in re.finditer(r"(?<![\w'])(\d+'[dD])?(\d+)(?![\w'])", text):
        if not mask[match.start()]:
            continue
        # One more on a dividend can leave the quotient as it was (513 / 16)
        if re.match(r"\s*[/%]", text[match.end():]):
            continue
        prefix = match.group(1) or ""
        value = int(match.group(2))
        return text[:match.start()] + f"{prefix}{value + 1}" + text[match.end():]
    return None


def op_swap_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in text:
            return text.replace(old, new, 1)
    mask = _outside_brackets(text)
    for match in re.finditer(r"(?<![&|])([&|])(?![&|=])", text):
        if mask[match.start()] and text[:match.start()].strip()[-1:] not in ("(", "=", ""):
            return text[:match.start()] + ("|" if match.group(1) == "&" else "&") + text[match.end():]
    return None


def _literal(text):
    """Value of a plain numeric literal, or None for any other expression."""
    match = re.fullmatch(r"(\d+)?'([bdh])([0-9a-fA-F_]+)|(\d+)", text.strip())
    if not match:
        return None
    if match.group(4):
        return int(match.group(4)), None
    base = {"b": 2, "d": 10, "h": 16}[match.group(2).lower()]
    width = int(match.group(1)) if match.group(1) else None
    return int(match.group(3).replace("_", ""), base), width


def _stuck(text, value):
    if re.match(r"^\s*(end\s+)?(else\s+)?if\b", text):
        return None
    match = re.search(r"(?<![=!<>])(<=|=)(?!=)\s*(.+?);", text)
    if not match or match.group(2).strip() in ("'0", "'1"):
        return None
    # A constant already equal to the stuck value would give an unchanged design
    literal = _literal(match.group(2))
    if literal is not None:
        number, width = literal
        if value == "'0" and number == 0:
            return None
        if value == "'1" and width is not None and number == (1 << width) - 1:
            return None
    return text[:match.start(2)] + value + text[match.end(2):]


def op_stuck_at_0(text):
    return _stuck(text, "'0")


def op_stuck_at_1(text):
    return _stuck(text, "'1")


def op_drop_or_term(text):
    operand = r"(!?~?[\w.']+(\[[^\]]*\])*|\([^()]*\))"
    match = re.search(r"\s*(\|\||(?<![|])\|(?![|=]))\s*" + operand, text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


OPERATORS = [
    ("invert condition", op_invert_condition),
    ("== to !=", op_eq_to_ne),
    ("+ to -", op_plus_to_minus),
    ("off-by-one constant", op_off_by_one),
    ("swap & and |", op_swap_and_or),
    ("stuck-at 0", op_stuck_at_0),
    ("stuck-at 1", op_stuck_at_1),
    ("drop OR term", op_drop_or_term),
]


def faults(text):
    return [(name, new) for name, function in OPERATORS
            if (new := function(text)) is not None and new != text]


# =============================================================================
# Tests per unit
# =============================================================================

def pick_test(unit, path, text):
    lower = text.lower()
    if unit == "dl_rx":
        if re.search(r"timer|latency", lower):
            return "dl_rx::test_dl_rx_ack_latency"
        if "ctm" in lower:
            return "dl_rx::test_dl_rx_containment"
        if re.search(r"dl_state|dl_active", lower):
            return "dl_rx::test_dl_rx_link_states"
        if re.search(r"nak|sched", lower):
            return "dl_rx::test_dl_rx_nak_scheduled"
        return "dl_rx::test_dl_rx_random_traffic"
    if unit == "dl_tx":
        if re.search(r"initfc|phase2", lower):
            return "dl_tx::test_dl_tx_initfc"
        if "replay" in lower:
            return "dl_tx::test_dl_tx_replay"
        if re.search(r"acknak|updfc|dllp|prio|passed", lower):
            return "dl_tx::test_dl_tx_dllp_priority"
        return "dl_tx::test_dl_tx_random_traffic"
    if unit == "link_ctrl":
        return "top::test_dl_bringup::bringup_initfc_exchange"
    if unit == "replay":
        return "top::test_dl_traffic::nak_mid_replay"
    return "top::test_dl_traffic::traffic_both_ways"


# =============================================================================
# Draw
# =============================================================================

def candidates(unit=None):
    control, datapath = [], []
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        if path.parent.name in EXCLUDED_DIRS or EXCLUDED_FILES.search(path.name):
            continue
        if unit is not None and path.parent.name != unit:
            continue
        for number, text in logic_lines(path):
            if not faults(text):
                continue
            target = text.split("<=")[0] if "<=" in text else text.split("=")[0]
            is_control = re.match(r"^\s*(end\s+)?(else\s+)?if\b", text) or CONTROL_WORDS.search(target)
            entry = f"{path.relative_to(ROOT)}:{number}"
            (control if is_control else datapath).append(entry)
    return control, datapath


def shuf(lines, count, salt):
    """shuf with a fixed random source, so the draw repeats exactly."""
    with tempfile.NamedTemporaryFile("wb") as source, tempfile.NamedTemporaryFile("w") as listing:
        block = b""
        counter = 0
        while len(block) < 1 << 20:
            block += hashlib.sha256(f"{SEED}:{salt}:{counter}".encode()).digest()
            counter += 1
        source.write(block)
        source.flush()
        listing.write("\n".join(lines) + "\n")
        listing.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}", listing.name],
                                check=True, capture_output=True, text=True)
    return result.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    rows = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(rows))


def make_row(number, entry, kind):
    relative, line = entry.rsplit(":", 1)
    path = ROOT / relative
    text = path.read_text().splitlines()[int(line) - 1]
    options = faults(text)
    chooser = random.Random(f"{SEED}:{entry}")
    name, new = chooser.choice(options)
    unit = path.parent.name
    return {"id": f"m{number:02d}", "unit": unit, "file": relative, "line": line, "old_text": text,
            "new_text": new, "operator": name, "class": kind, "test": pick_test(unit, path, text), "note": ""}


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(HEADER + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("--unit", help="draw the added rows from this unit only")
    args = parser.parse_args()
    if args.unit and not args.add:
        sys.exit("--unit goes with --add")
    rows = read_table()
    if rows and not args.add:
        sys.exit(f"{TABLE.name} exists; rows are only added (--add N)")
    wanted = args.add if rows else COUNT
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    # A row whose text has moved is applied where it now stands, so that
    # line is taken as well.
    for row in rows:
        path = ROOT / row["file"]
        if path.exists():
            lines = path.read_text().splitlines()
            taken |= {f"{row['file']}:{number}" for number, text in enumerate(lines, 1)
                      if text == row["old_text"]}
    control, datapath = candidates(args.unit)
    control = [entry for entry in control if entry not in taken]
    datapath = [entry for entry in datapath if entry not in taken]
    salt = f"{len(rows)}:{args.unit}" if args.unit else len(rows)
    picks = [(entry, "control") for entry in shuf(control, (wanted + 1) // 2, f"control:{salt}")]
    picks += [(entry, "datapath") for entry in shuf(datapath, wanted // 2, f"datapath:{salt}")]
    # Rows whose line is gone leave the table, so ids continue after the
    # highest one rather than the row count.
    number = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for entry, kind in picks:
        rows.append(make_row(number, entry, kind))
        number += 1
    write_table(rows)
    print(f"{len(picks)} rows drawn from {len(control)} control and {len(datapath)} datapath lines")


if __name__ == "__main__":
    main()
