# =============================================================================
# test_reduced.py : cocotb tests of the reduced-size top under pytest
# =============================================================================

import sys

import pytest

from conftest import REDUCED_TESTS, TOP_TESTS, cocotb_params, run_cocotb

# The simulator takes its module path from this process, and the reduced
# test reuses the helpers of the top-level tests
if str(TOP_TESTS) not in sys.path:
    sys.path.append(str(TOP_TESTS))


@pytest.mark.parametrize("module,test", cocotb_params(REDUCED_TESTS))
def test_cocotb_reduced(reduced_build, module, test):
    if module is None:
        pytest.fail("no cocotb test found")
    passed, message = run_cocotb(reduced_build, module, test, REDUCED_TESTS)
    assert passed, f"{module}.{test}: {message}"
