# =============================================================================
# test_top.py : cocotb top-level tests under pytest
# =============================================================================

import pytest

from conftest import cocotb_tests, known_failures, run_cocotb

KNOWN = known_failures()


def _params():
    params = []
    for module, test in cocotb_tests():
        marks = []
        if test in KNOWN:
            marks.append(pytest.mark.xfail(reason=KNOWN[test], strict=False))
        params.append(pytest.param(module, test, id=f"{module}::{test}", marks=marks))
    if not params:
        params.append(pytest.param(None, None, id="no-tests"))
    return params


@pytest.mark.parametrize("module,test", _params())
def test_cocotb(top_build, module, test):
    if module is None:
        pytest.fail("no cocotb test found")
    passed, message = run_cocotb(top_build, module, test)
    assert passed, f"{module}.{test}: {message}"
