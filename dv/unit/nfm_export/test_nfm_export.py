# =============================================================================
# test_nfm_export.py : timeout scan walker tests
# =============================================================================

import math
import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, with_timeout

REPO = Path(__file__).resolve().parents[3]
PACKAGE = REPO / "rtl" / "nfm_pkg.sv"

PERIOD_NS = 2
LONG = os.environ.get("NFM_LONG", "0") == "1"
SEED = 20261221
RECORD_SPACE = 1 << 20
ROP_TIMEOUT = 4


# =============================================================================
# Package layout
# =============================================================================

def package_struct(name):
    """Fields of a packed struct as {field: (lsb, width)}."""
    text = PACKAGE.read_text()
    env = {"clog2": lambda x: max(0, math.ceil(math.log2(x)))}
    for const, expr in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        if "$bits" not in expr:
            env[const] = eval(expr.replace("$clog2", "clog2").replace("/", "//"), {}, env)
    enums = {e: int(w) + 1 for w, e in
             re.findall(r"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{[^}]*\}\s*(\w+);", text)}
    body = re.search(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*" + name + ";", text).group(1)
    fields = []
    for line in body.splitlines():
        line = line.split("//")[0].strip()
        if line:
            kind, dims, field = re.match(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+);", line).groups()
            width = enums.get(kind, 1)
            for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", dims):
                width *= eval(high, {}, env) - eval(low, {}, env) + 1
            fields.append((field, width))
    position = sum(w for _, w in fields)
    layout = {}
    for field, width in fields:
        position -= width
        layout[field] = (position, width)
    return layout


OP_LAYOUT = package_struct("record_op_t")


def unpack(value, layout):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}


def ptp_of_cycle(cycle):
    """PTP time the testbench drives in each cycle (about 1.739 ns per cycle)."""
    return 0x1234_0000_0000 + (cycle * 1739) // 1000


# =============================================================================
# Reference model
# =============================================================================

class ScanModel:
    """Cycle model of the walker as specified, run over the recorded trace.

    A check may start in cycle s when none is offered, the scan settings were
    the same in cycles s-2 and s-1 with the scan enabled and a non-zero count,
    an entry reservation was free in cycle s-1 and taken there, and at least
    max(interval, 1) cycles have passed since the last accepted check, where
    interval is the value in the cycle of that accept. A change of
    first or count, or a rising enable, restarts the walk at first. The
    timestamp is the PTP time of cycle s-1, and the index wraps modulo 2^20.
    """

    RESET_SETTINGS = (0, 0, 0)

    def __init__(self):
        self.reset()

    def reset(self):
        self.pending = None
        self.pace_ready = -1
        self.offset = 0
        self.accepted = []

    def check(self, trace):
        history = []
        previous_row = None
        for row in trace:
            cycle = row["cycle"]
            if not row["rst_n"]:
                assert not row["valid"], f"cycle {cycle}: valid in reset"
                self.reset()
                history.append(self.RESET_SETTINGS)
                previous_row = row
                continue
            settings = (row["first"], row["count"], row["enable"])
            assert row["reserve_ready"] or not row["reserve"], \
                f"cycle {cycle}: reservation taken while none was free"

            # Offer expected this cycle, from the settings of the two cycles before
            started = False
            if self.pending is None and len(history) >= 2:
                older, last = history[-2], history[-1]
                if older == last and last[2] and last[1] and cycle >= self.pace_ready \
                        and older != self.RESET_SETTINGS and previous_row["reserve_ready"]:
                    index = (last[0] + self.offset) % RECORD_SPACE
                    self.pending = (index, ptp_of_cycle(cycle - 1), cycle)
                    self.offset = (self.offset + 1) % last[1]
                    started = True
            if previous_row is not None and previous_row["rst_n"]:
                assert previous_row["reserve"] == int(started), \
                    f"cycle {cycle - 1}: reservation {previous_row['reserve']}, check loaded {started}"
            previous_row = row

            # A change seen this cycle restarts the walk for later offers
            previous = history[-1] if history else self.RESET_SETTINGS
            if settings[:2] != previous[:2] or (settings[2] and not previous[2]):
                self.offset = 0
            history.append(settings)

            expected_valid = self.pending is not None
            assert row["valid"] == expected_valid, \
                f"cycle {cycle}: valid {row['valid']} expected {expected_valid}"
            if expected_valid:
                index, timestamp, start = self.pending
                op = row["op"]
                assert op["kind"] == ROP_TIMEOUT, f"cycle {cycle}: kind {op['kind']}"
                assert op["record_index"] == index, \
                    f"cycle {cycle}: index {op['record_index']:#x} expected {index:#x}"
                assert op["timestamp"] == timestamp, \
                    f"cycle {cycle}: timestamp {op['timestamp']:#x} expected {timestamp:#x}"
                for field in ["instr", "channel", "frame_len", "tcp_flags", "cmd_slot"]:
                    assert op[field] == 0, f"cycle {cycle}: {field} not zero"
                if row["ready"]:
                    self.accepted.append((cycle, index))
                    self.pace_ready = cycle + max(row["interval"], 1)
                    self.pending = None
        return self.accepted


# =============================================================================
# Testbench
# =============================================================================

class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.trace = []
        self.first = 0
        self.count = 0
        self.interval = 64
        self.enable = 0
        self.ready_probability = 1.0
        self.stall = 0
        self.reserve_probability = 1.0
        self.reserve_stall = 0
        self.reset_cycles = 0

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.reset_cycles = 4
        self._drive_inputs()
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self._run())

    def _drive_inputs(self):
        dut = self.dut
        dut.ptp_time.value = ptp_of_cycle(self.cycle)
        dut.csr_export_scan_first.value = self.first
        dut.csr_export_scan_count.value = self.count
        dut.csr_export_scan_interval.value = self.interval
        dut.csr_export_scan_enable.value = self.enable
        if self.stall:
            self.stall -= 1
            ready = 0
        else:
            ready = int(self.rng.random() < self.ready_probability)
        dut.export_rcache_op_ready.value = ready
        if self.reserve_stall:
            self.reserve_stall -= 1
            reserve_ready = 0
        else:
            reserve_ready = int(self.rng.random() < self.reserve_probability)
        dut.out_export_reserve_ready.value = reserve_ready
        dut.rst_n.value = 0 if self.reset_cycles else 1
        if self.reset_cycles:
            self.reset_cycles -= 1

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self._drive_inputs()
            await ReadOnly()
            self.trace.append({
                "cycle": self.cycle,
                "rst_n": int(dut.rst_n.value),
                "first": int(dut.csr_export_scan_first.value),
                "count": int(dut.csr_export_scan_count.value),
                "interval": int(dut.csr_export_scan_interval.value),
                "enable": int(dut.csr_export_scan_enable.value),
                "ready": int(dut.export_rcache_op_ready.value),
                "reserve_ready": int(dut.out_export_reserve_ready.value),
                "reserve": int(dut.export_out_reserve.value),
                "valid": int(dut.export_rcache_op_valid.value),
                "op": unpack(int(dut.export_rcache_op.value), OP_LAYOUT)
                if int(dut.export_rcache_op_valid.value) else None,
            })

    async def cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await FallingEdge(self.dut.clk)

    def check(self):
        if os.environ.get("NFM_DEBUG_TRACE"):
            for row in self.trace[:40]:
                print(row["cycle"], row["rst_n"], row["first"], row["count"], row["enable"],
                      row["ready"], row["valid"], row["op"] and hex(row["op"]["record_index"]))
        accepted = ScanModel().check(self.trace)
        return accepted


async def run_with_watchdog(coro, cycles):
    await with_timeout(coro, cycles * PERIOD_NS, "ns")


def walk(first, count, number):
    return [(first + k % count) % RECORD_SPACE for k in range(number)]


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_walk_order_and_wrap(dut):
    """Back-to-back checks walk first..first+count-1 and wrap to first."""
    env = Env(dut, SEED)
    env.first, env.count, env.interval, env.enable = 100, 5, 1, 1
    await env.start()

    async def body():
        await env.cycles(40)
        accepted = env.check()
        assert [index for _, index in accepted][:23] == walk(100, 5, 23)
        gaps = {b - a for (a, _), (b, _) in zip(accepted, accepted[1:])}
        assert gaps == {1}, f"gaps {gaps} at interval 1"

    await run_with_watchdog(body(), 1_000)


@cocotb.test()
async def test_pace(dut):
    """One check per interval cycles, counted from each accept, across interval changes."""
    env = Env(dut, SEED + 1)
    env.first, env.count, env.enable = 7, 1000, 1
    await env.start()

    async def body():
        for interval in [0, 1, 2, 3, 7, 64, 300, 2]:
            env.interval = interval
            await env.cycles(max(interval, 1) * 8 + 10)
        accepted = env.check()
        assert len(accepted) > 60
        rows = {row["cycle"]: row for row in env.trace}
        for (a, _), (b, _) in zip(accepted, accepted[1:]):
            assert b - a == max(rows[a]["interval"], 1), f"gap {b - a} after accept at {a}"
        assert [i for _, i in accepted] == walk(7, 1000, len(accepted))

    await run_with_watchdog(body(), 20_000)


@cocotb.test()
async def test_pace_each_interval(dut):
    """Exact gap for several intervals, each from a fresh reset."""
    env = Env(dut, SEED + 2)
    env.first, env.count, env.enable = 0, 50, 1
    await env.start()

    async def body():
        for interval in [0, 1, 2, 3, 5, 17, 64]:
            env.interval = interval
            mark = len(env.trace)
            env.reset_cycles = 3
            await env.cycles(max(interval, 1) * 10 + 12)
            accepted = ScanModel().check(env.trace[mark:])
            gaps = {b - a for (a, _), (b, _) in zip(accepted, accepted[1:])}
            assert gaps == {max(interval, 1)}, f"interval {interval}: gaps {gaps}"
            assert [i for _, i in accepted] == walk(0, 50, len(accepted))
        env.check()

    await run_with_watchdog(body(), 10_000)


@cocotb.test()
async def test_stall(dut):
    """Refused checks wait with a stable payload; the pace restarts at the accept."""
    env = Env(dut, SEED + 3)
    env.first, env.count, env.interval, env.enable = 1000, 9, 4, 1
    await env.start()

    async def body():
        env.ready_probability = 0.4
        await env.cycles(300)
        env.stall = 150
        await env.cycles(200)
        env.ready_probability = 0.1
        await env.cycles(400)
        env.ready_probability = 1.0
        env.stall = 37
        await env.cycles(100)
        accepted = env.check()
        assert [i for _, i in accepted] == walk(1000, 9, len(accepted))
        assert len(accepted) > 40

    await run_with_watchdog(body(), 5_000)


@cocotb.test()
async def test_reservation_wait(dut):
    """Without a free entry reservation no check is loaded, and each check takes exactly
    one reservation in the cycle it is loaded."""
    env = Env(dut, SEED + 7)
    env.first, env.count, env.interval, env.enable = 500, 13, 1, 1
    await env.start()

    async def body():
        await env.cycles(30)
        env.reserve_stall = 120
        mark_stall = env.cycle
        await env.cycles(60)
        mark_held = env.cycle
        await env.cycles(80)
        env.reserve_probability = 0.3
        env.ready_probability = 0.5
        await env.cycles(400)
        accepted = env.check()
        assert [i for _, i in accepted] == walk(500, 13, len(accepted))
        # At most the check already offered is accepted during the stall
        held = [c for c, _ in accepted if mark_stall + 2 < c <= mark_held]
        assert not held, f"checks accepted at {held} with no reservation free"
        taken = sum(row["reserve"] for row in env.trace)
        offered = sum(1 for index, row in enumerate(env.trace[1:], start=1)
                      if row["valid"] and not (env.trace[index - 1]["valid"]
                                               and not env.trace[index - 1]["ready"]))
        assert taken == offered or taken == offered + 1, f"{taken} reservations, {offered} checks"
        assert len(accepted) > 40

    await run_with_watchdog(body(), 5_000)


@cocotb.test()
async def test_settings_change(dut):
    """Range, interval and enable changes while checks are offered and stalled."""
    env = Env(dut, SEED + 4)
    env.first, env.count, env.interval, env.enable = 10, 20, 3, 1
    await env.start()
    rng = random.Random(SEED + 40)

    async def body():
        env.ready_probability = 0.6
        for _ in range(120 if LONG else 40):
            await env.cycles(rng.randrange(1, 40))
            choice = rng.randrange(5)
            if choice == 0:
                env.first = rng.randrange(RECORD_SPACE)
            elif choice == 1:
                env.count = rng.choice([0, 1, 2, 3, 17, rng.randrange(1, 1 << 21)])
            elif choice == 2:
                env.interval = rng.choice([0, 1, 2, 5, 9])
            elif choice == 3:
                env.enable ^= 1
            else:
                env.ready_probability = rng.choice([0.1, 0.5, 1.0])
                env.reserve_probability = rng.choice([0.2, 1.0])
        await env.cycles(50)
        accepted = env.check()
        assert len(accepted) > 50

    await run_with_watchdog(body(), 10_000)


@cocotb.test()
async def test_record_space_wrap(dut):
    """A range past the last record wraps modulo 2^20; a count of one repeats one record."""
    env = Env(dut, SEED + 5)
    env.first, env.count, env.interval, env.enable = RECORD_SPACE - 3, 6, 1, 1
    await env.start()

    async def body():
        await env.cycles(30)
        mark_single = env.cycle
        env.first, env.count = 55, 1
        await env.cycles(20)
        mark_empty = env.cycle
        env.count = 0
        await env.cycles(20)
        mark_full = env.cycle
        env.first, env.count = 0, 1 << 20
        await env.cycles(20)
        accepted = env.check()
        indexes = [i for c, i in accepted if c <= mark_single]
        assert indexes[:12] == [RECORD_SPACE - 3, RECORD_SPACE - 2, RECORD_SPACE - 1, 0, 1, 2] * 2
        single = [i for c, i in accepted if mark_single + 2 < c <= mark_empty]
        assert single and set(single) == {55}
        assert not [c for c, _ in accepted if mark_empty + 2 < c <= mark_full]
        full = [i for c, i in accepted if c > mark_full]
        assert full == list(range(len(full))) and len(full) > 10

    await run_with_watchdog(body(), 2_000)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while checks are offered; closed in reset, walk restarts at first after it."""
    env = Env(dut, SEED + 6)
    env.first, env.count, env.interval, env.enable = 300, 11, 2, 1
    await env.start()
    rng = random.Random(SEED + 60)

    async def body():
        env.ready_probability = 0.7
        for _ in range(12 if LONG else 6):
            await env.cycles(rng.randrange(5, 80))
            env.reset_cycles = rng.randrange(1, 5)
        await env.cycles(60)
        accepted = env.check()
        assert len(accepted) > 20
        # Offered in the second cycle after each reset ends, starting at first
        for index, row in enumerate(env.trace[1:], start=1):
            if row["rst_n"] and not env.trace[index - 1]["rst_n"]:
                assert env.trace[index + 1]["valid"] == 0
                assert env.trace[index + 2]["valid"] == 1
                assert env.trace[index + 2]["op"]["record_index"] == 300

    await run_with_watchdog(body(), 5_000)


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_nfm_export():
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_export")
        sources.append(str(REPO / "rtl" / "check" / "nfm_export_checker.sv"))
        nfm_runner.run(
            toplevel="nfm_export",
            test_module="test_nfm_export",
            sources=sources,
            test_dir=Path(__file__).resolve().parent,
        )
