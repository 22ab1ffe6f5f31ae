# =============================================================================
# unit_runner.py : build and run the data link unit testbenches
# =============================================================================

import hashlib
import os
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
UNIT_DIR = ROOT / "dv" / "unit"
COMMON = UNIT_DIR / "dl_common"

sys.path.insert(0, str(ROOT / "dv" / "tests"))
from conftest import BUILD_ARGS, COVERAGE_DIR, build_lock, parse_results, read_filelist, test_seed  # noqa: E402

UNITS = {
    "dl_rx": {"filelist": "rtl/dl_rx/dl_rx.f", "toplevel": "tb_dl_rx", "module": "test_dl_rx"},
    "dl_tx": {"filelist": "rtl/dl_tx/dl_tx.f", "toplevel": "tb_dl_tx", "module": "test_dl_tx"},
    "link_ctrl": {"filelist": "rtl/link_ctrl/link_ctrl.f", "toplevel": "tb_link_ctrl", "module": "test_link_ctrl"},
}
COMMON_SOURCES = ["frp_pkg.sv", "frp_fifo.sv", "frp_ram_sp.sv", "frp_ram_1r1w.sv", "frp_rst_sync.sv"]


def sources(unit, rtl_root=ROOT):
    """Package and common blocks first, then the unit's file list and its wrapper."""
    rtl_root = Path(rtl_root)
    files = [str(rtl_root / "rtl" / "common" / name) for name in COMMON_SOURCES]
    filelist = rtl_root / UNITS[unit]["filelist"]
    unit_files, includes = read_filelist(filelist, filelist.parent, [], [])
    files += unit_files
    files.append(str(UNIT_DIR / unit / f"{UNITS[unit]['toplevel']}.sv"))
    includes.append(str(rtl_root / "rtl" / "common"))
    return files, includes


def build(unit, rtl_root=ROOT, build_dir=None):
    build_dir = Path(build_dir or ROOT / "build" / "unit" / unit)
    with build_lock(build_dir):
        return _build(unit, rtl_root, build_dir)


def _build(unit, rtl_root, build_dir):
    from cocotb_tools.runner import get_runner

    files, includes = sources(unit, rtl_root)
    runner = get_runner("verilator")
    digest = hashlib.sha256(" ".join(BUILD_ARGS).encode())
    for name in files + [str(p) for folder in includes for p in sorted(Path(folder).glob("*.svh"))]:
        digest.update(name.encode())
        digest.update(Path(name).read_bytes())
    stamp = build_dir / "unit_build.stamp"
    toplevel = UNITS[unit]["toplevel"]
    if stamp.exists() and stamp.read_text() == digest.hexdigest() and (build_dir / toplevel).exists():
        runner.build_dir = build_dir
        runner.hdl_toplevel = toplevel
        return runner
    if stamp.exists():
        stamp.unlink()
    build_dir.mkdir(parents=True, exist_ok=True)
    runner.build(
        sources=files,
        includes=includes,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=BUILD_ARGS,
        log_file=build_dir / "build.log",
    )
    stamp.write_text(digest.hexdigest())
    return runner


def run(runner, unit, test, build_dir=None):
    """Run one cocotb test of a unit and return (passed, message)."""
    build_dir = Path(build_dir or ROOT / "build" / "unit" / unit)
    module = UNITS[unit]["module"]
    results = build_dir / "results" / f"{test}.xml"
    log = build_dir / "results" / f"{test}.log"
    results.parent.mkdir(parents=True, exist_ok=True)
    if results.exists():
        results.unlink()
    seed = test_seed(f"{module}.{test}")
    # Every test starts from random initial values on a seed of its own name,
    # so a register that the reset leaves out shows in the functional tests.
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed % 1000000 + 1}"]
    if COVERAGE_DIR is not None:
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{COVERAGE_DIR / f'unit.{unit}.{test}.dat'}")
    # The runner hands its own sys.path to the simulator as PYTHONPATH.
    for folder in (str(UNIT_DIR / unit), str(COMMON)):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    path = [str(COMMON), str(UNIT_DIR / unit), os.environ.get("PYTHONPATH", "")]
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=UNITS[unit]["toplevel"],
            hdl_toplevel_lang="verilog",
            test_dir=UNIT_DIR / unit,
            build_dir=build_dir,
            test_filter=f"^{module}\\.{test}$",
            seed=seed,
            plusargs=plusargs,
            extra_env={"PYTHONPATH": os.pathsep.join(path)},
            results_xml=str(results),
            log_file=log,
        )
    except (SystemExit, RuntimeError):
        # The runner exits on a failed test and raises when the simulator
        # stops on its own, for one on an RTL assertion.
        pass
    passed, message = parse_results(results, test)
    if not passed and log.exists():
        tail = [line for line in log.read_text(errors="replace").splitlines()
                if "%Error" in line or "Assertion" in line or "AssertionError" in line]
        if tail:
            message += " | " + " | ".join(tail[:3])
    return passed, message
