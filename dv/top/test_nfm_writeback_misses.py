# =============================================================================
# test_nfm_writeback_misses.py : misses on records whose write-back is in flight
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import Flow, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402
from test_nfm_held_fills import DramLog  # noqa: E402

SET_RECORD = 77
SET_FLOWS = 12
ROUNDS = 20
EXPORT_RING = 4
INSTRUCTIONS = (m.INSTR_NETFLOW, m.INSTR_NETFLOW_EXT, m.INSTR_TCP_FLAGS, m.INSTR_INTERARRIVAL)

# =============================================================================
# 1. One set thrashed by twelve records with slow write responses
# =============================================================================


@pyuvm.test()
class MissDuringWriteBack(NfmBaseTest):
    """Twelve flows whose records share cache set 77 are sent round robin, so that every
    update misses and evicts a dirty line. Write responses take 200 to 500 cycles, so a
    record is often missed again while its own write-back waits for its B response. DRAM
    must never see a second transaction on such a record, and after a flush every record
    in DRAM equals the model."""

    async def body(self):
        env = self.env
        await env.configure(size_log2=20)
        flows = [Flow(number % 2, 2500 + number, kind=number % 2) for number in range(SET_FLOWS)]
        records = [SET_RECORD + 1024 * number for number in range(SET_FLOWS)]
        for number, flow in enumerate(flows):
            await env.add_exact(flow.key(), record_action(records[number], EXPORT_RING, INSTRUCTIONS[number % 4]))

        log = DramLog(env)
        env.dram.write_if.b_latency = (200, 500)
        sent = [[], []]
        for _ in range(ROUNDS):
            for flow in flows:
                sent[flow.port].append(flow.sent(60 + (4 * len(sent[flow.port])) % 200, 0x10 | len(sent[flow.port]) % 4))
        senders = [cocotb.start_soon(env.rx[port].send_paced(sent[port], env, rate=0.15))
                   for port in range(m.PORTS)]
        for sender in senders:
            await sender
        await env.drain(100000)
        await env.fence(100000)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=100000)

        # Frames that arrived while their record's write-back waited for its response
        during = 0
        for port in range(m.PORTS):
            for frame in sent[port]:
                index = frame.result.action.record_index
                opens = log.cycles(index, "open", "write")
                closes = log.cycles(index, "close", "write")
                during += any(start <= frame.last_cycle < end for start, end in zip(opens, closes))
        env.check(during >= 20, f"only {during} frames met their record's write-back in flight")
        wrong = [index for index in records if env.dram.read_record(index) != env.model.records.get(index)]
        env.check(not wrong, f"records {wrong} in DRAM differ from the model after a flush")
        for index in records:
            await env.export_records(index, 1)
        counters = await env.finish()
        report(env, [f"misses during write-back: {sum(map(len, sent))} frames on one set, {during} with "
                     f"their record's write-back in flight, DRAM reads {env.dram.read_if.reads}, "
                     f"writes {env.dram.writes}, CACHE_MISS {counters[m.CNT_CACHE_MISS]}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_writeback_misses"))
    def test_nfm_writeback_misses(testcase):
        run_module("test_nfm_writeback_misses", testcase=testcase)
