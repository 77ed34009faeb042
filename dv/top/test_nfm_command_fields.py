# =============================================================================
# test_nfm_command_fields.py : ignored command bytes and IPv4 wildcard prefixes
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import Flow, delivery_action, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261226
DEFAULT_RING = 9
# Action word bits outside every field
UNLISTED_ACTION_BITS = 0xFFF0_0000_FCC0_0008


def junk(rng, data, spans):
    """Random bytes over the spans that the command's opcode ignores."""
    out = bytearray(data)
    for first, last in spans:
        out[first:last] = rng.randbytes(last - first)
    return bytes(out)


def with_action_noise(rng, data):
    out = bytearray(data)
    word = m.le(out, 8, 8) | (rng.getrandbits(64) & UNLISTED_ACTION_BITS)
    m.put_le(out, 8, 8, word)
    return bytes(out)

# =============================================================================
# 1. Ignored bytes and IPv4 prefixes
# =============================================================================


@pyuvm.test()
class CommandFieldsAndIpv4Prefix(NfmBaseTest):
    """Every command with random bytes in its flags, reserved bytes, unused fields and unlisted
    action bits, which must change nothing. Wildcard adds of an IPv4 rule with a prefix above
    32 complete with bad argument and write no rule."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        default = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: default})
        header_spans = [(1, 4)]

        # Exact add, modify and delete with noise, one flow each
        flows = [Flow(port, 1500 + number, kind=number % 3) for number in range(4) for port in range(2)]
        for number, flow in enumerate(flows):
            action = delivery_action(m.ACT_TRIM, 2 + number % 4, 24 + 8 * number)
            data = m.exact_command(m.OP_EXACT_ADD, 0, flow.key(), action)
            await env.commands.run(with_action_noise(rng, junk(rng, data, header_spans + [(56, 64)])))
        modify = m.exact_command(m.OP_EXACT_MODIFY, 0, flows[0].key(), delivery_action(m.ACT_HEADER, 4))
        await env.commands.run(with_action_noise(rng, junk(rng, modify, header_spans + [(56, 64)])))
        delete = m.exact_command(m.OP_EXACT_DELETE, 0, flows[1].key())
        await env.commands.run(junk(rng, delete, header_spans + [(8, 16), (56, 64)]))

        # Wildcard add, modify and delete with noise
        wild_flow = Flow(0, 1600, kind=1)
        other_flow = Flow(1, 1601, kind=1)
        for index, flow in ((10, wild_flow), (11, other_flow)):
            data = m.wild_command(m.OP_WILD_ADD, 0, index, key=flow.key(),
                                  action=delivery_action(m.ACT_WHOLE, 6), src_prefix=32, dst_prefix=24,
                                  enables=0x1F)
            await env.commands.run(with_action_noise(rng, junk(rng, data, header_spans + [(60, 64)])))
        data = m.wild_command(m.OP_WILD_MODIFY, 0, 10, action=delivery_action(m.ACT_HEADER, 7))
        await env.commands.run(with_action_noise(rng, junk(rng, data, header_spans + [(16, 59), (60, 64)])))
        data = m.wild_command(m.OP_WILD_DELETE, 0, 11)
        await env.commands.run(junk(rng, data, header_spans + [(8, 59), (60, 64)]))

        # Record commands, fence and flush with noise
        records = range(7000, 7008)
        for index in records:
            env.dram.write_record(index, m.record_update(bytes(64), m.INSTR_NETFLOW, 3, 100, 5000, 0x10))
        data = m.record_command(m.OP_RECORD_INVALIDATE, 0, records[0], len(records))
        await env.commands.run(junk(rng, data, header_spans + [(16, 64)]))
        record_flow = Flow(0, 1700, kind=0)
        await env.commands.run(m.exact_command(m.OP_EXACT_ADD, 0, record_flow.key(),
                                               record_action(records[3], 3)))
        for opcode in (m.OP_FENCE, m.OP_CACHE_FLUSH):
            await env.commands.run(junk(rng, m.simple_command(opcode, 0), header_spans + [(8, 64)]))

        # IPv4 prefixes above 32 are bad arguments, and no rule is written
        bad_flow = Flow(0, 1800, kind=1)
        for index, (source, destination) in enumerate(((33, 24), (32, 33), (128, 128), (0, 96))):
            data = m.wild_command(m.OP_WILD_ADD, 0, 20 + index, key=bad_flow.key(),
                                  action=delivery_action(m.ACT_TRIM, 8, 16), src_prefix=source,
                                  dst_prefix=destination, enables=0x3F)
            env.model.counters[m.CNT_COMMANDS] += 1
            command = await env.commands.submit(data, expect=m.CommandResult(None, m.BAD_ARG))
            await env.commands.wait(command)

        # Traffic over every rule
        traffic = [[], []]
        for flow in flows + [wild_flow, other_flow, record_flow, bad_flow]:
            for _ in range(4):
                traffic[flow.port].append(flow.sent(rng.choice((60, 100, 200)), rng.choice((0x10, 0x02))))
        senders = [cocotb.start_soon(env.rx[port].send_paced(traffic[port], env, rate=0.5))
                   for port in range(m.PORTS)]
        for sender in senders:
            await sender
        await env.drain()
        await env.fence()
        await env.export_records(records[0], len(records))
        counters = await env.finish()
        report(env, [f"command fields: {counters[m.CNT_COMMANDS]} commands with noise in ignored bytes, "
                     f"{counters[m.CNT_EXACT_HIT]} exact and {counters[m.CNT_WILD_HIT]} wildcard hits"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_command_fields"))
    def test_nfm_command_fields(testcase):
        run_module("test_nfm_command_fields", testcase=testcase)
