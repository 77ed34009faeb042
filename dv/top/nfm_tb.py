# =============================================================================
# nfm_tb.py : top-level testbench environment of nfm_top
# =============================================================================

import logging
import os
import random
import sys
import time
import zlib
from collections import defaultdict, deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pyuvm
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import (AxiBus, AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSource)
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.sparse_memory import SparseMemory
from pyuvm import uvm_analysis_port, uvm_component, uvm_env, uvm_subscriber, uvm_test

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import nfm_model as m  # noqa: E402

# =============================================================================
# Address map and timing
# =============================================================================

CLOCK_NS = 2
CLOCK_HIGH = Immediate(1)
PTP_NS_PER_CYCLE = 1.739
INIT_BOUND = 300
READY_RESET_EDGES = 2
EXACT_CLEAR_CYCLES = 10240

CMD_BASE = 0x1000_0000
RING_AREA = 0x2000_0000
RING_SPACING = 0x0100_0000
DRAM_BASE = 0x8_0000_0000
HOST_BYTES = 1 << 40
DRAM_BYTES = 1 << 40

WIRE_OVERHEAD = 24
CHANGE_OPCODES = (m.OP_EXACT_ADD, m.OP_EXACT_DELETE)
LINE_BYTES_PER_CYCLE = 100e9 / 8 * PTP_NS_PER_CYCLE * 1e-9


def ring_base(ring):
    return RING_AREA + RING_SPACING * ring


def tb_ring_base(ring):
    return RING_AREA + RING_SPACING * ring


def wire_cycles(length):
    """Cycles one frame of this length (no FCS) takes on a 100 GbE wire."""
    return (length + WIRE_OVERHEAD) / LINE_BYTES_PER_CYCLE


class CheckFailure(AssertionError):
    pass

# =============================================================================
# Frames as sent
# =============================================================================


@dataclass
class SentFrame:
    port: int
    data: bytes
    keeps: list = None
    tuser: int = 0
    tag: object = None
    sequence: int = 0
    first_cycle: int = -1
    last_cycle: int = -1
    timestamp: int = 0
    cut: bool = False
    first_beat: int = 0

    def beats(self):
        return m.frame_beats(self.data, self.keeps)

    def stream_frame(self, rng):
        beats = self.beats()
        tdata, tkeep, tuser = bytearray(), [], []
        for index, (chunk, keep) in enumerate(beats):
            last = index == len(beats) - 1
            if last and keep and (keep & (keep + 1)) == 0:
                width = keep.bit_length()
                tdata += chunk[:width]
                tkeep += [1] * width
                tuser += [self.tuser] * width
            else:
                tdata += chunk
                tkeep += [(keep >> lane) & 1 for lane in range(m.BEAT_BYTES)]
                # tuser is sampled on the last beat only, so other beats carry noise
                tuser += [self.tuser if last else rng.randrange(2)] * m.BEAT_BYTES
        return AxiStreamFrame(tdata=bytes(tdata), tkeep=tkeep, tuser=tuser)

# =============================================================================
# Receive agent
# =============================================================================


class RxAgent(uvm_component):
    """AxiStreamSource on one MAC port with line-rate pacing."""

    def __init__(self, name, parent, port):
        super().__init__(name, parent)
        self.port = port

    def build_phase(self):
        dut = cocotb.top
        bus = AxiStreamBus.from_prefix(dut, f"mac{self.port}_rx")
        ready = getattr(dut, f"rx_mac{self.port}_tready")
        bus.tready = ready
        bus._signals["tready"] = ready
        self.source = AxiStreamSource(bus, dut.clk)
        self.sent = deque()
        self.ap = uvm_analysis_port("ap", self)
        self.sequence = 0
        self.rng = random.Random(100 + self.port)
        self.next_start = 0.0

    def send(self, frame):
        frame.port = self.port
        frame.sequence = self.sequence
        self.sequence += 1
        self.sent.append(frame)
        self.source.send_nowait(frame.stream_frame(self.rng))
        return frame

    async def send_paced(self, frames, env, rate=1.0):
        """Frames at a fraction of line rate, each starting when the wire allows."""
        for frame in frames:
            start = max(self.next_start, float(env.cycle))
            wait = int(start) - env.cycle
            if wait > 0:
                await ClockCycles(env.dut.clk, wait)
            self.send(frame)
            self.next_start = start + wire_cycles(len(frame.data)) / rate

    async def idle(self):
        while self.sent or not self.source.idle():
            await ClockCycles(cocotb.top.clk, 8)

# =============================================================================
# Register agent
# =============================================================================


class CsrAgent(uvm_component):
    def build_phase(self):
        dut = cocotb.top
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_csr"), dut.clk, dut.rst_n,
                                    reset_active_level=False)

    async def read(self, address):
        return await self.master.read_dword(address)

    async def write(self, address, value):
        await self.master.write_dword(address, value & 0xFFFFFFFF)

    async def write64(self, address, value):
        await self.write(address, value)
        await self.write(address + 4, value >> 32)

    async def counter(self, index):
        low = await self.read(m.counter_register(index))
        high = await self.read(m.counter_register(index) + 4)
        return low | (high << 32)

    async def counters(self):
        return [await self.counter(index) for index in range(m.COUNTERS)]

# =============================================================================
# AXI slave models
# =============================================================================


FULL_STROBES = (1 << 64) - 1


def strobe_runs(strobes):
    """Runs of set strobe lanes in one beat, as (first lane, lane after the run)."""
    if strobes == FULL_STROBES:
        return [(0, 64)]
    runs = []
    start = None
    for lane in range(65):
        on = lane < 64 and (strobes >> lane) & 1
        if on and start is None:
            start = lane
        elif not on and start is not None:
            runs.append((start, lane))
            start = None
    return runs


class DelayedWrite(AxiRamWrite):
    """Write slave with per-beat hooks, random B latency, error injection and checks."""

    def __init__(self, bus, clock, reset, memory, env, name, id_range, single_beat):
        self.memory = memory
        self.env = env
        self.name = name
        self.id_range = id_range
        self.single_beat = single_beat
        self.b_latency = (1, 1)
        self.error = None
        self.on_write = None
        self.on_address = None
        self.on_response = None
        self.rng = random.Random(zlib.crc32(name.encode()))
        self.epoch = 0
        self.last_due = defaultdict(int)
        self.outstanding = 0
        super().__init__(bus, clock, reset, reset_active_level=False, mem=memory)

    def _handle_reset(self, state):
        if state:
            self.epoch += 1
            self.last_due.clear()
            self.outstanding = 0
        super()._handle_reset(state)

    def _check(self, condition, message):
        if not condition:
            self.env.fail(f"{self.name} write: {message}")

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            awid, address, length = int(aw.awid), int(aw.awaddr), int(aw.awlen)
            self._check(int(aw.awsize) == 6 and int(aw.awburst) == 1, "awsize or awburst")
            self._check(int(aw.awlock) == 0 and int(aw.awcache) == 3 and int(aw.awprot) == 0,
                        "awlock, awcache or awprot")
            self._check(address % 64 == 0, f"unaligned address {address:#x}")
            self._check(length <= 15 and (not self.single_beat or length == 0), f"awlen {length}")
            self._check((address & 0xFFF) + 64 * (length + 1) <= 0x1000, "burst crosses 4 KB")
            self._check(self.id_range[0] <= awid <= self.id_range[1], f"awid {awid}")
            if self.on_address:
                self.on_address(awid, address, length)
            self.outstanding += 1
            failed = False
            for beat in range(length + 1):
                w = await self.w_channel.recv()
                data = int(w.wdata).to_bytes(64, "little")
                strobes = int(w.wstrb)
                self._check(int(w.wlast) == (beat == length), "wlast")
                if self.single_beat:
                    self._check(strobes == FULL_STROBES, "partial DRAM strobes")
                beat_address = address + 64 * beat
                for start, end in strobe_runs(strobes):
                    self.memory.write(beat_address + start, data[start:end])
                    if self.on_write:
                        self.on_write(awid, beat_address + start, data[start:end])
                if self.error and self.error(awid, beat_address):
                    failed = True
            resp = AxiResp.SLVERR if failed else AxiResp.OKAY
            if failed:
                self.env.cover(f"error.{self.name}_write")
            low, high = self.b_latency
            due = max(self.env.cycle + self.rng.randint(low, high), self.last_due[awid] + 1)
            self.last_due[awid] = due
            cocotb.start_soon(self._respond(awid, address, resp, due, self.epoch))

    async def _respond(self, awid, address, resp, due, epoch):
        wait = due - self.env.cycle
        if wait > 0:
            await ClockCycles(self.clock, wait)
        # A response to a transaction from before a reset never arrives after it
        if epoch != self.epoch:
            return
        b = self.b_channel._transaction_obj()
        b.bid = awid
        b.bresp = resp
        await self.b_channel.send(b)
        self.outstanding -= 1
        if self.on_response:
            self.on_response(awid, address, resp)


class HostRead(AxiRamRead):
    """Command fetch slave with fetch-cycle log, optional read latency and read error injection."""

    def __init__(self, bus, clock, reset, memory, env):
        self.memory = memory
        self.env = env
        self.error = None
        self.fetch_cycle = {}
        self.queued = deque()
        # Cycles from each AR to its first R beat, none by default
        self.latency = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=memory)

    def _handle_reset(self, state):
        if state:
            self.queued.clear()
        super()._handle_reset(state)

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            arid, address, length = int(ar.arid), int(ar.araddr), int(ar.arlen)
            checks = [(arid == 17, f"arid {arid}"), (int(ar.arsize) == 6, "arsize"),
                      (int(ar.arburst) == 1, "arburst"), (length <= 15, "arlen"),
                      (address % 64 == 0, "unaligned"),
                      ((address & 0xFFF) + 64 * (length + 1) <= 0x1000, "4 KB crossing")]
            for condition, message in checks:
                if not condition:
                    self.env.fail(f"host read: {message}")
            if self.latency is not None:
                await ClockCycles(self.clock, self.latency())
            for beat in range(length + 1):
                beat_address = address + 64 * beat
                r = self.r_channel._transaction_obj()
                r.rid = arid
                r.rlast = beat == length
                r.rdata = int.from_bytes(self.memory.read(beat_address, 64), "little")
                r.rresp = AxiResp.SLVERR if self.error and self.error(beat_address) else AxiResp.OKAY
                if r.rresp != AxiResp.OKAY:
                    self.env.cover("error.host_read")
                self.queued.append(beat_address)
                await self.r_channel.send(r)


class DramRead(AxiRamRead):
    """Pipelined DRAM read slave with a fixed round trip."""

    def __init__(self, bus, clock, reset, memory, env, latency):
        self.memory = memory
        self.env = env
        self.latency = latency
        self.error = None
        self.pending = deque()
        self.responder = None
        self.kick = Event()
        self.busy_ids = set()
        self.reads = 0
        super().__init__(bus, clock, reset, reset_active_level=False, mem=memory)

    def _handle_reset(self, state):
        if state:
            self.pending.clear()
            self.busy_ids.clear()
            if self.responder is not None:
                self.responder.cancel()
                self.responder = None
        else:
            self.responder = cocotb.start_soon(self._respond())
        super()._handle_reset(state)

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            arid, address, length = int(ar.arid), int(ar.araddr), int(ar.arlen)
            if not (arid < 64 and length == 0 and int(ar.arsize) == 6 and address % 64 == 0):
                self.env.fail(f"DRAM read: arid {arid} arlen {length} address {address:#x}")
            if arid in self.busy_ids:
                self.env.fail(f"DRAM read: tracker {arid} reused before its data returned")
            self.busy_ids.add(arid)
            self.env.dram.open_transaction(address, "read")
            self.reads += 1
            # The handshake was one cycle before the sink handed the beat over
            self.pending.append((self.env.cycle - 1 + self.latency, arid, address))
            self.kick.set()

    async def _respond(self):
        while True:
            if not self.pending:
                self.kick.clear()
                await self.kick.wait()
                continue
            due, arid, address = self.pending[0]
            wait = due - self.env.cycle
            if wait > 0:
                await ClockCycles(self.clock, wait)
            self.pending.popleft()
            r = self.r_channel._transaction_obj()
            r.rid = arid
            r.rlast = 1
            r.rdata = int.from_bytes(self.memory.read(address, 64), "little")
            r.rresp = AxiResp.SLVERR if self.error and self.error(address) else AxiResp.OKAY
            if r.rresp != AxiResp.OKAY:
                self.env.cover("error.dram_read")
            await self.r_channel.send(r)
            self.busy_ids.discard(arid)
            self.env.dram.close_transaction(address)


class _Bus:
    def __init__(self, write, read):
        self.write = write
        self.read = read


class HostMemory(uvm_component):
    """Host memory: command ring reads and ring writes, with per-byte write counts."""

    def build_phase(self):
        dut = cocotb.top
        self.env = self.parent
        self.memory = SparseMemory(HOST_BYTES)
        bus = AxiBus.from_prefix(dut, "m_host")
        self.write_if = DelayedWrite(bus.write, dut.clk, dut.rst_n, self.memory, self.env,
                                     "host", (0, 16), False)
        self.read_if = HostRead(bus.read, dut.clk, dut.rst_n, self.memory, self.env)
        self.write_if.on_write = self._on_write
        self.write_if.on_response = self._on_response
        self.write_count = defaultdict(int)
        self.write_cycle = {}
        self.errors_injected = 0
        self.bursts = deque()
        self.beats = deque()
        cocotb.start_soon(self._watch_handshakes())

    async def _watch_handshakes(self):
        """Command beats taken on R and completion units written on W, stamped by one
        counter so that a latency is exact to the cycle. The slave models hand over beats
        queued ahead of the handshake, so their own cycles cannot be used."""
        dut = cocotb.top
        completion_base = tb_ring_base(m.COMPLETION_RING)
        edge = RisingEdge(dut.clk)
        rvalid, rready = dut.m_host_rvalid, dut.m_host_rready
        awvalid, awready, awaddr, awlen = dut.m_host_awvalid, dut.m_host_awready, dut.m_host_awaddr, dut.m_host_awlen
        wvalid, wready, wstrb = dut.m_host_wvalid, dut.m_host_wready, dut.m_host_wstrb
        reader = self.read_if
        env = self.env
        while True:
            await edge
            cycle = env.cycle
            if env.in_reset:
                self.bursts.clear()
                self.beats.clear()
                continue
            if reader.queued and int(rvalid.value) and int(rready.value):
                reader.fetch_cycle[reader.queued.popleft()] = cycle
            if int(awvalid.value) and int(awready.value):
                self.bursts.append([int(awaddr.value), int(awlen.value) + 1])
            if int(wvalid.value) and int(wready.value):
                self.beats.append((cycle, int(wstrb.value)))
            # Data may run ahead of its address
            while self.bursts and self.beats:
                beat_cycle, strobes = self.beats.popleft()
                burst = self.bursts[0]
                address = burst[0]
                burst[0] += 64
                burst[1] -= 1
                if burst[1] == 0:
                    self.bursts.popleft()
                if address >= completion_base:
                    for lane in range(4):
                        if (strobes >> (16 * lane)) & 0xFFFF:
                            self.write_cycle[address + 16 * lane] = beat_cycle

    def _on_write(self, awid, address, data):
        if address >= RING_AREA:
            ring = (address - RING_AREA) // RING_SPACING
            if ring != awid:
                self.env.fail(f"host write id {awid} into ring {ring} at {address:#x}")
        for offset in range(len(data)):
            self.write_count[address + offset] += 1

    def _on_response(self, awid, address, resp):
        if resp != AxiResp.OKAY:
            self.errors_injected += 1

    def backpressure(self, chance):
        """Random ready gaps on the write address and data channels."""
        rng = random.Random(7)

        def pauses():
            while True:
                yield rng.random() < chance

        if chance:
            self.write_if.aw_channel.set_pause_generator(pauses())
            self.write_if.w_channel.set_pause_generator(pauses())
        else:
            self.hold_writes(False)

    def hold_writes(self, held):
        """Write address and data channels held not ready, or released, with no random gaps.
        Stopping a pause generator keeps its last value, which may be a pause."""
        for channel in (self.write_if.aw_channel, self.write_if.w_channel):
            channel.clear_pause_generator()
            channel.pause = held


class DramMemory(uvm_component):
    """Record DRAM with a 115-cycle read path and random write responses."""

    def build_phase(self):
        dut = cocotb.top
        self.env = self.parent
        self.memory = SparseMemory(DRAM_BYTES)
        latency = int(os.environ.get("NFM_DRAM_LATENCY", "115"))
        bus = AxiBus.from_prefix(dut, "m_dram")
        self.write_if = DelayedWrite(bus.write, dut.clk, dut.rst_n, self.memory, self.env,
                                     "dram", (64, 127), True)
        self.write_if.b_latency = (20, 90)
        self.write_if.on_address = self._on_address
        self.write_if.on_response = self._on_response
        self.read_if = DramRead(bus.read, dut.clk, dut.rst_n, self.memory, self.env, latency)
        self.open = {}
        self.writes = 0
        self.errors_injected = 0

    def open_transaction(self, address, kind):
        if address in self.open:
            self.env.fail(f"DRAM: {kind} of {address:#x} while a {self.open[address]} is outstanding")
        self.open[address] = kind

    def close_transaction(self, address):
        self.open.pop(address, None)

    def _on_address(self, awid, address, length):
        self.open_transaction(address, "write")
        self.writes += 1

    def _on_response(self, awid, address, resp):
        self.close_transaction(address)
        if resp != AxiResp.OKAY:
            self.errors_injected += 1

    def reset_state(self):
        self.open.clear()

    def record_address(self, index):
        return DRAM_BASE + 64 * index

    def read_record(self, index):
        return self.memory.read(self.record_address(index), 64)

    def write_record(self, index, image):
        self.memory.write(self.record_address(index), bytes(image))


class DramOccupancy:
    """Outstanding DRAM reads (AR to R) and writes (AW to B) at the port, cycle by cycle,
    with read lifetimes. Counts run from the start, peaks and means over a window."""

    def __init__(self, env, trackers=64):
        self.env = env
        self.trackers = trackers
        self.reads = {}
        self.writes = {}
        self.total_reads = 0
        self.total_writes = 0
        self.last_event = 0
        self.measuring = False
        self.clear_window()
        cocotb.start_soon(self._watch())

    def clear_window(self):
        self.cycles = 0
        self.read_sum = 0
        self.write_sum = 0
        self.read_peak = 0
        self.write_peak = 0
        self.window_reads = 0
        self.window_writes = 0
        self.lifetimes = []

    def start(self):
        self.clear_window()
        self.measuring = True

    def stop(self):
        self.measuring = False

    def idle(self):
        return not self.reads and not self.writes

    def summary(self):
        cycles = max(self.cycles, 1)
        lifetimes = self.lifetimes or [0]
        return {"cycles": self.cycles, "reads": self.window_reads, "writes": self.window_writes,
                "read_peak": self.read_peak, "read_mean": self.read_sum / cycles,
                "write_peak": self.write_peak, "write_mean": self.write_sum / cycles,
                "lifetime_mean": sum(lifetimes) / len(lifetimes),
                "lifetime_min": min(lifetimes), "lifetime_max": max(lifetimes)}

    async def _watch(self):
        env, dut = self.env, self.env.dut
        edge = RisingEdge(dut.clk)
        rvalid, rready, rid = dut.m_dram_rvalid, dut.m_dram_rready, dut.m_dram_rid
        bvalid, bready, bid = dut.m_dram_bvalid, dut.m_dram_bready, dut.m_dram_bid
        arvalid, arready, arid = dut.m_dram_arvalid, dut.m_dram_arready, dut.m_dram_arid
        awvalid, awready, awid = dut.m_dram_awvalid, dut.m_dram_awready, dut.m_dram_awid
        while True:
            await edge
            if env.in_reset:
                self.reads.clear()
                self.writes.clear()
                continue
            cycle = env.cycle
            if int(rvalid.value) and int(rready.value):
                issued = self.reads.pop(int(rid.value), None)
                if issued is None:
                    env.fail(f"DRAM R beat with ID {int(rid.value)} and no read open")
                elif issued[1]:
                    self.lifetimes.append(cycle - issued[0])
            if int(bvalid.value) and int(bready.value):
                if self.writes.pop(int(bid.value), None) is None:
                    env.fail(f"DRAM B response with ID {int(bid.value)} and no write open")
            if int(arvalid.value) and int(arready.value):
                ident = int(arid.value)
                env.check(ident < self.trackers and ident not in self.reads,
                          f"DRAM read ID {ident} is no free tracker of {self.trackers}")
                self.reads[ident] = (cycle, self.measuring)
                self.total_reads += 1
                self.window_reads += self.measuring
                self.last_event = cycle
            if int(awvalid.value) and int(awready.value):
                ident = int(awid.value)
                env.check(64 <= ident < 64 + self.trackers and ident not in self.writes,
                          f"DRAM write ID {ident} is no free write-back slot of {self.trackers}")
                self.writes[ident] = cycle
                self.total_writes += 1
                self.window_writes += self.measuring
                self.last_event = cycle
            if self.measuring:
                self.cycles += 1
                self.read_sum += len(self.reads)
                self.write_sum += len(self.writes)
                self.read_peak = max(self.read_peak, len(self.reads))
                self.write_peak = max(self.write_peak, len(self.writes))

# =============================================================================
# Command ring software
# =============================================================================


@dataclass
class PendingCommand:
    tag: int
    data: bytes
    address: int
    expected: object
    done: Event = field(default_factory=Event)
    completion: dict = None
    latency: int = -1
    check: object = None
    done_cycle: int = -1
    key: object = None
    rule: object = None
    sequence: int = 0
    moves: int = 0
    bound: int = None
    contested: bool = False
    submitted: int = -1
    fetched: int = -1
    written: int = -1
    position: int = -1
    completed: int = -1
    changes_before: tuple = None
    freed_stash: int = None


class CommandAgent(uvm_component):
    """Writes commands into the command ring and matches their completions."""

    def build_phase(self):
        self.env = self.parent
        self.size_log2 = 8
        self.producer = 0
        self.known_head = 0
        self.next_tag = 0x100
        self.pending = {}
        self.latencies = []
        self.sequence = 0
        self.unfinished = deque()
        self.history = []
        self.by_rule = defaultdict(list)
        self.completions = 0
        # Open exact adds and deletes, and those submitted with a model check, by rule
        self.open_changes = defaultdict(int)
        self.open_change_count = 0
        self.checked_changes = defaultdict(int)
        # Stash entries freed by deletes not yet completed, with their counts
        self.stash_frees = defaultdict(int)
        self.checked_change_count = 0

    @property
    def entries(self):
        return 1 << self.size_log2

    async def configure(self, size_log2=8):
        csr = self.env.csr
        self.size_log2 = size_log2
        self.producer = 0
        self.known_head = 0
        await csr.write(m.REG_CMD_CTRL, 0)
        await csr.write64(m.REG_CMD_BASE_LO, CMD_BASE)
        await csr.write(m.REG_CMD_SIZE, size_log2)
        await csr.write(m.REG_CMD_TAIL, 0)
        await csr.write(m.REG_CMD_CTRL, 1)

    async def submit(self, data, expect="model", check=None, doorbell=True, host_read_error=False):
        """Queue one command. expect='model' runs the model now, None leaves the check to `check`."""
        data = bytearray(data)
        tag = m.le(data, 4, 4)
        if tag == 0:
            tag = self.next_tag
            self.next_tag += 1
            m.put_le(data, 4, 4, tag)
        while (self.producer + 1 - self.known_head) % self.entries == 0:
            self.known_head = await self.env.csr.read(m.REG_CMD_HEAD)
            if (self.producer + 1 - self.known_head) % self.entries == 0:
                await ClockCycles(self.env.dut.clk, 16)
        address = CMD_BASE + 64 * self.producer
        self.env.host.memory.write(address, bytes(data))
        self.producer = (self.producer + 1) % self.entries
        rule = m.rule_name(bytes(data))
        change = data[0] in CHANGE_OPCODES
        if tag in self.pending:
            self._close(self.pending[tag])
            if self.pending[tag].freed_stash is not None:
                self.stash_frees[self.pending[tag].freed_stash] -= 1
        contested = change and expect == "model" and self.open_change_count > self.open_changes[rule]
        # Stash entry that a delete frees, as the model holds it before the delete
        freed_stash = None
        if data[0] == m.OP_EXACT_DELETE and expect == "model":
            where = self.env.model.exact.where.get(m.FlowKey.from_command(bytes(data)).pack())
            if where and where[0] == "stash":
                freed_stash = where[1]
        expected = (self.env.model.command(bytes(data), host_read_error) if expect == "model"
                    else expect)
        command = PendingCommand(tag, bytes(data), address, expected, check=check,
                                 sequence=self.sequence, contested=contested,
                                 submitted=self.env.cycle, position=len(self.history), rule=rule,
                                 freed_stash=freed_stash)
        if freed_stash is not None:
            self.stash_frees[freed_stash] += 1
        self.history.append(command)
        if change:
            command.changes_before = (self.checked_change_count, self.checked_changes[rule])
            self.open_changes[rule] += 1
            self.open_change_count += 1
            if expect == "model":
                self.checked_changes[rule] += 1
                self.checked_change_count += 1
        self.sequence += 1
        self.pending[tag] = command
        self.unfinished.append(command)
        if doorbell == "posted":
            # The register writes stay in order, so the doorbell need not be waited for
            cocotb.start_soon(self.env.csr.write(m.REG_CMD_TAIL, self.producer))
        elif doorbell:
            await self.env.csr.write(m.REG_CMD_TAIL, self.producer)
        return command

    async def doorbell(self):
        await self.env.csr.write(m.REG_CMD_TAIL, self.producer)

    def _close(self, command):
        """Take an exact add or delete off the open counts as it leaves the pending commands.
        Such a command is contested when it was submitted behind an open add or delete on another
        key, or one with a model check was submitted on another key while it was open, because
        the two may take effect in either order and a place the model derived in ring order is
        then no longer the only one allowed. Counts stand in for a scan of the open commands,
        because thousands of adds can be open at once."""
        if command.data[0] not in CHANGE_OPCODES:
            return
        rule = command.rule
        self.open_changes[rule] -= 1
        self.open_change_count -= 1
        total, same = command.changes_before
        if self.checked_change_count - total > self.checked_changes[rule] - same:
            command.contested = True

    def clear_open(self):
        """Forget every open command, as a block reset does."""
        self.pending.clear()
        self.open_changes.clear()
        self.open_change_count = 0
        self.stash_frees.clear()

    async def run(self, data, expect="model", check=None, timeout=20000):
        command = await self.submit(data, expect, check)
        await self.wait(command, timeout)
        return command

    async def wait(self, command, timeout=20000):
        await self.env.wait_for(command.done, timeout, f"completion of tag {command.tag:#x}")

    def on_completion(self, header, offset_address):
        tag = header["info"]
        command = self.pending.pop(tag, None)
        if command is None:
            self.env.fail(f"completion with unknown tag {tag:#x}")
            return
        if command.freed_stash is not None:
            self.stash_frees[command.freed_stash] -= 1
        self._close(command)
        command.completion = header
        # Entries are read in ring order, which is the order of completion
        command.completed = self.completions
        self.completions += 1
        self._check_order(command)
        status, info = header["flags"], header["time"]
        opcode = command.data[0]
        place, command.moves = m.completion_place(opcode, status, info)
        expected = command.expected
        command.bound = m.completion_bound(opcode, command.moves)
        write_cycle = self.env.host.write_cycle.pop(offset_address, None)
        fetch_cycle = self.env.host.read_if.fetch_cycle.get(command.address)
        if write_cycle is not None and fetch_cycle is not None:
            command.latency = write_cycle - fetch_cycle
            command.fetched, command.written = fetch_cycle, write_cycle
            self.latencies.append((opcode, command.latency, command))
        if header["length"] != 0:
            self.env.fail(f"completion {tag:#x} length {header['length']}")
        if expected is not None and expected.status is None:
            # An exact add whose place the model leaves to the design
            # Completions come in the order commands take effect, so a delete that has not
            # completed took effect after this add, and its stash entry was still held
            held = {entry for entry, count in self.stash_frees.items() if count}
            outcomes = self.env.model.exact.allowed_outcomes(m.AddResult(None, allowed=expected.allowed_places),
                                                             held)
            if (status, place) not in outcomes:
                self.env.fail(f"exact add {tag:#x}: status {status} place {place}, allowed {sorted(outcomes)}")
            if status == m.DONE and (place, command.moves) not in expected.options:
                self.env.fail(f"exact add {tag:#x}: place {place} after {command.moves} moves, "
                              f"allowed {sorted(expected.options)}")
            self.env.model.settle_add(command.data, status, place)
        elif expected is not None:
            expected_info = m.completion_info(opcode, expected.status, expected.info, expected.displaced)
            if (status, info) == (expected.status, expected_info):
                pass
            elif command.contested and self._settle_contested(command, status, place):
                self.env.cover("exact_add.contested")
            else:
                self.env.fail(f"command {opcode:#04x} tag {tag:#x}: status {status} info {info:#x},"
                              f" expected status {expected.status} info {expected_info:#x}")
        command.done_cycle = self.env.cycle
        waits = "fence" if opcode == m.OP_FENCE else m.rule_name(command.data, status)
        if waits is not None:
            self.by_rule[waits].append(command)
        self.env.cover(f"command.{command.data[0]:#04x}.status{status}")
        if command.data[0] == m.OP_EXACT_ADD and status == m.DONE:
            # Info bits 11:8 carry the moves, so the place is bits 3:0 only
            self.env.cover("exact_add.stash" if place >= 4 else f"exact_add.way{place}")
        if command.check:
            command.check(command, status, info)
        command.done.set()

    def _settle_contested(self, command, status, place):
        """An add that met open commands on other keys took another place than in ring
        order. The place must still be one section 6.4 allows, and the model takes it."""
        expected, model = command.expected, self.env.model
        outcomes = (m.DONE, m.INSERT_FAIL)
        if command.data[0] != m.OP_EXACT_ADD or status not in outcomes or expected.status not in outcomes:
            return False
        moves = command.moves
        if status == m.DONE and not (place < 4 and moves <= model.cuckoo_depth
                                     or 4 <= place < 4 + m.STASH_ENTRIES and moves == 0):
            return False
        key = m.FlowKey.from_command(command.data).pack()
        model.exact.layout_exact = False
        if expected.status == m.INSERT_FAIL:
            model.counters[m.CNT_INSERT_FAIL] -= 1
        if status == m.DONE:
            model.exact.commit_reported(key, m.le(command.data, 8, 8), status, place)
        else:
            model.exact.delete(key)
            model.counters[m.CNT_INSERT_FAIL] += 1
        return True

    def _check_order(self, command):
        """Completion order against the commands still open ahead of this one in the ring."""
        status = command.completion["flags"]
        for earlier in self.unfinished:
            if earlier.sequence >= command.sequence:
                break
            earlier_status = earlier.expected.status if earlier.expected is not None else None
            if earlier.completion is None and m.completes_first(earlier.data, command.data,
                                                                earlier_status, status):
                self.env.fail(f"command {command.data[0]:#04x} tag {command.tag:#x} completed "
                              f"before command {earlier.data[0]:#04x} tag {earlier.tag:#x} ahead of it")
        while self.unfinished and self.unfinished[0].completion is not None:
            self.unfinished.popleft()

    def late(self, commands):
        """Commands whose completion came later than their own latency bound."""
        return [command for command in commands
                if command.bound is not None and command.latency > command.bound]

    # -------------------------------------------------------------------------
    # Completion latency bound with waits by rule
    # -------------------------------------------------------------------------

    FENCE_LOOKBACK = 256

    def _open_at(self, older, cycle):
        return older.written < 0 or older.written > cycle

    def full_bound(self, command):
        """Bound of a rule command from its fetch: 64 + 64 x M, where M adds to its own moves
        those of every older command it waits for, an older command on its rule or, behind a
        fence, a rule command ahead of the fence. Only commands still open at its fetch hold it
        back. The time of a record command or flush ahead of such a fence is added as well.
        Returns (bound, M, tags waited for), or None for a command with no bound."""
        if command.data[0] not in m.RULE_OPCODES or command.completion is None:
            return None
        status = command.completion["flags"]
        if status in (m.BAD_ARG, m.BAD_OPCODE, m.UNSUPPORTED) or command.fetched < 0:
            return None
        fetch = command.fetched
        moves, extra, waits = command.moves, 0, []
        name = m.rule_name(command.data, status)
        for older in self.by_rule.get(name, ()):
            if older.sequence < command.sequence and self._open_at(older, fetch):
                moves += older.moves
                waits.append(older.tag)
        ahead = set()
        for fence in self.by_rule.get("fence", ()):
            if fence.sequence > command.sequence or not self._open_at(fence, fetch):
                continue
            waits.append(fence.tag)
            first = max(0, fence.position - self.FENCE_LOOKBACK)
            for older in self.history[first:fence.position]:
                if older.tag in ahead or not self._open_at(older, fetch):
                    continue
                ahead.add(older.tag)
                if older.data[0] in m.RULE_OPCODES and m.rule_name(older.data, older.completion and
                                                                   older.completion["flags"]) != name:
                    moves += older.moves
                    waits.append(older.tag)
                elif older.data[0] in m.RECORD_OPCODES + (m.OP_CACHE_FLUSH,):
                    extra = max(extra, (older.written if older.written >= 0 else self.env.cycle) - fetch)
                    waits.append(older.tag)
        return m.completion_bound(command.data[0], moves) + extra, moves, waits

    def latency_figures(self, commands=None):
        """Rule command completions against their bounds of section 7.7, without a verdict.
        Record commands, flushes and fences have no bound at the ports: that of a record
        command is measured at the command engine's record port."""
        commands = self.history if commands is None else commands
        figures = {"checked": 0, "margins": [], "latencies": [], "late": [], "missing": [],
                   "waits": defaultdict(int)}
        for command in commands:
            if command.data[0] not in m.RULE_OPCODES:
                continue
            if command.completion is None or command.latency < 0:
                figures["missing"].append(command)
                continue
            result = self.full_bound(command)
            if result is None:
                continue
            bound, moves, waits = result
            # Which terms of the bound were in use, for the cover points
            fence_tags = {fence.tag for fence in self.by_rule.get("fence", ())}
            if moves > command.moves:
                figures["waits"]["older_moves"] += 1
            if fence_tags & set(waits):
                figures["waits"]["behind_fence"] += 1
            if bound > m.completion_bound(command.data[0], moves):
                figures["waits"]["record_time"] += 1
            figures["checked"] += 1
            figures["margins"].append(bound - command.latency)
            figures["latencies"].append(command.latency)
            if command.latency > bound:
                figures["late"].append(
                    f"    {command.data[0]:#04x} tag {command.tag:#x}: status "
                    f"{command.completion['flags']} info {command.completion['time']:#x}, "
                    f"{command.moves} own moves, M {moves}, "
                    f"fetched {command.fetched}, latency {command.latency} of {bound}"
                    + (f", behind {self.describe(waits)}" if waits else ""))
        return figures

    def describe(self, tags):
        by_tag = {command.tag: command for command in self.history}
        return ", ".join(f"{by_tag[tag].data[0]:#04x} tag {tag:#x} (fetched {by_tag[tag].fetched}, "
                         f"written {by_tag[tag].written})" if tag in by_tag else f"tag {tag:#x}"
                         for tag in tags)

    def check_latency(self, commands=None):
        """Every rule command's completion against its bound of section 7.7. A command with no
        completion or no measured latency fails. Cycles with the completion ring full are not
        taken off, so a test that leaves ring 16 full fails here. Returns the lines of a
        report."""
        figures = self.latency_figures(commands)
        missing, late, checked = figures["missing"], figures["late"], figures["checked"]
        for name, count in figures["waits"].items():
            self.env.coverage[f"latency.{name}"] += count
        self.env.check(not missing, f"{len(missing)} rule commands without a measured completion latency, "
                                    f"tags {[hex(command.tag) for command in missing[:8]]}")
        self.env.check(not late, f"{len(late)} of {checked} rule completions later than 64 + 64 x M "
                                 f"from fetch:\n" + "\n".join(late[:16]), latency=True)
        return [f"  command latency: {checked} rule completions checked, max "
                f"{max(figures['latencies'], default=None)}, worst margin "
                f"{min(figures['margins'], default=None)}, late {len(late)}"]

# =============================================================================
# Ring reader and scoreboard
# =============================================================================


class RingReader(uvm_component):
    """Software side of the rings: follows tails, reads entries, drains heads."""

    def build_phase(self):
        self.env = self.parent
        self.read_unit = [0] * m.RINGS
        self.size_log2 = [16] * m.RINGS
        self.enabled = [False] * m.RINGS
        self.drain = [True] * m.RINGS
        self.held = [[] for _ in range(m.RINGS)]
        self.interval = 48
        self.task = None
        self.entries_read = [0] * m.RINGS
        self.broken = [False] * m.RINGS
        self.watched = set()
        self.last_padding = [[] for _ in range(m.RINGS)]

    def units(self, ring):
        return (1 << self.size_log2[ring]) // m.UNIT_BYTES

    def reset(self):
        """Rings are disabled with zero pointers after rst_n."""
        self.stop()
        self.read_unit = [0] * m.RINGS
        self.enabled = [False] * m.RINGS
        self.broken = [False] * m.RINGS
        self.last_padding = [[] for _ in range(m.RINGS)]
        self.watched = set()

    async def configure(self, ring, size_log2=16, enable=True, drain=True):
        csr = self.env.csr
        base = ring_base(ring)
        await csr.write(m.ring_register(ring, m.RING_CTRL), 0)
        await csr.write64(m.ring_register(ring, m.RING_BASE_LO), base)
        await csr.write(m.ring_register(ring, m.RING_SIZE), size_log2)
        self.size_log2[ring] = size_log2
        self.enabled[ring] = enable
        self.drain[ring] = drain
        head = await csr.read(m.ring_register(ring, m.RING_HEAD)) & 0xFFFFF
        self.read_unit[ring] = head
        self.broken[ring] = False
        model_ring = self.env.model.rings[ring]
        model_ring.configure(base, size_log2, enable)
        model_ring.head = head
        model_ring.offset = head
        if enable:
            await csr.write(m.ring_register(ring, m.RING_CTRL), 1)

    async def set_enable(self, ring, enable):
        """CTRL alone, which keeps the ring's entries. The reader goes on following the tail."""
        await self.env.csr.write(m.ring_register(ring, m.RING_CTRL), int(enable))
        self.env.model.rings[ring].set_enabled(enable)

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        count = 0
        while True:
            await ClockCycles(self.env.dut.clk, self.interval)
            # Rings with nothing expected are read on every eighth poll only, to catch strays
            count += 1
            await self.poll(None if count % 8 == 0 else self.busy_rings())

    def busy_rings(self):
        board = self.env.scoreboard
        rings = {ring for (ring, _), queue in board.expected.items() if queue}
        rings |= {entries[0].ring for entries in board.exports.values() if entries}
        rings |= set(self.watched)
        if self.env.commands.pending:
            rings.add(m.COMPLETION_RING)
        return sorted(rings)

    async def poll(self, rings=None):
        for ring in rings if rings is not None else range(m.RINGS):
            if not self.enabled[ring] or self.broken[ring]:
                continue
            tail = await self.env.csr.read(m.ring_register(ring, m.RING_TAIL)) & 0xFFFFF
            if tail != self.read_unit[ring]:
                self._consume(ring, tail)
                if self.drain[ring]:
                    await self.release(ring)

    async def release(self, ring):
        await self.env.csr.write(m.ring_register(ring, m.RING_HEAD), self.read_unit[ring])
        model_ring = self.env.model.rings[ring]
        # Entries the model did not place itself (exports it leaves to the design) still
        # took space, so the model's write offset is moved past everything read
        units = model_ring.units
        if (self.read_unit[ring] - model_ring.head) % units > (model_ring.offset - model_ring.head) % units:
            model_ring.offset = self.read_unit[ring]
        model_ring.head = self.read_unit[ring]

    def _consume(self, ring, tail):
        if not self._walk(ring, tail):
            # Entries after a bad tail cannot be delimited, so the ring is read no further
            self.broken[ring] = True

    def _walk(self, ring, tail):
        size = self.units(ring)
        base = ring_base(ring)
        memory = self.env.host.memory
        unit = self.read_unit[ring]
        guard = 0
        while unit != tail:
            # Padding of the entry before may have been written with this entry's first beat
            for address in self.last_padding[ring]:
                self.env.host.write_count.pop(address, None)
            self.last_padding[ring] = []
            guard += 1
            if guard > size:
                self.env.fail(f"ring {ring}: tail {tail} is not on an entry boundary")
                return False
            header_bytes = memory.read(base + m.UNIT_BYTES * unit, 16)
            header = m.parse_entry_header(header_bytes)
            length = header["length"]
            units = 1 + m.units_of(length)
            if (tail - unit) % size < units:
                self.env.fail(f"ring {ring}: tail {tail} inside the entry at unit {unit}")
                return False
            data = bytearray()
            for step in range(units):
                address = base + m.UNIT_BYTES * ((unit + step) % size)
                data += memory.read(address, m.UNIT_BYTES)
                for lane in range(m.UNIT_BYTES):
                    count = self.env.host.write_count.pop(address + lane, 0)
                    inside = 16 * step + lane < 16 + length
                    if not inside:
                        self.last_padding[ring].append(address + lane)
                    if (inside and count != 1) or (not inside and count > 1):
                        self.env.fail(f"ring {ring} unit {unit}: byte {16 * step + lane} written {count} times")
            entry_address = base + m.UNIT_BYTES * unit
            self.env.cover(f"entry.type{header['type']}")
            if unit + units > size:
                self.env.cover(f"ring.wrap.type{header['type']}")
            if header["type"] == m.ENTRY_EXPORT:
                self.env.cover(f"export.reason{header['flags']}")
            if header["type"] == m.ENTRY_COMPLETION:
                if units != 1:
                    self.env.fail(f"ring {ring} unit {unit}: completion entry of {units} units")
                self.env.cover(f"completion.status{header['flags']}")
            self.env.scoreboard.on_entry(ring, unit, bytes(data[:16 + length]), header, entry_address)
            self.entries_read[ring] += 1
            unit = (unit + units) % size
        self.read_unit[ring] = unit
        return True

    def stray_writes(self):
        """Ring bytes written beyond every entry read so far."""
        padding = {address for ring in range(m.RINGS) for address in self.last_padding[ring]}
        return sorted(address for address, count in self.env.host.write_count.items()
                      if count and address >= RING_AREA and address not in padding)


class FramePredictor(uvm_subscriber):
    """Turns every frame seen at a port into the model's expectation."""

    def write(self, frame):
        self.parent.frame_done(frame)


class NfmScoreboard(uvm_component):
    """Compares ring entries with the model, byte for byte."""

    def build_phase(self):
        self.env = self.parent
        self.expected = defaultdict(deque)
        self.lossy = set()
        self.exports = defaultdict(deque)
        self.export_hooks = []
        self.delivery_hook = None
        self.export_time_floor = 0
        self.matched = defaultdict(int)
        self.dropped = defaultdict(int)
        self.received_exports = []

    def reset(self):
        self.expected.clear()
        self.exports.clear()
        self.matched.clear()
        self.dropped.clear()

    def expect_delivery(self, entry):
        self.expected[(entry.ring, entry.rx_port)].append(entry)

    def expect_exports(self, entries):
        for entry in entries:
            self.exports[entry.record_index].append(entry)

    def outstanding(self):
        deliveries = sum(len(queue) for key, queue in self.expected.items() if key[0] not in self.lossy)
        exports = sum(len(queue) for queue in self.exports.values())
        return deliveries + exports + len(self.env.commands.pending)

    def on_entry(self, ring, unit, data, header, address):
        kind = header["type"]
        if ring == m.COMPLETION_RING:
            if kind != m.ENTRY_COMPLETION:
                self.env.fail(f"ring 16 holds entry type {kind}")
                return
            self.env.commands.on_completion(header, address)
            return
        if kind in (m.ENTRY_WHOLE, m.ENTRY_TRIMMED, m.ENTRY_HEADER):
            if self.delivery_hook and self.delivery_hook(ring, data, header):
                return
            self._delivery(ring, data, header)
        elif kind == m.ENTRY_EXPORT:
            self.received_exports.append((ring, data))
            if any(hook(ring, data, header) for hook in list(self.export_hooks)):
                return
            self._export(ring, data, header)
        else:
            self.env.fail(f"ring {ring} unit {unit}: entry type {kind}")

    def _delivery(self, ring, data, header):
        port = header["flags"] & 1
        queue = self.expected[(ring, port)]
        skipped = 0
        while queue:
            entry = queue.popleft()
            if entry.data == data:
                self.matched[ring] += 1
                self.dropped[ring] += skipped
                return
            if ring not in self.lossy:
                self.env.fail(f"ring {ring} port {port}: entry differs from the model\n"
                              f"  seen     {data[:48].hex()}\n  expected {entry.data[:48].hex()}"
                              + _first_difference(data, entry.data))
                return
            skipped += 1
        self.env.fail(f"ring {ring} port {port}: unexpected entry {data[:32].hex()}")

    def _export(self, ring, data, header):
        index = header["info"]
        queue = self.exports.get(index)
        if not queue:
            self.env.fail(f"ring {ring}: unexpected export of record {index}: {data[16:80].hex()}")
            return
        entry = queue.popleft()
        if not queue:
            del self.exports[index]
        masked = data[:8] + data[16:]
        if masked != entry.data[:8] + entry.data[16:] or ring != entry.ring:
            self.env.fail(f"ring {ring}: export of record {index} differs from the model\n"
                          f"  seen     {data.hex()}\n  expected {entry.data.hex()}"
                          + _first_difference(data, entry.data))
        time = header["time"]
        if not self.export_time_floor <= time <= self.env.ptp_value:
            self.env.fail(f"export of record {index}: time {time} outside "
                          f"[{self.export_time_floor}, {self.env.ptp_value}]")


class RangeExport:
    """Export or export-and-reset of a range of records. A record may find no credit because
    the ring or the block's queue is full, so the design's count decides which records were
    sent, and each one sent must equal the model's image."""

    def __init__(self, env, first, count, reset=False, quiet=True):
        self.env = env
        self.first = first
        self.count = count
        self.reset = reset
        self.quiet = quiet
        self.seen = {}
        self.info = None
        self.closed = False
        self.nonempty = None
        self.floor = env.ptp_value

    def entry(self, ring, data, header):
        index = header["info"]
        if self.closed or not self.first <= index < self.first + self.count:
            return False
        env = self.env
        image = env.model.records.get(index)
        reason = m.REASON_EXPORT_RESET if self.reset else m.REASON_EXPORT
        env.check(index not in self.seen, f"record {index} exported twice by one command")
        env.check(data[16:] == image and data[1] == reason and ring == m.record_channel(image),
                  f"ring {ring}: export of record {index} differs from the model\n"
                  f"  seen     {data.hex()}\n  expected image {image.hex()} reason {reason}")
        env.check(self.floor <= header["time"] <= env.ptp_value,
                  f"export of record {index}: time {header['time']} outside [{self.floor}, {env.ptp_value}]")
        self.seen[index] = data
        if self.reset:
            env.model.records.set(index, m.record_reset(image))
        return True

    def completed(self, command, status, info):
        self.info = info
        self.status = status
        env = self.env
        env.model.counters[m.CNT_EXPORTS] += info
        if self.quiet:
            sent_all = info == len(self.nonempty)
            env.check(info <= len(self.nonempty), f"export of {self.count} records from {self.first}: "
                      f"info {info} with {len(self.nonempty)} records not empty")
            env.check(status == (m.DONE if sent_all else m.RING_FULL),
                      f"export of {self.count} records from {self.first}: status {status} with "
                      f"{info} of {len(self.nonempty)} records sent")
        else:
            env.check(status in (m.DONE, m.RING_FULL), f"export completed with status {status}")

    async def submit(self, doorbell=True):
        env = self.env
        self.nonempty = [index for index in range(self.first, self.first + self.count)
                         if not m.record_empty(env.model.records.get(index))]
        env.scoreboard.export_hooks.append(self.entry)
        opcode = m.OP_RECORD_EXPORT_RESET if self.reset else m.OP_RECORD_EXPORT
        env.model.counters[m.CNT_COMMANDS] += 1
        self.command = await env.commands.submit(m.record_command(opcode, 0, self.first, self.count),
                                                 expect=None, check=self.completed, doorbell=doorbell)
        return self.command

    async def finish(self, timeout=200000):
        env = self.env
        await env.commands.wait(self.command, timeout)
        await env.wait_until(lambda: len(self.seen) >= self.info, 20000,
                             f"{self.info} export entries of records {self.first} and on")
        env.check(len(self.seen) == self.info, f"{len(self.seen)} export entries for info {self.info}")
        self.closed = True
        env.scoreboard.export_hooks.remove(self.entry)
        env.cover("export.command_ring_full" if self.status == m.RING_FULL else "export.command_done")

    async def run(self, timeout=200000):
        await self.submit()
        await self.finish(timeout)


def _first_difference(seen, expected):
    for index in range(max(len(seen), len(expected))):
        a = seen[index] if index < len(seen) else None
        b = expected[index] if index < len(expected) else None
        if a != b:
            return f"\n  first difference at byte {index}: seen {a} expected {b}"
    return ""

# =============================================================================
# Environment
# =============================================================================


class NfmEnv(uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        # The bus models log every transfer, which costs more time than the simulation
        for bus in ("s_csr", "mac0_rx", "mac1_rx", "m_host", "m_dram"):
            logging.getLogger(f"cocotb.{self.dut._name}.{bus}").setLevel(logging.WARNING)
        self.cycle = 0
        self.ptp_base = 1_000_000
        self.ptp_offset = 0
        self.ptp_value = 0
        self.cycle_limit = 200_000
        self.in_reset = True
        self.failures = []
        self.latency_failures = 0
        self.rx = [RxAgent(f"rx{port}", self, port) for port in range(m.PORTS)]
        self.csr = CsrAgent("csr", self)
        self.host = HostMemory("host", self)
        self.dram = DramMemory("dram", self)
        self.commands = CommandAgent("commands", self)
        self.rings = RingReader("rings", self)
        self.scoreboard = NfmScoreboard("scoreboard", self)
        self.predictor = FramePredictor("predictor", self)
        self.model = m.NfmModel(dram=self.dram_image)
        self.frame_hook = None
        self.coverage = defaultdict(int)
        self.frames_done = [0, 0]
        self.results = []
        self.in_frame = [False, False]
        self.beats_taken = [0, 0]
        self.first_ready = {}
        self.first_transfer = {}
        self.first_valid = {}
        self.por_alone = False
        self.por_ready_low = [0, 0]
        self.master_ready_quiet = False
        self.release_cycle = 0
        self.reset_time = None
        self.reset_edge_count = 0
        self.reset_ready = ([1, 1], [1, 1])
        self.reset_ready_edges = [[], []]
        self.first_cycle = [0, 0]
        self.max_frame_at_start = [1518, 1518]

    def connect_phase(self):
        for agent in self.rx:
            agent.ap.connect(self.predictor.analysis_export)

    def cover(self, name):
        self.coverage[name] += 1

    def dram_image(self, index):
        return self.dram.read_record(index)

    # -------------------------------------------------------------------------
    # Failures
    # -------------------------------------------------------------------------

    def fail(self, message, latency=False):
        self.failures.append(message)
        self.latency_failures += latency
        if len(self.failures) <= 200:
            self.logger.error(message)

    def check(self, condition, message, latency=False):
        if not condition:
            self.fail(message, latency)
        return condition

    def raise_failures(self):
        # The runner reads the first line to tell a latency-only failure of a listed test
        if self.failures:
            summary = "\n".join(self.failures[:20])
            raise CheckFailure(f"{len(self.failures)} check(s) failed, {self.latency_failures} of them "
                               f"completion latency:\n{summary}")

    # -------------------------------------------------------------------------
    # Clock, time and watchdog
    # -------------------------------------------------------------------------

    def ptp_of(self, cycle):
        return self.ptp_base + self.ptp_offset + int(cycle * PTP_NS_PER_CYCLE)

    def jump_time(self, nanoseconds):
        self.ptp_offset += nanoseconds

    def _raise_clock(self):
        # The rising edge is written at once, so the edge settles in one model evaluation, and
        # the fall rides with the testbench writes in the next one. The design has no falling-edge
        # logic, so a separate evaluation at the falling edge would change nothing.
        clock = self.dut.clk
        clock.set(CLOCK_HIGH)
        clock.value = 0

    async def _clock(self):
        period = Timer(CLOCK_NS, "ns")
        while True:
            await period
            self._raise_clock()

    async def _tick(self):
        dut = self.dut
        watched = {"tready0": dut.rx_mac0_tready, "tready1": dut.rx_mac1_tready,
                   "awready": dut.s_csr_awready, "arready": dut.s_csr_arready}
        valids = [dut.mac0_rx_tvalid, dut.mac1_rx_tvalid]
        readies = [dut.rx_mac0_tready, dut.rx_mac1_tready]
        quiet = self.quiet_outputs()
        reported = set()
        lasts = [dut.mac0_rx_tlast, dut.mac1_rx_tlast]
        handshakes = {name: (getattr(dut, f"s_csr_{name}valid"), getattr(dut, f"s_csr_{name}ready"))
                      for name in ("aw", "w", "ar")}
        handshakes.update({f"rx{port}": (valids[port], readies[port]) for port in range(m.PORTS)})
        edge = RisingEdge(dut.clk)
        ptp_time = dut.ptp_time
        reset_edges = 0
        while True:
            await edge
            # rst_n alone leaves tready high up to the second edge after its assertion
            reset_edges = reset_edges + 1 if not int(dut.rst_n.value) else 0
            ready_grace = self.in_reset and int(dut.por_n.value) and reset_edges <= READY_RESET_EDGES
            for port in range(m.PORTS):
                if int(valids[port].value) and int(readies[port].value):
                    self._beat(port, int(lasts[port].value))
            # Edges after an rst_n assertion at which tready was still high
            if self.in_reset and self.reset_time is not None and get_sim_time("ps") > self.reset_time:
                self.reset_edge_count += 1
                for port in range(m.PORTS):
                    if int(readies[port].value):
                        self.reset_ready_edges[port].append(self.reset_edge_count)
            # A handshake's first transfer comes with or after its first valid
            if not self.in_reset and len(self.first_transfer) < len(handshakes):
                for name, (valid, ready) in handshakes.items():
                    if name in self.first_transfer or not int(valid.value):
                        continue
                    if name not in self.first_valid:
                        self.first_valid[name] = self.cycle
                    if int(ready.value):
                        self.first_transfer[name] = self.cycle
            if self.por_alone:
                # por_n alone resets no port, so the quiet check does not apply
                for port in range(m.PORTS):
                    self.por_ready_low[port] += not int(readies[port].value)
            elif self.in_reset or not int(readies[0].value):
                for name, signal in quiet:
                    if name.startswith("s_csr_b") or name.startswith("s_csr_r") or name == "irq":
                        # bvalid, rvalid and irq are low in reset only
                        if not self.in_reset:
                            continue
                    if ready_grace and name.startswith("rx_mac"):
                        continue
                    if name not in reported and int(signal.value):
                        reported.add(name)
                        self.fail(f"{name} high in {'reset' if self.in_reset else 'initialization'} "
                                  f"at cycle {self.cycle}")
            if len(self.first_ready) < len(watched) and not self.in_reset:
                for name, signal in watched.items():
                    if name not in self.first_ready and int(signal.value):
                        self.first_ready[name] = self.cycle
            self.cycle += 1
            self.ptp_value = self.ptp_of(self.cycle)
            ptp_time.value = self.ptp_value
            if self.cycle > self.cycle_limit:
                raise CheckFailure(f"watchdog: {self.cycle} cycles without finishing")

    def _beat(self, port, last):
        agent = self.rx[port]
        if not agent.sent:
            self.fail(f"port {port}: beat accepted with no frame sent")
            return
        frame = agent.sent[0]
        if not self.in_frame[port]:
            frame.first_cycle = self.cycle
            frame.timestamp = self.ptp_value
            frame.max_frame = self.model.max_frame
            # A flag cleared by por_n in mid-frame makes the rest of the frame a frame of its own
            frame.first_beat = self.beats_taken[port]
        self.beats_taken[port] += 1
        self.in_frame[port] = not last
        if self.in_reset:
            # Taken before tready fell: the in-frame flag sees the beat and nothing else
            # does, so a frame that ends here is abandoned and an open one is cut
            if last:
                self.beats_taken[port] = 0
                agent.sent.popleft()
                frame.last_cycle = self.cycle
            else:
                frame.cut = True
            return
        if last:
            self.beats_taken[port] = 0
            agent.sent.popleft()
            frame.last_cycle = self.cycle
            agent.ap.write(frame)

    def frame_done(self, frame):
        self.frames_done[frame.port] += 1
        if self.frame_hook and self.frame_hook(frame):
            return
        beats = frame.beats()[frame.first_beat:]
        result = self.model.receive(frame.port, beats, frame.tuser, frame.timestamp,
                                    reset_cut=frame.cut, max_frame=getattr(frame, "max_frame", None))
        frame.result = result
        self.results.append(result)
        self.cover(f"fate.{result.fate}.port{frame.port}")
        if result.cause:
            self.cover(f"check.{result.cause}.port{frame.port}")
        if result.action is not None:
            self.cover(f"match.{('default', 'exact', 'wild')[result.match_source]}")
            self.cover(f"action.{('whole', 'trim', 'header', 'record', 'drop')[result.action.kind]}")
            if result.action.kind == m.ACT_RECORD:
                self.cover(f"instruction.{result.action.instr}")
        if result.header is not None:
            header = result.header
            for name in ("truncated", "malformed", "fragment", "later_fragment", "ipv4_options"):
                if getattr(header, name):
                    self.cover(f"parse.{name}")
            if header.vlan_count:
                self.cover(f"parse.vlan{header.vlan_count}")
            if header.mpls_count:
                self.cover(f"parse.mpls{header.mpls_count}")
            # A fifth header also leaves four walked, so a malformed walk counts no stack
            if header.ext_count and not header.malformed:
                self.cover(f"parse.ipv6_ext{header.ext_count}")
        if result.entry is not None and result.fate == "delivered":
            self.scoreboard.expect_delivery(result.entry)
        elif result.entry is not None and result.action.channel in self.scoreboard.lossy:
            self.scoreboard.expect_delivery(result.entry)

    async def progress(self, interval):
        """Simulated cycles, commands and processor seconds, logged every `interval` cycles."""
        commands = self.commands
        last_cycle, last_seconds = self.cycle, time.process_time()
        while True:
            await ClockCycles(self.dut.clk, interval)
            seconds = time.process_time()
            rate = (self.cycle - last_cycle) / max(seconds - last_seconds, 1e-6)
            self.logger.info(f"progress: cycle {self.cycle}, {seconds:.0f} processor s, {rate:.0f} cycles "
                             f"per processor s, commands {len(commands.history)} submitted "
                             f"{commands.completions} completed {len(commands.pending)} open, "
                             f"frames {sum(self.frames_done)}")
            last_cycle, last_seconds = self.cycle, seconds

    async def wait_for(self, event, timeout, what):
        limit = self.cycle + timeout
        while not event.is_set():
            if self.cycle >= limit:
                raise CheckFailure(f"timeout after {timeout} cycles waiting for {what}")
            await ClockCycles(self.dut.clk, 4)

    async def wait_until(self, condition, timeout, what, step=16):
        limit = self.cycle + timeout
        while not condition():
            if self.cycle >= limit:
                raise CheckFailure(f"timeout after {timeout} cycles waiting for {what}")
            await ClockCycles(self.dut.clk, step)

    # -------------------------------------------------------------------------
    # Reset and initialization
    # -------------------------------------------------------------------------

    async def start(self):
        dut = self.dut
        # Both resets are low before the first clock edge, whatever the random initial state
        # A falling edge on both resets with the clock stopped clears the reset synchronizers,
        # whatever the random initial state, before the first clock edge
        dut.clk.value = 0
        dut.rst_n.value = 1
        dut.por_n.value = 1
        await Timer(1, "ns")
        dut.rst_n.value = 0
        dut.por_n.value = 0
        await Timer(1, "ns")
        self._raise_clock()
        cocotb.start_soon(self._clock())
        dut.ptp_time.value = self.ptp_of(0)
        for port in range(m.PORTS):
            for name in ("tvalid", "tlast", "tuser"):
                getattr(dut, f"mac{port}_rx_{name}").value = 0
        # The AXI models see no reset edge at time zero, so hold them in reset by hand
        for model in self.axi_models():
            model.assert_reset(True)
        cocotb.start_soon(self._tick())
        await ClockCycles(dut.clk, 8)
        dut.por_n.value = 1
        dut.rst_n.value = 1
        self.release_cycle = self.cycle
        self.in_reset = False
        for model in self.axi_models():
            model.assert_reset(False)
        return await self.wait_initialized()

    def axi_models(self):
        return (self.host.write_if, self.host.read_if, self.dram.write_if, self.dram.read_if,
                self.csr.master.write_if, self.csr.master.read_if)

    def quiet_outputs(self):
        """Valid and ready outputs that must stay low in reset and initialization."""
        dut = self.dut
        names = ["s_csr_awready", "s_csr_wready", "s_csr_arready", "s_csr_bvalid", "s_csr_rvalid",
                 "rx_mac0_tready", "rx_mac1_tready", "irq"]
        for master in ("m_host", "m_dram"):
            names += [f"{master}_{name}" for name in ("awvalid", "wvalid", "arvalid")]
            if self.master_ready_quiet:
                names += [f"{master}_{name}" for name in ("bready", "rready")]
        return [(name, getattr(dut, name)) for name in names]

    async def wait_initialized(self):
        """Cycles from the release until every port is ready, checked against the bound."""
        dut = self.dut
        released = self.cycle
        readies = [dut.rx_mac0_tready, dut.rx_mac1_tready, dut.s_csr_awready, dut.s_csr_arready]
        while not all(int(signal.value) for signal in readies[:2]):
            if self.cycle - released > INIT_BOUND + 4:
                raise CheckFailure(f"initialization: tready still low {self.cycle - released} "
                                  f"cycles after reset release")
            await RisingEdge(dut.clk)
        return self.cycle - released

    async def quiet_registers(self):
        """Stop the ring reader, whose register reads a reset would cut."""
        self.rings.stop()
        await ClockCycles(self.dut.clk, 64)

    def cut_on_both_ports(self):
        """Both ports are in mid-frame with more beats to come than tready can still take
        after an rst_n assertion now, so that rst_n alone cuts a frame on each."""
        return all(self.in_frame[port] and self.rx[port].sent
                   and len(self.rx[port].sent[0].beats()) - self.beats_taken[port] > READY_RESET_EDGES + 1
                   for port in range(m.PORTS))

    async def reset_block(self, cycles=10, por=False):
        """rst_n in mid-traffic, alone or with por_n. Alone, it cuts the frames in mid-transfer.
        With por_n, the in-frame flags clear and the rest of each frame arrives as a new one.
        rst_n falls at the time of the call, which may lie between two clock edges, and
        tready is sampled just before and 100 ps after it."""
        dut = self.dut
        self.rings.stop()
        readies = [dut.rx_mac0_tready, dut.rx_mac1_tready]
        before = [int(signal.value) for signal in readies]
        dut.rst_n.value = 0
        if por:
            dut.por_n.value = 0
        self.in_reset = True
        self.reset_time = get_sim_time("ps")
        self.reset_edge_count = 0
        self.reset_ready_edges = [[], []]
        await Timer(100, "ps")
        self.reset_ready = (before, [int(signal.value) for signal in readies])
        await RisingEdge(dut.clk)
        for port in range(m.PORTS):
            if por:
                self.in_frame[port] = False
            elif self.in_frame[port] and self.rx[port].sent:
                self.rx[port].sent[0].cut = True
        self.model = m.NfmModel(dram=self.dram_image)
        self.rings.reset()
        self.scoreboard.reset()
        self.commands.clear_open()
        self.commands.unfinished.clear()
        self.commands.history.clear()
        self.commands.by_rule.clear()
        self.host.write_count.clear()
        self.dram.reset_state()
        self.results = []
        await ClockCycles(self.dut.clk, cycles)
        dut.por_n.value = 1
        dut.rst_n.value = 1
        self.first_ready = {}
        self.first_transfer = {}
        self.first_valid = {}
        self.release_cycle = self.cycle
        self.in_reset = False

    async def por_pulse(self, cycles=6):
        """por_n alone, which clears the in-frame flags and leaves frames in transfer whole."""
        dut = self.dut
        self.por_alone = True
        self.por_ready_low = [0, 0]
        dut.por_n.value = 0
        await ClockCycles(dut.clk, cycles)
        dut.por_n.value = 1
        self.first_transfer = {}
        self.first_valid = {}
        self.release_cycle = self.cycle
        cocotb.start_soon(self._por_released())

    async def _por_released(self):
        # The release passes a two-stage synchronizer
        await ClockCycles(self.dut.clk, 4)
        self.por_alone = False

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------

    async def configure(self, rings=range(m.RINGS), size_log2=16, drain=True, commit=None):
        await self.csr.write(m.REG_IRQ_ENABLE, (1 << m.RINGS) - 1)
        await self.csr.write(m.REG_ERR_ENABLE, 0xF)
        settings = {m.REG_DRAM_BASE_LO: DRAM_BASE & 0xFFFFFFFF, m.REG_DRAM_BASE_HI: DRAM_BASE >> 32}
        settings.update(commit or {})
        await self.commit(settings)
        for ring in rings:
            await self.rings.configure(ring, size_log2, True, drain)
        await self.commands.configure()
        self.rings.start()

    async def commit(self, settings, wait=True):
        for offset, value in settings.items():
            await self.csr.write(offset, value)
            self.model.write_setting(offset, value)
        await self.csr.write(m.REG_COMMIT, 1)
        if wait:
            await self.wait_commit()
        self.model.commit()

    async def wait_commit(self, timeout=2000):
        limit = self.cycle + timeout
        while (await self.csr.read(m.REG_STATUS)) & 2:
            if self.cycle > limit:
                raise CheckFailure("STATUS.commit_pending never cleared")

    async def wait_exact_clear(self):
        """Rule commands wait for the background clear of the exact table."""
        remaining = EXACT_CLEAR_CYCLES + 16 - self.cycle
        if remaining > 0:
            await ClockCycles(self.dut.clk, remaining)

    # -------------------------------------------------------------------------
    # Rules and records
    # -------------------------------------------------------------------------

    async def add_exact(self, key, action, wait=True):
        command = await self.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, key, action))
        if wait:
            await self.commands.wait(command)
        return command

    async def fence(self, timeout=20000):
        return await self.commands.run(m.simple_command(m.OP_FENCE, 0), timeout=timeout)

    async def export_records(self, first, count, reset=False, timeout=200000, quiet=True):
        """Export command whose entries are checked against the model's records."""
        collector = RangeExport(self, first, count, reset, quiet)
        await collector.run(timeout)
        return collector.command

    # -------------------------------------------------------------------------
    # Quiescence and final checks
    # -------------------------------------------------------------------------

    async def send_both(self, frames, rate=0.5, drain=True):
        """Frames sent on their own ports at the same time, paced, then drained, or without
        drain up to the last beat of each port."""
        senders = [cocotb.start_soon(agent.send_paced([frame for frame in frames if frame.port == port],
                                                      self, rate=rate))
                   for port, agent in enumerate(self.rx)]
        for sender in senders:
            await sender
        if drain:
            await self.drain()
        else:
            for agent in self.rx:
                await agent.idle()

    async def drain(self, timeout=50000):
        for agent in self.rx:
            await agent.idle()
        await self.wait_until(lambda: self.scoreboard.outstanding() == 0, timeout,
                              "every expected entry and completion")

    async def check_counters(self, exact_fields=None, report=None, skip=()):
        """Counters against the model, and both fate identities."""
        counters = await self.csr.counters()
        for ring in self.scoreboard.lossy:
            # Which deliveries of a drained ring found space depends on timing, so the ring's
            # own entries decide, and the total must still match
            total = self.model.counters[m.CNT_DELIVERED + ring] + self.model.counters[m.CNT_RING_FULL + ring]
            self.model.counters[m.CNT_DELIVERED + ring] = self.scoreboard.matched[ring]
            self.model.counters[m.CNT_RING_FULL + ring] = total - self.scoreboard.matched[ring]
        (received, fates), (hits, classified) = self.model.fate_identities(counters)
        self.check(received == fates, f"fate identity: RX_FRAMES {received} != fates {fates}")
        self.check(hits == classified, f"hit identity: hits {hits} != classified {classified}")
        names = {value: name for name, value in vars(m).items() if name.startswith("CNT_")}
        for index in range(m.COUNTERS):
            if index in (m.CNT_CACHE_HIT, m.CNT_CACHE_MISS, m.CNT_WRITEBACKS, m.CNT_DRAM_ERROR,
                         m.CNT_HOST_ERROR, 63):
                continue
            if (exact_fields is not None and index not in exact_fields) or index in skip:
                continue
            base = max(value for value in names if value <= index)
            expected = self.model.counters[index]
            self.check(counters[index] == expected,
                       f"counter {names[base]}[{index - base}] is {counters[index]}, model {expected}")
        if report is not None:
            report.update({names.get(index, str(index)): value for index, value in enumerate(counters)
                           if index in names})
        return counters

    async def finish(self, skip=()):
        """Quiesce, then check strays, counters and the scoreboard."""
        await self.drain()
        await ClockCycles(self.dut.clk, 200)
        await self.rings.poll()
        self.check(self.rings.stray_writes() == [],
                   f"ring bytes written outside entries: {[hex(a) for a in self.rings.stray_writes()[:8]]}")
        counters = await self.check_counters(skip=skip)
        return counters

# =============================================================================
# Base test
# =============================================================================


class NfmBaseTest(uvm_test):
    """Reset, initialization and configuration shared by the top-level tests."""

    cycle_limit = 200_000
    ring_size_log2 = 16
    master_ready_quiet = False

    def build_phase(self):
        self.env = NfmEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        latency = []
        try:
            env = self.env
            env.cycle_limit = self.cycle_limit
            env.master_ready_quiet = self.master_ready_quiet
            init_cycles = await env.start()
            # Progress in simulated cycles for long runs, off by default
            interval = int(os.environ.get("NFM_PROGRESS_CYCLES", "0"))
            if interval > 0:
                cocotb.start_soon(env.progress(interval))
            env.check(init_cycles <= INIT_BOUND + 2, f"initialization took {init_cycles} cycles")
            await ClockCycles(env.dut.clk, 2)
            env.logger.info(f"initialization: {init_cycles} cycles, first ready cycles "
                            f"{dict(env.first_ready)} after release at {env.release_cycle}")
            await self.body()
            # Every rule completion of the test against its bound of section 7.7
            latency = env.commands.check_latency()
        except CheckFailure as error:
            env.fail(str(error))
        finally:
            self.drop_objection()
        hits = sorted(f"{name}={count}" for name, count in env.coverage.items())
        report(env, [f"{type(self).__name__}: {'passed' if not env.failures else 'FAILED'} "
                     f"in {env.cycle} cycles"] + latency + ["  cover " + " ".join(hits)])
        self.env.raise_failures()

    async def body(self):
        raise NotImplementedError


def report(env, lines):
    """Results go to the simulator log and a file for the test plan."""
    path = Path(os.environ.get("NFM_REPORT_DIR", ".")) / "nfm_top_results.txt"
    with open(path, "a") as handle:
        for line in lines:
            env.logger.info(line)
            handle.write(line + "\n")
