# =============================================================================
# conftest.py : runner path, known failures and test times
# =============================================================================

import os
import sys
import time
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent / "common"))

# Tests of over 20 s of processor time in make test, longest first, so that
# none is left to run alone at the end. The first test of a build includes
# the build. test_nfm_resets goes first and builds the shared top-level
# model while the other workers run unit tests, because a top-level test that
# starts during that build waits for it with its core idle. The Python-only
# tests go last. In make targets, where only the long runs are selected, the
# longest of them starts first.
LONG_FIRST = [
    "test_nfm_search_latency.py::test_nfm_search_churn_long",
    "test_nfm_search_latency.py::test_nfm_search_churn_seeds[SearchChurnSeed20262227]",
    "test_nfm_search_latency.py::test_nfm_search_churn_seeds[SearchChurnSeed20263227]",
    "test_nfm_search_latency.py::test_nfm_search_churn_seeds[SearchChurnSeed20264227]",
    "test_nfm_search_latency.py::test_nfm_search_churn_seeds[SearchChurnSeed20265227]",
    "test_nfm_search_latency.py::test_nfm_search_churn_records_long",
    "test_nfm_targets.py::test_nfm_targets_long[CompletionLatencyAllMiss]",
    "test_nfm_resets.py::test_nfm_resets",
    "test_nfm_cmd.py::test_nfm_cmd",
    "test_nfm_rcache.py::test_nfm_rcache",
    "test_nfm_reduced.py::test_nfm_reduced",
    "test_nfm_exact.py::test_nfm_exact_small",
    "test_nfm_targets.py::test_nfm_targets_short[CompletionLatencyAllMiss]",
    "test_nfm_record_load.py::test_nfm_record_load[NoOverloadDirtyCache]",
    "test_nfm_rx.py::test_nfm_rx",
    "test_nfm_record_load.py::test_nfm_record_load[NoOverloadDirtyCacheExport]",
    "test_nfm_exact.py::test_nfm_exact",
    "test_nfm_reset_reuse.py::test_nfm_reset_reuse[ResetReuseRecordPath]",
    "test_nfm_stress.py::test_nfm_stress_short[HostWriteStall]",
    "test_nfm_search_latency.py::test_nfm_search_latency[SearchChurn]",
    "test_nfm_reduced_churn.py::test_nfm_reduced_churn",
    "test_nfm_out.py::test_nfm_out",
    "test_nfm_commands.py::test_nfm_commands[RuleCommandsBehindExport]",
    "test_nfm_cmd.py::test_nfm_cmd_small",
    "test_nfm_rcache.py::test_nfm_rcache_small",
    "test_nfm_stress.py::test_nfm_stress_short[SlowHostExports]",
    "test_nfm_targets.py::test_nfm_targets_short[NoOverloadAllMiss]",
    "test_nfm_targets.py::test_nfm_targets_short[NoOverloadSweep]",
    "test_nfm_timeouts.py::test_nfm_timeouts",
    "test_nfm_command_bounds.py::test_nfm_command_bounds[StashChurnBounds]",
    "test_nfm_targets.py::test_nfm_targets_short[RuleUpdateRate]",
    "test_nfm_stress.py::test_nfm_stress_short[StashChurn]",
    "test_nfm_rule_race.py::test_nfm_rule_race[RuleRace3]",
    "test_nfm_rule_race.py::test_nfm_rule_race[RuleRace2]",
    "test_nfm_rule_race.py::test_nfm_rule_race[RuleRace1]",
    "test_nfm_targets.py::test_nfm_targets_short[HotSetMixed]",
    "test_nfm_set_contention.py::test_nfm_set_contention[HotRecordSetContention]",
    "test_nfm_parse.py::test_nfm_parse",
    "test_nfm_commands.py::test_nfm_commands[DisplacementBothPorts]",
    "test_nfm_pbuf.py::test_nfm_pbuf",
    "test_nfm_pbuf.py::test_nfm_pbuf_small",
    "test_nfm_rule_race.py::test_nfm_rule_race[AddBehindFourRecordCommands]",
    "test_nfm_exec.py::test_nfm_exec",
    "test_nfm_rule_race.py::test_nfm_rule_race[AddBehindThreeRecordCommands]",
    "test_nfm_targets.py::test_nfm_targets_short[HeavyFlows]",
    "test_nfm_targets.py::test_nfm_targets_short[FullSetFlows]",
    "test_nfm_top.py::test_nfm_top[BothPortsAllDeliveries]",
    "test_nfm_rule_race.py::test_nfm_rule_race[DeleteFenceExportReset]",
]
PYTHON_ONLY = ("dv/model/", "test_nfm_tb_parts.py", "test_header_matches_package")


def pytest_collection_modifyitems(config, items):
    rank = {name: index for index, name in enumerate(LONG_FIRST)}

    def order(item):
        python_only = any(name in item.nodeid for name in PYTHON_ONLY)
        return rank.get(item.nodeid.split("/")[-1], len(rank) + python_only)

    items.sort(key=order)


# -----------------------------------------------------------------------------
# Processor time of each test, simulator and compiler included
# -----------------------------------------------------------------------------

@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_call(item):
    start = os.times()
    wall = time.monotonic()
    yield
    end = os.times()
    processor = sum(end[:4]) - sum(start[:4])
    item.user_properties.append(("processor_seconds", round(processor, 1)))
    item.user_properties.append(("wall_seconds", round(time.monotonic() - wall, 1)))


# -----------------------------------------------------------------------------
# Known failures: failed ones are xfail, passing ones XPASS
# -----------------------------------------------------------------------------

@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    runner = sys.modules.get("nfm_runner")
    if report.when != "call" or runner is None:
        return
    passed = runner.take_known_passes()
    if passed:
        report.user_properties.append(("known_passed", passed))
        if report.passed:
            report.wasxfail = "listed as known failures, passed: " + ", ".join(passed)


def pytest_terminal_summary(terminalreporter):
    reports = [report for name in ("passed", "failed", "xfailed", "xpassed")
               for report in terminalreporter.stats.get(name, []) if report.when == "call"]
    times = []
    for report in reports:
        properties = dict(report.user_properties)
        if "processor_seconds" in properties:
            times.append((properties["processor_seconds"], properties["wall_seconds"], report.nodeid))
        for name in properties.get("known_passed", []):
            terminalreporter.write_line(f"known failure passed: {name} in {report.nodeid}")
    if times:
        terminalreporter.section("processor time")
        for processor, wall, nodeid in sorted(times, reverse=True):
            if processor >= 1:
                terminalreporter.write_line(f"{processor:8.1f} s {wall:8.1f} s wall  {nodeid}")
        short = [entry for entry in times if entry[0] < 1]
        terminalreporter.write_line(f"{sum(entry[0] for entry in short):8.1f} s in {len(short)} tests under 1 s")
        terminalreporter.write_line(f"{sum(entry[0] for entry in times):8.1f} s in {len(times)} tests")
