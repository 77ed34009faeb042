# =============================================================================
# test_nfm_chain_fail.py : failed add beside a path no walk follows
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

# The reduced module sets the model and testbench to the layout size on import in the
# simulation, so at that size it is imported before the modules that build on them.
REDUCED = os.environ.get("NFM_CHAIN_SIZE") == "reduced"
if REDUCED:
    from test_nfm_reduced_churn import ReducedSolver  # noqa: E402

from nfm_stimulus import delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, SentFrame, report  # noqa: E402
from test_nfm_commands import SlotPool, SlotSolver  # noqa: E402
from test_nfm_corners import key_frame  # noqa: E402
from test_nfm_search_latency import ClosedBlock, host_read_latency  # noqa: E402

SEED = 20261231
DEPTH = 8
CHAIN_MOVES = 8
FREE_WAY = 3
START_WAYS = (0, 1, 2)
OFFSETS = (0, 4, 8, 12, 16, 20, 24)
TRAFFIC_RATE = 0.4
RULE_CHANNEL = 4
DEFAULT_CHANNEL = 15
ROUND_GAP = 64

# =============================================================================
# Rule layout
# =============================================================================


def onward_way(walk, slots, path_ways):
    """Way through which a walk goes on from a rule with the given slots (section 6.4)."""
    first = slots[0] & 3 if walk >= 2 else 0
    for step in range(m.EXACT_WAYS):
        way = (first + step) % m.EXACT_WAYS
        if way not in path_ways:
            return way
    return None


class HiddenChain:
    """Eight rules leading by eight moves from slot X in way `start` to a free slot in way 3.
    Each rule has its other two slots in the block, and the walk that starts at X turns into
    the block at its first step, so no walk follows the chain. An add whose slots are X and
    the block's slots in the other ways has no path."""

    def __init__(self, rng, solver, pool, block, start):
        self.start = start
        self.block = block
        self.solver = solver

        # The first rule's next slot lies in a way the walk from X does not take. Walks 2
        # and 3 start their way order at the rule's way 0 index, so from way 2 the next slot
        # stays out of way 0 and that index is the block's.
        onward = onward_way(start, block.slots, {start})
        choices = [way for way in range(m.EXACT_WAYS)
                   if way not in (start, onward) and (start < 2 or way != 0)]
        self.ways = [start, rng.choice(choices)]
        while len(self.ways) < CHAIN_MOVES:
            self.ways.append(rng.choice([way for way in range(m.EXACT_WAYS) if way != self.ways[-1]]))
        if self.ways[-1] == FREE_WAY:
            self.ways[-1] = rng.choice([way for way in range(m.EXACT_WAYS)
                                        if way not in (FREE_WAY, self.ways[-2])])
        self.ways.append(FREE_WAY)
        self.indices = [pool.fresh(way) for way in self.ways]

        self.rules = []
        for step in range(1, CHAIN_MOVES + 1):
            slots = list(block.slots)
            slots[self.ways[step - 1]] = self.indices[step - 1]
            slots[self.ways[step]] = self.indices[step]
            self.rules.append(solver.key(slots))
        first = solver.hash.indices(self.rules[0].pack())
        if onward_way(start, first, {start}) == self.ways[1]:
            raise CheckFailure(f"chain from way {start}: the walk from X follows the chain")

    def failing_key(self):
        """A new key on X and the block's slots in the other three ways."""
        slots = list(self.block.slots)
        slots[self.start] = self.indices[0]
        return self.solver.key(slots)

    def setup_order(self):
        # From the free end, so that each rule finds only its planned slot free
        return self.rules[::-1]

    def check_placed(self, model):
        for step, key in enumerate(self.rules, start=1):
            planned = ("way", self.ways[step - 1], self.indices[step - 1])
            where = model.exact.where.get(key.pack())
            if where != planned:
                raise CheckFailure(f"chain from way {self.start}: rule {step} at {where}, planned {planned}")
        if self.indices[-1] in model.exact.slots[FREE_WAY]:
            raise CheckFailure(f"chain from way {self.start}: its end slot is taken")


class OneMoveAdds:
    """Adds whose walk 0 moves one rule into a free slot of way 1. Each add has its own slot
    in way 0, held by a rule whose way 1 slot is free, and shares three slots held by
    fillers whose other slots are in the block."""

    def __init__(self, solver, pool, block, count):
        self.shared = [pool.fresh(way) for way in range(1, m.EXACT_WAYS)]
        self.fillers = []
        for way, index in enumerate(self.shared, start=1):
            slots = list(block.slots)
            slots[way] = index
            self.fillers.append(solver.key(slots))
        self.movers, self.keys = [], []
        for _ in range(count):
            own, free = pool.fresh(0), pool.fresh(1)
            self.movers.append(solver.key([own, free] + list(block.slots[2:])))
            self.keys.append(solver.key([own] + self.shared))

    def setup_order(self):
        return self.fillers + self.movers

# =============================================================================
# Failed add, alone or beside a one-move add, with or without traffic
# =============================================================================


@pyuvm.test()
class ChainFailAlone(NfmBaseTest):
    """A closed block with the stash full of its rules and three hidden chains, from X in
    ways 0, 1 and 2. An add on each chain's X and the block must complete with insertion
    failed and leave the table unchanged, within 64 cycles of its fetch."""

    offsets = None
    traffic = False
    seed = SEED

    async def body(self):
        env = self.env
        rng = random.Random(self.seed)
        whole = delivery_action(m.ACT_WHOLE, DEFAULT_CHANNEL).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_CUCKOO_DEPTH: DEPTH,
                                    m.REG_DEFAULT_ACTION_LO: whole & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: whole >> 32})
        await env.wait_exact_clear()
        host_read_latency(env, random.Random(self.seed + 100))
        action = delivery_action(m.ACT_TRIM, RULE_CHANNEL, trim_len=16)

        # Block, chains and one-move adds
        solver, pool = (ReducedSolver if REDUCED else SlotSolver)(rng), SlotPool(rng)
        block = ClosedBlock(solver, pool)
        chains = [HiddenChain(rng, solver, pool, block, start) for start in START_WAYS]
        rounds = [(offset, chain) for offset in (self.offsets or (None,)) for chain in chains]
        beside = OneMoveAdds(solver, pool, block, len(rounds)) if self.offsets else None
        await block.fill(env, action)
        for chain in chains:
            for key in chain.setup_order():
                await env.add_exact(key, action)
            chain.check_placed(env.model)
        if beside:
            for key in beside.setup_order():
                await env.add_exact(key, action)
        held = block.group + block.stash + [key for chain in chains for key in chain.rules]
        held += beside.setup_order() if beside else []

        # Lookups of the held rules on both ports
        stopped = []
        senders = []
        if self.traffic:
            images = [[key_frame(key, port).data for key in held] for port in range(m.PORTS)]
            traffic_rng = random.Random(self.seed + 200)

            def lookups(port):
                while not stopped:
                    yield SentFrame(port, traffic_rng.choice(images[port]))

            senders = [cocotb.start_soon(env.rx[port].send_paced(lookups(port), env, rate=TRAFFIC_RATE))
                       for port in range(m.PORTS)]
            await ClockCycles(env.dut.clk, 200)

        # One round per chain and offset
        failed_keys, lines = [], []
        for number, (offset, chain) in enumerate(rounds):
            key = chain.failing_key()
            data = m.exact_command(m.OP_EXACT_ADD, 0, key, action)
            other = None
            if offset is None:
                failed = await env.commands.submit(data, doorbell="posted")
            elif offset == 0:
                failed = await env.commands.submit(data, doorbell=False)
            else:
                failed = await env.commands.submit(data, doorbell="posted")
                await ClockCycles(env.dut.clk, offset)
            if offset is not None:
                other = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, beside.keys[number], action),
                                                  doorbell="posted")
            await env.commands.wait(failed)
            failed_keys.append(key)
            env.check(failed.expected.status == m.INSERT_FAIL,
                      f"model gives status {failed.expected.status} for the add on chain {chain.start}")
            self.check_outcome(failed, f"round {number}: add on X in way {chain.start}")
            line = (f"  X in way {chain.start}: failed add status {failed.completion['flags']}, "
                    f"latency {failed.latency} of {failed.bound}")
            if other is not None:
                await env.commands.wait(other)
                env.check((other.expected.status, other.expected.displaced) == (m.DONE, 1),
                          f"model gives status {other.expected.status} after "
                          f"{other.expected.displaced} moves for the one-move add")
                self.check_outcome(other, f"round {number}: one-move add")
                bound = env.commands.full_bound(other)
                line += (f", one-move add fetched {other.fetched - failed.fetched:+d} (offset {offset}), "
                         f"{other.moves} moves, latency {other.latency} of {bound[0] if bound else None}")
            lines.append(line)
            await ClockCycles(env.dut.clk, ROUND_GAP)

        stopped.append(True)
        for sender in senders:
            await sender

        # Final table through lookups
        probes = held + failed_keys + (beside.keys if beside else [])
        for port in range(m.PORTS):
            await env.rx[port].send_paced([key_frame(key, port) for key in probes], env, rate=0.5)
        await env.drain()
        counters = await env.finish()
        env.check(counters[m.CNT_INSERT_FAIL] == len(rounds),
                  f"INSERT_FAIL {counters[m.CNT_INSERT_FAIL]} after {len(rounds)} failed adds")
        size = "reduced" if REDUCED else "full"
        report(env, [f"{type(self).__name__} at {size} size, block {block.slots}:"] + lines)

    def check_outcome(self, command, what):
        expected = command.expected
        info = m.completion_info(m.OP_EXACT_ADD, expected.status, expected.info, expected.displaced)
        seen = (command.completion["flags"], command.completion["time"])
        self.env.check(seen == (expected.status, info),
                       f"{what}: status {seen[0]} info {seen[1]:#x}, model status {expected.status} "
                       f"info {info:#x}")


@pyuvm.test()
class ChainFailBeside(ChainFailAlone):
    """ChainFailAlone with an add of one move on other slots fetched 0 to 24 cycles after
    each failed add. Its bound is 128 cycles."""

    offsets = OFFSETS
    seed = SEED + 1


@pyuvm.test()
class ChainFailTraffic(ChainFailAlone):
    """ChainFailAlone under random lookups of the held rules at 40 % of line rate on both
    ports."""

    traffic = True
    seed = SEED + 2


@pyuvm.test()
class ChainFailTrafficBeside(ChainFailBeside):
    """ChainFailBeside under random lookups of the held rules at 40 % of line rate on both
    ports."""

    traffic = True
    seed = SEED + 3

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_chain_fail"))
    def test_nfm_chain_fail(testcase):
        run_module("test_nfm_chain_fail", testcase=testcase)

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_chain_fail"))
    def test_nfm_chain_fail_reduced(testcase):
        import nfm_runner
        from test_nfm_reduced import reduced_sizes
        from test_nfm_top import sources

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        # Same sources, sizes and flags as test_nfm_reduced, so that the two share one build
        nfm_runner.run(toplevel="nfm_top", test_module="test_nfm_chain_fail", sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_reduced",
                       parameters=reduced_sizes(), testcase=[testcase],
                       extra_env={"NFM_REPORT_DIR": str(build_root), "NFM_CHAIN_SIZE": "reduced"},
                       model_make_flags="OPT_FAST=-O0")
