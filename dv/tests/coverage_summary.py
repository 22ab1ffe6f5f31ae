# =============================================================================
# coverage_summary.py : line and branch coverage per unit
# =============================================================================

import argparse
import collections
import json
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
LINES = re.compile(r"^(\d+)(?:-(\d+))?$")


class SummaryError(Exception):
    pass


# =============================================================================
# Coverage file
# =============================================================================

def fields(key):
    out = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        out[name] = value
    return out


def line_numbers(point):
    """Source lines of a point: its S field, or its own line when S is absent."""
    text = point.get("S") or point.get("l")
    if not text:
        raise SummaryError(f"point without a line: {point}")
    numbers = set()
    for part in text.split(","):
        match = LINES.match(part.strip())
        if not match:
            raise SummaryError(f"unreadable line list {text!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        numbers.update(range(first, last + 1))
    return numbers


def unit_of(path):
    try:
        parts = Path(path).resolve().relative_to(ROOT).parts
    except ValueError:
        return "outside the repository", path
    relative = "/".join(parts)
    if len(parts) >= 3 and parts[0] == "rtl":
        return parts[1], relative
    return "other", relative


def read_points(path):
    """Points merged over instances and parameter sets, keyed by source position."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    user = collections.defaultdict(int)
    names = {}
    text = Path(path).read_text(errors="strict").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise SummaryError(f"{path}: not a coverage file")
    for number, raw in enumerate(text[1:], start=2):
        if not raw.strip():
            continue
        match = POINT.match(raw)
        if not match:
            raise SummaryError(f"{path}:{number}: unparsed line")
        point = fields(match.group(1))
        count = int(match.group(2))
        kind = point.get("page", "").split("/")[0]
        unit, source = unit_of(point.get("f", ""))
        if kind == "v_line":
            for line in line_numbers(point):
                lines[(unit, source, line)] += count
        elif kind == "v_branch":
            for line in line_numbers(point):
                lines[(unit, source, line)] += count
            key = (unit, source, point.get("l"), point.get("n"), point.get("o"))
            branches[key] += count
        elif kind == "v_user":
            user[(unit, source, point.get("l"), point.get("o"))] += count
            names[(unit, source, point.get("l"), point.get("o"))] = point.get("h", point.get("o"))
        else:
            raise SummaryError(f"{path}:{number}: point of unknown kind {kind!r}")
    if not lines:
        raise SummaryError(f"{path}: no line points")
    return lines, branches, user, names


# =============================================================================
# Tests that ran
# =============================================================================

def tests_without_data(results, data):
    missing = []
    ran = 0
    for xml in sorted(Path(results).glob("*.xml")):
        ran += 1
        if not (Path(data) / f"{xml.stem}.dat").is_file():
            missing.append(xml.stem)
    return ran, missing


def test_outcomes(results):
    failed = []
    for xml in sorted(Path(results).glob("*.xml")):
        try:
            root = ElementTree.parse(xml).getroot()
        except ElementTree.ParseError:
            failed.append(f"{xml.stem} (unreadable results)")
            continue
        for case in root.iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed.append(xml.stem)
    return failed


# =============================================================================
# Summary
# =============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def table(lines, branches, user):
    units = sorted({key[0] for key in lines} | {key[0] for key in branches})
    rows = []
    totals = [0, 0, 0, 0]
    for unit in units:
        line_total = sum(1 for key in lines if key[0] == unit)
        line_hit = sum(1 for key, count in lines.items() if key[0] == unit and count)
        branch_total = sum(1 for key in branches if key[0] == unit)
        branch_hit = sum(1 for key, count in branches.items() if key[0] == unit and count)
        if not line_total:
            raise SummaryError(f"unit {unit}: no line points")
        rows.append((unit, line_hit, line_total, branch_hit, branch_total))
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value
    rows.append(("total", *totals))
    out = [f"{'Unit':<14} {'Lines':>13} {'%':>6}   {'Branches':>13} {'%':>6}   Target {TARGET:.0f} %"]
    for unit, line_hit, line_total, branch_hit, branch_total in rows:
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        met = "met" if line_pct >= TARGET and branch_pct >= TARGET else "not met"
        out.append(f"{unit:<14} {line_hit:>6}/{line_total:<6} {line_pct:6.1f}   "
                   f"{branch_hit:>6}/{branch_total:<6} {branch_pct:6.1f}   {met}")
    if user:
        hit = sum(1 for count in user.values() if count)
        out.append(f"cover points   {hit}/{len(user)}")
    else:
        out.append("cover points   none in the RTL")
    return out, totals


# =============================================================================
# Cover points
# =============================================================================

def cover_waivers(path):
    """Cover points that may stay unhit: name, then the reason, one a line."""
    table = {}
    if not path.exists():
        return table
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise SummaryError(f"{path}:{number}: waiver of {name} without a reason")
        table[name] = reason.strip()
    return table


def bench_points(results):
    """Testbench cover points: every *.cover.json of the results folder, summed."""
    totals = collections.defaultdict(int)
    for path in sorted(Path(results).glob("*.cover.json")):
        try:
            data = json.loads(path.read_text())
        except (OSError, ValueError) as exc:
            raise SummaryError(f"{path}: unreadable cover counts ({exc})") from exc
        if not isinstance(data, dict):
            raise SummaryError(f"{path}: cover counts are not a name-to-count table")
        for name, count in data.items():
            if not isinstance(count, int) or count < 0:
                raise SummaryError(f"{path}: count of {name} is not a whole number")
            totals[name] += count
    return totals


def cover_report(user, names, bench, waived):
    """Per-point hit counts, and the points never hit that no waiver names."""
    rows = []
    for key in sorted(user, key=lambda k: (k[1], int(k[2] or 0))):
        unit, source, line, name = key
        rows.append((f"rtl {unit}", names[key], f"{source}:{line}", user[key], name))
    for name in sorted(bench):
        rows.append(("testbench", name, "", bench[name], name))
    out = [f"{'Kind':<18} {'Hits':>8}  Point"]
    unhit = []
    for kind, label, where, count, name in rows:
        note = ""
        if not count:
            reason = waived.get(label) or waived.get(name)
            if reason:
                note = f"  (waived: {reason})"
            else:
                note = "  NEVER HIT"
                unhit.append(label)
        out.append(f"{kind:<18} {count:>8}  {label}{(' ' + where) if where else ''}{note}")
    return out, unhit




def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def misses(lines, branches):
    """Source lines with no hit, and branch arms never taken, per file."""
    missed = collections.defaultdict(set)
    arms = collections.defaultdict(list)
    for (unit, source, line), count in lines.items():
        if not count:
            missed[source].add(line)
    for (unit, source, line, column, arm), count in branches.items():
        if not count:
            arms[source].append(f"{line}:{arm}")
    out = []
    for source in sorted(set(missed) | set(arms)):
        out.append(f"{source}")
        if missed[source]:
            out.append(f"    lines    {ranges(missed[source])}")
        if arms[source]:
            out.append(f"    branches {' '.join(sorted(arms[source], key=lambda a: int(a.split(':')[0])))}")
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--results", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--waivers", help="cover points allowed to stay unhit, with reasons")
    args = parser.parse_args()
    output = Path(args.output)
    if output.exists():
        output.unlink()
    try:
        lines, branches, user, names = read_points(args.merged)
        bench = bench_points(args.results)
        waived = cover_waivers(Path(args.waivers)) if args.waivers else {}
        ran, missing = tests_without_data(args.results, args.data)
        if not ran:
            raise SummaryError("no test results found")
        body, totals = table(lines, branches, user)
        covers, unhit = cover_report(user, names, bench, waived)
    except (OSError, UnicodeDecodeError, SummaryError) as exc:
        print(f"coverage summary: {exc}", file=sys.stderr)
        return 1

    failed = test_outcomes(args.results)
    report = ["Line and branch coverage of the top-level tests", ""]
    report += body
    report += ["", f"tests run: {ran}, with coverage data: {ran - len(missing)}"]
    report += [f"no coverage data (stopped before writing it): {name}" for name in missing]
    report += [f"failed test, its coverage counted: {name}" for name in failed
               if name not in missing]
    report += ["", "Cover points"] + covers
    report += ["", "Not covered"] + misses(lines, branches)
    output.write_text("\n".join(report) + "\n")
    print("\n".join(report))
    status = 0
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    if line_pct < TARGET or branch_pct < TARGET:
        print(f"coverage: total {line_pct:.1f} % of lines and {branch_pct:.1f} % of branches, "
              f"under the {TARGET:.0f} % target", file=sys.stderr)
        status = 1
    if not user:
        print("coverage: no cover point in the RTL", file=sys.stderr)
        status = 1
    for label in unhit:
        print(f"coverage: cover point never hit and not waived: {label}", file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
