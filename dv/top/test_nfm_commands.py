# =============================================================================
# test_nfm_commands.py : command latency, order and credit tests
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m, record_action  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402

SEED = 20261224
LONG = os.environ.get("NFM_LONG") == "1"
SHORT_EXPORT_RECORDS = 4096
PARTS = 8
PART_RECORDS = 8
HASH_BITS = 14

# =============================================================================
# Keys with chosen slots
# =============================================================================


def hash_preimage(index):
    """Smallest 14-bit hash value whose slot index is the one given."""
    value = -(-8 * index // 5)
    assert (value * 5) >> 3 == index
    return value


class SlotSolver:
    """IPv6 keys whose four slot indices are chosen. The H3 hash is linear over GF(2), so the
    address bits of such a key are found by Gaussian elimination."""

    ADDRESS_LOW = 45
    ADDRESS_BITS = 256

    def __init__(self, rng):
        self.rng = rng
        self.hash = m.exact_hash()
        self.base = m.FlowKey(l3_type=2, ip_proto=17, src_port=0x5A5A, dst_port=0x0A0A).pack()
        self.basis = {}
        for variable in range(self.ADDRESS_BITS):
            vector = self.hash_vector(1 << (self.ADDRESS_LOW + variable))
            combination = 1 << variable
            while vector:
                pivot = vector.bit_length() - 1
                if pivot not in self.basis:
                    self.basis[pivot] = (vector, combination)
                    break
                vector ^= self.basis[pivot][0]
                combination ^= self.basis[pivot][1]
        if len(self.basis) != HASH_BITS * m.EXACT_WAYS:
            raise CheckFailure(f"hash matrices of rank {len(self.basis)} over the address bits")

    def hash_vector(self, value):
        return sum(self.hash.hash(value, way) << (HASH_BITS * way) for way in range(m.EXACT_WAYS))

    def key(self, indices):
        target = sum(hash_preimage(index) << (HASH_BITS * way) for way, index in enumerate(indices))
        guess = self.rng.getrandbits(self.ADDRESS_BITS)
        value = self.base ^ (guess << self.ADDRESS_LOW)
        remainder = target ^ self.hash_vector(value)
        while remainder:
            vector, combination = self.basis[remainder.bit_length() - 1]
            remainder ^= vector
            value ^= combination << self.ADDRESS_LOW
        if self.hash.indices(value) != list(indices):
            raise CheckFailure(f"solved key has slots {self.hash.indices(value)}, wanted {indices}")
        return m.FlowKey.unpack(value)


class SlotPool:
    """Slot indices not yet given to any key of a test, per way."""

    def __init__(self, rng):
        self.rng = rng
        self.taken = [set() for _ in range(m.EXACT_WAYS)]

    def claim(self, way, index):
        if index in self.taken[way]:
            return False
        self.taken[way].add(index)
        return True

    def fresh(self, way):
        while True:
            index = self.rng.randrange(m.EXACT_WAY_ENTRIES)
            if self.claim(way, index):
                return index


class DisplacementChain:
    """Rules set out so that one add has a single displacement path of `length` moves, with the
    target flow's rule at `position` on it (1 is the rule the new key evicts). Every other way
    out of the path leads into a closed group of four rules that share one slot tuple."""

    def __init__(self, solver, pool, target_key, length, position):
        self.length = length
        self.position = position
        # The chain ends in way 0 with its free slot in way 1, so that ordinary adds build it
        self.ways = [(length - 1 - step) % 2 for step in range(length + 1)]
        target_slots = solver.hash.indices(target_key.pack())
        self.indices = [None] * (length + 1)
        self.indices[position - 1] = target_slots[self.ways[position - 1]]
        self.indices[position] = target_slots[self.ways[position]]
        for step in range(length + 1):
            if self.indices[step] is None:
                self.indices[step] = pool.fresh(self.ways[step])
        shared = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
        target_group = (pool.fresh(0), pool.fresh(1), target_slots[2], target_slots[3])

        # Groups first, then the chain from its free end, so each rule takes its planned way
        self.groups = [solver.key(shared) for _ in range(m.EXACT_WAYS)]
        self.groups += [solver.key(target_group) for _ in range(m.EXACT_WAYS)]
        self.chain = []
        for step in range(1, length + 1):
            if step == position:
                self.chain.append(target_key)
                continue
            slots = [None, None, shared[2], shared[3]]
            slots[self.ways[step - 1]] = self.indices[step - 1]
            slots[self.ways[step]] = self.indices[step]
            self.chain.append(solver.key(slots))
        slots = [None, None, shared[2], shared[3]]
        slots[self.ways[0]] = self.indices[0]
        slots[1 - self.ways[0]] = shared[1 - self.ways[0]]
        self.new_key = solver.key(slots)

    def setup_order(self):
        return self.groups + self.chain[::-1]

    def planned(self, step):
        """Way and index of the chain rule at a step before the add, 1-based."""
        return ("way", self.ways[step - 1], self.indices[step - 1])


def chain_position(length):
    """Target rule evicted by the new key, moved first, or in the middle, in turn."""
    return (1, length, (length + 1) // 2)[length % 3]


def target_flows(solver, count, first_number):
    """Flows whose four slots differ from each other's, so that their chains stay apart."""
    flows, used = [], [set() for _ in range(m.EXACT_WAYS)]
    number = first_number
    while len(flows) < count:
        flow = Flow(0, number, kind=1)
        number += 1
        slots = solver.hash.indices(flow.key().pack())
        if any(slots[way] in used[way] for way in range(m.EXACT_WAYS)):
            continue
        for way in range(m.EXACT_WAYS):
            used[way].add(slots[way])
        flows.append(flow)
    return flows


async def chains_behind_full_stash(env, rng, lengths, flow_base):
    """Displacement chains of the given lengths, set up behind a stash that is full with no
    way out for a stash move, each rule checked at its planned place."""
    solver, pool = SlotSolver(rng), SlotPool(rng)
    flows = target_flows(solver, len(lengths), flow_base)
    for flow in flows:
        for way, index in enumerate(solver.hash.indices(flow.key().pack())):
            pool.claim(way, index)
    chains = [DisplacementChain(solver, pool, flow.key(), length, 1) for flow, length in zip(flows, lengths)]

    # Stash full
    closed = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
    for _ in range(m.EXACT_WAYS + m.STASH_ENTRIES):
        await env.add_exact(solver.key(closed), m.Action(kind=m.ACT_DROP))

    # Chains in place
    for chain in chains:
        for key in chain.setup_order():
            await env.add_exact(key, m.Action(kind=m.ACT_DROP))
        for step, key in enumerate(chain.chain, start=1):
            where = env.model.exact.where.get(key.pack())
            if where != chain.planned(step):
                raise CheckFailure(f"chain of {chain.length}: rule {step} at {where}, planned {chain.planned(step)}")
    return chains


def latency_lines(commands):
    return [f"    {command.data[0]:#04x} tag {command.tag:#x}: status {command.completion['flags']}, "
            f"info {command.completion['time']:#x}, {command.moves} moves, latency {command.latency} "
            f"of {command.bound}" for command in commands]

# =============================================================================
# 1. Displacement of a flow hit from both ports in the same cycles
# =============================================================================


@pyuvm.test()
class DisplacementBothPorts(NfmBaseTest):
    """Adds that move a flow's rule along paths of one to eight moves while the flow's frames
    arrive on both ports in the same cycles."""

    to_stash = False

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        depth = 8
        channel, wild_channel, default_channel = 2, 14, 15
        default = delivery_action(m.ACT_WHOLE, default_channel).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_CUCKOO_DEPTH: depth,
                                    m.REG_DEFAULT_ACTION_LO: default & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: default >> 32})
        await env.wait_exact_clear()

        # Chains of one to eight moves, or one past the depth so that the add goes to the stash
        solver = SlotSolver(rng)
        pool = SlotPool(rng)
        lengths = [depth + 1] if self.to_stash else list(range(1, depth + 1))
        flows = target_flows(solver, len(lengths), 3000)
        for flow in flows:
            for way, index in enumerate(solver.hash.indices(flow.key().pack())):
                pool.claim(way, index)
        chains = [DisplacementChain(solver, pool, flow.key(), length, chain_position(length))
                  for flow, length in zip(flows, lengths)]

        # A wildcard rule for every target flow, so that a missed exact rule shows as a wildcard hit
        records = [4000 + 16 * number for number in range(len(flows))]
        await env.commands.run(m.record_command(m.OP_RECORD_INVALIDATE, 0, records[0],
                                                records[-1] - records[0] + 1))
        for number, flow in enumerate(flows):
            key = flow.key()
            await env.commands.run(m.wild_command(
                m.OP_WILD_ADD, 0, number, key, delivery_action(m.ACT_WHOLE, wild_channel),
                src_prefix=32, dst_prefix=32, enables=0x0F))

        # An add goes to a free stash entry before it searches, so the paths are taken with the
        # stash full. Twelve rules share one slot tuple: four fill its slots and eight the stash,
        # with no way out for a stash move.
        if not self.to_stash:
            closed = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
            for _ in range(m.EXACT_WAYS + m.STASH_ENTRIES):
                await env.add_exact(solver.key(closed), m.Action(kind=m.ACT_DROP))

        # Set-up adds, each placed in its planned slot without a move. Adds of different keys
        # may take effect out of ring order, so each waits for the one before it.
        for number, chain in enumerate(chains):
            for key in chain.setup_order():
                action = (record_action(records[number], channel) if key == flows[number].key()
                          else m.Action(kind=m.ACT_DROP))
                await env.add_exact(key, action)
        for chain in chains:
            for step, key in enumerate(chain.chain, start=1):
                where = env.model.exact.where.get(key.pack())
                if where != chain.planned(step):
                    raise CheckFailure(f"chain of {chain.length}: rule {step} at {where}, "
                                       f"planned {chain.planned(step)}")
        if not env.model.exact.layout_exact:
            raise CheckFailure("set-up adds left the model's layout open")

        # Each add runs while its flow's frames arrive on both ports in the same cycles
        results = []
        for number, chain in enumerate(chains):
            flow = flows[number]
            sent = [[], []]
            running = [True]
            sender = cocotb.start_soon(self.both_ports(env, flow, sent, running))
            await ClockCycles(env.dut.clk, 100)
            expected = "stash" if chain.length > depth else f"{chain.length} moves"
            command = await env.commands.submit(
                m.exact_command(m.OP_EXACT_ADD, 0, chain.new_key, m.Action(kind=m.ACT_DROP)))
            prediction = command.expected
            planned_place = 4 if chain.length > depth else chain.ways[0]
            if (prediction.status, prediction.info, prediction.displaced) != (
                    m.DONE, planned_place, 0 if chain.length > depth else chain.length):
                raise CheckFailure(f"model does not see the planned {expected}: {prediction}")
            await env.commands.wait(command, 20000)
            await ClockCycles(env.dut.clk, 200)
            running[0] = False
            await sender
            await env.drain()
            fetch = env.host.read_if.fetch_cycle.get(command.address)
            written = fetch + command.latency
            starts = [frame.first_cycle for frame in sent[0]]
            env.check([frame.first_cycle for frame in sent[1]] == starts,
                      f"chain of {chain.length}: the two ports did not start frames in the same cycles")
            env.check(starts[0] < fetch and starts[-1] > written,
                      f"chain of {chain.length}: frames from {starts[0]} to {starts[-1]} do not cover "
                      f"fetch {fetch} to completion {written}")
            results.append((chain, command, 2 * len(starts)))

        # Every frame counted once in its flow's record
        await env.fence()
        for number, (chain, command, frames) in enumerate(results):
            await env.export_records(records[number], 1)
            image = env.model.records.get(records[number])
            env.check(m.le(image, 24, 8) == frames,
                      f"chain of {chain.length}: record counts {m.le(image, 24, 8)} of {frames} frames")
        counters = await env.finish()
        env.check(counters[m.CNT_DEFAULT_HIT] == 0 and counters[m.CNT_WILD_HIT] == 0,
                  f"{counters[m.CNT_DEFAULT_HIT]} default and {counters[m.CNT_WILD_HIT]} wildcard hits")
        late = env.commands.late([command for _, command, _ in results])
        env.check(not late, "adds later than 64 + 64 x moves:\n" + "\n".join(latency_lines(late)),
                  latency=True)
        report(env, ["displacement under two-port traffic:"] + [
            f"  chain {chain.length}, target at {chain.position}: place {command.completion['time'] & 0xF}, "
            f"{command.moves} moves, latency {command.latency} of {command.bound}, {frames} frames"
            for chain, command, frames in results])

    async def both_ports(self, env, flow, sent, running):
        """60-byte frames of one flow at line rate, started in the same cycle on both ports."""
        start = float(env.cycle + 1)
        while running[0]:
            wait = int(start) - env.cycle
            if wait > 0:
                await ClockCycles(env.dut.clk, wait)
            for port in range(m.PORTS):
                frame = tb.SentFrame(port, flow.frame(60))
                sent[port].append(frame)
                env.rx[port].send(frame)
            start += tb.wire_cycles(60)
        for port in range(m.PORTS):
            env.rx[port].next_start = start

@pyuvm.test()
class StashAddBothPorts(DisplacementBothPorts):
    """An add whose slots are all taken goes to a free stash entry without a search or a move,
    while the flow on its only path is hit from both ports. The path is one move longer than
    the depth, so no stash move follows."""

    to_stash = True

# =============================================================================
# 2. Rule commands behind a long export
# =============================================================================


@pyuvm.test()
class RuleCommandsBehindExport(NfmBaseTest):
    """An exact add and delete right behind an export of many records, under full-rate
    lookups on both ports, each within 64 cycles of fetch plus 64 per move."""

    cycle_limit = 2_000_000

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 1)
        count = int(os.environ.get("NFM_EXPORT_RECORDS", SHORT_EXPORT_RECORDS))
        channel, traffic_channel = 5, 6
        await env.configure(commit={m.REG_KEY_CTRL: 1})
        await env.commands.configure(size_log2=10)
        await env.rings.configure(channel, size_log2=20)
        env.rings.watched.add(channel)

        # Records of the export range hold data in DRAM, one in 16
        for index in range(0, count, 16):
            image = m.record_update(bytes(64), rng.randrange(4), channel, rng.randrange(60, 1519),
                                    rng.getrandbits(40), rng.randrange(256))
            env.dram.write_record(index, image)

        # Lookup traffic updates records outside the range
        flows = [Flow(0, 500 + number, kind=1) for number in range(32)]
        traffic_records = [count + 64 + number for number in range(len(flows))]
        await env.commands.run(m.record_command(m.OP_RECORD_INVALIDATE, 0, traffic_records[0],
                                                len(flows)))
        for flow, record in zip(flows, traffic_records):
            await env.add_exact(flow.key(), record_action(record, traffic_channel), wait=False)
        victim = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0D000001),
                           dst_addr=m.ipv4_mapped(0x0E000001), dst_port=9)
        await env.add_exact(victim, m.Action(kind=m.ACT_DROP), wait=False)
        await env.wait_until(lambda: not env.commands.pending, 40000, "set-up adds")

        running = [True]
        sender = cocotb.start_soon(self.traffic(env, flows, rng, running))
        await ClockCycles(env.dut.clk, 200)

        # Export, add and delete in one doorbell
        window = tb.RangeExport(env, 0, count)
        export = await window.submit()
        fresh = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0D000002),
                          dst_addr=m.ipv4_mapped(0x0E000002), dst_port=9)
        add = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, fresh,
                                                        m.Action(kind=m.ACT_DROP)), doorbell=False)
        delete = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, victim))
        doorbell = env.cycle
        for command in (add, delete):
            await env.commands.wait(command, 40 * count + 20000)
        await window.finish(40 * count + 20000)
        running[0] = False
        await sender
        await env.drain(100000)
        await env.fence(100000)
        for record in traffic_records:
            await env.export_records(record, 1)
        await env.finish()

        rules = (add, delete)
        late = env.commands.late(rules)
        export_written = env.host.read_if.fetch_cycle.get(export.address, 0) + export.latency
        report(env, [f"rule commands behind an export of {count} records: export {window.info} "
                     f"entries, written {export_written - doorbell} cycles after the doorbell"]
               + [f"  {name}: fetched {env.host.read_if.fetch_cycle.get(command.address, 0) - doorbell} "
                  f"cycles after the doorbell, latency {command.latency} of {command.bound}"
                  for name, command in zip(("add", "delete"), rules)])
        env.check(window.status == m.DONE, f"export completed with status {window.status}")
        env.check(all(command.latency >= 0 for command in rules), "rule command latency not measured")
        env.check(not late, "rule commands behind the export too late:\n" + "\n".join(latency_lines(late)),
                  latency=True)

    async def traffic(self, env, flows, rng, running):
        """60-byte frames at line rate on both ports until stopped."""
        while running[0]:
            senders = []
            for port in range(m.PORTS):
                frames = [tb.SentFrame(port, rng.choice(flows).frame(60)) for _ in range(16)]
                senders.append(cocotb.start_soon(env.rx[port].send_paced(frames, env)))
            for sender in senders:
                await sender

# =============================================================================
# 3. Export credit while the entry queue is full
# =============================================================================


@pyuvm.test()
class ExportCreditQueueFull(NfmBaseTest):
    """Exports into a ring with room while a burst of whole deliveries to the same channel
    waits on slow host writes. Ring full is reported only for a full ring."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 2)
        channel = 7
        await env.configure()
        await env.rings.configure(channel, size_log2=20)

        # Records with data in DRAM, exported to the delivery channel
        first, count = 9000, PARTS * PART_RECORDS
        for index in range(first, first + count):
            image = m.record_update(bytes(64), m.INSTR_NETFLOW, channel, rng.randrange(60, 1519),
                                    rng.getrandbits(40), rng.randrange(256))
            env.dram.write_record(index, image)
        flows = [Flow(0, 700 + number, kind=1) for number in range(8)]
        for flow in flows:
            await env.add_exact(flow.key(), delivery_action(m.ACT_WHOLE, channel), wait=False)
        await env.wait_until(lambda: not env.commands.pending, 20000, "set-up adds")

        # Slow host writes back up the entry queue behind the burst
        env.host.write_if.b_latency = (200, 400)
        env.host.backpressure(0.85)
        frames = [[tb.SentFrame(port, rng.choice(flows).frame(1000)) for _ in range(48)]
                  for port in range(m.PORTS)]
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, 300)
        exports, waiting = [], []
        for part in range(PARTS):
            window = tb.RangeExport(env, first + PART_RECORDS * part, PART_RECORDS)
            await window.submit()
            exports.append(window)
            waiting.append(sum(len(env.scoreboard.expected[(channel, port)]) for port in range(m.PORTS)))
            await ClockCycles(env.dut.clk, 100)
        for sender in senders:
            await sender
        for window in exports:
            await window.finish(100000)
        env.host.backpressure(0)
        env.host.write_if.b_latency = (1, 1)
        await env.finish()

        statuses = [window.status for window in exports]
        sent = [window.info for window in exports]
        report(env, [f"export credit with the entry queue full: statuses {statuses}, entries sent "
                     f"{sent} of {PART_RECORDS} each, ring of 1 MB, deliveries not yet read at "
                     f"each export {waiting}"])
        env.check(all(status == m.DONE for status in statuses) and sent == [PART_RECORDS] * PARTS,
                  f"exports into a ring with room completed with statuses {statuses}, sent {sent}")

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_commands"))
    def test_nfm_commands(testcase):
        run_module("test_nfm_commands", testcase=testcase)

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the long command runs")
    def test_nfm_commands_export_long():
        import nfm_runner

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment = {"NFM_EXPORT_RECORDS": "65536", "NFM_REPORT_DIR": str(build_root)}
        from test_nfm_top import sources
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_commands", sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_verify",
                       testcase=["RuleCommandsBehindExport"], extra_env=environment)
