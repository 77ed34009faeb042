# =============================================================================
# test_nfm_targets.py : rate and latency targets of nfm_top
# =============================================================================

import os
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, m, record_action, spread_record  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261221
# The rule update target runs again on these seeds in the long runs
RULE_SEEDS = (20261222, 20261223)
SHORT_CYCLES = 3000
SHORT_RULES = 2000
LONG = os.environ.get("NFM_LONG") == "1"


def target_cycles():
    return int(os.environ.get("NFM_TARGET_CYCLES", SHORT_CYCLES))


async def add_rules(env, keyed_actions, batch=32):
    """Exact adds with one doorbell per batch, returning the commands."""
    commands = []
    for number, (key, action) in enumerate(keyed_actions):
        command = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, action),
                                            doorbell=False)
        commands.append(command)
        if number % batch == batch - 1:
            await env.commands.doorbell()
    await env.commands.doorbell()
    await env.wait_until(lambda: not env.commands.pending, 64 * len(commands) + 20000,
                         "rule adds", step=64)
    return commands


async def add_rules_open(env, keyed_actions, limit=4):
    """Exact adds with at most `limit` commands open, the command slots of section 13.9, so
    that no add waits for a slot after its fetch. Returns the commands."""
    commands = env.commands
    interval = env.rings.interval
    # Completions are read sooner, so that the next adds go out sooner
    env.rings.interval = 16
    submitted = []
    while len(submitted) < len(keyed_actions):
        room = limit - len(commands.pending)
        if room <= 0:
            await ClockCycles(env.dut.clk, 4)
            continue
        for key, action in keyed_actions[len(submitted):len(submitted) + room]:
            submitted.append(await commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, action),
                                                   doorbell=False))
        await commands.doorbell()
    await env.wait_until(lambda: not commands.pending, 20000, "rule adds", step=16)
    env.rings.interval = interval
    return submitted


def all_miss_traffic(per_port, channel, sweep=False):
    """One flow per frame on each port, each a NetFlow update of its own record, with the
    records spread over 65,536 indices or, in a sweep, in consecutive sets with the same
    victim way. Returns the flows per port and their rules."""
    flows = [[Flow(port, number, kind=1) for number in range(per_port)] for port in range(2)]
    rules = []
    for port in range(2):
        for number, flow in enumerate(flows[port]):
            record = 2 * number + port if sweep else spread_record(port * per_port + number)
            rules.append((flow.key(), record_action(record, channel)))
    return flows, rules


async def check_touched_records(env, timeout=200000):
    """A flush, then every record the traffic updated must equal the model in DRAM. Returns
    the number of records."""
    await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=timeout)
    touched = {result.action.record_index for result in env.results if result.fate == "aggregated"}
    wrong = sorted(index for index in touched if env.dram.read_record(index) != env.model.records.get(index))
    env.check(not wrong, f"{len(wrong)} of {len(touched)} records in DRAM differ from the model after "
                         f"a flush, first {wrong[:4]}")
    return len(touched)


def overload_drops(counters):
    return sum(counters[m.CNT_OVERLOAD_NO_CELL + port] + counters[m.CNT_OVERLOAD_FIFO + port]
               for port in range(2))


def filler_key(number):
    return m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0B000000 + number),
                     dst_addr=m.ipv4_mapped(0x0C000000 + number), src_port=number & 0xFFFF, dst_port=7)


async def rule_churn(env, rng, live, cycles, action, next_key):
    """From now on for `cycles` cycles, one command every 16 cycles: an add of a new key or a
    delete of a key taken from `live`, even odds. A key whose add completes with done joins
    `live`. Returns the commands and the cycles they were issued over."""

    def keep_live(command, status, info):
        if status == m.DONE:
            live.append(command.key)

    start = env.cycle
    updates = []
    while env.cycle - start < cycles:
        issue = start + 16 * len(updates)
        if env.cycle < issue:
            await ClockCycles(env.dut.clk, issue - env.cycle)
        if rng.random() < 0.5 or not live:
            key = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0B000000 + next_key),
                            dst_addr=m.ipv4_mapped(0x0C000000 + next_key), dst_port=7)
            next_key += 1
            command = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, action),
                                                check=keep_live, doorbell="posted")
            command.key = key
        else:
            key = live.pop(rng.randrange(len(live)))
            command = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, key),
                                                doorbell="posted")
        updates.append(command)
    return updates, env.cycle - start

# =============================================================================
# 4. No overload drop with every record access a miss
# =============================================================================


@pyuvm.test()
class NoOverloadAllMiss(NfmBaseTest):
    """Both ports at line rate with 60-byte frames, every frame a NetFlow update of its own
    record, records spread over 65,536 indices, 115-cycle DRAM, export and flush during it."""

    sweep = False

    async def body(self):
        env = self.env
        cycles = target_cycles()
        per_port = int(cycles / tb.wire_cycles(60))
        env.cycle_limit = 4_000_000
        await env.configure(size_log2=20)
        await env.commands.configure(size_log2=12)
        export_channel = 3

        # One flow per frame, each with its own record
        flows, rules = all_miss_traffic(per_port, export_channel, self.sweep)
        adds = await add_rules(env, rules)
        failed = sum(1 for command in adds if command.completion["flags"] != m.DONE)
        env.check(failed == 0, f"{failed} of {len(adds)} rule adds failed at low load")

        # Traffic, with an export and a flush issued a third of the way in
        frames = [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(2)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(2)]
        await ClockCycles(env.dut.clk, cycles // 3)
        # Every record here takes one update, so an exported image equals the model's
        env.rings.watched.add(export_channel)
        window = tb.RangeExport(env, 0, 64, quiet=False)
        export = await window.submit()
        flush = await env.commands.submit(m.simple_command(m.OP_CACHE_FLUSH, 0))
        for sender in senders:
            await sender
        last_sent = env.cycle
        await window.finish(60000)
        await env.commands.wait(flush, 60000)
        export_done, flush_done = export.done_cycle, flush.done_cycle
        await env.drain(100000)
        await env.fence(100000)

        await check_touched_records(env)
        for first in (0, 16384, 40000, 65536 - 256):
            await env.export_records(first, 256)
        counters = await env.finish()
        overload = overload_drops(counters)
        report(env, [
            f"no-overload target{' (sequential sweep)' if self.sweep else ''}: {2 * per_port} frames of 60 bytes in {last_sent - start} cycles, "
            f"overload drops {overload}, CACHE_MISS {counters[m.CNT_CACHE_MISS]}, "
            f"CACHE_HIT {counters[m.CNT_CACHE_HIT]}, DRAM reads {env.dram.read_if.reads}, "
            f"DRAM writes {env.dram.writes}",
            f"  export issued at {cycles // 3} cycles completed at {export_done - start}, "
            f"flush completed at {flush_done - start}, info {export.completion['time']}"])
        env.check(overload == 0, f"{overload} overload drops with all-miss traffic")


@pyuvm.test(skip=not LONG)
class NoOverloadSweep(NoOverloadAllMiss):
    """The same run from reset with the records swept in order."""

    sweep = True


@pyuvm.test()
class HeavyFlows(NfmBaseTest):
    """Sixteen flows at line rate on both ports, each updating its own record on every frame."""

    record_stride = 1
    label = "heavy flows"

    async def body(self):
        env = self.env
        cycles = target_cycles()
        await env.configure(size_log2=20)
        flows = [Flow(number % 2, 900 + number, kind=1) for number in range(16)]
        instructions = (m.INSTR_NETFLOW, m.INSTR_NETFLOW_EXT, m.INSTR_TCP_FLAGS, m.INSTR_INTERARRIVAL)
        records = [2000 + self.record_stride * number for number in range(16)]
        rules = [(flow.key(), record_action(records[number], 4, instructions[number % 4]))
                 for number, flow in enumerate(flows)]
        await add_rules(env, rules)
        per_port = int(cycles / tb.wire_cycles(60))
        rng = random.Random(SEED + 5)
        frames = [[rng.choice(flows[port::2]).sent(60, rng.choice((0x10, 0x18, 0x02, 0x11)))
                   for _ in range(per_port)] for port in range(2)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(2)]
        for sender in senders:
            await sender
        sent_cycles = env.cycle - start
        await env.drain(100000)
        await env.fence()
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=50000)
        wrong = [index for index in records if env.dram.read_record(index) != env.model.records.get(index)]
        env.check(not wrong, f"records {wrong} in DRAM differ from the model after a flush")
        for index in records:
            await env.export_records(index, 1)
        counters = await env.finish()
        overload = sum(counters[m.CNT_OVERLOAD_NO_CELL + port] + counters[m.CNT_OVERLOAD_FIFO + port]
                       for port in range(2))
        report(env, [f"{self.label}: {2 * per_port} frames on 16 records in {sent_cycles} cycles, "
                     f"overload drops {overload}, CACHE_HIT {counters[m.CNT_CACHE_HIT]}"])
        env.check(overload == 0, f"{overload} overload drops with 16 heavy flows")


@pyuvm.test()
class FullSetFlows(NfmBaseTest):
    """Sixteen flows at line rate whose records are 1,024 apart, one cache set if the set is
    taken from the low index bits, so that misses hold every way of a set. Overload drops are
    allowed here, so each record must be a NetFlow fold of some of its flow's frames, and the
    record path must not stop."""

    async def body(self):
        env = self.env
        cycles = target_cycles()
        await env.configure(size_log2=20)
        flows = [Flow(number % 2, 950 + number, kind=1) for number in range(16)]
        records = [2000 + 1024 * number for number in range(16)]
        await add_rules(env, [(flow.key(), record_action(records[number], 4))
                              for number, flow in enumerate(flows)])
        seen = {flow: [] for flow in flows}

        def capture(frame):
            if frame.tag in seen:
                seen[frame.tag].append(frame.timestamp)
                return True
            return False

        env.frame_hook = capture
        per_port = int(cycles / tb.wire_cycles(60))
        rng = random.Random(SEED + 6)
        frames = [[rng.choice(flows[port::2]).sent(60, 0x10) for _ in range(per_port)]
                  for port in range(2)]
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(2)]
        for sender in senders:
            await sender
        await env.drain(100000)
        await env.fence(100000)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=100000)
        env.frame_hook = None

        aggregated = 0
        for number, flow in enumerate(flows):
            image = env.dram.read_record(records[number])
            count = m.le(image, 24, 8)
            aggregated += count
            times = seen[flow]
            consistent = (image[0] == 1 and image[1] == 4 and count <= len(times)
                          and m.le(image, 32, 8) == 60 * count and image[40] == 0
                          and m.le(image, 8, 8) in times and m.le(image, 16, 8) in times
                          and m.le(image, 8, 8) <= m.le(image, 16, 8)) if count else image == bytes(64)
            env.check(consistent, f"record {records[number]} is no NetFlow fold of its frames: {image.hex()}")
            env.model.records.set(records[number], image)

        # Which frames found room depends on timing, so the design's counters set the split
        counters = await env.csr.counters()
        model = env.model.counters
        for port in range(2):
            model[m.CNT_RX_FRAMES + port] += per_port
            for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO):
                model[base + port] = counters[base + port]
        model[m.CNT_AGGREGATED] += aggregated
        model[m.CNT_EXACT_HIT] += aggregated
        overload = sum(counters[base + port] for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO)
                       for port in range(2))

        # The hook keeps these frames from the model, so their overload fate is counted here
        for port in range(2):
            env.coverage[f"fate.overload.port{port}"] += sum(
                counters[base + port] for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO))
        for index in records:
            await env.export_records(index, 1)
        await env.finish()
        report(env, [f"full-set flows: {2 * per_port} frames on 16 records of one set, "
                     f"{aggregated} aggregated, overload drops {overload}"])


@pyuvm.test(skip=not LONG)
class HotSetMixed(NfmBaseTest):
    """Sixteen flows whose records share one cache set carry a tenth of a line-rate load of
    60-byte frames on both ports, and every other frame updates a record of its own spread
    over 65,536 indices. Overload drops are measured and reported, and every record must be a
    NetFlow fold of frames that reached it."""

    hot_set = 7
    hot_share = 10

    async def body(self):
        env = self.env
        cycles = target_cycles()
        per_port = int(cycles / tb.wire_cycles(60))
        env.cycle_limit = 4_000_000
        await env.configure(size_log2=20)
        await env.commands.configure(size_log2=12)
        rng = random.Random(SEED + 7)
        channel = 4

        # Hot records above the spread range, all on one set (record index bits 9:0)
        hot_flows = [Flow(number % 2, 60000 + number, kind=1) for number in range(16)]
        hot_records = {flow: self.hot_set + 1024 * (64 + number) for number, flow in enumerate(hot_flows)}
        rules = [(flow.key(), record_action(record, channel)) for flow, record in hot_records.items()]
        traffic, cold_records = [], {}
        for port in range(2):
            slots = [True] * (per_port // self.hot_share) + [False] * (per_port - per_port // self.hot_share)
            rng.shuffle(slots)
            frames = []
            for number, hot in enumerate(slots):
                if hot:
                    frames.append(rng.choice(hot_flows[port::2]).sent(60))
                    continue
                flow = Flow(port, number, kind=1)
                cold_records[flow] = spread_record(port * per_port + number)
                rules.append((flow.key(), record_action(cold_records[flow], channel)))
                frames.append(flow.sent(60))
            traffic.append(frames)
        adds = await add_rules(env, rules)
        failed = sum(1 for command in adds if command.completion["flags"] != m.DONE)
        env.check(failed == 0, f"{failed} of {len(adds)} rule adds failed")

        # Frames are resolved from DRAM afterwards, because drops depend on timing
        hot_times = {flow: [] for flow in hot_flows}
        cold_frames = {}

        def capture(frame):
            if frame.tag in hot_times:
                hot_times[frame.tag].append(frame.timestamp)
                return True
            if frame.tag in cold_records:
                cold_frames[frame.tag] = frame
                return True
            return False

        env.frame_hook = capture
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(traffic[port], env)) for port in range(2)]
        for sender in senders:
            await sender
        sent_cycles = env.cycle - start
        await env.drain(100000)
        await env.fence(100000)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=200000)
        env.frame_hook = None

        # Hot records: a NetFlow fold of some of their flow's frames
        hot_aggregated = 0
        for flow, record in hot_records.items():
            image = env.dram.read_record(record)
            count = m.le(image, 24, 8)
            times = hot_times[flow]
            first, last = m.le(image, 8, 8), m.le(image, 16, 8)
            consistent = (image[0] == 1 and image[1] == channel and m.le(image, 32, 8) == 60 * count
                          and image[40] == 0 and first in times and last in times
                          and sum(1 for time in times if first <= time <= last) >= count)
            env.check(consistent if count else image == bytes(64),
                      f"hot record {record} is no NetFlow fold of its frames: {image.hex()}")
            hot_aggregated += count
            env.model.records.set(record, image)

        # Other records: exactly one update or none
        cold_aggregated, wrong = 0, []
        for flow, record in cold_records.items():
            image = env.dram.read_record(record)
            frame = cold_frames.get(flow)
            expected = (m.record_update(bytes(64), m.INSTR_NETFLOW, channel, 60, frame.timestamp, 0)
                        if frame is not None else None)
            if image == expected:
                cold_aggregated += 1
            elif image != bytes(64):
                wrong.append(record)
            env.model.records.set(record, image)
        env.check(not wrong, f"{len(wrong)} records differ from one NetFlow update, first {wrong[:4]}")

        # Which frames found room depends on timing, so the design's overload counters set the split
        counters = await env.csr.counters()
        model = env.model.counters
        for port in range(2):
            model[m.CNT_RX_FRAMES + port] += per_port
            for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO):
                model[base + port] = counters[base + port]
        model[m.CNT_AGGREGATED] += hot_aggregated + cold_aggregated
        model[m.CNT_EXACT_HIT] += hot_aggregated + cold_aggregated
        for record in list(hot_records.values())[:4]:
            await env.export_records(record, 1)
        counters = await env.finish()
        overload = sum(counters[base + port] for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO)
                       for port in range(2))
        no_cell = sum(counters[m.CNT_OVERLOAD_NO_CELL + port] for port in range(2))
        hot_sent = sum(len(times) for times in hot_times.values())
        cold_dropped = len(cold_records) - cold_aggregated
        report(env, [
            f"hot set mixed: {2 * per_port} frames of 60 bytes in {sent_cycles} cycles, {hot_sent} on "
            f"16 records of set {self.hot_set}, {len(cold_records)} on records of their own",
            f"  overload drops {overload} (no cell {no_cell}, queue full {overload - no_cell}), "
            f"hot frames dropped {hot_sent - hot_aggregated}, "
            f"other frames dropped {cold_dropped} ({100 * cold_dropped / max(len(cold_records), 1):.2f} %), "
            f"records differing {len(wrong)}"])

# =============================================================================
# 6. Rule updates under traffic at high table load
# =============================================================================


@pyuvm.test()
class RuleUpdateRate(NfmBaseTest):
    """One add or delete every 16 cycles under full lookup traffic, insertion failures under
    1 % of adds, and completion latency within 64 cycles of fetch plus 64 per displacement."""

    async def body(self):
        env = self.env
        cycles = target_cycles()
        load = int(os.environ.get("NFM_TABLE_RULES", SHORT_RULES))
        seed = int(os.environ.get("NFM_RULE_SEED", SEED))
        rng = random.Random(seed)
        env.cycle_limit = 40_000_000
        # The rx port is removed from the key, so one rule serves a flow on both ports, and a
        # frame that misses its rule during a displacement shows up as a whole delivery
        whole = m.Action(kind=m.ACT_WHOLE, channel=15).word()
        await env.configure(size_log2=20, commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: whole})
        await env.commands.configure(size_log2=12)
        drop = m.Action(kind=m.ACT_DROP)

        # Fill: stable rules that traffic hits, and churn rules that are added and deleted
        stable = [Flow(0, number, kind=1) for number in range(512)]
        filler = [filler_key(number) for number in range(max(load - len(stable), 0))]
        adds = await add_rules(env, [(flow.key(), drop) for flow in stable]
                               + [(key, drop) for key in filler])
        fill_failures = sum(1 for command in adds if command.completion["flags"] == m.INSERT_FAIL)
        live = [key for key, command in zip(filler, adds[len(stable):])
                if command.completion["flags"] == m.DONE]
        stable_ok = all(command.completion["flags"] == m.DONE for command in adds[:len(stable)])
        env.check(stable_ok, "a stable rule could not be added")

        # Full-rate lookups on stable rules while adds and deletes arrive every 16 cycles
        per_port = int(cycles / tb.wire_cycles(60))
        frames = [[tb.SentFrame(port, rng.choice(stable).frame(60)) for _ in range(per_port)]
                  for port in range(2)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(2)]
        env.commands.latencies.clear()
        # Report only: stash entries in use, read from the command engine's copy of the stash
        stash_peak = [0]
        stash_probe = cocotb.start_soon(self.stash_use(env, stash_peak))
        updates, update_cycles = await rule_churn(env, rng, live, cycles, drop, len(filler))
        for sender in senders:
            await sender
        stash_probe.cancel()
        await env.wait_until(lambda: not env.commands.pending, 50000, "update completions")
        counters = await env.finish()
        env.check(counters[m.CNT_DEFAULT_HIT] == 0,
                  f"{counters[m.CNT_DEFAULT_HIT]} frames of stable flows missed their rule")

        added = [command for command in updates if command.data[0] == m.OP_EXACT_ADD]
        failures = sum(1 for command in added if command.completion["flags"] == m.INSERT_FAIL)
        overload = overload_drops(counters)
        latencies = [command.latency for command in updates if command.latency >= 0]
        late = env.commands.late(updates)
        margin = min((command.bound - command.latency for command in updates if command.latency >= 0),
                     default=None)
        moves = defaultdict(int)
        stash_adds = 0
        for command in added:
            if command.completion["flags"] == m.DONE:
                moves[command.moves] += 1
                stash_adds += (command.completion["time"] & 0xF) >= 4
        rate = len(updates) / max(update_cycles, 1)
        report(env, [
            f"rule update target, seed {seed}: load {len(live) + len(stable)} rules "
            f"({100 * (len(live) + len(stable)) / 40960:.1f} % of 40,960 slots), fill failures {fill_failures}",
            f"  adds placed in the stash {stash_adds}, most stash entries in use at once "
            f"{stash_peak[0]} of {m.STASH_ENTRIES}",
            f"  {len(updates)} updates in {update_cycles} cycles (one per {1 / rate:.1f} cycles), "
            f"{len(added)} adds, insertion failures {failures}, overload drops {overload}",
            f"  completion latency from fetch: max {max(latencies, default=-1)}, "
            f"mean {sum(latencies) / max(len(latencies), 1):.1f}, worst margin to 64 + 64 x moves "
            f"{margin}, late {len(late)}, adds by moves {dict(sorted(moves.items(), key=str))}"])
        env.check(failures * 100 < len(added), f"{failures} insertion failures in {len(added)} adds")
        env.check(overload == 0, f"{overload} overload drops during rule updates")
        env.check(not late, "completions later than 64 + 64 x moves: "
                            + ", ".join(f"{command.data[0]:#04x} {command.latency} > {command.bound}"
                                        for command in late[:8]), latency=True)
        env.check(len(latencies) == len(updates), "completion latency not measured for every update")
        env.check(rate >= 1 / 16.5, f"updates issued at one per {1 / rate:.1f} cycles")

    @staticmethod
    async def stash_use(env, peak):
        valid = env.dut.u_cmd.u_engine.u_stash.valid_q
        while True:
            await RisingEdge(env.dut.clk)
            peak[0] = max(peak[0], bin(int(valid.value)).count("1"))

# =============================================================================
# 7. Completion latency under full traffic
# =============================================================================


@pyuvm.test()
class CompletionLatencyAllMiss(NfmBaseTest):
    """Exact adds and deletes every 16 cycles at the table load of the rule update target,
    while both ports carry the all-miss traffic of the no-overload target. Every completion
    of the test is held to its bound of section 7.7 by the shared check, fewer than 1 % of
    the adds may fail, no frame may be dropped for overload, and every completion and
    record must equal the model. The fill keeps at most four commands open, so that no fill
    add waits for a command slot, a wait that BurstFetchLatency covers."""

    async def body(self):
        env = self.env
        cycles = target_cycles()
        load = int(os.environ.get("NFM_TABLE_RULES", SHORT_RULES))
        seed = int(os.environ.get("NFM_RULE_SEED", SEED + 8))
        rng = random.Random(seed)
        env.cycle_limit = 40_000_000
        channel = 3
        await env.configure(size_log2=20)
        await env.commands.configure(size_log2=12)
        drop = m.Action(kind=m.ACT_DROP)

        # Fill: one rule per frame of the traffic, and filler rules for the churn to delete
        per_port = int(cycles / tb.wire_cycles(60))
        flows, traffic_rules = all_miss_traffic(per_port, channel)
        filler = [filler_key(number) for number in range(max(load - len(traffic_rules), 0))]
        fill = await add_rules_open(env, traffic_rules + [(key, drop) for key in filler])
        env.check(all(command.completion["flags"] == m.DONE for command in fill[:len(traffic_rules)]),
                  "a traffic rule could not be added")
        fill_failures = sum(1 for command in fill if command.completion["flags"] == m.INSERT_FAIL)
        live = [key for key, command in zip(filler, fill[len(traffic_rules):])
                if command.completion["flags"] == m.DONE]
        table = len(traffic_rules) + len(live)

        # Churn during the traffic
        frames = [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(2)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(2)]
        updates, update_cycles = await rule_churn(env, rng, live, cycles, drop, len(filler))
        for sender in senders:
            await sender
        traffic_cycles = env.cycle - start
        await env.wait_until(lambda: not env.commands.pending, 50000, "update completions")
        await env.drain(100000)
        await env.fence(100000)
        touched = await check_touched_records(env, 400000)
        counters = await env.finish()

        added = [command for command in updates if command.data[0] == m.OP_EXACT_ADD]
        failures = sum(1 for command in added if command.completion["flags"] == m.INSERT_FAIL)
        overload = overload_drops(counters)
        window = env.commands.latency_figures(updates)
        fill_figures = env.commands.latency_figures(fill)
        moves = defaultdict(int)
        for command in added:
            if command.completion["flags"] == m.DONE:
                moves[command.moves] += 1
        latencies = window["latencies"]
        rate = len(updates) / max(update_cycles, 1)
        report(env, [
            f"completion latency target, seed {seed}: {2 * per_port} frames of 60 bytes in {traffic_cycles} "
            f"cycles on {touched} records, overload drops {overload}, CACHE_MISS "
            f"{counters[m.CNT_CACHE_MISS]}, CACHE_HIT {counters[m.CNT_CACHE_HIT]}",
            f"  table {table} rules ({100 * table / 40960:.1f} % of 40,960 slots), fill failures "
            f"{fill_failures}, fill latency max {max(fill_figures['latencies'], default=None)}, late "
            f"{len(fill_figures['late'])}",
            f"  {len(updates)} updates in {update_cycles} cycles (one per {1 / rate:.1f} cycles), "
            f"{len(added)} adds, insertion failures {failures}, adds by moves {dict(sorted(moves.items()))}",
            f"  update latency from fetch: max {max(latencies, default=None)}, mean "
            f"{sum(latencies) / max(len(latencies), 1):.1f}, worst margin "
            f"{min(window['margins'], default=None)}, late {len(window['late'])} of {window['checked']}"])
        env.check(failures * 100 < len(added), f"{failures} insertion failures in {len(added)} adds")
        env.check(overload == 0, f"{overload} overload drops during rule updates")
        env.check(window["checked"] == len(updates), f"{window['checked']} of {len(updates)} update "
                                                     f"latencies measured")
        env.check(rate >= 1 / 16.5, f"updates issued at one per {1 / rate:.1f} cycles")

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_targets"))
    def test_nfm_targets_short(testcase):
        run_module("test_nfm_targets", testcase=testcase)

    # One simulation per target, so that the long runs go side by side
    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the 20,000-cycle target runs")
    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_targets"))
    def test_nfm_targets_long(testcase):
        run_module("test_nfm_targets", {"NFM_TARGET_CYCLES": "20000", "NFM_TABLE_RULES": "34816"},
                   testcase=testcase)

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the 20,000-cycle target runs")
    @pytest.mark.parametrize("seed", RULE_SEEDS)
    def test_nfm_rule_update_long(seed):
        import nfm_runner

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment = {"NFM_TARGET_CYCLES": "20000", "NFM_TABLE_RULES": "34816",
                       "NFM_RULE_SEED": str(seed), "NFM_REPORT_DIR": str(build_root)}
        from test_nfm_top import sources
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_targets", sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_verify",
                       testcase=["RuleUpdateRate"], extra_env=environment)

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the 20,000-cycle target runs")
    def test_nfm_whole_delivery_long():
        import nfm_runner

        environment = {"NFM_TARGET_CYCLES": "20000"}
        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment["NFM_REPORT_DIR"] = str(build_root)
        from test_nfm_top import sources
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_top", sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_verify",
                       testcase=["WholeDelivery64", "WholeDelivery69"], extra_env=environment)
