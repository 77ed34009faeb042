# =============================================================================
# test_nfm_cmd_beside.py : commands that commit between the writes of a path
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import test_nfm_cmd as bench  # noqa: E402
from nfm_cmd_models import (  # noqa: E402
    DEPTH_MAX, DONE, EXACT_ENTRY, EXISTS, INFO_MOVES_LSB, NOT_FOUND, OP_EXACT_ADD, OP_EXACT_DELETE,
    OP_EXACT_MODIFY, STASH, TOP_READ, WAYS, key_int)

PATH_BASE = 2000
ROUND_STRIDE = 256
# Row of the rules that the side commands name, clear of every path row
APART_OFFSET = 200
ROUNDS_PER_RESET = 24
MOVES = DEPTH_MAX

# The side command is fetched this many cycles after the add, so that its read
# is answered before, during or after the path's writes
SIDE_DELAYS = range(100, 148, 4)

# A command that must wait is mostly ready once the path's writes have begun
WAIT_DELAYS = range(116, 148, 4)
READY = 0.48

# Cycles from a fetch's mark request to its marker passing the read point
MARK_DELAY = (1, 8)

# A command is ready to commit three cycles after its read is answered, once
# the marker of its fetch has passed if it writes, and the path takes the gap
# after each of its writes. A command ready this many cycles before the path's
# third write from the end is accepted therefore has a gap to go in before the
# path's last write.
READY_MARGIN = 6

# =============================================================================
# Set-up and probes
# =============================================================================


class Beside:
    """Paths behind a full stash, rules on a row of their own beside each path, and the
    cycles in which the table answered each key's read and accepted each write."""

    def __init__(self, env):
        self.env = env
        self.rows = bench.PathRows(env)
        self.stim = bench.Stimulus(env.rng, keys=0)
        self.rounds = 0
        self.stash_keys = []
        self.read_keys = {}
        self.answers = {}
        self.accepted = []
        self.markers = []
        self.probe()

    def probe(self):
        exact = self.env.exact
        accept, cycle, expect_write = exact.accept, exact.cycle, self.env.expect_write

        def accept_probe(op):
            accept(op)
            if op["kind"] == TOP_READ and exact.pending:
                self.read_keys[id(exact.pending[-1])] = EXACT_ENTRY.unpack(op["entry"])["key"]

        def cycle_probe():
            waiting = list(exact.pending)
            cycle()
            left = {id(item) for item in exact.pending}
            for item in waiting:
                if id(item) not in left and id(item) in self.read_keys:
                    key = self.read_keys.pop(id(item))
                    self.answers.setdefault(key, []).append(self.env.cycle)

        def write_probe(write):
            self.accepted.append((self.env.cycle, write))
            expect_write(write)

        exact.accept, exact.cycle, self.env.expect_write = accept_probe, cycle_probe, write_probe

    async def marker_monitor(self):
        """Cycles in which a newer marker became visible at the lookup read point."""
        marks = self.env.marks
        while True:
            await RisingEdge(self.env.dut.clk)
            if not self.markers or self.markers[-1][1] != marks.visible:
                self.markers.append((self.env.cycle, marks.visible))

    def marker_passed(self, cmd):
        """First cycle in which the marker of the command's fetch had passed."""
        fetch = self.env.fetch_cycles[cmd.index]
        return next(cycle for cycle, visible in self.markers if visible >= fetch)

    def path(self):
        """A new key whose only way out is a path of MOVES moves, the rules of the path rows,
        and the row beside it. The stash is full of rules kept by key."""
        base = PATH_BASE + ROUND_STRIDE * (self.rounds % ROUNDS_PER_RESET)
        self.rounds += 1
        first = len(self.rows.placed)
        new_key = self.rows.build(base, MOVES, False)
        path_rules = [key for key, _ in self.rows.placed[first:]]
        self.stash_keys = []
        for entry in range(STASH):
            key = bench.random_key(self.env.rng)
            self.env.model.stash[entry], self.env.exact.stash[entry] = self.rows.entry(key)
            self.stash_keys.append(key)
        return new_key, path_rules, base + APART_OFFSET

    def apart_rule(self, row, way):
        """A rule placed in the row beside the path, with all its candidates in that row."""
        key = self.rows.rule(way, row, row)
        self.rows.place(key, (way, row))
        return key

    def apart_key(self, row):
        """A key that is in the table nowhere, with its candidates in the row beside the path."""
        return self.rows.rule(0, row, row)

    def stash_key(self):
        return self.env.rng.choice(self.stash_keys)

    def answer_after(self, cmd, cycle):
        return next(answer for answer in self.answers[key_int(cmd.key)] if answer >= cycle)

    def path_accepts(self, add):
        """Cycles in which the table accepted the add's writes."""
        since = self.env.fetch_cycles[add.index]
        seen = [(cycle, write) for cycle, write in self.accepted if cycle >= since]
        return sorted(next(cycle for cycle, seen_write in seen if seen_write == write)
                      for write in add.writes)


async def start(dut, seed):
    env = bench.Env(dut, seed=seed)
    env.exact.ready_chance = READY
    env.exact.delay = (8, 12)
    env.marks.delay = MARK_DELAY
    beside = Beside(env)
    await env.start()
    cocotb.start_soon(beside.marker_monitor())
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(0, 0)))
    return env, beside


async def path_round(env, add, side, delay):
    """The add that needs the path, and the side command fetched delay cycles after it."""
    env.add_commands([add])
    while len(env.fetch_cycles) <= add.index:
        await RisingEdge(env.dut.clk)
    await ClockCycles(env.dut.clk, delay)
    env.add_commands([side])
    await env.wait_all(20000)


def latency(env, cmd):
    return env.completion_cycles[cmd.index] - env.fetch_cycles[cmd.index]

# =============================================================================
# Tests
# =============================================================================


async def rounds(dut, seed, cases, delays, beside_expected):
    """One path add per case and delay, with a side command fetched after it. A side
    command whose read is answered, and whose marker has passed if it writes, after the
    path's first write is accepted, early enough to find a gap before the path's last
    write, is ready while the path is written. When beside_expected is set it must commit
    in such a gap and complete ahead of the add, and otherwise it must wait for the add.
    Every side command is held to its bound, and so is every add whose path no side
    command changed. An add behind a side command that took effect before its plan reads
    and plans again or gives up its search, whose cycles no bound counts, so its latency is
    only logged. The block is reset when the table rows run out."""
    env, beside = await start(dut, seed)
    plan = [(delay, case) for delay in delays for case in cases]
    during = 0
    written_beside = 0
    bounded = []
    replanned = []
    for number, (delay, (label, make_side, status)) in enumerate(plan):
        if number and number % ROUNDS_PER_RESET == 0:
            written_beside += epoch_checks(env, bounded)
            bounded = []
            await env.reset_block()
        new_key, path_rules, row = beside.path()
        side = make_side(env, beside, path_rules, row)
        add = beside.stim.exact(OP_EXACT_ADD, new_key)
        beside_before = env.beside_commands
        await path_round(env, add, side, delay)
        # A side command that takes effect first can shorten the path it rests on
        assert add.result[0] == DONE, (number, label, add.result)
        assert side.result[0] == status, (number, label, side.result)
        accepts = beside.path_accepts(add)
        answer = beside.answer_after(side, env.fetch_cycles[side.index])
        if side.writes:
            answer = max(answer, beside.marker_passed(side))
        ahead = env.completion_cycles[side.index] < env.completion_cycles[add.index]
        in_path = len(accepts) == MOVES + 1 and accepts[0] <= answer \
            and answer + READY_MARGIN <= accepts[-3]
        if beside_expected or not ahead:
            assert len(accepts) == MOVES + 1, (number, label, add.result)
            bounded.append(add)
        else:
            replanned.append(latency(env, add) - 64 - 64 * bench.moves_of(add))
        bounded.append(side)
        dut._log.info(f"round {number} ({label}, fetched {delay} cycles after the "
                      "add): read answered and "
                      f"marker passed {answer - accepts[0]} cycles after the path's first write, "
                      f"{accepts[-1] - answer} before its last, side {side.result} "
                      f"{latency(env, side)} cycles after fetch, "
                      f"{'ahead of' if ahead else 'behind'} the add")
        if in_path:
            during += 1
            if beside_expected:
                assert ahead, f"round {number} ({label}): side command completed after the add"
                if side.writes:
                    assert env.beside_commands > beside_before, \
                        f"round {number} ({label}): side write not between the path's writes"
        if not beside_expected and len(accepts) == MOVES + 1 and accepts[0] <= answer:
            assert not ahead, f"round {number} ({label}): side command went beside the path"
    written_beside += epoch_checks(env, bounded)
    dut._log.info(f"{len(plan)} rounds, {during} with the side command ready during the "
                  f"path's writes, {written_beside} writes between the writes of a path "
                  f"({env.exact.beside_writes} seen by the table), "
                  f"{len(replanned)} adds behind a side command that went first, "
                  f"{sum(excess > 0 for excess in replanned)} of them past their bound")
    assert during >= len(cases), f"only {during} side commands were ready during a path"
    if not beside_expected:
        assert written_beside == 0, f"{written_beside} writes between the writes of a path"


def epoch_checks(env, bounded):
    """Checks of the commands since the last reset, and the writes made beside a path."""
    env.final_checks()
    late, worst = bench.late_completions(env, bounded)
    env.dut._log.info(f"{len(bounded)} commands held to their bound, worst {worst} cycles "
                      f"past it")
    assert not late, f"late completions (index, cycles, moves): {late}"
    return env.beside_commands


def way_delete(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_DELETE, beside.apart_rule(row, env.rng.randrange(WAYS)))


def way_modify(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_MODIFY, beside.apart_rule(row, env.rng.randrange(WAYS)))


def free_way_add(env, beside, path_rules, row):
    for way in env.rng.sample(range(WAYS), WAYS - 1):
        beside.apart_rule(row, way)
    return beside.stim.exact(OP_EXACT_ADD, beside.apart_key(row))


def stash_modify(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_MODIFY, beside.stash_key())


def present_add(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_ADD, beside.apart_rule(row, env.rng.randrange(WAYS)))


def absent_delete(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_DELETE, beside.apart_key(row))


def path_rule_delete(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_DELETE, env.rng.choice(path_rules))


def path_rule_modify(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_MODIFY, env.rng.choice(path_rules))


def stash_delete(env, beside, path_rules, row):
    return beside.stim.exact(OP_EXACT_DELETE, beside.stash_key())


@cocotb.test()
async def test_commit_beside_path(dut):
    """An add takes a path of eight moves behind a full stash, with table operations
    getting 48 % of lookup slots, and a command on a rule whose candidate slots lie in no
    set of the path is fetched 100 to 144 cycles after it. A command that becomes ready
    while the path is written commits between two of its writes and completes ahead of
    the add. Every command completes within its bound, and both outcomes and every write
    follow the unit model in completion order."""
    cases = [("delete in a way", way_delete, DONE), ("modify in a way", way_modify, DONE),
             ("add into a free way slot", free_way_add, DONE),
             ("modify in the stash", stash_modify, DONE),
             ("add of a present rule", present_add, EXISTS),
             ("delete of an absent rule", absent_delete, NOT_FOUND)]
    await rounds(dut, 91, cases, SIDE_DELAYS, True)


@cocotb.test()
async def test_wait_behind_path(dut):
    """As above, but the command's slots lie in a set that the path rests on, or it
    deletes a stash rule while the path rests on a full stash, and it is fetched 116 to
    144 cycles after the add. It waits for the add and completes
    after it within its own bound, as the unit model expects in that order."""
    cases = [("delete of a path rule", path_rule_delete, DONE),
             ("modify of a path rule", path_rule_modify, DONE),
             ("delete in the stash", stash_delete, DONE)]
    await rounds(dut, 92, cases, WAIT_DELAYS, False)

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    def test_nfm_cmd_beside():
        nfm_runner, files = bench.sources()
        nfm_runner.run(
            toplevel="nfm_cmd",
            test_module="test_nfm_cmd_beside",
            sources=files,
            test_dir=Path(__file__).resolve().parent,
        )
