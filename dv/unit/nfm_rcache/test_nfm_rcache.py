# =============================================================================
# test_nfm_rcache.py : record cache and record execution tests
# =============================================================================

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

from rcache_env import (  # noqa: E402
    CNT_CACHE_MISS, DRAM_LATENCY, RECORDS, SETS, TRACKERS, WAYS, CheckFailure, Env, make_op)
from rcache_model import (  # noqa: E402
    ROP_EXPORT,
    ROP_EXPORT_RESET,
    ROP_FENCE,
    ROP_INVALIDATE,
    ROP_TIMEOUT,
    ROP_UPDATE,
    REASON_ACTIVE,
    REASON_INACTIVE,
)

REPO = Path(__file__).resolve().parents[3]
LONG = os.environ.get("NFM_LONG", "0") == "1"
SEED = 20261230
RATE = 0.5176


# =============================================================================
# Stimulus
# =============================================================================

class Flows:
    """Per-record rule (instruction and channel) and a packet clock."""

    def __init__(self, rng):
        self.rng = rng
        self.rules = {}
        self.stamp = 5_000

    def rule(self, index):
        if index not in self.rules:
            self.rules[index] = (self.rng.randrange(4), self.rng.randrange(16))
        return self.rules[index]

    def update(self, index):
        instr, channel = self.rule(index)
        self.stamp += self.rng.choice((0, 1, 7, 300, 5_000_000_000))
        stamp = self.stamp if self.rng.random() > 0.05 else self.stamp - 400
        return make_op(ROP_UPDATE, index, instr, channel, self.rng.randint(60, 9000), stamp,
                       self.rng.randrange(256))


async def offer_packets(env, ops, rate=1.0):
    """Offer packet updates at a rate, each waiting for the one before."""
    credit = 0.0
    pending = list(ops)
    while pending:
        credit += rate
        while credit >= 1.0 and pending:
            env.packets.append(pending.pop(0))
            credit -= 1.0
        await env.step()


def one_set(set_index, count, first=0):
    return [set_index + SETS * (first + k) for k in range(count)]


async def finish(env):
    await env.flush()
    env.check_records()
    env.check_exports()
    env.check_counters()
    if env.fences != env.fences_expected:
        raise CheckFailure(f"fences passed {env.fences}, expected {env.fences_expected}")


# =============================================================================
# Hits, misses, write-backs and commands
# =============================================================================

@cocotb.test()
async def test_hits_misses_evictions(dut):
    env = Env(dut, SEED + 1)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.ar_ready_rate = 0.7
    env.dram.aw_ready_rate = 0.6
    env.dram.w_ready_rate = 0.6
    records = one_set(5, 12) + one_set(6, 10) + [rng.randrange(RECORDS) for _ in range(30)]
    ops = [flows.update(rng.choice(records)) for _ in range(700)]
    ops.insert(300, make_op(ROP_FENCE, 0))
    await offer_packets(env, ops, rate=0.6)

    # Record commands on cached and uncached records
    for index in rng.sample(records, 20):
        kind = rng.choice((ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE))
        env.commands.append(make_op(kind, index, slot=rng.randrange(4)))
    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(200)], rate=0.5)
    await finish(env)
    if env.counters.get(60, 0) == 0 or env.counters.get(61, 0) == 0:
        raise CheckFailure(f"traffic missed hits or misses: {env.counters}")


@cocotb.test()
async def test_invalidate_without_fetch(dut):
    env = Env(dut, SEED + 2)
    await env.start(20_000)
    rng = env.rng
    flows = Flows(rng)
    records = [rng.randrange(RECORDS) for _ in range(40)]
    for index in records:
        env.commands.append(make_op(ROP_INVALIDATE, index, slot=1))
    await env.settle(50)
    if env.dram.reads_issued:
        raise CheckFailure(f"invalidate read DRAM {env.dram.reads_issued} times")
    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(300)], rate=0.8)
    await finish(env)
    if env.dram.reads_issued:
        raise CheckFailure("update after invalidate read DRAM")


# =============================================================================
# Chains, forwarding and held operations
# =============================================================================

@cocotb.test()
async def test_back_to_back_one_record(dut):
    env = Env(dut, SEED + 3)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    hot = [rng.randrange(RECORDS) for _ in range(3)]
    cold = [rng.randrange(RECORDS) for _ in range(400)]
    ops = []
    for k in range(1500):
        if k % 3 == 2:
            ops.append(flows.update(cold[k // 3 % len(cold)]))
        else:
            ops.append(flows.update(hot[0] if rng.random() < 0.8 else rng.choice(hot)))
        if rng.random() < 0.01:
            flows.rules[hot[0]] = (rng.randrange(4), rng.randrange(16))

    # Commands and checks reach the arbiter through its age limit
    for k in range(40):
        kind = (ROP_EXPORT, ROP_EXPORT_RESET)[k % 2]
        env.commands.append(make_op(kind, rng.choice(hot), slot=k % 4))
        env.checks.append(make_op(ROP_TIMEOUT, rng.choice(hot + cold)))
    await offer_packets(env, ops, rate=1.0)
    await finish(env)
    if len(env.model.exports.get(hot[0], [])) < 5:
        raise CheckFailure("too few exports of the hot record")


@cocotb.test()
async def test_held_hit_stale_data(dut):
    """Hits on a hot line are held behind a replay while its older update writes."""
    env = Env(dut, SEED + 16)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    hot = rng.randrange(RECORDS)
    await offer_packets(env, [flows.update(hot)], rate=1.0)
    await env.settle(150)
    snooped = 0
    for offset in range(100, 130, 3):
        cold = rng.randrange(RECORDS)
        ops = [flows.update(cold) for _ in range(30)]
        await offer_packets(env, ops, rate=1.0)
        await env.run(offset - 30)
        for _ in range(40):
            env.packets.append(flows.update(hot))
            await env.step()
            held = int(dut.u_data.t3_valid_q.value) and not int(dut.u_data.t3_advance.value)
            snooped += int(held and int(dut.u_data.t3_snoop.value))
        await env.settle(150)
    dut._log.info(f"held hits replaced by a newer write in {snooped} cycles")
    if not snooped:
        raise CheckFailure("no held hit met a write of its line")
    await finish(env)


@cocotb.test()
async def test_victim_read_behind_replay(dut):
    """Export-and-resets of one cached record hold each other in E0, so a dirty
    victim read queued behind them in the data stage comes after the fill of
    its miss from a DRAM that answers at once, and the fill waits for it."""
    env = Env(dut, SEED + 19)
    env.dram.read_latency = 1
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    hot = 1023
    dirty_sets = range(512, 528)
    await offer_packets(env, [flows.update(s + SETS * k) for s in dirty_sets for k in range(8)]
                        + [flows.update(hot)], rate=1.0)
    await env.settle(150)
    held = 0
    for round_index, dirty_set in enumerate(dirty_sets):
        for _ in range(6):
            env.commands.append(make_op(ROP_EXPORT_RESET, hot, slot=rng.randrange(4)))
        for _ in range(2 + round_index % 6):
            await env.step()
        env.packets.append(flows.update(dirty_set + SETS * 8))
        for _ in range(40):
            await env.step()
            if int(dut.u_track.current_valid_q.value):
                current = int(dut.u_track.current_q.value)
                waiting = int(dut.u_track.victim_pending_q.value) >> current & 1
                started = int(dut.u_track.started_q.value) >> current & 1
                held += int(waiting and not started)
        await env.settle(40)
    dut._log.info(f"replay waited for a victim read in {held} cycles")
    if not held:
        raise CheckFailure("no fill waited for its victim read")
    await finish(env)


@cocotb.test()
async def test_invalidate_victim_behind_replay(dut):
    """An invalidate whose dirty victim is read while a long replay holds it."""
    env = Env(dut, SEED + 20)
    await env.start(30_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.b_latency = (150, 250)
    held_rounds = 0
    rounds = ((300, 90, 1.0), (301, 60, 0.3), (302, 120, 1.0), (303, 40, 0.5))
    for round_index, (set_index, chain, write_ready) in enumerate(rounds):
        # Every way of the set dirty, so that any victim is written back
        await offer_packets(env, [flows.update(index) for index in one_set(set_index, 8)])
        await env.settle(150)
        env.dram.aw_ready_rate = env.dram.w_ready_rate = write_ready

        # A chain on one cold record, whose replay owns nfm_exec once the fill is back
        hot = 700 + round_index + SETS * rng.randrange(1, RECORDS // SETS)
        env.packets.extend(flows.update(hot) for _ in range(chain))
        held = False
        for cycle in range(DRAM_LATENCY + chain + 40):
            if cycle == DRAM_LATENCY + 10:
                env.commands.append(make_op(ROP_INVALIDATE, set_index + SETS * 8,
                                            slot=round_index % 4))
            await env.step()
            held |= bool(int(dut.data_wb_valid.value) and not int(dut.u_data.t3_advance.value))
        held_rounds += held
        await env.settle(300)
        env.dram.aw_ready_rate = env.dram.w_ready_rate = 1.0
    dut._log.info(f"dirty victim read by a held invalidate in {held_rounds} rounds")
    if not held_rounds:
        raise CheckFailure("no invalidate was held with its dirty victim")
    await finish(env)


@cocotb.test()
async def test_export_reset_races_chain(dut):
    env = Env(dut, SEED + 4)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    records = [rng.randrange(RECORDS) for _ in range(12)]
    for round_index in range(60):
        index = rng.choice(records)
        for _ in range(rng.randint(1, 4)):
            env.packets.append(flows.update(index))
        await env.run(rng.randint(4, 8))

        # The command lands between updates of the record, in its chain on a miss
        kind = ROP_EXPORT_RESET if round_index % 3 else rng.choice((ROP_EXPORT, ROP_INVALIDATE))
        env.commands.append(make_op(kind, index, slot=round_index % 4))
        await env.step()
        for _ in range(rng.randint(1, 4)):
            env.packets.append(flows.update(index))
        if rng.random() < 0.3:
            env.packets.append(flows.update(rng.randrange(RECORDS)))
        await env.run(rng.randint(0, 30))
    await finish(env)
    exported = sum(len(v) for v in env.model.exports.values())
    if exported < 20:
        raise CheckFailure(f"only {exported} exports happened")


@cocotb.test()
async def test_chain_end_race(dut):
    """Updates keep arriving while the replay catches up with the chain."""
    env = Env(dut, SEED + 13)
    await env.start(60_000)
    rng = env.rng
    flows = Flows(rng)
    for rate in (0.3, 0.5, 0.6, 0.45, 0.7, 1.0):
        hot = rng.randrange(RECORDS)
        ops = [flows.update(hot if rng.random() < 0.9 else rng.randrange(RECORDS))
               for _ in range(int(400 * rate))]
        await offer_packets(env, ops, rate=rate)
    await finish(env)


@cocotb.test()
async def test_counter_edges(dut):
    """Records from DRAM with counters at their carry and saturation points."""
    rng = random.Random(SEED + 14)
    presets = {}

    def preset(index):
        if index in presets:
            return presets[index]
        return rng.randbytes(64)

    edge_values = (0xFFFF_FFFF, 0xFFFF_FFFE, 0x1_0000_0000, 0x1_FFFF_FFFF, 0x1_0000_0002, 0, 3)
    records = []
    for k in range(64):
        index = 4096 + 17 * k
        instr = k % 4
        rec = bytearray(64)
        rec[0], rec[1] = instr + 1, k % 16
        put = lambda off, size, value: rec.__setitem__(  # noqa: E731
            slice(off, off + size), (value % (1 << 8 * size)).to_bytes(size, "little"))
        put(8, 8, rng.choice((0, 1, 0xFFFF_FFFF_0000_0000)))
        put(16, 8, rng.choice((0x1_0000_0000, 0xFFFF_FFFF, 50_000, 1 << 40)))
        if instr == 3:
            put(2, 2, rng.choice((0, 1, 9, 10, 11, 0xFFFE, 0xFFFF)))
        else:
            put(24, 8, rng.choice(edge_values))
        put(32, 8, rng.choice(edge_values))
        for counter in range(8):
            if instr == 2:
                put(32 + 4 * counter, 4, rng.choice((0xFFFF_FFFF, 0xFFFF_FFFE, 7)))
        presets[index] = bytes(rec)
        records.append((index, instr, k % 16))

    env = Env(dut, SEED + 14, initial=preset)
    await env.start(30_000)
    ops = []
    stamp = 0xFFFF_FF00
    for _ in range(4):
        for index, instr, channel in records:
            stamp += rng.choice((1, 0x1_0000_0000, 255))
            ops.append(make_op(ROP_UPDATE, index, instr, channel, rng.choice((60, 16383)),
                               stamp, rng.randrange(256)))
        rng.shuffle(ops)
    await offer_packets(env, ops, rate=1.0)
    await finish(env)


# =============================================================================
# Full sets and all trackers busy
# =============================================================================

@cocotb.test()
async def test_full_set(dut):
    env = Env(dut, SEED + 5)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    records = one_set(77, 14)
    ops = []
    for _ in range(10):
        order = list(records)
        rng.shuffle(order)
        ops += [flows.update(index) for index in order]
    ops += [flows.update(rng.randrange(RECORDS)) for _ in range(50)]
    await offer_packets(env, ops, rate=1.0)
    await finish(env)


def parked_count(dut):
    try:
        return bin(int(dut.u_tag.u_park.valid_q.value)).count("1")
    except AttributeError:
        return 0


@cocotb.test()
async def test_stalled_set_passed(dut):
    """Misses on a set that stays full, or on records whose write-back waits
    for its B response, are parked while traffic on other sets runs on."""
    env = Env(dut, SEED + 22)
    await env.start(80_000)
    rng = env.rng
    flows = Flows(rng)
    hot_set = 123 % SETS
    others = [s for s in range(SETS) if s != hot_set]

    def spread(count):
        return [flows.update(rng.choice(others) + SETS * rng.randrange(RECORDS // SETS))
                for _ in range(count)]

    async def traffic_with(hot_ops, cycles):
        parked = 0
        pending = spread(int(cycles * RATE))
        for position, op in zip(sorted(rng.sample(range(len(pending)), len(hot_ops))),
                                hot_ops):
            pending.insert(position, op)
        start = env.backpressure
        credit = 0.0
        while pending:
            credit += RATE
            while credit >= 1.0 and pending:
                env.packets.append(pending.pop(0))
                credit -= 1.0
            await env.step()
            parked = max(parked, parked_count(dut))
        return env.backpressure - start, parked

    # Write-backs of every way of the set wait 2,000 cycles for B
    first = one_set(hot_set, WAYS)
    await offer_packets(env, [flows.update(index) for index in first], rate=1.0)
    await env.settle()
    env.dram.b_latency = (2000, 2400)
    await offer_packets(env, [flows.update(index) for index in one_set(hot_set, WAYS, WAYS)],
                        rate=1.0)
    await env.run(200)
    env.dram.b_latency = (1, 40)
    hot = [flows.update(first[k % 3]) for k in range(7)]
    pushed, parked = await traffic_with(hot, 1500)
    dut._log.info(f"write-back wait: {parked} misses parked, backpressure {pushed} cycles")
    if not parked or pushed:
        raise CheckFailure(f"{parked} parked, record FIFO pushed back {pushed} cycles")
    await env.settle()

    # Every way of the set kept by a flush whose B responses wait, with the
    # rest of the cache clean so that the write-back buffer keeps room
    await env.flush()
    await offer_packets(env, [flows.update(index) for index in first], rate=1.0)
    await env.settle()
    env.dram.b_latency = (2000, 2400)
    env.flush_request = True
    await env.run(1100)
    env.dram.b_latency = (1, 40)
    hot = [flows.update(index) for index in one_set(hot_set, 5, 3 * WAYS)]
    pushed, parked = await traffic_with(hot, 700)
    dut._log.info(f"full set: {parked} misses parked, backpressure {pushed} cycles")
    if not parked or pushed:
        raise CheckFailure(f"{parked} parked, record FIFO pushed back {pushed} cycles")
    while int(dut.rcache_csr_flush_busy.value):
        await env.step()
    await finish(env)


# Tag stage decisions, with the record field of the T1 operation
ACTION_HIT = 1
ACTION_JOIN = 2
ACTION_MISS = 3
ACTION_PARK = 6
T1_RECORD_LSB = 96


@cocotb.test()
async def test_one_set_mixed(dut):
    """Hits, misses, chain joins and parks on one set from operations offered
    in consecutive cycles. The ways left to the misses are counted out in
    advance, so the decision for each operation is known."""
    env = Env(dut, SEED + 31)
    await env.start(40_000)
    flows = Flows(env.rng)
    set_index = 9 % SETS
    hot, parked, first_miss, second_miss = one_set(set_index, 4, first=1)
    fillers = one_set(set_index, WAYS - 1, first=10)
    holders = one_set(set_index, WAYS - 2, first=20)

    # The set holds the hot record and the fillers
    await offer_packets(env, [flows.update(index) for index in [hot] + fillers])
    await env.settle()

    # Misses on the holders take all ways but the hot record's and one
    # filler's, and keep them for a DRAM round trip. The hot record is hit
    # before each, so that it is never the victim.
    setup = []
    for index in holders:
        setup += [flows.update(hot), flows.update(index)]
    sequence = [(hot, ACTION_HIT), (first_miss, ACTION_MISS), (first_miss, ACTION_JOIN),
                (parked, ACTION_PARK), (hot, ACTION_HIT), (second_miss, ACTION_PARK),
                (first_miss, ACTION_JOIN), (parked, ACTION_PARK), (hot, ACTION_HIT)]
    env.packets.extend(setup + [flows.update(index) for index, _ in sequence])

    decisions = []
    while len(decisions) < len(setup) + len(sequence):
        await env.step()
        if int(dut.u_tag.t1_valid_q.value) and not int(dut.u_tag.t1_retry_q.value):
            record = int(dut.u_tag.t1_op_q.value) >> T1_RECORD_LSB & ((1 << 20) - 1)
            decisions.append((record, int(dut.u_tag.action.value), env.cycle))
    decisions = decisions[len(setup):]
    seen = [(record, action) for record, action, _ in decisions]
    if seen != sequence:
        raise CheckFailure(f"decisions {seen}, expected {sequence}")
    # Nothing is parked before the fourth, so the first four take one cycle each
    span = decisions[3][2] - decisions[0][2] + 1
    if span != 4:
        raise CheckFailure(f"hit, miss, join and park took {span} cycles")
    dut._log.info(f"{len(sequence)} decisions on set {set_index} in "
                  f"{decisions[-1][2] - decisions[0][2] + 1} cycles")
    await finish(env)


@cocotb.test()
async def test_prompt_dram_response(dut):
    """With a DRAM that answers within three cycles, the checker's arrival
    bound is live for every operation, through misses, evictions and chains."""
    env = Env(dut, SEED + 32)
    env.dram.read_latency = 1
    env.dram.b_latency = (1, 1)
    await env.start(20_000)
    rng = env.rng
    flows = Flows(rng)
    records = (one_set(3, WAYS + 2) + one_set(4, 3)
               + [rng.randrange(RECORDS) for _ in range(6)])
    ops = [flows.update(rng.choice(records)) for _ in range(300)]

    # The checker watches one operation at a time; count those that arrive
    watched = 0

    async def count_watched():
        nonlocal watched
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            watched += int(dut.checker_i.watch_arrive.value)

    counter = cocotb.start_soon(count_watched())
    await offer_packets(env, ops, rate=0.25)
    await env.settle()
    counter.cancel()
    if int(dut.checker_i.dram_late_q.value):
        raise CheckFailure("DRAM answered late, so the arrival bound was not checked")
    if watched < 50:
        raise CheckFailure(f"the checker saw only {watched} watched operations arrive")
    dut._log.info(f"{watched} watched operations arrived within the bound")
    await finish(env)


# =============================================================================
# Arrival bound
# =============================================================================

def arrival_bound(trackers, park, answer, retries=2, replay_turn=6, data_turn=9):
    """The arrival bound of the microarchitecture, from the arbiter's take to
    nfm_exec, for a DRAM that answers within *answer* cycles."""
    hit = 3 + 3 * data_turn + replay_turn
    drain = trackers * 2 * trackers * (8 + replay_turn)
    miss = 2 + max(trackers + answer + 2, 3 * data_turn) + drain
    hold = max(miss, hit, trackers + answer + 4)
    round_ = hold + 2 + 3 * park
    return 2 + (retries + 1) * round_ + round_ + miss + (park - 1) * round_


# Line field of an operation toward nfm_exec, at its full width at every size
LINE_BITS = 13


class ArrivalWatch:
    """Times every operation from the arbiter's take to nfm_exec, and the
    longest DRAM answer, from the ports and the arbiter handshake."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.taken = {}
        self.longest = 0
        self.longest_record = None
        self.arrived = 0
        self.answer = 0
        self.reads = {}
        self.writes = {}
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        d = self.dut
        while True:
            # Sampled after the testbench drives the cycle's inputs, because a
            # command or check valid reaches the arbiter output without a flop
            await FallingEdge(d.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if int(d.arb_tag_valid.value) and int(d.tag_arb_ready.value):
                op = int(d.arb_tag_op.value)
                if not op >> 1 & 1:
                    record = op >> T1_RECORD_LSB & ((1 << 20) - 1)
                    self.taken.setdefault(record, deque()).append(cycle)
            for valid, ready, port in ((d.track_exec_valid, d.exec_track_ready, d.track_exec_op),
                                       (d.data_exec_valid, d.exec_data_ready, d.data_exec_op)):
                if int(valid.value) and int(ready.value):
                    record = int(port.value) >> (LINE_BITS + T1_RECORD_LSB) & ((1 << 20) - 1)
                    start = self.taken[record].popleft()
                    self.arrived += 1
                    if cycle - start > self.longest:
                        self.longest = cycle - start
                        self.longest_record = record
            if int(d.m_dram_arvalid.value) and int(d.m_dram_arready.value):
                self.reads[int(d.m_dram_arid.value)] = cycle
            if int(d.m_dram_rvalid.value) and int(d.m_dram_rready.value):
                start = self.reads.pop(int(d.m_dram_rid.value), cycle)
                self.answer = max(self.answer, cycle - start)
            if int(d.m_dram_awvalid.value) and int(d.m_dram_awready.value):
                self.writes[int(d.m_dram_awid.value)] = cycle
            if int(d.m_dram_bvalid.value) and int(d.m_dram_bready.value):
                start = self.writes.pop(int(d.m_dram_bid.value), cycle)
                self.answer = max(self.answer, cycle - start)

    def check(self, name):
        self.task.cancel()
        park = 8 if TRACKERS < 16 else 16
        bound = arrival_bound(TRACKERS, park, self.answer)
        self.dut._log.info(f"{name}: longest arrival {self.longest} cycles (record "
                           f"{self.longest_record}), {self.arrived} operations, bound {bound} "
                           f"for a DRAM answer of {self.answer} cycles")
        if any(self.taken.values()):
            raise CheckFailure(f"{name}: operations taken but never at nfm_exec")
        if self.longest > bound:
            raise CheckFailure(f"{name}: arrival of {self.longest} cycles above the bound {bound}")


@cocotb.test()
async def test_hot_chain_beside_waiting_fill(dut):
    """A hot record's chain is joined in every cycle while another tracker's
    fill has returned and waits for the replay port."""
    env = Env(dut, SEED + 40)
    env.dram.read_latency = 20
    env.dram.b_latency = (1, 20)
    await env.start(40_000)
    watch = ArrivalWatch(dut, env)
    rng = env.rng
    flows = Flows(rng)
    hot = 3 + SETS * 5
    other = 7 + SETS * 9
    ops = [flows.update(hot), flows.update(other)] + [flows.update(hot) for _ in range(1500)]

    # Cycles in which a returned fill waits behind the chain being served
    waited = 0

    async def count_waits():
        nonlocal waited
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            waited += int(dut.u_track.current_valid_q.value) & int(dut.u_track.ready_pop_valid.value)

    counter = cocotb.start_soon(count_waits())
    await offer_packets(env, ops, rate=1.0)
    await env.settle()
    counter.cancel()
    dut._log.info(f"a returned fill waited behind a served chain in {waited} cycles")
    if not waited:
        raise CheckFailure("no returned fill waited behind the chain being served")
    watch.check("hot chain")
    await finish(env)


@cocotb.test()
async def test_hot_set_miss_waits(dut):
    """Hits on the records of a full set keep every way in flight while a miss
    on the same set waits for a way. The small build, with four ways, reaches
    the claim of the set."""
    env = Env(dut, SEED + 41)
    env.dram.read_latency = 20
    env.dram.b_latency = (1, 20)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    hot = one_set(11, WAYS)
    await offer_packets(env, [flows.update(index) for index in hot], rate=1.0)
    await env.settle()
    watch = ArrivalWatch(dut, env)
    newcomer = one_set(11, 1, first=WAYS)[0]
    ops = [flows.update(hot[k % WAYS]) for k in range(40)] + [flows.update(newcomer)]
    ops += [flows.update(hot[k % WAYS]) for k in range(2000)]

    # Cycles in which a parked miss holds its set
    claimed = 0

    async def count_claims():
        nonlocal claimed
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            claimed += int(int(dut.u_tag.park_claim.value) != 0)

    counter = cocotb.start_soon(count_claims())
    await offer_packets(env, ops, rate=1.0)
    await env.settle()
    counter.cancel()
    dut._log.info(f"a parked miss held its set in {claimed} cycles")
    # One hit per cycle keeps at most about seven ways in flight, so only a
    # build with few ways reaches the claim
    if WAYS <= 4 and not claimed:
        raise CheckFailure("no parked miss claimed its set")
    watch.check("hot set")
    await finish(env)


@cocotb.test()
async def test_all_miss_beside_commands(dut):
    """Updates that all miss, offered at random at a mean of the all-miss line
    rate, beside a command export every 97 cycles and a timeout check every
    131 on other records that miss. This is close to what the trackers can
    serve, so misses that find every tracker busy park, and some wait
    thousands of cycles."""
    env = Env(dut, SEED + 43)
    await env.start(120_000)
    rng = env.rng
    flows = Flows(rng)
    watch = ArrivalWatch(dut, env)
    count = 12_000
    records = rng.sample(range(SETS * WAYS, RECORDS), count + count // 10)
    others = records[count:]
    pending = deque(flows.update(index) for index in records[:count])
    parked = 0
    tick = 0
    while pending:
        if rng.random() < RATE:
            env.packets.append(pending.popleft())
        if tick % 97 == 0 and len(pending) < count:
            env.commands.append(make_op(ROP_EXPORT, others.pop(), slot=tick // 97 % 4))
        if tick % 131 == 0 and len(pending) < count:
            env.checks.append(make_op(ROP_TIMEOUT, others.pop()))
        tick += 1
        await env.step()
        parked = max(parked, parked_count(dut))
    await env.settle()
    dut._log.info(f"{count} updates in {tick} cycles, at most {parked} parked, "
                  f"{env.export_count} exports")
    watch.check("all miss beside commands")
    await finish(env)


@cocotb.test()
async def test_dirty_set_slow_writes(dut):
    """Ten records of one set updated in turn while DRAM takes 1,500 to 3,000
    cycles to answer writes, so most accesses miss and evict a dirty record
    that is wanted again soon after."""
    env = Env(dut, SEED + 43)
    await env.start(200_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.b_latency = (1500, 3000)
    records = one_set(17, WAYS + 2)
    ops = [flows.update(records[k % len(records)]) for k in range(20 * len(records))]
    for k in range(0, len(ops), 25):
        env.commands.append(make_op(ROP_EXPORT, records[k % len(records)], slot=1))
    parked = 0

    async def count_parked():
        nonlocal parked
        while True:
            await RisingEdge(dut.clk)
            parked = max(parked, parked_count(dut))

    counter = cocotb.start_soon(count_parked())
    start = env.cycle
    await offer_packets(env, ops, rate=1.0)
    await env.settle()
    counter.cancel()
    dut._log.info(f"{len(ops)} updates in {env.cycle - start} cycles, "
                  f"{env.counters.get(CNT_CACHE_MISS, 0)} misses, "
                  f"{env.dram.writes_issued} write-backs, at most {parked} parked")
    if not parked:
        raise CheckFailure("no miss parked")
    await finish(env)


@cocotb.test()
async def test_all_trackers_busy(dut):
    env = Env(dut, SEED + 6)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    records = [s + SETS * rng.randrange(RECORDS // SETS)
               for s in rng.sample(range(SETS), min(SETS, 200))]
    ops = [flows.update(index) for index in records]
    ops += [flows.update(rng.choice(records)) for _ in range(400)]
    await offer_packets(env, ops, rate=1.0)
    await finish(env)
    if env.dram.max_outstanding_reads != TRACKERS:
        raise CheckFailure(f"at most {env.dram.max_outstanding_reads} reads outstanding")


@cocotb.test()
async def test_writeback_buffer_full(dut):
    """Slow write responses fill the write-back buffer while misses evict."""
    env = Env(dut, SEED + 15)
    await env.start(60_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.b_latency = (300, 700)
    records = [r for k in range(12) for r in range(300 + SETS * k, 364 + SETS * k)]
    ops = [flows.update(index) for index in records + records]
    full_cycles = 0
    pending = list(ops)
    while pending or not env.idle():
        if pending and len(env.packets) < 4:
            env.packets.append(pending.pop(0))
        await env.step()
        full_cycles += int(not int(dut.wb_tag_free_valid.value))
    dut._log.info(f"write-back buffer full for {full_cycles} cycles")
    if not full_cycles:
        raise CheckFailure("write-back buffer never filled")
    await finish(env)


# =============================================================================
# Flush
# =============================================================================

@cocotb.test()
async def test_flush_pending_fills(dut):
    env = Env(dut, SEED + 7)
    await env.start(60_000)
    rng = env.rng
    flows = Flows(rng)
    records = [rng.randrange(RECORDS) for _ in range(300)]
    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(500)], rate=1.0)
    await env.flush()
    env.check_records()
    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(200)], rate=1.0)
    done = env.flush_done
    env.flush_request = True
    await env.step()

    # A second request while the first runs is held and then carried out
    env.flush_request = True
    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(600)], rate=0.5)
    while env.flush_done < done + 2:
        await env.step()
    await finish(env)


@cocotb.test()
async def test_flush_point_exact(dut):
    """Updates accepted before the flush point reach DRAM by its completion,
    both those still waiting for fills and those whose lines are evicted
    while the walk runs."""
    env = Env(dut, SEED + 17)
    await env.start(60_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.b_latency = (300, 500)

    async def flush_with(before, after, delay):
        await env.wait_idle()
        done = env.flush_done
        env.flush_request = True
        await env.step()
        snapshot = {index: bytes(env.model.record(index)) for index in before}
        busy = int(dut.track_tag_valid.value) != 0
        await env.run(delay)
        for op in after:
            env.commands.append(op)
        while env.flush_done == done:
            await env.step()
        for index in before:
            if env.dram.read(index) != snapshot[index]:
                raise CheckFailure(f"record {index} not flushed")
        return busy

    # Misses outstanding at the flush point, in the first sets of the walk
    first = [s + SETS * k for s in range(16) for k in range(2)]
    await offer_packets(env, [flows.update(index) for index in first], rate=1.0)
    if not await flush_with(first, [], 0):
        raise CheckFailure("no miss outstanding at the flush point")

    # Dirty lines of the last sets evicted just before the walk reaches them,
    # by exports that leave their own lines clean
    last = [s + SETS * k for s in range(SETS - 16, SETS) for k in range(8)]
    await offer_packets(env, [flows.update(index) for index in last], rate=1.0)
    await env.settle(150)
    evicting = [make_op(ROP_EXPORT, s + SETS * k, slot=1)
                for s in range(SETS - 16, SETS) for k in range(8, 16)]
    await flush_with(last, evicting, 960)
    await finish(env)


@cocotb.test()
async def test_flush_leaves_clean_lines_unwritten(dut):
    """Misses reach the tag stage right behind the flush step of their full
    set. The clean victims they evict and the clean lines the step passes are
    never written to DRAM."""
    env = Env(dut, SEED + 21)
    await env.start(80_000)
    flows = Flows(env.rng)
    sets = range(64)
    age_limit = 32

    # Full sets made clean by a flush, then one dirty line in each
    full = [index for s in sets for index in one_set(s, WAYS)]
    await offer_packets(env, [flows.update(index) for index in full], rate=1.0)
    await env.flush()
    await offer_packets(env, [flows.update(s) for s in sets], rate=1.0)
    await env.settle(150)
    clean = set(full) - set(sets)

    # Steady hits on a line of the last set keep the FIFO short but never
    # empty, so each step waits for its age limit. Each set gets one miss,
    # sent a few cycles before its step leaves, with the lead swept over the
    # sets so that some misses follow their step through T1 by one cycle.
    filler = SETS - 1 + SETS * 500
    misses = {}
    behind = 0
    done = env.flush_done
    first_write = len(env.dram.written)
    env.flush_request = True
    while env.flush_done == done:
        walking = int(dut.flush_arb_valid.value)
        step_set = int(dut.flush_arb_set.value)
        feeding = walking and step_set < len(sets)
        if feeding and step_set not in misses:
            age = int(dut.u_arb.flush_age_q.value)
            if age >= age_limit - step_set % 12:
                misses[step_set] = step_set + SETS * (300 + step_set)
                env.packets.append(flows.update(misses[step_set]))
        shallow = int(dut.fifo_count.value) <= 1
        if (feeding or not walking) and shallow and not env.packets and env.packet_offer is None:
            env.packets.append(flows.update(filler))
        await env.step()
        if walking and step_set <= len(sets):
            behind += (int(dut.u_tag.t0_same_set.value) & int(dut.u_tag.tag_wb_keep.value)
                       & int(dut.u_tag.t0_valid_q.value) & (1 - int(dut.u_tag.t0_retry_q.value)))
    dut._log.info(f"{behind} of {len(misses)} misses one cycle behind a flush write of their set")
    if not behind:
        raise CheckFailure("no miss reached T0 while a flush write of its set was in T1")

    # The model knows which records changed since their last write-back
    for index in env.dram.written[first_write:]:
        if index in clean:
            raise CheckFailure(f"record {index} written back with no change since its last write")
    await finish(env)


@cocotb.test()
async def test_miss_during_writeback(dut):
    """A record evicted with a slow write response is missed again at once."""
    env = Env(dut, SEED + 18)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.b_latency = (200, 300)
    for round_index in range(6):
        set_index = rng.randrange(SETS)
        victim = set_index + SETS * 100
        others = one_set(set_index, 8, first=200 + 10 * round_index)
        await offer_packets(env, [flows.update(victim)], rate=1.0)
        await env.settle(150)
        await offer_packets(env, [flows.update(index) for index in others], rate=1.0)
        await env.settle(130)
        await offer_packets(env, [flows.update(victim) for _ in range(3)], rate=1.0)
        await env.settle(400)
    await finish(env)


# =============================================================================
# Export credits and timeouts
# =============================================================================

@cocotb.test()
async def test_credit_refusal(dut):
    env = Env(dut, SEED + 8)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    records = [rng.randrange(RECORDS) for _ in range(60)]
    for index in records:
        flows.rules[index] = (rng.randrange(4), rng.choice((3, 4)))
    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(400)], rate=0.7)
    await env.settle()
    env.refuse = {3}
    for index in records:
        env.commands.append(make_op(rng.choice((ROP_EXPORT, ROP_EXPORT_RESET)), index,
                                    slot=rng.randrange(4)))
    await env.settle()
    env.refuse = set()
    for index in records:
        env.commands.append(make_op(ROP_EXPORT_RESET, index, slot=2))
    await finish(env)


def spread_updates(rng, flows, count):
    """Records with one to three packets each, stamped over 200 us."""
    records = [rng.randrange(RECORDS) for _ in range(count)]
    for index in records:
        flows.rules[index] = (rng.randrange(4), rng.choice((1, 2)))
    ops = []
    for index in records:
        flows.stamp = 1_000_000 + rng.randrange(0, 200_000, 1000)
        ops += [flows.update(index) for _ in range(rng.randint(1, 3))]
    return records, ops


async def timeout_passes(env, records, settle):
    """Three timeout passes over the records, the first with channel 2 refusing credit and
    the last with the timeouts off."""
    # A ring fills during the burst, then software drains it
    env.ptp = 1_500_000
    env.inactive = 400_000
    env.active = 20_000
    env.refuse = {2}
    for index in records:
        env.checks.append(make_op(ROP_TIMEOUT, index))
    await settle()
    env.refuse = set()
    env.ptp = 1_900_000
    for index in records:
        env.checks.append(make_op(ROP_TIMEOUT, index))
    await settle()
    env.inactive = 0
    env.active = 0
    for index in records:
        env.checks.append(make_op(ROP_TIMEOUT, index))


@cocotb.test()
async def test_timeouts(dut):
    env = Env(dut, SEED + 9)
    await env.start(60_000)
    rng = env.rng
    flows = Flows(rng)
    records, ops = spread_updates(rng, flows, 80)
    await offer_packets(env, ops, rate=0.7)
    await env.settle()
    await timeout_passes(env, records, env.settle)
    await finish(env)
    if not env.model.retries:
        raise CheckFailure("no timeout check was refused")


@cocotb.test()
async def test_timeout_after_reset(dut):
    """A record reset by an active timeout or by export-and-reset is skipped by
    later timeout checks until it counts a packet again."""
    env = Env(dut, SEED + 21)
    await env.start(60_000)
    rng = env.rng
    records = rng.sample(range(RECORDS), 48)
    by_timeout, by_command = records[:32], records[32:]
    rules = {index: (rng.randrange(4), rng.choice((1, 2))) for index in records}

    def update(index, stamp):
        instr, channel = rules[index]
        return make_op(ROP_UPDATE, index, instr, channel, rng.randint(60, 1500), stamp,
                       rng.randrange(256))

    await offer_packets(env, [update(index, 1_000_000 + 100 * k)
                              for k in range(2) for index in records], rate=0.7)
    await env.settle()

    def exported(reason, group):
        return sum(1 for index in group for entry in env.exports.get(index, [])
                   if entry["reason"] == reason)

    # Active timeout on one group, export-and-reset on the other
    env.ptp = 2_000_000
    env.active = 500_000
    for index in by_timeout:
        env.checks.append(make_op(ROP_TIMEOUT, index))
    for k, index in enumerate(by_command):
        env.commands.append(make_op(ROP_EXPORT_RESET, index, slot=k % 4))
    await env.settle()
    if exported(REASON_ACTIVE, by_timeout) != len(by_timeout):
        raise CheckFailure(f"{exported(REASON_ACTIVE, by_timeout)} active timeout exports")

    # Later passes, with both timeouts enabled, find only reset records
    env.inactive = 100_000
    for ptp in (3_000_000, 4_000_000):
        env.ptp = ptp
        for index in records:
            env.checks.append(make_op(ROP_TIMEOUT, index))
        await env.settle()
    if exported(REASON_INACTIVE, records) or exported(REASON_ACTIVE, records) != len(by_timeout):
        raise CheckFailure("a reset record was exported by a timeout check")

    # A counted packet makes a record eligible again
    counted = by_timeout[::2] + by_command[::2]
    await offer_packets(env, [update(index, 4_100_000) for index in counted], rate=0.7)
    await env.settle()
    env.ptp = 4_300_000
    for index in records:
        env.checks.append(make_op(ROP_TIMEOUT, index))
    await env.settle()
    if exported(REASON_INACTIVE, records) != len(counted):
        raise CheckFailure(f"{exported(REASON_INACTIVE, records)} inactive exports after "
                           f"{len(counted)} records counted a packet")
    await finish(env)


# =============================================================================
# Rate
# =============================================================================

@cocotb.test()
async def test_sweep_full_rate(dut):
    env = Env(dut, SEED + 10, initial=lambda index: bytes(64))
    count = 40_000 if LONG else 12_000
    await env.start(int(count / RATE) + 60_000)
    rng = env.rng
    flows = Flows(rng)
    ops = [flows.update(index) for index in range(count)]
    env.watch_trackers = True
    start = env.cycle
    await offer_packets(env, ops, rate=RATE)
    cycles = env.cycle - start
    dut._log.info(f"sweep of {count} records in {cycles} cycles: FIFO occupancy at most "
                  f"{env.fifo_max}, backpressure {env.backpressure} cycles, "
                  f"{env.dram.max_outstanding_reads} reads outstanding at most, "
                  f"tracker lifetime at most {env.tracker_life_max} cycles")
    if env.backpressure:
        raise CheckFailure(f"record FIFO pushed back for {env.backpressure} cycles")
    if env.tracker_life_max > DRAM_LATENCY + 8:
        raise CheckFailure(f"tracker lived {env.tracker_life_max} cycles")
    await finish(env)


@cocotb.test()
async def test_all_miss_dirty_rate(dut):
    """Every access misses and evicts a dirty line, at the all-miss line rate with a flush
    and command exports a third of the way in, and then in a burst of one per cycle on
    distinct sets."""
    env = Env(dut, SEED + 17, initial=lambda index: bytes(64))
    await env.start(200_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.b_latency = (20, 90)

    # Fill every way of every set with a dirty line
    lines = SETS * WAYS
    await offer_packets(env, [flows.update(index) for index in range(lines)], rate=RATE)
    await env.settle()
    valid = int(dut.u_tag.u_view.valid_q.value)
    dirty = int(dut.u_tag.u_view.dirty_q.value)
    if valid != (1 << lines) - 1 or dirty != valid:
        raise CheckFailure("cache not full of dirty lines before the all-miss traffic")

    # Records never cached before, over 65,536 indices, and 64 more to export
    cycles = 6_000 if LONG else 3_000
    count = int(cycles * RATE)
    records = rng.sample(range(lines, min(RECORDS, 65536)), count + 64)
    exported = records[count:]
    records = records[:count]
    flushes = env.flush_done
    misses = env.counters.get(CNT_CACHE_MISS, 0)
    writes = env.dram.writes_issued
    env.backpressure = 0
    env.fifo_max = 0
    env.watch_trackers = True
    slots_max = 0
    start = env.cycle
    credit = 0.0
    pending = [flows.update(index) for index in records]
    while pending:
        credit += RATE
        while credit >= 1.0 and pending:
            env.packets.append(pending.pop(0))
            credit -= 1.0
        if env.cycle - start == cycles // 3:
            env.flush_request = True
            env.commands.extend(make_op(ROP_EXPORT, index, slot=1) for index in exported)
        await env.step()
        slots_max = max(slots_max, bin(int(dut.wb_tag_valid.value)).count("1"))
    elapsed = env.cycle - start
    await env.settle()
    while env.flush_done == flushes:
        await env.step()
    writebacks = env.dram.writes_issued - writes
    dut._log.info(f"all-miss traffic of {count} operations in {elapsed} cycles with a flush "
                  f"and {len(exported)} exports: backpressure "
                  f"{env.backpressure} cycles, FIFO occupancy at most {env.fifo_max}, "
                  f"{env.dram.max_outstanding_reads} reads outstanding at most, tracker "
                  f"lifetime at most {env.tracker_life_max} cycles, {slots_max} write-back "
                  f"slots in use at most, {writebacks} write-backs")
    if env.backpressure:
        raise CheckFailure(f"record FIFO pushed back for {env.backpressure} cycles")
    if env.tracker_life_max > DRAM_LATENCY + 8:
        raise CheckFailure(f"tracker lived {env.tracker_life_max} cycles")
    looked = count + len(exported)
    if env.counters.get(CNT_CACHE_MISS, 0) - misses != looked:
        raise CheckFailure(f"{env.counters.get(CNT_CACHE_MISS, 0) - misses} misses of {looked}")
    if writebacks < count:
        raise CheckFailure(f"{writebacks} write-backs for {count} dirty victims")

    # Back-to-back misses on distinct sets
    used = set(records) | set(exported)
    burst = []
    for set_index in rng.sample(range(SETS), 48):
        index = set_index + SETS * rng.randrange(WAYS, min(RECORDS, 65536) // SETS)
        while index in used:
            index = set_index + SETS * rng.randrange(WAYS, min(RECORDS, 65536) // SETS)
        burst.append(index)
    misses = env.counters.get(CNT_CACHE_MISS, 0)
    env.fifo_max = 0
    await offer_packets(env, [flows.update(index) for index in burst], rate=1.0)
    await env.settle()
    dut._log.info(f"burst of {len(burst)} misses at one per cycle: FIFO occupancy at most "
                  f"{env.fifo_max}, backpressure {env.backpressure} cycles")
    if env.backpressure or env.fifo_max > 1:
        raise CheckFailure(f"burst not taken at one per cycle: FIFO held {env.fifo_max}")
    if env.counters.get(CNT_CACHE_MISS, 0) - misses != len(burst):
        raise CheckFailure("burst operations did not all miss")
    await finish(env)


# =============================================================================
# Errors and reset
# =============================================================================

@cocotb.test()
async def test_dram_errors(dut):
    # The base makes most record addresses carry into bit 32
    env = Env(dut, SEED + 11, base=0x3_FFF0_0000)
    await env.start(20_000)
    rng = env.rng
    flows = Flows(rng)
    records = [rng.randrange(RECORDS) for _ in range(40)]
    env.dram.read_error = set(records[:5])
    env.dram.write_error = set(records)
    await offer_packets(env, [flows.update(index) for index in records], rate=0.5)
    await finish(env)
    if env.read_errors != 5 or env.write_errors != len(records):
        raise CheckFailure(f"errors read {env.read_errors} write {env.write_errors}")
    if env.counters.get(57, 0) != env.read_errors + env.write_errors:
        raise CheckFailure("DRAM error counter")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = Env(dut, SEED + 12)
    await env.start(40_000)
    rng = env.rng
    flows = Flows(rng)
    records = [rng.randrange(RECORDS) for _ in range(100)]
    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(300)], rate=0.9)
    await env.flush()
    env.check_records()
    for _ in range(3):
        for _ in range(200):
            env.packets.append(flows.update(rng.choice(records)))
        await env.run(rng.randint(50, 250))
        await env.reset(3)
        if int(dut.m_dram_arvalid.value) or int(dut.m_dram_awvalid.value):
            raise CheckFailure("DRAM request in the first cycle after reset")
        env.packets.append(flows.update(rng.choice(records)))
        await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(200)],
                            rate=0.8)
        await env.flush()
        env.check_records()
    await finish(env)


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def rcache_sources():
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_rcache")
        sources.append(str(nfm_runner.RTL / "check" / "nfm_rcache_checker.sv"))
        sources.append(str(nfm_runner.RTL / "check" / "nfm_exec_checker.sv"))
        sources.append(str(nfm_runner.RTL / "check" / "nfm_rcache_order_checker.sv"))
        return sources

    def test_nfm_rcache():
        import nfm_runner

        nfm_runner.run(
            toplevel="nfm_rcache",
            test_module="test_nfm_rcache",
            sources=rcache_sources(),
            test_dir=Path(__file__).resolve().parent,
        )

    # The layout size, on the cases that do not depend on the full geometry
    SMALL_SIZES = {"CACHE_SET_COUNT": 64, "CACHE_WAY_COUNT": 4, "TRACKER_COUNT": 16,
                   "RECORD_COUNT": 65536}
    SMALL_CASES = [
        "test_hits_misses_evictions",
        "test_back_to_back_one_record",
        "test_export_reset_races_chain",
        "test_full_set",
        "test_all_trackers_busy",
        "test_writeback_buffer_full",
        "test_flush_point_exact",
        "test_timeouts",
        "test_timeout_after_reset",
    ]

    def run_small(cases):
        import nfm_runner

        sizes = ",".join(str(SMALL_SIZES[name]) for name in
                         ("CACHE_SET_COUNT", "CACHE_WAY_COUNT", "TRACKER_COUNT", "RECORD_COUNT"))
        nfm_runner.run(
            toplevel="nfm_rcache",
            test_module="test_nfm_rcache",
            sources=rcache_sources(),
            test_dir=Path(__file__).resolve().parent,
            parameters=SMALL_SIZES,
            testcase=cases,
            extra_env={"NFM_RCACHE_SIZES": sizes},
            build_name="nfm_rcache_small",
        )

    def test_nfm_rcache_small():
        run_small(os.environ.get("NFM_TESTCASE") or SMALL_CASES)

    # A second case list on the same build, since the results file is named
    # after the cases it holds
    SMALL_PARK_CASES = ["test_one_set_mixed", "test_prompt_dram_response",
                        "test_hot_set_miss_waits", "test_hot_chain_beside_waiting_fill"]

    def test_nfm_rcache_small_park():
        run_small(SMALL_PARK_CASES)
