#!/usr/bin/env python3
# =============================================================================
# run.py : applies each mutant to a copy and runs its test
# =============================================================================
"""Run the deliberate test bugs of mutants.csv.

The rows of the top level are applied together to copies of their files
under build/mutants/shared/, each behind its own plusarg (+frp_mutant_<id>)
in the copy, and the top is built once from those copies. Each row's test
then runs on that one model with the row's plusarg, so only that row's
fault is live. The most used test of those rows also runs on that model
with no plusarg, and when it fails no row of that build counts as killed.
A row whose line cannot be put behind a plusarg, and every
unit testbench row, is applied alone to its own copy under
build/mutants/<id>/ and built alone. A row whose old text has moved to
another line of its file, and stands there once, is applied there. The
outcome is one of:

  killed       the test failed (its cycle watchdog included)
  survived     the test passed
  build error  the copy did not build, which is no kill
  time-out     the wall-clock limit ran out, which is no kill
  line gone    the old text is no longer at its line
  unjudged     the row's test is a known failure of the unmutated design,
               so its failure says nothing about the fault; it is not run

The exit status is non-zero when any row of a unit listed in enabled.txt
ends other than killed, unless the row is waived. A row is waived when its
note starts with "waived:" and gives the reason. At most two rows may be
waived, and a waived row still runs. An enabled unit with no row in the
table also gives a non-zero status, because it would gate nothing.

With --no-assert the copies are built with the assertion macros and the
simulator's checks of unique and priority case off, under a work folder of
their own, to show whether a test sees a row's fault at the ports.

Usage: run.py [ID ...] [--unit UNIT] [--jobs N] [--timeout SECONDS] [--alone] [--no-assert]
With FRP_MUTANT_TABLE set, the rows come from that table instead.
"""

import argparse
import concurrent.futures
import csv
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
# FRP_MUTANT_TABLE names another table of deliberate test bugs, such as the
# probes of probes.csv, which then build under a folder of their own.
TABLE = Path(os.environ.get("FRP_MUTANT_TABLE", HERE / "mutants.csv")).resolve()
ENABLED = HERE / "enabled.txt"
WORK = ROOT / "build" / ("mutants" if TABLE.name == "mutants.csv" else TABLE.stem)
SHARED = WORK / "shared"
TOP_TESTS = ROOT / "dv" / "tests" / "top"
# A row whose test hangs runs to the testbench's 300,000-cycle watchdog, which
# took up to 985 s a row on a loaded machine, so the wall-clock limit leaves
# room above that. A row that reaches it still fails the run.
TIMEOUT = 2400
BUILD_TIMEOUT = 3600
WAIVER = "waived:"
MAX_WAIVERS = 2
PLUSARG = "frp_mutant_"
NO_ASSERT = False


# =============================================================================
# Table
# =============================================================================

def read_table():
    rows = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(rows))


def waived(row):
    return row.get("note", "").strip().lower().startswith(WAIVER)


def enabled_units():
    if not ENABLED.exists():
        return set()
    units = set()
    for line in ENABLED.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


def is_top(row):
    return row["test"].startswith("top::")


def known_failure(row):
    """True when the row's test fails on the unmutated design."""
    import conftest

    return row["test"].rpartition("::")[2] in conftest.known_failures()


def assertions_off():
    global NO_ASSERT, WORK, SHARED
    NO_ASSERT = True
    WORK = WORK.with_name(WORK.name + "_noassert")
    SHARED = WORK / "shared"


def checked(build_args):
    """The build's arguments, with the RTL assertions off under --no-assert."""
    if not NO_ASSERT:
        return build_args
    return [arg for arg in build_args if arg != "--assert"] + ["--no-assert-case", "+define+FRP_NO_ASSERT"]


# =============================================================================
# Applying a row
# =============================================================================

def locate(lines, row):
    """Line index of the row's old text: its own line, or the one place it moved to."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == row["old_text"]:
        return index
    places = [number for number, text in enumerate(lines) if text == row["old_text"]]
    if len(places) == 1:
        return places[0]
    return None


def condition_span(text):
    """Start and end of the condition of the first if in a line, parentheses excluded."""
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), position
    return None


ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[^=<>!;()]*?\S)\s*(<=|=)\s*(.*?);\s*$")


def guarded(row):
    """The row's line with old and new behind the row's plusarg, or None when it has no such form.

    An if condition is chosen whole, and so is the right-hand side of an
    assignment, so that both stay in the same expression context.
    """
    old, new = row["old_text"], row["new_text"]
    select = f'$test$plusargs("{PLUSARG}{row["id"]}")'
    old_span, new_span = condition_span(old), condition_span(new)
    if old_span and new_span:
        if old[:old_span[0]] == new[:new_span[0]] and old[old_span[1]:] == new[new_span[1]:]:
            old_condition = old[old_span[0]:old_span[1]]
            new_condition = new[new_span[0]:new_span[1]]
            return (old[:old_span[0]] + f"{select} ? ({new_condition}) : ({old_condition})"
                    + old[old_span[1]:])
        return None
    old_match, new_match = ASSIGNMENT.match(old), ASSIGNMENT.match(new)
    if old_match and new_match and old_match.group(1, 2) == new_match.group(1, 2):
        left, operator, old_right = old_match.groups()
        return f"{left} {operator} {select} ? ({new_match.group(3)}) : ({old_right});"
    return None


def prepare(row):
    """Copy the row's file alone and apply the row. Returns the copy, or None if the line is gone."""
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    lines = (ROOT / row["file"]).read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    lines[index] = row["new_text"]
    target = copy / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("\n".join(lines))
    return copy


def prepare_shared(rows):
    """Apply the rows behind their plusargs to shared copies.

    Returns the rows applied there and a reason for each row that was not.
    """
    if SHARED.exists():
        shutil.rmtree(SHARED)
    applied, left = [], {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for name, file_rows in by_file.items():
        lines = (ROOT / name).read_text().split("\n")
        changed = False
        for row in file_rows:
            index = locate(lines, row)
            if index is None:
                left[row["id"]] = "line gone"
                continue
            text = guarded(row)
            if text is None:
                left[row["id"]] = "no plusarg form"
                continue
            lines[index] = text
            applied.append(row)
            changed = True
        if changed:
            target = SHARED / name
            target.parent.mkdir(parents=True, exist_ok=True)
            target.write_text("\n".join(lines))
    return applied, left


def swap(sources, names, copy):
    """The source list with each named file replaced by its copy."""
    out = list(sources)
    for name in names:
        original = str((ROOT / name).resolve())
        if original not in out:
            raise BuildFailed(f"{name} is not in the file list")
        out[out.index(original)] = str(copy / name)
    return out


# =============================================================================
# Child processes: a build, a row's test
# =============================================================================

class BuildFailed(Exception):
    pass


def setup_child(coverage):
    # Built with the coverage counters of the test target, so that the
    # compiler cache filled by that build serves what it can.
    os.environ["FRP_COVERAGE_DIR"] = str(coverage)
    sys.path.insert(0, str(ROOT / "dv" / "unit" / "dl_common"))
    import conftest

    for folder in (ROOT / "dv" / "env", ROOT / "dv" / "model", TOP_TESTS):
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))
    return conftest


def build_top(conftest, copy, names, build_dir):
    from cocotb_tools.runner import get_runner

    sources, includes = conftest.read_filelist(conftest.FILELIST, ROOT, [], [])
    sources = swap(sources, names, copy)
    runner = get_runner("verilator")
    try:
        runner.build(sources=sources, includes=includes, hdl_toplevel=conftest.TOPLEVEL,
                     build_dir=build_dir, build_args=checked(conftest.TOP_BUILD_ARGS), log_file=build_dir / "build.log")
    except (SystemExit, Exception) as exc:
        raise BuildFailed(f"{type(exc).__name__}: {exc}") from exc
    return runner


def test_top(conftest, runner, row, folder, build_dir, extra_plusargs):
    module, _, test = row["test"].partition("::")[2].partition("::")
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    if results.exists():
        results.unlink()
    seed = conftest.test_seed(f"{module}.{test}")
    try:
        runner.test(test_module=module, hdl_toplevel=conftest.TOPLEVEL, hdl_toplevel_lang="verilog",
                    test_dir=TOP_TESTS, build_dir=build_dir, test_filter=f"^{module}\\.{test}$", seed=seed,
                    plusargs=conftest.plusargs(module, test, seed) + extra_plusargs,
                    results_xml=str(results), log_file=folder / "test.log")
    except (SystemExit, RuntimeError):
        pass
    return conftest.parse_results(results, test)


def child_shared_build(ids):
    """Build the shared copies; prints one JSON line."""
    rows = [row for row in read_table() if row["id"] in ids]
    conftest = setup_child(SHARED / "coverage")
    names = sorted({row["file"] for row in rows})
    start = time.monotonic()
    try:
        build_top(conftest, SHARED, names, SHARED / "sim")
        report = {"built": True, "message": ""}
    except BuildFailed as exc:
        report = {"built": False, "message": str(exc)[-400:]}
    print(json.dumps({**report, "build_s": round(time.monotonic() - start)}))


def child_shared_test(row_id):
    """Run one row's test on the shared build with its plusarg; prints one JSON line."""
    row = next(r for r in read_table() if r["id"] == row_id)
    folder = WORK / row_id
    conftest = setup_child(folder / "coverage")
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    runner.build_dir = SHARED / "sim"
    runner.hdl_toplevel = conftest.TOPLEVEL
    start = time.monotonic()
    passed, message = test_top(conftest, runner, row, folder, SHARED / "sim", [f"+{PLUSARG}{row_id}"])
    outcome = "survived" if passed else "killed"
    print(json.dumps({"outcome": outcome, "message": message[:400], "test_s": round(time.monotonic() - start)}))


def child_control(test):
    """Run a test on the shared build with no plusarg; prints one JSON line."""
    folder = WORK / "control"
    conftest = setup_child(folder / "coverage")
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    runner.build_dir = SHARED / "sim"
    runner.hdl_toplevel = conftest.TOPLEVEL
    passed, message = test_top(conftest, runner, {"test": test}, folder, SHARED / "sim", [])
    print(json.dumps({"passed": passed, "message": message[:400]}))


def child_alone(row_id):
    """Build the row's own copy and run its test; prints one JSON line."""
    row = next(r for r in read_table() if r["id"] == row_id)
    copy = WORK / row_id
    conftest = setup_child(copy / "coverage")
    scope, _, rest = row["test"].partition("::")
    times = {}
    try:
        if scope == "top":
            start = time.monotonic()
            try:
                runner = build_top(conftest, copy, [row["file"]], copy / "sim")
            finally:
                times["build_s"] = round(time.monotonic() - start)
            start = time.monotonic()
            passed, message = test_top(conftest, runner, row, copy, copy / "sim", [])
            times["test_s"] = round(time.monotonic() - start)
        else:
            passed, message = run_unit(copy, row, scope, rest, times)
    except BuildFailed as exc:
        print(json.dumps({"outcome": "build error", "message": str(exc)[-400:], **times}))
        return
    outcome = "survived" if passed else "killed"
    print(json.dumps({"outcome": outcome, "message": message[:400], **times}))


def run_unit(copy, row, unit, test, times):
    import unit_runner

    build_dir = copy / "sim"
    original = unit_runner.sources

    def mutated(name, rtl_root=ROOT):
        files, includes = original(name, rtl_root)
        return swap(files, [row["file"]], copy), includes

    unit_runner.sources = mutated
    unit_runner.BUILD_ARGS = checked(unit_runner.BUILD_ARGS)
    start = time.monotonic()
    try:
        runner = unit_runner.build(unit, build_dir=build_dir)
    except BuildFailed:
        raise
    except (SystemExit, Exception) as exc:
        raise BuildFailed(f"{type(exc).__name__}: {exc}") from exc
    finally:
        times["build_s"] = round(time.monotonic() - start)
    start = time.monotonic()
    result = unit_runner.run(runner, unit, test, build_dir=build_dir)
    times["test_s"] = round(time.monotonic() - start)
    return result


# =============================================================================
# Driver
# =============================================================================

def spawn(arguments, timeout):
    """Run a child of this script; its last JSON line, or None with its output tail."""
    command = [sys.executable, str(Path(__file__).resolve())] + arguments + (["--no-assert"] if NO_ASSERT else [])
    start = time.monotonic()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout, cwd=ROOT)
    except subprocess.TimeoutExpired:
        return None, f"no result within {timeout} s", timeout
    wall = round(time.monotonic() - start)
    for line in reversed(result.stdout.splitlines()):
        if line.startswith("{"):
            return json.loads(line), "", wall
    return None, (result.stderr or result.stdout)[-400:], wall


def run_row(row, timeout, shared):
    """Outcome, message and timings of one row."""
    if row["id"] in shared:
        report, tail, wall = spawn(["--shared-test", row["id"]], timeout)
    else:
        if prepare(row) is None:
            return {"outcome": "line gone", "message": "old text not found at its line"}
        report, tail, wall = spawn(["--alone", "--child", row["id"]], timeout)
    if report is None:
        outcome = "time-out" if wall >= timeout else "build error"
        # A child that died without a verdict ran nothing that counts
        return {"outcome": outcome, "message": tail, "wall_s": wall}
    return {**report, "wall_s": wall}


def seconds(report, key):
    return f"{report[key]:>5}" if key in report else f"{'-':>5}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="rows to run (all when none is named)")
    parser.add_argument("--unit", action="append", help="run the rows of this unit only")
    parser.add_argument("--timeout", type=int, default=TIMEOUT, help="wall-clock limit per row, seconds")
    parser.add_argument("--jobs", type=int, default=1, help="rows run side by side")
    parser.add_argument("--alone", action="store_true", help="build every row alone")
    parser.add_argument("--no-assert", action="store_true", help="build the copies with the RTL assertions off")
    parser.add_argument("--child", help=argparse.SUPPRESS)
    parser.add_argument("--shared-build", nargs="+", help=argparse.SUPPRESS)
    parser.add_argument("--shared-test", help=argparse.SUPPRESS)
    parser.add_argument("--control", help=argparse.SUPPRESS)
    args = parser.parse_args()
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    if args.no_assert:
        assertions_off()
    if args.child:
        child_alone(args.child)
        return 0
    if args.shared_build:
        child_shared_build(args.shared_build)
        return 0
    if args.shared_test:
        child_shared_test(args.shared_test)
        return 0
    if args.control:
        child_control(args.control)
        return 0
    rows = read_table()
    enabled = enabled_units()
    # An enabled unit without a row would pass without gating anything
    wanted = set(args.unit) if args.unit else (set() if args.ids else enabled)
    empty = sorted((wanted & enabled) - {row["unit"] for row in rows})
    for unit in empty:
        print(f"{unit} is listed in {ENABLED.name} but has no row in {TABLE.name}")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if not rows:
        print("no mutant selected")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    if NO_ASSERT:
        print(f"assertions off in every build of this run, under {WORK.relative_to(ROOT)}", flush=True)
    done = {}
    began = time.monotonic()

    runnable = []
    for row in rows:
        if known_failure(row):
            done[row["id"]] = {"outcome": "unjudged",
                               "message": "the test is a known failure of the unmutated design"}
        else:
            runnable.append(row)

    # One build of every top-level row behind its plusarg
    shared = set()
    top_rows = [row for row in runnable if is_top(row)]
    if top_rows and not args.alone:
        applied, left = prepare_shared(top_rows)
        for row_id, reason in left.items():
            print(f"{row_id}  built alone: {reason}", flush=True)
        if applied:
            report, tail, wall = spawn(["--shared-build"] + [row["id"] for row in applied], BUILD_TIMEOUT)
            if report is not None and report["built"]:
                shared = {row["id"] for row in applied}
                print(f"shared build of {len(applied)} rows: {report['build_s']} s", flush=True)
            else:
                message = report["message"] if report else tail
                print(f"shared build failed, every row built alone: {message}", flush=True)

    def one(row):
        report = run_row(row, args.timeout, shared)
        print(f"{row['id']}  {row['unit']:<10}  {report['outcome']:<11}  {seconds(report, 'wall_s')} s  "
              f"{row['test']}", flush=True)
        return report

    # Rows named on the command line run in that order. Otherwise the rows
    # built alone start first, the top-level ones before the unit ones.
    if args.ids:
        order = sorted(runnable, key=lambda row: args.ids.index(row["id"]))
    else:
        order = sorted(runnable, key=lambda row: (row["id"] in shared, not is_top(row)))
    # The most used test of the shared rows also runs on the shared build
    # with no plusarg. It must pass, or no kill on that build counts.
    control = None
    if shared:
        tests = [row["test"] for row in runnable if row["id"] in shared]
        control = max(sorted(set(tests)), key=tests.count)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        control_future = pool.submit(spawn, ["--control", control], args.timeout) if control else None
        futures = {pool.submit(one, row): row["id"] for row in order}
        for future in concurrent.futures.as_completed(futures):
            done[futures[future]] = future.result()
        if control_future is not None:
            report, tail, _ = control_future.result()
            if report is None or not report["passed"]:
                reason = f"{control} fails on the shared build with no plusarg: {report['message'] if report else tail}"
                print(reason, flush=True)
                for row_id in shared:
                    done[row_id] = {**done[row_id], "outcome": "build error", "message": reason}
            else:
                print(f"{control} passes on the shared build with no plusarg", flush=True)
    elapsed = round(time.monotonic() - began)
    print()
    print(f"{'id':<4}  {'unit':<10}  {'operator':<19}  {'class':<8}  {'outcome':<20}  "
          f"{'build':>5}  {'test':>5}  {'wall':>5}  test")
    failing = []
    for row in rows:
        report = done[row["id"]]
        outcome = report["outcome"]
        shown = f"{outcome} (waived)" if waived(row) and outcome != "killed" else outcome
        print(f"{row['id']:<4}  {row['unit']:<10}  {row['operator']:<19}  {row['class']:<8}  {shown:<20}  "
              f"{seconds(report, 'build_s')}  {seconds(report, 'test_s')}  {seconds(report, 'wall_s')}  "
              f"{row['test']}")
        if row["unit"] in enabled and outcome != "killed" and not waived(row):
            failing.append((row, outcome, report["message"]))
    killed = sum(1 for report in done.values() if report["outcome"] == "killed")
    waivers = [row["id"] for row in read_table() if waived(row)]
    print(f"\n{killed} of {len(rows)} killed, {len(waivers)} of the table waived, "
          f"{len(shared)} rows on the shared build, {elapsed} s on {args.jobs} jobs"
          + (", assertions off" if NO_ASSERT else ""))
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} rows waived ({', '.join(waivers)}), at most {MAX_WAIVERS} allowed")
        failing.append(({"id": "table", "unit": "all"}, "too many waivers", ""))
    for unit in empty:
        failing.append(({"id": "table", "unit": unit}, "enabled unit without a row", ""))
    for row, outcome, message in failing:
        print(f"{row['id']} ({row['unit']}, enabled): {outcome}: {message}")
    summary = WORK / "summary.json"
    summary.write_text(json.dumps([{"id": row["id"], "unit": row["unit"], **done[row["id"]]} for row in rows],
                                  indent=1))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
