# =============================================================================
# test_nfm_ring_irq.py : ring interrupts and deliveries to a disabled ring
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

DEFAULT_RING = 1
RULE_RINGS = (2, 3, 5, 12)
IRQ_MASK = (1 << 1) | (1 << 3) | (1 << 12) | (1 << m.COMPLETION_RING)
ALL_RINGS = (1 << m.RINGS) - 1



async def irq_state(env):
    """IRQ_STATUS and the irq pins, read with no write in between."""
    status = await env.csr.read(m.REG_IRQ_STATUS)
    await ClockCycles(env.dut.clk, 2)
    return status, int(env.dut.irq.value)

# =============================================================================
# 1. Interrupt per ring, W1C, and a disabled delivery ring
# =============================================================================


@pyuvm.test()
class RingInterruptsAndDisable(NfmBaseTest):
    """Deliveries to five rings set their IRQ_STATUS bits, and irq follows IRQ_STATUS and
    IRQ_ENABLE bit by bit. A W1C write clears only its bits. A delivery ring that software
    disables takes no write and raises no interrupt, and its frames count as ring full."""

    async def body(self):
        env = self.env
        default = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: default})
        flows = [Flow(number % 2, 2100 + number, kind=number % 3) for number in range(len(RULE_RINGS))]
        for flow, ring in zip(flows, RULE_RINGS):
            await env.add_exact(flow.key(), delivery_action(m.ACT_TRIM, ring, 32))
        await env.csr.write(m.REG_IRQ_ENABLE, IRQ_MASK)
        await env.csr.write(m.REG_IRQ_STATUS, ALL_RINGS)
        status, pins = await irq_state(env)
        env.check(status == 0 and pins == 0, f"after clearing: IRQ_STATUS {status:#x}, irq {pins:#x}")

        # Entries on five rings set their bits, and only enabled bits reach the pins
        frames = [flow.sent(100) for flow in flows for _ in range(3)]
        frames += [Flow(port, 2200 + port).sent(80) for port in range(m.PORTS)]
        await env.send_both(frames)
        await ClockCycles(env.dut.clk, 200)
        status, pins = await irq_state(env)
        expected = sum(1 << ring for ring in RULE_RINGS + (DEFAULT_RING,))
        env.check(status & ~(1 << m.COMPLETION_RING) == expected,
                  f"IRQ_STATUS {status:#x} after deliveries to rings {RULE_RINGS + (DEFAULT_RING,)}")
        env.check(pins == status & IRQ_MASK, f"irq {pins:#x} for IRQ_STATUS {status:#x} and IRQ_ENABLE {IRQ_MASK:#x}")

        # W1C of two bits, one enabled and one not
        await env.csr.write(m.REG_IRQ_STATUS, (1 << 3) | (1 << 5))
        cleared, pins = await irq_state(env)
        env.check(cleared == status & ~((1 << 3) | (1 << 5)) and pins == cleared & IRQ_MASK,
                  f"after W1C of bits 3 and 5: IRQ_STATUS {cleared:#x}, irq {pins:#x}, before {status:#x}")

        # Ring 12 disabled: its frames are counted as ring full, with no write and no interrupt
        await env.csr.write(m.REG_IRQ_STATUS, 1 << 12)
        await env.rings.configure(12, 16, enable=False)
        ring_start = tb.ring_base(12)
        before = {address: count for address, count in env.host.write_count.items()
                  if ring_start <= address < ring_start + (1 << 16)}
        tail_before = await env.csr.read(m.ring_register(12, m.RING_TAIL))
        blocked = [flows[RULE_RINGS.index(12)].sent(100) for _ in range(4)]
        await env.send_both(blocked)
        await ClockCycles(env.dut.clk, 200)
        after = {address: count for address, count in env.host.write_count.items()
                 if ring_start <= address < ring_start + (1 << 16)}
        status, pins = await irq_state(env)
        tail = await env.csr.read(m.ring_register(12, m.RING_TAIL))
        env.check(after == before and tail == tail_before and not status & (1 << 12) and not pins & (1 << 12),
                  f"disabled ring 12: {len(after) - len(before)} bytes written, TAIL {tail_before} to {tail}, "
                  f"IRQ_STATUS {status:#x}, irq {pins:#x}")
        env.check(all(frame.result.fate == "ring_full" for frame in blocked),
                  "model: frames to the disabled ring are not ring full")

        # Enabled again, the ring takes entries from its HEAD and interrupts again
        await env.rings.configure(12, 16, enable=True)
        await env.send_both([flows[RULE_RINGS.index(12)].sent(100) for _ in range(2)])
        await ClockCycles(env.dut.clk, 200)
        status, pins = await irq_state(env)
        env.check(status & (1 << 12) and pins & (1 << 12),
                  f"ring 12 enabled again: IRQ_STATUS {status:#x}, irq {pins:#x}")
        counters = await env.finish()
        env.check(counters[m.CNT_RING_FULL + 12] == 4, f"RING_FULL[12] {counters[m.CNT_RING_FULL + 12]}")
        report(env, [f"ring interrupts: IRQ_STATUS {status:#x}, irq {pins:#x}, "
                     f"RING_FULL[12] {counters[m.CNT_RING_FULL + 12]}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_ring_irq"))
    def test_nfm_ring_irq(testcase):
        run_module("test_nfm_ring_irq", testcase=testcase)
