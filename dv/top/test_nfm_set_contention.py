# =============================================================================
# test_nfm_set_contention.py : hot record beside scan and exports on its set
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import TCP_FLAGS, Flow, m, record_action  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, RangeExport, report  # noqa: E402
from test_nfm_held_fills import DramLog  # noqa: E402

CONTENTION_CYCLES = 20000
BRIEF_SCAN_TRAFFIC_CYCLES = 3000
ROUND_CYCLES = 1000

# Record index bits 9:0 select the set at full size
CACHE_SETS = 1024
SET = 333
HOT_RECORD = SET + CACHE_SETS * 40
COMMAND_BASE = SET + CACHE_SETS * 200
COMMANDS_PER_ROUND = 12
RANGE_FIRST = SET + CACHE_SETS * 80
RANGE_COUNT = CACHE_SETS + 1
SCAN_BASE = SET + CACHE_SETS * 100

HOT_RING = 4
COMMAND_RING = 5
SCAN_RING = 6
SCAN_INTERVAL = 4
INACTIVE_NS = 300_000
ACTIVE_NS = 600_000
TIME_JUMP_NS = 50_000_000_000

# Arrival watchdog: a fixed allowance plus the paced rate of one record per 256 cycles
ARRIVAL_BASE = 20_000
PACED_CYCLES = 256

# Short scan beside the hot flow
BRIEF_SCAN_INTERVAL = 16
BRIEF_SCAN_CYCLES = 400
DROP_STEP = 500


def scan_record(round_number):
    return SCAN_BASE + CACHE_SETS * round_number


def command_records(round_number):
    first = COMMAND_BASE + CACHE_SETS * COMMANDS_PER_ROUND * round_number
    return [first + CACHE_SETS * number for number in range(COMMANDS_PER_ROUND)]


def netflow_image(channel, first, last, packets):
    image = bytearray(m.RECORD_BYTES)
    image[0], image[1] = m.INSTR_NETFLOW + 1, channel
    m.put_le(image, 8, 8, first)
    m.put_le(image, 16, 8, last)
    m.put_le(image, 24, 8, packets)
    m.put_le(image, 32, 8, 64 * packets)
    image[40] = 0x12
    return bytes(image)

# =============================================================================
# Watchdog, scan exports and drop log
# =============================================================================


class ArrivalWatch:
    """Deadlines in simulated cycles for completions and exports, each with the condition
    that shows its arrival. The test fails as soon as one passes, naming what never
    arrived."""

    def __init__(self, env):
        self.env = env
        self.items = {}
        self.task = cocotb.start_soon(self._run())

    def expect(self, name, deadline, arrived):
        self.items[name] = (deadline, arrived)

    def pending(self):
        return len(self.items)

    def stop(self):
        self.task.cancel()

    async def _run(self):
        env = self.env
        while True:
            await ClockCycles(env.dut.clk, 16)
            for name, (_, arrived) in list(self.items.items()):
                if arrived():
                    del self.items[name]
            late = [(deadline, name) for name, (deadline, _) in self.items.items() if env.cycle > deadline]
            if late:
                message = f"watchdog at cycle {env.cycle}: " + ", ".join(
                    f"{name} (due by {deadline})" for deadline, name in sorted(late)[:8])
                env.fail(message)
                raise CheckFailure(message)


class ScanExports:
    """Timeout exports of the scanned records, each checked against the model's own check at
    the time the entry carries."""

    def __init__(self, env, records):
        self.env = env
        self.records = set(records)
        self.arrival = {}

    def export(self, ring, data, header):
        index = header["info"]
        if index not in self.records:
            return False
        env = self.env
        expected = env.model.timeout_check(index, header["time"], INACTIVE_NS, ACTIVE_NS, credit=True)
        if expected is None or expected == "retry":
            env.fail(f"record {index}: timeout export at {header['time']} that the model does not make")
        else:
            env.check(data == expected.data and ring == SCAN_RING,
                      f"ring {ring}: timeout export of record {index} differs from the model\n"
                      f"  seen     {data.hex()}\n  expected {expected.data.hex()}")
        env.check(index not in self.arrival, f"record {index}: second timeout export")
        self.arrival.setdefault(index, env.cycle)
        return True


class DropLog:
    """Overload drops of both ports, sampled from the low words of the counters."""

    def __init__(self, env, start):
        self.env = env
        self.start = start
        self.samples = []
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.task.cancel()

    async def _run(self):
        env = self.env
        while True:
            total = 0
            for port in range(m.PORTS):
                for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO):
                    total += await env.csr.read(m.counter_register(base + port))
            self.samples.append(total)
            await ClockCycles(env.dut.clk, DROP_STEP)

    def steps(self):
        return [total - previous for previous, total in zip([0] + self.samples, self.samples)]

# =============================================================================
# Hot flow
# =============================================================================


class HotRecordTest(NfmBaseTest):
    """One flow on both ports, every frame a NetFlow update of a record not cached at the
    start. Which frames are dropped for overload depends on timing, so the frames are taken
    from the model and resolved from the record afterwards."""

    cycle_limit = 2_000_000

    def preload(self, index, image):
        # A record the model has not set reads DRAM at the time of a check, and DRAM may by
        # then hold a later write-back, so the model takes every image now
        self.env.dram.write_record(index, image)
        self.env.model.records.set(index, image)

    async def set_up(self):
        env = self.env
        env.cycle_limit = self.cycle_limit
        await env.configure(size_log2=20, commit={m.REG_KEY_CTRL: 1})
        await env.commands.configure(size_log2=12)
        for ring in (HOT_RING, COMMAND_RING, SCAN_RING):
            env.rings.watched.add(ring)
        await env.wait_exact_clear()
        env.jump_time(TIME_JUMP_NS)
        await ClockCycles(env.dut.clk, 2)
        self.now = env.ptp_value
        self.flow = Flow(0, 700, kind=0)
        await env.add_exact(self.flow.key(), record_action(HOT_RECORD, HOT_RING))
        self.prior = netflow_image(HOT_RING, self.now - 5000, self.now - 4000, 3)
        self.preload(HOT_RECORD, self.prior)
        self.log = DramLog(env)

    def start_traffic(self, cycles):
        """Line-rate frames of the flow on both ports, the two frames of a pair alike."""
        env = self.env
        self.per_port = int(cycles / tb.wire_cycles(60))
        self.hot = []

        def capture(frame):
            if frame.tag is self.flow:
                self.hot.append(frame)
                return True
            return False

        env.frame_hook = capture
        data = [self.flow.frame(60, TCP_FLAGS[number % len(TCP_FLAGS)]) for number in range(self.per_port)]
        self.start = env.cycle
        self.drops = DropLog(env, self.start)
        self.senders = [cocotb.start_soon(env.rx[port].send_paced(
            [tb.SentFrame(port, frame, tag=self.flow) for frame in data], env)) for port in range(m.PORTS)]

    async def end_traffic(self):
        env = self.env
        for sender in self.senders:
            await sender
        await env.wait_until(lambda: len(self.hot) == 2 * self.per_port, 4000, "last beats of the flow's frames")
        self.drops.stop()
        return max(frame.last_cycle for frame in self.hot) - self.start

    async def flush_and_resolve(self):
        """Fence and flush, then the hot record in DRAM must be its prior image folded with as
        many of the flow's frames as the counters show aggregated, the last of them at its
        last time. The model then takes the design's split into aggregated and dropped."""
        env = self.env
        await env.drain(100000)
        await env.fence(100000)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=200000)
        env.frame_hook = None
        counters = await env.csr.counters()
        frames, prior = self.hot, self.prior
        image = env.dram.read_record(HOT_RECORD)
        dropped = [counters[m.CNT_OVERLOAD_NO_CELL + port] + counters[m.CNT_OVERLOAD_FIFO + port]
                   for port in range(m.PORTS)]
        aggregated = len(frames) - sum(dropped)
        count = m.le(image, 24, 8) - m.le(prior, 24, 8)
        times = sorted(frame.timestamp for frame in frames)
        last = m.le(image, 16, 8)
        flags = prior[40]
        for frame in frames:
            flags |= m.walk(frame.data).tcp_flags
        consistent = (image[:2] == prior[:2] and image[8:16] == prior[8:16] and count == aggregated
                      and m.le(image, 32, 8) == m.le(prior, 32, 8) + 60 * count
                      and image[40] & prior[40] == prior[40] and image[40] | flags == flags
                      and image[41:] == bytes(23) and last in times
                      and sum(1 for time in times if time <= last) >= count)
        env.check(consistent, f"hot record {HOT_RECORD} is no NetFlow fold of {aggregated} of its "
                              f"{len(frames)} frames (drops by port {dropped}): {image.hex()}")
        model = env.model.counters
        for port in range(m.PORTS):
            sent = sum(1 for frame in frames if frame.port == port)
            model[m.CNT_RX_FRAMES + port] += sent
            for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO):
                model[base + port] = counters[base + port]
            env.coverage[f"fate.overload.port{port}"] += dropped[port]
            env.coverage[f"fate.aggregated.port{port}"] += sent - dropped[port]
        model[m.CNT_AGGREGATED] += aggregated
        model[m.CNT_EXACT_HIT] += aggregated
        env.model.records.set(HOT_RECORD, image)
        self.overload = sum(dropped)
        self.aggregated = aggregated

    def fills(self):
        """DRAM reads of the hot record, so misses, from the start of the traffic."""
        return [cycle - self.start for cycle in self.log.cycles(HOT_RECORD, "open", "read")]

# =============================================================================
# 1. Hot record beside a timeout scan and record commands on its set
# =============================================================================


@pyuvm.test()
class HotRecordSetContention(HotRecordTest):
    """The hot record shares its cache set with a timeout scan, which checks one due record
    every four cycles and moves to the next record of the set once it has been exported,
    and with twelve records of the set that every round exports or exports and resets in
    one doorbell. The middle round also exports and resets a range of 1,025 records, two
    of them on the set and one on every other set, which the later rounds queue behind.
    Every export and completion must equal the model and arrive before its watchdog
    deadline, the hot record must hold exactly its aggregated frames, and after a flush
    every record in DRAM must equal the model. Overload drops are reported."""

    async def body(self):
        env = self.env
        cycles = CONTENTION_CYCLES
        rounds = cycles // ROUND_CYCLES
        await self.set_up()
        now = self.now

        # Command records, the range and scan records, the latter alternately due for an
        # inactive and an active timeout
        commanded = [index for number in range(rounds) for index in command_records(number)]
        for number, index in enumerate(commanded):
            self.preload(index, netflow_image(COMMAND_RING, now - 9000, now - 100 * (number % 40), 1 + number % 7))
        for index in range(RANGE_FIRST, RANGE_FIRST + RANGE_COUNT):
            self.preload(index, netflow_image(COMMAND_RING, now - 7000, now - 6000, 1 + index % 5))
        scans = [scan_record(number) for number in range(rounds)]
        for number, index in enumerate(scans):
            if number % 2:
                self.preload(index, netflow_image(SCAN_RING, now - 2 * ACTIVE_NS, now - 2000, 2))
            else:
                self.preload(index, netflow_image(SCAN_RING, now - 4 * INACTIVE_NS, now - 2 * INACTIVE_NS, 2))
        set_records = [HOT_RECORD] + commanded + [RANGE_FIRST, RANGE_FIRST + CACHE_SETS] + scans
        env.check(all(index % CACHE_SETS == SET for index in set_records), "a record is not on the set")
        env.check(len(set(set_records)) == len(set_records), "two roles share a record")

        scan = ScanExports(env, scans)
        env.scoreboard.export_hooks.append(scan.export)
        watch = ArrivalWatch(env)
        collectors = []

        async def submit(collector):
            """Queue one record command without a doorbell. Its deadline counts every record of
            the record commands still open ahead of it, which issue one at a time."""
            ahead = sum(entry.count for entry in collectors if entry.info is None)
            await collector.submit(doorbell=False)
            collectors.append(collector)
            command = collector.command
            watch.expect(f"completion of tag {command.tag:#x}",
                         env.cycle + ARRIVAL_BASE + PACED_CYCLES * (ahead + collector.count),
                         command.done.is_set)

        async def queue_round(round_number):
            for number, index in enumerate(command_records(round_number)):
                await submit(RangeExport(env, index, 1, reset=bool((number + round_number) % 2)))

        def move_scan(index):
            watch.expect(f"timeout export of record {index}", env.cycle + ARRIVAL_BASE,
                         lambda: index in scan.arrival)
            return env.cycle

        # Round 0 and the scan settings are written ahead, so that they start with the traffic
        await queue_round(0)
        ranged = RangeExport(env, RANGE_FIRST, RANGE_COUNT, reset=True)
        settings = {m.REG_SCAN_FIRST: scans[0], m.REG_SCAN_COUNT: 1, m.REG_SCAN_INTERVAL: SCAN_INTERVAL,
                    m.REG_INACTIVE_TIMEOUT_LO: INACTIVE_NS, m.REG_ACTIVE_TIMEOUT_LO: ACTIVE_NS,
                    m.REG_SCAN_CTRL: 1}
        for offset, value in settings.items():
            await env.csr.write(offset, value)
            env.model.write_setting(offset, value)

        self.start_traffic(cycles)
        start = self.start
        await env.commands.doorbell()
        await env.csr.write(m.REG_COMMIT, 1)
        env.model.commit()
        moved = [move_scan(scans[0])]

        # The scan moves on once its record has been exported, and every round queues the
        # exports of its own twelve records
        scan_round = 0
        for round_number in range(1, rounds):
            due = start + ROUND_CYCLES * round_number
            if env.cycle < due:
                await ClockCycles(env.dut.clk, due - env.cycle)
            if scans[scan_round] in scan.arrival:
                scan_round += 1
                await env.commit({m.REG_SCAN_FIRST: scans[scan_round]}, wait=False)
                moved.append(move_scan(scans[scan_round]))
            await queue_round(round_number)
            if round_number == rounds // 2:
                await submit(ranged)
            await env.commands.doorbell()
        traffic_cycles = await self.end_traffic()

        # The remaining scan records after the traffic
        while scan_round < rounds - 1:
            await env.wait_until(lambda: scans[scan_round] in scan.arrival, ARRIVAL_BASE,
                                 f"timeout export of record {scans[scan_round]}", step=8)
            scan_round += 1
            await env.commit({m.REG_SCAN_FIRST: scans[scan_round]}, wait=False)
            moved.append(move_scan(scans[scan_round]))
        await env.wait_until(lambda: scans[-1] in scan.arrival, ARRIVAL_BASE,
                             f"timeout export of record {scans[-1]}", step=8)
        for collector in collectors:
            await collector.finish(ARRIVAL_BASE + PACED_CYCLES * RANGE_COUNT)
        await env.wait_until(lambda: not watch.pending(), 64, "the watchdog's last items")
        watch.stop()
        await env.commit({m.REG_SCAN_CTRL: 0})
        env.scoreboard.export_hooks.remove(scan.export)

        # Every record of the test in DRAM against the model after a flush
        await self.flush_and_resolve()
        checked = set_records + list(range(RANGE_FIRST, RANGE_FIRST + RANGE_COUNT))
        wrong = [index for index in checked if env.dram.read_record(index) != env.model.records.get(index)]
        for index in wrong[:4]:
            env.fail(f"record {index} in DRAM differs from the model after a flush\n"
                     f"  seen     {env.dram.read_record(index).hex()}\n"
                     f"  expected {env.model.records.get(index).hex()}")
        env.check(not wrong, f"{len(wrong)} of {len(checked)} records differ from the model in DRAM")
        await env.export_records(HOT_RECORD, 1)
        counters = await env.finish()

        fills = self.fills()
        env.check(fills and fills[0] >= 0, f"hot record fills at {fills[:4]} cycles into the traffic, so it "
                                           f"did not miss at the start")
        commands = [collector.command for collector in collectors]
        latencies = [command.latency for command in commands]
        waits = [command.done_cycle - command.submitted for command in commands if command is not ranged.command]
        ahead = [command.latency for command in commands if command.submitted < ranged.command.submitted]
        entries = sum(command.completion["time"] for command in commands)
        scan_waits = [scan.arrival[index] - cycle for index, cycle in zip(scans, moved)]
        env.check(min(latencies) >= 0, f"{sum(1 for value in latencies if value < 0)} completions without "
                                       f"a measured latency")
        report(env, [
            f"hot record on set {SET}: {2 * self.per_port} frames of 60 bytes in {traffic_cycles} cycles, "
            f"overload drops {self.overload}, {self.aggregated} aggregated, hot record fills at "
            f"{fills[:8]} cycles into the traffic",
            f"  overload drops per {DROP_STEP} cycles from the start of the traffic: {self.drops.steps()}",
            f"  {len(commands)} record commands in {rounds} rounds, {entries} export entries; latency from "
            f"fetch at most {max(latencies)} cycles, at most {max(ahead)} for the {len(ahead)} single "
            f"records ahead of the range; from submission to the completion read at most {max(waits)} for "
            f"single records and {ranged.command.done_cycle - ranged.command.submitted} for the range of "
            f"{RANGE_COUNT}",
            f"  {len(scan.arrival)} timeout exports at a check every {SCAN_INTERVAL} cycles, "
            f"{min(scan_waits)} to {max(scan_waits)} cycles after the commit that moved the scan, "
            f"{len(moved)} scan records in {rounds} rounds; EXPORTS {counters[m.CNT_EXPORTS]}"])
        env.cover("set_contention.overload" if self.overload else "set_contention.no_overload")

# =============================================================================
# 2. Hot flow after a brief timeout scan
# =============================================================================


@pyuvm.test()
class HotFlowAfterBriefScan(HotRecordTest):
    """The hot flow at line rate while a timeout scan checks one record of another set every
    16 cycles for the first 400 cycles, with both timeouts 0 so that no check exports. The
    record path is offered at most 0.58 operations per cycle, so no frame may be dropped
    for overload, and the hot record must hold every frame."""

    async def body(self):
        env = self.env
        cycles = BRIEF_SCAN_TRAFFIC_CYCLES
        await self.set_up()
        checked = scan_record(0) + 1
        self.preload(checked, netflow_image(SCAN_RING, self.now - 9000, self.now - 8000, 2))
        settings = {m.REG_SCAN_FIRST: checked, m.REG_SCAN_COUNT: 1, m.REG_SCAN_INTERVAL: BRIEF_SCAN_INTERVAL,
                    m.REG_SCAN_CTRL: 1}
        for offset, value in settings.items():
            await env.csr.write(offset, value)
            env.model.write_setting(offset, value)

        self.start_traffic(cycles)
        await env.csr.write(m.REG_COMMIT, 1)
        env.model.commit()
        await ClockCycles(env.dut.clk, BRIEF_SCAN_CYCLES)
        await env.commit({m.REG_SCAN_CTRL: 0})
        stopped = env.cycle - self.start
        traffic_cycles = await self.end_traffic()
        await self.flush_and_resolve()
        await env.export_records(HOT_RECORD, 1)
        await env.export_records(checked, 1)
        await env.finish()
        report(env, [
            f"hot flow after a brief scan: {2 * self.per_port} frames of 60 bytes in {traffic_cycles} cycles, "
            f"scan of one record every {BRIEF_SCAN_INTERVAL} cycles stopped {stopped} cycles into the "
            f"traffic, overload drops {self.overload}, {self.aggregated} aggregated",
            f"  overload drops per {DROP_STEP} cycles from the start of the traffic: {self.drops.steps()}"])
        env.check(self.overload == 0, f"{self.overload} of {2 * self.per_port} frames of one flow dropped for "
                                      f"overload after a timeout scan of {BRIEF_SCAN_CYCLES} cycles")

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_set_contention"))
    def test_nfm_set_contention(testcase):
        run_module("test_nfm_set_contention", testcase=testcase)
