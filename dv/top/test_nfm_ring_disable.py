# =============================================================================
# test_nfm_ring_disable.py : ring disable, enable and restart
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

DELIVERY_RING = 5
FIRST_LENGTHS = ((0, 60), (1, 100), (0, 200), (1, 300), (0, 300))
FIRST_UNITS = 67
HOLD_CYCLES = 200
RESTART_SIZE = 17
RESTART_HEAD = 1000
COMPLETION_HEAD = 300

# =============================================================================
# Shared steps
# =============================================================================


class RingSetup:
    """Rings 0 to 16 of 64 KB with nothing consumed: one fence read and released, five
    frames whole to the delivery ring and four fences behind one doorbell."""

    def __init__(self, env):
        self.env = env
        self.number = 0
        self.completions = 0

    def frames(self, lengths):
        frames = []
        for port, length in lengths:
            frames.append(Flow(port, 700 + self.number, kind=1).sent(length))
            self.number += 1
        return frames

    async def fences(self, count, doorbell=True):
        commands = [await self.env.commands.submit(m.simple_command(m.OP_FENCE, 0), doorbell=False)
                    for _ in range(count)]
        if doorbell:
            await self.env.commands.doorbell()
        return commands

    async def wait_fences(self, commands, what):
        await self.env.wait_until(lambda: all(command.completion is not None for command in commands),
                                  6000, what)
        self.completions += len(commands)

    async def fill(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
        await env.configure(drain=False, commit={m.REG_DEFAULT_ACTION_LO: whole})
        await env.fence()
        self.completions = 1
        await env.rings.release(m.COMPLETION_RING)

        await env.send_both(self.frames(FIRST_LENGTHS))
        await self.wait_fences(await self.fences(4), "four fences")
        await env.rings.poll([DELIVERY_RING, m.COMPLETION_RING])

        pointers = await self.pointers()
        delivered = await env.csr.counter(m.CNT_DELIVERED + DELIVERY_RING)
        commands = await env.csr.counter(m.CNT_COMMANDS)
        model_ring = env.model.rings[DELIVERY_RING]
        env.check(model_ring.offset == FIRST_UNITS and env.model.counters[m.CNT_DELIVERED + DELIVERY_RING] == 5,
                  f"model: ring {DELIVERY_RING} offset {model_ring.offset} after five frames")
        env.check(pointers == (FIRST_UNITS, 0, 5, 1) and delivered == 5 and commands == 5,
                  f"before the disable: TAIL, HEAD of ring {DELIVERY_RING} and of ring 16 {pointers}, "
                  f"DELIVERED[{DELIVERY_RING}] {delivered}, COMMANDS {commands}")

    async def pointers(self):
        csr = self.env.csr
        values = []
        for ring in (DELIVERY_RING, m.COMPLETION_RING):
            values.append(await csr.read(m.ring_register(ring, m.RING_TAIL)) & 0xFFFFF)
            values.append(await csr.read(m.ring_register(ring, m.RING_HEAD)) & 0xFFFFF)
        return tuple(values)

    async def switch(self, enable):
        for ring in (DELIVERY_RING, m.COMPLETION_RING):
            await self.env.rings.set_enable(ring, enable)

    def expected_tails(self):
        completion_units = self.env.rings.units(m.COMPLETION_RING)
        return (self.env.model.rings[DELIVERY_RING].offset, self.completions % completion_units)

    async def check_tails(self, label):
        """Both tails against the model. A ring whose tail is wrong is read no further, because
        its entries can no longer be delimited."""
        tails = await self.pointers()
        expected = self.expected_tails()
        for ring, seen, wanted in zip((DELIVERY_RING, m.COMPLETION_RING), tails[::2], expected):
            if not self.env.check(seen == wanted, f"{label}: TAIL of ring {ring} reads {seen}, "
                                                  f"expected {wanted}"):
                self.env.rings.broken[ring] = True
        return tails

    def lost(self):
        return any(self.env.rings.broken[ring] for ring in (DELIVERY_RING, m.COMPLETION_RING))


# =============================================================================
# 1. Disable with entries written
# =============================================================================


@pyuvm.test()
class RingDisableKeepsEntries(NfmBaseTest):
    """Entries written and not consumed stay behind the tail when the delivery ring and the
    completion ring are disabled."""

    async def body(self):
        env = self.env
        setup = RingSetup(env)
        await setup.fill()

        env.rings.stop()
        await setup.switch(False)
        await ClockCycles(env.dut.clk, HOLD_CYCLES)
        tails = await setup.check_tails(f"{HOLD_CYCLES} cycles after the disable")
        env.check(tails[1] == 0 and tails[3] == 1, f"HEAD of ring {DELIVERY_RING} and ring 16 read "
                                                   f"{tails[1]} and {tails[3]} after the disable")
        await env.finish()
        report(env, [f"ring disable: TAIL {tails[0]} and {tails[2]} {HOLD_CYCLES} cycles after the disable"])

# =============================================================================
# 2. Disable with a delivery and a completion in flight
# =============================================================================


@pyuvm.test()
class RingDisableInFlight(NfmBaseTest):
    """Two deliveries and a fence completion are decided while the host write channels are
    held, and the rings are disabled before any of them is written. Once the host takes
    writes again, all three are written and the tails move over them."""

    async def body(self):
        env = self.env
        setup = RingSetup(env)
        await setup.fill()

        # Decided with the host writes held
        env.host.hold_writes(True)
        frames = setup.frames(((0, 120), (1, 240)))
        for frame in frames:
            env.rx[frame.port].send(frame)
        fence = (await setup.fences(1))[0]
        await env.wait_until(lambda: all(frame.last_cycle >= 0 for frame in frames)
                             and fence.address in env.host.read_if.fetch_cycle, 2000,
                             "both frames taken and the fence fetched", step=1)
        await ClockCycles(env.dut.clk, 400)
        delivered = await env.csr.counter(m.CNT_DELIVERED + DELIVERY_RING)
        env.check(delivered == 7 and all(frame.result.fate == "delivered" for frame in frames),
                  f"DELIVERED[{DELIVERY_RING}] {delivered} with the host writes held, model "
                  f"{[frame.result.fate for frame in frames]}")

        # Disabled before the writes
        env.rings.stop()
        await setup.switch(False)
        held = await setup.pointers()
        env.check(held[0] == FIRST_UNITS and held[2] == 5,
                  f"TAIL {held[0]} and {held[2]} moved with the host writes held")
        env.host.hold_writes(False)
        await ClockCycles(env.dut.clk, HOLD_CYCLES)
        setup.completions += 1
        tails = await setup.check_tails("after the held writes")
        if setup.lost():
            return
        env.rings.start()
        await env.wait_until(lambda: fence.completion is not None, 2000, "fence completion read")
        await env.finish()
        report(env, [f"ring disable in flight: TAIL {held[0]} to {tails[0]} and {held[2]} to {tails[2]} "
                     f"over the entries written after the disable"])

# =============================================================================
# 3. Enable again without a restart
# =============================================================================


@pyuvm.test()
class RingEnableAgain(NfmBaseTest):
    """A frame sent while the delivery ring is disabled is counted as ring full and a fence
    waits. Enabled again without a BASE or SIZE write, both rings go on after their last
    entry."""

    async def body(self):
        env = self.env
        setup = RingSetup(env)
        await setup.fill()

        env.rings.stop()
        await setup.switch(False)
        blocked = setup.frames(((0, 80), (1, 90)))
        await env.send_both(blocked)
        waiting = await setup.fences(1)
        await ClockCycles(env.dut.clk, HOLD_CYCLES)
        env.check(all(frame.result.fate == "ring_full" for frame in blocked),
                  f"model: frames to the disabled ring ended {[frame.result.fate for frame in blocked]}")
        env.check(waiting[0].completion is None, "fence completed while ring 16 was disabled")
        await setup.check_tails("disabled")
        if setup.lost():
            return

        await setup.switch(True)
        env.rings.start()
        await env.send_both(setup.frames(((1, 64), (0, 150), (1, 256))))
        await setup.wait_fences(waiting, "fence completion after the enable")
        await setup.wait_fences(await setup.fences(2), "two fences after the enable")
        await ClockCycles(env.dut.clk, HOLD_CYCLES)
        tails = await setup.check_tails("enabled again")
        env.check(env.rings.read_unit[DELIVERY_RING] == tails[0],
                  f"ring {DELIVERY_RING}: reader at unit {env.rings.read_unit[DELIVERY_RING]}, TAIL {tails[0]}")
        counters = await env.finish()
        env.check(counters[m.CNT_RING_FULL + DELIVERY_RING] == 2,
                  f"RING_FULL[{DELIVERY_RING}] {counters[m.CNT_RING_FULL + DELIVERY_RING]}")
        report(env, [f"ring enabled again: TAIL {tails[0]} and {tails[2]} after the entries that followed"])

# =============================================================================
# 4. Restart at HEAD
# =============================================================================


@pyuvm.test()
class RingRestartAtHead(NfmBaseTest):
    """SIZE and HEAD written while disabled move no tail. At the enable each ring starts
    empty at its HEAD, with no interrupt, and its first entry goes to that offset."""

    async def body(self):
        env = self.env
        setup = RingSetup(env)
        await setup.fill()
        csr = env.csr
        rings = (DELIVERY_RING, m.COMPLETION_RING)
        bits = (1 << DELIVERY_RING) | (1 << m.COMPLETION_RING)

        await setup.switch(False)
        await csr.write(m.REG_IRQ_STATUS, bits)
        restart = {DELIVERY_RING: (RESTART_SIZE, RESTART_HEAD), m.COMPLETION_RING: (16, COMPLETION_HEAD)}
        for ring, (size_log2, head) in restart.items():
            await csr.write(m.ring_register(ring, m.RING_SIZE), size_log2)
            await csr.write(m.ring_register(ring, m.RING_HEAD), head)
        await ClockCycles(env.dut.clk, HOLD_CYCLES)
        tails = await setup.pointers()
        env.check((tails[0], tails[2]) == (FIRST_UNITS, 5),
                  f"SIZE and HEAD writes while disabled moved TAIL to {tails[0]} and {tails[2]}")

        # Reader and model restart with the block
        for ring, (size_log2, head) in restart.items():
            model_ring = env.model.rings[ring]
            model_ring.size_log2 = size_log2
            model_ring.head = head
            model_ring.mark_restart()
            env.rings.size_log2[ring] = size_log2
            env.rings.read_unit[ring] = head
            env.rings.last_padding[ring] = []
        setup.completions = COMPLETION_HEAD
        await setup.switch(True)
        tails = await setup.pointers()
        env.check((tails[0], tails[2]) == (RESTART_HEAD, COMPLETION_HEAD),
                  f"TAIL {tails[0]} and {tails[2]} after the enable, HEAD {RESTART_HEAD} and {COMPLETION_HEAD}")
        await ClockCycles(env.dut.clk, HOLD_CYCLES)
        status = await csr.read(m.REG_IRQ_STATUS)
        pins = int(env.dut.irq.value)
        env.check(not status & bits and not pins & bits,
                  f"IRQ_STATUS {status:#x}, irq {pins:#x} after the restart, before any entry")

        # First entries at HEAD
        await env.send_both(setup.frames(((0, 100), (1, 61))))
        await setup.wait_fences(await setup.fences(2), "two fences after the restart")
        await ClockCycles(env.dut.clk, HOLD_CYCLES)
        tails = await setup.check_tails("after the restart")
        status = await csr.read(m.REG_IRQ_STATUS)
        env.check(status & bits == bits, f"IRQ_STATUS {status:#x} after entries in the restarted rings")
        await env.finish()
        report(env, [f"ring restart: rings {rings} from HEAD {RESTART_HEAD} and {COMPLETION_HEAD}, "
                     f"TAIL {tails[0]} and {tails[2]} after the first entries"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_ring_disable"))
    def test_nfm_ring_disable(testcase):
        run_module("test_nfm_ring_disable", testcase=testcase)
