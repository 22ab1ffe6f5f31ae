#!/usr/bin/env python3
# =============================================================================
# release_tables.py : RST result tables from the run folders of one commit
# =============================================================================

import argparse
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from datetime import datetime, timezone
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_layout  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
SCRIPT = "syn/release_tables.py"
FLOWS = ("synth", "synth-unit", "layout", "equiv", "gls")
GLS_RUNS = (
    ("reset", "make gls-reset", "reset_outputs_known"),
    ("compiled", "make gls-traffic", "traffic_one_each_way"),
    ("traffic-4state", "make gls-traffic-4state", "traffic_one_each_way"),
)


# A missing or unreadable file or figure, as the layout check reports it
Missing = check_layout.ReportError
read_text = check_layout.read_text


# -----------------------------------------------------------------------------
# Reading
# -----------------------------------------------------------------------------


def key_values(path):
    values = {}
    for line in read_text(path).splitlines():
        item = re.match(r"(\w+)\s+(.*\S)?\s*$", line)
        if item and item.group(1) not in values:
            values[item.group(1)] = item.group(2) or ""
    return values


def figure(values, key, path, kind=float):
    if key not in values:
        raise Missing(f"{path} has no '{key}'")
    text = values[key].split()[0] if values[key] else ""
    try:
        value = kind(text)
    except ValueError:
        raise Missing(f"{path}: '{key}' is '{values[key]}', not a number") from None
    if value != value or abs(value) == float("inf"):
        raise Missing(f"{path}: '{key}' is '{values[key]}', not a finite number")
    return value


def time_figures(path):
    # GNU time writes a line of its own before the format when the command
    # ended with a non-zero exit code, so only the last line is read
    lines = [line for line in read_text(path).splitlines() if line.strip()]
    if not lines:
        raise Missing(f"{path} is empty")
    item = re.fullmatch(r"(?:\w+ )?elapsed_s (\S+) max_rss_kb (\S+)", lines[-1])
    if not item:
        raise Missing(f"{path}: unparsed line '{lines[-1]}'")
    return pair_figures(item, path)


def pair_figures(item, path):
    return (figure({"elapsed_s": item.group(1)}, "elapsed_s", path),
            figure({"max_rss_kb": item.group(2)}, "max_rss_kb", path, int))


class Run:
    """One run folder: its commit record and the files read from it."""

    def __init__(self, name, folder):
        self.name = name
        self.folder = folder
        if not folder.is_dir():
            raise Missing(f"{name}: folder {folder} is missing")
        try:
            self.record = check_layout.read_commit(folder)
        except check_layout.ReportError as error:
            raise Missing(f"{name}: {error}") from None
        try:
            start = datetime.strptime(self.record["time"], "%Y-%m-%dT%H:%M:%SZ")
        except ValueError:
            raise Missing(f"{name}: start time '{self.record['time']}' is not a UTC time") from None
        self.start = start.replace(tzinfo=timezone.utc).timestamp()
        self.read = []

    def path(self, relative):
        path = self.folder / relative
        self.read.append(path)
        return path


# -----------------------------------------------------------------------------
# Flows
# -----------------------------------------------------------------------------

def unit_synth_figures(run):
    size_path = run.path("size.txt")
    size = read_text(size_path).split()
    if not size or size[0] not in ("full", "reduced"):
        raise Missing(f"{size_path} names no size")
    return dict(synth_figures(run), size=size[0])


def synth_figures(run):
    summary = run.path("summary.txt")
    values = key_values(summary)
    elapsed, peak = time_figures(run.path("time.txt"))
    checks = read_text(run.path("checks.txt")).splitlines()
    if not checks or not checks[-1].startswith("checks: "):
        raise Missing(f"{run.folder / 'checks.txt'} has no result line")
    return {
        "cells": figure(values, "cells", summary, int),
        "area": figure(values, "area_um2", summary),
        "registers": figure(values, "registers", summary, int),
        "macros": figure(values, "macros", summary, int),
        "wns": figure(values, "wns_ps", summary),
        "tns": figure(values, "tns_ps", summary),
        "estimate": figure(values, "estimate_slack_ps", summary),
        "failing": figure(values, "failing_endpoints", summary, int),
        "latches": figure(values, "latches", summary, int),
        "unmapped": figure(values, "unmapped", summary, int),
        "checks": "Pass" if checks[-1] == "checks: passed" else "Fail",
        "elapsed": elapsed,
        "memory": peak,
    }


def layout_figures(run, unit):
    top = f"frp_{unit}"
    base = Path("asap7") / top / "base"
    checks_path = run.path(Path("reports") / base / "6_layout_checks.rpt")
    drc_path = run.path(Path("reports") / base / "5_route_drc.rpt")
    route_log = run.path(Path("logs") / base / "5_2_route.log")
    netlist = run.path(Path("results") / base / "6_final.v")
    constraints = run.path(Path("results") / base / "6_final.sdc")
    sections = check_layout.parse_checks(checks_path)
    drc = check_layout.count_drc(drc_path, route_log)
    check_layout.check_ports(netlist, constraints, top)
    size = sections["size"]
    routing = sections["routing"]
    result = {
        "cells": check_layout.count(size["cells"], checks_path, "cells"),
        "macros": check_layout.count(size["macros"], checks_path, "macros"),
        "die": [check_layout.number(text, checks_path, "die_um")
                for text in size["die_um"].split()],
        "routed": check_layout.count(routing["routed_nets"], checks_path, "routed_nets"),
        "unrouted": check_layout.count(routing["unrouted_nets"], checks_path, "unrouted_nets"),
        "drc": drc,
    }
    for corner in check_layout.CORNERS:
        timing = sections[f"timing {corner}"]
        for kind in ("setup", "hold", "recovery", "removal"):
            key = f"{kind}_worst_ps"
            result[f"{kind}_{corner}"] = check_layout.number(timing[key], checks_path, key)

    # The verdict is that of the layout check itself, run again here
    check = subprocess.run([sys.executable, str(ROOT / "syn" / "check_layout.py"),
                            str(run.folder), top], capture_output=True, text=True)
    last = check.stdout.strip().splitlines()[-1:] or [""]
    if check.returncode == 0 and last[0].startswith(f"check_layout: {top}: pass, "):
        result["check"] = "Pass"
    elif (check.returncode == 1 and last[0].startswith(f"check_layout: {top}: fail, ")
          and "cannot check" not in check.stdout):
        result["check"] = "Fail"
    else:
        raise Missing(f"layout check of {unit} could not run: {check.stdout.strip()[-300:]}"
                      f"{check.stderr.strip()[-300:]}")
    result["elapsed"], result["memory"] = time_figures(run.path("time.txt"))
    return result


def equiv_figures(run):
    status_path = run.path("status.txt")
    status = read_text(status_path).strip()
    item = re.fullmatch(r"exit (\d+) run_time_s (\d+)", status)
    if not item:
        raise Missing(f"{status_path}: unparsed status '{status}'")
    run.path("in/net.v")
    elapsed, peak = time_figures(run.path("time.txt"))
    findings = run.folder.parent.parent / "syn" / run.folder.name / "ref.findings"
    dont_care = bool(re.search(r"^(x|undriven|full_case|parallel_case) ",
                               read_text(findings), re.M))
    code = int(item.group(1))
    return {
        "exit": code,
        "result": "Equivalent, exit 0" if code == 0 else f"Not proved, exit {code}",
        "dont_care": dont_care,
        "elapsed": elapsed,
        "memory": peak,
    }


def gls_figures(run, test):
    inputs_path = run.path("inputs.txt")
    netlists = [line.split(" ", 1)[1] for line in read_text(inputs_path).splitlines()
                if line.startswith("netlist ")]
    if len(netlists) != 1 or not netlists[0].endswith("syn/full/frp_root_port.v"):
        raise Missing(f"{inputs_path}: the run took {' '.join(netlists) or 'no netlist'}, "
                      f"not the whole netlist of make synth")
    status_path = run.path("status.txt")
    status = read_text(status_path).strip()
    item = re.fullmatch(r"exit (\d+)", status)
    if not item:
        raise Missing(f"{status_path}: unparsed status '{status}'")
    results_path = run.path("results.xml")
    read_text(results_path)
    try:
        tree = ElementTree.parse(results_path)
    except ElementTree.ParseError as error:
        raise Missing(f"{results_path}: {error}") from None
    cases = [case for case in tree.iter("testcase") if case.get("name") == test]
    if not cases:
        raise Missing(f"{results_path}: test {test} did not run")
    failed = any(case.find("failure") is not None or case.find("error") is not None
                 or case.find("skipped") is not None for case in cases)
    result = {
        "exit": int(item.group(1)),
        "passed": int(item.group(1)) == 0 and not failed,
        "simulated": simulated_ns(cases[0], results_path),
    }
    result["elapsed"], result["memory"] = time_figures(run.path("time.txt"))
    result["build"] = None
    if run.folder.name == "compiled":
        build_path = run.path("build_time.txt")
        steps = [line for line in read_text(build_path).splitlines() if line.strip()]
        if len(steps) != 2:
            raise Missing(f"{build_path} holds {len(steps)} lines, not the compile and the build")
        times = [time_figures_line(line, build_path) for line in steps]
        result["build"] = (sum(t[0] for t in times), max(t[1] for t in times))
    return result


def simulated_ns(case, path):
    properties = {item.get("name"): item.get("value") for item in case.iter("property")}
    if properties.get("sim_time_unit") != "ns":
        raise Missing(f"{path}: {case.get('name')} gives no simulated time in ns")
    return figure(properties, "sim_time_duration", path)


def time_figures_line(line, path):
    item = re.fullmatch(r"\w+ elapsed_s (\S+) max_rss_kb (\S+)", line)
    if not item:
        raise Missing(f"{path}: unparsed line '{line}'")
    return pair_figures(item, path)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------

def table(header, rows):
    columns = list(zip(header, *rows))
    widths = [max(len(cell) for cell in column) for column in columns]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip(),
             rule]
    for row in rows:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def count(value):
    return f"{value:,}"


def slack(value):
    return f"{value:+,.1f}"


def seconds(value):
    return f"{value:,.1f}" if value < 100 else f"{value:,.0f}"


def memory(kilobytes):
    return f"{kilobytes / 1024:,.0f}"


def heading(text, underline):
    return f"{text}\n{underline * len(text)}"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def default_units():
    text = (ROOT / "syn" / "asap7.mk").read_text().replace("\\\n", " ")
    item = re.search(r"^SYN_UNITS\s*:?=\s*(.*)$", text, re.M)
    if not item or not item.group(1).split():
        sys.exit("release_tables: no SYN_UNITS in syn/asap7.mk")
    return item.group(1).split()


def git(*arguments):
    result = subprocess.run(["git", "-C", str(ROOT), *arguments], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"release_tables: git {' '.join(arguments)} failed: {result.stderr.strip()}")
    return result.stdout.strip()


def main():
    parser = argparse.ArgumentParser(
        description="Write RST tables of the synthesis, layout, equivalence and netlist "
                    "simulation runs of one commit, or fail with every reason.")
    parser.add_argument("--build", type=Path, default=ROOT / "build", help="build folder")
    parser.add_argument("--units", nargs="+", help="units to give (default SYN_UNITS)")
    parser.add_argument("--flows", nargs="+", choices=FLOWS, default=list(FLOWS),
                        help="tables to write (default all)")
    parser.add_argument("--commit", help="commit every run must name (default HEAD)")
    parser.add_argument("--output", type=Path, help="file to write (default standard output)")
    args = parser.parse_args()

    units = args.units or default_units()
    unknown = sorted(set(units) - set(default_units()))
    if unknown:
        sys.exit(f"release_tables: not units of syn/asap7.mk: {' '.join(unknown)}")
    commit = git("rev-parse", "--verify", (args.commit or "HEAD") + "^{commit}")
    subject = git("log", "-1", "--format=%s", commit)
    short = commit[:12]

    problems = []
    runs = []
    figures = {}

    def collect(flow, name, folder, reader, *extra):
        try:
            run = Run(name, folder)
        except Missing as error:
            problems.append(str(error))
            return
        runs.append(run)
        try:
            figures[(flow, name)] = reader(run, *extra)
        except Missing as error:
            problems.append(f"{name}: {error}")

    build = args.build
    if "synth" in args.flows:
        collect("synth", "synth", build / "syn" / "full", synth_figures)
    for unit in units:
        if "synth-unit" in args.flows:
            collect("synth-unit", f"synth-unit {unit}", build / "syn" / unit, unit_synth_figures)
        if "layout" in args.flows:
            collect("layout", f"pnr-layout {unit}", build / "pnr" / unit, layout_figures, unit)
        if "equiv" in args.flows:
            collect("equiv", f"equiv-unit {unit}", build / "eq" / unit, equiv_figures)
    if "gls" in args.flows:
        for folder, target, test in GLS_RUNS:
            collect("gls", target, build / "gls" / folder, gls_figures, test)

    # Every run on the one commit, on a clean tree, and every file read
    # written during that run and not before it
    for run in runs:
        record = run.record
        if record["commit"] != commit:
            problems.append(f"{run.name}: ran on commit {record['commit'][:12]}, "
                            f"not {commit[:12]}")
        if record["tree"] != "clean":
            problems.append(f"{run.name}: ran on a {record['tree']} tree "
                            f"({', '.join(record['changed'][:5]) or 'state not read'})")
        if "end_tree" not in record or "end_commit" not in record:
            problems.append(f"{run.name}: the run did not finish or wrote no end record")
        elif record["end_commit"] != record["commit"] or record["end_tree"] != "clean":
            problems.append(f"{run.name}: at the end of the run the tree was "
                            f"{record['end_tree']} on commit {record['end_commit'][:12]}")
        for path in run.read:
            if path.is_file() and os.stat(path).st_mtime < run.start - 1:
                problems.append(f"{run.name}: {path} predates the run's commit record")

    # A layout must follow the synthesis of its unit, and equivalence its layout
    starts = {run.name: run.start for run in runs}
    for unit in units:
        for earlier, later in ((f"synth-unit {unit}", f"pnr-layout {unit}"),
                               (f"pnr-layout {unit}", f"equiv-unit {unit}")):
            if earlier in starts and later in starts and starts[later] < starts[earlier]:
                problems.append(f"{later} started before {earlier}")
    for _, target, _ in GLS_RUNS:
        if "synth" in starts and target in starts and starts[target] < starts["synth"]:
            problems.append(f"{target} started before synth")

    if problems:
        missing = [unit for unit in units
                   if not all((build / kind / unit).is_dir() for kind, flow in
                              (("syn", "synth-unit"), ("pnr", "layout"), ("eq", "equiv"))
                              if flow in args.flows)]
        for problem in problems:
            print(f"release_tables: {problem}", file=sys.stderr)
        if missing:
            print(f"release_tables: units without every run folder: {' '.join(missing)}",
                  file=sys.stderr)
        print(f"release_tables: {len(problems)} problems, no tables written", file=sys.stderr)
        return 1

    text = [f".. Generated by {SCRIPT} from the run folders of commit {commit}.",
            ".. Edit the generator, not this text.", "",
            f"The following tables were generated by ``{SCRIPT}`` from the run folders of "
            f"commit {short} (\"{subject}\"). Every run was made on that commit with no "
            f"change to tracked files. Run times are wall times, and peak memory is the "
            f"largest resident size of one process of the run."]

    if "synth" in args.flows:
        values = figures[("synth", "synth")]
        rows = [("Cells", count(values["cells"])),
                ("Registers", count(values["registers"])),
                ("Area, cells and macros", f"{values['area']:,.1f} um2"),
                ("Macros", count(values["macros"])),
                ("Netlist slack (WNS)", f"{slack(values['wns'])} ps"),
                ("Total negative slack", f"{values['tns']:,.1f} ps"),
                ("Failing endpoints", count(values["failing"])),
                ("Layout estimate slack", f"{slack(values['estimate'])} ps"),
                ("Latches, unmapped cells", f"{values['latches']}, {values['unmapped']}"),
                ("Synthesis checks", values["checks"]),
                ("Run time", f"{seconds(values['elapsed'])} s"),
                ("Peak memory", f"{memory(values['memory'])} MB")]
        text += ["", heading("Whole Design", "-"), "",
                 f"The following table gives the whole design by ``make synth`` at commit {short}.", "",
                 table(("Figure", "Value"), rows)]

    if "synth-unit" in args.flows:
        rows = []
        for unit in units:
            values = figures[("synth-unit", f"synth-unit {unit}")]
            rows.append((unit, values["size"], count(values["cells"]), f"{values['area']:,.1f}",
                         count(values["registers"]), slack(values["wns"]),
                         slack(values["estimate"]), count(values["failing"]), values["checks"],
                         seconds(values["elapsed"]), memory(values["memory"])))
        text += ["", heading("Units, Synthesis", "-"), "",
                 "The following table gives each unit by ``make synth-unit UNIT=<unit>``, as "
                 f"``make pnr-unit`` ran it at commit {short}.", "",
                 table(("Unit", "Size", "Cells", "Area (um2)", "Registers", "WNS (ps)",
                        "Estimate (ps)", "Failing", "Checks", "Time (s)", "Memory (MB)"), rows)]

    if "layout" in args.flows:
        rows = []
        for unit in units:
            values = figures[("layout", f"pnr-layout {unit}")]
            rows.append((unit, count(values["cells"]), count(values["macros"]),
                         f"{values['die'][0]:.2f} x {values['die'][1]:.2f}",
                         count(values["routed"]), count(values["unrouted"]), count(values["drc"]),
                         slack(values["setup_WC"]), slack(values["hold_WC"]),
                         slack(values["recovery_WC"]), slack(values["removal_WC"]),
                         slack(values["setup_BC"]), slack(values["hold_BC"]),
                         slack(values["recovery_BC"]), slack(values["removal_BC"]), values["check"],
                         seconds(values["elapsed"]), memory(values["memory"])))
        text += ["", heading("Units, Layout", "-"), "",
                 "The following table gives each unit by ``make pnr-layout UNIT=<unit>`` and "
                 f"``make pnr-check UNIT=<unit>`` at commit {short}. Slacks are the worst at "
                 "each corner, in ps.", "",
                 table(("Unit", "Cells", "Macros", "Die (um)", "Routed", "Unrouted",
                        "DRC", "Setup WC", "Hold WC", "Recovery WC", "Removal WC",
                        "Setup BC", "Hold BC", "Recovery BC", "Removal BC", "Check",
                        "Time (s)", "Memory (MB)"), rows)]

    if "equiv" in args.flows:
        rows = []
        for unit in units:
            values = figures[("equiv", f"equiv-unit {unit}")]
            rows.append((unit, "Yes" if values["dont_care"] else "No", values["result"],
                         seconds(values["elapsed"]), memory(values["memory"])))
        text += ["", heading("Units, Equivalence", "-"), "",
                 "The following table gives each routed unit against its RTL by "
                 f"``make equiv-unit UNIT=<unit>`` at commit {short}.", "",
                 table(("Unit", "Reference x free", "Result", "Time (s)", "Memory (MB)"), rows)]

    if "gls" in args.flows:
        rows = []
        for _, target, test in GLS_RUNS:
            values = figures[("gls", target)]
            build_text = (f"{seconds(values['build'][0])} s, {memory(values['build'][1])} MB"
                          if values["build"] else "Within the run")
            rows.append((f"``{target}``", test,
                         "Pass" if values["passed"] else f"Fail, exit {values['exit']}",
                         f"{values['simulated']:,.0f}", build_text,
                         seconds(values["elapsed"]), memory(values["memory"])))
        text += ["", heading("Netlist Simulation", "-"), "",
                 f"The following table gives the netlist simulations of ``make gls`` at commit {short}.", "",
                 table(("Target", "Test", "Result", "Simulated (ns)", "Compile",
                        "Run (s)", "Memory (MB)"), rows)]

    output = "\n".join(text) + "\n"
    if args.output:
        args.output.write_text(output)
    else:
        sys.stdout.write(output)
    return 0


if __name__ == "__main__":
    sys.exit(main())
