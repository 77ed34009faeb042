# =============================================================================
# test_nfm_record_edges.py : record field limits and timeout scan edges
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import Flow, m, record_action  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, SentFrame, report  # noqa: E402
from test_nfm_parse_edges import ether, fit, ipv4, tcp  # noqa: E402

EXPORT_RING = 6
FIRST_RECORD = 9000
TOP_RECORD = m.RECORDS - 1
WORD64 = (1 << 64) - 1
WORD32 = (1 << 32) - 1

# =============================================================================
# Shared steps
# =============================================================================


def image(code, channel=EXPORT_RING, count=0, first=0, last=0, body=None, samples=0):
    record = bytearray(m.RECORD_BYTES)
    record[0], record[1] = code, channel
    m.put_le(record, 2, 2, samples)
    m.put_le(record, 8, 8, first)
    m.put_le(record, 16, 8, last)
    if code != m.INSTR_INTERARRIVAL + 1:
        m.put_le(record, 24, 8, count)
    for offset, size, value in body or ():
        m.put_le(record, offset, size, value)
    return bytes(record)


async def set_default(env, action):
    word = action.word()
    await env.commit({m.REG_DEFAULT_ACTION_LO: word & WORD32, m.REG_DEFAULT_ACTION_HI: word >> 32})


async def send_idle(env, frames, rate=0.5):
    senders = [cocotb.start_soon(env.rx[port].send_paced([frame for frame in frames if frame.port == port],
                                                         env, rate=rate))
               for port in range(m.PORTS)]
    for sender in senders:
        await sender
    for agent in env.rx:
        await agent.idle()


class ScanLog:
    """Timeout exports checked against the model's own check at the time the entry carries.
    An export of a record outside the allowed set fails."""

    def __init__(self, env, inactive, active):
        self.env = env
        self.inactive = inactive
        self.active = active
        self.allowed = set()
        self.exports = []
        env.scoreboard.export_hooks.append(self.export)
        env.rings.watched.add(EXPORT_RING)

    def export(self, ring, data, header):
        env = self.env
        index, time = header["info"], header["time"]
        if index not in self.allowed:
            env.fail(f"timeout export of record {index} at {time}, allowed {sorted(self.allowed)}")
            return True
        expected = env.model.timeout_check(index, time, self.inactive, self.active, credit=True)
        if expected is None or expected == "retry":
            env.fail(f"record {index}: timeout export at {time} that the model does not make")
        else:
            env.check(data == expected.data and ring == EXPORT_RING,
                      f"ring {ring}: timeout export of record {index} differs from the model\n"
                      f"  seen     {data.hex()}\n  expected {expected.data.hex()}")
        self.exports.append((time, index, data[1]))
        return True

    def of(self, indices):
        return [entry for entry in self.exports if entry[1] in indices]

# =============================================================================
# 1. Field limits of the four instructions
# =============================================================================


@pyuvm.test()
class RecordFieldLimits(NfmBaseTest):
    """Records written into DRAM at the limits of their fields and updated by the default
    action: 64-bit packet and byte counts that wrap, with first time taken again at a packet
    count of 0, the last first-flags byte of NetFlow Extended, TCP flag counters that wrap,
    packets that are not TCP, and inter-arrival records with a saturated sample count, a gap
    above 2^32 - 1 ns, a time stamp below last time and the tenth gap."""

    async def body(self):
        env = self.env
        await env.configure()
        env.model.key_source = "walk"
        env.jump_time(20_000_000_000)
        await ClockCycles(env.dut.clk, 2)
        now = env.ptp_value
        netflow, extended, flags, arrival = (instruction + 1 for instruction in range(4))
        gaps = [(24 + 4 * k, 4, 1000 + k) for k in range(10)]
        preloads = [
            image(netflow, count=WORD64, first=1000, last=2000, body=[(32, 8, WORD64 - 29), (40, 1, 0x01)]),
            image(extended, count=3, first=now - 1000, last=now - 500,
                  body=[(32, 8, 500), (40, 1, 0x12), (41, 1, 0x02), (42, 1, 0x12), (43, 1, 0x10)]),
            image(flags, count=7, first=now - 1000, last=now - 500,
                  body=[(32 + 4 * bit, 4, WORD32) for bit in range(8)]),
            image(arrival, samples=0xFFFF, first=now - 3000, last=now - 2000, body=gaps),
            image(arrival, samples=1, first=now - 6_000_000_000, last=now - 5_000_000_000, body=gaps[:1]),
            image(arrival, samples=2, first=now - 2_000_000, last=now + 1_000_000_000, body=gaps[:1]),
            image(arrival, samples=10, first=now - 1_000_000, last=now - 1000, body=gaps[:9]),
            image(flags, count=0),
        ]
        for offset, record in enumerate(preloads):
            env.dram.write_record(FIRST_RECORD + offset, record)

        tcp_flow, udp_flow = Flow(0, 90, kind=0), Flow(1, 91, kind=1)
        not_tcp = [
            fit(ether(0x0800) + ipv4(6, fragment=0x0010) + tcp(5024, 81, 0xFF), 60),
            fit(ether(0x0800, [(0x88A8, 0x0011), (0x8100, 0x0012)]) + ipv4(6) + tcp(5012, 80, 0x18), 60),
            fit(ether(0x0800) + ipv4(6) + tcp(5011, 80, 0x02, data_offset=4), 60),
        ]
        updates = [
            (m.INSTR_NETFLOW, [tcp_flow.sent(60, 0x02), tcp_flow.sent(100, 0x10), tcp_flow.sent(100, 0x18)]),
            (m.INSTR_NETFLOW_EXT, [tcp_flow.sent(60, 0x18), tcp_flow.sent(60, 0x11), tcp_flow.sent(60, 0x04)]),
            (m.INSTR_TCP_FLAGS, [tcp_flow.sent(60, 0xFF), tcp_flow.sent(60, 0x01), udp_flow.sent(60)]),
            (m.INSTR_INTERARRIVAL, [tcp_flow.sent(60), udp_flow.sent(60)]),
            (m.INSTR_INTERARRIVAL, [tcp_flow.sent(60), udp_flow.sent(60)]),
            (m.INSTR_INTERARRIVAL, [tcp_flow.sent(60), udp_flow.sent(60)]),
            (m.INSTR_INTERARRIVAL, [tcp_flow.sent(60), udp_flow.sent(60)]),
            (m.INSTR_TCP_FLAGS, [SentFrame(port, data) for port in range(m.PORTS) for data in not_tcp]),
        ]
        # One frame at a time, so that merged order is sending order
        for offset, (instruction, frames) in enumerate(updates):
            await set_default(env, record_action(FIRST_RECORD + offset, EXPORT_RING, instruction))
            for frame in frames:
                await send_idle(env, [frame])
        await env.fence()

        # The model images carry the rules, and each is spot-checked before the export
        images = [env.model.records.get(FIRST_RECORD + offset) for offset in range(len(preloads))]
        first_frames = [frames[0].timestamp for _, frames in updates]
        spots = [
            (0, m.le(images[0], 24, 8) == 2 and m.le(images[0], 8, 8) == updates[0][1][1].timestamp
             and m.le(images[0], 32, 8) == 230),
            (1, images[1][44:46] == bytes([0x18, 0x11]) and images[1][46] == 0 and m.le(images[1], 24, 8) == 6),
            (2, [m.le(images[2], 32 + 4 * bit, 4) for bit in range(8)] == [1, 0, 0, 0, 0, 0, 0, 0]),
            (3, m.le(images[3], 2, 2) == 0xFFFF and m.le(images[3], 8, 8) == now - 3000
             and images[3][24:64] == preloads[3][24:64]),
            (4, m.le(images[4], 24, 4) == WORD32 and 0 < m.le(images[4], 28, 4) < 100_000),
            (5, m.le(images[5], 28, 4) == 0 and 0 < m.le(images[5], 32, 4) < 100_000),
            (6, m.le(images[6], 2, 2) == 12 and m.le(images[6], 60, 4) == first_frames[6] - (now - 1000)),
            (7, m.le(images[7], 24, 8) == 6 and images[7][32:64] == bytes(32)),
        ]
        wrong = [offset for offset, ok in spots if not ok]
        if wrong:
            raise CheckFailure(f"model images of records {wrong} break the update rules: "
                               + " ".join(images[offset].hex() for offset in wrong))
        await env.export_records(FIRST_RECORD, len(preloads))
        await env.finish()
        report(env, [f"record field limits: {len(preloads)} records exported equal to the model"])

# =============================================================================
# 2. Scan range, interval and 64-bit timeouts
# =============================================================================


def due_image(now, idle, age=None, code=m.INSTR_NETFLOW + 1):
    """A record with one packet, its last packet `idle` ns and its first `age` ns before now."""
    age = idle if age is None else age
    return image(code, count=1, first=now - age, last=now - idle, body=[(32, 8, 100)])


@pyuvm.test()
class TimeoutScanEdges(NfmBaseTest):
    """A SCAN_COUNT of 0 issues no check. A range that passes record 2^20 - 1 continues at
    record 0, at a SCAN_INTERVAL of 0. Timeouts above 2^32 ns are compared in 64 bits, and
    record times ahead of now count as no time passed."""

    async def body(self):
        env = self.env
        await env.configure()
        env.jump_time(50_000_000_000)
        await ClockCycles(env.dut.clk, 2)
        now = env.ptp_value
        log = ScanLog(env, 1000, 0)

        # No check at all with SCAN_COUNT 0
        env.dram.write_record(12000, due_image(now, 1_000_000))
        await env.commit({m.REG_SCAN_FIRST: 12000, m.REG_SCAN_COUNT: 0, m.REG_SCAN_INTERVAL: 1,
                          m.REG_INACTIVE_TIMEOUT_LO: 1000, m.REG_SCAN_CTRL: 1})
        await ClockCycles(env.dut.clk, 1000)
        await env.rings.poll([EXPORT_RING])
        env.check(not log.exports, f"{len(log.exports)} exports with SCAN_COUNT 0")

        # The range wraps from record 2^20 - 1 to record 0
        inside = [TOP_RECORD - 2, TOP_RECORD - 1, TOP_RECORD, 0, 1, 2]
        for index in inside + [TOP_RECORD - 3, 3]:
            env.dram.write_record(index, due_image(now, 1_000_000))
        log.allowed = set(inside)
        await env.commit({m.REG_SCAN_FIRST: TOP_RECORD - 2, m.REG_SCAN_COUNT: len(inside),
                          m.REG_SCAN_INTERVAL: 0, m.REG_SCAN_CTRL: 1})
        await env.wait_until(lambda: len(log.exports) >= len(inside), 6000, "exports of the wrapped range")
        await ClockCycles(env.dut.clk, 500)
        await env.commit({m.REG_SCAN_CTRL: 0})
        await ClockCycles(env.dut.clk, 200)
        await env.rings.poll([EXPORT_RING])
        wrapped = sorted(index for _, index, _ in log.exports)
        env.check(wrapped == sorted(inside), f"wrapped range exported {wrapped}, expected {sorted(inside)}")

        # Timeouts with high words: only the records past them in 64 bits are due
        inactive, active = (1 << 32) + 500_000, (1 << 33) + 500_000
        log.inactive, log.active = inactive, active
        now = env.ptp_value
        cases = {
            13000: (due_image(now, (1 << 32) + 2_000_000), m.REASON_INACTIVE),
            13001: (due_image(now, 3_000_000), None),
            13002: (due_image(now, (1 << 32) - 1_000_000), None),
            13003: (due_image(now, 1_000_000, (1 << 33) + 2_000_000), m.REASON_ACTIVE),
            13004: (due_image(now, 1_000_000, (1 << 33) - 1_000_000), None),
            13005: (due_image(now, -1_000_000_000_000), None),
            13006: (due_image(now, 1_000_000, 3_000_000), None),
        }
        for index, (record, _) in cases.items():
            env.dram.write_record(index, record)
        log.allowed = {index for index, (_, reason) in cases.items() if reason is not None}
        start = len(log.exports)
        await env.commit({m.REG_SCAN_FIRST: 13000, m.REG_SCAN_COUNT: len(cases), m.REG_SCAN_INTERVAL: 4,
                          m.REG_INACTIVE_TIMEOUT_LO: inactive & WORD32, m.REG_INACTIVE_TIMEOUT_HI: inactive >> 32,
                          m.REG_ACTIVE_TIMEOUT_LO: active & WORD32, m.REG_ACTIVE_TIMEOUT_HI: active >> 32,
                          m.REG_SCAN_CTRL: 1})
        await ClockCycles(env.dut.clk, 1500)
        await env.commit({m.REG_SCAN_CTRL: 0})
        await ClockCycles(env.dut.clk, 200)
        await env.rings.poll([EXPORT_RING])
        seen = sorted((index, reason) for _, index, reason in log.exports[start:])
        expected = sorted((index, reason) for index, (_, reason) in cases.items() if reason is not None)
        env.check(seen == expected, f"64-bit timeouts exported {seen}, expected {expected}")
        env.scoreboard.export_hooks.remove(log.export)
        await env.finish()
        report(env, [f"timeout scan edges: wrapped range {wrapped}, 64-bit timeouts {seen}"])

# =============================================================================
# 3. Scan restarts
# =============================================================================


@pyuvm.test()
class TimeoutScanRestarts(NfmBaseTest):
    """The scan walks its range in index order and restarts at SCAN_FIRST when a commit
    changes SCAN_FIRST and when the scan is enabled again. With every record due and checks
    300 cycles apart, the order of the checks shows in the time fields of the exports."""

    interval = 300

    async def body(self):
        env = self.env
        await env.configure()
        old, new = list(range(14000, 14008)), list(range(14100, 14108))
        now = env.ptp_value
        for index in old + new:
            env.dram.write_record(index, due_image(now, 100_000))
        log = ScanLog(env, 1000, 0)
        log.allowed = set(old + new)
        await env.commit({m.REG_SCAN_FIRST: old[0], m.REG_SCAN_COUNT: len(old), m.REG_SCAN_INTERVAL: self.interval,
                          m.REG_INACTIVE_TIMEOUT_LO: 1000, m.REG_SCAN_CTRL: 1})
        await env.wait_until(lambda: len(log.of(old)) >= 3, 6000, "three exports of the first range", step=8)

        # A commit of a new SCAN_FIRST starts the walk at the new first record
        await env.commit({m.REG_SCAN_FIRST: new[0]})
        moved = env.ptp_value
        await env.wait_until(lambda: len(log.of(new)) >= 3, 6000, "three exports of the second range", step=8)
        after_move = sorted(log.of(new))
        late_old = [index for time, index, _ in log.of(old) if time > moved]
        env.check([index for _, index, _ in after_move[:3]] == new[:3],
                  f"exports after SCAN_FIRST moved: {[index for _, index, _ in after_move]}, expected {new[:3]} first")
        env.check(len(late_old) <= 1, f"records {late_old} of the old range checked after the commit")

        # Stopped, two records of the range get a packet and time moves on
        await env.commit({m.REG_SCAN_CTRL: 0})
        await ClockCycles(env.dut.clk, self.interval + 100)
        await env.rings.poll([EXPORT_RING])
        exported = {index for _, index, _ in log.of(new)}
        remaining = [index for index in new if index not in exported]
        expected = new[:2] + remaining
        flow = Flow(0, 95, kind=0)
        for index in new[:2]:
            await set_default(env, record_action(index, EXPORT_RING, m.INSTR_NETFLOW))
            await send_idle(env, [flow.sent(60)])

        # The updates pass the record arbiter long before the scan is enabled again, and a
        # fence would wait for the exact table clear
        await ClockCycles(env.dut.clk, 300)
        env.jump_time(1_000_000)
        stopped = len(log.exports)

        # Enabled again, the walk starts at SCAN_FIRST
        await env.commit({m.REG_SCAN_CTRL: 1})
        await env.wait_until(lambda: len(log.exports) >= stopped + len(expected), 8000,
                             "exports after the enable", step=8)
        await env.commit({m.REG_SCAN_CTRL: 0})
        resumed = sorted(log.exports[stopped:])
        order = [index for _, index, _ in resumed]
        env.check(order == expected, f"exports after the scan was enabled again: {order}, expected {expected}")
        await ClockCycles(env.dut.clk, 200)
        await env.rings.poll([EXPORT_RING])
        env.scoreboard.export_hooks.remove(log.export)
        await env.finish()
        report(env, [f"scan restarts: after SCAN_FIRST moved {[index for _, index, _ in after_move]}, "
                     f"old range after the commit {late_old}, after the enable {order}"])

@pyuvm.test()
class TimeoutScanCountRestart(NfmBaseTest):
    """Records that become due only when time jumps, checked 300 cycles apart. The scan is
    enabled, so the walk starts at SCAN_FIRST, and five checks later a commit changes only
    SCAN_COUNT and time jumps past the timeout. The exports, in the order of their time
    fields, must start at SCAN_FIRST again, or one record after it when its check was issued
    between the commit and the jump, and not where the walk stood."""

    interval = 300

    async def body(self):
        env = self.env
        await env.configure()
        records = list(range(14200, 14208))
        now = env.ptp_value
        for index in records:
            env.dram.write_record(index, due_image(now, 0))
        log = ScanLog(env, 1_000_000, 0)
        log.allowed = set(records[:7])
        await env.commit({m.REG_SCAN_FIRST: records[0], m.REG_SCAN_COUNT: len(records),
                          m.REG_SCAN_INTERVAL: self.interval, m.REG_INACTIVE_TIMEOUT_LO: 1_000_000,
                          m.REG_SCAN_CTRL: 1})
        await ClockCycles(env.dut.clk, 5 * self.interval + self.interval // 2)
        env.check(not log.exports, f"exports before time jumped: {log.exports}")
        await env.commit({m.REG_SCAN_COUNT: 7})
        env.jump_time(2_000_000)
        await env.wait_until(lambda: len(log.exports) >= 7, 8 * self.interval * 3, "exports of seven records", step=8)
        await env.commit({m.REG_SCAN_CTRL: 0})
        order = [index for _, index, _ in sorted(log.exports)]
        allowed = (records[:7], records[1:7] + records[:1])
        env.check(order in allowed, f"exports after a commit of SCAN_COUNT alone: {order}, expected {allowed[0]} "
                                    f"or {allowed[1]}")
        await ClockCycles(env.dut.clk, 200)
        await env.rings.poll([EXPORT_RING])
        env.scoreboard.export_hooks.remove(log.export)
        await env.finish()
        report(env, [f"scan restart on SCAN_COUNT: exports {order}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_record_edges"))
    def test_nfm_record_edges(testcase):
        run_module("test_nfm_record_edges", testcase=testcase)
