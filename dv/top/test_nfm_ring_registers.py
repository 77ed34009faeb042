# =============================================================================
# test_nfm_ring_registers.py : HEAD against tail updates, CTRL.enable timing
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles, Event, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402

SEED = 20261225
HEAD_RING = 6
ENTRY_UNITS = 8
FILL_ENTRIES = 30
OFFSETS = range(-10, 11)
COVERED = range(-5, 6)
SWITCH_RING = 9
ENTRY_UNITS_60 = 5
EXPORT_RING = 11
EXPORT_FIRST = 40000
EXPORT_COUNT = 4

# =============================================================================
# Write response gate and register port log
# =============================================================================


class ResponseGate:
    """Holds the B responses of one ring's host writes until released."""

    def __init__(self, env, ring):
        self.env = env
        self.ring = ring
        self.armed = False
        self.held = 0
        self.open = Event()
        write_if = env.host.write_if
        original = write_if._respond

        async def gated(awid, address, resp, due, epoch):
            if awid == self.ring and self.armed:
                self.held += 1
                await self.open.wait()
            await original(awid, address, resp, due, epoch)

        write_if._respond = gated

    def arm(self):
        self.armed = True
        self.held = 0
        self.open.clear()

    def release(self):
        self.armed = False
        self.open.set()


class PortLog:
    """Host B handshakes of one ring, and every register write with the cycle in which both
    its address and data were taken and the cycle of its first BVALID."""

    def __init__(self, env, ring):
        self.env = env
        self.ring = ring
        self.responses = []
        self.writes = []
        self.task = cocotb.start_soon(self.run())

    def writes_to(self, offset):
        return [(taken, response) for address, taken, response in self.writes if address == offset]

    async def run(self):
        env, dut = self.env, self.env.dut
        address = aw_cycle = w_cycle = None
        while True:
            await RisingEdge(dut.clk)
            cycle = env.cycle
            if int(dut.m_host_bvalid.value) and int(dut.m_host_bready.value) and int(dut.m_host_bid.value) == self.ring:
                self.responses.append(cycle)
            if int(dut.s_csr_awvalid.value) and int(dut.s_csr_awready.value):
                address, aw_cycle = int(dut.s_csr_awaddr.value), cycle
            if int(dut.s_csr_wvalid.value) and int(dut.s_csr_wready.value):
                w_cycle = cycle
            if aw_cycle is not None and w_cycle is not None and int(dut.s_csr_bvalid.value):
                self.writes.append((address, max(aw_cycle, w_cycle), cycle))
                address = aw_cycle = w_cycle = None


async def read_all(env, expected, what):
    """Polls the head ring until every expected entry has been read."""
    limit = env.cycle + 4000
    while True:
        await ClockCycles(env.dut.clk, 16)
        await env.rings.poll([HEAD_RING])
        if not expected:
            return
        if env.cycle > limit:
            raise CheckFailure(f"{len(expected)} entries of ring {HEAD_RING} never arrived {what}")

# =============================================================================
# 1. HEAD write in the cycle of a tail update
# =============================================================================


@pyuvm.test()
class HeadWriteOnTailUpdate(NfmBaseTest):
    """A 4 KB ring holds 30 entries of eight units that software has read and not released.
    One more entry is written and its B response held, then released together with a HEAD
    write that frees the 30 entries, at offsets of -8 to 8 cycles between the B handshake and
    the register write. Both must be taken: TAIL passes the entry, HEAD reads back the value
    written and 29 further entries, which fit only under the new head, are all delivered."""

    async def body(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, HEAD_RING).word()
        await env.configure(rings=[m.COMPLETION_RING], commit={m.REG_DEFAULT_ACTION_LO: whole})
        env.rings.stop()
        await env.rings.configure(HEAD_RING, 12, enable=True, drain=False)
        gate = ResponseGate(env, HEAD_RING)
        head_register = m.ring_register(HEAD_RING, m.RING_HEAD)
        tail_register = m.ring_register(HEAD_RING, m.RING_TAIL)
        log = PortLog(env, HEAD_RING)
        flow = Flow(0, 4100, kind=0)
        env.check(m.units_of(100) + 1 == ENTRY_UNITS, "a 100-byte frame takes eight units")
        model_ring = env.model.rings[HEAD_RING]
        expected = env.scoreboard.expected[(HEAD_RING, 0)]

        async def deliver(count, what):
            await env.rx[0].send_paced([flow.sent(100) for _ in range(count)], env, rate=0.5)
            await env.rx[0].idle()
            await read_all(env, expected, what)

        await deliver(FILL_ENTRIES, "in the first fill")
        sent = FILL_ENTRIES
        measured = []
        for delay in OFFSETS:
            # One more entry, its B response held, on 30 read and unreleased entries
            await env.csr.write(m.REG_IRQ_STATUS, 1 << HEAD_RING)
            tail_before = await env.csr.read(tail_register)
            gate.arm()
            env.rx[0].send(flow.sent(100))
            sent += 1
            await env.rx[0].idle()
            await env.wait_until(lambda: gate.held > 0, 2000, "the held write of the race entry", step=4)
            await ClockCycles(env.dut.clk, 8)
            head = env.rings.read_unit[HEAD_RING]
            responses = len(log.responses)
            writes = len(log.writes_to(head_register))

            # B response and HEAD write released with the given distance
            async def open_gate(wait):
                if wait:
                    await ClockCycles(env.dut.clk, wait)
                gate.release()

            await RisingEdge(env.dut.clk)
            opener = cocotb.start_soon(open_gate(max(0, delay)))
            if delay < 0:
                await ClockCycles(env.dut.clk, -delay)
            await env.csr.write(head_register, head)
            await opener
            await ClockCycles(env.dut.clk, 16)
            model_ring.head = head
            head_writes = log.writes_to(head_register)
            if len(log.responses) > responses and len(head_writes) > writes:
                measured.append(head_writes[writes][0] - log.responses[responses])
            else:
                env.fail(f"offset {delay}: B handshake or HEAD write not seen")

            # Both taken
            seen_head = await env.csr.read(head_register)
            tail = await env.csr.read(tail_register)
            status = await env.csr.read(m.REG_IRQ_STATUS)
            env.check(seen_head == head, f"offset {delay}: HEAD reads {seen_head}, written {head}")
            env.check(tail == (tail_before + ENTRY_UNITS) % 256,
                      f"offset {delay}: TAIL {tail} after the race entry, {tail_before} before it")
            env.check(status & (1 << HEAD_RING), f"offset {delay}: IRQ_STATUS {status:#x} after the tail moved")
            await read_all(env, expected, f"after the race at offset {delay}")

            # The refill fits only under the new head
            await deliver(FILL_ENTRIES - 1, f"after the race at offset {delay}")
            sent += FILL_ENTRIES - 1
        missing = [offset for offset in COVERED if offset not in measured]
        env.check(len(measured) == len(OFFSETS) and not missing,
                  f"register write minus B handshake over the sweep: {measured}, none at {missing}")
        counters = await env.finish()
        env.check(counters[m.CNT_RING_FULL + HEAD_RING] == 0 and counters[m.CNT_DELIVERED + HEAD_RING] == sent,
                  f"ring {HEAD_RING}: DELIVERED {counters[m.CNT_DELIVERED + HEAD_RING]}, "
                  f"RING_FULL {counters[m.CNT_RING_FULL + HEAD_RING]}, {sent} frames")
        report(env, [f"HEAD write on a tail update: {len(measured)} races, register write minus B handshake "
                     f"{sorted(measured)} cycles, DELIVERED[{HEAD_RING}] {counters[m.CNT_DELIVERED + HEAD_RING]}"])

@pyuvm.test()
class HeadWriteOnSpaceCheck(NfmBaseTest):
    """A 4 KB ring holds 31 read and unreleased entries of eight units, so one more does not
    fit until software frees them. A frame on port 1 that needs the freed space arrives at
    distances around a HEAD write that frees them, first in steps of four cycles and then cycle
    by cycle around the point where its outcome changes. Each such frame must be delivered
    whole or counted as ring full, both being allowed near the write, and no entry may be
    overwritten or written twice."""

    async def body(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, HEAD_RING).word()
        await env.configure(rings=[m.COMPLETION_RING], commit={m.REG_DEFAULT_ACTION_LO: whole})
        env.rings.stop()
        await env.rings.configure(HEAD_RING, 12, enable=True, drain=False)
        head_register = m.ring_register(HEAD_RING, m.RING_HEAD)
        filler = Flow(0, 4150, kind=0)
        racer = Flow(1, 4151, kind=0)
        model_ring = env.model.rings[HEAD_RING]
        expected = env.scoreboard.expected[(HEAD_RING, 0)]
        racers = {}
        entries = {}

        def take_racer(frame):
            if frame.port != 1:
                return False
            racers[frame.timestamp] = frame
            return True

        def racer_entry(ring, data, header):
            if ring != HEAD_RING or header["flags"] & 1 != 1:
                return False
            frame = racers.get(header["time"])
            env.check(frame is not None and data[16:] == frame.data and header["flags"] >> 1 == m.MATCH_DEFAULT,
                      f"ring {HEAD_RING}: port 1 entry at time {header['time']} matches no racing frame")
            entries[header["time"]] = data
            return True

        env.frame_hook = take_racer
        env.scoreboard.delivery_hook = racer_entry

        async def fill(count, what):
            await env.rx[0].send_paced([filler.sent(100) for _ in range(count)], env, rate=0.5)
            await env.rx[0].idle()
            await read_all(env, expected, what)

        async def race(distance):
            """The racing frame starts `distance` cycles after the HEAD write is offered."""
            head = env.rings.read_unit[HEAD_RING]
            frame = racer.sent(100)
            await RisingEdge(env.dut.clk)
            if distance < 0:
                env.rx[1].send(frame)
                await ClockCycles(env.dut.clk, -distance)
                await env.csr.write(head_register, head)
            else:
                writer = cocotb.start_soon(env.csr.write(head_register, head))
                if distance:
                    await ClockCycles(env.dut.clk, distance)
                env.rx[1].send(frame)
                await writer
            model_ring.head = head
            await env.rx[1].idle()
            await ClockCycles(env.dut.clk, 200)
            await env.rings.poll([HEAD_RING])
            delivered = frame.timestamp in entries
            model = env.model
            model.counters[m.CNT_RX_FRAMES + 1] += 1
            model.counters[m.CNT_DEFAULT_HIT] += 1
            model.counters[(m.CNT_DELIVERED if delivered else m.CNT_RING_FULL) + HEAD_RING] += 1
            if delivered:
                model_ring.accept(ENTRY_UNITS)
            await fill(FILL_ENTRIES + 1 - delivered, f"after the race at {distance}")
            return delivered

        await fill(FILL_ENTRIES + 1, "in the first fill")
        outcomes = {}
        for distance in range(-100, 1, 4):
            outcomes[distance] = await race(distance)
        flips = [distance for distance in outcomes if distance + 4 in outcomes
                 and outcomes[distance] != outcomes[distance + 4]]
        env.check(not outcomes[-100] and outcomes[0] and len(flips) == 1,
                  f"racing frames delivered by distance: {outcomes}")
        for distance in range((flips or [0])[0] - 3, (flips or [0])[0] + 4):
            if distance not in outcomes:
                outcomes[distance] = await race(distance)
        counters = await env.finish()
        delivered = sum(outcomes.values())
        env.check(counters[m.CNT_RING_FULL + HEAD_RING] == len(outcomes) - delivered,
                  f"RING_FULL[{HEAD_RING}] {counters[m.CNT_RING_FULL + HEAD_RING]} for "
                  f"{len(outcomes) - delivered} racing frames not delivered")
        line = " ".join(f"{distance}:{'D' if outcomes[distance] else 'F'}" for distance in sorted(outcomes))
        report(env, [f"HEAD write on a space check: {len(outcomes)} racing frames, {delivered} delivered, "
                     f"by distance {line}"])

# =============================================================================
# 2. CTRL.enable from the cycle after BVALID
# =============================================================================


class HeaderLog:
    """Entry headers of one ring as the block writes them, by port and time stamp. Entries of
    60-byte frames take five units each and start on multiples of five from the base."""

    def __init__(self, env, ring):
        self.env = env
        self.ring = ring
        self.start = tb.ring_base(ring)
        self.headers = {}
        write_if = env.host.write_if
        original = write_if.on_write

        def on_write(awid, address, data):
            if awid == self.ring:
                self.seen(address, data)
            original(awid, address, data)

        write_if.on_write = on_write

    def seen(self, address, data):
        first = -(-(address - self.start) // m.UNIT_BYTES)
        for unit in range(first, (address + len(data) - self.start) // m.UNIT_BYTES):
            offset = self.start + m.UNIT_BYTES * unit - address
            if unit % ENTRY_UNITS_60 == 0 and offset + m.UNIT_BYTES <= len(data):
                header = m.parse_entry_header(data[offset:offset + m.UNIT_BYTES])
                if header["type"] == m.ENTRY_WHOLE and header["length"] == 60:
                    self.headers[(header["flags"] & 1, header["time"])] = unit


def check_switches(env, frames, delivered, disable, enable):
    """Along each port the outcome runs delivered, dropped, delivered. A frame whose last beat
    came in or after the cycle of a write's first BVALID is decided after it."""
    summary = []
    for port in range(m.PORTS):
        own = [frame for frame in frames if frame.port == port]
        outcomes = ["D" if (port, frame.timestamp) in delivered else "N" for frame in own]
        runs = "".join(outcome for index, outcome in enumerate(outcomes)
                       if index == 0 or outcomes[index - 1] != outcome)
        env.check(runs == "DND", f"port {port}: outcomes run {runs}, expected delivered, dropped, delivered")
        for frame, outcome in zip(own, outcomes):
            if frame.last_cycle >= enable:
                env.check(outcome == "D", f"port {port}: frame with last beat at {frame.last_cycle} dropped, "
                                          f"enable BVALID at {enable}")
            elif frame.last_cycle >= disable:
                env.check(outcome == "N" or all(later == "D" for later in outcomes[own.index(frame):]),
                          f"port {port}: frame with last beat at {frame.last_cycle} delivered, "
                          f"disable BVALID at {disable}")
        summary.append(f"port {port}: {outcomes.count('D')} delivered, {outcomes.count('N')} dropped")
    return summary


@pyuvm.test()
class RingEnableTiming(NfmBaseTest):
    """Line-rate 60-byte frames on both ports to one ring, which software disables and enables
    again 600 cycles later. Every frame whose last beat comes in or after the cycle of the
    disable write's first BVALID is dropped unless it is behind the enable, every frame from the
    enable's BVALID on is delivered, and each port switches once each way. An export to a
    disabled ring finds no credit and completes with ring full, and sends every record once
    the ring is enabled."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        whole = delivery_action(m.ACT_WHOLE, SWITCH_RING).word()
        await env.configure(rings=[SWITCH_RING, EXPORT_RING, m.COMPLETION_RING], size_log2=20,
                            commit={m.REG_DEFAULT_ACTION_LO: whole})
        ctrl = m.ring_register(SWITCH_RING, m.RING_CTRL)
        log = PortLog(env, SWITCH_RING)
        headers = HeaderLog(env, SWITCH_RING)
        env.scoreboard.lossy.add(SWITCH_RING)

        # Traffic across a disable and an enable
        frames = []
        senders = []
        for port in range(m.PORTS):
            batch = [Flow(port, 4200 + number % 16, kind=number % 2).sent(60) for number in range(500)]
            frames += batch
            senders.append(cocotb.start_soon(env.rx[port].send_paced(batch, env, rate=1.0)))
        await ClockCycles(env.dut.clk, 400)
        await env.csr.write(ctrl, 0)
        await ClockCycles(env.dut.clk, 600)
        await env.csr.write(ctrl, 1)
        for sender in senders:
            await sender
        await env.drain()

        # The drain leaves out a lossy ring, so wait for every frame's fate and entry
        decided = [m.CNT_DELIVERED + SWITCH_RING, m.CNT_RING_FULL + SWITCH_RING]
        limit = env.cycle + 20000
        while True:
            counts = [await env.csr.counter(index) for index in decided]
            if sum(counts) == len(frames) and counts[0] == len(headers.headers):
                break
            if env.cycle > limit:
                raise CheckFailure(f"ring {SWITCH_RING}: DELIVERED and RING_FULL {counts} for {len(frames)} frames, "
                                   f"{len(headers.headers)} entries written")
            await ClockCycles(env.dut.clk, 64)
        switches = log.writes_to(ctrl)
        env.check(len(switches) == 2, f"{len(switches)} CTRL writes seen on the register port")
        disable, enable = (switches + [(0, 0), (0, 0)])[0][1], (switches + [(0, 0), (0, 0)])[1][1]
        summary = check_switches(env, frames, headers.headers, disable, enable)

        # Export credits of a disabled ring
        for index in range(EXPORT_FIRST, EXPORT_FIRST + EXPORT_COUNT):
            env.dram.write_record(index, m.record_update(bytes(64), m.INSTR_NETFLOW, EXPORT_RING,
                                                         rng.randrange(60, 1500), rng.getrandbits(40), 0x10))
        await env.csr.write(m.ring_register(EXPORT_RING, m.RING_CTRL), 0)
        env.model.rings[EXPORT_RING].enabled = False
        env.rings.enabled[EXPORT_RING] = False
        refused = await env.export_records(EXPORT_FIRST, EXPORT_COUNT)
        env.check(refused.completion["flags"] == m.RING_FULL and refused.completion["time"] == 0,
                  f"export to a disabled ring: status {refused.completion['flags']}, info {refused.completion['time']}")
        await env.rings.configure(EXPORT_RING, 16, enable=True)
        sent = await env.export_records(EXPORT_FIRST, EXPORT_COUNT)
        env.check(sent.completion["flags"] == m.DONE and sent.completion["time"] == EXPORT_COUNT,
                  f"export after the enable: status {sent.completion['flags']}, info {sent.completion['time']}")
        skipped = (m.CNT_DELIVERED + SWITCH_RING, m.CNT_RING_FULL + SWITCH_RING)
        counters = await env.finish(skip=skipped)
        delivered, full = (counters[index] for index in skipped)
        env.check(delivered == len(headers.headers) and full == len(frames) - delivered,
                  f"ring {SWITCH_RING}: DELIVERED {delivered} and RING_FULL {full}, {len(headers.headers)} "
                  f"entries written for {len(frames)} frames")
        report(env, [f"ring enable timing: disable BVALID at {disable}, enable BVALID at {enable}, "
                     + ", ".join(summary) + f", RING_FULL[{SWITCH_RING}] {full}"])

# =============================================================================
# 3. CMD_CTRL.enable and the command ring head
# =============================================================================


class ReadLog:
    """Host AR handshakes with their cycles and addresses."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_host_arvalid.value) and int(dut.m_host_arready.value):
                self.reads.append((self.env.cycle, int(dut.m_host_araddr.value)))


def wildcard_adds(first, count):
    return [m.wild_command(m.OP_WILD_ADD, 0, first + number, key=Flow(0, 4900 + first + number, kind=1).key(),
                           action=delivery_action(m.ACT_DROP, 0), src_prefix=32, dst_prefix=32, enables=0x0F)
            for number in range(count)]


@pyuvm.test()
class CommandRingDisable(NfmBaseTest):
    """Five commands run, then software clears CMD_CTRL.enable. CMD_HEAD must return to 0, and
    three commands written from the base with a doorbell while the ring is disabled must not be
    fetched for 1,000 cycles. Once the ring is enabled they must be fetched from the base and
    complete once each."""

    async def body(self):
        env = self.env
        await env.configure(rings=[m.COMPLETION_RING])
        reads = ReadLog(env)
        commands = env.commands
        for data in wildcard_adds(0, 5):
            await commands.run(data)
        head = await env.csr.read(m.REG_CMD_HEAD)
        env.check(head == 5, f"CMD_HEAD {head} after five commands")

        # Disabled: the head returns to 0 and a doorbell fetches nothing
        await env.csr.write(m.REG_CMD_CTRL, 0)
        await ClockCycles(env.dut.clk, 32)
        head = await env.csr.read(m.REG_CMD_HEAD)
        env.check(head == 0, f"CMD_HEAD {head} with the command ring disabled")
        commands.producer = commands.known_head = 0
        waiting = [await commands.submit(data, doorbell=False) for data in wildcard_adds(5, 3)]
        await env.csr.write(m.REG_CMD_TAIL, commands.producer)
        quiet_from = len(reads.reads)
        await ClockCycles(env.dut.clk, 1000)
        fetched = reads.reads[quiet_from:]
        head = await env.csr.read(m.REG_CMD_HEAD)
        env.check(not fetched and head == 0 and all(command.completion is None for command in waiting),
                  f"disabled command ring: reads {fetched}, CMD_HEAD {head}")

        # Enabled again: fetched from the base
        await env.csr.write(m.REG_CMD_CTRL, 1)
        for command in waiting:
            await commands.wait(command)
        fetched = sorted({address for _, address in reads.reads[quiet_from:]})
        env.check(fetched == [tb.CMD_BASE], f"command reads after the enable at {[hex(a) for a in fetched]}")
        env.check([command.address for command in waiting] == [tb.CMD_BASE + 64 * number for number in range(3)]
                  and all(command.address in env.host.read_if.fetch_cycle for command in waiting),
                  "the three commands were not fetched from the base")
        counters = await env.finish()
        env.check(counters[m.CNT_COMMANDS] == 8, f"COMMANDS {counters[m.CNT_COMMANDS]} for eight commands")
        head = await env.csr.read(m.REG_CMD_HEAD)
        report(env, [f"command ring disable: CMD_HEAD 0 while disabled, no read in 1,000 cycles, then "
                     f"read from {[hex(a) for a in fetched]}, CMD_HEAD {head}"])


# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_ring_registers"))
    def test_nfm_ring_registers(testcase):
        run_module("test_nfm_ring_registers", testcase=testcase)
