# =============================================================================
# test_nfm_rx_ready.py : receive tready in operation, overload and reset
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402

DELIVERY_RING = 3
STALL_CYCLES = 1500
FATE_COUNTERS = ([m.CNT_ERR_MAC, m.CNT_ERR_RUNT, m.CNT_ERR_OVERSIZE, m.CNT_ERR_KEEP, m.CNT_ERR_RESET_CUT,
                  m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO], [m.CNT_RULE_DROP, m.CNT_AGGREGATED])

# =============================================================================
# tready watch and frame log
# =============================================================================


class ReadyWatch:
    """Samples both tready outputs on every clock edge. rst_n low gives the reset state, its
    release the initialization state, which ends when both ports raise tready in one cycle.
    From then on both must stay high in every cycle until rst_n falls again."""

    def __init__(self, env):
        self.env = env
        self.state = "operation"
        self.release = 0
        self.reset_cycles = 0
        self.operation_cycles = 0
        self.valid_cycles = 0
        self.low_in_operation = [0, 0]
        self.high_in_reset = [0, 0]
        self.init_lengths = []
        self.task = cocotb.start_soon(self.run())

    def fail_once(self, counts, port, message):
        counts[port] += 1
        if counts[port] <= 4:
            self.env.fail(message)

    async def run(self):
        env, dut = self.env, self.env.dut
        readies = [dut.rx_mac0_tready, dut.rx_mac1_tready]
        valids = [dut.mac0_rx_tvalid, dut.mac1_rx_tvalid]
        held = 0
        while True:
            await RisingEdge(dut.clk)
            ready = [int(signal.value) for signal in readies]

            # In reset, where tready may stay high up to the second edge after the assertion
            if not int(dut.rst_n.value):
                held += 1
                self.state = "reset"
                self.reset_cycles += 1
                for port in range(m.PORTS):
                    if held > tb.READY_RESET_EDGES and ready[port]:
                        self.fail_once(self.high_in_reset, port,
                                       f"port {port}: tready high in reset at cycle {env.cycle}")
                continue
            held = 0

            # Initialization
            if self.state == "reset":
                self.state = "initialization"
                self.release = env.cycle
            if self.state == "initialization":
                if any(ready):
                    env.check(all(ready), f"tready {ready} at the end of initialization, cycle {env.cycle}")
                    self.init_lengths.append(env.cycle - self.release)
                    self.state = "operation"
                elif env.cycle - self.release == tb.INIT_BOUND + 4:
                    env.fail(f"tready low {env.cycle - self.release} cycles after the reset release")
                continue

            # Operation
            self.operation_cycles += 1
            self.valid_cycles += any(int(signal.value) for signal in valids)
            for port in range(m.PORTS):
                if not ready[port]:
                    self.fail_once(self.low_in_operation, port,
                                   f"port {port}: tready low in operation at cycle {env.cycle}")


class FrameLog:
    """Frames by port and time stamp, kept out of the model, and their ring entries."""

    def __init__(self, env, ring):
        self.env = env
        self.ring = ring
        self.frames = {}
        self.since = 0
        self.counted = [0, 0]
        self.cut = [0, 0]
        self.entries = 0
        env.frame_hook = self.frame
        env.scoreboard.delivery_hook = self.delivery

    def restart(self):
        self.frames.clear()
        self.since = self.env.release_cycle
        self.counted = [0, 0]
        self.cut = [0, 0]
        self.entries = 0

    def frame(self, frame):
        if frame.last_cycle >= self.since:
            self.counted[frame.port] += 1
            self.cut[frame.port] += frame.cut
            self.frames[(frame.port, frame.timestamp)] = frame
        return True

    def delivery(self, ring, data, header):
        port = header["flags"] & 1
        frame = self.frames.get((port, header["time"]))
        self.env.check(ring == self.ring and frame is not None and not frame.cut
                       and data[16:] == frame.data and header["info"] == len(frame.data),
                       f"ring {ring} port {port}: entry of {header['length']} bytes at time {header['time']} "
                       f"matches no frame sent")
        self.entries += 1
        return True


async def line_rate(env, count, length, rate=1.0):
    senders = [cocotb.start_soon(env.rx[port].send_paced(
        [Flow(port, 3000 + number % 64, kind=number % 2).sent(length) for number in range(count)], env, rate=rate))
        for port in range(m.PORTS)]
    return senders


async def settle(env, log, timeout=60000):
    """Wait until every port is idle and the ring has as many entries as DELIVERED counts."""
    for agent in env.rx:
        await agent.idle()
    limit = env.cycle + timeout
    while True:
        await ClockCycles(env.dut.clk, 200)
        await env.rings.poll([log.ring])
        delivered = await env.csr.counter(m.CNT_DELIVERED + log.ring)
        if delivered == log.entries:
            return delivered
        if env.cycle > limit:
            raise CheckFailure(f"DELIVERED[{log.ring}] {delivered} against {log.entries} entries read")


async def check_fates(env, log, label):
    counters = await env.csr.counters()
    for port in range(m.PORTS):
        env.check(counters[m.CNT_RX_FRAMES + port] == log.counted[port],
                  f"{label}: RX_FRAMES[{port}] {counters[m.CNT_RX_FRAMES + port]}, "
                  f"{log.counted[port]} last beats accepted")
        env.check(counters[m.CNT_ERR_RESET_CUT + port] == log.cut[port],
                  f"{label}: ERR_RESET_CUT[{port}] {counters[m.CNT_ERR_RESET_CUT + port]}, {log.cut[port]} cut")
    per_port, shared = FATE_COUNTERS
    fates = sum(counters[base + port] for base in per_port for port in range(m.PORTS))
    fates += sum(counters[index] for index in shared)
    fates += sum(counters[m.CNT_DELIVERED + ring] + counters[m.CNT_RING_FULL + ring] for ring in range(m.CHANNELS))
    received = counters[m.CNT_RX_FRAMES] + counters[m.CNT_RX_FRAMES + 1]
    env.check(received == fates, f"{label}: RX_FRAMES {received} against {fates} fates")
    return counters

# =============================================================================
# 1. tready under overload and across rst_n
# =============================================================================


@pyuvm.test()
class ReceiveReadyOverloadAndReset(NfmBaseTest):
    """Both ports at line rate while the host write channel stalls for 1,500 cycles, so the
    block drops frames for overload, then rst_n in mid-frame with traffic running on. tready
    must stay high in every cycle of operation, be low in reset from the third edge on, and
    come back on both ports in one cycle within 300 cycles of the release."""

    async def body(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
        await env.configure(rings=[DELIVERY_RING, m.COMPLETION_RING], size_log2=20,
                            commit={m.REG_DEFAULT_ACTION_LO: whole})
        watch = ReadyWatch(env)
        log = FrameLog(env, DELIVERY_RING)

        # Overload behind a stalled host write channel
        channels = (env.host.write_if.aw_channel, env.host.write_if.w_channel)
        senders = await line_rate(env, 700, 60)
        await ClockCycles(env.dut.clk, 100)
        for channel in channels:
            channel.pause = True
        await ClockCycles(env.dut.clk, STALL_CYCLES)
        for channel in channels:
            channel.pause = False
        for sender in senders:
            await sender
        await settle(env, log)
        counters = await check_fates(env, log, "overload")
        overload = sum(counters[base + port] for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO)
                       for port in range(m.PORTS))
        env.check(overload > 0, "no overload drop while the host write channel stalled")
        first = (watch.operation_cycles, overload, counters[m.CNT_DELIVERED + DELIVERY_RING])

        # rst_n with both ports in mid-frame, 1,000-byte frames running on
        senders = await line_rate(env, 80, 1000)
        await env.wait_until(env.cut_on_both_ports, 2000, "both ports in mid-frame", step=1)
        await env.reset_block(cycles=12)
        log.restart()
        await env.wait_initialized()
        await env.configure(rings=[DELIVERY_RING, m.COMPLETION_RING], size_log2=20,
                            commit={m.REG_DEFAULT_ACTION_LO: whole})
        for sender in senders:
            await sender
        await settle(env, log)
        counters = await check_fates(env, log, "after the reset")
        env.check(sum(log.cut) == 2, f"{log.cut} frames cut by the reset, expected one per port")
        env.check(watch.reset_cycles >= 12 and len(watch.init_lengths) == 1
                  and watch.init_lengths[0] <= tb.INIT_BOUND + 2,
                  f"{watch.reset_cycles} reset cycles seen, initialization {watch.init_lengths}")
        env.check(watch.operation_cycles > STALL_CYCLES and watch.valid_cycles > STALL_CYCLES,
                  f"watched {watch.operation_cycles} cycles of operation, {watch.valid_cycles} with tvalid")
        report(env, [f"receive tready: {watch.operation_cycles} cycles of operation ({watch.valid_cycles} with "
                     f"tvalid), tready low in {sum(watch.low_in_operation)} of them, high in "
                     f"{sum(watch.high_in_reset)} of {watch.reset_cycles} reset cycles, initialization "
                     f"{watch.init_lengths} cycles. Before the reset {first[1]} overload drops and "
                     f"{first[2]} deliveries in {first[0]} cycles, after it "
                     f"{counters[m.CNT_DELIVERED + DELIVERY_RING]} deliveries and reset cuts {log.cut}"])

# =============================================================================
# 2. tready across por_n alone
# =============================================================================


@pyuvm.test()
class ReceiveReadyThroughPorAlone(NfmBaseTest):
    """por_n alone for 6 and 20 cycles while both ports are in mid-frame. por_n alone clears the
    in-frame flags and nothing else, so it is no reset of the ports, and tready must stay high
    in every cycle."""

    async def body(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
        await env.configure(rings=[DELIVERY_RING, m.COMPLETION_RING], size_log2=20,
                            commit={m.REG_DEFAULT_ACTION_LO: whole})
        watch = ReadyWatch(env)
        log = FrameLog(env, DELIVERY_RING)
        senders = await line_rate(env, 40, 1000, rate=0.9)
        for cycles in (6, 20):
            await env.wait_until(lambda: all(env.in_frame), 2000, "both ports in mid-frame", step=1)
            await env.por_pulse(cycles)
            await ClockCycles(env.dut.clk, 300)
        for sender in senders:
            await sender
        await settle(env, log)
        await check_fates(env, log, "por_n alone")
        env.check(watch.reset_cycles == 0 and watch.operation_cycles > 1000,
                  f"{watch.reset_cycles} cycles with rst_n low, {watch.operation_cycles} watched")
        report(env, [f"receive tready across por_n alone: tready low in {watch.low_in_operation} cycles "
                     f"of {watch.operation_cycles} per port, {log.entries} deliveries"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_rx_ready"))
    def test_nfm_rx_ready(testcase):
        run_module("test_nfm_rx_ready", testcase=testcase)
