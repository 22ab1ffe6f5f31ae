# =============================================================================
# conftest.py : build of the top and cocotb result parsing
# =============================================================================

import ast
import fcntl
import hashlib
import os
import shutil
import sys
import zlib
from contextlib import contextmanager
from pathlib import Path
from xml.etree import ElementTree

import pytest

ROOT = Path(__file__).resolve().parents[2]
DV = ROOT / "dv"
TOP_TESTS = DV / "tests" / "top"
REDUCED_TESTS = DV / "tests" / "reduced"
FILELIST = ROOT / "rtl" / "frp_root_port.f"
KNOWN_FAILURES = DV / "tests" / "known_failures.txt"
TOPLEVEL = "frp_root_port"

# The cocotb modules of these folders run inside the simulator through
# test_top.py and test_reduced.py, and pytest does not import them itself.
collect_ignore = ["top", "reduced"]


def _root_path(text):
    path = Path(text)
    return path if path.is_absolute() else ROOT / path


# A separate build folder (FRP_BUILD_DIR) keeps private builds away from the
# shared one. FRP_COVERAGE_DIR builds with line and user coverage and writes
# one coverage file per test into that folder.
BUILD_DIR = _root_path(os.environ.get("FRP_BUILD_DIR", "build/dv/verilator"))
REDUCED_BUILD_DIR = BUILD_DIR.with_name(BUILD_DIR.name + "_reduced")
COVERAGE_DIR = (_root_path(os.environ["FRP_COVERAGE_DIR"])
                if os.environ.get("FRP_COVERAGE_DIR") else None)

for folder in (DV / "env", DV / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


# =============================================================================
# File list
# =============================================================================

def read_filelist(path, base, sources, includes):
    """Expand a .f file: -f paths are relative to base, -F to the file's folder."""
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            for item in line[len("+incdir+"):].split("+"):
                if item:
                    includes.append(str((base / item).resolve()))
        elif line.startswith("-F ") or line.startswith("-f "):
            nested = (base / line[3:].strip()).resolve()
            nested_base = nested.parent if line.startswith("-F") else base
            read_filelist(nested, nested_base, sources, includes)
        elif line.startswith("-"):
            raise ValueError(f"{path}: option not handled in a file list: {line}")
        else:
            sources.append(str((base / line).resolve()))
    return sources, includes


# =============================================================================
# Tests and known failures
# =============================================================================

def cocotb_tests(folder=TOP_TESTS):
    """(module, test) for every function decorated with cocotb.test."""
    found = []
    for path in sorted(folder.glob("test_*.py")):
        tree = ast.parse(path.read_text())
        for node in tree.body:
            if not isinstance(node, ast.AsyncFunctionDef):
                continue
            for deco in node.decorator_list:
                target = deco.func if isinstance(deco, ast.Call) else deco
                if isinstance(target, ast.Attribute) and target.attr == "test":
                    found.append((path.stem, node.name))
    names = [test for _, test in found]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise ValueError(f"cocotb test names must be unique: {duplicates}")
    return found


def known_failures():
    table = {}
    if not KNOWN_FAILURES.exists():
        return table
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        table[name] = reason.strip() or "listed as a known failure"
    return table


def cocotb_params(folder=TOP_TESTS):
    """pytest parameters of the cocotb tests of a folder, known failures marked."""
    known = known_failures()
    params = []
    for module, test in cocotb_tests(folder):
        marks = []
        if test in known:
            marks.append(pytest.mark.xfail(reason=known[test], strict=False))
        params.append(pytest.param(module, test, id=f"{module}::{test}", marks=marks))
    if not params:
        params.append(pytest.param(None, None, id="no-tests"))
    return params


def test_seed(name):
    return zlib.crc32(name.encode()) & 0x7FFFFFFF


# The compiler cache makes a rebuild after a one-line change (a mutant, a
# fix) recompile only the modules it touched.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime")

# The model is split into small functions and files, so that a one-line
# change recompiles only the pieces that hold its module. Unsplit, the
# coverage set-up and the coverage sampling are single functions of many
# thousand lines, each compiled whole after any change.
SPLIT_ARGS = ["--output-split", "5000", "--output-split-cfuncs", "2000"]
BUILD_ARGS = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"] + SPLIT_ARGS
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
if COVERAGE_DIR is not None:
    BUILD_ARGS = BUILD_ARGS + COVERAGE_ARGS

# The simulator ignores a force from the testbench on a net that its
# configuration does not mark forceable, and reports nothing, so the tests
# that force a net read it back. Unit builds do not take this file.
FORCEABLE = DV / "tests" / "forceable.vlt"
TOP_BUILD_ARGS = BUILD_ARGS + [str(FORCEABLE)]


def reduced_params():
    """Parameters of the reduced build that differ from the full size."""
    from frp_env.sizes import FULL_SIZES, reduced_sizes
    return {name: value for name, value in reduced_sizes().items() if value != FULL_SIZES[name]}


def build_digest(sources, includes, build_args=BUILD_ARGS):
    """Hash of every source, header and option, so an unchanged tree is not rebuilt."""
    digest = hashlib.sha256(" ".join(build_args).encode())
    files = list(sources) + [arg for arg in build_args if arg.endswith(".vlt")]
    for folder in includes:
        files.extend(str(p) for p in sorted(Path(folder).glob("*.svh")))
    for name in files:
        digest.update(name.encode())
        digest.update(Path(name).read_bytes())
    return digest.hexdigest()


# =============================================================================
# Build once
# =============================================================================

@contextmanager
def build_lock(folder):
    """One build of a folder at a time, across pytest workers."""
    folder = Path(folder)
    folder.parent.mkdir(parents=True, exist_ok=True)
    with open(folder.parent / f".{folder.name}.lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


@pytest.fixture(scope="session")
def top_build():
    simulator = os.environ.get("SIM", "verilator")
    if simulator != "verilator":
        pytest.fail(f"SIM={simulator}: this runner builds with Verilator only")
    with build_lock(BUILD_DIR):
        return _top_build()


# The reduced build has its own folder, and its parameters are part of the
# hash, so it never replaces the full-size build.
@pytest.fixture(scope="session")
def reduced_build():
    simulator = os.environ.get("SIM", "verilator")
    if simulator != "verilator":
        pytest.fail(f"SIM={simulator}: this runner builds with Verilator only")
    params = [f"-G{name}={value}" for name, value in reduced_params().items()]
    with build_lock(REDUCED_BUILD_DIR):
        return _top_build(REDUCED_BUILD_DIR, TOP_BUILD_ARGS + params)


def _top_build(build_dir=BUILD_DIR, build_args=TOP_BUILD_ARGS):
    from cocotb_tools.runner import get_runner

    sources, includes = read_filelist(FILELIST, ROOT, [], [])
    runner = get_runner("verilator")
    stamp = build_dir / "frp_build.stamp"
    digest = build_digest(sources, includes, build_args)
    if stamp.exists() and stamp.read_text() == digest and (build_dir / TOPLEVEL).exists():
        runner.build_dir = build_dir
        runner.hdl_toplevel = TOPLEVEL
        return runner
    if stamp.exists():
        stamp.unlink()
    runner.build(
        sources=sources,
        includes=includes,
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        build_args=build_args,
        log_file=build_dir.parent / f"{build_dir.name}_build.log",
    )
    stamp.write_text(digest)
    return runner


def run_cocotb(runner, module, test, test_dir=TOP_TESTS):
    """Run one cocotb test and return (passed, message) from its results file."""
    build_dir = Path(runner.build_dir)
    results = build_dir.parent / "results" / f"{module}.{test}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    if results.exists():
        results.unlink()
    seed = test_seed(f"{module}.{test}")
    env = {"PYTHONPATH": os.pathsep.join([str(DV / "env"), str(DV / "model"), str(test_dir),
                                          os.environ.get("PYTHONPATH", "")])}
    log = build_dir.parent / "results" / f"{module}.{test}.log"
    try:
        run_test(runner, module, test, seed, env, results, test_dir)
    except (SystemExit, RuntimeError):
        # The runner exits when a test fails, and raises when the simulator
        # itself stops with an error (an RTL assertion, for one).
        pass
    passed, message = parse_results(results, test)
    if not passed and log.exists():
        tail = [line for line in log.read_text(errors="replace").splitlines()
                if "%Error" in line or "Assertion" in line or "Error:" in line]
        if tail:
            message += " | " + " | ".join(tail[:3])
    return passed, message


def run_test(runner, module, test, seed, env, results, test_dir=TOP_TESTS):
    build_dir = Path(runner.build_dir)
    runner.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_dir=test_dir,
        build_dir=build_dir,
        test_filter=f"^{module}\\.{test}$",
        seed=seed,
        plusargs=plusargs(module, test, seed),
        extra_env=env,
        results_xml=str(results),
        log_file=build_dir.parent / "results" / f"{module}.{test}.log",
    )


def plusargs(module, test, seed):
    args = ["+verilator+rand+reset+2", f"+verilator+seed+{seed % 1000000 + 1}"]
    if COVERAGE_DIR is not None:
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        data = COVERAGE_DIR / f"{module}.{test}.dat"
        if data.exists():
            data.unlink()
        args.append(f"+verilator+coverage+file+{data}")
    return args


def parse_results(path, test):
    if not Path(path).is_file():
        return False, "no results file: the simulator stopped before writing it"
    root = ElementTree.parse(path).getroot()
    cases = [case for case in root.iter("testcase") if case.get("name") == test]
    if not cases:
        return False, f"{test} not in the results file"
    for case in cases:
        for tag in ("failure", "error"):
            bad = case.find(tag)
            if bad is not None:
                return False, (bad.get("message") or bad.text or tag).strip()
        if case.find("skipped") is not None:
            return False, "skipped"
    return True, ""
