# =============================================================================
# test_nfm_record_codes.py : records with unknown codes and changed instructions
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import Flow, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261227
UNKNOWN = range(8000, 8016)
CHANNEL_CHANGED = range(8016, 8020)
INSTRUCTION_CHANGED = range(8020, 8024)
EXPORT_RING = 7


def stale_image(rng, code, channel):
    """A record with a counted packet and old times, so that a timeout check would find it due."""
    image = bytearray(rng.randbytes(64))
    image[0], image[1] = code, channel
    m.put_le(image, 2, 2, 3)
    m.put_le(image, 8, 8, 1000)
    m.put_le(image, 16, 8, 2000)
    m.put_le(image, 24, 8, 5)
    return bytes(image)

# =============================================================================
# 1. Codes above 4, and updates with another channel or instruction
# =============================================================================


@pyuvm.test()
class UnknownCodesAndReinit(NfmBaseTest):
    """Records whose code is above 4 are empty to exports and timeout checks, and an update
    re-initializes them. Updates whose channel or instruction differs from the record's
    re-initialize it too."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        await env.configure()
        for number, index in enumerate(UNKNOWN):
            env.dram.write_record(index, stale_image(rng, 5 + 16 * number, EXPORT_RING))
        for index in CHANNEL_CHANGED:
            env.dram.write_record(index, stale_image(rng, 1 + m.INSTR_NETFLOW, 5))
        for index in INSTRUCTION_CHANGED:
            env.dram.write_record(index, stale_image(rng, 1 + m.INSTR_NETFLOW_EXT, EXPORT_RING))
        env.check(all(m.record_empty(env.model.records.get(index)) for index in UNKNOWN),
                  "model: a record with a code above 4 is not empty")

        # Nothing to export, and no timeout export however old the times are
        export = await env.export_records(UNKNOWN[0], len(UNKNOWN))
        env.check(export.completion["flags"] == m.DONE and export.completion["time"] == 0,
                  f"export of records with codes above 4: {export.completion}")
        await env.commit({m.REG_SCAN_FIRST: UNKNOWN[0], m.REG_SCAN_COUNT: len(UNKNOWN), m.REG_SCAN_INTERVAL: 1,
                          m.REG_INACTIVE_TIMEOUT_LO: 1000, m.REG_ACTIVE_TIMEOUT_LO: 1000, m.REG_SCAN_CTRL: 1})
        await ClockCycles(env.dut.clk, 1500)
        await env.commit({m.REG_SCAN_CTRL: 0})
        await ClockCycles(env.dut.clk, 200)
        await env.rings.poll()
        env.check(not env.scoreboard.received_exports,
                  f"{len(env.scoreboard.received_exports)} exports of records with codes above 4")

        # Updates on every record: unknown codes, another channel and another instruction
        flows = []
        for number, index in enumerate(list(UNKNOWN[:4]) + list(CHANNEL_CHANGED) + list(INSTRUCTION_CHANGED)):
            flow = Flow(number % 2, 2700 + number, kind=0)
            instruction = m.INSTR_TCP_FLAGS if index in INSTRUCTION_CHANGED else (number % 4)
            await env.add_exact(flow.key(), record_action(index, EXPORT_RING, instruction))
            flows.append(flow)
        frames = [flow.sent(rng.choice((60, 100)), rng.choice((0x02, 0x12, 0x10))) for flow in flows for _ in range(3)]
        senders = [cocotb.start_soon(env.rx[port].send_paced([frame for frame in frames if frame.port == port],
                                                             env, rate=0.5))
                   for port in range(m.PORTS)]
        for sender in senders:
            await sender
        await env.drain()
        await env.fence()
        for index in list(UNKNOWN[:4]) + list(CHANNEL_CHANGED) + list(INSTRUCTION_CHANGED):
            image = env.model.records.get(index)
            env.check(m.le(image, 8, 8) != 1000 and image[1] == EXPORT_RING,
                      f"model: record {index} was not re-initialized")
        await env.export_records(UNKNOWN[0], INSTRUCTION_CHANGED[-1] + 1 - UNKNOWN[0])
        counters = await env.finish()
        report(env, [f"unknown codes and re-initialization: {len(frames)} updates, EXPORTS {counters[m.CNT_EXPORTS]}, "
                     f"EXPORT_RETRY {counters[m.CNT_EXPORT_RETRY]}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_record_codes"))
    def test_nfm_record_codes(testcase):
        run_module("test_nfm_record_codes", testcase=testcase)
