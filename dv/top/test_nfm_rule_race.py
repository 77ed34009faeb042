# =============================================================================
# test_nfm_rule_race.py : rule and record commands racing traffic
# =============================================================================

import os
import random
import sys
from collections import defaultdict
from dataclasses import dataclass
from functools import partial
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import TCP_FLAGS, Flow, record_action  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402
from test_nfm_commands import DisplacementChain, SlotPool, SlotSolver  # noqa: E402

m = tb.m

TAG_CHANNELS = tuple(range(1, 12))
TAG_LENGTHS = 59
EXPORT_CHANNEL = 12
RECORD_BASE = 5000
RECORD_STRIDE = 3
AREA_FIRST = RECORD_BASE - 2
WILD_INDICES = (3, 8, 20)
OPEN_LIMIT = 4
RECORD_OPEN_LIMIT = 2
# A frame's first and last beat and a command's fetch are stamped by different coroutines in
# one cycle, so each bound is given one cycle of slack
STAMP_SLACK = 1

# =============================================================================
# Tagged actions
# =============================================================================


class TagBook:
    """Trim deliveries whose channel and length name the command that set them, so each
    delivered frame shows which rule version classified it."""

    def __init__(self):
        self.count = 0

    def next(self):
        channel = TAG_CHANNELS[self.count % len(TAG_CHANNELS)]
        length = 1 + (self.count // len(TAG_CHANNELS)) % TAG_LENGTHS
        self.count += 1
        return m.Action(kind=m.ACT_TRIM, channel=channel, trim_len=length)


async def configure_tagged(env, tags, extra=None):
    """Key checks on and the next tag as the default action."""
    default = tags.next()
    await env.configure(commit={m.REG_KEY_CTRL: 1, **(extra or {}),
                                m.REG_DEFAULT_ACTION_LO: default.word() & 0xFFFFFFFF,
                                m.REG_DEFAULT_ACTION_HI: default.word() >> 32})


async def watch_tags(env, channels):
    env.rings.interval = 16
    env.rings.watched.update(channels)
    await env.wait_exact_clear()


async def stop_traffic(env, running, senders, quiet):
    """Senders stopped and ports idle, then the rings read after `quiet` cycles."""
    running[0] = False
    for sender in senders:
        await sender
    for agent in env.rx:
        await agent.idle()
    await ClockCycles(env.dut.clk, quiet)
    await env.rings.poll()


def outcome(source, action):
    """What a frame shows at the ports under one classification."""
    if action.kind == m.ACT_RECORD:
        return (source, "record", action.record_index)
    return (source, action.kind, action.channel, action.trim_len)


def update_of(frame, action):
    header = m.walk(frame.data)
    flags = header.tcp_flags if header.l4_valid and header.ip_proto == 6 else 0
    return (action.instr, action.channel, len(frame.data), frame.timestamp, flags)

# =============================================================================
# Command log
# =============================================================================


@dataclass
class Issued:
    command: object
    kind: str
    sequence: int
    first: int = 0
    count: int = 0
    effect: int = -1
    fetch: int = -1
    written: int = -1
    seen: int = -1
    moves: int = 0
    start: int = -1
    status: int = None
    info: int = 0


class RaceChecker:
    """Applies rule commands to the model in completion order, which section 13.9 makes the
    order of effect, and keeps the classification of every flow after each one."""

    def __init__(self, env, flows):
        self.env = env
        self.flows = flows
        self.issued = []
        self.rule_done = []
        self.snapshots = [self.snapshot()]
        self.frames = []
        self.deliveries = {}
        self.exports = defaultdict(list)
        self.names = {flow.key().pack(): f"flow {flow.number}" for flow in flows}

    def snapshot(self):
        model = self.env.model
        return {flow: model.classify(flow.key()) for flow in self.flows}

    # -------------------------------------------------------------------------
    # Hooks
    # -------------------------------------------------------------------------

    def capture(self, frame):
        self.frames.append(frame)
        return True

    def delivery(self, ring, data, header):
        key = (header["flags"] & 1, header["time"])
        if key in self.deliveries:
            self.env.fail(f"two deliveries of the frame of port {key[0]} stamped {key[1]}")
        self.deliveries[key] = (ring, data, header)
        return True

    def export(self, ring, data, header):
        self.exports[header["info"]].append((ring, header["flags"], bytes(data[16:80]), header["time"]))
        return True

    async def issue(self, kind, data, doorbell=True, first=0, count=0):
        """Logs a command and submits it with its completion checked here."""
        entry = Issued(None, kind, len(self.issued), first, count)
        self.issued.append(entry)
        entry.command = await self.env.commands.submit(data, expect=None, check=partial(self.completed, entry),
                                                       doorbell=doorbell)
        return entry

    # -------------------------------------------------------------------------
    # Completions
    # -------------------------------------------------------------------------

    def completed(self, entry, command, status, info):
        env = self.env
        entry.command = command
        entry.status, entry.info = status, info
        entry.fetch = env.host.read_if.fetch_cycle.get(command.address, -1)
        entry.written = entry.fetch + command.latency if command.latency >= 0 else -1
        entry.seen = env.cycle
        if entry.kind != "rule":
            env.model.counters[m.CNT_COMMANDS] += 1
            env.check(status == m.DONE, f"{entry.kind} command {command.tag:#x}: status {status}")
            return
        opcode = command.data[0]
        expected = env.model.command(command.data)
        place, moves = m.completion_place(opcode, status, info)
        if expected.status is None:
            # The layout is the design's, so its report is checked for sense and taken
            outcomes = env.model.exact.allowed_outcomes(m.AddResult(None, allowed=expected.allowed_places))
            env.check((status, place) in outcomes,
                      f"exact add {command.tag:#x}: status {status} place {place}, allowed {sorted(outcomes)}")
            if status == m.DONE:
                env.check((place, moves) in expected.options,
                          f"exact add {command.tag:#x}: place {place} after {moves} moves, "
                          f"allowed {sorted(expected.options)}")
            env.model.settle_add(command.data, status, place)
            entry.moves = moves
        else:
            wanted = m.completion_info(opcode, expected.status, expected.info, expected.displaced)
            env.check((status, info) == (expected.status, wanted),
                      f"command {opcode:#04x} tag {command.tag:#x} at effect {len(self.rule_done) + 1}: "
                      f"status {status} info {info:#x}, model status {expected.status} info {wanted:#x}")
            entry.moves = expected.displaced
        if opcode == m.OP_EXACT_ADD and status == m.DONE:
            env.cover(f"rule_race.add_moves{entry.moves}")
        self.rule_done.append(entry)
        entry.effect = len(self.rule_done)
        self.snapshots.append(self.snapshot())

    # -------------------------------------------------------------------------
    # Latency
    # -------------------------------------------------------------------------

    def late(self):
        """Rule commands over 64 + 64 x moves. A command behind a fence, or behind an older
        command on its own rule, cannot start before that one completes (section 13.9), so its
        time is counted from the later of its fetch and that completion write."""
        lines, holders, margins = [], [], []
        for entry in sorted(self.issued, key=lambda item: item.sequence):
            if entry.kind == "fence":
                holders.append(entry)
                continue
            if entry.kind != "rule":
                continue
            if entry.fetch < 0 or entry.written < 0:
                lines.append(f"    tag {entry.command.tag:#x}: latency not measured")
                continue
            name = m.rule_name(entry.command.data)
            ahead = [holder.written for holder in holders
                     if holder.kind == "fence" or m.rule_name(holder.command.data) == name]
            entry.start = max([entry.fetch] + ahead)
            holders.append(entry)
            latency = entry.written - entry.start
            bound = m.completion_bound(entry.command.data[0], entry.moves)
            margins.append(bound - latency)
            if latency > bound:
                lines.append(f"    {entry.command.data[0]:#04x} tag {entry.command.tag:#x}: "
                             f"{entry.moves} moves, {latency} cycles from "
                             f"{'fetch' if entry.start == entry.fetch else 'the completion ahead'}, "
                             f"bound {bound}")
                lines[-1] += f", status {entry.status} info {entry.info:#x}, {self.label(entry)}"
                for other in self.issued:
                    if other is not entry and abs(other.fetch - entry.fetch) <= 100:
                        lines.append(f"        near it: {other.command.data[0]:#04x} tag "
                                     f"{other.command.tag:#x} {self.label(other)}, status {other.status}, "
                                     f"fetched {other.fetch}, written {other.written}")
        return lines, margins

    # -------------------------------------------------------------------------
    # Classification of every frame
    # -------------------------------------------------------------------------

    def resolve_frames(self):
        """Each frame is classified against the table after some number j of effects. j is at
        least the number of completions read before its first beat (section 13.1) and below the
        effect of any rule command fetched after its last beat, and never falls along a port
        (section 4.5). Inside that range the model cannot tell the lookup cycle, so the frame's
        outcome must be one of the outcomes the range allows."""
        env = self.env
        seen_done = [entry.seen for entry in self.rule_done]
        by_fetch = sorted(self.rule_done, key=lambda entry: entry.fetch)
        lowest = [0, 0]
        aggregated = defaultdict(lambda: ([], []))
        stats = defaultdict(int)
        for frame in sorted(self.frames, key=lambda item: (item.port, item.sequence)):
            flow = frame.tag
            low = sum(1 for cycle in seen_done if cycle < frame.first_cycle - STAMP_SLACK)
            high = len(self.rule_done)
            for entry in by_fetch:
                if entry.fetch > frame.last_cycle + STAMP_SLACK:
                    high = min(high, entry.effect - 1)
            delivered = self.deliveries.pop((frame.port, frame.timestamp), None)
            if delivered is None:
                shown = None
            else:
                ring, data, header = delivered
                source = (header["flags"] >> 1) & 3
                payload = data[16:]
                env.check(header["type"] == m.ENTRY_TRIMMED and header["info"] == len(frame.data)
                          and payload == frame.data[:len(payload)],
                          f"port {frame.port} frame at {frame.first_cycle}: delivery on ring {ring} "
                          f"is not a trim of the frame")
                shown = (source, m.ACT_TRIM, ring, header["length"])
            start = max(low, lowest[frame.port])
            feasible, outcomes = self.feasible(flow, shown, start, high)
            stats["frames"] += 1
            if len(set(outcomes)) > 1:
                stats["open"] += 1
            if not feasible:
                # The frame is placed past the bound, if it can be, so that one early change
                # does not fail every later frame of the port as well
                feasible, _ = self.feasible(flow, shown, start, len(self.rule_done))
                early = [entry.fetch - frame.last_cycle for entry in self.rule_done
                         if feasible and entry.effect <= feasible[0] and entry.fetch > frame.last_cycle]
                if early:
                    stats["early"] += 1
                    stats["early_gap"] = max(stats["early_gap"], max(early))
                if not early or stats["early"] <= 3:
                    env.fail(f"port {frame.port} frame {frame.sequence} of flow {flow.number} (beats "
                             f"{frame.first_cycle} to {frame.last_cycle}): shown "
                             f"{'no delivery' if shown is None else shown}, effects {low} to {high} "
                             f"(port floor {lowest[frame.port]}) allow {sorted(set(outcomes), key=str)}"
                             + (f", it saw a change fetched {max(early)} cycles after its last beat"
                                if early else "") + self.nearby(frame))
                if not feasible:
                    continue
            lowest[frame.port] = feasible[0]
            source, action = self.snapshots[feasible[0]][flow]
            self.count_frame(frame, source, action)
            if shown is None:
                aggregated[action.record_index][frame.port].append((frame, update_of(frame, action)))
        if stats["early"]:
            env.fail(f"{stats['early']} frames saw the change of a rule command fetched after their "
                     f"last beat, up to {stats['early_gap']} cycles after it (section 13.1)")
        for (port, stamp), (ring, _, _) in self.deliveries.items():
            env.fail(f"delivery on ring {ring} of port {port} stamped {stamp} matches no frame")
        return aggregated, stats

    def feasible(self, flow, shown, start, high):
        choices = list(range(start, high + 1))
        outcomes = [outcome(*self.snapshots[j][flow]) for j in choices]
        if shown is None:
            return [j for j, result in zip(choices, outcomes) if result[1] == "record"], outcomes
        return [j for j, result in zip(choices, outcomes) if result == shown], outcomes

    def label(self, entry):
        data = entry.command.data
        if data[0] in m.EXACT_OPCODES:
            return self.names.get(m.FlowKey.from_command(data).pack(), "key")
        if data[0] in m.WILD_OPCODES:
            return f"index {data[59]}"
        if data[0] in m.RECORD_OPCODES:
            return f"records {entry.first} + {entry.count}"
        return ""

    def nearby(self, frame):
        lines = []
        for entry in sorted(self.rule_done, key=lambda item: item.sequence):
            if frame.first_cycle - 400 <= entry.fetch <= frame.last_cycle + 400:
                data = entry.command.data
                lines.append(f"\n    effect {entry.effect}: {data[0]:#04x} tag {entry.command.tag:#x} "
                             f"index {data[59]} action {m.le(data, 8, 8):#x}, fetched {entry.fetch}, "
                             f"written {entry.written}, read {entry.seen}")
        return "".join(lines)

    def count_frame(self, frame, source, action):
        counters = self.env.model.counters
        counters[m.CNT_RX_FRAMES + frame.port] += 1
        counters[(m.CNT_DEFAULT_HIT, m.CNT_EXACT_HIT, m.CNT_WILD_HIT)[source]] += 1
        if action.kind == m.ACT_RECORD:
            counters[m.CNT_AGGREGATED] += 1
        else:
            counters[m.CNT_DELIVERED + action.channel] += 1

    # -------------------------------------------------------------------------
    # Records
    # -------------------------------------------------------------------------

    def resolve_record(self, index, updates, dram_image):
        """Record operations of commands in ring order, with the packet updates of the record
        between them in port order. Where an operation fell among the updates is free up to the
        command's completion (sections 7.4 and 13.4), so every split that explains the export
        images is kept. Returns the attribution counts each command can have."""
        env = self.env
        operations = [entry for entry in sorted(self.issued, key=lambda item: item.sequence)
                      if entry.kind == "record" and entry.first <= index < entry.first + entry.count]
        entries = self.exports.get(index, [])
        states = {(0, 0, bytes(m.RECORD_BYTES), ())}
        for entry in operations:
            opcode = entry.command.data[0]
            limit = sum(1 for frame, _ in updates if frame.first_cycle <= entry.seen)
            following = set()
            for done, taken, image, credited in states:
                current = image
                for split in range(done, limit + 1):
                    if split > done:
                        current = m.record_update(current, *updates[split - 1][1])
                    if opcode == m.OP_RECORD_INVALIDATE:
                        following.add((split, taken, bytes(m.RECORD_BYTES), credited))
                    elif m.record_empty(current):
                        following.add((split, taken, current, credited))
                    elif taken < len(entries):
                        ring, reason, exported, _ = entries[taken]
                        resetting = opcode == m.OP_RECORD_EXPORT_RESET
                        wanted = m.REASON_EXPORT_RESET if resetting else m.REASON_EXPORT
                        if (ring, reason, exported) == (m.record_channel(current), wanted, current):
                            after = m.record_reset(current) if resetting else current
                            following.add((split, taken + 1, after, credited + (entry.sequence,)))
            states = following
            if not states:
                counts = [(reason, m.le(image, 24, 8)) for _, reason, image, _ in entries]
                env.fail(f"record {index}: no split of its {len(updates)} updates explains the "
                         f"operation of command {entry.command.tag:#x} ({opcode:#04x}) and the "
                         f"{len(entries)} export entries (reason, packets) {counts}")
                return None
        final = [state for state in states if state[0] == len(updates) and state[1] == len(entries)]
        env.check(bool(final), f"record {index}: updates or export entries left after the last "
                               f"operation, states {[(state[0], state[1]) for state in states][:6]}")
        env.check(any(state[2] == dram_image for state in final),
                  f"record {index}: DRAM after the last flush holds {dram_image.hex()}, expected "
                  f"{[state[2].hex() for state in final][:2]}")
        counts = defaultdict(set)
        for state in final:
            for entry in operations:
                counts[entry.sequence].add(state[3].count(entry.sequence))
        return counts

# =============================================================================
# Random rule and record commands under two-port traffic
# =============================================================================


@pyuvm.test()
class RuleRace1(NfmBaseTest):
    """Exact adds and deletes on a few keys, wildcard writes on a few indices, fences, flushes
    and record ranges over the records the traffic updates, under traffic on both ports. The
    model applies each rule command at its completion."""

    seed = 1
    command_count = 140
    cycle_limit = 400_000

    async def body(self):
        env = self.env
        rng = random.Random(20261300 + self.seed)
        tags = TagBook()
        await configure_tagged(env, tags, {m.REG_CUCKOO_DEPTH: 4})
        await env.commands.configure(size_log2=10)
        await env.rings.configure(EXPORT_CHANNEL, size_log2=20)
        await watch_tags(env, TAG_CHANNELS + (EXPORT_CHANNEL,))

        # Three flows on both ports with delivery rules, and four flows on one port with a record
        # each. A record is fed from one port because the merge order of the ports is free
        # (section 4.5) and the record's times depend on it. A flow has one record action only,
        # so a frame that delivers nothing is known to have updated that record.
        shared = [Flow(0, 6100 + number, kind=number % 3) for number in range(3)]
        single = [Flow(0, 6200 + number, kind=(number + 1) % 3) for number in range(4)]
        ports = {flow: (0, 1) for flow in shared}
        records = {}
        for number, flow in enumerate(single):
            ports[flow] = (number % 2,)
            records[flow] = RECORD_BASE + RECORD_STRIDE * number
        area_count = RECORD_STRIDE * len(single) + 3
        for index in range(AREA_FIRST, AREA_FIRST + area_count):
            env.dram.write_record(index, bytes(m.RECORD_BYTES))
        flows = shared + single
        checker = RaceChecker(env, flows)

        # Displacement chains of one to three moves through the rules of the shared flows
        solver = SlotSolver(rng)
        pool = SlotPool(rng)
        for flow in flows:
            for way, index in enumerate(solver.hash.indices(flow.key().pack())):
                pool.claim(way, index)
        chains = [DisplacementChain(solver, pool, flow.key(), length, 1)
                  for flow, length in zip(shared, (1, 2, 3))]
        drop = m.Action(kind=m.ACT_DROP)
        for chain, flow in zip(chains, shared):
            for key in chain.setup_order():
                await env.add_exact(key, tags.next() if key == flow.key() else drop)
        for chain in chains:
            for step, key in enumerate(chain.chain, start=1):
                where = env.model.exact.where.get(key.pack())
                if where != chain.planned(step):
                    raise CheckFailure(f"chain of {chain.length}: rule {step} at {where}, "
                                       f"planned {chain.planned(step)}")
        await env.commands.run(m.record_command(m.OP_RECORD_INVALIDATE, 0, AREA_FIRST, area_count))
        env.model.records = m.RecordStore(env.dram_image)
        checker.snapshots = [checker.snapshot()]

        # Hooks take over the frames, deliveries and exports from here
        env.frame_hook = checker.capture
        env.scoreboard.delivery_hook = checker.delivery
        env.scoreboard.export_hooks.append(checker.export)
        running = [True]
        senders = [cocotb.start_soon(self.traffic(env, port, [flow for flow in flows if port in ports[flow]],
                                                  rng.random(), running))
                   for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, 300)

        keys = [flow.key() for flow in flows] + [chain.new_key for chain in chains]
        for number, chain in enumerate(chains):
            checker.names[chain.new_key.pack()] = f"chain {number + 1} key"
        chain_keys = {chain.new_key for chain in chains}

        def exact(opcode):
            key = rng.choice(keys)
            action = drop
            if opcode == m.OP_EXACT_ADD and key not in chain_keys:
                flow = next(flow for flow in flows if flow.key() == key)
                action = (record_action(records[flow], EXPORT_CHANNEL)
                          if flow in records and rng.random() < 0.6 else tags.next())
            return "rule", m.exact_command(opcode, 0, key, action)

        def wildcard(opcode):
            index = rng.choice(WILD_INDICES)
            if opcode == m.OP_WILD_DELETE:
                return "rule", m.wild_command(opcode, 0, index)
            flow = rng.choice(flows)
            key = flow.key()
            prefix = 32 if key.l3_type == 1 else 128
            return "rule", m.wild_command(opcode, 0, index, key, tags.next(), prefix, prefix, 0x0F)

        def ranged(opcode):
            first = AREA_FIRST + rng.randrange(area_count - 1)
            count = rng.randrange(1, AREA_FIRST + area_count - first + 1)
            return "record", m.record_command(opcode, 0, first, count), first, count

        menu = [(30, lambda: exact(m.OP_EXACT_ADD)), (22, lambda: exact(m.OP_EXACT_DELETE)),
                (12, lambda: wildcard(m.OP_WILD_ADD)), (5, lambda: wildcard(m.OP_WILD_DELETE)),
                (6, lambda: ("fence", m.simple_command(m.OP_FENCE, 0))),
                (3, lambda: ("record", m.simple_command(m.OP_CACHE_FLUSH, 0), 0, 0)),
                (5, lambda: ranged(m.OP_RECORD_EXPORT)), (5, lambda: ranged(m.OP_RECORD_EXPORT_RESET)),
                (3, lambda: ranged(m.OP_RECORD_INVALIDATE))]
        weights = [weight for weight, _ in menu]

        # Batches under one doorbell. Software keeps at most four commands open, and at most two
        # record commands or flushes, so that every command finds a free slot when fetched.
        while len(checker.issued) < self.command_count:
            batch = rng.randint(1, OPEN_LIMIT)
            await self.wait_open(env, checker, lambda: len(env.commands.pending) + batch <= OPEN_LIMIT,
                                 "open commands")
            for number in range(batch):
                choice = rng.choices(menu, weights)[0][1]()
                kind, data = choice[0], choice[1]
                if kind == "record" or data[0] == m.OP_CACHE_FLUSH:
                    # Commands already written go out first, or the wait below could be for them
                    await env.commands.doorbell()
                    await self.wait_open(env, checker, lambda: self.open_records(checker) < RECORD_OPEN_LIMIT,
                                         "open record commands")
                if data[0] == m.OP_CACHE_FLUSH:
                    kind = "flush"
                first, count = choice[2:] if len(choice) > 2 else (0, 0)
                await checker.issue(kind, data, doorbell=number == batch - 1, first=first, count=count)
            await ClockCycles(env.dut.clk, rng.choice((0, 8, 40, 120, 300)))
        await self.wait_open(env, checker, lambda: not env.commands.pending, "random commands")

        # Quiet ports, then a fence, a final export of the area and a flush
        await stop_traffic(env, running, senders, 1500)
        for kind, data, first, count in (("fence", m.simple_command(m.OP_FENCE, 0), 0, 0),
                                         ("record", m.record_command(m.OP_RECORD_EXPORT, 0, AREA_FIRST,
                                                                     area_count), AREA_FIRST, area_count),
                                         ("flush", m.simple_command(m.OP_CACHE_FLUSH, 0), 0, 0)):
            entry = await checker.issue(kind, data, first=first, count=count)
            await env.commands.wait(entry.command, 40000)
        await ClockCycles(env.dut.clk, 600)
        await env.rings.poll()

        # Every frame against the outcomes its range of effects allows
        aggregated, stats = checker.resolve_frames()
        credits = defaultdict(lambda: [0, 0])
        folded = 0
        for flow, index in records.items():
            port = ports[flow][0]
            updates = aggregated.get(index, ([], []))[port]
            folded += len(updates)
            counts = checker.resolve_record(index, updates, env.dram.read_record(index))
            for sequence, options in (counts or {}).items():
                credits[sequence][0] += min(options)
                credits[sequence][1] += max(options)
        exported = sum(len(entries) for entries in checker.exports.values())
        for index in checker.exports:
            env.check(index in records.values(), f"export entry of record {index}, which no traffic updated")
        for entry in checker.issued:
            if entry.kind == "record" and entry.command.data[0] != m.OP_RECORD_INVALIDATE:
                low, high = credits[entry.sequence]
                env.check(low <= entry.info <= high,
                          f"export command {entry.command.tag:#x} over {entry.count} records from "
                          f"{entry.first}: info {entry.info}, the records allow {low} to {high}")
        env.model.counters[m.CNT_EXPORTS] += exported

        late, margins = checker.late()
        env.check(not late, "rule commands later than 64 + 64 x moves:\n" + "\n".join(late), latency=True)
        env.frame_hook = None
        env.scoreboard.delivery_hook = None
        env.scoreboard.export_hooks.remove(checker.export)
        await env.finish()

        opcodes = defaultdict(int)
        for entry in checker.issued:
            opcodes[f"{entry.command.data[0]:#04x}"] += 1
        reordered = sum(1 for before, after in zip(checker.rule_done, checker.rule_done[1:])
                        if after.sequence < before.sequence)
        moves = defaultdict(int)
        for entry in checker.rule_done:
            if entry.command.data[0] == m.OP_EXACT_ADD and entry.status == m.DONE:
                moves[entry.moves] += 1
        env.check(stats["open"] > 0, "no frame fell inside the window of a rule change")
        report(env, [
            f"rule race, seed {self.seed}: {len(checker.issued)} commands {dict(sorted(opcodes.items()))}, "
            f"{reordered} rule completions ahead of an older rule command",
            f"  {stats['frames']} frames, {stats['open']} inside a window with more than one allowed "
            f"outcome, {folded} record updates, {exported} export entries, adds by moves "
            f"{dict(sorted(moves.items()))}",
            f"  worst margin to 64 + 64 x moves {min(margins, default=None)} cycles, "
            f"ended at cycle {env.cycle}"])

    async def wait_open(self, env, checker, condition, what, timeout=40000):
        limit = env.cycle + timeout
        while not condition():
            if env.cycle >= limit:
                head = await env.csr.read(m.REG_CMD_HEAD)
                status = await env.csr.read(m.REG_STATUS)
                lines = [f"    {entry.command.data[0]:#04x} tag {entry.command.tag:#x} records "
                         f"{entry.first} + {entry.count}, fetched "
                         f"{env.host.read_if.fetch_cycle.get(entry.command.address, -1)}"
                         for entry in checker.issued
                         if entry.command is not None and entry.command.completion is None]
                raise CheckFailure(f"{what}: no completion for {timeout} cycles, CMD_HEAD {head}, "
                                   f"STATUS {status:#x}, producer {env.commands.producer}, open:\n"
                                   + "\n".join(lines))
            await ClockCycles(env.dut.clk, 4)

    def open_records(self, checker):
        return sum(1 for entry in checker.issued
                   if entry.kind in ("record", "flush")
                   and (entry.command is None or entry.command.completion is None))

    async def traffic(self, env, port, flows, rate, running):
        """Frames of the port's flows at 60 to 95 % of line rate."""
        rng = random.Random(port * 7919 + self.seed)
        rate = 0.6 + 0.35 * rate
        while running[0]:
            flow = rng.choice(flows)
            frame = flow.sent(rng.choice((60, 64, 80, 100, 128, 160)), rng.choice(TCP_FLAGS))
            await env.rx[port].send_paced([frame], env, rate)


@pyuvm.test()
class RuleRace2(RuleRace1):
    seed = 2


@pyuvm.test()
class RuleRace3(RuleRace1):
    seed = 3

# =============================================================================
# Wildcard writes against line-rate frames
# =============================================================================


@pyuvm.test()
class WildcardWritesLineRate(NfmBaseTest):
    """Wildcard adds and deletes of one rule, one at a time, while its flow sends 60-byte frames
    at line rate on both ports. Each frame is held to the bounds of section 13.1 for the one
    command in flight."""

    writes = 24

    async def body(self):
        env = self.env
        rng = random.Random(20261320)
        tags = TagBook()
        await configure_tagged(env, tags)
        await watch_tags(env, TAG_CHANNELS)
        flow = Flow(0, 6400, kind=1)
        checker = RaceChecker(env, [flow])
        env.frame_hook = checker.capture
        env.scoreboard.delivery_hook = checker.delivery
        running = [True]
        senders = [cocotb.start_soon(self.traffic(env, port, flow, running)) for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, 100)

        key = flow.key()
        for number in range(self.writes):
            if number % 2 == 0:
                data = m.wild_command(m.OP_WILD_ADD, 0, 5, key, tags.next(), 32, 32, 0x0F)
            else:
                data = m.wild_command(m.OP_WILD_DELETE, 0, 5)
            entry = await checker.issue("rule", data)
            await env.commands.wait(entry.command)
            await ClockCycles(env.dut.clk, rng.randrange(20, 60))

        await stop_traffic(env, running, senders, 600)
        _, stats = checker.resolve_frames()
        late, margins = checker.late()
        env.check(not late, "wildcard writes later than 64 cycles:\n" + "\n".join(late), latency=True)
        env.frame_hook = None
        env.scoreboard.delivery_hook = None
        await env.finish()
        report(env, [f"wildcard writes at line rate: {self.writes} writes, {stats['frames']} frames, "
                     f"{stats['open']} inside a window, {stats['early']} saw a write fetched after their "
                     f"last beat (up to {stats['early_gap']} cycles), worst latency margin "
                     f"{min(margins, default=None)}"])

    async def traffic(self, env, port, flow, running):
        while running[0]:
            await env.rx[port].send_paced([flow.sent(60)], env)

# =============================================================================
# Delete, fence and export-and-reset
# =============================================================================


@pyuvm.test()
class DeleteFenceExportReset(NfmBaseTest):
    """Rounds of an exact add of a flow's record rule, line-rate frames of the flow, then a
    delete, a fence and an export-and-reset of the record in one doorbell. Each export must
    hold every frame that matched the rule in its round (section 13.7), and nothing else."""

    rounds = 6

    async def body(self):
        env = self.env
        rng = random.Random(20261330)
        tags = TagBook()
        await configure_tagged(env, tags)
        await env.rings.configure(EXPORT_CHANNEL, size_log2=20)
        await watch_tags(env, TAG_CHANNELS + (EXPORT_CHANNEL,))
        flow = Flow(0, 6500, kind=0)
        others = [Flow(0, 6510 + number, kind=1) for number in range(8)]
        record = RECORD_BASE + 100
        env.dram.write_record(record, bytes(m.RECORD_BYTES))
        await env.commands.run(m.record_command(m.OP_RECORD_INVALIDATE, 0, record, 1))

        # Port 1 keeps other flows' records busy so that the record path has work in flight
        for number, other in enumerate(others):
            await env.add_exact(other.key(), record_action(record + 16 + 1024 * number, EXPORT_CHANNEL))
        env.model.records = m.RecordStore(env.dram_image)
        checker = RaceChecker(env, [flow] + others)
        env.frame_hook = checker.capture
        env.scoreboard.delivery_hook = checker.delivery
        env.scoreboard.export_hooks.append(checker.export)
        running = [True]
        senders = [cocotb.start_soon(self.traffic(env, 0, [flow], rng, running)),
                   cocotb.start_soon(self.traffic(env, 1, others, rng, running))]

        # A round's frames end where its export was read, long before the next add is fetched
        ends = []
        for _ in range(self.rounds):
            await ClockCycles(env.dut.clk, rng.randrange(100, 300))
            data = m.exact_command(m.OP_EXACT_ADD, 0, flow.key(), record_action(record, EXPORT_CHANNEL))
            add = await checker.issue("rule", data)
            await env.commands.wait(add.command)
            await ClockCycles(env.dut.clk, rng.randrange(150, 400))
            batch = [("rule", m.exact_command(m.OP_EXACT_DELETE, 0, flow.key())),
                     ("fence", m.simple_command(m.OP_FENCE, 0)),
                     ("record", m.record_command(m.OP_RECORD_EXPORT_RESET, 0, record, 1))]
            issued = [await checker.issue(kind, data, doorbell=number == len(batch) - 1)
                      for number, (kind, data) in enumerate(batch)]
            for entry in issued:
                await env.commands.wait(entry.command)
            ends.append(issued[-1].seen)

        await stop_traffic(env, running, senders, 600)
        aggregated, stats = checker.resolve_frames()
        updates = aggregated.get(record, ([], []))[0]
        exports = checker.exports.get(record, [])
        env.check(len(exports) == self.rounds, f"{len(exports)} exports of record {record} in {self.rounds} rounds")
        image, matched = bytes(m.RECORD_BYTES), []
        for number, (ring, reason, exported, _) in enumerate(exports[:self.rounds]):
            begin = ends[number - 1] if number else 0
            taken = [update for frame, update in updates if begin < frame.last_cycle <= ends[number]]
            image = m.fold_records(taken, image)
            matched.append(len(taken))
            env.check(reason == m.REASON_EXPORT_RESET and exported == image,
                      f"round {number}: export of record {record} with reason {reason} holds "
                      f"{m.le(exported, 24, 8)} packets, {len(taken)} frames matched the rule\n"
                      f"  seen     {exported.hex()}\n  expected {image.hex()}")
            image = m.record_reset(exported)
        env.model.counters[m.CNT_EXPORTS] += len(exports)
        for index in checker.exports:
            if index != record:
                env.model.counters[m.CNT_EXPORTS] += len(checker.exports[index])
        env.frame_hook = None
        env.scoreboard.delivery_hook = None
        env.scoreboard.export_hooks.remove(checker.export)
        await env.finish()
        report(env, [f"delete, fence and export-and-reset: {self.rounds} rounds, frames matched per "
                     f"round {matched}, {stats['frames']} frames in all"])

    async def traffic(self, env, port, flows, rng, running):
        while running[0]:
            frame = rng.choice(flows).sent(rng.choice((60, 64, 100)), rng.choice(TCP_FLAGS))
            await env.rx[port].send_paced([frame], env)

# =============================================================================
# A rule command behind four record commands
# =============================================================================


@pyuvm.test()
class AddBehindFourRecordCommands(NfmBaseTest):
    """Four invalidates of 2,048 records each, then an exact add, in one doorbell under traffic
    on both ports. Record commands issue one at a time, and a rule command behind them must
    still complete within 64 cycles of its fetch."""

    ranges = 4
    range_records = 2048

    async def body(self):
        env = self.env
        rng = random.Random(20261310)
        await env.configure(commit={m.REG_KEY_CTRL: 1})
        await env.wait_exact_clear()
        flows = [Flow(0, 6300 + number, kind=1) for number in range(4)]
        for flow in flows:
            await env.add_exact(flow.key(), m.Action(kind=m.ACT_DROP))
        running = [True]
        senders = [cocotb.start_soon(self.traffic(env, port, flows, rng, running))
                   for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, 200)

        ranges = []
        for number in range(self.ranges):
            ranges.append(await env.commands.submit(
                m.record_command(m.OP_RECORD_INVALIDATE, 0, 20000 + self.range_records * number,
                                 self.range_records), doorbell=False))
        key = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0D000009),
                        dst_addr=m.ipv4_mapped(0x0E000009), dst_port=9)
        add = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, m.Action(kind=m.ACT_DROP)))
        for command in ranges + [add]:
            await env.commands.wait(command, 40000)
        running[0] = False
        for sender in senders:
            await sender
        await env.finish()
        fetch = env.host.read_if.fetch_cycle.get(add.address, -1)
        first_done = env.host.read_if.fetch_cycle.get(ranges[0].address, -1) + ranges[0].latency
        report(env, [f"add behind {self.ranges} record commands of {self.range_records} records: "
                     f"latency {add.latency} of {add.bound}, first range written "
                     f"{first_done - fetch} cycles after the add's fetch"])
        env.check(0 <= add.latency <= add.bound,
                  f"exact add behind {self.ranges} record commands: latency {add.latency}, bound {add.bound}",
                  latency=True)

    async def traffic(self, env, port, flows, rng, running):
        while running[0]:
            frames = [tb.SentFrame(port, rng.choice(flows).frame(60)) for _ in range(8)]
            await env.rx[port].send_paced(frames, env)


@pyuvm.test()
class AddBehindThreeRecordCommands(AddBehindFourRecordCommands):
    """The same with three record commands, which leave the add a command slot."""

    ranges = 3

# =============================================================================
# Table writes fetched behind a descriptor backlog
# =============================================================================

# Kind of write, frames per port in the burst, and burst cycles before the command beat is
# let through. The longest burst still leaves room in the descriptor queues.
BACKLOG_ROUNDS = (("wild", 40, 12), ("exact", 40, 12), ("wild", 40, 26), ("exact", 40, 26),
                  ("wild", 56, 40), ("exact", 56, 40))
BACKLOG_MINIMUM = 8
AFTER_FRAMES = 16


class EdgeLog:
    """Last beats of both ports and command beats taken on R, counted on one clock so that a
    fetch and a last beat compare exactly."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.lasts = [[], []]
        self.fetches = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        ports = [(dut.mac0_rx_tvalid, dut.rx_mac0_tready, dut.mac0_rx_tlast),
                 (dut.mac1_rx_tvalid, dut.rx_mac1_tready, dut.mac1_rx_tlast)]
        rvalid, rready = dut.m_host_rvalid, dut.m_host_rready
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            for port, (valid, ready, last) in enumerate(ports):
                if int(valid.value) and int(ready.value) and int(last.value):
                    self.lasts[port].append(self.cycle)
            if int(rvalid.value) and int(rready.value):
                self.fetches.append(self.cycle)
            self.cycle += 1


class BacklogScenario:
    """Rule writes held on R while both ports burst one-beat frames, so that the descriptor
    queues hold a backlog at the fetch. Every frame and delivery is kept for the test to
    resolve, so the scoreboard's own checks are off until close."""

    def __init__(self, env):
        self.env = env
        self.frames = []
        self.deliveries = {}
        self.edges = None

    async def open(self, old):
        env = self.env
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: old.word()})
        env.rings.interval = 16
        await env.wait_exact_clear()
        self.edges = EdgeLog(env.dut)
        env.frame_hook = self.capture
        env.scoreboard.delivery_hook = self.delivery

    def capture(self, frame):
        self.frames.append(frame)
        return True

    def delivery(self, ring, data, header):
        key = (header["flags"] & 1, header["time"])
        self.env.check(key not in self.deliveries,
                       f"two deliveries of the frame of port {key[0]} stamped {key[1]}")
        self.deliveries[key] = (ring, data)
        return True

    async def round(self, number, commands, burst, held, after, flow_at):
        """One doorbell of commands fetched behind a burst of `burst` frames per port, then
        `after` paced frames per port. flow_at(port, index) gives each frame's flow. Returns
        the commands, their fetch cycles and the first sequence number of the burst per port."""
        env, edges = self.env, self.edges

        # The command beats wait on R until the burst has built a backlog
        env.host.read_if.r_channel.pause = True
        fetched = len(edges.fetches)
        submitted = []
        for index, data in enumerate(commands):
            submitted.append(await env.commands.submit(data, doorbell=index == len(commands) - 1))
        await env.wait_until(lambda: len(env.host.read_if.queued) >= len(commands), 2000,
                             "the command beats", step=1)
        first_sequence = [env.rx[port].sequence for port in range(m.PORTS)]
        for port in range(m.PORTS):
            for index in range(burst):
                flow = flow_at(port, index)
                env.rx[port].send(tb.SentFrame(port, flow.frame(60), tag=flow))
        await env.wait_until(lambda: all(len(edges.lasts[port]) > first_sequence[port]
                                         for port in range(m.PORTS)), 200, "the burst", step=1)
        await ClockCycles(env.dut.clk, held)
        env.host.read_if.r_channel.pause = False
        for command in submitted:
            await env.commands.wait(command, 4000)
        for agent in env.rx:
            await agent.idle()
        if len(edges.fetches) != fetched + len(commands):
            raise CheckFailure(f"round {number}: {len(edges.fetches) - fetched} command beats taken")
        fetches = edges.fetches[-len(commands):]

        # Frames that start once the completions have been read
        senders = []
        for port in range(m.PORTS):
            paced = [tb.SentFrame(port, flow_at(port, index).frame(60), tag=flow_at(port, index))
                     for index in range(after)]
            senders.append(cocotb.start_soon(env.rx[port].send_paced(paced, env)))
        for sender in senders:
            await sender
        return submitted, fetches, first_sequence

    def outcome(self, port, frame, choices, label):
        """Name of the choice, a (match source, action) pair by name, whose delivery entry the
        frame's delivery equals, counted in the model's counters. A frame that shows none fails
        and gives None."""
        env = self.env
        header = m.walk(frame.data)
        shown = None
        ring, data = self.deliveries.pop((port, frame.timestamp), (None, None))
        for name, (match, action) in choices.items():
            entry = m.delivery_entry(action, frame.data, port, frame.timestamp, match, header)
            if ring == action.channel and data == entry.data:
                shown = name
        if shown is None:
            env.fail(f"{label}: delivery on ring {ring} is neither outcome: "
                     f"{data.hex() if data else 'none'}")
            return None
        match, action = choices[shown]
        counters = env.model.counters
        counters[m.CNT_RX_FRAMES + port] += 1
        counters[(m.CNT_DEFAULT_HIT, m.CNT_EXACT_HIT, m.CNT_WILD_HIT)[match]] += 1
        counters[m.CNT_DELIVERED + action.channel] += 1
        return shown

    async def settle(self):
        env = self.env
        for agent in env.rx:
            await agent.idle()
        await ClockCycles(env.dut.clk, 600)
        await env.rings.poll()

    async def close(self):
        """Unmatched deliveries fail, then the scoreboard takes over for the final checks."""
        env = self.env
        for (port, stamp), (ring, _) in self.deliveries.items():
            env.fail(f"delivery on ring {ring} of port {port} stamped {stamp} matches no frame")
        env.frame_hook = None
        env.scoreboard.delivery_hook = None
        self.edges.task.cancel()
        await env.finish()


@pyuvm.test()
class WritesBehindBacklog(NfmBaseTest):
    """A wildcard add, and in other rounds an exact add, is fetched while both ports burst
    one-beat frames back to back, so the descriptor queues hold a backlog and the frame whose
    last beat came one cycle before the fetch is still far from the read point. That frame, and
    every earlier one, must be classified without the new rule (section 13.1), and frames that
    start after the completion is read must see it."""

    async def body(self):
        env = self.env
        old = m.Action(kind=m.ACT_TRIM, channel=1, trim_len=4)
        scenario = BacklogScenario(env)
        await scenario.open(old)
        rounds = []
        for number, (kind, burst, held) in enumerate(BACKLOG_ROUNDS):
            flow = Flow(0, 7000 + number, kind=1)
            new = m.Action(kind=m.ACT_TRIM, channel=2 + number, trim_len=8)
            env.rings.watched.update((old.channel, new.channel))
            if kind == "wild":
                data = m.wild_command(m.OP_WILD_ADD, 0, 10 + number, flow.key(), new, 32, 32, 0x0F)
            else:
                data = m.exact_command(m.OP_EXACT_ADD, 0, flow.key(), new)
            commands, fetches, first_sequence = await scenario.round(
                number, [data], burst, held, AFTER_FRAMES, lambda port, index: flow)
            rounds.append((kind, flow, new, commands[0], fetches[0], first_sequence))
            await ClockCycles(env.dut.clk, 200)

        await scenario.settle()
        lines = []
        for number, round_data in enumerate(rounds):
            lines.append(self.resolve(number, round_data, scenario, old))
        await scenario.close()
        report(env, ["table writes behind a backlog:"] + lines)

    def resolve(self, number, round_data, scenario, old):
        """Each frame of the round shows the old or the new action, frames ahead of the fetch
        the old one, frames after the completion the new one, and never old after new."""
        env = self.env
        kind, flow, new, command, fetch, first_sequence = round_data
        source = m.MATCH_WILD if kind == "wild" else m.MATCH_EXACT
        frames, edges = scenario.frames, scenario.edges
        ahead, first_last = 0, None
        for port in range(m.PORTS):
            own = sorted((frame for frame in frames if frame.tag is flow and frame.port == port),
                         key=lambda frame: frame.sequence)
            lasts = edges.lasts[port]
            if not any(lasts[frame.sequence] == fetch - 1 for frame in own):
                raise CheckFailure(f"round {number}: no last beat on port {port} one cycle before "
                                   f"the fetch at {fetch}")
            env.cover(f"backlog_write.{kind}.port{port}")
            seen_new = None
            for frame in own:
                last = lasts[frame.sequence]
                before = last < fetch
                if before:
                    ahead += 1
                    first_last = last if first_last is None else min(first_last, last)
                choices = {"old": (m.MATCH_DEFAULT, old), "new": (source, new)}
                label = (f"round {number} ({kind} add) port {port} frame {frame.sequence - first_sequence[port]} "
                         f"last beat {last - fetch} cycles from the fetch")
                shown = scenario.outcome(port, frame, choices, label)
                if shown is None:
                    continue
                if before and shown == "new":
                    env.fail(f"{label}: classified with the rule fetched after its last beat")
                if frame.first_cycle > command.done_cycle + STAMP_SLACK and shown == "old":
                    env.fail(f"{label}: classified without the rule completed before its first beat")
                if seen_new is not None and shown == "old":
                    env.fail(f"{label}: old action after frame {seen_new} saw the new rule")
                if shown == "new" and seen_new is None:
                    seen_new = frame.sequence - first_sequence[port]
        # The merge emits one descriptor per cycle at most, so the frames ahead of the fetch
        # beyond the cycles since the first of them were still queued at the fetch
        backlog_frames = ahead - (fetch - first_last)
        env.check(backlog_frames >= BACKLOG_MINIMUM,
                  f"round {number}: only {backlog_frames} descriptors queued at the fetch")
        return (f"  round {number}, {kind} add: {ahead} frames ahead of the fetch, at least "
                f"{backlog_frames} of them queued, latency {command.latency} of {command.bound}")


# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_rule_race"))
    def test_nfm_rule_race(testcase):
        run_module("test_nfm_rule_race", testcase=testcase)
