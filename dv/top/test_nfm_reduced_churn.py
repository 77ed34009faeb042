# =============================================================================
# test_nfm_reduced_churn.py : rule update latency at the layout size
# =============================================================================

import os
import random
import sys
from pathlib import Path

import pytest
import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))

# The reduced module sets the model and testbench to the layout size on import
# in the simulation, so it is imported before the modules that build on them.
from test_nfm_reduced import HASH_W, reduced_sizes  # noqa: E402
from nfm_stimulus import m  # noqa: E402
from nfm_tb import CheckFailure  # noqa: E402
from test_nfm_commands import HASH_BITS, SlotPool, SlotSolver  # noqa: E402
from test_nfm_corners import closed_group  # noqa: E402
from test_nfm_search_latency import SearchChurn, setting  # noqa: E402

SEED = 20261230
LONG = os.environ.get("NFM_LONG") == "1"

SHORT_CYCLES = 5000
LONG_CYCLES = "20000"
# Seeds of the long runs beside that of ReducedSearchChurn
CHURN_SEEDS = (20264230, 20265230, 20269230, 20270230)
CLOSED_STASH_RULES = 2

# =============================================================================
# Closed slot tuple at the reduced size
# =============================================================================


class ReducedSolver(SlotSolver):
    """SlotSolver for ways of fewer slots, whose index is the top bits of the hash."""

    def key(self, indices):
        shift = HASH_W - (m.EXACT_WAY_ENTRIES.bit_length() - 1)
        target = sum((index << shift) << (HASH_BITS * way) for way, index in enumerate(indices))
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


def partly_closed_rules(rng):
    """Keys of one slot tuple for its four slots and CLOSED_STASH_RULES stash entries."""
    solver = ReducedSolver(rng)
    pool = SlotPool(rng)
    slots = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
    keys = closed_group(solver, slots)
    while len(keys) < m.EXACT_WAYS + CLOSED_STASH_RULES:
        key = solver.key(slots)
        if key not in keys:
            keys.append(key)
    return keys

# =============================================================================
# Adds and deletes every 16 cycles on the reduced table at 85 % load
# =============================================================================


@pyuvm.test()
class ReducedSearchChurn(SearchChurn):
    """SearchChurn on the exact table of the layout runs, four ways of 256 slots and a stash
    of four entries, filled to 85 % (870 rules). The stable rules start with a closed slot
    tuple that holds its four slots and two stash entries, and random IPv4 keys make up the
    rest. Adds whose slots are taken share the other two stash entries, so some are placed
    there and some must search while both are in use."""

    seed = setting("NFM_CHURN_SEED", SEED)
    cycles = SHORT_CYCLES
    hash_bits = HASH_BITS
    closed_stash = 0

    def table_slots(self, hash_bits):
        return m.EXACT_WAYS * m.EXACT_WAY_ENTRIES

    def stable_rules(self, source, per_port):
        """The stable rules, led by the partly closed tuple, and the traffic on the others."""
        rules, traffic = super().stable_rules(source, per_port)
        self.closed = partly_closed_rules(random.Random(self.seed + 2))
        return [(key, m.Action(kind=m.ACT_DROP)) for key in self.closed] + rules, traffic

    async def lookups(self, env, keys, block_keys):
        adds = [command for command in env.commands.history if command.data[0] == m.OP_EXACT_ADD]
        places = [command.completion["time"] & 0xF for command in adds[:len(self.closed)]]
        env.check(sorted(places) == list(range(len(self.closed))),
                  f"closed tuple {self.closed[0]}: adds took places {places}")

        # The closed rules are IPv6 keys, so they go out in their own frames
        closed = set(self.closed)
        await super().lookups(env, [key for key in keys if key not in closed],
                              block_keys + self.closed)


class SeededReducedChurn(ReducedSearchChurn):
    """The long run of ReducedSearchChurn on a seed of its own, for 20,000 cycles."""

    cycles = int(LONG_CYCLES)


@pyuvm.test(skip=not LONG)
class ReducedChurnSeed20264230(SeededReducedChurn):
    seed = 20264230


@pyuvm.test(skip=not LONG)
class ReducedChurnSeed20265230(SeededReducedChurn):
    seed = 20265230


@pyuvm.test(skip=not LONG)
class ReducedChurnSeed20269230(SeededReducedChurn):
    seed = 20269230


@pyuvm.test(skip=not LONG)
class ReducedChurnSeed20270230(SeededReducedChurn):
    seed = 20270230

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:

    def run_churn(extra_env=None, testcase="ReducedSearchChurn"):
        import nfm_runner
        from test_nfm_top import sources

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment = {"NFM_REPORT_DIR": str(build_root)}
        environment.update(extra_env or {})
        # Same sources, sizes and flags as test_nfm_reduced, so that the two share one build
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_reduced_churn", sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_reduced",
                       parameters=reduced_sizes(), testcase=[testcase],
                       extra_env=environment, model_make_flags="OPT_FAST=-O0")

    def test_nfm_reduced_churn():
        run_churn()

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the long runs")
    def test_nfm_reduced_churn_long():
        run_churn({"NFM_TARGET_CYCLES": LONG_CYCLES})

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the long runs")
    @pytest.mark.parametrize("testcase", [f"ReducedChurnSeed{seed}" for seed in CHURN_SEEDS])
    def test_nfm_reduced_churn_seeds(testcase):
        run_churn(testcase=testcase)
