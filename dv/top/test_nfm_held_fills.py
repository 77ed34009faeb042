# =============================================================================
# test_nfm_held_fills.py : rule and record commands against a held DRAM fill
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import TCP_FLAGS, Flow, delivery_action, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

RECORD_RING = 5
DEFAULT_RING = 9
HOLD_CYCLES = 1500
PAIRS = 6

# =============================================================================
# Shared steps
# =============================================================================


class DramLog:
    """Open and close cycles of every DRAM read and write, by record address."""

    def __init__(self, env):
        self.env = env
        self.events = []
        self.opened = {}
        dram = env.dram
        open_transaction, close_transaction = dram.open_transaction, dram.close_transaction

        def opened(address, kind):
            self.opened[address] = kind
            self.events.append((env.cycle, "open", kind, address))
            open_transaction(address, kind)

        def closed(address):
            kind = self.opened.pop(address, None)
            self.events.append((env.cycle, "close", kind, address))
            close_transaction(address)

        dram.open_transaction = opened
        dram.close_transaction = closed

    def reading(self, index):
        return self.opened.get(self.env.dram.record_address(index)) == "read"

    def cycles(self, index, step, kind):
        address = self.env.dram.record_address(index)
        return [cycle for cycle, what, which, place in self.events
                if place == address and what == step and which == kind]


class HeldFill:
    """Stretches the DRAM read round trip for the reads issued while it is held. Reads are
    answered in order, so any read behind a held one waits for it too."""

    def __init__(self, env):
        self.env = env
        self.normal = env.dram.read_if.latency

    def hold(self, cycles=HOLD_CYCLES):
        self.env.dram.read_if.latency = cycles

    def release(self):
        self.env.dram.read_if.latency = self.normal


async def both_ports(env, flow, pairs, first_flag=0):
    """60-byte frames of one flow started in the same cycles on both ports at line rate. The
    two frames of a pair carry the same time stamp, length and flags, so their updates are
    equal and their order at the merge does not matter."""
    sent = []
    start = float(env.cycle + 1)
    for number in range(pairs):
        wait = int(start) - env.cycle
        if wait > 0:
            await ClockCycles(env.dut.clk, wait)
        data = flow.frame(60, TCP_FLAGS[(first_flag + number) % len(TCP_FLAGS)])
        for port in range(m.PORTS):
            frame = tb.SentFrame(port, data, tag=flow)
            env.rx[port].send(frame)
            sent.append(frame)
        start += tb.wire_cycles(60)
    for port in range(m.PORTS):
        env.rx[port].next_start = start
    return sent


async def last_beats(env, frames, timeout=2000):
    await env.wait_until(lambda: all(frame.last_cycle >= 0 for frame in frames), timeout,
                         "last beats of the flow's frames", step=1)


def updates_of(frames):
    """NetFlow updates in merged order, as far as the test can tell it."""
    ordered = sorted(frames, key=lambda frame: (frame.last_cycle, frame.port))
    return [(m.INSTR_NETFLOW, RECORD_RING, len(frame.data), frame.timestamp,
             m.walk(frame.data).tcp_flags) for frame in ordered]


class HeldFillTest(NfmBaseTest):
    """A record rule of one flow hit from both ports, with a known image in DRAM."""

    record = 4242

    async def set_up(self):
        env = self.env
        default = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: default & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: default >> 32})
        self.log = DramLog(env)
        self.fill = HeldFill(env)
        self.flow = Flow(0, 600 + self.record % 100, kind=0)
        self.prior = m.record_update(bytes(64), m.INSTR_NETFLOW, RECORD_RING, 999, 12345, 0x02)
        env.dram.write_record(self.record, self.prior)
        await env.add_exact(self.flow.key(), record_action(self.record, RECORD_RING))

    async def updates_on_held_fill(self):
        """Frames whose updates wait for the record's fill, then a fence that passes the
        record arbiter while the fill is still held, so the updates sit in its tracker chain."""
        env = self.env
        self.fill.hold()
        sent = await both_ports(env, self.flow, PAIRS)
        await last_beats(env, sent)
        await env.wait_until(lambda: self.log.reading(self.record), 400, "fill of the record", step=1)
        self.fill.release()
        await env.fence()
        env.check(self.log.reading(self.record),
                  f"record {self.record}: fill returned before the fence completed, the updates never waited")
        env.cover("held_fill.chain")
        return sent

    async def fill_returned(self):
        env = self.env
        await env.wait_until(lambda: not self.log.reading(self.record), HOLD_CYCLES + 1000,
                             "held fill", step=4)
        return self.log.cycles(self.record, "close", "read")[-1]

    async def fill_after_fetch(self, command, name):
        """Fetch cycle of a record command and return cycle of the held fill."""
        env = self.env
        await env.wait_until(lambda: command.address in env.host.read_if.fetch_cycle, 2000,
                             f"fetch of the {name}", step=1)
        fetch = env.host.read_if.fetch_cycle[command.address]
        returned = await self.fill_returned()
        # A record operation reaches the record path within 65 cycles of its fetch, so a
        # later fill return shows that it waited behind the chain
        env.check(returned > fetch + 65,
                  f"fill returned at {returned}, fetch at {fetch}: the {name} did not meet the chain")
        return fetch, returned

# =============================================================================
# 1. Rule delete while its record's fill is held
# =============================================================================


@pyuvm.test()
class DeleteWithFillHeld(HeldFillTest):
    """A delete and a fence complete while the only fill of the rule's record is held. The
    updates from before the delete still reach the record, and the frames after it go to the
    default action."""

    record = 4242

    async def body(self):
        env = self.env
        await self.set_up()
        self.fill.hold()
        before = await both_ports(env, self.flow, PAIRS)
        await last_beats(env, before)
        await env.wait_until(lambda: self.log.reading(self.record), 400, "fill of the record", step=1)
        self.fill.release()

        # Delete and fence in one doorbell, both done before the fill returns
        delete = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, self.flow.key()),
                                           doorbell=False)
        fence = await env.commands.submit(m.simple_command(m.OP_FENCE, 0))
        await env.commands.wait(fence)
        env.check(delete.completion is not None and delete.completion["flags"] == m.DONE,
                  f"delete completion {delete.completion}")
        env.check(self.log.reading(self.record),
                  f"record {self.record}: fill returned before the delete and the fence completed")

        # Frames after the completion miss the rule, some of them while the fill is still held
        after = await both_ports(env, self.flow, PAIRS, first_flag=3)
        await last_beats(env, after)
        returned = await self.fill_returned()
        early = sum(frame.last_cycle < returned for frame in after)
        env.check(all(frame.result.fate == "delivered" and frame.result.match_source == m.MATCH_DEFAULT
                      for frame in after), "a frame after the delete was not a default delivery")

        # The record holds the prior image and exactly the frames from before the delete
        await env.fence()
        await env.export_records(self.record, 1)
        expected = m.fold_records(updates_of(before), self.prior)
        env.check(env.model.records.get(self.record) == expected,
                  f"record {self.record}: model image is not the prior image and the {len(before)} updates")
        await env.finish()
        report(env, [f"delete with fill held: delete completed {delete.latency} cycles after fetch, "
                     f"fill returned at {returned}, {early} of {len(after)} later frames ended before it"])

# =============================================================================
# 2. Export-and-reset behind updates in a held chain
# =============================================================================


@pyuvm.test()
class ExportResetOnHeldChain(HeldFillTest):
    """Updates wait in the tracker chain of a held fill, a fence shows them past the record
    arbiter, and an export-and-reset arrives behind them while more frames race it."""

    record = 4300

    async def body(self):
        env = self.env
        await self.set_up()
        ahead = await self.updates_on_held_fill()

        images = []

        def exported(ring, data, header):
            if header["info"] != self.record:
                return False
            images.append((ring, data[1], data[16:], header["time"]))
            return True

        env.scoreboard.export_hooks.insert(0, exported)
        command = await env.commands.submit(m.record_command(m.OP_RECORD_EXPORT_RESET, 0, self.record, 1),
                                            expect=None)
        racing = await both_ports(env, self.flow, PAIRS, first_flag=3)
        await last_beats(env, racing)
        fetch, returned = await self.fill_after_fetch(command, "export-and-reset")
        await env.commands.wait(command)
        env.model.counters[m.CNT_COMMANDS] += 1
        completion = command.completion
        env.check(completion["flags"] == m.DONE and completion["time"] == 1,
                  f"export-and-reset completion {completion}")
        await env.wait_until(lambda: images, 4000, "export entry of the record")

        # Every update ahead of the fence is in the image, the racing ones on either side
        updates = updates_of(ahead) + updates_of(racing)
        ring, reason, image, _ = images[0]
        env.model.counters[m.CNT_EXPORTS] += 1
        env.check(ring == RECORD_RING and reason == m.REASON_EXPORT_RESET,
                  f"export on ring {ring} with reason {reason}")
        split = m.export_split(updates, self.prior, image)
        env.check(split is not None and split >= len(ahead),
                  f"record {self.record}: export-and-reset image holds {split} updates, "
                  f"{len(ahead)} were ahead of the fence")
        env.scoreboard.export_hooks.remove(exported)
        if split is not None:
            rest = m.fold_records(updates[split:], m.record_reset(image))
            env.model.records.set(self.record, rest)
        await env.fence()
        await env.export_records(self.record, 1)
        env.check(len(images) == 1, f"{len(images)} export entries for one export-and-reset")
        await env.finish()
        report(env, [f"export-and-reset on a held chain: fetch {fetch}, fill returned {returned}, "
                     f"{split} of {len(updates)} updates in the image, {len(ahead)} ahead of the fence"])

# =============================================================================
# 3. Flush behind updates in a held chain
# =============================================================================


@pyuvm.test()
class FlushWithFillHeld(HeldFillTest):
    """A flush taken while updates wait for a held fill writes the record back with all of
    them, and completes only after the write response."""

    record = 4400

    async def body(self):
        env = self.env
        await self.set_up()
        await self.updates_on_held_fill()
        flush = await env.commands.submit(m.simple_command(m.OP_CACHE_FLUSH, 0))
        await env.wait_until(lambda: flush.address in env.host.read_if.fetch_cycle, 2000,
                             "fetch of the flush", step=1)
        fetch = env.host.read_if.fetch_cycle[flush.address]
        await ClockCycles(env.dut.clk, 200)
        status = await env.csr.read(m.REG_STATUS)
        held = self.log.reading(self.record)
        env.check(held, f"record {self.record}: fill returned within 200 cycles of the flush fetch")
        env.check(status & 4, f"STATUS {status:#x} while a flush waits for a held fill")

        returned = await self.fill_returned()
        await env.commands.wait(flush)
        responses = [cycle for cycle in self.log.cycles(self.record, "close", "write") if cycle > returned]
        env.check(responses and flush.written >= 0 and responses[0] < flush.written,
                  f"record {self.record}: write responses {responses}, flush completion written at "
                  f"{flush.written}")
        expected = env.model.records.get(self.record)
        env.check(env.dram.read_record(self.record) == expected,
                  f"record {self.record}: DRAM after the flush differs from the model\n"
                  f"  seen     {env.dram.read_record(self.record).hex()}\n  expected {expected.hex()}")
        status = await env.csr.read(m.REG_STATUS)
        env.check(not status & 4, f"STATUS {status:#x} after the flush completed")
        await env.finish()
        report(env, [f"flush with fill held: fetch {fetch}, fill returned {returned}, "
                     f"write response {responses[:1]}, completion written {flush.written}"])

# =============================================================================
# 4. Invalidate behind updates in a held chain
# =============================================================================


@pyuvm.test()
class InvalidateOnHeldChain(HeldFillTest):
    """An invalidate arrives behind fenced updates that wait for a held fill. The fill data
    that returns afterwards must not bring the old image back, so the record is empty after
    the invalidate and holds only the updates that follow it."""

    record = 4500

    async def body(self):
        env = self.env
        await self.set_up()
        await self.updates_on_held_fill()
        invalidate = await env.commands.submit(m.record_command(m.OP_RECORD_INVALIDATE, 0, self.record, 1))
        fetch, returned = await self.fill_after_fetch(invalidate, "invalidate")
        await env.commands.wait(invalidate)
        await env.fence()
        export = await env.export_records(self.record, 1)
        env.check(export.completion["time"] == 0, f"export of the invalidated record sent {export.completion['time']}")

        after = await both_ports(env, self.flow, 2, first_flag=5)
        await last_beats(env, after)
        await env.drain()
        await env.fence()
        await env.export_records(self.record, 1)
        expected = m.fold_records(updates_of(after), bytes(64))
        env.check(env.model.records.get(self.record) == expected,
                  f"record {self.record}: model image is not the {len(after)} updates after the invalidate")
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=20000)
        env.check(env.dram.read_record(self.record) == expected,
                  f"record {self.record}: DRAM after the flush differs from the updates after the invalidate")
        await env.finish()
        report(env, [f"invalidate on a held chain: fetch {fetch}, fill returned {returned}"])

# =============================================================================
# 5. Timeout check behind updates in a held chain
# =============================================================================


@pyuvm.test()
class TimeoutCheckOnHeldChain(HeldFillTest):
    """The record in DRAM is long inactive, but fenced updates wait for its held fill. Timeout
    checks issued after the fence are ordered behind them and must find the record active,
    so nothing is exported and nothing is lost."""

    record = 4600

    async def body(self):
        env = self.env
        await self.set_up()
        ahead = await self.updates_on_held_fill()
        timeout = 20_000
        await env.commit({m.REG_SCAN_FIRST: self.record, m.REG_SCAN_COUNT: 1, m.REG_SCAN_INTERVAL: 8,
                          m.REG_INACTIVE_TIMEOUT_LO: timeout, m.REG_SCAN_CTRL: 1})
        env.check(self.log.reading(self.record), "fill returned before the timeout scan started")
        returned = await self.fill_returned()
        await ClockCycles(env.dut.clk, 400)
        await env.commit({m.REG_SCAN_CTRL: 0})
        await env.rings.poll()
        exports = [data for ring, data in env.scoreboard.received_exports
                   if m.le(data, 4, 4) == self.record]
        env.check(not exports, f"record {self.record}: {len(exports)} timeout exports of an active record")
        env.check(env.ptp_value - max(frame.timestamp for frame in ahead) < timeout,
                  "the last update is older than the timeout, so the check proves nothing")

        await env.fence()
        await env.export_records(self.record, 1)
        expected = m.fold_records(updates_of(ahead), self.prior)
        env.check(env.model.records.get(self.record) == expected,
                  f"record {self.record}: model image is not the prior image and the {len(ahead)} updates")
        await env.finish()
        report(env, [f"timeout check on a held chain: fill returned {returned}, no timeout export"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_held_fills"))
    def test_nfm_held_fills(testcase):
        run_module("test_nfm_held_fills", testcase=testcase)
