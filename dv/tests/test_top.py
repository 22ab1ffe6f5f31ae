# =============================================================================
# test_top.py : cocotb top-level tests under pytest
# =============================================================================

import pytest

from conftest import cocotb_params, run_cocotb


@pytest.mark.parametrize("module,test", cocotb_params())
def test_cocotb(top_build, module, test):
    if module is None:
        pytest.fail("no cocotb test found")
    passed, message = run_cocotb(top_build, module, test)
    assert passed, f"{module}.{test}: {message}"
