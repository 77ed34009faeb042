# =============================================================================
# test_nfm_reset_edge.py : rst_n between clock edges at a receive beat
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, report  # noqa: E402

DELIVERY_RING = 6
LEAD_PS = 300
FRAMES_BEFORE = 8
FRAMES_AFTER = 6
IRQ_PATTERN = 0x0F0F0
HIGH_EDGES = [1, 2]
POSITIONS = {"first": "a first beat", "last": "a last beat", "next": "the edge ahead of a first beat"}

# =============================================================================
# Traffic that software can hold
# =============================================================================


class PacedTraffic:
    """Frames of one port at line rate. Held, it queues nothing new to the MAC, so that
    after a reset the port carries only what the MAC already had."""

    def __init__(self, env, port, frames):
        self.env = env
        self.port = port
        self.frames = list(frames)
        self.held = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        agent = self.env.rx[self.port]
        for frame in self.frames:
            while self.held:
                await ClockCycles(self.env.dut.clk, 4)
            await agent.send_paced([frame], self.env, rate=1.0)

# =============================================================================
# Reset at a chosen beat
# =============================================================================


async def quiet_register_port(env):
    env.rings.stop()
    master = env.csr.master
    await env.wait_until(lambda: master.write_if.idle() and master.read_if.idle(), 400,
                         "register port idle", step=1)


async def reset_at(env, traffic, position):
    """rst_n falls LEAD_PS before the edge that takes a first beat, a last beat, or, for
    "next", the edge after it, when the MAC is between frames with one queued. Returns the
    frame the edge belongs to and the cycle number of the first edge after the assertion."""
    port = traffic.port
    dut = env.dut
    valid = getattr(dut, f"mac{port}_rx_tvalid")
    last = getattr(dut, f"mac{port}_rx_tlast")
    agent = env.rx[port]
    for _ in range(4000):
        await RisingEdge(dut.clk)
        await Timer(tb.CLOCK_NS * 1000 - LEAD_PS, "ps")
        offered = int(valid.value)
        if position == "first":
            found = offered and not env.in_frame[port]
        elif position == "last":
            found = offered and int(last.value) and env.in_frame[port]
        else:
            found = not offered and not agent.source.empty()
        if found and agent.sent:
            break
    else:
        raise CheckFailure(f"port {port}: no {position} beat offered")
    frame = agent.sent[0]
    cycle = env.cycle
    traffic.held = True
    await env.reset_block()
    return frame, cycle


def expected_cut(frame, position, high_edges):
    """Beats of the frame taken at the edges where tready was still high, and whether the
    frame is open when tready falls. A frame that ends in those edges is lost uncounted."""
    beats = len(frame.beats())
    if position == "last":
        return 1, False
    offset = 0 if position == "first" else 1
    taken = min(beats, max(len(high_edges) - offset, 0))
    return taken, 0 < taken < beats


def check_first_accesses(env, label):
    """Both receive ports and the register port each take a transfer offered during
    initialization in its first cycle."""
    first = env.first_ready.get("tready0")
    env.check(first is not None and env.first_ready.get("tready1") == first,
              f"{label}: receive ports ready in cycles {env.first_ready}")
    if first is None:
        return
    env.check(first - env.release_cycle <= tb.INIT_BOUND + 2,
              f"{label}: initialization took {first - env.release_cycle} cycles")
    for name in ("rx0", "rx1", "aw", "w", "ar"):
        env.check(env.first_transfer.get(name) == first,
                  f"{label}: {name} transfer in cycle {env.first_transfer.get(name)}, "
                  f"first cycle after initialization {first}")


async def reset_episode(env, port, length, position):
    """One reset at a beat of a line-rate stream on one port, then the block set up again
    and the stream taken up. Returns a line for the report."""
    label = f"port {port}, {length}-byte frames, rst_n before {POSITIONS[position]}"
    flows = [Flow(port, 900 + 16 * port + number, kind=1) for number in range(8)]
    stream = [flows[number % 8].sent(length) for number in range(FRAMES_BEFORE + FRAMES_AFTER)]
    traffic = PacedTraffic(env, port, stream)
    await env.wait_until(lambda: stream[FRAMES_BEFORE // 2].last_cycle >= 0, 4000,
                         f"{label}: traffic under way", step=1)
    await quiet_register_port(env)

    # Assertion between edges
    frame, cycle = await reset_at(env, traffic, position)
    before, after = env.reset_ready
    env.check(after == before == [1, 1],
              f"{label}: tready {before} before rst_n and {after} 100 ps after it")
    high_edges = env.reset_ready_edges[port]
    env.check(high_edges == HIGH_EDGES,
              f"{label}: tready high at edges {high_edges} after rst_n, {HIGH_EDGES} expected")
    taken, cut = expected_cut(frame, position, high_edges)
    agent = env.rx[port]
    still_open = env.in_frame[port] and bool(agent.sent) and agent.sent[0] is frame and frame.cut
    env.check(still_open == cut, f"{label}: frame with {taken} of {len(frame.beats())} beats taken "
                                 f"in reset predicted {'cut' if still_open else 'not cut'}")
    offset = 1 if position == "next" else 0
    first_edge = cycle + offset
    if position != "last":
        env.check(frame.first_cycle == first_edge,
                  f"{label}: first beat taken in cycle {frame.first_cycle}, edge {first_edge} expected")
    if taken and not cut:
        last_edge = cycle if position == "last" else first_edge + taken - 1
        env.check(frame.last_cycle == last_edge,
                  f"{label}: last beat taken in cycle {frame.last_cycle}, edge {last_edge} expected")

    # Transfers offered before initialization ends
    offered = [env.rx[other].send(Flow(other, 990 + other, kind=1).sent(60)) for other in range(m.PORTS)]
    write = cocotb.start_soon(env.csr.write(m.REG_IRQ_ENABLE, IRQ_PATTERN))
    status = cocotb.start_soon(env.csr.read(m.REG_STATUS))
    await env.wait_initialized()
    await write
    env.check((await status) & 1 == 1, f"{label}: STATUS.ready clear in the first read")
    check_first_accesses(env, label)

    # Stream taken up again. The frames that reached the MAC before the hold are classified
    # first, so that none of them races the commit.
    await env.drain()
    await ClockCycles(env.dut.clk, 200)
    whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
    await env.configure(rings=[DELIVERY_RING, m.COMPLETION_RING], commit={m.REG_DEFAULT_ACTION_LO: whole})
    traffic.held = False
    await traffic.task
    counters = await env.finish()
    fresh = sorted((sent for sent in stream + offered[port:port + 1] if sent.first_cycle > env.release_cycle),
                   key=lambda sent: sent.first_cycle)
    env.check(fresh and fresh[0].first_beat == 0 and not fresh[0].cut and fresh[0].result.fate != "error",
              f"{label}: first frame after the reset not taken whole")
    cuts = counters[m.CNT_ERR_RESET_CUT + port]
    env.check(cuts == int(cut) and counters[m.CNT_ERR_RESET_CUT + 1 - port] == 0,
              f"{label}: ERR_RESET_CUT {counters[m.CNT_ERR_RESET_CUT:m.CNT_ERR_RESET_CUT + 2]}")
    return (f"{label}: tready high at edges {high_edges}, {taken} beats taken in reset, "
            f"{'cut' if cut else 'not cut'}, RX_FRAMES {counters[m.CNT_RX_FRAMES + port]}, "
            f"ERR_RESET_CUT {cuts}, DELIVERED {counters[m.CNT_DELIVERED + DELIVERY_RING]}")


async def run_episodes(env, length, positions):
    whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
    await env.configure(rings=[DELIVERY_RING, m.COMPLETION_RING], commit={m.REG_DEFAULT_ACTION_LO: whole})
    lines = []
    for port in range(m.PORTS):
        for position in positions:
            lines.append(await reset_episode(env, port, length, position))
    report(env, lines)

# =============================================================================
# Tests
# =============================================================================


@pyuvm.test()
class ResetEdgeLongFrames(NfmBaseTest):
    """1,518-byte frames (24 beats) at line rate, rst_n before a first and before a last beat."""

    async def body(self):
        await run_episodes(self.env, 1518, ("first", "last"))


@pyuvm.test()
class ResetEdgeOneBeatFrames(NfmBaseTest):
    """60-byte frames at line rate, rst_n before a beat and before the edge after it."""

    async def body(self):
        await run_episodes(self.env, 60, ("first", "next"))


@pyuvm.test()
class ResetEdgeTwoBeatFrames(NfmBaseTest):
    """100-byte frames at line rate, rst_n before a first beat, a last beat and the edge after
    a gap."""

    async def body(self):
        await run_episodes(self.env, 100, ("first", "last", "next"))

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_reset_edge"))
    def test_nfm_reset_edge(testcase):
        run_module("test_nfm_reset_edge", testcase=testcase)
