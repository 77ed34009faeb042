# =============================================================================
# test_nfm_completion_priority.py : completion bursts ahead at the host write port
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402

SEED = 20261226
DEFAULT_RING = 1
RULE_RING = 2
EXPORT_RING = 4
EXPORT_FIRST = 50000
ROUNDS = (
    # frames, length range, export count
    (2, (60, 200), 0),
    (6, (600, 1500), 0),
    (12, (60, 1500), 0),
    (0, (60, 60), 24),
    (8, (200, 1000), 24),
    (20, (60, 400), 12),
)

# =============================================================================
# Write address log
# =============================================================================


class AddressLog:
    """Write IDs of the host AW handshakes in order, with their cycles."""

    def __init__(self, env):
        self.env = env
        self.bursts = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_host_awvalid.value) and int(dut.m_host_awready.value):
                self.bursts.append((self.env.cycle, int(dut.m_host_awid.value), int(dut.m_host_awlen.value) + 1))


async def host_idle(env, log, quiet=64, timeout=20000):
    """Wait until no host write address has been taken for a while."""
    limit = env.cycle + timeout
    while True:
        count = len(log.bursts)
        await ClockCycles(env.dut.clk, quiet)
        if len(log.bursts) == count and env.host.write_if.outstanding == 0:
            return
        if env.cycle > limit:
            raise CheckFailure("the host write port never went idle")

# =============================================================================
# 1. Completions ahead of waiting receive and export bursts
# =============================================================================


@pyuvm.test()
class CompletionAheadOfBursts(NfmBaseTest):
    """With the host write channels stalled, frames to two receive rings and in some rounds an
    export of up to 24 records wait as bursts, and a wildcard add is fetched and completes
    behind them. When the channels open, the completion burst must come at most one burst after
    the release, the one the block had already presented."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        whole = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(rings=[DEFAULT_RING, RULE_RING, EXPORT_RING, m.COMPLETION_RING], size_log2=20,
                            commit={m.REG_DEFAULT_ACTION_LO: whole})
        rule_flow = Flow(1, 4300, kind=1)
        await env.add_exact(rule_flow.key(), delivery_action(m.ACT_TRIM, RULE_RING, 700))
        for index in range(EXPORT_FIRST, EXPORT_FIRST + 64):
            env.dram.write_record(index, m.record_update(bytes(64), m.INSTR_NETFLOW, EXPORT_RING,
                                                         rng.randrange(60, 1500), rng.getrandbits(40), 0x02))
        log = AddressLog(env)
        channels = (env.host.write_if.aw_channel, env.host.write_if.w_channel)
        lines = []
        for number, (frames, lengths, exports) in enumerate(ROUNDS):
            await env.drain()
            await host_idle(env, log)
            env.rings.stop()
            for channel in channels:
                channel.pause = True
            await ClockCycles(env.dut.clk, 4)

            # Receive and export entries wait behind the stalled channels
            sent = [(rule_flow if rng.random() < 0.5 else Flow(number % 2, 4400 + rng.randrange(32))).sent(
                rng.randrange(*lengths) if lengths[0] < lengths[1] else lengths[0]) for _ in range(frames)]
            for frame in sent:
                env.rx[frame.port].send(frame)
            collector = None
            if exports:
                collector = tb.RangeExport(env, EXPORT_FIRST + 8 * number, exports)
                await collector.submit()
            for agent in env.rx:
                await agent.idle()
            await ClockCycles(env.dut.clk, 300)

            # A rule command completes behind them
            key = Flow(0, 4500 + number, kind=1).key()
            command = await env.commands.submit(m.wild_command(m.OP_WILD_ADD, 0, number, key=key,
                                                               action=delivery_action(m.ACT_DROP, 0),
                                                               src_prefix=32, dst_prefix=32, enables=0x0F))
            await env.wait_until(lambda: command.address in env.host.read_if.fetch_cycle, 2000,
                                 f"round {number}: fetch of the wildcard add", step=4)
            await ClockCycles(env.dut.clk, 500)
            waiting_rings = {frame.result.action.channel for frame in sent if frame.result.fate == "delivered"}

            # Release, then the order of the bursts
            released = len(log.bursts)
            release_cycle = env.cycle
            for channel in channels:
                channel.pause = False
            env.rings.start()
            await env.commands.wait(command)
            if collector is not None:
                await collector.finish()
            await env.drain()
            after = log.bursts[released:]
            first = next((index for index, (_, ring, _) in enumerate(after) if ring == m.COMPLETION_RING), None)
            ahead = after[:first] if first is not None else after
            env.check(first is not None and first <= 1,
                      f"round {number}: completion burst at position {first} after the release at {release_cycle}, "
                      f"behind bursts {[(ring, beats) for _, ring, beats in ahead]}")
            others = [ring for _, ring, _ in after if ring != m.COMPLETION_RING]
            env.check(len(others) >= 1 or not (waiting_rings or exports),
                      f"round {number}: no receive or export burst waited with the completion")
            lines.append(f"round {number}: {frames} frames to rings {sorted(waiting_rings)}, {exports} exports, "
                         f"{len(after)} bursts after the release, completion at position {first}")
        await env.finish()
        report(env, ["completion priority: " + "; ".join(lines)])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_completion_priority"))
    def test_nfm_completion_priority(testcase):
        run_module("test_nfm_completion_priority", testcase=testcase)
