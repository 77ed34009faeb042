# =============================================================================
# test_nfm_reset_reuse.py : block state after rst_n in use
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
from nfm_stimulus import Flow, delivery_action, m, record_action, spread_record  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402
from test_nfm_commands import chains_behind_full_stash  # noqa: E402
from test_nfm_record_edges import EXPORT_RING, ScanLog, due_image  # noqa: E402
from test_nfm_resets import quiet_register_port  # noqa: E402
from test_nfm_targets import add_rules, all_miss_traffic, check_touched_records  # noqa: E402

SEED = 20261230
RESET_MAX_FRAME = m.SETTINGS[m.REG_MAX_FRAME][1]
RESET_DEPTH = m.SETTINGS[m.REG_CUCKOO_DEPTH][1]
RESET_INTERVAL = m.SETTINGS[m.REG_SCAN_INTERVAL][1]
COMMAND_READ_ID = 17
COMMAND_SLOTS = 4
QUEUE_ENTRIES = 128
QUEUE_KEPT = 4
TRACKERS = 64
DRAM_LATENCY = 115

# =============================================================================
# Shared steps
# =============================================================================


def whole_to(ring):
    return delivery_action(m.ACT_WHOLE, ring).word()


async def reset_in_use(env):
    """rst_n alone with the register port quiet, up to the end of initialization."""
    await quiet_register_port(env)
    await env.reset_block()
    await env.wait_initialized()
    env.host.read_if.fetch_cycle.clear()


async def rings_without_commit(env, rings):
    """Rings and the command ring set up again with no settings commit, so that every
    setting stays at the value that rst_n left in force."""
    for ring in rings:
        await env.rings.configure(ring)
    await env.commands.configure()
    env.rings.start()


async def send_frames(env, frames, rate=0.5):
    """Frames on their own ports at once, up to their last beats but not their entries."""
    await env.send_both(frames, rate, drain=False)


def model_at_completion(env):
    """Completion check that runs the model only when the command completes. The model
    otherwise applies a rule change at submission, ahead of frames that the design still
    classifies against the old table."""

    def check(command, status, info):
        opcode = command.data[0]
        expected = env.model.command(command.data)
        if expected.status is None:
            place, _ = m.completion_place(opcode, status, info)
            env.check(status == m.DONE, f"command {opcode:#04x} tag {command.tag:#x}: status {status}")
            env.model.settle_add(command.data, status, place)
            return
        expected_info = m.completion_info(opcode, expected.status, expected.info, expected.displaced)
        env.check((status, info) == (expected.status, expected_info),
                  f"command {opcode:#04x} tag {command.tag:#x}: status {status} info {info:#x}, expected "
                  f"status {expected.status} info {expected_info:#x}")

    return check


class CommandReads:
    """Command fetch bursts on the host read channel, as (cycle, address, beats)."""

    def __init__(self, env):
        self.env = env
        self.bursts = []
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if (int(dut.m_host_arvalid.value) and int(dut.m_host_arready.value)
                    and int(dut.m_host_arid.value) == COMMAND_READ_ID):
                self.bursts.append((self.env.cycle, int(dut.m_host_araddr.value),
                                    int(dut.m_host_arlen.value) + 1))

    def beats(self):
        return sum(beats for _, _, beats in self.bursts)

# =============================================================================
# 1. Frame length limit
# =============================================================================


@pyuvm.test()
class ResetReuseFrameLimit(NfmBaseTest):
    """MAX_FRAME is committed at 9,000 and then at 200, and frames on both ports use it, each
    time before rst_n. Afterwards a frame of exactly 1,518 bytes passes on both ports and one
    of 1,519 bytes is oversize, first under the reset value in force and then after a commit
    that copies the reset shadow value."""

    async def body(self):
        env = self.env
        ring = 5
        lines = []
        for limit, lengths in ((9000, (60, 4000, 9000, 9001)), (200, (60, 150, 200, 201, 1518))):
            # Limit in use before the reset
            await env.configure(rings=[ring], commit={m.REG_MAX_FRAME: limit, m.REG_DEFAULT_ACTION_LO: whole_to(ring)})
            seen = await env.csr.read(m.REG_MAX_FRAME + m.IN_FORCE_OFFSET)
            env.check(seen == limit, f"in-force MAX_FRAME {seen} after committing {limit}")
            flows = [Flow(port, 300 + 10 * port, kind=1) for port in range(m.PORTS)]
            await env.send_both([flow.sent(length) for flow in flows for length in lengths])
            await env.finish()
            await reset_in_use(env)

            # Reset value in force, no commit yet, so the default action is drop
            edge = [flow.sent(length) for flow in flows for length in (RESET_MAX_FRAME, RESET_MAX_FRAME + 1)]
            await env.send_both(edge)
            for frame in edge:
                length = len(frame.data)
                over = length > RESET_MAX_FRAME
                env.check(frame.result.cause == ("oversize" if over else None)
                          and frame.result.fate == ("error" if over else "rule_drop"),
                          f"after MAX_FRAME {limit}, port {frame.port}: {length}-byte frame ended "
                          f"{frame.result.fate} ({frame.result.cause}) before any commit")

            # Shadow reset value taken by a commit of the default action alone
            await env.configure(rings=[ring], commit={m.REG_DEFAULT_ACTION_LO: whole_to(ring)})
            whole = [flow.sent(length) for flow in flows for length in (RESET_MAX_FRAME, RESET_MAX_FRAME + 1)]
            await env.send_both(whole)
            for frame in whole:
                length = len(frame.data)
                expected = "error" if length > RESET_MAX_FRAME else "delivered"
                env.check(frame.result.fate == expected and frame.first_beat == 0,
                          f"after MAX_FRAME {limit}, port {frame.port}: {length}-byte frame ended "
                          f"{frame.result.fate} after a commit, {expected} expected")
            counters = await env.finish()
            oversize = counters[m.CNT_ERR_OVERSIZE:m.CNT_ERR_OVERSIZE + m.PORTS]
            env.check(oversize == [2, 2], f"after MAX_FRAME {limit}: ERR_OVERSIZE {oversize}, 2 per port expected")
            lines.append(f"MAX_FRAME {limit} before rst_n: ERR_OVERSIZE {oversize}, "
                         f"DELIVERED {counters[m.CNT_DELIVERED + ring]}, RULE_DROP {counters[m.CNT_RULE_DROP]}")
        report(env, lines)

# =============================================================================
# 2. Settings in force
# =============================================================================


@pyuvm.test()
class ResetReuseSettings(NfmBaseTest):
    """CUCKOO_DEPTH 1, SCAN_INTERVAL 9 and timeouts with high words are committed and the scan
    runs when rst_n comes. With no commit after it, adds whose only path has 8 and 9 moves are
    placed and fail, as at depth 8. After a commit that leaves SCAN_INTERVAL alone, the checks
    of a scan over eight due records come 64 cycles apart."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 2)
        scan_first = 15000

        # Settings away from reset, scan running
        await env.configure(commit={m.REG_CUCKOO_DEPTH: 1, m.REG_SCAN_INTERVAL: 9, m.REG_SCAN_FIRST: scan_first,
                                    m.REG_SCAN_COUNT: 8, m.REG_INACTIVE_TIMEOUT_HI: 7,
                                    m.REG_ACTIVE_TIMEOUT_HI: 3, m.REG_SCAN_CTRL: 1})
        seen = await env.csr.read(m.REG_CUCKOO_DEPTH + m.IN_FORCE_OFFSET)
        env.check(seen == 1, f"in-force CUCKOO_DEPTH {seen} before the reset")
        await ClockCycles(env.dut.clk, 400)
        await reset_in_use(env)
        await rings_without_commit(env, [m.COMPLETION_RING, EXPORT_RING])

        # Paths of 8 and 9 moves behind a full stash
        chains = await chains_behind_full_stash(env, rng, (RESET_DEPTH, RESET_DEPTH + 1), 4200)
        outcomes = []
        for chain, expected in zip(chains, (m.DONE, m.INSERT_FAIL)):
            command = await env.add_exact(chain.new_key, m.Action(kind=m.ACT_DROP))
            status, moves = command.completion["flags"], command.moves
            env.check(status == expected and (status != m.DONE or moves == chain.length),
                      f"add with a path of {chain.length} after the reset: status {status}, {moves} moves")
            outcomes.append(f"path {chain.length}: status {status}, {moves} moves")

        # Scan at the reset interval
        now = env.ptp_value
        records = list(range(scan_first, scan_first + 8))
        for index in records:
            env.dram.write_record(index, due_image(now, 1_000_000))
        log = ScanLog(env, 1000, 0)
        log.allowed = set(records)
        await env.commit({m.REG_DRAM_BASE_LO: tb.DRAM_BASE & 0xFFFFFFFF, m.REG_DRAM_BASE_HI: tb.DRAM_BASE >> 32,
                          m.REG_SCAN_FIRST: scan_first, m.REG_SCAN_COUNT: len(records),
                          m.REG_INACTIVE_TIMEOUT_LO: 1000, m.REG_SCAN_CTRL: 1})
        await env.wait_until(lambda: len(log.exports) >= len(records), 40 * RESET_INTERVAL,
                             "timeout exports of the scan", step=8)
        await env.commit({m.REG_SCAN_CTRL: 0})
        times = sorted(time for time, _, _ in log.exports)
        gaps = [round((later - earlier) / tb.PTP_NS_PER_CYCLE) for earlier, later in zip(times, times[1:])]
        env.check(all(abs(gap - RESET_INTERVAL) <= 3 for gap in gaps),
                  f"timeout checks {gaps} cycles apart after the reset, {RESET_INTERVAL} expected")
        await ClockCycles(env.dut.clk, 200)
        await env.rings.poll([EXPORT_RING])
        env.scoreboard.export_hooks.remove(log.export)
        counters = await env.finish()
        env.check(counters[m.CNT_INSERT_FAIL] == 1, f"INSERT_FAIL {counters[m.CNT_INSERT_FAIL]}")
        report(env, ["settings after rst_n: " + "; ".join(outcomes) + f"; scan gaps {gaps} cycles"])

# =============================================================================
# 3. Exact table
# =============================================================================


@pyuvm.test()
class ResetReuseExactTable(NfmBaseTest):
    """Exact rules and a whole-delivery default action are in use when rst_n comes. Frames of
    the old rules take the reset default action, commands rung from the first cycle are
    fetched only once the table clear has ended, the old keys are gone and a new add works."""

    async def body(self):
        env = self.env
        old_ring, new_ring, default_ring = 4, 5, 6
        flows = [Flow(port, 1700 + 4 * port + number, kind=number % 3) for port in range(m.PORTS)
                 for number in range(4)]

        # Rules and default action in use
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: whole_to(default_ring)})
        await env.wait_exact_clear()
        for flow in flows:
            await env.add_exact(flow.key(), delivery_action(m.ACT_WHOLE, old_ring))
        before = [flow.sent(length) for flow in flows for length in (60, 300)]
        before += [Flow(port, 1790 + port, kind=1).sent(100) for port in range(m.PORTS)]
        await env.send_both(before)
        env.check(all(frame.result.fate == "delivered" for frame in before),
                  "a frame was not delivered before the reset")
        await reset_in_use(env)

        # Commands waiting from the first cycle
        await rings_without_commit(env, [old_ring, new_ring, default_ring, m.COMPLETION_RING])
        changes = [m.exact_command(m.OP_EXACT_ADD, 0, flows[0].key(), delivery_action(m.ACT_TRIM, new_ring, 40)),
                   m.exact_command(m.OP_EXACT_DELETE, 0, flows[5].key()),
                   m.exact_command(m.OP_EXACT_ADD, 0, flows[0].key(), delivery_action(m.ACT_WHOLE, old_ring))]
        commands = [await env.commands.submit(data, expect=None, check=model_at_completion(env), doorbell=False)
                    for data in changes]
        await env.commands.doorbell()

        # Frames during the clear
        during = [flow.sent(60) for flow in flows]
        await send_frames(env, during)
        env.check(not any(command.done.is_set() for command in commands), "a command completed during the clear")
        env.check(all(frame.result.fate == "rule_drop" and frame.result.match_source == m.MATCH_DEFAULT
                      for frame in during), "a frame of an old rule was not dropped by the reset default action")
        for command in commands:
            await env.commands.wait(command, tb.EXACT_CLEAR_CYCLES + 4000)
        fetched = min(env.host.read_if.fetch_cycle.get(command.address, 0) for command in commands)
        env.check(fetched - env.release_cycle >= tb.EXACT_CLEAR_CYCLES,
                  f"first command fetched {fetched - env.release_cycle} cycles after the release, "
                  f"before the {tb.EXACT_CLEAR_CYCLES}-cycle table clear ended")
        statuses = [command.completion["flags"] for command in commands]
        env.check(statuses == [m.DONE, m.NOT_FOUND, m.EXISTS], f"statuses {statuses} after the reset")

        # Only the new rule matches
        after = [flow.sent(length) for flow in flows for length in (60, 300)]
        await env.send_both(after)
        for frame in after:
            fresh = frame.tag is flows[0]
            expected = ("delivered", m.MATCH_EXACT) if fresh else ("rule_drop", m.MATCH_DEFAULT)
            env.check((frame.result.fate, frame.result.match_source) == expected,
                      f"port {frame.port} flow {frame.tag.number}: {frame.result.fate} from source "
                      f"{frame.result.match_source} after the clear, {expected} expected")
        counters = await env.finish()
        report(env, [f"exact table after rst_n: first fetch {fetched - env.release_cycle} cycles after the "
                     f"release, statuses {statuses}, EXACT_HIT {counters[m.CNT_EXACT_HIT]}, "
                     f"DEFAULT_HIT {counters[m.CNT_DEFAULT_HIT]}"])

# =============================================================================
# 4. Command ring
# =============================================================================


@pyuvm.test()
class ResetReuseCommandRing(NfmBaseTest):
    """rst_n with fetched commands in progress. After the ring is set up again, 24 commands
    behind one doorbell are fetched once each in bursts of at most four, in ring order, and
    complete with the model's statuses in the order of section 13.9."""

    async def body(self):
        env = self.env
        record_first = 16000
        now = env.ptp_value
        for index in range(record_first, record_first + 8):
            env.dram.write_record(index, due_image(now, 0))
        reads = CommandReads(env)

        # Commands in flight
        await env.configure()
        await env.wait_exact_clear()
        for number in range(16):
            await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, Flow(number % 2, 2100 + number).key(),
                                                      delivery_action(m.ACT_WHOLE, 3)), doorbell=False)
            if number % 4 == 3:
                await env.commands.submit(m.record_command(m.OP_RECORD_INVALIDATE, 0, 17000 + number, 1),
                                          doorbell=False)
        total = len(env.commands.pending)
        start = reads.beats()
        await quiet_register_port(env)
        await env.commands.doorbell()
        await env.wait_until(lambda: reads.beats() - start >= 2 * COMMAND_SLOTS, 2000,
                             "command fetch under way", step=1)
        in_flight = reads.beats() - start
        env.check(in_flight < total, f"all {total} commands fetched before the reset")
        await reset_in_use(env)
        reads.bursts.clear()

        # One doorbell of 24 commands
        await env.configure(rings=[3, EXPORT_RING, m.COMPLETION_RING])
        keys = [Flow(number % 2, 2200 + number).key() for number in range(12)]
        whole = delivery_action(m.ACT_WHOLE, 3)
        exports = []
        batch = []
        for number, key in enumerate(keys):
            batch.append(await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, whole), doorbell=False))
            if number % 3 == 2:
                export = tb.RangeExport(env, record_first + len(exports), 1)
                batch.append(await export.submit(doorbell=False))
                exports.append(export)
        for key in keys[:4]:
            batch.append(await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, key), doorbell=False))
        for index in (record_first + 6, record_first + 7):
            batch.append(await env.commands.submit(m.record_command(m.OP_RECORD_INVALIDATE, 0, index, 1),
                                                   doorbell=False))
        batch.append(await env.commands.submit(m.simple_command(m.OP_CACHE_FLUSH, 0), doorbell=False))
        batch.append(await env.commands.submit(m.simple_command(m.OP_FENCE, 0), doorbell=False))
        await env.commands.doorbell()
        for export in exports:
            await export.finish(tb.EXACT_CLEAR_CYCLES + 10000)
        await env.wait_until(lambda: not env.commands.pending, 20000, "the commands after the reset")

        # Fetch and completion order
        too_long = [burst for burst in reads.bursts if burst[2] > COMMAND_SLOTS]
        env.check(not too_long, f"command reads of more than {COMMAND_SLOTS} beats: {too_long[:4]}")
        addresses = [address + 64 * beat for _, address, beats in reads.bursts for beat in range(beats)]
        env.check(addresses == [command.address for command in batch],
                  f"{len(addresses)} command beats fetched for {len(batch)} commands, or out of ring order")
        record_order = [command.completed for command in batch if command.data[0] >= m.OP_RECORD_EXPORT
                        and command.data[0] != m.OP_FENCE]
        env.check(record_order == sorted(record_order), f"record commands completed in order {record_order}")
        head = await env.csr.read(m.REG_CMD_HEAD)
        env.check(head == len(batch), f"CMD_HEAD {head} after {len(batch)} commands")
        counters = await env.finish()
        env.check(counters[m.CNT_COMMANDS] == len(batch), f"COMMANDS {counters[m.CNT_COMMANDS]}")
        report(env, [f"command ring after rst_n with {in_flight} of {total} commands fetched: {len(batch)} commands in "
                     f"bursts {[beats for _, _, beats in reads.bursts]}, first fetch "
                     f"{reads.bursts[0][0] - env.release_cycle} cycles after the release"])

# =============================================================================
# 5. Record path
# =============================================================================


@pyuvm.test()
class ResetReuseRecordPath(NfmBaseTest):
    """rst_n while all-miss traffic at line rate paces a record range and misses are
    outstanding. The first range after the reset runs at the quiet rate, and a burst of misses
    to 192 new records at line rate completes with every record equal to the model."""

    async def body(self):
        env = self.env
        traffic_ring = 2
        range_first, range_count, quiet_count = 100000, 256, 128
        per_port, burst_per_port = 520, 96
        env.cycle_limit = 400_000
        await env.configure(size_log2=20)
        now = env.ptp_value
        for index in range(range_first, range_first + range_count):
            env.dram.write_record(index, due_image(now, 0))

        # Paced range beside all-miss traffic
        await env.wait_exact_clear()
        flows, rules = all_miss_traffic(per_port, traffic_ring)
        await add_rules(env, rules)
        frames = [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(m.PORTS)]
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, 200)
        paced = tb.RangeExport(env, range_first, range_count, quiet=False)
        await paced.submit()
        await env.wait_until(lambda: paced.seen, 1500, "the first export of the paced range", step=8)
        counted = len(paced.seen)
        await ClockCycles(env.dut.clk, 3 * 256)
        gained = len(paced.seen) - counted
        env.check(gained <= 4 and not paced.command.done.is_set() and any(not sender.done() for sender in senders),
                  f"range not paced before the reset: {gained} exports in 768 cycles beside traffic")
        await quiet_register_port(env)
        await env.wait_until(lambda: len(env.dram.read_if.pending) >= TRACKERS // 2, 400,
                             "misses outstanding", step=1)
        outstanding = len(env.dram.read_if.pending)
        env.scoreboard.export_hooks.remove(paced.entry)
        await env.reset_block()
        await env.wait_initialized()
        env.host.read_if.fetch_cycle.clear()
        for sender in senders:
            await sender

        # Quiet range right after the clear
        await env.configure(rings=[traffic_ring, EXPORT_RING, m.COMPLETION_RING], size_log2=20)
        quiet = tb.RangeExport(env, range_first, quiet_count)
        await quiet.run(tb.EXACT_CLEAR_CYCLES + 20000)
        rate = min(1, (TRACKERS - 3) / DRAM_LATENCY, TRACKERS / 80)
        bound = 1.1 * quiet_count / rate + 64 + DRAM_LATENCY
        latency = quiet.command.latency
        env.check(0 < latency <= bound, f"export of {quiet_count} records after the reset took {latency} cycles "
                                        f"from fetch, bound {bound:.0f}")

        # Burst of misses to new records
        burst = [[Flow(port, 2400 + burst_per_port * port + number, kind=1) for number in range(burst_per_port)]
                 for port in range(m.PORTS)]
        await add_rules(env, [(flow.key(), record_action(spread_record(20000 + flow.number), traffic_ring))
                              for port_flows in burst for flow in port_flows])
        misses_before = await env.csr.counter(m.CNT_CACHE_MISS)
        peak = [0]

        async def watch_reads():
            while True:
                await RisingEdge(env.dut.clk)
                peak[0] = max(peak[0], len(env.dram.read_if.pending))

        watcher = cocotb.start_soon(watch_reads())
        await send_frames(env, [flow.sent(60, 0x18) for pair in zip(*burst) for flow in pair], rate=1.0)
        await env.drain()
        await env.fence(50000)
        watcher.cancel()
        misses = await env.csr.counter(m.CNT_CACHE_MISS) - misses_before
        env.check(misses >= 2 * burst_per_port, f"{misses} cache misses for {2 * burst_per_port} new records")
        touched = await check_touched_records(env)
        counters = await env.finish()
        report(env, [f"record path after rst_n: {gained} range exports in 768 cycles before the reset with "
                     f"{outstanding} DRAM reads outstanding; {quiet_count}-record export {latency} cycles "
                     f"(bound {bound:.0f}); burst of {2 * burst_per_port} flows, {misses} misses, peak "
                     f"{peak[0]} DRAM reads, {touched} records equal to the model, "
                     f"AGGREGATED {counters[m.CNT_AGGREGATED]}"])

# =============================================================================
# 6. Delivery entries
# =============================================================================


async def fill_behind_stall(env, ring, first_number):
    """144 frames to one ring while the host takes no write. Returns the frames and the
    deliveries accepted, read twice 200 cycles apart."""
    base = await env.csr.counter(m.CNT_DELIVERED + ring)
    env.host.hold_writes(True)
    frames = [Flow(port, first_number + number, kind=number % 3).sent(60) for number in range(72)
              for port in range(m.PORTS)]
    await send_frames(env, frames)
    await ClockCycles(env.dut.clk, 400)
    accepted = await env.csr.counter(m.CNT_DELIVERED + ring) - base
    await ClockCycles(env.dut.clk, 200)
    settled = await env.csr.counter(m.CNT_DELIVERED + ring) - base
    env.host.hold_writes(False)
    await env.drain()
    return frames, accepted, settled


@pyuvm.test()
class ResetReuseDeliveryQueue(NfmBaseTest):
    """The host write channels stall while 120 deliveries to four rings are open, and rst_n
    comes. Behind a stalled host, 144 frames to one ring must find as many delivery entries
    after the reset as at power-up, and at least the 124 of the queue, and every frame must be
    delivered once the host takes writes again."""

    async def body(self):
        env = self.env
        rings_before, ring_after = (2, 5, 7, 11), 9
        capacity = QUEUE_ENTRIES - QUEUE_KEPT

        # Entries found at power-up
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: whole_to(ring_after)})
        _, power_up, _ = await fill_behind_stall(env, ring_after, 2700)

        # Open entries on four rings behind a stalled host
        env.host.hold_writes(True)
        for number, ring in enumerate(rings_before):
            await env.commit({m.REG_DEFAULT_ACTION_LO: whole_to(ring)})
            await send_frames(env, [Flow(port, 2600 + 16 * number + index, kind=1).sent(60 + 8 * index)
                                    for port in range(m.PORTS) for index in range(15)])
            # The last frames pass the merge ahead of the next commit marker
            await ClockCycles(env.dut.clk, 100)
        await ClockCycles(env.dut.clk, 200)
        open_entries = [await env.csr.counter(m.CNT_DELIVERED + ring) for ring in rings_before]
        env.check(open_entries == [30] * len(rings_before), f"DELIVERED {open_entries} before the reset")
        await reset_in_use(env)
        env.host.hold_writes(False)

        # The same fill after the reset
        await env.configure(rings=[ring_after], commit={m.REG_DEFAULT_ACTION_LO: whole_to(ring_after)})
        frames, accepted, settled = await fill_behind_stall(env, ring_after, 2800)
        env.check(accepted == settled and accepted >= capacity and accepted == power_up,
                  f"{accepted} then {settled} deliveries accepted behind the stalled host after the reset, "
                  f"{power_up} at power-up, at least {capacity} expected")
        counters = await env.finish()
        env.check(counters[m.CNT_DELIVERED + ring_after] == len(frames),
                  f"DELIVERED {counters[m.CNT_DELIVERED + ring_after]} of {len(frames)} frames")
        report(env, [f"delivery queue after rst_n: {sum(open_entries)} entries open on {len(rings_before)} rings "
                     f"before it, {accepted} of {len(frames)} deliveries accepted behind the stalled host "
                     f"after it and {power_up} at power-up, all {counters[m.CNT_DELIVERED + ring_after]} delivered"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_reset_reuse"))
    def test_nfm_reset_reuse(testcase):
        run_module("test_nfm_reset_reuse", testcase=testcase)
