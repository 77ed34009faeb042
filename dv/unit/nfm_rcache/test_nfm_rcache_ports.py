# =============================================================================
# test_nfm_rcache_ports.py : record cache tests on the ports only
# =============================================================================

import os
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE))

from rcache_env import RECORDS, SETS, CheckFailure, Env, make_op  # noqa: E402
from rcache_model import (  # noqa: E402
    ROP_EXPORT,
    ROP_EXPORT_RESET,
    ROP_FENCE,
    ROP_INVALIDATE,
    ROP_TIMEOUT,
)
from test_nfm_rcache import SEED, Flows, finish, offer_packets, one_set  # noqa: E402

IDLE = SimpleNamespace(value=0)


class PortView:
    """The unit as its ports show it. The record arbiter signals that the RTL
    environment reads are hidden and read as idle."""

    hidden = ("fifo_count", "arb_fifo_ready", "fifo_arb_valid")

    def __init__(self, dut):
        self.dut = dut

    def __getattr__(self, name):
        if name in self.hidden:
            return IDLE
        return getattr(self.dut, name)


class PortEnv(Env):
    """Applies each packet update to the model when its port takes it. Only one
    stream is busy at a time and a flush separates them, so the order at the
    port is the order of the record arbiter."""

    def __init__(self, dut, seed):
        super().__init__(PortView(dut), seed)

    def sample(self):
        super().sample()
        while self.fifo:
            op = self.fifo.popleft()
            if op["kind"] == ROP_FENCE:
                self.fences_expected += 1
            else:
                self.apply(op)

    def drained(self):
        return True


@cocotb.test()
async def test_ports_updates_commands_flush(dut):
    """Updates on a set with more records than ways and on scattered records,
    then record commands, then updates again, each phase ended by a flush.
    Every export, completion, counter and DRAM record matches the model."""
    env = PortEnv(dut, SEED + 41)
    await env.start(30_000)
    rng = env.rng
    flows = Flows(rng)
    env.dram.ar_ready_rate = 0.7
    env.dram.aw_ready_rate = 0.6
    env.dram.w_ready_rate = 0.6
    records = one_set(5, 7) + [rng.randrange(RECORDS) for _ in range(10)]

    ops = [flows.update(rng.choice(records)) for _ in range(150)]
    ops.insert(70, make_op(ROP_FENCE, 0))
    await offer_packets(env, ops, rate=0.6)
    await env.flush()

    for index in rng.sample(records, 12):
        kind = rng.choice((ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE))
        env.commands.append(make_op(kind, index, slot=rng.randrange(4)))
    await env.wait_idle()
    await env.flush()

    await offer_packets(env, [flows.update(rng.choice(records)) for _ in range(60)], rate=0.5)
    await finish(env)
    if env.counters.get(60, 0) == 0 or env.counters.get(61, 0) == 0:
        raise CheckFailure(f"traffic missed hits or misses: {env.counters}")
    if not env.exports or env.dram.writes_issued == 0:
        raise CheckFailure("no export or no write-back")
    dut._log.info(f"{env.accepted} operations, {env.export_count} exports, "
                  f"{env.dram.writes_issued} write-backs, counters {env.counters}, {SETS} sets")


@cocotb.test()
async def test_ports_timeouts(dut):
    """Timeout checks over records with packets at spread times, with one
    channel refusing credit in the first pass, then passes at later times and
    with the timeouts off. Time moves only after a flush, while the unit is idle."""
    env = PortEnv(dut, SEED + 42)
    await env.start(30_000)
    rng = env.rng
    flows = Flows(rng)
    records = [rng.randrange(RECORDS) for _ in range(24)]
    for index in records:
        flows.rules[index] = (rng.randrange(4), rng.choice((1, 2)))
    ops = []
    for index in records:
        flows.stamp = 1_000_000 + rng.randrange(0, 200_000, 1000)
        ops += [flows.update(index) for _ in range(rng.randint(1, 3))]
    await offer_packets(env, ops, rate=0.7)
    await env.flush()

    env.ptp = 1_500_000
    env.inactive = 400_000
    env.active = 20_000
    env.refuse = {2}
    for index in records:
        env.checks.append(make_op(ROP_TIMEOUT, index))
    await env.wait_idle()
    await env.flush()
    env.refuse = set()
    env.ptp = 1_900_000
    for index in records:
        env.checks.append(make_op(ROP_TIMEOUT, index))
    await env.wait_idle()
    await env.flush()
    env.inactive = 0
    env.active = 0
    for index in records:
        env.checks.append(make_op(ROP_TIMEOUT, index))
    await env.wait_idle()
    await finish(env)
    if not env.model.retries or not env.exports:
        raise CheckFailure("no timeout check was refused, or none exported")
    dut._log.info(f"{env.accepted} operations, {env.export_count} exports, "
                  f"{env.model.retries} refused")


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_nfm_rcache_ports():
        import nfm_runner
        from test_nfm_rcache import SMALL_SIZES, rcache_sources

        sizes = ",".join(str(SMALL_SIZES[name]) for name in
                         ("CACHE_SET_COUNT", "CACHE_WAY_COUNT", "TRACKER_COUNT", "RECORD_COUNT"))
        nfm_runner.run(
            toplevel="nfm_rcache",
            test_module="test_nfm_rcache_ports",
            sources=rcache_sources(),
            test_dir=HERE,
            parameters=SMALL_SIZES,
            extra_env={"NFM_RCACHE_SIZES": sizes},
            build_name="nfm_rcache_small",
        )
