# =============================================================================
# test_nfm_search_latency.py : completion latency of searching adds
# =============================================================================

import ipaddress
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

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import delivery_action, frames, m, record_action  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, SentFrame, report  # noqa: E402
from test_nfm_commands import HASH_BITS, SlotPool, SlotSolver  # noqa: E402
from test_nfm_corners import closed_group, key_frame  # noqa: E402
from test_nfm_targets import (add_rules_open, all_miss_traffic, check_touched_records,  # noqa: E402
                              overload_drops)

SEED = 20261227
LONG = os.environ.get("NFM_LONG") == "1"

SHORT_CYCLES = 3000
LONG_CYCLES = "10000"
RECORD_CYCLES = "8000"
LONG_RULES = "34816"
# The short run keeps every key below this hash value in all four ways, 640 slots a way
SHORT_HASH_BITS = 10
TABLE_LOAD = 0.85
STABLE_RULES = 512
UPDATE_INTERVAL = 16
HOST_READ_LATENCY = (2, 6)
DEFAULT_CHANNEL = 15
RECORD_CHANNEL = 3
FILLER_RECORD_FIRST = 200_000
CHECKED_KEYS = 48
# Seeds of the long runs beside that of SearchChurn
CHURN_SEEDS = (20262227, 20263227, 20264227, 20265227)
# Runs of the long target only, never in make test
LONG_ONLY = ("SearchChurnRecords",) + tuple(f"SearchChurnSeed{seed}" for seed in CHURN_SEEDS)


def setting(name, default):
    return int(os.environ.get(name, default))


def region_bound(hash_bits):
    """Slots of one way whose index comes from a hash value below 2^hash_bits."""
    return ((1 << hash_bits) * 5) >> 3


def region_slots(hash_bits):
    return m.EXACT_WAYS * region_bound(hash_bits)

# =============================================================================
# 1. Random IPv4 keys in a region of the table
# =============================================================================


class RegionKeys:
    """Random IPv4 UDP keys. With fewer than 14 hash bits, the upper hash bits of every way
    are solved to zero through the address and port bits, so that each key and every rule it
    can displace stay in the low slots of the four ways. A region filled to 85 % then gives
    about the odds of a search and the path lengths of a full table at that load."""

    # Both ports and the low 32 bits of the destination, then the low 32 bits of the source
    FREE_FIELDS = ((13, 64), (173, 32))

    def __init__(self, rng, hash_bits):
        self.rng = rng
        self.hash = m.exact_hash()
        self.hash_bits = hash_bits
        self.fixed = HASH_BITS - hash_bits
        self.base = m.FlowKey(l3_type=1, ip_proto=17, src_addr=m.ipv4_mapped(0),
                              dst_addr=m.ipv4_mapped(0)).pack()
        self.basis = {}
        self.issued = set()
        positions = [first + bit for first, width in self.FREE_FIELDS for bit in range(width)]
        for position in positions:
            vector, combination = self.syndrome(1 << position), 1 << position
            while vector:
                pivot = vector.bit_length() - 1
                if pivot not in self.basis:
                    self.basis[pivot] = (vector, combination)
                    break
                vector ^= self.basis[pivot][0]
                combination ^= self.basis[pivot][1]
        if len(self.basis) != self.fixed * m.EXACT_WAYS:
            raise CheckFailure(f"hash matrices of rank {len(self.basis)} over the IPv4 key bits")

    def syndrome(self, value):
        if not self.fixed:
            return 0
        return sum((self.hash.hash(value, way) >> self.hash_bits) << (self.fixed * way)
                   for way in range(m.EXACT_WAYS))

    def key(self):
        """A key not given before."""
        while True:
            value = self.base
            for first, width in self.FREE_FIELDS:
                value |= self.rng.getrandbits(width) << first
            remainder = self.syndrome(value)
            while remainder:
                vector, combination = self.basis[remainder.bit_length() - 1]
                remainder ^= vector
                value ^= combination
            if value not in self.issued:
                break
        self.issued.add(value)
        bound = region_bound(self.hash_bits)
        if any(index >= bound for index in self.hash.indices(value)):
            raise CheckFailure(f"region key has slots {self.hash.indices(value)}, all must be below {bound}")
        return m.FlowKey.unpack(value)


class RegionPool(SlotPool):
    """Fresh slot indices inside the region of RegionKeys."""

    def __init__(self, rng, hash_bits):
        super().__init__(rng)
        self.bound = region_bound(hash_bits)

    def fresh(self, way):
        while True:
            index = self.rng.randrange(self.bound)
            if self.claim(way, index):
                return index


def ipv4_frame(key, port, length=60):
    """IPv4 UDP frame whose key, with rx_port and vlan_id removed, is the one given."""
    data = frames.ipv4_udp(src=str(ipaddress.IPv4Address(key.src_addr & 0xFFFFFFFF)),
                           dst=str(ipaddress.IPv4Address(key.dst_addr & 0xFFFFFFFF)),
                           sport=key.src_port, dport=key.dst_port, length=length)
    seen = m.mask_key(m.scapy_flow_key(data, port), 3)
    if seen != key:
        raise CheckFailure(f"frame for key {key} dissects as {seen}")
    return data


def host_read_latency(env, rng):
    low, high = HOST_READ_LATENCY
    env.host.read_if.latency = lambda: rng.randint(low, high)


def late_lines(env, commands, limit=12):
    """Late rule completions among the given commands, worst first."""
    figures = env.commands.latency_figures(commands)
    over = []
    for command in commands:
        result = env.commands.full_bound(command)
        if result is not None and command.latency > result[0]:
            over.append((command.latency - result[0], command, result))
    over.sort(key=lambda item: -item[0])
    lines = []
    for excess, command, (bound, moves, waits) in over[:limit]:
        status = command.completion["flags"]
        lines.append(f"    {command.data[0]:#04x} tag {command.tag:#x}: status {status} info "
                     f"{command.completion['time']:#x}, {command.moves} own moves, M {moves}, latency "
                     f"{command.latency} of {bound} ({excess} over), fetched {command.fetched}"
                     + "".join(f"\n      fetched {other.fetched - command.fetched:+d}: "
                               f"{other.data[0]:#04x} tag {other.tag:#x}, {other.moves} moves, "
                               f"latency {other.latency}"
                               for other in open_neighbours(env, command)))
    return figures, lines


def open_neighbours(env, command, limit=6):
    """Rule commands on other rules that were open at some point of this one's life."""
    near = []
    for other in env.commands.history:
        if other is command or other.fetched < 0 or other.data[0] not in m.RULE_OPCODES:
            continue
        if other.fetched <= command.written and other.written >= command.fetched:
            near.append(other)
    near.sort(key=lambda other: -other.moves)
    return sorted(near[:limit], key=lambda other: other.fetched)

# =============================================================================
# 2. Adds and deletes every 16 cycles at 85 % load with random keys
# =============================================================================


@pyuvm.test()
class SearchChurn(NfmBaseTest):
    """The exact table at 85 % load, both ports at line rate with lookups of 512 stable rules,
    and an add of a new random IPv4 key and a delete of a live rule in turn every 16 cycles.
    A random key finds its four slots taken about half the time, and with the stash full
    such an add must search a path. Unless NFM_CLOSED_STASH is 0, twelve rules on one closed
    slot tuple fill four slots and the stash before the table fill, and no stash move can
    free them. Every completion is held to its bound of section 7.7, fewer than 1 % of adds
    may fail, no frame may be dropped for overload, and lookups of stable, live, deleted and
    failed keys at the end must agree with the model's table."""

    records = False
    seed = SEED
    cycles = SHORT_CYCLES
    hash_bits = SHORT_HASH_BITS
    closed_stash = 1

    def table_slots(self, hash_bits):
        return region_slots(hash_bits)

    async def body(self):
        env = self.env
        cycles = setting("NFM_TARGET_CYCLES", self.cycles)
        hash_bits = setting("NFM_REGION_HASH_BITS", self.hash_bits)
        slots = self.table_slots(hash_bits)
        load = setting("NFM_TABLE_RULES", round(TABLE_LOAD * slots))
        rng = random.Random(self.seed + self.records)
        env.cycle_limit = 40_000_000
        whole = delivery_action(m.ACT_WHOLE, DEFAULT_CHANNEL).word()
        # The record traffic keeps rx_port in its keys, as the all-miss target does
        key_ctrl = 0 if self.records else 3
        await env.configure(size_log2=20, commit={m.REG_KEY_CTRL: key_ctrl, m.REG_CUCKOO_DEPTH: 8,
                                                  m.REG_DEFAULT_ACTION_LO: whole & 0xFFFFFFFF,
                                                  m.REG_DEFAULT_ACTION_HI: whole >> 32})
        await env.commands.configure(size_log2=12)
        await env.wait_exact_clear()
        host_read_latency(env, random.Random(self.seed + 100))
        source = RegionKeys(rng, hash_bits)
        per_port = int(cycles / tb.wire_cycles(60))

        # A closed block holds the stash full from the start, so that an add that finds its
        # four slots taken must search a path. The short run has too few adds for the
        # stash to fill by itself.
        block = None
        if setting("NFM_CLOSED_STASH", self.closed_stash):
            block = ClosedBlock(SlotSolver(rng), RegionPool(rng, hash_bits))
            await block.fill(env, m.Action(kind=m.ACT_DROP))
        held = len(block.given) if block else 0

        # Table fill, stable rules first
        stable, traffic = self.stable_rules(source, per_port)
        filler = [source.key() for _ in range(max(load - len(stable) - held, 0))]
        fill = await add_rules_open(env, stable + [(key, self.action(number)) for number, key in enumerate(filler)])
        env.check(all(command.completion["flags"] == m.DONE for command in fill[:len(stable)]),
                  "a stable rule could not be added")
        fill_failures = sum(1 for command in fill if command.completion["flags"] == m.INSERT_FAIL)
        live = [key for key, command in zip(filler, fill[len(stable):])
                if command.completion["flags"] == m.DONE]
        next_number = len(filler)

        # New keys take the place of failed fill adds, so that the table holds its full load
        for _ in range(4):
            missing = load - len(stable) - len(live) - held
            if missing <= 0:
                break
            keys = [source.key() for _ in range(missing)]
            refill = await add_rules_open(env, [(key, self.action(next_number + number))
                                                for number, key in enumerate(keys)])
            next_number += missing
            fill += refill
            live += [key for key, command in zip(keys, refill) if command.completion["flags"] == m.DONE]
        table = len(stable) + len(live) + held

        # Churn under lookups at line rate
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(traffic[port], env)) for port in range(m.PORTS)]
        updates, failed, deleted = await self.churn(env, rng, source, live, cycles, next_number)
        update_cycles = env.cycle - start
        for sender in senders:
            await sender
        await env.wait_until(lambda: not env.commands.pending, 50000, "update completions")
        if self.records:
            await env.drain(100000)
            await env.fence(100000)

        # Final table through lookups
        looked_up = [] if self.records else [key for key, _ in stable]
        probes = (rng.sample(looked_up, min(CHECKED_KEYS, len(looked_up)))
                  + rng.sample(live, min(CHECKED_KEYS, len(live)))
                  + rng.sample(deleted, min(CHECKED_KEYS, len(deleted))) + failed[:CHECKED_KEYS])
        await self.lookups(env, probes, block.group + block.stash if block else [])
        if self.records:
            await env.fence(100000)
            await check_touched_records(env, 400000)
        counters = await env.finish()

        # Figures
        added = [command for command in updates if command.data[0] == m.OP_EXACT_ADD]
        failures = sum(1 for command in added if command.completion["flags"] == m.INSERT_FAIL)
        moves = defaultdict(int)
        stash_adds = 0
        for command in added:
            if command.completion["flags"] == m.DONE:
                moves[command.moves] += 1
                stash_adds += (command.completion["time"] & 0xF) >= 4
        searching = sum(count for number, count in moves.items() if number) + failures
        fill_figures = env.commands.latency_figures(fill)
        window, late = late_lines(env, updates)
        latencies = window["latencies"]
        overload = overload_drops(counters)
        rate = len(updates) / max(update_cycles, 1)
        report(env, [
            f"{type(self).__name__}: table {table} rules ({100 * table / slots:.1f} % of "
            f"{slots} slots), fill failures {fill_failures}, fill latency max "
            f"{max(fill_figures['latencies'], default=None)}, worst margin "
            f"{min(fill_figures['margins'], default=None)}, late {len(fill_figures['late'])} of "
            f"{fill_figures['checked']}",
            f"  {len(updates)} updates in {update_cycles} cycles (one per {1 / rate:.1f} cycles), "
            f"{len(added)} adds, adds by moves {dict(sorted(moves.items()))}, stash placements "
            f"{stash_adds}, insertion failures {failures}, searching adds {searching}, "
            f"overload drops {overload}",
            f"  update latency from fetch: max {max(latencies, default=None)}, mean "
            f"{sum(latencies) / max(len(latencies), 1):.1f}, worst margin "
            f"{min(window['margins'], default=None)}, late {len(window['late'])} of {window['checked']}"]
            + late)
        env.check(searching > 0, "no add searched a displacement path")
        env.check(failures * 100 < len(added), f"{failures} insertion failures in {len(added)} adds")
        env.check(overload == 0, f"{overload} overload drops during rule updates")
        env.check(window["checked"] == len(updates), f"{window['checked']} of {len(updates)} update "
                                                     f"latencies measured")
        env.check(rate >= 1 / (UPDATE_INTERVAL + 0.5), f"updates issued at one per {1 / rate:.1f} cycles")

    def action(self, number):
        if self.records:
            return record_action(FILLER_RECORD_FIRST + number, RECORD_CHANNEL)
        return m.Action(kind=m.ACT_DROP)

    def stable_rules(self, source, per_port):
        """Rules that are never deleted, and the frames of both ports, which look them up."""
        if self.records:
            flows, rules = all_miss_traffic(per_port, RECORD_CHANNEL)
            return rules, [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(m.PORTS)]
        keys = [source.key() for _ in range(STABLE_RULES)]
        data = [ipv4_frame(key, 0) for key in keys]
        rng = random.Random(self.seed + 1)
        traffic = [[SentFrame(port, rng.choice(data)) for _ in range(per_port)] for port in range(m.PORTS)]
        return [(key, m.Action(kind=m.ACT_DROP)) for key in keys], traffic

    async def churn(self, env, rng, source, live, cycles, next_number):
        """An add of a new key and a delete of a live one in turn, one every 16 cycles. Returns
        the commands, the keys whose add failed and the keys deleted."""
        failed, deleted, updates = [], [], []

        def add_done(command, status, info):
            if status == m.DONE:
                live.append(command.key)
            elif status == m.INSERT_FAIL:
                failed.append(command.key)

        start = env.cycle
        while env.cycle - start < cycles:
            issue = start + UPDATE_INTERVAL * len(updates)
            if env.cycle < issue:
                await ClockCycles(env.dut.clk, issue - env.cycle)
            if len(updates) % 2 == 0 or not live:
                key = source.key()
                data = m.exact_command(m.OP_EXACT_ADD, 0, key, self.action(next_number))
                next_number += 1
                command = await env.commands.submit(data, check=add_done, doorbell="posted")
            else:
                key = live.pop(rng.randrange(len(live)))
                deleted.append(key)
                command = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, key),
                                                    doorbell="posted")
            command.key = key
            updates.append(command)
        return updates, failed, deleted

    async def lookups(self, env, keys, block_keys):
        for port in range(m.PORTS):
            sent = ([SentFrame(port, ipv4_frame(key, port)) for key in keys]
                    + [key_frame(key, port) for key in block_keys])
            await env.rx[port].send_paced(sent, env, rate=0.5)
        await env.drain(100000)


@pyuvm.test(skip=not LONG)
class SearchChurnRecords(SearchChurn):
    """SearchChurn with a NetFlow record on every rule, all-miss traffic at line rate on both
    ports (each frame a flow of its own with its own record) and 115-cycle DRAM. After a
    fence and a flush every record the traffic updated must equal the model in DRAM."""

    records = True
    hash_bits = HASH_BITS


class SeededSearchChurn(SearchChurn):
    """The long run of SearchChurn on a seed of its own, at 34,816 rules with random keys and
    no closed slot tuple for 10,000 cycles."""

    cycles = int(LONG_CYCLES)
    hash_bits = HASH_BITS
    closed_stash = 0


@pyuvm.test(skip=not LONG)
class SearchChurnSeed20262227(SeededSearchChurn):
    seed = 20262227


@pyuvm.test(skip=not LONG)
class SearchChurnSeed20263227(SeededSearchChurn):
    seed = 20263227


@pyuvm.test(skip=not LONG)
class SearchChurnSeed20264227(SeededSearchChurn):
    seed = 20264227


@pyuvm.test(skip=not LONG)
class SearchChurnSeed20265227(SeededSearchChurn):
    seed = 20265227

# =============================================================================
# 3. Add into a stash entry freed by a delete
# =============================================================================


class ClosedBlock:
    """Four rules on one slot tuple, one in each way, and the stash filled with rules of the
    same tuple. No rule of the block or the stash can move, so an add of another key of the
    tuple finds no slot and no path, and a stash move never finds a way out."""

    def __init__(self, solver, pool):
        self.solver = solver
        self.slots = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
        self.group = closed_group(solver, self.slots)
        self.given = set(self.group)
        self.stash = [self.key() for _ in range(m.STASH_ENTRIES)]

    def key(self):
        while True:
            key = self.solver.key(self.slots)
            if key not in self.given:
                self.given.add(key)
                return key

    async def fill(self, env, action, stash=True):
        keys = self.group + (self.stash if stash else [])
        places = []
        for key in keys:
            command = await env.add_exact(key, action)
            places.append(command.completion["time"])
        expected = list(range(m.EXACT_WAYS + (m.STASH_ENTRIES if stash else 0)))
        if places != expected:
            raise CheckFailure(f"block {self.slots}: adds took places {places}, planned {expected}")


@pyuvm.test()
class StashDeleteAdd(NfmBaseTest):
    """A closed block with the stash full of its rules, and rounds of a delete of one stash
    rule followed 0 to 24 cycles later by an add of another key of the block. The add
    moves nothing, so its bound is 64 cycles from fetch. Taken in ring order it is placed in
    the freed entry. The two name different rules, so the add may also take effect first
    and fail, in which case the delete must complete after it (section 13.9)."""

    delays = (0, 1, 2, 3, 4, 6, 8, 10, 12, 16, 20, 24)

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 2)
        whole = delivery_action(m.ACT_WHOLE, DEFAULT_CHANNEL).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: whole & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: whole >> 32})
        await env.wait_exact_clear()
        host_read_latency(env, random.Random(SEED + 102))
        action = delivery_action(m.ACT_TRIM, 4, trim_len=16)
        block = ClosedBlock(SlotSolver(rng), SlotPool(rng))
        await block.fill(env, action)
        holders = list(block.stash)
        removed = []

        # Delete, then add after a delay, one round per delay
        lines = []
        for number, delay in enumerate(self.delays):
            entry = (3 * number) % m.STASH_ENTRIES
            old, new = holders[entry], block.key()
            if delay == 0:
                delete = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, old), doorbell=False)
            else:
                delete = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, old),
                                                   doorbell="posted")
                await ClockCycles(env.dut.clk, delay)
            add = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, new, action), doorbell="posted")
            await env.commands.wait(delete)
            await env.commands.wait(add)
            removed.append(old)
            status, info = add.completion["flags"], add.completion["time"]
            if status == m.DONE:
                env.check((info & 0xF, add.moves) == (4 + entry, 0),
                          f"delay {delay}: add placed with info {info:#x}, the freed entry is {entry}")
                env.check(delete.completed < add.completed,
                          f"delay {delay}: add placed in the freed entry completed before the delete")
                holders[entry] = new
                outcome = "placed"
            elif status == m.INSERT_FAIL:
                env.check(add.completed < delete.completed,
                          f"delay {delay}: add failed, but the delete that freed the entry completed first")
                env.cover("stash_delete_add.add_first")
                refill = await env.add_exact(block.key(), action)
                env.check(refill.completion["time"] == 4 + entry,
                          f"delay {delay}: refill of entry {entry} took place {refill.completion['time']:#x}")
                removed.append(new)
                holders[entry] = m.FlowKey.from_command(refill.data)
                outcome = "failed"
            else:
                env.fail(f"delay {delay}: add completed with status {status}")
                outcome = f"status {status}"
            lines.append(f"  delay {delay:2d}: entry {entry}, fetched {add.fetched - delete.fetched} cycles "
                         f"after the delete, add {outcome}, latency delete {delete.latency} add {add.latency}")
            await ClockCycles(env.dut.clk, 64)

        # Final table through lookups
        probes = block.group + holders + removed
        for port in range(m.PORTS):
            await env.rx[port].send_paced([key_frame(key, port) for key in probes], env, rate=0.5)
        await env.drain()
        await env.finish()
        report(env, [f"stash delete then add, block {block.slots}:"] + lines)

# =============================================================================
# 4. Failed adds on closed blocks in ten places
# =============================================================================


@pyuvm.test()
class InsertFailPlaces(NfmBaseTest):
    """Ten closed blocks on random slot tuples. For each, the stash is emptied and filled with
    rules of that block, and an add of another key of the block has no slot, path or stash
    entry. It must complete with insertion failed and info 0 within 64 cycles of its fetch."""

    places = 10

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 3)
        whole = delivery_action(m.ACT_WHOLE, DEFAULT_CHANNEL).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: whole & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: whole >> 32})
        await env.wait_exact_clear()
        host_read_latency(env, random.Random(SEED + 103))
        action = delivery_action(m.ACT_TRIM, 5, trim_len=24)
        solver, pool = SlotSolver(rng), SlotPool(rng)
        blocks, failures, lines = [], [], []
        stash = []
        for place in range(self.places):
            block = ClosedBlock(solver, pool)
            blocks.append(block)
            await block.fill(env, action, stash=False)
            for key in stash:
                await env.commands.run(m.exact_command(m.OP_EXACT_DELETE, 0, key))
            for entry, key in enumerate(block.stash):
                command = await env.add_exact(key, action)
                env.check(command.completion["time"] == 4 + entry,
                          f"block {place}: stash rule {entry} took place {command.completion['time']:#x}")
            stash = block.stash
            failed = block.key()
            command = await env.add_exact(failed, action)
            env.check(command.expected.status == m.INSERT_FAIL, f"model gives status {command.expected.status}")
            env.check((command.completion["flags"], command.completion["time"]) == (m.INSERT_FAIL, 0),
                      f"block {place}: add with no slot, path or stash entry completed with status "
                      f"{command.completion['flags']} info {command.completion['time']:#x}")
            failures.append(failed)
            lines.append(f"  block {place} on slots {block.slots}: insertion failed after {command.latency} cycles")

        # Final table through lookups
        probes = [block.group[place % m.EXACT_WAYS] for place, block in enumerate(blocks)]
        probes += stash[:2] + blocks[0].stash[:2] + failures
        for port in range(m.PORTS):
            await env.rx[port].send_paced([key_frame(key, port) for key in probes], env, rate=0.5)
        await env.drain()
        counters = await env.finish()
        env.check(counters[m.CNT_INSERT_FAIL] == self.places, f"INSERT_FAIL {counters[m.CNT_INSERT_FAIL]}")
        report(env, ["failed adds on closed blocks:"] + lines)

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", [name for name in cocotb_tests("test_nfm_search_latency")
                                          if name not in LONG_ONLY])
    def test_nfm_search_latency(testcase):
        run_module("test_nfm_search_latency", testcase=testcase)

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the long runs")
    def test_nfm_search_churn_long():
        run_module("test_nfm_search_latency", {"NFM_TARGET_CYCLES": LONG_CYCLES, "NFM_TABLE_RULES": LONG_RULES,
                                               "NFM_REGION_HASH_BITS": str(HASH_BITS), "NFM_CLOSED_STASH": "0"},
                   testcase=["SearchChurn"])

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the long runs")
    @pytest.mark.parametrize("testcase", [f"SearchChurnSeed{seed}" for seed in CHURN_SEEDS])
    def test_nfm_search_churn_seeds(testcase):
        run_module("test_nfm_search_latency", testcase=[testcase])

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the long runs")
    def test_nfm_search_churn_records_long():
        run_module("test_nfm_search_latency", {"NFM_TARGET_CYCLES": RECORD_CYCLES, "NFM_TABLE_RULES": LONG_RULES,
                                               "NFM_CLOSED_STASH": "0"},
                   testcase=["SearchChurnRecords"])
