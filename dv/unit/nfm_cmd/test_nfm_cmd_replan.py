# =============================================================================
# test_nfm_cmd_replan.py : plans made again only for writes on their sets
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
    DONE, INFO_MOVES_LSB, OP_EXACT_ADD, OP_EXACT_MODIFY, WAYS)

PATH_BASE = 2000
ROUND_STRIDE = 256
# Row of the rules that the younger commands write, clear of every path row
BUSY_OFFSET = 200

WRITE_LOG_DEPTH = 16
COUNT_W = 5
SLOTS = 4

# =============================================================================
# Set-up and probes
# =============================================================================


class Replan:
    """Paths behind a full stash, and the writes seen by searching slots."""

    def __init__(self, env):
        self.env = env
        self.rows = bench.PathRows(env)
        self.stim = bench.Stimulus(env.rng, keys=0)
        self.rounds = 0
        self.search_writes = 0

    def path(self, moves, stash_full):
        base = PATH_BASE + ROUND_STRIDE * self.rounds
        self.rounds += 1
        first = len(self.rows.placed)
        new_key = self.rows.build(base, moves, stash_full)
        candidates = {way: key for key, (way, row) in self.rows.placed[first:] if row == base}
        return base, new_key, candidates

    def busy_row(self, base):
        """A full set of rules whose slots are all in one row off the path."""
        row = base + BUSY_OFFSET
        keys = []
        for way in range(WAYS):
            key = self.rows.rule(way, row, row)
            self.rows.place(key, (way, row))
            keys.append(key)
        return keys

    async def monitor(self):
        """Largest count of writes since the candidate read of any searching slot."""
        read = self.env.read
        writes, searching = read["u_engine.u_track.slot_writes_q"], read["u_engine.path_searching"]
        while True:
            await RisingEdge(self.env.dut.clk)
            if self.env.in_reset:
                continue
            counts, busy = writes(), searching()
            for slot in range(SLOTS):
                if busy >> slot & 1:
                    count = counts >> (COUNT_W * slot) & ((1 << COUNT_W) - 1)
                    self.search_writes = max(self.search_writes, count)

    def expected(self, commands):
        """Outcomes of the unit model with the commands taking effect in this order."""
        model = self.env.model.snapshot()
        return [model.apply(cmd)[:2] for cmd in commands]


async def start(dut, seed, delay):
    env = bench.Env(dut, seed=seed)
    env.exact.ready_chance = 1.0
    env.exact.delay = delay
    env.completion_ready_chance = 1.0
    replan = Replan(env)
    await env.start()
    cocotb.start_soon(replan.monitor())
    return env, replan


def latency(env, cmd):
    return env.completion_cycles[cmd.index] - env.fetch_cycles[cmd.index]

# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_search_beside_many_writes(dut):
    """An add searches a seven-move path with a read latency of 120 cycles while younger
    modifies on a row off its path make more writes than the write log holds. The add
    plans once, and its outcome is that of the unit model."""
    # Three slots of modifies make about three writes per read latency, and each modify
    # also spends about 17 cycles outside its read. Only a long latency makes the search,
    # about eight reads in turn, outlast more than 16 of them.
    env, replan = await start(dut, seed=81, delay=(120, 120))
    cocotb.start_soon(env.producer(burst=(4, 4), gap=(0, 0)))
    for number in range(4):
        base, new_key, _ = replan.path(7, number == 0)
        busy = replan.busy_row(base)
        add = replan.stim.exact(OP_EXACT_ADD, new_key)
        younger = [replan.stim.exact(OP_EXACT_MODIFY, busy[i % WAYS]) for i in range(32)]
        expected = replan.expected(younger + [add])
        replans, replan.search_writes = env.replans, 0
        env.add_commands([add] + younger)
        await env.wait_all(20000)
        assert [cmd.result for cmd in younger + [add]] == expected, number
        assert add.result[0] == DONE and add.result[1] >> INFO_MOVES_LSB == 7, add.result
        dut._log.info(f"round {number}: add with 7 moves {latency(env, add)} cycles after "
                      f"fetch, {replan.search_writes} writes counted during its search, "
                      f"{env.replans - replans} plans made again")
        assert replan.search_writes > WRITE_LOG_DEPTH, \
            f"round {number}: only {replan.search_writes} writes during the search"
        assert env.replans == replans, f"round {number}: {env.replans - replans} plans made again"
    env.final_checks()


@cocotb.test()
async def test_write_on_searched_set(dut):
    """An add searches a two-move path and a younger modify rewrites a rule of its candidate
    set during the search. The add plans again, and its outcome is that of the unit model
    on the table after the modify."""
    env, replan = await start(dut, seed=82, delay=(20, 20))
    cocotb.start_soon(env.producer(burst=(2, 2), gap=(0, 0)))
    for number in range(6):
        _, new_key, candidates = replan.path(2, number == 0)
        way = env.rng.randrange(WAYS)
        add = replan.stim.exact(OP_EXACT_ADD, new_key)
        modify = replan.stim.exact(OP_EXACT_MODIFY, candidates[way])
        expected = replan.expected([modify, add])
        replans = env.replans
        env.add_commands([add, modify])
        await env.wait_all(20000)
        assert [modify.result, add.result] == expected, (number, modify.result, add.result)
        dut._log.info(f"round {number}: modify of way {way}, add with "
                      f"{add.result[1] >> INFO_MOVES_LSB} moves {latency(env, add)} cycles "
                      f"after fetch, {env.replans - replans} plans made again")
        assert env.replans > replans, f"round {number}: the add did not plan again"
    env.final_checks()

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    def test_nfm_cmd_replan():
        nfm_runner, files = bench.sources()
        nfm_runner.run(
            toplevel="nfm_cmd",
            test_module="test_nfm_cmd_replan",
            sources=files,
            test_dir=Path(__file__).resolve().parent,
        )
