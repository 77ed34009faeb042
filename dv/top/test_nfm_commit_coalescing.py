# =============================================================================
# test_nfm_commit_coalescing.py : COMMIT writes while a commit is pending
# =============================================================================

import os
import random
import sys
from pathlib import Path

import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402

SEED = 20261227
OLD_RING = 2
NEW_RING = 7
RULE_RING = 8
EXPORT_RING = 5
EXPORT_FIRST = 60000
EXPORT_COUNT = 600
HELD_CYCLES = 600
HELD_FRAMES = 30
NEW_MAX_FRAME = 2000
NEW_DEPTH = 3
SETTING_OFFSETS = (m.REG_MAX_FRAME, m.REG_KEY_CTRL, m.REG_DEFAULT_ACTION_LO, m.REG_CUCKOO_DEPTH)

# =============================================================================
# Shared steps
# =============================================================================


async def settings(env, base):
    return {offset: await env.csr.read(offset + base) for offset in SETTING_OFFSETS}


async def timed_write(env, offset, value):
    start = env.cycle
    await env.csr.write(offset, value)
    return env.cycle - start


def expected_in_force(env):
    return {offset: env.model.in_force_readback(offset) for offset in SETTING_OFFSETS}

# =============================================================================
# 1. Two COMMIT writes and a shadow write during one pending commit
# =============================================================================


@pyuvm.test()
class CommitWritesWhilePending(NfmBaseTest):
    """An export of 600 records fills the entry queue while the host write channels stall, and
    30 frames on each port then wait for deliveries and hold a commit behind them. Meanwhile
    software writes two shadow settings, each followed by a COMMIT write, and then one more
    shadow setting. Both COMMIT writes get their responses at once, the in-force copy and
    COMMITS stay unchanged while the first commit is held, and in the end exactly one further
    commit is made, which holds every shadow write, the last one included."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        old_default = delivery_action(m.ACT_WHOLE, OLD_RING).word()
        await env.configure(rings=[OLD_RING, NEW_RING, RULE_RING, EXPORT_RING, m.COMPLETION_RING], size_log2=20,
                            commit={m.REG_DEFAULT_ACTION_LO: old_default})
        masked_flow = Flow(1, 4600, kind=0)

        # Frames held in the stall hit exact rules under either KEY_CTRL value
        held_flows = [Flow(0, 4700, kind=1), Flow(1, 4701, kind=1)]
        held_action = delivery_action(m.ACT_WHOLE, OLD_RING)
        await env.add_exact(held_flows[0].key(), held_action)
        for rx_port in range(m.PORTS):
            await env.add_exact(m.replace(held_flows[1].key(), rx_port=rx_port), held_action)
        await env.add_exact(m.replace(masked_flow.key(), rx_port=0), delivery_action(m.ACT_TRIM, RULE_RING, 40))
        for index in range(EXPORT_FIRST, EXPORT_FIRST + EXPORT_COUNT):
            env.dram.write_record(index, m.record_update(bytes(64), m.INSTR_NETFLOW, EXPORT_RING,
                                                         rng.randrange(60, 1500), rng.getrandbits(40), 0x10))
        before = await env.csr.counter(m.CNT_COMMITS)
        in_force_before = await settings(env, m.IN_FORCE_OFFSET)
        env.check(in_force_before == expected_in_force(env), f"in force at the start: {in_force_before}")

        # Entry queue filled by exports behind stalled host writes
        channels = (env.host.write_if.aw_channel, env.host.write_if.w_channel)
        for channel in channels:
            channel.pause = True
        export = tb.RangeExport(env, EXPORT_FIRST, EXPORT_COUNT)
        await export.submit()
        await ClockCycles(env.dut.clk, 1500)
        held = [env.rx[port].send(flow.sent(300)) for _ in range(HELD_FRAMES) for port, flow in enumerate(held_flows)]
        for agent in env.rx:
            await agent.idle()
        await ClockCycles(env.dut.clk, 100)

        # First commit, held behind the waiting delivery
        await env.csr.write(m.REG_KEY_CTRL, 1)
        env.model.write_setting(m.REG_KEY_CTRL, 1)
        await env.csr.write(m.REG_COMMIT, 1)
        first_commit = env.cycle
        pending = (await env.csr.read(m.REG_STATUS)) & 2

        # Two more COMMIT writes and a last shadow write while it is pending
        new_default = delivery_action(m.ACT_TRIM, NEW_RING, 24).word()
        responses = []
        for offset, value in ((m.REG_DEFAULT_ACTION_LO, new_default), (m.REG_MAX_FRAME, NEW_MAX_FRAME)):
            await env.csr.write(offset, value)
            env.model.write_setting(offset, value)
            responses.append(await timed_write(env, m.REG_COMMIT, 1))
        await env.csr.write(m.REG_CUCKOO_DEPTH, NEW_DEPTH)
        env.model.write_setting(m.REG_CUCKOO_DEPTH, NEW_DEPTH)
        await ClockCycles(env.dut.clk, HELD_CYCLES)
        status = await env.csr.read(m.REG_STATUS)
        commits_held = await env.csr.counter(m.CNT_COMMITS)
        in_force_held = await settings(env, m.IN_FORCE_OFFSET)
        shadow = await settings(env, 0)
        env.check(pending and status & 2 and commits_held == before,
                  f"the first commit was not held: STATUS {pending:#x} after the write and {status:#x} "
                  f"{env.cycle - first_commit} cycles later, COMMITS {commits_held} from {before}")
        env.check(in_force_held == in_force_before, f"in force while the first commit is pending: {in_force_held}, "
                                                    f"before it {in_force_before}")
        env.check(shadow == {offset: env.model.shadow[offset] for offset in SETTING_OFFSETS},
                  f"shadow registers {shadow}")
        env.check(all(cycles <= 16 for cycles in responses),
                  f"COMMIT writes during the pending commit took {responses} cycles")

        # Release, then exactly one further commit with every shadow write
        for channel in channels:
            channel.pause = False
        released = env.cycle
        limit = env.cycle + 20000
        while await env.csr.counter(m.CNT_COMMITS) < before + 2 or (await env.csr.read(m.REG_STATUS)) & 2:
            if env.cycle > limit:
                raise CheckFailure("the commits never completed after the release")
            await ClockCycles(env.dut.clk, 32)
        completed = env.cycle
        env.model.commit()
        env.model.commit()
        await export.finish()
        await env.drain()
        await ClockCycles(env.dut.clk, 2000)
        commits = await env.csr.counter(m.CNT_COMMITS)
        in_force = await settings(env, m.IN_FORCE_OFFSET)
        env.check(commits == before + 2, f"COMMITS {commits} after three COMMIT writes from {before}, expected "
                                         f"{before + 2}")
        env.check(in_force == expected_in_force(env), f"in force after the commits: {in_force}, "
                                                      f"expected {expected_in_force(env)}")
        outcomes = {(frame.result.fate, frame.result.match_source, frame.result.action.channel) for frame in held}
        env.check(outcomes == {("delivered", m.MATCH_EXACT, OLD_RING)}, f"the held frames ended {outcomes}")

        # Frames after the commits see every new setting
        after = [env.rx[1].send(masked_flow.sent(100)), env.rx[0].send(Flow(0, 4800, kind=1).sent(1800)),
                 env.rx[0].send(Flow(0, 4801, kind=0).sent(80))]
        await env.drain()
        seen = [(frame.result.fate, frame.result.action and frame.result.action.channel) for frame in after]
        env.check(seen == [("delivered", RULE_RING), ("delivered", NEW_RING), ("delivered", NEW_RING)],
                  f"frames after the commits: {seen}")
        counters = await env.finish()
        report(env, [f"commit coalescing: first commit held {released - first_commit} cycles until the release, both "
                     f"commits done {completed - released} cycles after it, COMMIT responses "
                     f"{responses} cycles, COMMITS {before} to {counters[m.CNT_COMMITS]}, in force {in_force}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_commit_coalescing"))
    def test_nfm_commit_coalescing(testcase):
        run_module("test_nfm_commit_coalescing", testcase=testcase)
