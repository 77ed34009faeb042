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
from nfm_tb import NfmBaseTest, report  # noqa: E402
from test_nfm_commands import chains_behind_full_stash  # noqa: E402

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
        chains = await chains_behind_full_stash(env, rng, (1, 2, 8, 9), 4000)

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
