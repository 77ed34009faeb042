# =============================================================================
# test_nfm_timeouts.py : timeout scan over repeated passes at the top level
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import TCP_FLAGS, Flow, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261223
EXPORT_RING = 5
FIRST_RECORD = 4000
FLOW_RECORDS = 32
SCAN_RECORDS = 40
SCAN_INTERVAL = 8
INACTIVE_NS = 200_000
ACTIVE_NS = 250_000
# Packet times fall in epochs one jump apart. One jump is below both timeouts and two
# jumps are above both, with a margin far wider than the time a round takes.
JUMP_NS = 150_000
ROUNDS = 4


class TimeoutChecker:
    """Each timeout export of the scanned range is checked against the model's own check at
    the time the entry carries."""

    def __init__(self, env):
        self.env = env
        self.reasons = {m.REASON_INACTIVE: 0, m.REASON_ACTIVE: 0}

    def export(self, ring, data, header):
        index = header["info"]
        if not FIRST_RECORD <= index < FIRST_RECORD + SCAN_RECORDS:
            return False
        env = self.env
        image = env.model.records.get(index)
        expected = env.model.timeout_check(index, header["time"], INACTIVE_NS, ACTIVE_NS, credit=True)
        if expected is None:
            env.fail(f"record {index}: timeout export at {header['time']} that the model does not "
                     f"make, record {image.hex()}")
            return True
        env.check(data == expected.data and ring == EXPORT_RING,
                  f"ring {ring}: timeout export of record {index} differs from the model\n"
                  f"  seen     {data.hex()}\n  expected {expected.data.hex()}")
        self.reasons[data[1]] = self.reasons.get(data[1], 0) + 1
        return True


@pyuvm.test()
class TimeoutRepeatedPasses(NfmBaseTest):
    """Active and inactive timeouts over several scan passes, with packets between passes to
    some records and none to others. A record reset by an active timeout is exported again
    only after a packet has reached it."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED)
        await env.configure(size_log2=20)
        await env.wait_exact_clear()

        # One flow per record with all four instructions, then records with a code and no packet
        flows = [Flow(number % 2, 800 + number, kind=0) for number in range(FLOW_RECORDS)]
        for number, flow in enumerate(flows):
            action = record_action(FIRST_RECORD + number, EXPORT_RING, number % 4)
            await env.add_exact(flow.key(), action, wait=False)
        await env.wait_until(lambda: not env.commands.pending, 20000, "rule adds")
        for number in range(FLOW_RECORDS, SCAN_RECORDS):
            index = FIRST_RECORD + number
            if number % 2:
                image = bytes([1 + number % 4, EXPORT_RING]) + bytes(62)
            else:
                image = bytes([7, EXPORT_RING]) + bytes(rng.randrange(256) for _ in range(62))
            env.dram.write_record(index, image)

        checker = TimeoutChecker(env)
        env.scoreboard.export_hooks.append(checker.export)
        env.rings.watched.add(EXPORT_RING)
        await env.commit({m.REG_SCAN_FIRST: FIRST_RECORD, m.REG_SCAN_COUNT: SCAN_RECORDS,
                          m.REG_SCAN_INTERVAL: SCAN_INTERVAL, m.REG_INACTIVE_TIMEOUT_LO: INACTIVE_NS,
                          m.REG_ACTIVE_TIMEOUT_LO: ACTIVE_NS, m.REG_SCAN_CTRL: 1})

        quiet_resets = 0
        for round_number in range(ROUNDS):
            plan = [rng.choice(("none", "early", "late", "both")) for _ in flows]
            for phase in ("early", "late"):
                chosen = [flow for flow, kind in zip(flows, plan) if kind in (phase, "both")]
                for port in range(2):
                    frames = [flow.sent(rng.choice((60, 100, 200)), rng.choice(TCP_FLAGS))
                              for flow in chosen if flow.port == port
                              for _ in range(rng.randint(1, 3))]
                    await env.rx[port].send_paced(frames, env, rate=0.5)
                await env.drain()
                # The fence lets every update pass the record arbiter before time moves on, so
                # no check before an update sees the new time
                await env.fence()
                await ClockCycles(env.dut.clk, 200)
                quiet_resets += sum(1 for number in range(SCAN_RECORDS) if self.reset_idle(number))
                env.jump_time(JUMP_NS)
                await self.settle()
            report(env, [f"timeout round {round_number}: exports by reason {checker.reasons}"])

        await env.commit({m.REG_SCAN_CTRL: 0})
        await ClockCycles(env.dut.clk, 400)
        await env.rings.poll([EXPORT_RING])
        env.scoreboard.export_hooks.remove(checker.export)
        env.check(checker.reasons[m.REASON_INACTIVE] > 0 and checker.reasons[m.REASON_ACTIVE] > 0,
                  f"exports by reason {checker.reasons}")
        env.check(quiet_resets > 0, "no reset record went through a pass without packets")
        report(env, [f"timeouts over {ROUNDS} rounds: {quiet_resets} record passes with a reset record "
                     f"and no packet, exports by reason {checker.reasons}"])
        await env.fence()
        await env.export_records(FIRST_RECORD, SCAN_RECORDS)
        await env.finish()

    def reset_idle(self, number):
        image = self.env.model.records.get(FIRST_RECORD + number)
        return not m.record_empty(image) and m.record_packets(image) == 0

    async def settle(self):
        """Wait for three passes, then no record may be due at the present time."""
        env = self.env
        await ClockCycles(env.dut.clk, 3 * SCAN_RECORDS * SCAN_INTERVAL + 600)
        await env.rings.poll([EXPORT_RING])
        due = [FIRST_RECORD + number for number in range(SCAN_RECORDS)
               if m.timeout_due(env.model.records.get(FIRST_RECORD + number), env.ptp_value,
                                INACTIVE_NS, ACTIVE_NS) is not None]
        env.check(not due, f"records {due} due at {env.ptp_value} but not exported")

@pyuvm.test()
class ScanUnderTraffic(NfmBaseTest):
    """Timeout checks that find nothing due run on records while packets update them, and
    every record must still hold exactly its packets."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 1)
        await env.configure(size_log2=20)
        await env.wait_exact_clear()
        first = 4100
        flows = [Flow(number % 2, 900 + number, kind=0) for number in range(8)]
        for number, flow in enumerate(flows):
            await env.add_exact(flow.key(), record_action(first + number, EXPORT_RING, number % 4), wait=False)
        await env.wait_until(lambda: not env.commands.pending, 20000, "rule adds")

        # Timeouts far beyond the run, so every check finds nothing due
        await env.commit({m.REG_SCAN_FIRST: first, m.REG_SCAN_COUNT: len(flows), m.REG_SCAN_INTERVAL: 1,
                          m.REG_INACTIVE_TIMEOUT_HI: 1, m.REG_ACTIVE_TIMEOUT_HI: 1, m.REG_SCAN_CTRL: 1})
        senders = []
        for port in range(2):
            frames = [rng.choice(flows[port::2]).sent(60, rng.choice(TCP_FLAGS)) for _ in range(300)]
            senders.append(cocotb.start_soon(env.rx[port].send_paced(frames, env, rate=0.3)))
        for sender in senders:
            await sender
        await env.drain()
        await env.commit({m.REG_SCAN_CTRL: 0})
        await env.fence()
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=20000)
        wrong = [first + number for number in range(len(flows))
                 if env.dram.read_record(first + number) != env.model.records.get(first + number)]
        for index in wrong:
            seen, expected = env.dram.read_record(index), env.model.records.get(index)
            env.fail(f"record {index} after checks under traffic\n  seen     {seen.hex()}\n"
                     f"  expected {expected.hex()}")
        await env.export_records(first, len(flows))
        await env.finish()

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import run_module

    def test_nfm_timeouts():
        run_module("test_nfm_timeouts")
