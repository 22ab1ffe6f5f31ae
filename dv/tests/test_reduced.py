# =============================================================================
# test_reduced.py : cocotb tests of the reduced-size top under pytest
# =============================================================================

import sys

import pytest

from conftest import REDUCED_TESTS, TOP_TESTS, cocotb_tests, known_failures, run_cocotb

# The simulator takes its module path from this process, and the reduced
# test reuses the helpers of the top-level tests
if str(TOP_TESTS) not in sys.path:
    sys.path.append(str(TOP_TESTS))

KNOWN = known_failures()


def _params():
    params = []
    for module, test in cocotb_tests(REDUCED_TESTS):
        marks = []
        if test in KNOWN:
            marks.append(pytest.mark.xfail(reason=KNOWN[test], strict=False))
        params.append(pytest.param(module, test, id=f"{module}::{test}", marks=marks))
    if not params:
        params.append(pytest.param(None, None, id="no-tests"))
    return params


@pytest.mark.parametrize("module,test", _params())
def test_cocotb_reduced(reduced_build, module, test):
    if module is None:
        pytest.fail("no cocotb test found")
    passed, message = run_cocotb(reduced_build, module, test, REDUCED_TESTS)
    assert passed, f"{module}.{test}: {message}"
