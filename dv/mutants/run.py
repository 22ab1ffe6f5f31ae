#!/usr/bin/env python3
# =============================================================================
# run.py : applies each mutant to a copy and runs its test
# =============================================================================
"""Run the deliberate test bugs of mutants.csv.

Every row is applied to its own copy of the row's file under
build/mutants/<id>/, and the row's test is run on a build that takes that copy
in place of the file. A row whose old text has moved to another line of its
file, and stands there once, is applied there. The outcome is one of:

  killed       the test failed (its cycle watchdog included)
  survived     the test passed
  build error  the copy did not build, which is no kill
  time-out     the wall-clock limit ran out, which is no kill
  line gone    the old text is no longer at its line

The exit status is non-zero when any row of a unit listed in enabled.txt
ends other than killed, unless the row is waived. A row is waived when its
note starts with "waived:" and gives the reason. At most two rows may be
waived, and a waived row still runs.

Usage: run.py [ID ...] [--unit UNIT] [--jobs N] [--timeout SECONDS]
"""

import argparse
import concurrent.futures
import csv
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.csv"
ENABLED = HERE / "enabled.txt"
WORK = ROOT / "build" / "mutants"
TOP_TESTS = ROOT / "dv" / "tests" / "top"
TIMEOUT = 1200
WAIVER = "waived:"
MAX_WAIVERS = 2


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


# =============================================================================
# One mutant, run in a child process
# =============================================================================

def locate(row):
    """Line index of the row's old text: its own line, or the one place it moved to."""
    lines = (ROOT / row["file"]).read_text().split("\n")
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == row["old_text"]:
        return lines, index
    places = [number for number, text in enumerate(lines) if text == row["old_text"]]
    if len(places) == 1:
        return lines, places[0]
    return lines, None


def prepare(row):
    """Copy the row's file and apply the row. Returns the copy, or None if the line is gone.

    Only the mutated file is copied. Every other source keeps its path, so the
    simulator's output for the untouched modules is the same as the main
    build's and the compiler cache serves it.
    """
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    lines, index = locate(row)
    if index is None:
        return None
    lines[index] = row["new_text"]
    target = copy / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("\n".join(lines))
    return copy


def swap(sources, row, copy):
    """The source list with the row's file replaced by its mutated copy."""
    original = str((ROOT / row["file"]).resolve())
    if original not in sources:
        raise BuildFailed(f"{row['file']} is not in the file list")
    return [str(copy / row["file"]) if name == original else name for name in sources]


def child(row_id):
    """Build the mutated copy and run the row's test; prints one JSON line."""
    row = next(r for r in read_table() if r["id"] == row_id)
    copy = WORK / row_id
    # Built with the coverage counters of the test target, so that the
    # compiler cache filled by that build serves every untouched module.
    os.environ["FRP_COVERAGE_DIR"] = str(copy / "coverage")
    scope, _, rest = row["test"].partition("::")
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    sys.path.insert(0, str(ROOT / "dv" / "unit" / "dl_common"))
    try:
        if scope == "top":
            passed, message = run_top(copy, row, rest)
        else:
            passed, message = run_unit(copy, row, scope, rest)
    except BuildFailed as exc:
        print(json.dumps({"outcome": "build error", "message": str(exc)[-400:]}))
        return
    outcome = "survived" if passed else "killed"
    print(json.dumps({"outcome": outcome, "message": message[:400]}))


class BuildFailed(Exception):
    pass


def run_unit(copy, row, unit, test):
    import unit_runner

    build_dir = copy / "sim"
    original = unit_runner.sources

    def mutated(name, rtl_root=ROOT):
        files, includes = original(name, rtl_root)
        return swap(files, row, copy), includes

    unit_runner.sources = mutated
    try:
        runner = unit_runner.build(unit, build_dir=build_dir)
    except BuildFailed:
        raise
    except (SystemExit, Exception) as exc:
        raise BuildFailed(f"{type(exc).__name__}: {exc}") from exc
    return unit_runner.run(runner, unit, test, build_dir=build_dir)


def run_top(copy, row, test_id):
    import conftest
    from cocotb_tools.runner import get_runner

    module, _, test = test_id.partition("::")
    build_dir = copy / "sim"
    sources, includes = conftest.read_filelist(conftest.FILELIST, ROOT, [], [])
    sources = swap(sources, row, copy)
    runner = get_runner("verilator")
    try:
        runner.build(sources=sources, includes=includes, hdl_toplevel=conftest.TOPLEVEL,
                     build_dir=build_dir, build_args=conftest.BUILD_ARGS, log_file=build_dir / "build.log")
    except (SystemExit, Exception) as exc:
        raise BuildFailed(f"{type(exc).__name__}: {exc}") from exc
    for folder in (ROOT / "dv" / "env", ROOT / "dv" / "model", TOP_TESTS):
        if str(folder) not in sys.path:
            sys.path.insert(0, str(folder))
    results = build_dir / "results.xml"
    seed = conftest.test_seed(f"{module}.{test}")
    try:
        runner.test(test_module=module, hdl_toplevel=conftest.TOPLEVEL, hdl_toplevel_lang="verilog",
                    test_dir=TOP_TESTS, build_dir=build_dir, test_filter=f"^{module}\\.{test}$", seed=seed,
                    plusargs=conftest.plusargs(module, test, seed),
                    results_xml=str(results), log_file=build_dir / "test.log")
    except (SystemExit, RuntimeError):
        pass
    return conftest.parse_results(results, test)


# =============================================================================
# Driver
# =============================================================================

def run_row(row, timeout):
    if prepare(row) is None:
        return "line gone", "old text not found at its line"
    command = [sys.executable, str(Path(__file__).resolve()), "--child", row["id"]]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout, cwd=ROOT)
    except subprocess.TimeoutExpired:
        return "time-out", f"no result within {timeout} s"
    for line in reversed(result.stdout.splitlines()):
        if line.startswith("{"):
            report = json.loads(line)
            return report["outcome"], report["message"]
    # A child that died without a verdict ran nothing that counts
    return "build error", (result.stderr or result.stdout)[-400:]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="rows to run (all when none is named)")
    parser.add_argument("--unit", action="append", help="run the rows of this unit only")
    parser.add_argument("--timeout", type=int, default=TIMEOUT, help="wall-clock limit per row, seconds")
    parser.add_argument("--jobs", type=int, default=1, help="rows run side by side")
    parser.add_argument("--child", help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.child:
        child(args.child)
        return 0
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if not rows:
        print("no mutant selected")
        return 1
    enabled = enabled_units()
    WORK.mkdir(parents=True, exist_ok=True)
    done = {}

    def one(row):
        outcome, message = run_row(row, args.timeout)
        print(f"{row['id']}  {row['unit']:<10}  {outcome:<11}  {row['test']}", flush=True)
        return outcome, message

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(one, row): row["id"] for row in rows}
        for future in concurrent.futures.as_completed(futures):
            done[futures[future]] = future.result()
    results = [(row, *done[row["id"]]) for row in rows]
    print()
    print(f"{'id':<4}  {'unit':<10}  {'operator':<19}  {'class':<8}  {'outcome':<11}  test")
    failing = []
    for row, outcome, message in results:
        shown = f"{outcome} (waived)" if waived(row) and outcome != "killed" else outcome
        print(f"{row['id']:<4}  {row['unit']:<10}  {row['operator']:<19}  {row['class']:<8}  {shown:<11}  "
              f"{row['test']}")
        if row["unit"] in enabled and outcome != "killed" and not waived(row):
            failing.append((row, outcome, message))
    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    waivers = [row["id"] for row in read_table() if waived(row)]
    print(f"\n{killed} of {len(results)} killed, {len(waivers)} of the table waived")
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} rows waived ({', '.join(waivers)}), at most {MAX_WAIVERS} allowed")
        failing.append(({"id": "table", "unit": "all"}, "too many waivers", ""))
    for row, outcome, message in failing:
        print(f"{row['id']} ({row['unit']}, enabled): {outcome}: {message}")
    summary = WORK / "summary.json"
    summary.write_text(json.dumps([{"id": r["id"], "unit": r["unit"], "outcome": o, "message": m}
                                   for r, o, m in results], indent=1))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
