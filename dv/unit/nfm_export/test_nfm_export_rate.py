# =============================================================================
# test_nfm_export_rate.py : export command rate at the top level
# =============================================================================

import os
import random
import sys
from pathlib import Path

import pytest
import pyuvm
from cocotb.triggers import ClockCycles

TOP_TESTS = Path(__file__).resolve().parents[2] / "top"
sys.path.insert(0, str(TOP_TESTS))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import m  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261225
LONG = os.environ.get("NFM_LONG") == "1"
CHANNEL = 3
RING_SIZE_LOG2 = 23

# Cycles of the full export before the entry queue reservations
FULL_RECORDS = 65536
FULL_CYCLES_BEFORE = 368_136

# Rate that trackers, DRAM and the host allow a range whose every record misses
TRACKERS = 64
COMMAND_FREE_TRACKERS = 4
DRAM_ROUND_TRIP = 115
HOST_BEAT_BYTES = 64
EXPORT_ENTRY_BYTES = 80
ISSUE_RATE = 1.0
TRACKER_RATE = (TRACKERS - COMMAND_FREE_TRACKERS + 1) / DRAM_ROUND_TRIP
HOST_RATE = HOST_BEAT_BYTES / EXPORT_ENTRY_BYTES
ALLOWED_RATE = min(ISSUE_RATE, TRACKER_RATE, HOST_RATE)

# A tracker is held a few cycles beyond the round trip, which the specification does
# not give, so the range may take a tenth longer than the allowed rate. The fixed part
# is the fetch allowance of a record command and the last fill.
TRACKER_MARGIN = 1.10
FIXED_CYCLES = 64 + DRAM_ROUND_TRIP


def allowed_cycles(count):
    """Cycles from the fetch to the completion write of an export of `count` records."""
    return int(TRACKER_MARGIN * count / ALLOWED_RATE) + FIXED_CYCLES


@pyuvm.test()
class ExportRateQuiet(NfmBaseTest):
    """One export command over a range of records that all hold data, without packet traffic
    and with prompt host writes. The rate is taken from the doorbell to the completion. The
    doorbell waits for the exact table clear after reset, which holds every command fetch,
    so that the window holds the export alone. The full run of 65,536 records must take no
    more cycles than the same export before the reservations at the entry queue. Every
    record misses, so from the fetch to the completion write the export must run at the
    rate that the trackers allow, within the margin of allowed_cycles."""

    cycle_limit = 4_000_000

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        count = int(os.environ.get("NFM_EXPORT_RECORDS", "4096"))
        await env.configure()
        await env.commands.configure(size_log2=10)
        await env.rings.configure(CHANNEL, size_log2=RING_SIZE_LOG2)

        for index in range(count):
            image = m.record_update(bytes(64), rng.randrange(4), CHANNEL, rng.randrange(60, 1519),
                                    rng.getrandbits(40), rng.randrange(256))
            env.dram.write_record(index, image)
        await ClockCycles(env.dut.clk, 100)
        await env.wait_exact_clear()

        window = tb.RangeExport(env, 0, count)
        doorbell = env.cycle
        await window.submit()
        await window.finish(40 * count + 20000)
        cycles = window.command.done_cycle - doorbell
        latency = window.command.latency
        await env.finish()

        allowed = allowed_cycles(count)
        report(env, [f"export of {count} records without traffic: {window.info} entries in "
                     f"{cycles} cycles from the doorbell, {count / cycles:.4f} records per cycle; "
                     f"{latency} cycles from the fetch to the completion write, allowed {allowed} "
                     f"({count / allowed:.4f} records per cycle, tracker rate {TRACKER_RATE:.4f})"])
        env.check(window.status == m.DONE and window.info == count,
                  f"export completed with status {window.status}, {window.info} of {count} sent")
        env.check(latency >= 0, "completion write of the export not seen")
        env.check(latency <= allowed,
                  f"export of {count} records took {latency} cycles from the fetch to the completion "
                  f"write, more than the {allowed} that the trackers allow")
        if count == FULL_RECORDS:
            env.check(cycles <= FULL_CYCLES_BEFORE,
                      f"export of {count} records took {cycles} cycles, more than {FULL_CYCLES_BEFORE}")


if "COCOTB_TEST_MODULES" not in os.environ:

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the export rate run")
    def test_nfm_export_rate():
        import nfm_runner

        sys.path.insert(0, str(TOP_TESTS))
        from test_nfm_top import sources

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment = {"NFM_EXPORT_RECORDS": os.environ.get("NFM_EXPORT_RECORDS", "65536"),
                       "NFM_REPORT_DIR": str(build_root)}
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_export_rate", sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_verify",
                       extra_env=environment)
