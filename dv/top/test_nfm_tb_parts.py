# =============================================================================
# test_nfm_tb_parts.py : ring reading and scoreboard logic without a simulator
# =============================================================================

import sys
from collections import defaultdict, deque
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cocotbext.axi.sparse_memory import SparseMemory  # noqa: E402

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402


class FakeEnv:
    def __init__(self):
        self.failures = []
        self.host = SimpleNamespace(memory=SparseMemory(tb.HOST_BYTES), write_count=defaultdict(int))
        self.entries = []
        self.scoreboard = SimpleNamespace(on_entry=lambda *args: self.entries.append(args))
        self.ptp_value = 1 << 40

    def fail(self, message):
        self.failures.append(message)

    def cover(self, name):
        pass


class FakeReader:
    units = tb.RingReader.units
    _walk = tb.RingReader._walk
    stray_writes = tb.RingReader.stray_writes

    def __init__(self, env, size_log2=12):
        self.env = env
        self.size_log2 = [size_log2] * m.RINGS
        self.read_unit = [0] * m.RINGS
        self.last_padding = [[] for _ in range(m.RINGS)]
        self.entries_read = [0] * m.RINGS


def write_entry(env, ring, unit, data, size_units, strobe_padding=False):
    """Entry bytes into a ring as the block would write them, with the wrap."""
    base = tb.ring_base(ring)
    padded = data + bytes(-len(data) % 16) if strobe_padding else data
    for offset, value in enumerate(padded):
        address = base + 16 * ((unit + offset // 16) % size_units) + offset % 16
        env.host.memory.write(address, bytes([value]))
        env.host.write_count[address] += 1
    return (unit + m.units_of(len(data))) % size_units


def sample_entries():
    flow = Flow(0, 3)
    frame = flow.frame(100)
    header = m.walk(frame)
    entries = [m.delivery_entry(delivery_action(m.ACT_WHOLE, 2), frame, 0, 55, m.MATCH_EXACT, header),
               m.delivery_entry(delivery_action(m.ACT_TRIM, 2, 0), frame, 1, 56, m.MATCH_WILD, header),
               m.delivery_entry(delivery_action(m.ACT_HEADER, 2), frame, 0, 57, m.MATCH_DEFAULT, header),
               m.export_entry(9, m.record_update(bytes(64), 0, 2, 60, 1, 0), m.REASON_EXPORT, 99)]
    return entries


def test_ring_walk_across_wrap():
    env = FakeEnv()
    reader = FakeReader(env)
    size = reader.units(2)
    start = size - 5
    reader.read_unit[2] = start
    unit = start
    entries = sample_entries()
    for number, entry in enumerate(entries):
        unit = write_entry(env, 2, unit, entry.data, size, strobe_padding=number % 2 == 1)
    reader._walk(2, unit)
    assert env.failures == []
    assert [args[2] for args in env.entries] == [entry.data for entry in entries]
    assert reader.read_unit[2] == unit
    assert reader.stray_writes() == []


def test_ring_walk_finds_double_write_and_bad_tail():
    env = FakeEnv()
    reader = FakeReader(env)
    size = reader.units(3)
    entry = sample_entries()[0]
    end = write_entry(env, 3, 0, entry.data, size)
    env.host.write_count[tb.ring_base(3) + 20] += 1
    reader._walk(3, end)
    assert any("written 2 times" in failure for failure in env.failures)

    env = FakeEnv()
    reader = FakeReader(env)
    write_entry(env, 3, 0, entry.data, size)
    reader._walk(3, 2)
    assert any("inside the entry" in failure for failure in env.failures)

    env = FakeEnv()
    reader = FakeReader(env)
    end = write_entry(env, 3, 0, entry.data, size)
    env.host.memory.write(tb.ring_base(3) + 16 * end, bytes([1, 0, 4, 0]))
    env.host.write_count[tb.ring_base(3) + 16 * end] += 1
    reader._walk(3, end)
    assert env.failures == [] and reader.stray_writes() == [tb.ring_base(3) + 16 * end]


class FakeScoreboard:
    _delivery = tb.NfmScoreboard._delivery
    _export = tb.NfmScoreboard._export

    def __init__(self, env):
        self.env = env
        self.expected = defaultdict(deque)
        self.exports = defaultdict(deque)
        self.lossy = set()
        self.matched = defaultdict(int)
        self.dropped = defaultdict(int)
        self.export_time_floor = 0


def test_scoreboard_ports_lossy_and_exports():
    env = FakeEnv()
    board = FakeScoreboard(env)
    whole, trim, header, export = sample_entries()
    board.expected[(2, 0)].extend([whole, header])
    board.expected[(2, 1)].append(trim)
    board._delivery(2, trim.data, m.parse_entry_header(trim.data))
    board._delivery(2, whole.data, m.parse_entry_header(whole.data))
    assert env.failures == [] and board.matched[2] == 2
    board._delivery(2, whole.data, m.parse_entry_header(whole.data))
    assert env.failures and "differs" in env.failures[0]

    env = FakeEnv()
    board = FakeScoreboard(env)
    board.lossy.add(2)
    board.expected[(2, 0)].extend([whole, header])
    board._delivery(2, header.data, m.parse_entry_header(header.data))
    assert env.failures == [] and board.dropped[2] == 1

    board.exports[9].append(export)
    later = bytearray(export.data)
    m.put_le(later, 8, 8, 1234)
    board._export(2, bytes(later), m.parse_entry_header(bytes(later)))
    assert env.failures == []
    board._export(2, bytes(later), m.parse_entry_header(bytes(later)))
    assert env.failures and "unexpected export" in env.failures[0]


def test_stream_frame_tuser_and_keep():
    frame = tb.SentFrame(0, bytes(range(130)), tuser=1)
    stream = frame.stream_frame(tb.random.Random(1))
    assert len(stream.tdata) == 130 and stream.tuser[-1] == 1
    full = (1 << 64) - 1
    holes = tb.SentFrame(0, bytes(128), keeps=[full ^ 2, 0b101])
    stream = holes.stream_frame(tb.random.Random(1))
    assert len(stream.tdata) == 128 and stream.tkeep[1] == 0 and stream.tkeep[64:67] == [1, 0, 1]


def test_wire_pacing():
    assert abs(tb.wire_cycles(60) - 3.864) < 0.01
    assert abs(tb.wire_cycles(65) - 4.094) < 0.01


class FakeCommands:
    FENCE_LOOKBACK = tb.CommandAgent.FENCE_LOOKBACK
    _open_at = tb.CommandAgent._open_at
    full_bound = tb.CommandAgent.full_bound
    latency_figures = tb.CommandAgent.latency_figures
    describe = tb.CommandAgent.describe
    check_latency = tb.CommandAgent.check_latency

    def __init__(self, env):
        self.env = env
        self.history = []
        self.by_rule = defaultdict(list)

    def done(self, data, fetched, written, status=m.DONE, moves=0):
        command = tb.PendingCommand(len(self.history) + 1, bytes(data), 0, None, sequence=len(self.history),
                                    position=len(self.history), fetched=fetched, written=written,
                                    latency=written - fetched, moves=moves)
        command.completion = {"flags": status, "time": 0}
        self.history.append(command)
        name = "fence" if data[0] == m.OP_FENCE else m.rule_name(command.data, status)
        if name is not None:
            self.by_rule[name].append(command)
        return command


def test_latency_bound_counts_waits_by_rule():
    env = FakeEnv()
    env.cycle = 10000
    env.check = lambda condition, message, latency=False: condition or env.fail(message)
    env.coverage = defaultdict(int)
    commands = FakeCommands(env)
    key = Flow(0, 1).key()
    other = Flow(0, 2).key()
    drop = m.Action(kind=m.ACT_DROP)
    long_add = commands.done(m.exact_command(m.OP_EXACT_ADD, 0, key, drop), 100, 300, moves=3)
    same = commands.done(m.exact_command(m.OP_EXACT_DELETE, 0, key), 110, 310)
    apart = commands.done(m.exact_command(m.OP_EXACT_ADD, 0, other, drop), 120, 180)
    assert commands.full_bound(long_add) == (64 + 3 * 64, 3, [])
    assert commands.full_bound(same) == (64 + 3 * 64, 3, [long_add.tag])
    assert commands.full_bound(apart) == (64, 0, [])

    # An older command that completed before the fetch holds nothing back
    later = commands.done(m.exact_command(m.OP_EXACT_MODIFY, 0, key, drop), 400, 460)
    assert commands.full_bound(later) == (64, 0, [])

    # Behind a fence, the moves of every rule command ahead of it, and a record command's time
    slow = commands.done(m.exact_command(m.OP_EXACT_ADD, 0, other, drop), 500, 690, moves=2)
    ranged = commands.done(m.record_command(m.OP_RECORD_INVALIDATE, 0, 0, 64), 501, 650)
    fence = commands.done(m.simple_command(m.OP_FENCE, 0), 502, 700)
    behind = commands.done(m.wild_command(m.OP_WILD_DELETE, 0, 3), 503, 760)
    assert commands.full_bound(behind) == (64 + 2 * 64 + 650 - 503, 2, [fence.tag, slow.tag, ranged.tag])
    assert commands.full_bound(slow) == (64 + 2 * 64, 2, [])
    assert commands.full_bound(ranged) is None

    # A rejected command has no bound, and a late one fails the check
    rejected = commands.done(m.wild_command(m.OP_WILD_DELETE, 0, 70), 800, 1000, status=m.BAD_ARG)
    assert commands.full_bound(rejected) is None
    assert env.failures == []
    commands.check_latency()
    assert env.failures == []
    assert {name: env.coverage[f"latency.{name}"] for name in ("older_moves", "behind_fence", "record_time")} \
        == {"older_moves": 2, "behind_fence": 1, "record_time": 1}
    commands.done(m.wild_command(m.OP_WILD_DELETE, 0, 4), 900, 965)
    commands.check_latency()
    assert len(env.failures) == 1 and "1 of" in env.failures[0] and "latency 65 of 64" in env.failures[0]

    # A late command names the commands it waited for
    commands.done(m.wild_command(m.OP_WILD_DELETE, 0, 3), 1000, 1001)
    fence = commands.done(m.simple_command(m.OP_FENCE, 0), 1010, 1100)
    commands.done(m.wild_command(m.OP_WILD_DELETE, 0, 5), 1011, 1080)
    commands.check_latency()
    assert len(env.failures) == 2 and f"0x30 tag {fence.tag:#x} (fetched 1010, written 1100)" in env.failures[1]


def test_latency_scope_of_known_failures():
    """A test listed with the latency scope is accepted only while its latency checks are all
    that failed, as the first line of the testbench's failure message counts them."""
    import nfm_runner

    state = SimpleNamespace(failures=[], latency_failures=0, logger=SimpleNamespace(error=lambda message: None))
    tb.NfmEnv.fail(state, "2 of 9 rule completions later than 64 + 64 x M from fetch", latency=True)
    messages = []
    for extra in (None, "record 7 differs from the model"):
        if extra:
            tb.NfmEnv.fail(state, extra)
        try:
            tb.NfmEnv.raise_failures(state)
        except tb.CheckFailure as error:
            messages.append(str(error))
    entries = {"Whole": ("", "any failure"), "Bounds": ("latency", "latency only")}
    assert nfm_runner.accepted_failure("Bounds", messages[0], entries)
    assert not nfm_runner.accepted_failure("Bounds", messages[1], entries)
    assert not nfm_runner.accepted_failure("Bounds", "timeout after 4000 cycles", entries)
    assert nfm_runner.accepted_failure("Whole", messages[1], entries)
    assert not nfm_runner.accepted_failure("Other", messages[0], entries)


class FakeSubmitter:
    submit = tb.CommandAgent.submit
    _close = tb.CommandAgent._close
    entries = 1 << 20

    def __init__(self, env):
        self.parent = env
        tb.CommandAgent.build_phase(self)


def test_contested_counts_match_scan():
    """The open counts mark the same adds and deletes contested as a scan of the open commands
    at every submission, with tags reused while open, commands of other kinds and commands
    submitted without a model check."""
    import random

    env = FakeEnv()
    env.cycle = 0
    env.model = SimpleNamespace(command=lambda data, host_read_error: None, exact=SimpleNamespace(where={}))
    agent = FakeSubmitter(env)
    rng = random.Random(7)
    keys = [Flow(0, number).key() for number in range(4)]
    drop = m.Action(kind=m.ACT_DROP)
    scanned = {}
    contested_seen = 0
    for step in range(3000):
        # Few commands open, so that at times only ones on the same key are
        if len(agent.pending) > rng.randrange(6):
            command = agent.pending.pop(rng.choice(list(agent.pending)))
            agent._close(command)
            assert command.contested == scanned.pop(id(command)), f"step {step}, tag {command.tag:#x}"
            contested_seen += command.contested
            continue
        kind = rng.random()
        key = rng.choice(keys)
        if kind < 0.45:
            data = m.exact_command(m.OP_EXACT_ADD, 0, key, drop)
        elif kind < 0.8:
            data = m.exact_command(m.OP_EXACT_DELETE, 0, key)
        elif kind < 0.9:
            data = m.exact_command(m.OP_EXACT_MODIFY, 0, key, drop)
        else:
            data = m.simple_command(m.OP_FENCE, 0)
        expect = "model" if rng.random() < 0.8 else None
        tag = rng.choice(list(agent.pending)) if agent.pending and rng.random() < 0.05 else 0
        if tag:
            data = bytearray(data)
            m.put_le(data, 4, 4, tag)
            scanned.pop(id(agent.pending[tag]), None)

        # Reference: every open change on another key is marked, and the new one if any was open
        change = data[0] in (m.OP_EXACT_ADD, m.OP_EXACT_DELETE)
        rivals = []
        if change and expect == "model":
            rivals = [other for other in agent.pending.values() if other.data[0] in
                      (m.OP_EXACT_ADD, m.OP_EXACT_DELETE) and other.rule != m.rule_name(bytes(data))
                      and other.tag != tag]
        for other in rivals:
            scanned[id(other)] = True
        coroutine = agent.submit(bytes(data), expect=expect, doorbell=False)
        try:
            coroutine.send(None)
        except StopIteration as stop:
            command = stop.value
        else:
            raise AssertionError("submit waited")
        scanned[id(command)] = bool(rivals)
    assert 100 < contested_seen < 1500


def test_stash_bounds_from_completions():
    from test_nfm_command_bounds import StashBounds

    commands = FakeCommands(FakeEnv())
    keys = [Flow(0, 10 + number).key() for number in range(m.STASH_ENTRIES + 2)]
    drop = m.Action(kind=m.ACT_DROP)

    def add(key, info, status=m.DONE):
        command = commands.done(m.exact_command(m.OP_EXACT_ADD, 0, key, drop), 0, 10)
        command.completion = {"flags": status, "time": info}
        command.completed = len(commands.history)
        return command

    def delete(key):
        command = commands.done(m.exact_command(m.OP_EXACT_DELETE, 0, key), 0, 10)
        command.completed = len(commands.history)

    # Entries in order, then a search with the stash full: consistent
    for entry in range(m.STASH_ENTRIES):
        add(keys[entry], 4 + entry)
    add(keys[8], 1 | (2 << 8))
    bounds = StashBounds()
    bounds.run(commands.history)
    assert bounds.contradictions() == []
    assert [sample[1:3] for sample in bounds.samples][-2:] == [(8, 8), (8, 8)]

    # A delete frees entry 2, so an add placed in entry 5, or a failed add, skips a free entry
    delete(keys[2])
    add(keys[9], 4 + 5)
    add(keys[9], 0, m.INSERT_FAIL)
    bounds = StashBounds()
    bounds.run(commands.history)
    found = bounds.contradictions()
    assert len(found) == 2 and all("entries [2]" in line for line in found)
    assert bounds.samples[-3][1:3] == (None, 7)
