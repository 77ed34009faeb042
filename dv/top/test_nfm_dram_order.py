# =============================================================================
# test_nfm_dram_order.py : record traffic with DRAM fills out of order
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import RisingEdge
from cocotbext.axi.constants import AxiResp

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import Flow, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261225
DIRTY_SETS = 64
CACHE_SETS = 1024
CACHE_WAYS = 8
COLD_FLOWS = 240
HOT_FLOWS = 8
TRAFFIC_FRAMES = 300
EXPORT_RING = 3
INSTRUCTIONS = (m.INSTR_NETFLOW, m.INSTR_NETFLOW_EXT, m.INSTR_TCP_FLAGS, m.INSTR_INTERARRIVAL)

# =============================================================================
# DRAM read slave with a random round trip per read
# =============================================================================


class ReorderedFills:
    """Takes over the responses of the DRAM read slave. Each read is answered after its own
    random round trip, so a later read often returns before an earlier one."""

    def __init__(self, env, rng, low, high):
        self.env = env
        self.rng = rng
        self.low, self.high = low, high
        self.due = {}
        self.answered = 0
        self.overtaken = 0
        read_if = env.dram.read_if
        self.read_if = read_if
        if read_if.responder is not None:
            read_if.responder.cancel()
        read_if.responder = cocotb.start_soon(self._respond())

    async def _respond(self):
        env, read_if = self.env, self.read_if
        while True:
            await RisingEdge(env.dut.clk)
            for entry in read_if.pending:
                if entry not in self.due:
                    self.due[entry] = env.cycle + self.rng.randint(self.low, self.high)
            ready = [entry for entry in read_if.pending if self.due[entry] <= env.cycle]
            if not ready:
                continue
            entry = min(ready, key=self.due.get)
            self.overtaken += entry is not read_if.pending[0]
            read_if.pending.remove(entry)
            del self.due[entry]
            _, arid, address = entry
            response = read_if.r_channel._transaction_obj()
            response.rid = arid
            response.rlast = 1
            response.rdata = int.from_bytes(read_if.memory.read(address, 64), "little")
            response.rresp = AxiResp.OKAY
            await read_if.r_channel.send(response)
            self.answered += 1
            read_if.busy_ids.discard(arid)
            env.dram.close_transaction(address)


def ready_gaps(rng, chance):
    while True:
        yield rng.random() < chance

# =============================================================================
# 1. Out-of-order fills behind a dirty cache
# =============================================================================


@pyuvm.test()
class DramFillsOutOfOrder(NfmBaseTest):
    """A cache with 64 sets full of dirty lines, then record traffic of all four instructions on both
    ports while DRAM answers reads out of order, in 20 to 400 cycles, with ready gaps on AR,
    AW and W and write responses of 20 to 300 cycles. Cold flows miss and evict, hot flows
    chain on their fills. After a flush every touched record in DRAM equals the model."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        await env.configure(size_log2=20)
        await env.commands.configure(size_log2=10)

        # Every line of the first 64 sets valid and dirty, with no DRAM access
        for way in range(CACHE_WAYS):
            await env.commands.run(m.record_command(m.OP_RECORD_INVALIDATE, 0, CACHE_SETS * way, DIRTY_SETS))

        # Cold flows on other records of those sets, hot flows on records of their own
        cold = [Flow(number % 2, 2000 + number, kind=number % 3) for number in range(COLD_FLOWS)]
        hot = [Flow(number % 2, 3000 + number, kind=0) for number in range(HOT_FLOWS)]
        rules = {}
        for number, flow in enumerate(cold):
            record = number % DIRTY_SETS + CACHE_SETS * (CACHE_WAYS + number // DIRTY_SETS)
            rules[flow] = record_action(record, EXPORT_RING, INSTRUCTIONS[number % 4])
        for number, flow in enumerate(hot):
            rules[flow] = record_action(64 * number + 5, EXPORT_RING, INSTRUCTIONS[number % 4])
        for flow, action in rules.items():
            await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, flow.key(), action), doorbell=False)
        await env.commands.doorbell()
        await env.wait_until(lambda: not env.commands.pending, 40000, "rule adds", step=64)

        # DRAM out of order, with ready gaps and slow write responses
        fills = ReorderedFills(env, random.Random(SEED + 1), 20, 400)
        dram = env.dram
        dram.read_if.ar_channel.set_pause_generator(ready_gaps(random.Random(SEED + 2), 0.3))
        dram.write_if.aw_channel.set_pause_generator(ready_gaps(random.Random(SEED + 3), 0.3))
        dram.write_if.w_channel.set_pause_generator(ready_gaps(random.Random(SEED + 4), 0.3))
        dram.write_if.b_latency = (20, 300)

        # Cold flows come back while their fills or write-backs are out, hot flows all along
        traffic = [[], []]
        for _ in range(2 * TRAFFIC_FRAMES):
            flow = rng.choice(hot) if rng.random() < 0.3 else rng.choice(cold[:COLD_FLOWS // 2 + rng.randrange(COLD_FLOWS // 2)])
            traffic[flow.port].append(flow.sent(rng.choice((60, 64, 65, 100, 300)),
                                                rng.choice((0x02, 0x10, 0x11, 0x18, 0x04))))
        senders = [cocotb.start_soon(env.rx[port].send_paced(traffic[port], env, rate=0.5))
                   for port in range(m.PORTS)]
        for sender in senders:
            await sender
        await env.drain(100000)
        await env.fence(100000)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=200000)

        touched = sorted({result.action.record_index for result in env.results if result.fate == "aggregated"})
        wrong = [index for index in touched if dram.read_record(index) != env.model.records.get(index)]
        env.check(not wrong, f"{len(wrong)} of {len(touched)} records in DRAM differ from the model "
                             f"after a flush, first {wrong[:4]}")
        env.check(fills.overtaken >= 50, f"only {fills.overtaken} of {fills.answered} fills returned ahead "
                                         f"of an older read")
        for flow in hot:
            await env.export_records(rules[flow].record_index, 1)
        counters = await env.finish()
        report(env, [f"out-of-order fills: {fills.answered} reads, {fills.overtaken} ahead of an older one, "
                     f"{dram.writes} writes, {len(touched)} records checked, CACHE_MISS "
                     f"{counters[m.CNT_CACHE_MISS]}, WRITEBACKS {counters[m.CNT_WRITEBACKS]}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_dram_order"))
    def test_nfm_dram_order(testcase):
        run_module("test_nfm_dram_order", testcase=testcase)
