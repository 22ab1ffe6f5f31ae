# =============================================================================
# test_unit_dl.py : data link unit testbenches under pytest
# =============================================================================

import sys
from pathlib import Path

import pytest

from conftest import DV, cocotb_tests, known_failures

sys.path.insert(0, str(DV / "unit" / "dl_common"))
import unit_runner  # noqa: E402

KNOWN = known_failures()
UNITS = ("dl_rx", "dl_tx", "link_ctrl")


def _params():
    params = []
    for unit in UNITS:
        found = cocotb_tests(Path(unit_runner.UNIT_DIR / unit))
        if not found:
            params.append(pytest.param(unit, None, id=f"{unit}::no-tests"))
        for _, test in found:
            marks = []
            if test in KNOWN:
                marks.append(pytest.mark.xfail(reason=KNOWN[test], strict=False))
            params.append(pytest.param(unit, test, id=f"{unit}::{test}", marks=marks))
    return params


_BUILDS = {}


def _build(unit):
    if unit not in _BUILDS:
        _BUILDS[unit] = unit_runner.build(unit)
    return _BUILDS[unit]


@pytest.mark.parametrize("unit,test", _params())
def test_unit(unit, test):
    if test is None:
        pytest.fail(f"no cocotb test found for {unit}")
    passed, message = unit_runner.run(_build(unit), unit, test)
    assert passed, f"{unit}.{test}: {message}"
