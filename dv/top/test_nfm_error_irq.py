# =============================================================================
# test_nfm_error_irq.py : error status bits, masks, bit 16 and error counts
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi.constants import AxiResp

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

DELIVERY_RING = 2
RECORDS = (77, 78)
RECORD_RING = 3
BIT16 = 1 << m.COMPLETION_RING
ERR_DRAM_READ, ERR_DRAM_WRITE, ERR_HOST_WRITE, ERR_HOST_READ = (1 << bit for bit in range(4))


class DecodeErrors:
    """Response codes of the testbench's AXI slaves with DECERR in place of SLVERR."""
    OKAY = AxiResp.OKAY
    SLVERR = AxiResp.DECERR


def once(match):
    """Error hook that fails the first transfer it matches and no other."""
    left = [1]

    def hook(*arguments):
        if left[0] and match(*arguments):
            left[0] -= 1
            return True
        return False
    return hook


async def bit16(env):
    """IRQ_STATUS bit 16 and irq[16], with no register write in between."""
    status = await env.csr.read(m.REG_IRQ_STATUS)
    await ClockCycles(env.dut.clk, 2)
    return (status >> 16) & 1, (int(env.dut.irq.value) >> 16) & 1

# =============================================================================
# 1. Each error source, its enable and bit 16
# =============================================================================


@pyuvm.test()
class ErrorStatusAndInterrupts(NfmBaseTest):
    """One error response on each AXI path in turn, first with SLVERR and then with
    DECERR, with IRQ_ENABLE[16] clear. Each sets only its own ERR_STATUS bit, reaches IRQ_STATUS
    bit 16 and irq[16] only through its ERR_ENABLE bit, survives a write to IRQ_STATUS and
    goes with its W1C clear. The completion part of bit 16 follows IRQ_ENABLE[16], and
    writes to counters are ignored. The error counts are reported, and checked by
    ErrorResponseCounts."""

    counts_checked = False

    async def body(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: whole})
        await env.csr.write(m.REG_IRQ_ENABLE, BIT16 - 1)
        await env.csr.write(m.REG_ERR_ENABLE, 0)
        await env.csr.write(m.REG_IRQ_STATUS, (BIT16 << 1) - 1)
        start = (await env.csr.read(m.REG_ERR_STATUS), await bit16(env))
        env.check(start == (0, (0, 0)), f"ERR_STATUS and bit 16 after clearing: {start}")
        steps = []
        counts = []

        async def error_part(label, bit, clear_completion):
            """The bit alone in ERR_STATUS, then bit 16 under each ERR_ENABLE, then its clear."""
            if clear_completion:
                await env.csr.write(m.REG_IRQ_STATUS, BIT16)
            status = await env.csr.read(m.REG_ERR_STATUS)
            env.check(status == bit, f"{label}: ERR_STATUS {status:#x}, expected {bit:#x}")
            for enable, expected in ((0, 0), (0xF ^ bit, 0), (bit, 1)):
                await env.csr.write(m.REG_ERR_ENABLE, enable)
                seen = await bit16(env)
                env.check(seen == (expected, expected),
                          f"{label}: ERR_ENABLE {enable:#x} gives IRQ_STATUS[16] and irq[16] {seen}, "
                          f"expected {expected} with IRQ_ENABLE[16] clear")
            await env.csr.write(m.REG_IRQ_STATUS, BIT16)
            seen = await bit16(env)
            env.check(seen == (1, 1), f"{label}: bit 16 after an IRQ_STATUS write {seen}, expected the error part kept")
            await env.csr.write(m.REG_ERR_STATUS, bit)
            status = await env.csr.read(m.REG_ERR_STATUS)
            seen = await bit16(env)
            env.check(status == 0 and seen == (0, 0),
                      f"{label}: after the ERR_STATUS clear, ERR_STATUS {status:#x}, bit 16 {seen}")
            await env.csr.write(m.REG_ERR_ENABLE, 0)
            steps.append(label)
            counts.append(tuple([await env.csr.counter(index) for index in (m.CNT_HOST_ERROR, m.CNT_DRAM_ERROR)]))

        # Each path with SLVERR and then with DECERR, one record per code
        for code, responses, record in (("SLVERR", AxiResp, RECORDS[0]), ("DECERR", DecodeErrors, RECORDS[1])):
            tb.AxiResp = responses
            try:
                # Host write: the entry still counts as written
                await env.commit({m.REG_DEFAULT_ACTION_LO: whole, m.REG_DEFAULT_ACTION_HI: 0})
                env.host.write_if.error = once(lambda awid, address: awid == DELIVERY_RING)
                await env.rx[0].send_paced([Flow(0, 110, kind=1).sent(100)], env)
                await env.drain()
                await ClockCycles(env.dut.clk, 100)
                env.host.write_if.error = None
                await error_part(f"host write {code}", ERR_HOST_WRITE, False)

                # DRAM read: a fill of the default action's record
                action = record_action(record, RECORD_RING).word()
                await env.commit({m.REG_DEFAULT_ACTION_LO: action & 0xFFFFFFFF, m.REG_DEFAULT_ACTION_HI: action >> 32})
                address = env.dram.record_address(record)
                env.dram.read_if.error = once(lambda read: read == address)
                await env.rx[1].send_paced([Flow(1, 111, kind=0).sent(80, 0x12)], env)
                await env.rx[1].idle()
                await ClockCycles(env.dut.clk, 400)
                env.dram.read_if.error = None
                await error_part(f"DRAM read {code}", ERR_DRAM_READ, False)

                # DRAM write: the flush writes the dirty record back
                env.dram.write_if.error = once(lambda awid, written: written == address)
                await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0))
                env.dram.write_if.error = None
                await error_part(f"DRAM write {code}", ERR_DRAM_WRITE, True)

                # Host read: the command is not carried out and completes with bad argument
                victim = tb.CMD_BASE + 64 * env.commands.producer
                env.host.read_if.error = once(lambda read: read == victim)
                command = await env.commands.submit(m.simple_command(m.OP_FENCE, 0), host_read_error=True)
                await env.commands.wait(command)
                env.host.read_if.error = None
                env.check(command.completion["flags"] == m.BAD_ARG,
                          f"command with a host read error completed with status {command.completion['flags']}")
                await error_part(f"host read {code}", ERR_HOST_READ, True)
            finally:
                tb.AxiResp = AxiResp

        # The completion part alone follows IRQ_ENABLE[16]
        await env.csr.write(m.REG_IRQ_STATUS, BIT16)
        await env.fence()
        completion = [await bit16(env)]
        await env.csr.write(m.REG_IRQ_ENABLE, (BIT16 << 1) - 1)
        completion.append(await bit16(env))
        await env.csr.write(m.REG_IRQ_STATUS, BIT16)
        completion.append(await bit16(env))
        env.check(completion == [(1, 0), (1, 1), (0, 0)],
                  f"completion part of bit 16 with IRQ_ENABLE[16] clear, set, then W1C: {completion}")

        # One count per error response, read after each step, and counters ignore writes
        expected = [(1, 0), (1, 1), (1, 2), (2, 2), (3, 2), (3, 3), (3, 4), (4, 4)]
        if self.counts_checked:
            env.check(counts == expected, f"HOST_ERROR and DRAM_ERROR after the steps {steps}: {counts}, "
                                          f"expected {expected}")
        probes = (m.CNT_RX_FRAMES, m.CNT_COMMANDS, m.CNT_HOST_ERROR)
        before = [await env.csr.counter(index) for index in probes]
        for index in probes:
            await env.csr.write(m.counter_register(index), 0x5A5A5A5A)
            await env.csr.write(m.counter_register(index) + 4, 0xA5A5A5A5)
        after = [await env.csr.counter(index) for index in probes]
        reserved = [await env.csr.read(m.counter_register(63) + offset) for offset in (0, 4)]
        env.check(after == before and reserved == [0, 0],
                  f"counters {before} read {after} after writes, reserved counter {reserved}")
        await env.fence()
        await env.export_records(RECORDS[0], 2)
        await env.finish()
        report(env, [f"error status and interrupts: {', '.join(steps)}, HOST_ERROR and DRAM_ERROR {counts}, "
                     f"completion part {completion}"])

@pyuvm.test()
class ErrorResponseCounts(ErrorStatusAndInterrupts):
    """The same steps, with HOST_ERROR and DRAM_ERROR read after each. Error responses many
    cycles apart must be counted one each, whichever path and code."""

    counts_checked = True

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_error_irq"))
    def test_nfm_error_irq(testcase):
        run_module("test_nfm_error_irq", testcase=testcase)
