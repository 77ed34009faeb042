# =============================================================================
# test_nfm_frame_checks.py : frame check pairs, overload, reset cut and merge
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, SentFrame, report  # noqa: E402

FULL_KEEP = (1 << m.BEAT_BYTES) - 1
DEFAULT_RING = 9
CAUSES = (m.CAUSE_RESET_CUT, m.CAUSE_MAC, m.CAUSE_KEEP, m.CAUSE_RUNT, m.CAUSE_OVERSIZE)
ERROR_COUNTERS = [m.CAUSE_COUNTER[cause] for cause in CAUSES]
OVERLOAD_COUNTERS = (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO)

# =============================================================================
# Shared steps
# =============================================================================


def keep_pattern(length, holes=()):
    """Keep masks of a frame of `length` bytes, with one lane cleared in each beat listed."""
    beats = (length + m.BEAT_BYTES - 1) // m.BEAT_BYTES
    keeps = [FULL_KEEP] * beats
    keeps[-1] = (1 << (length - m.BEAT_BYTES * (beats - 1))) - 1
    for beat in holes:
        keeps[beat] &= ~(1 << 3)
    return keeps


def shaped(flow, length, keeps=None, tuser=0):
    data = flow.frame(length) if length >= 60 else flow.frame(60)[:length]
    if keeps is not None:
        data = data.ljust(m.BEAT_BYTES * len(keeps), b"\0")
    return SentFrame(flow.port, data, keeps=keeps, tuser=tuser, tag=flow)


async def read_counters(env, indices):
    return {index: await env.csr.counter(index) for index in indices}


def per_port(bases):
    return [base + port for base in bases for port in range(m.PORTS)]


# =============================================================================
# 1. Frames that fail two checks
# =============================================================================


@pyuvm.test()
class CheckPriorityPairs(NfmBaseTest):
    """Frames that fail two checks of the table at once, on both ports, each counted under
    the first cause only. MAX_FRAME below the runt limit leaves a short frame a runt, and
    at 16,383 frames of 16,384 bytes and more stay oversize however long they are."""

    async def body(self):
        env = self.env
        default = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(size_log2=17, commit={m.REG_DEFAULT_ACTION_LO: default})
        watched = [m.CNT_RX_FRAMES + port for port in range(m.PORTS)] + per_port(ERROR_COUNTERS)
        flows = [Flow(port, 30 + port, kind=1) for port in range(m.PORTS)]

        def cases(flow):
            return [
                ("mac and keep", m.CAUSE_MAC, shaped(flow, 128, keep_pattern(128, [0]), tuser=1)),
                ("mac and oversize", m.CAUSE_MAC, shaped(flow, 1600, tuser=1)),
                ("mac, keep and runt", m.CAUSE_MAC, shaped(flow, 40, [0b1011], tuser=1)),
                ("keep and runt", m.CAUSE_KEEP, shaped(flow, 40, [0b1011])),
                ("keep zero in a one-beat frame", m.CAUSE_KEEP, shaped(flow, 40, [0])),
                ("keep and oversize", m.CAUSE_KEEP, shaped(flow, 2000, keep_pattern(2000, [10]))),
                ("keep hole in the last beat of an oversize frame", m.CAUSE_KEEP,
                 shaped(flow, 2000, keep_pattern(2000, [31]))),
            ]

        outcomes = []

        async def run_case(label, cause, frames, max_frame):
            before = await read_counters(env, watched)
            await env.send_both(frames)
            after = await read_counters(env, watched)
            for frame in frames:
                env.check(frame.result.cause == cause, f"model: {label} on port {frame.port} gives "
                                                       f"{frame.result.cause}, expected {cause}")
            for port in range(m.PORTS):
                sent = sum(1 for frame in frames if frame.port == port)
                steps = {base: after[base + port] - before[base + port]
                         for base in [m.CNT_RX_FRAMES] + ERROR_COUNTERS}
                expected = {base: 0 for base in steps}
                expected[m.CNT_RX_FRAMES] = sent
                if cause is not None:
                    expected[m.CAUSE_COUNTER[cause]] = sent
                env.check(steps == expected, f"{label}, MAX_FRAME {max_frame}, port {port}: counter steps "
                                             f"{steps}, expected {expected}")
            outcomes.append(f"{label}: {cause}")

        # Pairs at the reset MAX_FRAME of 1,518
        for index in range(len(cases(flows[0]))):
            label, cause, _ = cases(flows[0])[index]
            frames = [cases(flow)[index][2] for flow in flows]
            await run_case(label, cause, frames, 1518)

        # A MAX_FRAME below 60 leaves short frames runts and makes 60-byte frames oversize
        await env.commit({m.REG_MAX_FRAME: 40})
        await run_case("runt above MAX_FRAME", m.CAUSE_RUNT, [shaped(flow, 50) for flow in flows], 40)
        await run_case("60 bytes above MAX_FRAME", m.CAUSE_OVERSIZE, [shaped(flow, 60) for flow in flows], 40)

        # At the largest MAX_FRAME, lengths beyond 14 and 16 bits
        await env.commit({m.REG_MAX_FRAME: m.FRAME_LEN_LIMIT})
        await run_case("16,383 bytes", None, [shaped(flow, 16383) for flow in flows], m.FRAME_LEN_LIMIT)
        for length in (16384, 16384 + 100, 65536 + 64):
            await run_case(f"{length} bytes", m.CAUSE_OVERSIZE, [shaped(flow, length) for flow in flows],
                           m.FRAME_LEN_LIMIT)
        await env.commit({m.REG_MAX_FRAME: 1518})
        await env.finish()
        env.check(env.scoreboard.matched[DEFAULT_RING] == 2, f"{env.scoreboard.matched[DEFAULT_RING]} "
                                                              f"whole entries of 16,383 bytes, expected 2")
        report(env, ["check pairs: " + ", ".join(outcomes)])

# =============================================================================
# 2. Frame checks while frames are dropped for overload
# =============================================================================


class OverloadLog:
    """Frames kept out of the model: errored frames by port and cause, good frames by port
    and time stamp, and the whole entries of the good frames."""

    def __init__(self, env, ring, max_frame):
        self.env = env
        self.ring = ring
        self.max_frame = max_frame
        self.errors = [{cause: 0 for cause in CAUSES} for _ in range(m.PORTS)]
        self.good = [dict() for _ in range(m.PORTS)]
        self.frames = [0, 0]
        self.entries = [0, 0]
        env.frame_hook = self.frame
        env.scoreboard.delivery_hook = self.delivery

    def frame(self, frame):
        self.frames[frame.port] += 1
        cause = m.check_frame(frame.beats(), frame.tuser, self.max_frame)
        if cause is None:
            self.good[frame.port][frame.timestamp] = frame
        else:
            self.errors[frame.port][cause] += 1
        return True

    def delivery(self, ring, data, header):
        port = header["flags"] & 1
        frame = self.good[port].pop(header["time"], None)
        self.env.check(ring == self.ring and frame is not None and data[16:] == frame.data,
                       f"ring {ring} port {port}: entry stamped {header['time']} matches no good frame")
        self.entries[port] += 1
        return True


@pyuvm.test()
class ChecksAheadOfOverload(NfmBaseTest):
    """Both ports at line rate while the host write channels stall, so that good frames are
    dropped for overload, with frames failing each check mixed in. Every errored frame must
    be counted under its cause and never as overload, and every good frame must be either
    delivered or counted as overload."""

    max_frame = 100
    stall_cycles = 1200

    async def body(self):
        env = self.env
        ring = 3
        whole = delivery_action(m.ACT_WHOLE, ring).word()
        await env.configure(rings=[ring, m.COMPLETION_RING], size_log2=20,
                            commit={m.REG_DEFAULT_ACTION_LO: whole, m.REG_MAX_FRAME: self.max_frame})
        log = OverloadLog(env, ring, self.max_frame)
        senders = []
        for port in range(m.PORTS):
            flow = Flow(port, 40 + port, kind=0)
            frames = []
            for number in range(500):
                kind = number % 5
                if kind != 4:
                    frames.append(shaped(flow, 60))
                else:
                    choice = (number // 5) % 4
                    frames.append((shaped(flow, 60, tuser=1), shaped(flow, 59),
                                   shaped(flow, 128, keep_pattern(128, [0])), shaped(flow, 101))[choice])
            senders.append(cocotb.start_soon(env.rx[port].send_paced(frames, env, rate=1.0)))

        # The host write channels stall while both ports run at line rate
        channels = (env.host.write_if.aw_channel, env.host.write_if.w_channel)
        await ClockCycles(env.dut.clk, 150)
        for channel in channels:
            channel.pause = True
        await ClockCycles(env.dut.clk, self.stall_cycles)
        for channel in channels:
            channel.pause = False
        for sender in senders:
            await sender
        for agent in env.rx:
            await agent.idle()

        # Every delivery counted in DELIVERED is read from the ring
        limit = env.cycle + 40000
        while True:
            await ClockCycles(env.dut.clk, 200)
            await env.rings.poll([ring])
            delivered = await env.csr.counter(m.CNT_DELIVERED + ring)
            if delivered == sum(log.entries):
                break
            if env.cycle > limit:
                raise CheckFailure(f"DELIVERED[{ring}] {delivered} against {sum(log.entries)} entries read")
        counters = await env.csr.counters()
        (received, fates), (hits, classified) = env.model.fate_identities(counters)
        env.check(received == fates and hits == classified,
                  f"fate identities: RX_FRAMES {received} against {fates} fates, {hits} hits against {classified}")
        lines = []
        for port in range(m.PORTS):
            overload = sum(counters[base + port] for base in OVERLOAD_COUNTERS)
            good = sum(1 for _ in log.good[port].values()) + log.entries[port]
            env.check(counters[m.CNT_RX_FRAMES + port] == log.frames[port],
                      f"port {port}: RX_FRAMES {counters[m.CNT_RX_FRAMES + port]} for {log.frames[port]} frames")
            for cause in CAUSES:
                index = m.CAUSE_COUNTER[cause] + port
                env.check(counters[index] == log.errors[port][cause],
                          f"port {port}: {cause} counter {counters[index]} for {log.errors[port][cause]} "
                          f"frames failing that check")
            env.check(overload + log.entries[port] == good,
                      f"port {port}: {overload} overload drops and {log.entries[port]} entries for {good} good frames")
            env.check(overload > 0, f"port {port}: no overload drop while the host stalled")
            lines.append(f"port {port}: {log.frames[port]} frames, errors {log.errors[port]}, overload {overload}, "
                         f"delivered {log.entries[port]}")
        env.frame_hook = None
        env.scoreboard.delivery_hook = None
        report(env, ["checks ahead of overload: " + "; ".join(lines)])

# =============================================================================
# 3. Errored frames return their cells
# =============================================================================


@pyuvm.test()
class ErrorFramesFreeCells(NfmBaseTest):
    """Errored frames back to back on both ports, 1.5 times the 512 KB packet buffer in all,
    then whole deliveries at line rate. The good frames must all be delivered, which they
    cannot be if the errored frames kept their cells."""

    async def body(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, 0).word()
        await env.configure(size_log2=20, commit={m.REG_DEFAULT_ACTION_LO: whole})
        length = 1664
        count = 240
        for port in range(m.PORTS):
            flow = Flow(port, 50 + port, kind=1)
            for number in range(count):
                if port == 0:
                    env.rx[port].send(shaped(flow, length))
                elif number % 8 == 7:
                    env.rx[port].send(shaped(flow, length, keep_pattern(length, [12])))
                else:
                    env.rx[port].send(shaped(flow, length, tuser=1))
        for agent in env.rx:
            await agent.idle()
        errored = sum(1 for result in env.results if result.fate == "error")
        env.check(errored == 2 * count, f"model: {errored} of {2 * count} frames errored")

        # Good frames after the errored ones must find cells
        good = [Flow(port, 60 + number, kind=number % 3).sent(1000) for port in range(m.PORTS)
                for number in range(24)]
        await env.send_both(good, rate=1.0)
        counters = await env.finish()
        overload = sum(counters[index] for index in per_port(OVERLOAD_COUNTERS))
        env.check(overload == 0, f"{overload} overload drops after the errored frames")
        report(env, [f"errored frames free their cells: {2 * count} frames of {length} bytes "
                     f"({2 * count * length} bytes), then {len(good)} deliveries, overload {overload}"])

# =============================================================================
# 4. Reset cut ahead of the other checks
# =============================================================================


@pyuvm.test()
class ResetCutTailWithErrors(NfmBaseTest):
    """rst_n cuts a frame on each port whose tail would fail other checks: a MAC error on
    port 0, and on port 1 a keep hole after the cut and a last beat with a gap. Each tail is
    counted once as a reset cut and under no other cause."""

    async def body(self):
        env = self.env
        await env.configure()
        await env.quiet_registers()
        length = 64 * 20 - 20
        cut = [shaped(Flow(0, 70, kind=1), length, tuser=1),
               shaped(Flow(1, 71, kind=1), length, keep_pattern(length, [15]))]
        cut[1].keeps[-1] = 0b1011
        for frame in cut:
            env.rx[frame.port].send(frame)
        await env.wait_until(lambda: all(env.in_frame), 200, "both frames started", step=1)
        await ClockCycles(env.dut.clk, 6)
        await env.reset_block()
        await env.wait_initialized()
        await env.configure()
        for agent in env.rx:
            await agent.idle()
        for frame in cut:
            env.check(frame.cut and frame.result.cause == m.CAUSE_RESET_CUT,
                      f"port {frame.port}: cut frame predicted as {frame.result.cause}")
        after = [Flow(port, 72 + port, kind=0).sent(60) for port in range(m.PORTS) for _ in range(3)]
        await env.send_both(after)
        counters = await env.finish()
        for port in range(m.PORTS):
            steps = {cause: counters[m.CAUSE_COUNTER[cause] + port] for cause in CAUSES}
            env.check(steps == {cause: int(cause == m.CAUSE_RESET_CUT) for cause in CAUSES},
                      f"port {port}: error counters {steps} after one cut tail")
        report(env, ["reset cut tails with errors: " + ", ".join(
            f"port {port} ERR_RESET_CUT {counters[m.CNT_ERR_RESET_CUT + port]}" for port in range(m.PORTS))])

# =============================================================================
# 5. Round-robin merge
# =============================================================================


@pyuvm.test()
class MergeRoundRobin(NfmBaseTest):
    """One-beat frames on both ports, one per cycle each, so that both descriptor queues
    hold a backlog. Entries of one ring are written in merged order, and while both queues
    hold frames the merge must take them from the two ports in turn."""

    frames_per_port = 32

    async def body(self):
        env = self.env
        ring = 5
        whole = delivery_action(m.ACT_WHOLE, ring).word()
        await env.configure(size_log2=20, commit={m.REG_DEFAULT_ACTION_LO: whole})
        order = []

        def delivery(entry_ring, data, header):
            if entry_ring == ring:
                order.append(header["flags"] & 1)
            return False

        env.scoreboard.delivery_hook = delivery
        sent = [[], []]
        for number in range(self.frames_per_port):
            for port in range(m.PORTS):
                flow = Flow(port, 80 + number % 8, kind=1)
                sent[port].append(env.rx[port].send(tb.SentFrame(port, flow.frame(60), tag=flow)))
        await env.drain()
        env.scoreboard.delivery_hook = None

        # Both ports delivered a last beat in every cycle of the burst
        for port in range(m.PORTS):
            lasts = [frame.last_cycle for frame in sent[port]]
            env.check(all(later - earlier == 1 for earlier, later in zip(lasts, lasts[1:])),
                      f"port {port}: last beats not in consecutive cycles: {lasts[:8]}")
        env.check(len(order) == 2 * self.frames_per_port, f"{len(order)} entries on ring {ring}")
        taken = [0, 0]
        repeats = []
        for position, port in enumerate(order):
            other = 1 - port
            if position and order[position - 1] == port and 0 < taken[other] < self.frames_per_port:
                repeats.append(position)
            taken[port] += 1
        env.check(not repeats, f"merged order takes one port twice in a row at entries {repeats[:8]} "
                               f"while the other port had frames queued: {''.join(map(str, order))}")
        await env.finish()
        report(env, [f"round-robin merge: {len(order)} entries, order {''.join(map(str, order))}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_frame_checks"))
    def test_nfm_frame_checks(testcase):
        run_module("test_nfm_frame_checks", testcase=testcase)
