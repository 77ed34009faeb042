# =============================================================================
# test_nfm_cmd_closed.py : searches on closed and open blocks
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import test_nfm_cmd as bench  # noqa: E402

from nfm_cmd_models import (  # noqa: E402
    DONE, INFO_MOVES_LSB, INSERT_FAIL, OP_EXACT_ADD, OP_EXACT_DELETE, STASH, WAYS)

# Reads of one search that stops after the first level: the candidate read,
# the first read of every walk and at most one more read per walk sent before
# the last first result is back
FIRST_LEVEL_READS = 1 + 2 * WAYS

# =============================================================================
# Table contents
# =============================================================================


class Blocks(bench.PathRows):
    """Rows of four rules, one per way, whose candidates all lie in one row."""

    def block_rule(self, row, odd_way=None, odd_row=None):
        key = bench.random_key(self.env.rng)
        for way in range(WAYS):
            self.mapping[(bench.key_int(key), way)] = odd_row if way == odd_way else row
        return key

    def closed(self, row):
        """A full closed block at the row, and a new key whose candidates are its slots."""
        rules = [self.block_rule(row) for _ in range(WAYS)]
        for way, key in enumerate(rules):
            self.place(key, (way, row))
        return self.block_rule(row), rules

    def open(self, row, rule_way, odd_way, odd_row):
        """As closed, but the rule at way rule_way has its odd_way candidate in odd_row."""
        rules = []
        for way in range(WAYS):
            if way == rule_way:
                key = self.block_rule(row, odd_way, odd_row)
            else:
                key = self.block_rule(row)
            self.place(key, (way, row))
            rules.append(key)
        return self.block_rule(row), rules

    def fill_stash(self):
        env = self.env
        for i in range(STASH):
            env.model.stash[i], env.exact.stash[i] = self.entry(bench.random_key(env.rng))


def expected_outcome(env, cmd):
    """Status and info the table model gives the command on the table as it stands."""
    status, info, _ = env.model.snapshot().apply(cmd)
    return status, info


def latency(env, cmd):
    return env.completion_cycles[cmd.index] - env.fetch_cycles[cmd.index]


async def closed_bench(dut, seed, ready_chance, delay):
    env = bench.Env(dut, seed=seed)
    env.exact.ready_chance = ready_chance
    env.exact.delay = delay
    env.completion_ready_chance = 1.0
    await env.start()
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(0, 0)))
    return env

# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
@cocotb.parametrize(load=["quiet", "busy"])
async def test_closed_block_fail(dut, load):
    """Adds whose candidates are a full closed block, stash full: insertion failed
    within 64 cycles of fetch, after no more than one level of walk reads."""
    if load == "quiet":
        env = await closed_bench(dut, 71, 1.0, (8, 8))
    else:
        env = await closed_bench(dut, 72, 0.48, (8, 12))
    stim = bench.Stimulus(env.rng, keys=0)
    blocks = Blocks(env)
    blocks.fill_stash()
    latencies = []
    for number in range(12):
        new_key, _ = blocks.closed(3000 + 16 * number)
        cmd = stim.exact(OP_EXACT_ADD, new_key)
        expected = expected_outcome(env, cmd)
        assert expected == (INSERT_FAIL, 0), f"model outcome {expected} on a closed block"
        reads = env.exact.reads
        env.add_commands([cmd])
        await env.wait_all(4000)
        assert cmd.result == expected, (number, cmd.result, expected)
        assert not cmd.writes, f"round {number}: writes {cmd.writes[:2]}"
        made = env.exact.reads - reads
        assert WAYS + 1 <= made <= FIRST_LEVEL_READS, \
            f"round {number}: {made} table reads for a closed block"
        latencies.append(latency(env, cmd))
    env.final_checks()
    dut._log.info(f"{load}: closed block adds took {min(latencies)} to {max(latencies)} cycles "
                  f"from fetch to completion")
    assert env.insert_fail_pulses == len(latencies)
    assert max(latencies) <= 64, f"latencies {latencies} past the 64-cycle bound"


@cocotb.test()
async def test_open_block(dut):
    """Blocks where one rule has one candidate outside the block's row. The walks go on
    past the first level and the outcome is the table model's, whether the odd slot is
    free (a path) or in another full closed block (insertion failed)."""
    env = await closed_bench(dut, 73, 0.6, (8, 20))
    stim = bench.Stimulus(env.rng, keys=0)
    blocks = Blocks(env)
    blocks.fill_stash()
    outcomes = {DONE: 0, INSERT_FAIL: 0}
    number = 0
    for rule_way in range(WAYS):
        for odd_way in range(WAYS):
            if odd_way == rule_way:
                continue
            for odd_full in (False, True):
                row = 4000 + 64 * number
                odd_row = row + 32
                number += 1
                if odd_full:
                    blocks.closed(odd_row)
                new_key, _ = blocks.open(row, rule_way, odd_way, odd_row)
                cmd = stim.exact(OP_EXACT_ADD, new_key)
                expected = expected_outcome(env, cmd)
                reads = env.exact.reads
                env.add_commands([cmd])
                await env.wait_all(4000)
                assert cmd.result == expected, \
                    (rule_way, odd_way, odd_full, cmd.result, expected)
                made = env.exact.reads - reads
                if odd_full:
                    assert expected[0] == INSERT_FAIL, expected
                    assert made > FIRST_LEVEL_READS, \
                        f"{made} table reads, so the walks stopped at the first level"
                else:
                    assert expected[0] == DONE and expected[1] >> INFO_MOVES_LSB >= 1, expected
                outcomes[expected[0]] += 1
    env.final_checks()
    dut._log.info(f"open blocks: {outcomes[DONE]} paths, {outcomes[INSERT_FAIL]} failures")


@cocotb.test()
async def test_closed_block_delete_race(dut):
    """An add on a closed block with a delete of one of the block's rules fetched 0 to 45
    cycles behind it. The add fails or takes the freed slot, as the model gives for the
    order in which the two took effect."""
    env = await closed_bench(dut, 74, 0.6, (4, 30))
    stim = bench.Stimulus(env.rng, keys=0)
    blocks = Blocks(env)
    blocks.fill_stash()
    outcomes = []
    for number in range(16):
        new_key, rules = blocks.closed(5000 + 16 * number)
        add = stim.exact(OP_EXACT_ADD, new_key)
        delete = stim.exact(OP_EXACT_DELETE, rules[number % WAYS])
        env.add_commands([add])
        await ClockCycles(dut.clk, 3 * number)
        env.add_commands([delete])
        await env.wait_all(4000)
        assert delete.result == (DONE, 0), delete.result
        assert add.result[0] in (DONE, INSERT_FAIL), add.result
        outcomes.append(add.result[0])
    env.final_checks()
    assert DONE in outcomes and INSERT_FAIL in outcomes, outcomes
    dut._log.info(f"adds beside a delete: {outcomes.count(DONE)} placed, "
                  f"{outcomes.count(INSERT_FAIL)} failed, {env.replans} plans made again")


@cocotb.test()
async def test_closed_block_stash_moves(dut):
    """Stash rules whose candidates are a full closed block find no place. Every delete
    clears the tried bits, and each move then searches one level before it gives up."""
    env = await closed_bench(dut, 75, 1.0, (8, 8))
    stim = bench.Stimulus(env.rng, keys=0)
    blocks = Blocks(env)
    row = 6000
    blocks.closed(row)
    fillers = []
    for number in range(6):
        key = blocks.rule(0, row + 16 + 16 * number, row + 16 + 16 * number)
        blocks.place(key, (0, row + 16 + 16 * number))
        fillers.append(key)
    # The stash rules enter through adds, so that the engine's copy holds them
    adds = [stim.exact(OP_EXACT_ADD, blocks.block_rule(row)) for _ in range(STASH)]
    env.add_commands(adds)
    await env.wait_all(4000)
    assert [c.result for c in adds] == [(DONE, WAYS + i) for i in range(STASH)], \
        [c.result for c in adds]
    await ClockCycles(dut.clk, 400)
    per_delete = []
    for key in fillers:
        reads = env.exact.reads
        env.add_commands([stim.exact(OP_EXACT_DELETE, key)])
        await env.wait_all(4000)
        await ClockCycles(dut.clk, 400)
        per_delete.append(env.exact.reads - reads)
    env.final_checks()
    dut._log.info(f"table reads per delete with {STASH} stash moves behind it: {per_delete}")
    assert env.stash_moves == 0, f"{env.stash_moves} stash moves out of a closed block"
    assert all(env.model.stash[i] is not None for i in range(STASH))
    for made in per_delete:
        assert 1 + STASH * (WAYS + 1) <= made <= 1 + STASH * FIRST_LEVEL_READS, \
            f"{made} table reads for one delete and {STASH} stash move searches"

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    def test_nfm_cmd_closed():
        nfm_runner, files = bench.sources()
        nfm_runner.run(
            toplevel="nfm_cmd",
            test_module="test_nfm_cmd_closed",
            sources=files,
            test_dir=Path(__file__).resolve().parent,
        )
