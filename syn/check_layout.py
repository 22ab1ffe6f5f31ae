#!/usr/bin/env python3
# =============================================================================
# check_layout.py : pass or fail one routed unit from its reports
# =============================================================================

import argparse
import hashlib
import re
import sys
from collections import Counter
from pathlib import Path

CORNERS = ("WC", "BC")
SIZE_KEYS = ("die_um", "core_um", "cells", "macros", "physical_cells")
ROUTING_KEYS = ("routed_nets", "unrouted_nets")
WIRING_KEYS = ("wiring_faults",)
TIMING_KEYS = ("setup_worst_ps", "setup_total_ps", "hold_worst_ps", "hold_total_ps",
               "recovery_worst_ps", "removal_worst_ps")
SOURCE_SDC = Path(__file__).resolve().parent / "frp_root_port.sdc"

# Where no path ends, the timer gives its infinity as the worst slack, a
# finite figure of over 30 digits
NO_PATH_PS = 1e29


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        return path.read_text()
    except (OSError, UnicodeDecodeError) as error:
        raise ReportError(f"{path} cannot be read: {error}") from None


# -----------------------------------------------------------------------------
# Commit of the run
# -----------------------------------------------------------------------------

TREE_STATES = ("clean", "changed", "unknown")


def read_commit(folder):
    path = folder / "commit.txt"
    record = {"changed": []}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        item = re.fullmatch(r"(commit|tree|time|changed|end_commit|end_tree) (.+)", line)
        if not item:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        key, value = item.groups()
        if key == "changed":
            record["changed"].append(value.strip())
        elif key in record:
            raise ReportError(f"{path}:{number}: '{key}' given twice")
        else:
            record[key] = value
    for key in ("commit", "tree", "time"):
        if key not in record:
            raise ReportError(f"{path}: no '{key}' line")
    if ("end_commit" in record) != ("end_tree" in record):
        raise ReportError(f"{path}: the end record has only one of 'end_commit' and 'end_tree'")
    if not re.fullmatch(r"[0-9a-f]{40}", record["commit"]):
        raise ReportError(f"{path}: commit is '{record['commit']}', not a commit hash")
    for key in ("tree", "end_tree"):
        if key in record and record[key] not in TREE_STATES:
            raise ReportError(f"{path}: {key} is '{record[key]}'")
    return record


def describe_commit(record):
    text = f"commit {record['commit']}, tree {record['tree']}"
    if record["tree"] != "clean":
        text += (f", NOT A RUN OF THIS COMMIT: {len(record['changed'])} tracked files differed"
                 if record["tree"] == "changed" else ", the tree state could not be read")
    if "end_tree" not in record:
        text += ", no record of the end of the run"
    elif record["end_commit"] != record["commit"] or record["end_tree"] != "clean":
        text += (f", NOT A RUN OF THIS COMMIT: at its end the tree was {record['end_tree']} "
                 f"on commit {record['end_commit']}")
    return text


def commit_problems(record):
    problems = []
    if record["tree"] != "clean":
        problems.append(f"started on a tree that was {record['tree']}")
    if "end_tree" not in record:
        problems.append("wrote no end record")
    elif record["end_commit"] != record["commit"] or record["end_tree"] != "clean":
        problems.append(f"ended on commit {record['end_commit'][:12]} with the tree "
                        f"{record['end_tree']}")
    return problems


def run_problems(folder, what):
    # GNU time writes one line for a run that ended with exit code 0, and puts
    # "Command exited with non-zero status" or a signal before it otherwise
    path = folder / "time.txt"
    lines = [line for line in read_text(path).splitlines() if line.strip()]
    if len(lines) == 1 and re.fullmatch(r"elapsed_s \S+ max_rss_kb \d+", lines[0]):
        return []
    return [f"{what} did not end cleanly, {path} reads '{lines[0] if lines else ''}'"]


# -----------------------------------------------------------------------------
# Netlist of synthesis
# -----------------------------------------------------------------------------

def digest(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    sha = hashlib.sha256()
    with path.open("rb") as stream:
        for block in iter(lambda: stream.read(1 << 20), b""):
            sha.update(block)
    return sha.hexdigest()


def check_synthesis(synthesis, top, layout_record, layout_netlist):
    # Same commit, clean end, checks passed
    record = read_commit(synthesis)
    problems = []
    if record["commit"] != layout_record["commit"]:
        problems.append(f"the netlist was synthesized on commit {record['commit'][:12]}, "
                        f"not on the layout's commit")
    problems += [f"synthesis {problem}" for problem in commit_problems(record)]
    problems += run_problems(synthesis, "synthesis")
    lines = read_text(synthesis / "checks.txt").splitlines()
    if not lines or lines[-1] != "checks: passed":
        problems.append(f"the synthesis checks did not pass ('{lines[-1] if lines else ''}')")
    if digest(layout_netlist) != digest(synthesis / f"{top}.v"):
        problems.append(f"{layout_netlist.name} is not the netlist in {synthesis}")
    return problems


# -----------------------------------------------------------------------------
# Constraints of the run
# -----------------------------------------------------------------------------

def constraint_lines(path):
    return Counter(line.strip() for line in read_text(path).splitlines()
                   if line.strip() and not line.lstrip().startswith("#"))


def stated_value(text, source, pattern, name):
    match = re.search(pattern, text, re.M)
    if not match:
        raise ReportError(f"{source} gives no {name} in the form the check reads")
    return float(match.group(1))


def stated_values(source):
    text = read_text(source)
    period = stated_value(text, source, r"^set clk_period\s+([\d.]+)\s*$", "clk_period")
    values = {
        "period": period,
        "latency": stated_value(text, source, r"^set tree_latency\s+([\d.]+)\s*$",
                                "tree_latency"),
        "uncertainty": stated_value(
            text, source, r"^set_clock_uncertainty\s+([\d.]+)\s+\[get_clocks \{clk clk_io\}\]",
            "clock uncertainty"),
    }
    for kind in ("in", "out"):
        values[f"{kind}_min"] = stated_value(text, source, rf"^set {kind}_min\s+([\d.]+)\s*$",
                                             f"{kind}_min")
        values[f"{kind}_max"] = period * stated_value(
            text, source, rf"^set {kind}_max\s+\[expr \{{\$clk_period \* ([\d.]+)\}}\]\s*$",
            f"{kind}_max")
    return values


def value_problems(name, lines, values, top):
    # Every line of the routed constraints must be one that the committed
    # file gives, with its values, and every port delay counts from clk_io
    clocks = {
        f"current_design {top}",
        f"create_clock -name clk -period {values['period']:.4f} [get_ports {{clk_i}}]",
        f"create_clock -name clk_io -period {values['period']:.4f}",
        f"set_clock_uncertainty {values['uncertainty']:.4f} clk",
        f"set_clock_uncertainty {values['uncertainty']:.4f} clk_io",
        f"set_clock_latency -source {values['latency']:.4f} [get_clocks {{clk_io}}]",
        "set_propagated_clock [get_clocks {clk}]",
    }
    delay = re.compile(r"set_(input|output)_delay ([\d.]+) -clock \[get_clocks \{clk_io\}\] "
                       r"-(min|max) -add_delay \[get_ports \{[^}]+\}\]")
    found = set()
    wrong = []
    for line in lines:
        if line in clocks:
            found.add(line)
            continue
        item = delay.fullmatch(line)
        if item:
            kind, value, limit = item.groups()
            side = "in" if kind == "input" else "out"
            if abs(float(value) - values[f"{side}_{limit}"]) < 5e-5:
                continue
        wrong.append(line)
    problems = []
    if clocks - found:
        problems.append(f"{name} lacks {len(clocks - found)} clock lines of the committed "
                        f"constraints, first {sorted(clocks - found)[:2]}")
    if wrong:
        problems.append(f"{name} has {len(wrong)} lines that the committed constraints do "
                        f"not give, first {wrong[:2]}")
    return problems


def check_constraints(source, results, top):
    # 1_synth.sdc already holds a change made while the netlist was read, so
    # the routed lines are also held against the values of the committed file
    problems = []
    if read_text(results / "1_2_yosys.sdc") != read_text(source):
        problems.append(f"the flow did not read {source.name} as committed")
    values = stated_values(source)
    clock = f"create_clock -name clk -period {values['period']:.4f} [get_ports {{clk_i}}]"
    before = constraint_lines(results / "1_synth.sdc")
    path = results / "6_final.sdc"
    after = constraint_lines(path)
    gone = [line for line in (before - after)
            if not re.fullmatch(r"set_clock_latency [\d.]+ \[get_clocks \{clk\}\]", line)]
    added = [line for line in (after - before)
             if line != "set_propagated_clock [get_clocks {clk}]"]
    if "set_propagated_clock [get_clocks {clk}]" not in after:
        problems.append(f"{path.name} does not propagate clk")
    if clock not in after:
        problems.append(f"{path.name} does not give clk the committed period ('{clock}')")
    if gone or added:
        problems.append(f"{path.name} differs from the constraints read before the layout, "
                        f"{len(gone)} lines gone, first {gone[:2]}, "
                        f"{len(added)} lines added, first {added[:2]}")
    problems += value_problems(path.name, after, values, top)

    # The final report times the fill step's constraints
    if read_text(results / "6_1_fill.sdc") != read_text(path):
        problems.append(f"6_1_fill.sdc, which the final report reads, differs from {path.name}")
    return problems


# -----------------------------------------------------------------------------
# Layout figures
# -----------------------------------------------------------------------------

def parse_checks(path):
    expected = {"size": SIZE_KEYS, "routing": ROUTING_KEYS, "wiring": WIRING_KEYS}
    expected.update({f"timing {corner}": TIMING_KEYS for corner in CORNERS})
    sections = {}
    current = None
    for line_number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        heading = re.fullmatch(r"== (\w+(?: \w+)?)", line)
        if heading:
            current = heading.group(1)
            if current in sections:
                raise ReportError(f"{path}:{line_number}: section '{current}' given twice")
            sections[current] = {}
            continue
        item = re.fullmatch(r"(\w+) (\S+(?: \S+)*)", line)
        if current is None or not item:
            raise ReportError(f"{path}:{line_number}: unparsed line '{line}'")
        key, value = item.groups()
        if current == "routing" and key == "unrouted_net":
            sections[current].setdefault("unrouted_names", []).append(value)
        elif key not in expected.get(current, ()):
            raise ReportError(f"{path}:{line_number}: unexpected key '{key}' in section '{current}'")
        elif key in sections[current]:
            raise ReportError(f"{path}:{line_number}: '{key}' given twice in section '{current}'")
        else:
            sections[current][key] = value

    for name, keys in expected.items():
        if name not in sections:
            raise ReportError(f"{path}: section '{name}' is missing")
        for key in keys:
            if key not in sections[name]:
                raise ReportError(f"{path}: section '{name}' has no '{key}'")
    extra = set(sections) - set(expected)
    if extra:
        raise ReportError(f"{path}: unexpected sections {sorted(extra)}")

    routing = sections["routing"]
    names = routing.get("unrouted_names", [])
    if len(names) != min(count(routing["unrouted_nets"], path, "unrouted_nets"), 10):
        raise ReportError(f"{path}: {len(names)} unrouted_net lines for "
                          f"{routing['unrouted_nets']} unrouted nets")
    for name, keys in (("size", ("cells", "macros", "physical_cells")),
                       ("routing", ROUTING_KEYS), ("wiring", WIRING_KEYS)):
        for key in keys:
            count(sections[name][key], path, key)
    for key in ("die_um", "core_um"):
        sides = sections["size"][key].split()
        if len(sides) != 2:
            raise ReportError(f"{path}: '{key}' is '{sections['size'][key]}', not two sides")
        for side in sides:
            number(side, path, key)
    return sections


def count(text, path, key):
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: '{key}' is '{text}', not a count")
    return int(text)


def number(text, path, key):
    try:
        value = float(text)
    except ValueError:
        raise ReportError(f"{path}: '{key}' is '{text}', not a number") from None
    if value != value or abs(value) == float("inf"):
        raise ReportError(f"{path}: '{key}' is '{text}', not a finite number")
    return value


# -----------------------------------------------------------------------------
# Router DRC
# -----------------------------------------------------------------------------

def count_drc(report, log):
    # The router writes one entry per violation, each opened by a line
    # "violation type: NAME". An empty file means none is left.
    text = read_text(report)
    entries = 0
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("violation type:"):
            entries += 1
        elif line and not line.startswith(("\t", " ", "srcs:", "bbox", "comment", "layer")):
            raise ReportError(f"{report}:{number}: unparsed line '{line}'")

    # The last count of the route log must agree with the report
    counts = re.findall(r"Number of violations = (\d+)", read_text(log))
    if not counts:
        raise ReportError(f"{log} holds no violation count")
    if int(counts[-1]) != entries:
        raise ReportError(f"{log} ends with {counts[-1]} violations, {report} holds {entries}")
    return entries


# -----------------------------------------------------------------------------
# Extracted parasitics
# -----------------------------------------------------------------------------

def spef_problems(path):
    # The final report reads the parasitics extracted from the routed wires
    # from this file, and falls back to estimates without it
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    with path.open("rb") as stream:
        if stream.read(5) != b"*SPEF":
            return [f"{path.name} is not a SPEF file"]
        tail = b""
        for block in iter(lambda: stream.read(1 << 22), b""):
            if b"\n*D_NET " in tail + block:
                return []
            tail = block[-16:]
    return [f"{path.name} holds no net"]


# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

def check_ports(netlist, sdc, top):
    text = read_text(netlist)
    module = re.search(rf"module\s+{re.escape(top)}\s*\((.*?)\);(.*?)endmodule", text, re.S)
    if not module:
        raise ReportError(f"{netlist}: module {top} not found")
    ports = {}
    if re.search(r"^\s*inout\s", module.group(2), re.M):
        raise ReportError(f"{netlist}: module {top} has an inout port, which has no delay to check")
    declared = set()
    for direction, body in re.findall(r"^\s*(input|output)\s+([^;]*);", module.group(2), re.M):
        body = body.strip()
        width = re.match(r"\[(\d+):(\d+)\]\s*(.*)", body)
        if width:
            high, low, names = int(width.group(1)), int(width.group(2)), width.group(3)
            bits = range(min(high, low), max(high, low) + 1)
        else:
            bits, names = None, body
        for name in (item.strip() for item in names.split(",")):
            if not name:
                continue
            declared.add(name)
            if bits is None:
                ports[name] = direction
            else:
                for bit in bits:
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{netlist}: module {top} has no ports")
    listed = {name.strip() for name in module.group(1).split(",") if name.strip()}
    if listed != declared:
        raise ReportError(f"{netlist}: ports of the module header and of the declarations "
                          f"differ, first {sorted(listed ^ declared)[:5]}")

    seen = {}
    pattern = re.compile(r"^set_(input|output)_delay\s+\S+\s+(.*)\[get_ports \{([^}]*)\}\]\s*$")
    for line in read_text(sdc).splitlines():
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{sdc}: unparsed line '{line}'")
        kind, options, names = match.groups()
        if "-reference_pin" in options.split():
            raise ReportError(f"{sdc}: port delay counted from a register pin: '{line}'")
        limits = {flag for flag in ("-min", "-max") if flag in options.split()} or {"-min", "-max"}
        for name in names.split():
            seen.setdefault((name, kind), set()).update(limits)

    missing = []
    for name, direction in ports.items():
        if name == "clk_i":
            continue
        if seen.get((name, direction), set()) != {"-min", "-max"}:
            missing.append(name)
    if missing:
        raise ReportError(f"{sdc}: {len(missing)} ports lack a minimum or maximum delay, "
                          f"first {missing[:5]}")
    return len(ports) - 1


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Check the routed layout of one unit.")
    parser.add_argument("folder", type=Path, help="flow folder of the unit")
    parser.add_argument("top", help="top module of the unit")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--synthesis", type=Path,
                        help="synthesis folder of the unit (default: ../../syn/UNIT)")
    parser.add_argument("--constraints", type=Path, default=SOURCE_SDC,
                        help="committed constraints that the flow must have read")
    args = parser.parse_args()

    base = Path(args.platform) / args.top / "base"
    reports = args.folder / "reports" / base
    results = args.folder / "results" / base
    logs = args.folder / "logs" / base
    synthesis = args.synthesis or args.folder.parent.parent / "syn" / args.folder.name

    failures = []
    try:
        record = read_commit(args.folder)
        checks_path = reports / "6_layout_checks.rpt"
        sections = parse_checks(checks_path)
        drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
        ports = check_ports(results / "6_final.v", results / "6_final.sdc", args.top)
        size = sections["size"]
        routing = sections["routing"]
        unrouted = count(routing["unrouted_nets"], checks_path, "unrouted_nets")
        routed = count(routing["routed_nets"], checks_path, "routed_nets")
        wiring = count(sections["wiring"]["wiring_faults"], checks_path, "wiring_faults")
        timing = {corner: {key: number(sections[f"timing {corner}"][key], checks_path, key)
                           for key in TIMING_KEYS}
                  for corner in CORNERS}
    except ReportError as error:
        print(f"check_layout: {args.top}: {error}")
        return 1

    # A check that cannot run is a finding, and the figures are still given
    for what, check in (
            ("the commit of the layout", lambda: [f"the layout {problem}"
                                                  for problem in commit_problems(record)]),
            ("the end of the flow", lambda: run_problems(args.folder, "the flow")),
            ("the parasitics", lambda: spef_problems(results / "6_final.spef")),
            ("the netlist against synthesis",
             lambda: check_synthesis(synthesis, args.top, record, results / "1_2_yosys.v")),
            ("the constraints", lambda: check_constraints(args.constraints, results, args.top))):
        try:
            failures += check()
        except ReportError as error:
            failures.append(f"cannot check {what}: {error}")

    if unrouted:
        failures.append(f"{unrouted} unrouted nets, first {routing.get('unrouted_names', [])}")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if wiring:
        failures.append(f"{wiring} faults of the routed metal (opens, dead ends, rings, joints)")

    print(f"{args.top}: {describe_commit(record)}")
    print(f"{args.top}: die {size['die_um']} um, {size['cells']} cells, {size['macros']} macros, "
          f"{routed} routed nets, {unrouted} unrouted, {drc} DRC, {wiring} wiring faults, "
          f"{ports} ports with both delays")
    for corner in CORNERS:
        values = timing[corner]
        texts = sections[f"timing {corner}"]
        print(f"{args.top}: {corner} setup {values['setup_worst_ps']:+.1f} ps "
              f"(total {values['setup_total_ps']:.1f}), hold {values['hold_worst_ps']:+.1f} ps "
              f"(total {values['hold_total_ps']:.1f}), recovery "
              f"{values['recovery_worst_ps']:+.1f} ps, removal {values['removal_worst_ps']:+.1f} ps")
        for kind in ("setup", "hold", "recovery", "removal"):
            value = values[f"{kind}_worst_ps"]
            # A slack written as -0.00 was negative before rounding
            if value < 0 or texts[f"{kind}_worst_ps"].startswith("-"):
                failures.append(f"{kind} slack {value} ps at {corner}")
            elif value >= NO_PATH_PS:
                failures.append(f"no {kind} path was timed at {corner}")
        for kind in ("setup", "hold"):
            if values[f"{kind}_total_ps"] < 0 or texts[f"{kind}_total_ps"].startswith("-"):
                failures.append(f"total negative {kind} slack {values[kind + '_total_ps']} ps "
                                f"at {corner}")

    # The last line stands alone in the summary of make pnr, so it carries the
    # commit and the tree state as well
    state = f"commit {record['commit'][:12]}, tree {record['tree']}"
    if "end_tree" not in record:
        state += ", no end record"
    elif record["end_commit"] != record["commit"] or record["end_tree"] != "clean":
        state += ", changed during the run"
    for failure in failures:
        print(f"check_layout: {args.top}: {failure}")
    if failures:
        print(f"check_layout: {args.top}: fail, {len(failures)} findings, {state}")
        return 1
    print(f"check_layout: {args.top}: pass, {state}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
