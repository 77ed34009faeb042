# =============================================================================
# test_nfm_command_bounds.py : rule change points and completion bounds
# =============================================================================

import os
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import test_nfm_corners as corners  # noqa: E402
import test_nfm_stress as stress  # noqa: E402
from nfm_stimulus import Flow, m, record_action, spread_record  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402
from test_nfm_commands import DisplacementChain, SlotPool, SlotSolver, target_flows  # noqa: E402
from test_nfm_rule_race import BACKLOG_MINIMUM, STAMP_SLACK, BacklogScenario  # noqa: E402

LONG = os.environ.get("NFM_LONG") == "1"
SEED = 20261226
AFTER_FRAMES = 12
OLD_CHANNEL = 1
OCCUPANCY_BUCKET = 1000
# The long figures come from the same test at the full churn length and table load
LONG_CYCLES = "20000"
LONG_RULES = "34816"

# =============================================================================
# 1. Wildcard and exact add fetched behind a descriptor backlog
# =============================================================================


class BacklogRound:
    """One wildcard add and one exact add in one doorbell, on two flows of their own."""

    def __init__(self, number, burst, held):
        self.number = number
        self.burst = burst
        self.held = held
        self.flows = {"wild": Flow(0, 7200 + 2 * number, kind=1), "exact": Flow(0, 7201 + 2 * number, kind=1)}
        self.new = {"wild": m.Action(kind=m.ACT_TRIM, channel=2 + 2 * number, trim_len=8),
                    "exact": m.Action(kind=m.ACT_TRIM, channel=3 + 2 * number, trim_len=12)}
        self.commands = {}
        self.fetches = {}
        self.first_sequence = [0, 0]

    def data(self, kind):
        key = self.flows[kind].key()
        if kind == "wild":
            return m.wild_command(m.OP_WILD_ADD, 0, 20 + self.number, key, self.new[kind], 32, 32, 0x0F)
        return m.exact_command(m.OP_EXACT_ADD, 0, key, self.new[kind])

    def burst_flow(self, port, index):
        """Flows alternate along each port, in opposite phase on the two ports."""
        return self.flows[("wild", "exact")[(index + port) % 2]]


@pyuvm.test()
class BacklogRuleWrites(NfmBaseTest):
    """A wildcard add and an exact add of two flows are fetched on two consecutive command
    beats while both ports burst one-beat frames of those flows back to back, so each fetch
    comes one cycle after a last beat on each port and the descriptor queues hold a backlog.
    Every frame whose last beat came before a command's fetch must be classified without it,
    every frame that starts after its completion with it, and no frame of a port without it
    after one with it (section 13.1)."""

    # Frames per port in the burst, and burst cycles before the command beats are let through.
    # The longest burst still leaves room in the descriptor queues.
    rounds = ((40, 12), (56, 40))

    async def body(self):
        env = self.env
        old = m.Action(kind=m.ACT_TRIM, channel=OLD_CHANNEL, trim_len=4)
        scenario = BacklogScenario(env)
        await scenario.open(old)
        rounds = []
        for number, (burst, held) in enumerate(self.rounds):
            setup = BacklogRound(number, burst, held)
            env.rings.watched.update([OLD_CHANNEL] + [action.channel for action in setup.new.values()])
            commands, fetches, setup.first_sequence = await scenario.round(
                number, [setup.data("wild"), setup.data("exact")], burst, held, AFTER_FRAMES,
                setup.burst_flow)
            setup.commands = dict(zip(("wild", "exact"), commands))
            setup.fetches = dict(zip(("wild", "exact"), fetches))
            rounds.append(setup)
            await ClockCycles(env.dut.clk, 200)

        await scenario.settle()
        lines = [self.resolve(setup, scenario, old) for setup in rounds]
        await scenario.close()
        report(env, [f"{type(self).__name__}: wildcard and exact add behind a backlog:"] + lines)

    def resolve(self, setup, scenario, old):
        env = self.env
        frames, edges = scenario.frames, scenario.edges
        number = setup.number
        sources = {"wild": m.MATCH_WILD, "exact": m.MATCH_EXACT}
        first_fetch = min(setup.fetches.values())
        ahead, first_last = 0, None
        for kind, fetch in setup.fetches.items():
            for port in range(m.PORTS):
                if fetch - 1 not in edges.lasts[port]:
                    raise CheckFailure(f"round {number}: no last beat on port {port} one cycle before "
                                       f"the {kind} add's fetch at {fetch}")
        for port in range(m.PORTS):
            lasts = edges.lasts[port]
            seen_new = {}
            own = sorted((frame for frame in frames if frame.port == port and frame.tag in setup.flows.values()),
                         key=lambda frame: frame.sequence)
            for frame in own:
                kind = next(name for name, flow in setup.flows.items() if flow is frame.tag)
                command, fetch = setup.commands[kind], setup.fetches[kind]
                last = lasts[frame.sequence]
                if last < first_fetch:
                    ahead += 1
                    first_last = last if first_last is None else min(first_last, last)
                choices = {"old": (m.MATCH_DEFAULT, old), "new": (sources[kind], setup.new[kind])}
                label = (f"round {number} ({kind} add) port {port} frame "
                         f"{frame.sequence - setup.first_sequence[port]}, last beat {last - fetch} "
                         f"cycles from the fetch")
                shown = scenario.outcome(port, frame, choices, label)
                if shown is None:
                    continue
                if last < fetch and shown == "new":
                    env.fail(f"{label}: classified with the {kind} add fetched after its last beat")
                if last == fetch - 1:
                    env.cover(f"backlog_rule_writes.{kind}.last_beat_before_fetch.port{port}")
                if frame.first_cycle > command.done_cycle + STAMP_SLACK and shown == "old":
                    env.fail(f"{label}: classified without the {kind} add completed before its first beat")
                if kind in seen_new and shown == "old":
                    env.fail(f"{label}: old action after frame {seen_new[kind]} saw the {kind} add")
                if shown == "new" and kind not in seen_new:
                    seen_new[kind] = frame.sequence - setup.first_sequence[port]
        # The merge emits at most one descriptor per cycle, so frames ahead of the first fetch
        # beyond the cycles since the first of them were still queued at that fetch
        backlog = ahead - (first_fetch - first_last)
        env.check(backlog >= BACKLOG_MINIMUM, f"round {number}: only {backlog} descriptors queued at the fetch")
        latency = {kind: command.latency for kind, command in setup.commands.items()}
        return (f"  round {number}: fetches {setup.fetches['exact'] - setup.fetches['wild']} cycle(s) apart, "
                f"{ahead} frames ahead of the first, at least {backlog} of them queued, latency wild "
                f"{latency['wild']} exact {latency['exact']} of 64")


@pyuvm.test()
class BacklogRuleLatency(BacklogRuleWrites):
    """The shorter backlog alone. Its completions are held to 64 cycles from fetch by the
    shared check, as in every test, and a wait for the rule-change barrier gets no allowance
    (section 7.7)."""

    rounds = ((40, 12),)

# =============================================================================
# 2. Bursts of commands and failed adds
# =============================================================================


@pyuvm.test()
class BurstFetchLatency(NfmBaseTest):
    """Sixteen exact adds in one doorbell, so that they are fetched in one burst, then sixteen
    deletes of the same keys, without traffic. A command that waits for a command slot or the
    command FIFO gets no allowance, so each must complete within 64 cycles of its own fetch."""

    burst = 16

    async def body(self):
        env = self.env
        await env.configure(commit={m.REG_KEY_CTRL: 1})
        await env.wait_exact_clear()
        drop = m.Action(kind=m.ACT_DROP)
        keys = [m.FlowKey(l3_type=1, ip_proto=17, src_addr=m.ipv4_mapped(0x0A100000 + number),
                          dst_addr=m.ipv4_mapped(0x0A200000 + number), src_port=number, dst_port=53)
                for number in range(self.burst)]
        bursts = []
        for opcode in (m.OP_EXACT_ADD, m.OP_EXACT_DELETE):
            commands = []
            for number, key in enumerate(keys):
                action = drop if opcode == m.OP_EXACT_ADD else None
                commands.append(await env.commands.submit(m.exact_command(opcode, 0, key, action),
                                                          doorbell=number == len(keys) - 1))
            for command in commands:
                await env.commands.wait(command, 4000)
            bursts.append(commands)
        await env.finish()
        lines = []
        for name, commands in zip(("adds", "deletes"), bursts):
            fetches = [command.fetched for command in commands]
            lines.append(f"  {name}: fetched over {max(fetches) - min(fetches) + 1} cycles, latencies "
                         f"{[command.latency for command in commands]}")
            env.check(all(fetch >= 0 for fetch in fetches), f"{name}: fetch cycle not seen")
        report(env, [f"burst of {self.burst} commands in one doorbell:"] + lines)


@pyuvm.test()
class AddBehindFence(NfmBaseTest):
    """Rounds of a fence and an exact add in one doorbell while both ports send record updates
    of records of their own at line rate, so most miss. The add starts once the fence has
    completed, which waits for its marker to pass the record arbiter. No rule command is ahead
    of the fence and nothing moves, so the add's bound is 64 cycles from its fetch."""

    flows_per_port = 192
    rounds = 4
    gap = 120

    async def body(self):
        env = self.env
        channel = 3
        await env.configure(size_log2=20)
        await env.commands.configure(size_log2=10)
        await env.wait_exact_clear()

        # Set-up adds four at a time, so that none waits for a command slot
        flows = [[Flow(port, 8000 + number, kind=1) for number in range(self.flows_per_port)]
                 for port in range(m.PORTS)]
        rules = [(flow.key(), record_action(spread_record(port * self.flows_per_port + number), channel))
                 for port in range(m.PORTS) for number, flow in enumerate(flows[port])]
        for first in range(0, len(rules), 4):
            batch = [await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, action), doorbell=False)
                     for key, action in rules[first:first + 4]]
            await env.commands.doorbell()
            for command in batch:
                await env.commands.wait(command)

        frames = [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(m.PORTS)]
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(m.PORTS)]
        drop = m.Action(kind=m.ACT_DROP)
        pairs = []
        for number in range(self.rounds):
            await ClockCycles(env.dut.clk, self.gap)
            key = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0D100000 + number),
                            dst_addr=m.ipv4_mapped(0x0E100000 + number), dst_port=9)
            fence = await env.commands.submit(m.simple_command(m.OP_FENCE, 0), doorbell=False)
            add = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, drop))
            await env.commands.wait(add, 20000)
            pairs.append((fence, add))
        for sender in senders:
            await sender
        await env.drain(100000)
        await env.fence(100000)
        await env.finish()
        report(env, [f"add behind a fence under record traffic: (fence, add) latencies "
                     f"{[(fence.latency, add.latency) for fence, add in pairs]}, add fetched "
                     f"{[add.fetched - fence.fetched for fence, add in pairs]} cycles after its fence"])


@pyuvm.test()
class InsertFailLatency(corners.ExactInsertFail):
    """ExactInsertFail with every completion held to its bound. An add that finds no slot,
    path or stash entry moves nothing, so its bound is 64 cycles."""


@pyuvm.test()
class MovesOfWaitedCommands(NfmBaseTest):
    """Rounds of an add whose only path has two moves, then in the same doorbell a modify of
    its key, a fence and an add of another key. The modify waits for the add by its key, and
    the add behind the fence for every rule command ahead of the fence, so the bound of each
    counts the two moves of the first add (section 7.7). The shared check holds them to it,
    and every such wait must have been counted."""

    chain_length = 2
    rounds = 3

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        drop = m.Action(kind=m.ACT_DROP)
        await env.configure(commit={m.REG_KEY_CTRL: 1})
        await env.wait_exact_clear()

        # Stash full with no way out, so that each add takes its only path
        solver, pool = SlotSolver(rng), SlotPool(rng)
        flows = target_flows(solver, self.rounds, 4600)
        for flow in flows:
            for way, index in enumerate(solver.hash.indices(flow.key().pack())):
                pool.claim(way, index)
        chains = [DisplacementChain(solver, pool, flow.key(), self.chain_length, 1) for flow in flows]
        closed = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
        for _ in range(m.EXACT_WAYS + m.STASH_ENTRIES):
            await env.add_exact(solver.key(closed), drop)
        for chain in chains:
            for key in chain.setup_order():
                await env.add_exact(key, drop)
            for step, key in enumerate(chain.chain, start=1):
                where = env.model.exact.where.get(key.pack())
                if where != chain.planned(step):
                    raise CheckFailure(f"chain rule {step} at {where}, planned {chain.planned(step)}")

        waiting = []
        for number, chain in enumerate(chains):
            fresh = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0D200000 + number),
                              dst_addr=m.ipv4_mapped(0x0E200000 + number), dst_port=11)
            batch = [m.exact_command(m.OP_EXACT_ADD, 0, chain.new_key, drop),
                     m.exact_command(m.OP_EXACT_MODIFY, 0, chain.new_key, m.Action(kind=m.ACT_WHOLE, channel=1)),
                     m.simple_command(m.OP_FENCE, 0),
                     m.exact_command(m.OP_EXACT_ADD, 0, fresh, drop)]
            commands = [await env.commands.submit(data, doorbell=index == len(batch) - 1)
                        for index, data in enumerate(batch)]
            for command in commands:
                await env.commands.wait(command)
            env.check(commands[0].moves == self.chain_length,
                      f"round {number}: add completed after {commands[0].moves} moves, planned "
                      f"{self.chain_length}")
            waiting += [commands[1], commands[3]]
            await ClockCycles(env.dut.clk, 100)
        await env.finish()

        bounds = [env.commands.full_bound(command) for command in waiting]
        counted = [result[1] for result in bounds if result is not None]
        report(env, [f"moves of waited commands: latency and bound of the modify and the add behind "
                     f"the fence per round {[(command.latency, result and result[0]) for command, result in zip(waiting, bounds)]}"])
        env.check(counted == [self.chain_length] * len(waiting),
                  f"moves counted for the waiting commands {counted}, expected {self.chain_length} each")

# =============================================================================
# 3. Adds and deletes every 16 cycles with the stash full at the start
# =============================================================================


class StashBounds:
    """Stash occupancy bounds from the completions alone, in completion order, which is the
    order of effect of rule commands. A rule enters the stash only through an add reported
    in a stash entry, so the keys so reported and neither deleted nor replaced by a later add
    reported in the same entry bound the occupancy from above. An add reported in entry e
    shows entries 0 to e held after it, and an add that moved rules or failed shows all held
    at its effect, which bound it from below. An entry that such an add shows held must have
    a key that can still be there."""

    def __init__(self):
        self.holder = [None] * m.STASH_ENTRIES
        self.entry_of = {}
        self.samples = []
        self.skipped = []

    def run(self, commands):
        done = sorted((command for command in commands if command.completed >= 0),
                      key=lambda command: command.completed)
        for command in done:
            opcode, status = command.data[0], command.completion["flags"]
            if opcode not in (m.OP_EXACT_ADD, m.OP_EXACT_DELETE):
                continue
            key = m.FlowKey.from_command(command.data).pack()
            lower = None
            if opcode == m.OP_EXACT_DELETE and status == m.DONE:
                entry = self.entry_of.pop(key, None)
                if entry is not None:
                    self.holder[entry] = None
            elif opcode == m.OP_EXACT_ADD and status == m.DONE:
                place, moves = m.completion_place(opcode, status, command.completion["time"])
                if place >= 4:
                    entry = place - 4
                    self.shown_held(command, range(entry))
                    if self.holder[entry] is not None:
                        self.entry_of.pop(self.holder[entry], None)
                    self.holder[entry] = key
                    self.entry_of[key] = entry
                    lower = entry + 1
                elif moves:
                    lower = m.STASH_ENTRIES
                    self.shown_held(command, range(m.STASH_ENTRIES))
            elif opcode == m.OP_EXACT_ADD and status == m.INSERT_FAIL:
                lower = m.STASH_ENTRIES
                self.shown_held(command, range(m.STASH_ENTRIES))
            upper = sum(1 for holder in self.holder if holder is not None)
            self.samples.append((command.written, lower, upper, command))

    def shown_held(self, command, entries):
        free = [entry for entry in entries if self.holder[entry] is None]
        if free:
            place = m.completion_place(m.OP_EXACT_ADD, command.completion["flags"], command.completion["time"])
            self.skipped.append(f"add tag {command.tag:#x} written at {command.written} with status "
                                f"{command.completion['flags']}, (place, moves) {place}, while no key "
                                f"can still be in stash entries {free}")

    def contradictions(self):
        return self.skipped

    def buckets(self, start, size):
        rows = defaultdict(lambda: [None, m.STASH_ENTRIES, 0, 0])
        for written, lower, upper, _ in self.samples:
            bucket = (written - start) // size
            if bucket < 0:
                continue
            row = rows[bucket]
            if lower is not None:
                row[0] = lower if row[0] is None else max(row[0], lower)
            row[1], row[2] = min(row[1], upper), max(row[2], upper)
            row[3] += 1
        return [f"    cycles {size * bucket}+: most shown held {'-' if row[0] is None else row[0]}, "
                f"upper bound {row[1]} to {row[2]}, {row[3]} completions"
                for bucket, row in sorted(rows.items())]


@pyuvm.test()
class StashChurnBounds(stress.StashChurn):
    """StashChurn with a stash that is shown full when the churn starts, the updates completed
    at one per 16 cycles, and the stash occupancy bounded from the completions. The eight opening keys share one slot tuple with four rules that
    hold its slots, so no stash move can take them out, and only deletes free their entries.
    The fill adds go out in bursts, which BurstFetchLatency covers."""

    closed_slots = None
    closed_adds = 0
    closed_attempts = 8

    async def before_fill(self, rng, action):
        """One slot tuple, free when chosen, whose four slots are then held by four rules of that
        same tuple. Each must land in its own way without a move, or another tuple is tried. The
        tuple is closed on the empty table because the fill takes every slot of way 0 at full load."""
        env = self.env
        solver = SlotSolver(rng)
        first = len(env.commands.history)
        for _ in range(self.closed_attempts):
            slots = []
            for way in range(m.EXACT_WAYS):
                taken = env.model.exact.slots[way]
                free = [index for index in range(m.EXACT_WAY_ENTRIES) if index not in taken]
                if not free:
                    raise CheckFailure(f"no free slot in way {way} for the closed tuple")
                slots.append(rng.choice(free))
            placed = True
            for way in range(m.EXACT_WAYS):
                command = await env.add_exact(solver.key(slots), action)
                info = command.completion["time"]
                if m.completion_place(m.OP_EXACT_ADD, command.completion["flags"], info) != (way, 0):
                    env.logger.info(f"closed tuple {slots}: rule {way} placed with info {info:#x}")
                    placed = False
                    break
            if placed:
                self.closed_slots = slots
                break
        self.closed_adds = len(env.commands.history) - first
        if self.closed_slots is None:
            raise CheckFailure(f"no closed slot tuple in {self.closed_attempts} attempts")

    async def taken_slots(self, solver, rng, action):
        return self.closed_slots

    async def body(self):
        env = self.env
        await super().body()
        updates = [command for command in env.commands.history if command.key is not None]
        if not updates:
            raise CheckFailure("no update of the churn was issued")
        # Every completion is checked at the end of the test, and those after the table fill,
        # with the closed tuple's adds ahead of it, are reported apart
        history = env.commands.history
        fill_end = self.closed_adds + stress.setting("NFM_TABLE_RULES", stress.SHORT_RULES)
        after_fill = env.commands.latency_figures(history[:self.closed_adds] + history[fill_end:])
        start = min(command.submitted for command in updates)
        issued = max(command.submitted for command in updates) - start
        finished = max(command.written for command in updates) - start
        lags = [command.fetched - command.submitted for command in updates if command.fetched >= 0]
        rate = len(updates) / max(finished, 1)

        bounds = StashBounds()
        bounds.run(env.commands.history)
        contradictions = bounds.contradictions()
        shown_full = [written for written, lower, _, _ in bounds.samples
                      if lower == m.STASH_ENTRIES and written >= start]
        opening = {id(command) for command in updates[:m.STASH_ENTRIES]}
        opening_full = any(lower == m.STASH_ENTRIES for _, lower, _, command in bounds.samples
                           if id(command) in opening)
        report(env, [
            f"stash churn bounds: {len(updates)} updates issued over {issued} cycles, last completion "
            f"{finished} cycles after the first issue ({1 / rate:.1f} cycles per completion), "
            f"doorbell to fetch at most {max(lags, default=-1)} cycles, mean "
            f"{sum(lags) / max(len(lags), 1):.1f}",
            f"  stash shown full by {len(shown_full)} completions of the churn, the last at "
            f"{(max(shown_full) - start) if shown_full else '-'} cycles",
            "  stash entries by time from the start of the churn:"] + bounds.buckets(start, OCCUPANCY_BUCKET)
            + [f"  command latency after the fill: {after_fill['checked']} rule completions, max "
               f"{max(after_fill['latencies'], default=None)}, worst margin "
               f"{min(after_fill['margins'], default=None)}, late {len(after_fill['late'])}"])
        env.check(opening_full, "no opening add shows all stash entries held")
        env.check(len(lags) == len(updates), f"{len(updates) - len(lags)} updates without a fetch cycle")
        env.check(rate >= 1 / (stress.UPDATE_INTERVAL + 0.5),
                  f"updates completed at one per {1 / rate:.1f} cycles, issued at one per "
                  f"{stress.UPDATE_INTERVAL}")
        env.check(not contradictions, f"{len(contradictions)} completions against the stash bounds:\n"
                  + "\n".join(contradictions[:8]))

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_command_bounds"))
    def test_nfm_command_bounds(testcase):
        run_module("test_nfm_command_bounds", testcase=testcase)

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the 20,000-cycle runs")
    def test_nfm_stash_churn_bounds_long():
        run_module("test_nfm_command_bounds", {"NFM_TARGET_CYCLES": LONG_CYCLES, "NFM_TABLE_RULES": LONG_RULES},
                   testcase=["StashChurnBounds"])
