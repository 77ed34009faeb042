# =============================================================================
# test_nfm_cmd_freed.py : adds that find a place freed during their search
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import test_nfm_cmd as bench  # noqa: E402
from nfm_cmd_models import (  # noqa: E402
    DEPTH_MAX, DONE, INFO_MOVES_LSB, INSERT_FAIL, OP_EXACT_ADD, OP_EXACT_DELETE, STASH, WAYS)

# Rows of the table used by every test: the stash rules lead into a closed
# block at ANCHOR_BASE, and each round gets a block of its own from BLOCK_BASE
ANCHOR_BASE = 2000
BLOCK_BASE = 4000
BLOCK_STRIDE = 256

# =============================================================================
# Set-up and probes
# =============================================================================


class Freed:
    """Closed blocks behind a full stash, and counts of the cases the design took."""

    def __init__(self, env):
        self.env = env
        self.rows = bench.PathRows(env)
        self.stim = bench.Stimulus(env.rng, keys=0)
        self.blocks = 0
        self.abandons = 0
        self.stash_in_flight = 0
        self.slot_in_flight = 0
        self.stash_keys = []

    def fill_stash(self):
        """Stash rules whose own sets are the full first row of a block with no path out."""
        self.rows.build(ANCHOR_BASE, DEPTH_MAX + 1, False)
        for i in range(STASH):
            key = self.rows.rule(0, ANCHOR_BASE, ANCHOR_BASE)
            self.env.model.stash[i], self.env.exact.stash[i] = self.rows.entry(key)
            self.stash_keys.append(key)

    def block(self):
        """A new key whose slots are taken and whose only path is longer than the largest
        depth, and the rules in its candidate set by way."""
        base = BLOCK_BASE + BLOCK_STRIDE * self.blocks
        self.blocks += 1
        first = len(self.rows.placed)
        new_key = self.rows.build(base, DEPTH_MAX + 1, False)
        holders = [key for key, (way, row) in self.rows.placed[first:] if row == base]
        return base, new_key, holders

    def twin(self, base):
        """Another key with the same candidate set as the block's new key."""
        return self.rows.rule(0, base, base)

    async def monitor(self):
        """Abandoned searches, and places freed while a candidate read was out."""
        read = self.env.read
        names = ("u_engine.abandon", "u_engine.u_track.slot_freed_q",
                 "u_engine.slot_read_pending_q", "u_engine.u_track.check_valid_q",
                 "u_engine.u_track.check_freed")
        abandon, freed, pending, check_valid, check_freed = (read[name] for name in names)
        while True:
            await RisingEdge(self.env.dut.clk)
            if self.env.in_reset:
                continue
            self.abandons += bin(abandon()).count("1")
            self.stash_in_flight += int(freed() & pending() != 0)
            self.slot_in_flight += check_valid() & check_freed()

    def expected(self, commands):
        """Outcomes of the unit model with the commands taking effect in this order."""
        model = self.env.model.snapshot()
        return [model.apply(cmd)[:2] for cmd in commands]


async def start(dut, seed, delay=(8, 12)):
    env = bench.Env(dut, seed=seed)
    env.exact.ready_chance = 0.48
    env.exact.delay = delay
    freed = Freed(env)
    await env.start()
    freed.fill_stash()
    cocotb.start_soon(freed.monitor())
    return env, freed


def within_bound(env, commands):
    late, worst = bench.late_completions(env, commands)
    assert not late, f"late completions (index, cycles, moves): {late}"
    return worst


def result_line(env, number, cmd):
    status, info = cmd.result
    latency = env.completion_cycles[cmd.index] - env.fetch_cycles[cmd.index]
    return (f"round {number}: status {status}, place {info & 0xF}, "
            f"{info >> INFO_MOVES_LSB} moves, {latency} cycles after fetch")

# =============================================================================
# Tests
# =============================================================================


async def freed_rounds(dut, seed, freed_place):
    """Eight rounds of an add on a closed block with a younger delete behind it. freed_place
    gives the key the delete clears and the place it frees for the add. The add must take
    that place, and every search must be given up."""
    env, freed = await start(dut, seed=seed)
    cocotb.start_soon(env.producer(burst=(2, 2), gap=(0, 0)))
    adds = []
    for number in range(8):
        _, new_key, holders = freed.block()
        victim, place = freed_place(env, freed, holders)
        add = freed.stim.exact(OP_EXACT_ADD, new_key)
        delete = freed.stim.exact(OP_EXACT_DELETE, victim)
        expected = freed.expected([delete, add])
        env.add_commands([add, delete])
        await env.wait_all(20000)
        assert [delete.result, add.result] == expected, (number, delete.result, add.result)
        assert add.result == (DONE, place), (number, place, add.result)
        dut._log.info(result_line(env, number, add))
        if place >= WAYS:
            freed.stash_keys[place - WAYS] = new_key
        adds.append(add)
    env.final_checks()
    worst = within_bound(env, adds)
    kind = "stash entry" if place >= WAYS else "way slot"
    dut._log.info(f"adds placed in a freed {kind}: worst {worst} cycles past 64, "
                  f"{freed.abandons} searches given up")
    assert freed.abandons >= len(adds), f"{freed.abandons} searches given up in {len(adds)} rounds"


@cocotb.test()
async def test_slot_freed_during_search(dut):
    """An add searches for a path that is longer than the largest depth, and a younger delete
    clears one of its candidate slots. The add takes the slot at once, with no move, within
    64 cycles of its fetch."""

    def way_rule(env, freed, holders):
        way = env.rng.randrange(WAYS)
        return holders[way], way

    await freed_rounds(dut, 71, way_rule)


@cocotb.test()
async def test_stash_entry_freed_during_search(dut):
    """As above, with the younger delete clearing a stash entry. The add is placed in it."""

    def stash_rule(env, freed, holders):
        entry = env.rng.randrange(STASH)
        return freed.stash_keys[entry], WAYS + entry

    await freed_rounds(dut, 72, stash_rule)


@cocotb.test()
async def test_place_retaken_before_plan(dut):
    """Two adds of one closed block search, and a younger delete frees a place that both
    can take, in a way in even rounds and in the stash in odd ones. Both give up their
    search. The first to plan takes the place, and the other finds it taken again, reads
    again and fails its whole search. Outcomes and writes follow the unit model in the
    order the adds take effect."""
    env, freed = await start(dut, seed=73)
    cocotb.start_soon(env.producer(burst=(3, 3), gap=(0, 0)))
    rounds = 6
    for number in range(rounds):
        base, new_key, holders = freed.block()
        first = freed.stim.exact(OP_EXACT_ADD, new_key)
        second = freed.stim.exact(OP_EXACT_ADD, freed.twin(base))
        if number % 2:
            entry = env.rng.randrange(STASH)
            delete = freed.stim.exact(OP_EXACT_DELETE, freed.stash_keys[entry])
            place = WAYS + entry
        else:
            way = env.rng.randrange(WAYS)
            delete = freed.stim.exact(OP_EXACT_DELETE, holders[way])
            place = way
        model = env.model.snapshot()
        replans = env.replans
        env.add_commands([first, second, delete])
        await env.wait_all(20000)
        # The adds take effect after the delete, in the order they complete
        order = sorted([first, second], key=lambda cmd: env.completion_cycles[cmd.index])
        expected = [model.apply(cmd)[:2] for cmd in [delete] + order]
        assert [cmd.result for cmd in [delete] + order] == expected, (number, expected)
        winner, loser = order
        assert winner.result == (DONE, place), (number, place, winner.result)
        assert loser.result == (INSERT_FAIL, 0), (number, loser.result)
        assert env.replans > replans, f"round {number}: no plan made again"
        if number % 2:
            freed.stash_keys[entry] = winner.key
        dut._log.info(f"{result_line(env, number, winner)}; the other add failed "
                      f"{env.completion_cycles[loser.index] - env.fetch_cycles[loser.index]} "
                      f"cycles after fetch, {env.replans - replans} plans made again")
    env.final_checks()
    dut._log.info(f"{freed.abandons} searches given up in {rounds} rounds")
    assert freed.abandons >= 2 * rounds, f"{freed.abandons} searches given up in {rounds} rounds"


@cocotb.test()
async def test_place_freed_during_candidate_read(dut):
    """A delete frees a place while the candidate read of the add behind it is still out,
    with a read latency of 30 cycles. The read shows the place taken and the stash full.
    The add gives up its search as soon as the read is stored and is placed in the freed
    way slot in even rounds and the freed stash entry in odd ones, within 64 cycles of its
    fetch."""
    env, freed = await start(dut, seed=74, delay=(30, 30))
    env.exact.ready_chance = 1.0
    # The add is fetched 5 to 20 cycles after the delete, so that its read goes out after
    # the delete's read and returns after the delete's write
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(5, 20)))
    adds = []
    for number in range(8):
        _, new_key, holders = freed.block()
        if number % 2:
            entry = env.rng.randrange(STASH)
            delete = freed.stim.exact(OP_EXACT_DELETE, freed.stash_keys[entry])
            place = WAYS + entry
        else:
            way = env.rng.randrange(WAYS)
            delete = freed.stim.exact(OP_EXACT_DELETE, holders[way])
            place = way
        add = freed.stim.exact(OP_EXACT_ADD, new_key)
        expected = freed.expected([delete, add])
        env.add_commands([delete, add])
        await env.wait_all(20000)
        assert [delete.result, add.result] == expected, (number, delete.result, add.result)
        assert add.result == (DONE, place), (number, place, add.result)
        if number % 2:
            freed.stash_keys[entry] = new_key
        dut._log.info(result_line(env, number, add))
        adds.append(add)
    env.final_checks()
    worst = within_bound(env, adds)
    dut._log.info(f"adds behind a delete with the read out: worst {worst} cycles past 64, "
                  f"{freed.stash_in_flight} cycles with a stash entry freed under a read, "
                  f"{freed.slot_in_flight} way slots freed under a read, "
                  f"{freed.abandons} searches given up")
    assert freed.slot_in_flight >= len(adds) // 2, "no way slot was freed under a candidate read"
    assert freed.stash_in_flight > 0, "no stash entry was freed under a candidate read"

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    def test_nfm_cmd_freed():
        nfm_runner, files = bench.sources()
        nfm_runner.run(
            toplevel="nfm_cmd",
            test_module="test_nfm_cmd_freed",
            sources=files,
            test_dir=Path(__file__).resolve().parent,
        )
