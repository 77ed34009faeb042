# =============================================================================
# test_nfm_cuckoo_depth.py : CUCKOO_DEPTH values outside 1 to 8
# =============================================================================

import os
import random
import sys
from pathlib import Path

import pytest
import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402
from test_nfm_commands import DisplacementChain, SlotPool, SlotSolver, target_flows  # noqa: E402

SEED = 20261228

# =============================================================================
# 1. Depth 0 acts as 1 and depth 15 as 8
# =============================================================================


@pyuvm.test()
class CuckooDepthClamp(NfmBaseTest):
    """With the stash full, adds whose only path has 1, 2, 8 and 9 moves. At a depth setting
    of 0 the one-move path is taken and the two-move add fails, and at 15 the eight-move path
    is taken and the nine-move add fails."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        await env.configure(commit={m.REG_CUCKOO_DEPTH: 0})
        await env.wait_exact_clear()
        solver, pool = SlotSolver(rng), SlotPool(rng)
        lengths = (1, 2, 8, 9)
        flows = target_flows(solver, len(lengths), 4000)
        for flow in flows:
            for way, index in enumerate(solver.hash.indices(flow.key().pack())):
                pool.claim(way, index)
        chains = [DisplacementChain(solver, pool, flow.key(), length, 1) for flow, length in zip(flows, lengths)]

        # Stash full, with no way out for a stash move
        closed = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
        for _ in range(m.EXACT_WAYS + m.STASH_ENTRIES):
            await env.add_exact(solver.key(closed), m.Action(kind=m.ACT_DROP))
        for chain in chains:
            for key in chain.setup_order():
                await env.add_exact(key, m.Action(kind=m.ACT_DROP))
            for step, key in enumerate(chain.chain, start=1):
                where = env.model.exact.where.get(key.pack())
                if where != chain.planned(step):
                    raise CheckFailure(f"chain of {chain.length}: rule {step} at {where}, planned {chain.planned(step)}")

        outcomes = []
        for depth, pair in ((0, chains[:2]), (15, chains[2:])):
            await env.commit({m.REG_CUCKOO_DEPTH: depth})
            seen = await env.csr.read(m.REG_CUCKOO_DEPTH + m.IN_FORCE_OFFSET)
            env.check(seen == min(max(depth, 1), 8), f"in-force CUCKOO_DEPTH {seen} after writing {depth}")
            for chain, expected in zip(pair, (m.DONE, m.INSERT_FAIL)):
                command = await env.add_exact(chain.new_key, m.Action(kind=m.ACT_DROP))
                status, moves = command.completion["flags"], command.moves
                env.check(status == expected and (status != m.DONE or moves == chain.length),
                          f"depth {depth}: add with a path of {chain.length} completed with status {status} "
                          f"after {moves} moves")
                outcomes.append(f"depth {depth}, path {chain.length}: status {status}, {moves} moves")
        counters = await env.finish()
        env.check(counters[m.CNT_INSERT_FAIL] == 2, f"INSERT_FAIL {counters[m.CNT_INSERT_FAIL]}")
        report(env, ["cuckoo depth clamp: " + "; ".join(outcomes)])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_cuckoo_depth"))
    def test_nfm_cuckoo_depth(testcase):
        run_module("test_nfm_cuckoo_depth", testcase=testcase)
