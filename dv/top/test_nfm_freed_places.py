# =============================================================================
# test_nfm_freed_places.py : adds racing freed places, failed adds
# =============================================================================

import copy
import os
import random
import sys
from collections import Counter
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, SentFrame, report  # noqa: E402
from test_nfm_search_latency import (ClosedBlock, SlotPool, SlotSolver, host_read_latency,  # noqa: E402
                                     key_frame)

SEED = 20261228
DELAYS = (0, 1, 2, 3, 4, 6, 8, 10, 12, 16, 20, 24)
DEFAULT_CHANNEL = 15
RULE_CHANNEL = 4
TRIM_LENGTH = 16
FRAME_LENGTH = 80
ROUND_GAP = 64
FAILED_BLOCKS = 5
ADD_FIRST = "add first"

# =============================================================================
# 1. Tables an add can meet
# =============================================================================


def table_copy(table):
    """A copy of the model's table with its layout taken as exact. The model leaves the layout
    open once a stash rule could move, and each table below fixes whether one did."""
    copied = copy.copy(table)
    copied.rules = dict(table.rules)
    copied.slots = [dict(way) for way in table.slots]
    copied.where = dict(table.where)
    copied.stash = list(table.stash)
    copied.layout_exact = True
    return copied


def with_stash_moves(table):
    """The table as it is and after each stash move that can run on it. In a closed block a
    stash rule can only go to the one slot a delete freed, by step 2 of section 6.4."""
    tables = [("no move", table)]
    for entry, rule in enumerate(table.stash):
        if rule is None:
            continue
        free = [way for way, index in enumerate(table.hash.indices(rule)) if index not in table.slots[way]]
        if free:
            moved = table_copy(table)
            moved.commit_reported(rule, moved.rules[rule], m.DONE, free[0])
            tables.append((f"stash {entry} moved to way {free[0]}", moved))
    return tables


def after_delete(table, key):
    deleted = table_copy(table)
    if deleted.delete(key.pack()) != m.DONE:
        raise CheckFailure(f"model holds no rule {key}")
    return with_stash_moves(deleted)


def add_outcome(table, key, action, depth):
    """Status, completion info and table after an add on the given table."""
    table = table_copy(table)
    result = table.add(key.pack(), action.word(), depth)
    info = m.completion_info(m.OP_EXACT_ADD, result.status, result.place, result.displaced)
    return result.status, info, table


def outcome_text(status, info):
    if status == m.DONE:
        return f"placed at {info & 0xF} after {info >> 8} moves"
    return "insertion failed" if status == m.INSERT_FAIL else f"status {status}"

# =============================================================================
# 2. Lookups of a block's rules at line rate
# =============================================================================


class BlockLookups(NfmBaseTest):
    """Frames of a list of active rules on both ports. A rule leaves the list while a command
    on it is open and comes back once its completion has been read, so that every frame has
    one outcome."""

    frames_sent = (0, 0)

    async def configured(self, seed):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, DEFAULT_CHANNEL).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: whole & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: whole >> 32})
        await env.wait_exact_clear()
        host_read_latency(env, random.Random(seed + 100))
        self.frames = {}
        self.active = []

    def frame(self, key, port):
        """Frame data of a key, built once, because scapy takes about a millisecond a frame."""
        if (key, port) not in self.frames:
            self.frames[(key, port)] = key_frame(key, port, FRAME_LENGTH).data
        return self.frames[(key, port)]

    async def lookups(self, running):
        """Frames of the active rules started in the same cycles on both ports at line rate. The
        key of each frame is drawn when the frame is sent, so that a key taken out of the
        active list is never sent after."""
        env = self.env
        rng = random.Random(SEED + 20)
        sent = [0, 0]
        start = float(env.cycle + 1)
        while running[0]:
            wait = int(start) - env.cycle
            if wait > 0:
                await ClockCycles(env.dut.clk, wait)
            for port in range(m.PORTS):
                key = rng.choice(self.active)
                env.rx[port].send(SentFrame(port, self.frame(key, port), tag=key))
                sent[port] += 1
            start += tb.wire_cycles(FRAME_LENGTH)
        for port in range(m.PORTS):
            env.rx[port].next_start = start
        self.frames_sent = tuple(sent)

    async def retire(self, keys):
        """Takes keys out of the lookups and waits until the last beat of every frame of them
        was taken, so that each such frame is classified before the next command's fetch."""
        env = self.env
        for key in keys:
            if key in self.active:
                self.active.remove(key)
        await env.wait_until(lambda: not any(frame.tag in keys for agent in env.rx for frame in agent.sent),
                             2000, "the last frames of the keys in a round", step=1)

    async def probe(self, keys):
        env = self.env
        for port in range(m.PORTS):
            await env.rx[port].send_paced([SentFrame(port, self.frame(key, port)) for key in keys], env, rate=0.5)
        await env.drain()

# =============================================================================
# 3. Delete of a way rule, then an add of another key of the tuple
# =============================================================================


@pyuvm.test()
class FreedWaySlot(BlockLookups):
    """A closed block with the stash full of its rules, and rounds of a delete of one way rule
    followed 0 to 24 cycles later by an add of another key of the tuple. In ring order the add
    is placed in the freed way slot without a move. A stash move may take that slot first, and
    the add then goes to the stash entry it left. Taking effect before the delete, the add
    fails and completes first."""

    traffic = False
    # Rounds as (delay, stash entry or None for a way rule, way)
    rounds = tuple((delay, None, number % m.EXACT_WAYS) for number, delay in enumerate(DELAYS))

    async def body(self):
        env = self.env
        rng = random.Random(SEED + self.traffic)
        await self.configured(SEED + self.traffic)
        self.action = delivery_action(m.ACT_TRIM, RULE_CHANNEL, trim_len=TRIM_LENGTH)
        self.depth = env.model.cuckoo_depth
        self.block = ClosedBlock(SlotSolver(rng), SlotPool(rng))
        self.outcomes = Counter()

        # Closed block and its own copy of the table
        await self.block.fill(env, self.action)
        self.table = m.ExactTable()
        for place, key in enumerate(self.block.group + self.block.stash):
            status, info, self.table = add_outcome(self.table, key, self.action, self.depth)
            if (status, info) != (m.DONE, place):
                raise CheckFailure(f"model places block rule {place} with status {status} info {info:#x}")

        # Lookups of every rule not in a round, both ports at line rate
        self.active = list(self.block.given)
        running = [True]
        sender = cocotb.start_soon(self.lookups(running)) if self.traffic else None

        lines = []
        for delay, entry, way in self.rounds:
            lines += await self.round(delay, entry, way)
            await ClockCycles(env.dut.clk, ROUND_GAP)

        if sender is not None:
            running[0] = False
            await sender
            await env.drain()

        # Final table through lookups
        env.check(env.model.exact.rules == self.table.rules,
                  f"testbench model holds {len(env.model.exact.rules)} rules, the rounds' table "
                  f"{len(self.table.rules)}, and they differ")
        await self.probe(sorted(self.block.given, key=lambda key: key.pack()))
        counters = await env.finish()
        figures = env.commands.latency_figures()
        report(env, [f"{type(self).__name__}: block {self.block.slots}, outcomes "
                     f"{dict(sorted(self.outcomes.items()))}, INSERT_FAIL {counters[m.CNT_INSERT_FAIL]}, "
                     f"{sum(self.frames_sent)} lookups at line rate, rule latency max "
                     f"{max(figures['latencies'], default=None)}"] + lines)

    async def round(self, delay, entry, way):
        env = self.env
        if entry is None:
            old = m.FlowKey.unpack(self.table.slots[way][self.block.slots[way]])
            freed = f"way {way}"
        else:
            old = m.FlowKey.unpack(self.table.stash[entry])
            freed = f"stash entry {entry}"
        new = self.block.key()
        await self.retire({old, new})

        # Outcomes of the add before the delete, and after it with or without a stash move
        options = [(ADD_FIRST,) + add_outcome(self.table, new, self.action, self.depth)]
        options += [(label,) + add_outcome(table, new, self.action, self.depth)
                    for label, table in after_delete(self.table, old)]

        # Delete, then the add after the delay
        delete_data = m.exact_command(m.OP_EXACT_DELETE, 0, old)
        if delay == 0:
            delete = await env.commands.submit(delete_data, doorbell=False)
        else:
            delete = await env.commands.submit(delete_data, doorbell="posted")
            await ClockCycles(env.dut.clk, delay)
        add = await self.submit_add(new, "posted")
        await env.commands.wait(delete)
        await env.commands.wait(add)
        status, info = add.completion["flags"], add.completion["time"]
        line = (f"  delay {delay:2d}, {freed}: add fetched {add.fetched - delete.fetched} cycles after the "
                f"delete, {outcome_text(status, info)}, latency delete {delete.latency} add {add.latency}")
        env.check(delete.completion["flags"] == m.DONE, f"delay {delay}: delete of the rule in {freed} "
                                                        f"completed with status {delete.completion['flags']}")

        matched = [option for option in options if option[1:3] == (status, info)]
        if not matched:
            allowed = ", ".join(f"{option[0]}: {outcome_text(*option[1:3])}" for option in options)
            env.fail(f"delay {delay}, {freed}: add {outcome_text(status, info)}, model allows {allowed}")
            self.outcomes["unmatched"] += 1
            self.active += [old, new]
            return [line]
        label, _, _, self.table = matched[0]
        self.outcomes[label if label in (ADD_FIRST, "no move") else "stash move first"] += 1
        lines = [line + f" ({label})"]
        if label == ADD_FIRST:
            env.check(add.completed < delete.completed,
                      f"delay {delay}, {freed}: add failed, but the delete completed before it")
            env.cover("freed_place.add_first")
            lines.append(await self.refill(old))
        else:
            env.check(delete.completed < add.completed,
                      f"delay {delay}, {freed}: add took a place the delete freed, but completed first")
            if label != "no move":
                env.cover("freed_place.stash_move_first")
        self.active += [old, new]
        return lines

    async def submit_add(self, key, doorbell):
        """An add checked here against every table it can meet. The command agent's model has
        applied the delete at its submission, so it would refuse an add that fails ahead of it.
        The model takes the outcome at the completion."""
        env = self.env
        env.model.counters[m.CNT_COMMANDS] += 1
        return await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, self.action), expect=None,
                                         check=self.settle, doorbell=doorbell)

    def settle(self, command, status, info):
        if status in (m.DONE, m.INSERT_FAIL):
            self.env.model.settle_add(command.data, status, info & 0xF)

    async def refill(self, deleted):
        """A further add of the tuple after a failed one, so that the block is closed again."""
        env = self.env
        key = self.block.key()
        options = [(label,) + add_outcome(table, key, self.action, self.depth)
                   for label, table in after_delete(self.table, deleted)]
        command = await self.submit_add(key, True)
        await env.commands.wait(command)
        status, info = command.completion["flags"], command.completion["time"]
        matched = [option for option in options if option[1:3] == (status, info)]
        self.active.append(key)
        if not env.check(bool(matched), f"refill after a failed add: {outcome_text(status, info)}, model "
                                        f"allows {[outcome_text(*option[1:3]) for option in options]}"):
            return f"    refill {outcome_text(status, info)}"
        self.table = matched[0][3]
        return f"    refill {outcome_text(status, info)} ({matched[0][0]}), latency {command.latency}"

# =============================================================================
# 4. Both kinds of round under line-rate lookups
# =============================================================================


@pyuvm.test()
class FreedPlacesLineRate(FreedWaySlot):
    """The rounds of StashDeleteAdd and FreedWaySlot at each delay while both ports look up the
    block's rules at line rate. A rule leaves the lookups before its round and comes back once
    both completions have been read, so every frame has one outcome. The rules a stash move
    carries stay in the lookups."""

    traffic = True
    rounds = tuple(item for number, delay in enumerate(DELAYS)
                   for item in ((delay, (3 * number) % m.STASH_ENTRIES, None),
                                (delay, None, number % m.EXACT_WAYS)))

# =============================================================================
# 5. Failed adds on closed blocks under line-rate lookups
# =============================================================================


@pyuvm.test()
class InsertFailLineRate(BlockLookups):
    """Five closed blocks on random slot tuples while both ports look up their rules at line
    rate. For each, the stash is emptied and filled with rules of that block, and an add of
    another key of the block has no slot, path or stash entry. It must complete with insertion
    failed and info 0 within 64 cycles of its fetch."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 3)
        await self.configured(SEED + 3)
        self.action = delivery_action(m.ACT_TRIM, RULE_CHANNEL + 1, trim_len=TRIM_LENGTH + 8)
        solver, pool = SlotSolver(rng), SlotPool(rng)
        blocks, failures, lines = [], [], []

        # The first block's way rules open the lookups
        blocks.append(ClosedBlock(solver, pool))
        await blocks[0].fill(env, self.action, stash=False)
        self.active = list(blocks[0].group)
        running = [True]
        sender = cocotb.start_soon(self.lookups(running))

        stash = []
        for number in range(FAILED_BLOCKS):
            if number:
                blocks.append(ClosedBlock(solver, pool))
                await blocks[-1].fill(env, self.action, stash=False)
                self.active += blocks[-1].group
            block = blocks[-1]

            # The stash swapped for rules of this block
            await self.retire(set(stash))
            deletes = [await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, key), doorbell="posted")
                       for key in stash]
            for command in deletes:
                await env.commands.wait(command)
            self.active += stash
            for entry, key in enumerate(block.stash):
                command = await env.add_exact(key, self.action)
                env.check(command.completion["time"] == 4 + entry,
                          f"block {number}: stash rule {entry} took place {command.completion['time']:#x}")
            stash = block.stash
            self.active += stash

            # The add with nowhere to go
            failed = block.key()
            command = await env.add_exact(failed, self.action)
            env.check(command.expected.status == m.INSERT_FAIL, f"model gives status {command.expected.status}")
            env.check((command.completion["flags"], command.completion["time"]) == (m.INSERT_FAIL, 0),
                      f"block {number}: add with no slot, path or stash entry completed with status "
                      f"{command.completion['flags']} info {command.completion['time']:#x}")
            failures.append(failed)
            self.active.append(failed)
            lines.append(f"  block {number} on slots {block.slots}: {outcome_text(command.completion['flags'], 0)} "
                         f"after {command.latency} cycles, bound {command.bound}")

        running[0] = False
        await sender
        await env.drain()

        # Final table through lookups
        ways = [key for block in blocks for key in block.group]
        await self.probe(ways + stash + blocks[0].stash[:2] + failures)
        counters = await env.finish()
        env.check(counters[m.CNT_INSERT_FAIL] == FAILED_BLOCKS, f"INSERT_FAIL {counters[m.CNT_INSERT_FAIL]}")
        report(env, [f"InsertFailLineRate: {sum(self.frames_sent)} lookups at line rate, INSERT_FAIL "
                     f"{counters[m.CNT_INSERT_FAIL]}"] + lines)

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_freed_places"))
    def test_nfm_freed_places(testcase):
        run_module("test_nfm_freed_places", testcase=testcase)
