# =============================================================================
# test_nfm_completion_ring.py : commands behind a full or disabled completion ring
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
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261224
RING_UNITS = 256
COMMANDS = 320

# =============================================================================
# Shared steps
# =============================================================================


def command_mix(rng, count):
    """Wildcard writes on sixteen indices, fences and small invalidates. Commands on one
    index keep ring order, so the model's statuses hold in any completion order."""
    commands = []
    for number in range(count):
        choice = rng.random()
        index = rng.randrange(16)
        if choice < 0.15:
            commands.append(m.simple_command(m.OP_FENCE, 0))
        elif choice < 0.25:
            commands.append(m.record_command(m.OP_RECORD_INVALIDATE, 0, 9000 + 8 * index, 8))
        elif choice < 0.6:
            key = Flow(0, 1200 + index, kind=1).key()
            commands.append(m.wild_command(m.OP_WILD_ADD, 0, index, key=key,
                                           action=delivery_action(m.ACT_WHOLE, 1 + index % 8),
                                           src_prefix=32, dst_prefix=32, enables=0x0F))
        elif choice < 0.8:
            commands.append(m.wild_command(m.OP_WILD_MODIFY, 0, index, action=delivery_action(m.ACT_DROP, 0)))
        else:
            commands.append(m.wild_command(m.OP_WILD_DELETE, 0, index))
    return commands


async def submit_all(env, commands):
    submitted = [await env.commands.submit(data, doorbell=False) for data in commands]
    await env.commands.doorbell()
    return submitted


# =============================================================================
# 1. Completion ring held full, then disabled
# =============================================================================


@pyuvm.test()
class CompletionRingFull(NfmBaseTest):
    """A 4 KB completion ring whose head software holds. The block fills it to one free unit,
    writes nothing more and loses no command, and carries on once the head moves. The ring
    is then disabled with commands waiting, and nothing is written until it is enabled."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        await env.configure()
        await env.commands.configure(size_log2=10)
        await env.rings.configure(m.COMPLETION_RING, 12, True, drain=False)
        env.rings.watched.add(m.COMPLETION_RING)

        # Full: 255 completions fit, and the rest wait
        submitted = await submit_all(env, command_mix(rng, COMMANDS))
        reader = env.rings
        await env.wait_until(lambda: reader.entries_read[m.COMPLETION_RING] >= RING_UNITS - 1, 60000,
                             "completion ring full")
        await ClockCycles(env.dut.clk, 3000)
        await reader.poll([m.COMPLETION_RING])
        held = reader.entries_read[m.COMPLETION_RING]
        tail = await env.csr.read(m.ring_register(m.COMPLETION_RING, m.RING_TAIL)) & 0xFFFFF
        written = await env.csr.counter(m.CNT_COMMANDS)
        env.check(held == RING_UNITS - 1 and tail == RING_UNITS - 1 and written == RING_UNITS - 1,
                  f"full completion ring: {held} completions read, TAIL {tail}, COMMANDS {written}, "
                  f"expected {RING_UNITS - 1} each")
        env.cover("completion_ring.full")

        reader.drain[m.COMPLETION_RING] = True
        await reader.release(m.COMPLETION_RING)
        await env.wait_until(lambda: not env.commands.pending, 60000, "completions after the head moved")
        env.check(all(command.completion is not None for command in submitted),
                  "a command never completed")

        # Disabled: commands wait, the tail stays at HEAD, and nothing is written
        reader.watched.discard(m.COMPLETION_RING)
        await env.csr.write(m.ring_register(m.COMPLETION_RING, m.RING_CTRL), 0)
        reader.enabled[m.COMPLETION_RING] = False
        before = dict(env.host.write_count)
        ring_start = tb.ring_base(m.COMPLETION_RING)
        waiting = await submit_all(env, command_mix(rng, 40))
        await ClockCycles(env.dut.clk, 3000)
        stray = [address for address, count in env.host.write_count.items()
                 if ring_start <= address < ring_start + 4096 and before.get(address) != count]
        env.check(not stray and all(command.completion is None for command in waiting),
                  f"disabled completion ring: {len(stray)} bytes written, "
                  f"{sum(command.completion is not None for command in waiting)} completions")
        head = await env.csr.read(m.ring_register(m.COMPLETION_RING, m.RING_HEAD)) & 0xFFFFF
        tail = await env.csr.read(m.ring_register(m.COMPLETION_RING, m.RING_TAIL)) & 0xFFFFF
        env.check(head == tail, f"disabled completion ring: TAIL {tail}, HEAD {head}")
        env.cover("completion_ring.disabled")

        await env.rings.configure(m.COMPLETION_RING, 12, True)
        await env.wait_until(lambda: not env.commands.pending, 60000, "completions after the enable")
        await env.finish()
        report(env, [f"completion ring: {held} completions held full, {len(submitted) + len(waiting)} "
                     f"commands, all completed once"])


# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_completion_ring"))
    def test_nfm_completion_ring(testcase):
        run_module("test_nfm_completion_ring", testcase=testcase)
