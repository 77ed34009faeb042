# =============================================================================
# gates_unit.py : unit tests on a netlist with the output check
# =============================================================================

import functools
import importlib
import os
import sys

import cocotb
from cocotb._decorators import Test, TestGenerator

from gates_monitor import OutputMonitor

UNIT = os.environ["NFM_GATES_UNIT"]
sys.path.insert(0, os.environ["NFM_GATES_TEST_DIR"])
unit_tests = importlib.import_module(os.environ["NFM_GATES_TEST_MODULE"])


def with_output_check(function):
    """Runs one unit test with the output monitor beside it, and fails it on an
    unknown output after the test's own checks have passed."""

    @functools.wraps(function)
    async def checked(dut, *args, **kwargs):
        monitor = OutputMonitor(dut, UNIT)
        task = cocotb.start_soon(monitor.run())
        try:
            await function(dut, *args, **kwargs)
        finally:
            task.cancel()
            failures = monitor.report(dut._log)
        assert monitor.cycles > 0, "no cycle after a reset release was checked"
        assert not failures, f"{len(failures)} outputs unknown: {failures[:5]}"

    return checked


def checked_tests(module):
    for value in vars(module).values():
        tests = value.generate_tests() if isinstance(value, TestGenerator) else [value]
        for test in tests:
            if isinstance(test, Test):
                yield Test(func=with_output_check(test.func), args=test.args, kwargs=test.kwargs,
                           name=test.name, module=__name__, doc=test.doc, timeout=test.timeout,
                           expect_fail=test.expect_fail, expect_error=test.expect_error,
                           skip=test.skip, stage=test.stage)


for checked_test in checked_tests(unit_tests):
    globals()[checked_test.name] = checked_test
del checked_test
