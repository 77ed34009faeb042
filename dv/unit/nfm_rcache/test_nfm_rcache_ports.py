# =============================================================================
# test_nfm_rcache_ports.py : record cache tests on the ports only
# =============================================================================

import os
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE))

from rcache_env import (  # noqa: E402
    CNT_EXPORT_RETRY, CNT_EXPORTS, RECORDS, SETS, CheckFailure, Env, make_op)
from rcache_model import (  # noqa: E402
    INSTR_INTERARRIVAL,
    INSTR_NETFLOW,
    INSTR_TCP_FLAGS,
    REASON_EXPORT,
    REASON_EXPORT_RESET,
    REASON_INACTIVE,
    ROP_EXPORT,
    ROP_EXPORT_RESET,
    ROP_FENCE,
    ROP_INVALIDATE,
    ROP_TIMEOUT,
    ROP_UPDATE,
    RECORD_BYTES,
    apply_update,
    empty,
    reset_record,
    timeout_reason,
)
from test_nfm_rcache import (  # noqa: E402
    SEED, Flows, finish, offer_packets, one_set, spread_updates, timeout_passes)

IDLE = SimpleNamespace(value=0)


class PortView:
    """The unit as its ports show it. The record arbiter signals that the RTL
    environment reads are hidden and read as idle."""

    hidden = ("fifo_count", "arb_fifo_ready", "fifo_arb_valid")

    def __init__(self, dut):
        self.dut = dut

    def __getattr__(self, name):
        if name in self.hidden:
            return IDLE
        return getattr(self.dut, name)


class PortEnv(Env):
    """Applies each packet update to the model when its port takes it. Only one
    stream is busy at a time and a flush separates them, so the order at the
    port is the order of the record arbiter."""

    def __init__(self, dut, seed):
        super().__init__(PortView(dut), seed)

    def sample(self):
        super().sample()
        while self.fifo:
            op = self.fifo.popleft()
            if op["kind"] == ROP_FENCE:
                self.fences_expected += 1
            else:
                self.apply(op)

    def drained(self):
        return True


@cocotb.test()
async def test_ports_updates_commands_flush(dut):
    """Updates on a set with more records than ways and on scattered records,
    then record commands, then updates again, each phase ended by a flush.
    Every export, completion, counter and DRAM record matches the model."""
    env = PortEnv(dut, SEED + 41)
    await env.start(30_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.ar_ready_rate = 0.7
    env.dram.aw_ready_rate = 0.6
    env.dram.w_ready_rate = 0.6
    records = one_set(5, 7) + [rng.randrange(RECORDS) for _ in range(10)]

    ops = [flows.update(rng.choice(records)) for _ in range(150)]
    ops.insert(70, make_op(ROP_FENCE, 0))
    await offer_packets(env, ops, rate=0.6)
    await env.flush()

    for index in rng.sample(records, 12):
        kind = rng.choice((ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE))
        env.commands.append(make_op(kind, index, slot=rng.randrange(4)))
    await env.wait_idle()
    await env.flush()

    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(60)], rate=0.5)
    await finish(env)
    if env.counters.get(60, 0) == 0 or env.counters.get(61, 0) == 0:
        raise CheckFailure(f"traffic missed hits or misses: {env.counters}")
    if not env.exports or env.dram.writes_issued == 0:
        raise CheckFailure("no export or no write-back")
    dut._log.info(f"{env.accepted} operations, {env.export_count} exports, "
                  f"{env.dram.writes_issued} write-backs, counters {env.counters}, {SETS} sets")


@cocotb.test()
async def test_ports_timeouts(dut):
    """Timeout checks over records with packets at spread times, with one
    channel refusing credit in the first pass, then passes at later times and
    with the timeouts off. Time moves only after a flush, while the unit is idle."""
    env = PortEnv(dut, SEED + 42)
    await env.start(30_000)
    rng = env.rng
    flows = Flows(rng)
    records, ops = spread_updates(rng, flows, 24)
    await offer_packets(env, ops, rate=0.7)
    await env.flush()

    async def idle_then_flush():
        await env.wait_idle()
        await env.flush()

    await timeout_passes(env, records, idle_then_flush)
    await env.wait_idle()
    await finish(env)
    if not env.model.retries or not env.exports:
        raise CheckFailure("no timeout check was refused, or none exported")
    dut._log.info(f"{env.accepted} operations, {env.export_count} exports, "
                  f"{env.model.retries} refused")


# =============================================================================
# Three streams at once
# =============================================================================

STREAMS = ("packet", "command", "check")


def stream_of(op):
    if op["kind"] == ROP_UPDATE:
        return "packet"
    return "check" if op["kind"] == ROP_TIMEOUT else "command"


class RaceEnv(PortEnv):
    """Logs every operation with the cycle its port takes it. The order of
    the record arbiter between streams is not seen at the ports, so the
    results are checked later against every order the ports allow."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.taken = {}

    def apply(self, op):
        self.accepted += 1
        streams = self.taken.setdefault(op["record_index"], {name: [] for name in STREAMS})
        streams[stream_of(op)].append((self.cycle, op))


class RecordOrders:
    """Orders of one record's operations that the port cycles allow, kept
    when they produce the record's exports in turn and its final DRAM image.

    Each stream keeps its own order. A command and a check taken in different
    cycles pass the arbiter in that order, since the arbiter takes them at
    their handshake. A packet update waits in the record FIFO, so it follows
    every command and check taken before its own cycle and may pass the
    arbiter before or after those taken in its cycle or later."""

    def __init__(self, env, index, initial):
        self.env = env
        self.index = index
        self.initial = initial
        taken = env.taken[index]
        self.ops = [[op for _, op in taken[name]] for name in STREAMS]
        cycles = [[cycle for cycle, _ in taken[name]] for name in STREAMS]
        packets, commands, checks = cycles

        # Other-stream operations that must come first, as counts
        self.before = [
            [(0, sum(c < t for c in commands), sum(c < t for c in checks)) for t in packets],
            [(0, 0, sum(c < t for c in checks)) for t in commands],
            [(0, sum(c < t for c in commands), 0) for t in checks],
        ]
        self.exports = [(entry["reason"], entry["image"]) for entry in env.exports.get(index, [])]
        self.final = env.dram.read(index)
        self.outcomes = set()
        self.visited = set()
        self.close = sum(1 for t in packets for c in commands + checks if 0 <= c - t < 32)

    def search(self):
        stack = [((0, 0, 0), bytes(self.initial), 0, (), 0)]
        while stack:
            key = stack.pop()
            if key in self.visited:
                continue
            self.visited.add(key)
            if len(self.visited) > 200_000:
                raise CheckFailure(f"record {self.index}: order search too large")
            position, image, matched, done, retries = key
            if all(position[s] == len(self.ops[s]) for s in range(3)):
                if matched == len(self.exports) and image == self.final:
                    self.outcomes.add((done, retries))
                continue
            for stream in range(3):
                step = position[stream]
                if step == len(self.ops[stream]):
                    continue
                need = self.before[stream][step]
                if any(position[s] < need[s] for s in range(3) if s != stream):
                    continue
                following = self.apply(self.ops[stream][step], bytearray(image), matched, done,
                                       retries)
                if following is not None:
                    moved = list(position)
                    moved[stream] += 1
                    stack.append((tuple(moved),) + following)
        return self.outcomes

    def apply(self, op, record, matched, done, retries):
        """The state after one operation, or None if it would export other
        than the next export seen."""
        env = self.env
        kind = op["kind"]
        exported = ring_full = False
        reason = None
        if kind == ROP_UPDATE:
            apply_update(record, op["instr"], op["channel"], op["frame_len"], op["timestamp"],
                         op["tcp_flags"])
        elif kind == ROP_INVALIDATE:
            record[:] = bytes(RECORD_BYTES)
        elif kind in (ROP_EXPORT, ROP_EXPORT_RESET):
            if not empty(record):
                if record[1] & 0xF in env.refuse:
                    ring_full = True
                else:
                    exported = True
                    reason = REASON_EXPORT if kind == ROP_EXPORT else REASON_EXPORT_RESET
        else:
            reason = timeout_reason(record, env.ptp, env.inactive, env.active)
            if reason is not None and record[1] & 0xF in env.refuse:
                reason = None
                retries += 1

        if reason is not None:
            if matched == len(self.exports) or self.exports[matched] != (reason, bytes(record)):
                return None
            matched += 1
            if reason == REASON_INACTIVE:
                record[:] = bytes(RECORD_BYTES)
            elif reason != REASON_EXPORT:
                reset_record(record)
        if kind in (ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE):
            done = done + ((op["cmd_slot"], int(exported), int(ring_full)),)
        return bytes(record), matched, tuple(sorted(done)), retries


def check_race(env):
    """Every record has an order the ports allow that gives its exports and
    final image, and one choice per record gives the completions per slot and
    the refused timeout checks that were counted."""
    unknown = set(env.exports) - set(env.taken)
    if unknown:
        raise CheckFailure(f"exports of records never operated on: {sorted(unknown)}")
    for index, entries in env.exports.items():
        for entry in entries:
            if entry["channel"] != entry["image"][1] & 0xF:
                raise CheckFailure(f"record {index}: export channel {entry['channel']}")
    totals = {((), 0)}
    close = 0
    for index in sorted(env.taken):
        if index in env.dram.outstanding:
            raise CheckFailure(f"record {index} still has a DRAM transaction")
        orders = RecordOrders(env, index, env.dram.initial(index))
        outcomes = orders.search()
        close += orders.close
        if not outcomes:
            counts = {name: len(ops) for name, ops in env.taken[index].items()}
            raise CheckFailure(f"record {index}: no order of its operations {counts} gives its "
                               f"{len(orders.exports)} exports and DRAM image {orders.final.hex()}")
        totals = {(tuple(sorted(done + more)), retries + extra)
                  for done, retries in totals for more, extra in outcomes}
        if len(totals) > 100_000:
            raise CheckFailure("too many completion totals to compare")

    seen_done = {}
    for slot, (count, sent, full) in env.done.items():
        seen_done[slot] = (count, sent, full)
    seen_retries = env.counters.get(CNT_EXPORT_RETRY, 0)
    for done, retries in totals:
        by_slot = {}
        for slot, sent, full in done:
            count, total_sent, total_full = by_slot.get(slot, (0, 0, 0))
            by_slot[slot] = (count + 1, total_sent + sent, total_full + full)
        if by_slot == seen_done and retries == seen_retries:
            break
    else:
        raise CheckFailure(f"completions {seen_done} and {seen_retries} refused checks match "
                           f"no order, for example {sorted(totals)[:2]}")
    if env.counters.get(CNT_EXPORTS, 0) != env.export_count:
        raise CheckFailure("export counter differs from export entries")
    return close


@cocotb.test()
async def test_ports_streams_race(dut):
    """Packet updates, record commands and timeout checks offered together on
    the records of one set with more records than ways and on two hot
    records, so that operations of every stream meet on one record between
    the ports and the arbiter. One channel refuses credit throughout."""
    env = RaceEnv(dut, SEED + 43)
    await env.start(20_000)
    rng = env.rng
    env.dram.ar_ready_rate = 0.8
    env.dram.aw_ready_rate = 0.7
    env.dram.w_ready_rate = 0.7
    env.ptp = 2_000_000
    env.inactive = 1_000_000
    env.active = 1_500_000
    env.refuse = {3}
    records = one_set(9, 7) + [rng.randrange(RECORDS) for _ in range(2)]
    hot = records[-2:]
    instructions = (INSTR_NETFLOW, INSTR_NETFLOW, INSTR_INTERARRIVAL, INSTR_TCP_FLAGS)
    rules = {index: (rng.choice(instructions), rng.randrange(16)) for index in records}
    # A refused record exports nothing, so nothing fixes the place of its
    # commands among its updates. The refused ones are kept off the hot pair
    # to bound the search.
    for index in records[:2]:
        rules[index] = (rules[index][0], 3)

    def update(index):
        instr, channel = rules[index]
        return make_op(ROP_UPDATE, index, instr, channel, rng.randint(60, 9000),
                       rng.randrange(2_000_000), rng.randrange(256))

    # Three streams, each refilled while the others are busy
    packets = [update(rng.choice(hot) if rng.random() < 0.4 else rng.choice(records))
               for _ in range(600)]
    packets.insert(250, make_op(ROP_FENCE, 0))
    credit = 0.0
    while packets or env.packets:
        credit += 0.55
        while credit >= 1.0 and packets:
            env.packets.append(packets.pop(0))
            credit -= 1.0
        if len(env.commands) < 2 and rng.random() < 0.3:
            kind = rng.choice((ROP_EXPORT, ROP_EXPORT_RESET, ROP_EXPORT_RESET, ROP_INVALIDATE))
            env.commands.append(make_op(kind, rng.choice(records), slot=rng.randrange(4)))
        if len(env.checks) < 2 and rng.random() < 0.3:
            env.checks.append(make_op(ROP_TIMEOUT, rng.choice(records)))
        await env.step()

    # Drain the record FIFO before the flush point
    await env.wait_idle()
    await env.run(300)
    await env.flush()
    env.check_counters()
    if env.fences != env.fences_expected:
        raise CheckFailure(f"fences passed {env.fences}, expected {env.fences_expected}")
    close = check_race(env)

    reasons = {entry["reason"] for entries in env.exports.values() for entry in entries}
    taken = {name: sum(len(streams[name]) for streams in env.taken.values()) for name in STREAMS}
    full = sum(full for _, _, full in env.done.values())
    if not close or len(reasons) < 3 or not full or not env.counters.get(CNT_EXPORT_RETRY):
        raise CheckFailure(f"weak race: {close} close pairs, reasons {reasons}, "
                           f"ring full {full}, retries {env.counters}")
    dut._log.info(f"{env.cycle} cycles, taken {taken}, {close} packet and command or check "
                  f"pairs on one record taken within 32 cycles, {env.export_count} exports "
                  f"with reasons {sorted(reasons)}, {env.dram.writes_issued} write-backs, "
                  f"completions {env.done}, counters {env.counters}")


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_nfm_rcache_ports():
        import nfm_runner
        from test_nfm_rcache import SMALL_SIZES, rcache_sources

        sizes = ",".join(str(SMALL_SIZES[name]) for name in
                         ("CACHE_SET_COUNT", "CACHE_WAY_COUNT", "TRACKER_COUNT", "RECORD_COUNT"))
        nfm_runner.run(
            toplevel="nfm_rcache",
            test_module="test_nfm_rcache_ports",
            sources=rcache_sources(),
            test_dir=HERE,
            parameters=SMALL_SIZES,
            extra_env={"NFM_RCACHE_SIZES": sizes},
            build_name="nfm_rcache_small",
        )
