# =============================================================================
# test_nfm_rx.py : ingress tests with the packet buffer
# =============================================================================

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bench_signals import Readers, Writers  # noqa: E402

BEAT_BYTES = 64
WINDOW_BYTES = 256
MIN_FRAME = 60
MAX_FRAME_RESET = 1518
CELLS = 2048
CELL_BYTES = 256
PORTS = 2
FIFO_FRAMES = 32
INIT_BOUND = 300
CLOCK_PS = 2000

# Counter indices of the package
CNT = {
    "rx_frames": 0,
    "err_mac": 2,
    "err_runt": 4,
    "err_oversize": 6,
    "err_keep": 8,
    "err_reset_cut": 10,
    "overload_no_cell": 12,
    "overload_fifo": 14,
}

# desc_t, least significant field first
WINDOW_W = WINDOW_BYTES * 8
HANDLE_LSB = WINDOW_W
LEN_LSB = HANDLE_LSB + 11
TIME_LSB = LEN_LSB + 14
PORT_LSB = TIME_LSB + 64
MARKER_LSB = PORT_LSB + 1
MARK_SEQUENCE_LSB = MARKER_LSB + 1
RULE_MARK_LSB = MARK_SEQUENCE_LSB + 8

# Rule marks: a request covers frames whose last beat came at or before it.
# The covering mark enters the merged order within MARK_ITEM_BOUND items and,
# with the merge never stalled, within MARK_CYCLE_BOUND cycles.
MARK_DELAY = 3
MARK_ITEM_BOUND = 2 * (2 * (FIFO_FRAMES + 1) + 2) + MARK_DELAY + 1
MARK_CYCLE_BOUND = MARK_ITEM_BOUND + MARK_DELAY + 4

LINE_BYTES_PER_CYCLE = 100e9 / 8 / 575e6

# MAC stream ports of each port, in the order they are driven
MAC_PORTS = [tuple(f"mac{port}_rx_{name}" for name in ("tdata", "tkeep", "tlast", "tuser", "tvalid"))
             for port in range(PORTS)]


def ptp_at(cycle):
    """Time driven on ptp_time in a cycle: nanoseconds of a 575 MHz clock."""
    return 1_000_000 + (cycle * 1739) // 1000


def full_keep(count):
    return (1 << count) - 1


def cells_of(frame):
    return (len(frame.data) + CELL_BYTES - 1) // CELL_BYTES


class Frame:
    def __init__(self, data, start=0, user=0, keeps=None, gap=0, pauses=None):
        self.data = data
        self.start = start
        self.user = user
        self.keeps = keeps or {}  # beat index -> tkeep override
        self.gap = gap
        self.pauses = pauses or {}  # beat index -> idle cycles ahead of it
        self.first_cycle = None
        self.max_frame = None
        self.cut = False
        self.fate = None
        self.expect = None
        self.last_cycle = None
        self.mark_delay = None  # rule mark request this many cycles after tlast

    def beats(self):
        count = max(1, (len(self.data) + BEAT_BYTES - 1) // BEAT_BYTES)
        result = []
        for index in range(count):
            chunk = self.data[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
            keep = self.keeps.get(index, full_keep(len(chunk)))
            result.append((int.from_bytes(chunk, "little"), keep, index == count - 1))
        return result


def model_fate(frame):
    """Fate of a frame from the checks in their documented order."""
    beats = frame.beats()
    if frame.cut:
        return "err_reset_cut"
    if frame.user:
        return "err_mac"
    for index, (_, keep, last) in enumerate(beats):
        if not last and keep != full_keep(64):
            return "err_keep"
        if last and (keep == 0 or keep & (keep + 1)):
            return "err_keep"
    length = sum(bin(keep).count("1") for _, keep, _ in beats)
    if length < MIN_FRAME:
        return "err_runt"
    if length > frame.max_frame:
        return "err_oversize"
    return frame.expect or "accept"


class MacPort:
    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.frames = deque()
        self.frame = None
        self.beats = None
        self.beat = 0
        self.idle_until = 0
        self.resume = 0
        self.hold_share = 0.0

    def busy(self):
        return self.frame is not None or bool(self.frames)

    def drive(self, cycle):
        """Present the beat of this cycle; returns (data, keep, last, user, valid)."""
        if self.frame is None and self.frames and self.frames[0].start <= cycle \
                and cycle >= self.idle_until:
            self.frame = self.frames.popleft()
            self.beats = self.frame.beats()
            self.beat = 0
        if self.frame is None:
            return 0, 0, 0, 0, 0
        # The MAC FIFO may run dry inside a frame.
        if self.beat and cycle < self.resume:
            return 0, 0, 0, 0, 0
        if self.beat and self.bench.random.random() < self.hold_share:
            return 0, 0, 0, 0, 0
        data, keep, last = self.beats[self.beat]
        return data, keep, int(last), self.frame.user if last else 0, 1

    def accepted(self, cycle):
        frame = self.frame
        if self.beat == 0:
            frame.first_cycle = cycle
            if not frame.cut:
                frame.max_frame = self.bench.max_frame
        self.beat += 1
        self.resume = cycle + 1 + frame.pauses.get(self.beat, 0)
        if self.beat == len(self.beats):
            frame.last_cycle = cycle
            self.frame = None
            self.idle_until = cycle + 1 + frame.gap
            self.bench.frame_done(self.port, frame)


class Bench:
    def __init__(self, dut, seed, parse_ready_share=1.0, data_ready_share=1.0):
        self.dut = dut
        self.read = Readers(dut)
        self.drive = Writers(dut)
        self.random = random.Random(seed)
        self.cycle = 0
        self.macs = [MacPort(self, port) for port in range(PORTS)]
        self.max_frame = MAX_FRAME_RESET
        self.expected_desc = [deque(), deque()]
        self.expected_markers = 0
        self.markers_seen = 0
        self.inserted_pulses = 0
        self.counts = [0] * 64
        self.expected_counts = [0] * 64
        self.reads = deque()
        self.read_valid = False
        self.expected_beats = deque()
        self.parse_ready_share = parse_ready_share
        self.data_ready_share = data_ready_share
        self.read_enable = True
        self.hold_frees = []
        self.descs_out = 0
        self.commit_request = False
        self.pending_max = None
        self.csr_max_frame = MAX_FRAME_RESET
        self.sequence = []
        self.frames_taken = [0, 0]
        self.descs_by_port = [0, 0]
        self.items_out = 0
        self.mark_request = False
        self.mark_request_last = []
        self.mark_planned = set()
        self.mark_requests = []
        self.mark_covered = 0
        self.rule_marks_seen = 0
        self.mark_items = []
        self.mark_cycles = []
        self.reset_window = None  # first and last edge cycle with rst_n low

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        await self.reset()

    async def reset(self):
        dut = self.dut
        self.idle_inputs()
        dut.por_n.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.por_n.value = 1
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_ready()

    async def wait_ready(self):
        for _ in range(INIT_BOUND):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.collect_counts()
            if int(self.dut.rx_mac0_tready.value) and int(self.dut.rx_mac1_tready.value):
                assert int(self.dut.rx_csr_ready.value) == 1
                return
        raise AssertionError("tready not raised within the initialization bound")

    def idle_inputs(self):
        drive = self.drive
        for port in range(PORTS):
            drive[f"mac{port}_rx_tvalid"].set(0)
            drive[f"mac{port}_rx_tdata"].set(0)
            drive[f"mac{port}_rx_tkeep"].set(0)
            drive[f"mac{port}_rx_tlast"].set(0)
            drive[f"mac{port}_rx_tuser"].set(0)
        drive["ptp_time"].set(0)
        drive["csr_rx_max_frame"].set(MAX_FRAME_RESET)
        drive["csr_rx_commit_request"].set(0)
        drive["cmd_rx_mark_request"].set(0)
        drive["cmd_rx_mark_sequence"].set(0)
        drive["rx_parse_ready"].set(0)
        drive["exact_pbuf_free_valid"].set(0)
        drive["exact_pbuf_free_handle"].set(0)
        drive["out_pbuf_read_valid"].set(0)
        drive["out_pbuf_read_handle"].set(0)
        drive["out_pbuf_read_byte_count"].set(0)
        drive["pbuf_out_data_ready"].set(0)

    def frame_done(self, port, frame):
        # Beats taken at the edges of an rst_n assertion reach the in-frame flag only
        if self.reset_window is not None:
            first, last = self.reset_window
            if frame.last_cycle >= first and (last is None or frame.last_cycle <= last):
                frame.fate = "abandoned"
                return
            if last is not None and frame.first_cycle <= last < frame.last_cycle:
                frame.cut = True
        frame.fate = model_fate(frame)
        self.expected_counts[CNT["rx_frames"] + port] += 1
        if frame.fate == "accept":
            self.expected_desc[port].append(frame)
            self.frames_taken[port] += 1
        else:
            self.expected_counts[CNT[frame.fate] + port] += 1
        if frame.mark_delay is not None:
            self.mark_planned.add(frame.last_cycle + frame.mark_delay)

    def collect_counts(self):
        value = self.read["rx_csr_counter_inc"]()
        index = 0
        while value:
            if value & 1:
                self.counts[index] += 1
            value >>= 1
            index += 1

    def busy(self):
        return (any(mac.busy() for mac in self.macs) or any(self.expected_desc)
                or self.reads or self.expected_beats or self.read_valid
                or self.markers_seen < self.expected_markers
                or self.mark_covered < len(self.mark_requests))

    def check_rule_mark(self, value):
        """A rule mark comes after every frame taken at or before the requests it covers."""
        sequence = (value >> MARK_SEQUENCE_LSB) & 0xFF
        assert value == (1 << RULE_MARK_LSB) | (sequence << MARK_SEQUENCE_LSB) | (1 << MARKER_LSB), \
            f"cycle {self.cycle}: rule mark carries frame fields"
        newest = None
        for index in range(self.mark_covered, len(self.mark_requests)):
            if (index + 1) & 0xFF == sequence:
                newest = index
        assert newest is not None, f"cycle {self.cycle}: rule mark {sequence} not asked for"
        for index in range(self.mark_covered, newest + 1):
            cycle, needed, items = self.mark_requests[index]
            for port in range(PORTS):
                assert self.descs_by_port[port] >= needed[port], (
                    f"cycle {self.cycle}: mark {sequence} covers request {index + 1} of cycle "
                    f"{cycle}, port {port} has {self.descs_by_port[port]} of {needed[port]} frames out")
            self.mark_items.append(self.items_out - items)
            self.mark_cycles.append(self.cycle - cycle)
            assert self.items_out - items <= MARK_ITEM_BOUND, (
                f"cycle {self.cycle}: request {index + 1} covered after {self.items_out - items} items")
        self.mark_covered = newest + 1
        self.rule_marks_seen += 1
        self.sequence.append("rule")

    def check_desc(self, value):
        self.items_out += 1
        if (value >> RULE_MARK_LSB) & 1:
            self.check_rule_mark(value)
            return
        marker = (value >> MARKER_LSB) & 1
        if marker:
            assert value == 1 << MARKER_LSB, "marker carries fields"
            self.sequence.append("marker")
            self.markers_seen += 1
            assert self.markers_seen <= self.expected_markers, "marker not asked for"
            return
        port = (value >> PORT_LSB) & 1
        self.sequence.append(port)
        assert self.expected_desc[port], f"cycle {self.cycle}: descriptor from port {port} not expected"
        frame = self.expected_desc[port].popleft()
        self.descs_by_port[port] += 1
        length = (value >> LEN_LSB) & 0x3FFF
        stamp = (value >> TIME_LSB) & ((1 << 64) - 1)
        handle = (value >> HANDLE_LSB) & 0x7FF
        window = value & ((1 << WINDOW_W) - 1)
        assert length == len(frame.data), f"length {length} expected {len(frame.data)}"
        assert stamp == ptp_at(frame.first_cycle), "time stamp not from the first beat"
        expected_window = int.from_bytes(frame.data[:WINDOW_BYTES], "little")
        assert window == expected_window, f"cycle {self.cycle}: window mismatch"
        self.descs_out += 1
        if self.read_enable:
            self.reads.append((handle, len(frame.data), frame.data))
        else:
            self.hold_frees.append((handle, frame))

    async def step(self):
        dut = self.dut
        read, drive = self.read, self.drive
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.collect_counts()
        if read["rx_csr_commit_inserted"]():
            self.inserted_pulses += 1
            if self.pending_max is not None:
                self.max_frame = self.pending_max
                self.pending_max = None

        drive["ptp_time"].set(ptp_at(self.cycle))
        ready = read["rx_mac0_tready"](), read["rx_mac1_tready"]()
        valids = []
        for names, mac in zip(MAC_PORTS, self.macs):
            values = mac.drive(self.cycle)
            for name, value in zip(names, values):
                drive[name].set(value)
            valids.append(values[4])

        drive["csr_rx_max_frame"].set(self.csr_max_frame)
        drive["csr_rx_commit_request"].set(int(self.commit_request))
        self.commit_request = False

        # A request may be tied to a last beat presented in this cycle
        for port, mac in enumerate(self.macs):
            if valids[port] and ready[port] and mac.frame is not None \
                    and mac.beat == len(mac.beats) - 1 and mac.frame in self.mark_request_last:
                self.mark_request_last.remove(mac.frame)
                self.mark_request = True
        request = self.mark_request or self.cycle in self.mark_planned
        self.mark_planned.discard(self.cycle)
        self.mark_request = False
        drive["cmd_rx_mark_request"].set(int(request))
        drive["cmd_rx_mark_sequence"].set((len(self.mark_requests) + int(request)) & 0xFF)

        parse_ready = self.random.random() < self.parse_ready_share
        drive["rx_parse_ready"].set(int(parse_ready))

        if not self.read_valid and self.reads:
            self.read_valid = True
        if self.read_valid:
            handle, count, _ = self.reads[0]
            drive["out_pbuf_read_valid"].set(1)
            drive["out_pbuf_read_handle"].set(handle)
            drive["out_pbuf_read_byte_count"].set(count)
        else:
            drive["out_pbuf_read_valid"].set(0)
        data_ready = self.random.random() < self.data_ready_share
        drive["pbuf_out_data_ready"].set(int(data_ready))

        await ReadOnly()

        for port, mac in enumerate(self.macs):
            if valids[port] and ready[port]:
                mac.accepted(self.cycle)
        if request:
            self.mark_requests.append((self.cycle, list(self.frames_taken), self.items_out))
        if parse_ready and read["rx_parse_valid"]():
            self.check_desc(read["rx_parse_desc"]())
        if self.read_valid and read["out_pbuf_read_ready"]():
            _, count, data = self.reads.popleft()
            chunks = (count + BEAT_BYTES - 1) // BEAT_BYTES
            for index in range(chunks):
                chunk = data[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
                self.expected_beats.append((int.from_bytes(chunk, "little"), full_keep(len(chunk)),
                                            index == chunks - 1))
            self.read_valid = False
        if data_ready and read["pbuf_out_data_valid"]():
            assert self.expected_beats, "unexpected buffer beat"
            data, keep, last = self.expected_beats.popleft()
            assert read["pbuf_out_data_keep"]() == keep
            assert read["pbuf_out_data_last"]() == int(last)
            assert read["pbuf_out_data_data"]() == data, f"cycle {self.cycle}: frame data"

    async def run(self, limit):
        start = self.cycle
        while self.busy():
            await self.step()
            assert self.cycle - start < limit, f"watchdog: busy after {limit} cycles"
        for _ in range(8):
            await self.step()

    async def commit_max_frame(self, new_max):
        """Requests a commit marker with a new maximum and waits until the bench has taken it."""
        self.csr_max_frame = new_max
        self.commit_request = True
        self.pending_max = new_max
        self.expected_markers += 1
        while self.pending_max is not None:
            await self.step()
            assert self.cycle < 100000, "watchdog: marker"

    def free_cells(self):
        """Cells in the bank free lists, from their counters."""
        alloc = self.dut.u_pbuf.u_alloc
        free = 0
        for bank in range(8):
            lists = alloc.g_bank[bank].u_freelist
            free += int(lists.stored_count_q.value) + 256 - int(lists.fresh_next_q.value)
            free += int(lists.head_valid_q.value)
        return free

    def held_cells(self):
        return sum(cells_of(frame) for _, frame in self.hold_frees)

    def release(self, frame, count=None):
        """Read a held frame back, which frees its cells."""
        index = next(index for index, (_, held) in enumerate(self.hold_frees) if held is frame)
        handle, _ = self.hold_frees.pop(index)
        self.reads.append((handle, count or len(frame.data), frame.data))

    async def wait_free_cells(self, count, limit=300):
        for _ in range(limit):
            if self.free_cells() == count:
                return
            await self.step()
        raise AssertionError(f"cycle {self.cycle}: {self.free_cells()} cells free, expected {count}")

    async def check_free_cells(self, settle=40):
        """Every cell not held by a frame waiting for its read is free."""
        for _ in range(settle):
            await self.step()
        want = CELLS - self.held_cells()
        got = self.free_cells()
        assert got == want, f"cycle {self.cycle}: {got} cells free, expected {want}"

    async def check_buffer_empty(self):
        """Once traffic is over every one of the 2,048 cells is free again."""
        for _ in range(300):
            if self.free_cells() == CELLS:
                return
            await self.step()
        raise AssertionError(f"{CELLS - self.free_cells()} cells still held after traffic")

    def check_counts(self):
        for name, base in CNT.items():
            for port in range(PORTS):
                got = self.counts[base + port]
                want = self.expected_counts[base + port]
                assert got == want, f"counter {name}[{port}] is {got}, expected {want}"
        assert self.inserted_pulses == self.expected_markers
        assert self.markers_seen == self.expected_markers


def payload(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


def schedule(frames, start, rng=None, line_rate=True):
    """Start cycles at line rate (wire overhead of 24 bytes per frame)."""
    clock = float(start)
    for frame in frames:
        frame.start = int(clock)
        wire = max(len(frame.data), 60) + 24
        clock += wire / LINE_BYTES_PER_CYCLE if line_rate else 0
    return frames


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_frame_checks(dut):
    """Every frame check with its counter, good frames read back from the buffer."""
    bench = Bench(dut, seed=1, parse_ready_share=0.7, data_ready_share=0.8)
    await bench.start()
    rng = random.Random(101)
    for port, mac in enumerate(bench.macs):
        frames = []
        for length in [60, 61, 63, 64, 65, 127, 128, 129, 255, 256, 257, 1000, 1518]:
            frames.append(Frame(payload(rng, length)))
        for length in [1, 30, 59]:
            frames.append(Frame(payload(rng, length)))
        for length in [1519, 2000, 9000]:
            frames.append(Frame(payload(rng, length)))
        for length in [60, 300, 1518]:
            frames.append(Frame(payload(rng, length), user=1))
        frames.append(Frame(payload(rng, 200), keeps={1: full_keep(63)}))
        frames.append(Frame(payload(rng, 100), keeps={1: 0b1011}))
        frames.append(Frame(payload(rng, 128), keeps={1: 0}))
        frames.append(Frame(payload(rng, 70), keeps={1: 0x3F0}))
        frames.append(Frame(payload(rng, 64), keeps={0: full_keep(64) ^ 1}))
        frames.append(Frame(payload(rng, 40), user=1, keeps={0: 0x5}))
        rng.shuffle(frames)
        for frame in frames:
            frame.gap = rng.choice([0, 0, 1, 3])
        schedule(frames, bench.cycle + 2 + port, line_rate=False)
        mac.frames.extend(frames)
        mac.hold_share = 0.1
    await bench.run(limit=20000)
    bench.check_counts()
    await bench.check_buffer_empty()
    for port in range(PORTS):
        assert bench.expected_counts[CNT["err_keep"] + port] == 5
        assert bench.expected_counts[CNT["err_mac"] + port] == 4


@cocotb.test()
async def test_random_traffic(dut):
    """Random sizes and errors at line rate on both ports, with backpressure."""
    bench = Bench(dut, seed=7, parse_ready_share=0.75, data_ready_share=0.85)
    await bench.start()
    rng = random.Random(707)
    count = 1500 if os.environ.get("NFM_LONG") else 150
    for port, mac in enumerate(bench.macs):
        frames = []
        for _ in range(count):
            roll = rng.random()
            if roll < 0.3:
                length = rng.randint(60, 128)
            elif roll < 0.93:
                length = rng.randint(60, 1518)
            elif roll < 0.96:
                length = rng.randint(1, 59)
            else:
                length = rng.randint(1519, 4000)
            frame = Frame(payload(rng, length), user=int(rng.random() < 0.04))
            if rng.random() < 0.04 and length > 64:
                frame.keeps = {rng.randrange((length + 63) // 64): rng.getrandbits(64)}
            frames.append(frame)
        schedule(frames, bench.cycle + 2 + port)
        mac.frames.extend(frames)
        mac.hold_share = 0.05
    await bench.run(limit=count * 200)
    bench.check_counts()
    await bench.check_buffer_empty()


@cocotb.test()
async def test_latency(dut):
    """An idle port: descriptor five cycles and counter pulse three cycles after tlast."""
    bench = Bench(dut, seed=8)
    await bench.start()
    rng = random.Random(808)
    for port in range(PORTS):
        frame = Frame(payload(rng, 130))
        frame.start = bench.cycle + 1
        bench.macs[port].frames.append(frame)
        last_cycle = None
        desc_cycle = None
        count_cycle = None
        for _ in range(40):
            await bench.step()
            if bench.macs[port].frame is None and last_cycle is None and frame.fate:
                last_cycle = bench.cycle
            if desc_cycle is None and int(dut.rx_parse_valid.value):
                desc_cycle = bench.cycle
            if count_cycle is None and (int(dut.rx_csr_counter_inc.value) >> port) & 1:
                count_cycle = bench.cycle
        assert desc_cycle - last_cycle == 5, f"tlast {last_cycle}, descriptor {desc_cycle}"
        assert count_cycle - last_cycle == 3, f"tlast {last_cycle}, counter {count_cycle}"
    await bench.run(limit=500)
    bench.check_counts()


@cocotb.test()
async def test_back_to_back_bursts(dut):
    """Bursts of 64-byte wire frames back to back on both ports, no overload."""
    bench = Bench(dut, seed=2)
    await bench.start()
    rng = random.Random(202)
    bursts = 8 if os.environ.get("NFM_LONG") else 4
    burst = 56
    start = bench.cycle + 2
    for _ in range(bursts):
        for mac in bench.macs:
            for index in range(burst):
                mac.frames.append(Frame(payload(rng, 60), start=start + index))
        # The next burst starts when the average is back at line rate.
        start += int(burst * 84 / LINE_BYTES_PER_CYCLE) + 1
    first = bench.cycle
    await bench.run(limit=bursts * 400 + 2000)
    bench.check_counts()
    assert bench.descs_out == bursts * burst * PORTS
    await bench.check_buffer_empty()
    for port in range(PORTS):
        assert bench.counts[CNT["overload_fifo"] + port] == 0
        assert bench.counts[CNT["overload_no_cell"] + port] == 0
    dut._log.info("%d descriptors in %d cycles", bench.descs_out, bench.cycle - first)


@cocotb.test()
async def test_overload_fifo(dut):
    """A stalled merge: a port holds 32 descriptors plus the one in the merge register."""
    bench = Bench(dut, seed=3, parse_ready_share=0.0)
    await bench.start()
    rng = random.Random(303)
    for port in range(PORTS):
        mac = bench.macs[port]
        frames = [Frame(payload(rng, rng.randint(60, 200))) for _ in range(FIFO_FRAMES + 9)]
        for index, frame in enumerate(frames):
            frame.start = bench.cycle + 2 + 3 * index
            if index >= FIFO_FRAMES + 1:
                frame.expect = "overload_fifo"
        mac.frames.extend(frames)
        while mac.busy():
            await bench.step()
            assert bench.cycle < 10000, "watchdog: fill"
        for _ in range(10):
            await bench.step()
        bench.parse_ready_share = 1.0
        await bench.run(limit=4000)
        bench.check_counts()
        bench.parse_ready_share = 0.0
    assert bench.descs_out == 2 * (FIFO_FRAMES + 1)
    await bench.check_buffer_empty()


async def read_then_traffic(bench, mac, rng, read_limit, count):
    """Queued reads empty the buffer, then `count` frames of random size must pass."""
    bench.read_enable = True
    await bench.run(limit=read_limit)
    more = [Frame(payload(rng, rng.randint(60, 1500))) for _ in range(count)]
    schedule(more, bench.cycle + 2)
    mac.frames.extend(more)
    await bench.run(limit=4000)
    bench.check_counts()
    await bench.check_buffer_empty()


@cocotb.test()
async def test_overload_no_cell(dut):
    """The buffer runs out of cells, in the first beat and in mid-frame."""
    bench = Bench(dut, seed=4)
    await bench.start()
    bench.read_enable = False
    rng = random.Random(404)
    mac = bench.macs[0]
    frames = [Frame(payload(rng, CELL_BYTES)) for _ in range(CELLS - 1)]
    # One cell left: a three-cell frame takes it and misses the next one, and
    # its cell comes back for the frame after it.
    frames.append(Frame(payload(rng, 600)))
    frames[-1].expect = "overload_no_cell"
    frames.append(Frame(payload(rng, CELL_BYTES)))
    frames[-2].gap = 20
    for _ in range(3):
        frames.append(Frame(payload(rng, 100)))
        frames[-1].expect = "overload_no_cell"
    for frame in frames:
        frame.gap = frame.gap or 4
    schedule(frames, bench.cycle + 2, line_rate=False)
    mac.frames.extend(frames)
    await bench.run(limit=CELLS * 12)
    bench.check_counts()
    assert len(bench.hold_frees) == CELLS
    assert bench.free_cells() == 0
    # Read every frame back, which frees the buffer, then traffic flows again.
    for handle, frame in bench.hold_frees:
        bench.reads.append((handle, len(frame.data), frame.data))
    await read_then_traffic(bench, mac, rng, CELLS * 8, 20)


async def miss_until_freed(bench, mac, frame, beat, waiting, freed, what):
    """The frame misses a cell at `beat` and must hold there until the cells of `freed` are back."""
    frame.expect = "overload_no_cell"
    frame.start = bench.cycle + 2
    mac.frames.append(frame)
    while waiting():
        await bench.step()
        assert bench.cycle < 100000, f"watchdog: {what}"
    for _ in range(8):
        await bench.step()
    assert mac.frame is frame and mac.beat == beat
    assert bench.free_cells() == 0
    bench.release(freed)
    await bench.wait_free_cells(4)
    assert mac.frame is frame and mac.beat == beat, "frame went on before the cells were back"
    await bench.run(limit=1000)
    bench.check_counts()
    await bench.check_free_cells()


@cocotb.test()
async def test_no_cell_then_frees(dut):
    """Cells come back while a frame that missed one goes on, at its first beat and in mid-frame."""
    bench = Bench(dut, seed=9)
    await bench.start()
    bench.read_enable = False
    rng = random.Random(909)
    mac = bench.macs[0]

    # Fill with four-cell frames. Port 0 takes the last cells alone, because
    # near the end the only free cells could sit in the bank port 1 is writing.
    fill = []
    for port, count in enumerate([288, 224]):
        frames = [Frame(payload(rng, rng.randint(3 * CELL_BYTES + 1, 4 * CELL_BYTES)))
                  for _ in range(count)]
        schedule(frames, bench.cycle + 2, line_rate=False)
        bench.macs[port].frames.extend(frames)
        fill.append(frames)
    await bench.run(limit=8000)
    bench.check_counts()
    assert bench.held_cells() == CELLS
    assert bench.free_cells() == 0
    previous = fill[0][-1]

    # Miss at the first beat. The frame ahead of it on the port stays held, and
    # its cells must not go with the drop.
    first_miss = Frame(payload(rng, 1000), pauses={1: 120})
    await miss_until_freed(bench, mac, first_miss, 1, lambda: first_miss.first_cycle is None,
                           fill[1][0], "first-beat miss")

    # Miss at the fifth cell
    mid_miss = Frame(payload(rng, 1500), pauses={17: 120})
    await miss_until_freed(bench, mac, mid_miss, 17, lambda: not (mac.frame is mid_miss and mac.beat == 17),
                           fill[1][1], "mid-frame miss")

    # Read back the frame ahead of the first miss in full, the rest trimmed
    for handle, frame in bench.hold_frees:
        count = len(frame.data) if frame is previous else BEAT_BYTES
        bench.reads.append((handle, count, frame.data))
    bench.hold_frees = []
    await read_then_traffic(bench, mac, rng, CELLS * 4, 10)


async def reset_cut(bench, cut_port, length=1000, cut_after=5):
    """Reset while cut_port is inside a frame; the other port starts a frame at once."""
    dut = bench.dut
    rng = random.Random(500 + cut_port)
    other = 1 - cut_port
    frame = Frame(payload(rng, length))
    frame.start = bench.cycle + 1
    bench.macs[cut_port].frames.append(frame)
    for _ in range(cut_after):
        await bench.step()
    assert bench.macs[cut_port].frame is frame and bench.macs[cut_port].beat == cut_after
    # The part of the frame after the cut reaches nfm_rx as a frame of its own.
    rest = Frame(frame.data[cut_after * BEAT_BYTES:])
    rest.cut = True
    bench.macs[cut_port].frame = None
    bench.macs[cut_port].frames.appendleft(rest)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.idle_inputs()
    # tready is still high at the second rising edge after the assertion
    for index in range(4):
        await FallingEdge(dut.clk)
        ready = int(index == 0)
        assert int(dut.rx_mac0_tready.value) == ready and int(dut.rx_mac1_tready.value) == ready
        assert int(dut.rx_parse_valid.value) == 0
    # Frames still in flight are lost with the reset.
    bench.expected_desc = [deque(), deque()]
    bench.reads.clear()
    bench.expected_beats.clear()
    bench.read_valid = False
    bench.max_frame = MAX_FRAME_RESET
    bench.csr_max_frame = MAX_FRAME_RESET
    # Both ports present a beat from the first cycle after reset on: the rest of
    # the cut frame and a new frame.
    fresh = Frame(payload(rng, 300))
    fresh.start = 0
    bench.macs[other].frames.appendleft(fresh)
    tail = [Frame(payload(rng, rng.randint(60, 400))) for _ in range(6)]
    bench.macs[cut_port].frames.extend(tail)
    dut.rst_n.value = 1
    ready_cycle = None
    for _ in range(INIT_BOUND + 1):
        await bench.step()
        if int(dut.rx_mac0_tready.value):
            ready_cycle = bench.cycle
            break
    assert ready_cycle is not None, "tready not raised within the initialization bound"
    assert fresh.first_cycle == ready_cycle, "new frame not taken in the first ready cycle"
    assert rest.first_cycle == ready_cycle, "cut frame not taken in the first ready cycle"
    await bench.run(limit=3000)
    assert fresh.fate == "accept" and rest.fate == "err_reset_cut"
    assert all(frame.fate == "accept" for frame in tail)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in mid-frame on each port, a new frame on the first cycle after reset."""
    bench = Bench(dut, seed=5, parse_ready_share=0.9)
    await bench.start()
    rng = random.Random(505)
    warm = [Frame(payload(rng, rng.randint(60, 500))) for _ in range(10)]
    schedule(warm, bench.cycle + 2)
    bench.macs[0].frames.extend(warm)
    await bench.run(limit=3000)
    for port in range(PORTS):
        before = bench.counts[CNT["err_reset_cut"] + port]
        await reset_cut(bench, port)
        assert bench.counts[CNT["err_reset_cut"] + port] == before + 1
    bench.check_counts()
    await bench.check_buffer_empty()


class ReadyEdgeWatch:
    """Records every change of either tready that comes between rising clock edges."""

    def __init__(self, dut):
        self.dut = dut
        self.stray = []
        self.changes = 0
        self.origin = None
        self.tasks = []

    async def start(self):
        await RisingEdge(self.dut.clk)
        self.origin = get_sim_time("ps")
        self.tasks = [cocotb.start_soon(self.watch(signal))
                      for signal in (self.dut.rx_mac0_tready, self.dut.rx_mac1_tready)]

    async def watch(self, signal):
        while True:
            await signal.value_change
            now = get_sim_time("ps")
            self.changes += 1
            if (now - self.origin) % CLOCK_PS:
                self.stray.append(f"{signal._name} to {int(signal.value)} at {now} ps")

    def stop(self):
        for task in self.tasks:
            task.cancel()


async def reset_before_edge(bench, edge_cycle, lead_ps=300, hold=6):
    """Asserts rst_n lead_ps before the rising edge of edge_cycle and releases it
    hold cycles later. Returns the tready values seen at the edges in reset."""
    dut = bench.dut
    # Frames taken at that edge are judged against the window as they end
    bench.reset_window = [edge_cycle, None]
    while bench.cycle < edge_cycle:
        await bench.step()
    before = [int(dut.rx_mac0_tready.value), int(dut.rx_mac1_tready.value)]
    assert before == [1, 1], f"cycle {bench.cycle}: tready {before} ahead of the reset"
    await Timer(CLOCK_PS // 2 - lead_ps, "ps")
    dut.rst_n.value = 0
    await ReadOnly()
    after = [int(dut.rx_mac0_tready.value), int(dut.rx_mac1_tready.value)]
    assert after == before, (f"cycle {bench.cycle}: tready went from {before} to {after} "
                             f"as rst_n fell {lead_ps} ps before the edge")

    # The bench samples tready ahead of each edge, as the MAC does
    seen = [before]
    for _ in range(hold):
        await bench.step()
        seen.append([int(dut.rx_mac0_tready.value), int(dut.rx_mac1_tready.value)])
    await Timer(CLOCK_PS // 4, "ps")
    dut.rst_n.value = 1
    bench.reset_window[1] = bench.cycle - 1
    bench.expected_desc = [deque(), deque()]
    return seen[:-1]


@cocotb.test()
async def test_reset_between_edges(dut):
    """rst_n falls 300 ps before a rising edge at which a first beat, a last beat or
    one-beat frames are presented. tready changes at clock edges only, and the beats
    taken at the edges in reset reach the in-frame flag but nothing else."""
    bench = Bench(dut, seed=27)
    await bench.start()
    watch = ReadyEdgeWatch(dut)
    await watch.start()
    rng = random.Random(2727)
    macs = bench.macs

    # First beat on one port and last beat on the other, then the other way round
    for opened in range(PORTS):
        closed = 1 - opened
        await bench.run(limit=2000)
        start = bench.cycle + 8
        cut = Frame(payload(rng, 300))  # five beats
        cut.start = start
        ended = Frame(payload(rng, 250))  # four beats, the last at the reset edge
        ended.start = start - 3
        macs[opened].frames.append(cut)
        macs[closed].frames.append(ended)
        goods = [Frame(payload(rng, length)) for length in (200, 64, 700)]
        for frame in goods:
            frame.start = 0
        seen = await reset_before_edge(bench, start)
        assert cut.first_cycle == start and ended.last_cycle == start, \
            f"cycle {start}: first beat at {cut.first_cycle}, last beat at {ended.last_cycle}"
        assert seen[:2] == [[1, 1], [1, 1]] and all(ready == [0, 0] for ready in seen[2:]), \
            f"tready at the edges in reset: {seen}"
        assert macs[opened].frame is cut and macs[opened].beat == 2, \
            f"port {opened}: {macs[opened].beat} beats of the cut frame taken in reset, expected 2"
        macs[opened].frames.extend(goods[:2])
        macs[closed].frames.extend(goods[2:])
        await bench.run(limit=3000)
        assert cut.fate == "err_reset_cut", f"port {opened}: frame opened at the reset ended {cut.fate}"
        assert ended.fate == "abandoned"
        assert all(frame.fate == "accept" for frame in goods), [frame.fate for frame in goods]
        bench.check_counts()
        await bench.check_buffer_empty()
        bench.reset_window = None

    # One-beat frames back to back on both ports
    await bench.run(limit=2000)
    start = bench.cycle + 8
    trains = []
    for mac in macs:
        train = [Frame(payload(rng, rng.randint(60, 64))) for _ in range(6)]
        for frame in train:
            frame.start = start
        mac.frames.extend(train)
        trains.append(train)
    await reset_before_edge(bench, start)
    assert all(train[0].first_cycle == start for train in trains)
    await bench.run(limit=3000)
    for port, train in enumerate(trains):
        fates = [frame.fate for frame in train]
        assert fates == ["abandoned"] * 2 + ["accept"] * 4, f"port {port}: one-beat frames ended {fates}"
    bench.check_counts()
    await bench.check_buffer_empty()

    watch.stop()
    assert watch.changes >= 6, f"{watch.changes} tready changes watched"
    assert not watch.stray, f"tready changed between clock edges: {watch.stray[:4]}"
    for port in range(PORTS):
        assert bench.counts[CNT["err_reset_cut"] + port] == 1
    dut._log.info(f"reset between edges: {watch.changes} tready changes, all at rising edges")


@cocotb.test()
async def test_commit_marker(dut):
    """Commit markers: one per request, and the new maximum for later frames."""
    bench = Bench(dut, seed=6, parse_ready_share=0.6)
    await bench.start()
    rng = random.Random(606)
    for new_max, lengths in [(100, [60, 100, 101, 128, 1518]), (1518, [100, 128, 1518, 1519]),
                             (16383, [1519, 9000, 9600])]:
        await bench.commit_max_frame(new_max)
        for port, mac in enumerate(bench.macs):
            frames = [Frame(payload(rng, length)) for length in lengths]
            schedule(frames, bench.cycle + 2)
            mac.frames.extend(frames)
        await bench.run(limit=10000)
        bench.check_counts()
    # A marker asked for while the merge is stalled goes out right behind the
    # descriptor already in the merge register, and the ports then alternate.
    bench.parse_ready_share = 0.0
    for port, mac in enumerate(bench.macs):
        frames = [Frame(payload(rng, rng.randint(60, 200))) for _ in range(6)]
        schedule(frames, bench.cycle + 2 + port)
        mac.frames.extend(frames)
    while any(mac.busy() for mac in bench.macs):
        await bench.step()
        assert bench.cycle < 200000, "watchdog: stalled fill"
    for _ in range(6):
        await bench.step()
    bench.csr_max_frame = 16383
    bench.commit_request = True
    bench.expected_markers += 1
    for _ in range(4):
        await bench.step()
    bench.sequence = []
    bench.parse_ready_share = 1.0
    await bench.run(limit=2000)
    assert bench.sequence[1] == "marker", f"order {bench.sequence[:4]}"
    after = bench.sequence[2:12]
    assert all(after[index] != after[index + 1] for index in range(len(after) - 1)), \
        f"ports did not alternate: {after}"
    bench.check_counts()
    bench.parse_ready_share = 0.6
    # Markers under traffic keep per-port order and come one per request.
    frames = [Frame(payload(rng, rng.randint(60, 400))) for _ in range(40)]
    schedule(frames, bench.cycle + 2)
    bench.macs[1].frames.extend(frames)
    for _ in range(5):
        for _ in range(rng.randint(5, 40)):
            await bench.step()
        bench.csr_max_frame = 16383
        bench.commit_request = True
        bench.expected_markers += 1
    await bench.run(limit=10000)
    bench.check_counts()
    await bench.check_buffer_empty()


@cocotb.test()
async def test_long_frames(dut):
    """Frames past 16,383 bytes and 255 beats count as oversize at every maximum."""
    bench = Bench(dut, seed=10, parse_ready_share=0.8)
    await bench.start()
    rng = random.Random(1010)
    lengths = [16383, 16384, 16385, 16448, 16449, 20000, 32768 + 100, 40000, 70000]

    for new_max in [1518, 16383]:
        await bench.commit_max_frame(new_max)

        for port, mac in enumerate(bench.macs):
            frames = [Frame(payload(rng, length)) for length in lengths]
            # Later checks still apply once the counters have saturated
            frames.append(Frame(payload(rng, 40000), user=1))
            frames.append(Frame(payload(rng, 40000), keeps={300: full_keep(32)}))
            frames.append(Frame(payload(rng, 40000), keeps={624: 0x0F0}))
            frames.append(Frame(payload(rng, 60)))
            rng.shuffle(frames)
            schedule(frames, bench.cycle + 2 + port, line_rate=False)
            mac.frames.extend(frames)
        await bench.run(limit=40000)
        bench.check_counts()
        await bench.check_buffer_empty()

    for port in range(PORTS):
        assert bench.expected_counts[CNT["err_oversize"] + port] == 9 + 8
        assert bench.expected_counts[CNT["err_keep"] + port] == 4
        assert bench.expected_counts[CNT["err_mac"] + port] == 2


def rule_mark_summary(dut, bench, requests_made):
    assert bench.mark_covered == len(bench.mark_requests) == requests_made, \
        f"{bench.mark_covered} of {len(bench.mark_requests)} requests covered"
    dut._log.info("%d requests, %d rule marks, items to cover max %d (bound %d), cycles max %d",
                  len(bench.mark_requests), bench.rule_marks_seen, max(bench.mark_items),
                  MARK_ITEM_BOUND, max(bench.mark_cycles))


@cocotb.test()
async def test_rule_mark_backlog(dut):
    """Rule marks behind full descriptor FIFOs on both ports, the merge slow or stalled."""
    bench = Bench(dut, seed=21)
    await bench.start()
    rng = random.Random(2121)
    requests = 0
    for round_index in range(6):
        bench.parse_ready_share = 0.0
        for port, mac in enumerate(bench.macs):
            frames = [Frame(payload(rng, rng.randint(60, 300))) for _ in range(26)]
            schedule(frames, bench.cycle + 2 + port)
            mac.frames.extend(frames)
        # Requests while the FIFOs fill, then while they drain slowly
        for cycle in range(400):
            if cycle == 150:
                bench.parse_ready_share = [0.3, 0.5, 0.9][round_index % 3]
            if rng.random() < [0.05, 0.2, 0.5][round_index % 3]:
                bench.mark_request = True
                requests += 1
            await bench.step()
        await bench.run(limit=5000)
        bench.check_counts()
    rule_mark_summary(dut, bench, requests)
    await bench.check_buffer_empty()


@cocotb.test()
async def test_rule_mark_after_last_beat(dut):
    """A request in the cycle of a last beat, or one cycle after it, on either port."""
    bench = Bench(dut, seed=22)
    await bench.start()
    rng = random.Random(2222)
    for delay in [0, 1, 1, 0, 1, 2]:
        for port in range(PORTS):
            # Both FIFOs hold a backlog and the merge creeps, so only the
            # mechanism can keep the mark behind the frame.
            bench.parse_ready_share = 0.0
            for other in range(PORTS):
                frames = [Frame(payload(rng, rng.randint(60, 130))) for _ in range(12)]
                schedule(frames, bench.cycle + 2 + other)
                bench.macs[other].frames.extend(frames)
            target = bench.macs[port].frames[-1]
            if delay == 0:
                bench.mark_request_last.append(target)
            else:
                target.mark_delay = delay
            while target.fate is None:
                await bench.step()
                assert bench.cycle < 200000, "watchdog: target frame"
            for _ in range(4):
                await bench.step()
            bench.parse_ready_share = 0.4
            await bench.run(limit=3000)
            assert bench.sequence.index("rule") > 0
            bench.sequence = []
    bench.check_counts()
    rule_mark_summary(dut, bench, 12)


async def line_rate_with_marks(dut, seed, request_at):
    """64-byte wire frames back to back on both ports, requests from request_at(cycle)."""
    bench = Bench(dut, seed=seed)
    await bench.start()
    rng = random.Random(seed)
    count = 1200 if os.environ.get("NFM_LONG") else 600
    for port, mac in enumerate(bench.macs):
        frames = [Frame(payload(rng, 60)) for _ in range(count)]
        schedule(frames, bench.cycle + 2)
        mac.frames.extend(frames)
    first = bench.cycle
    requests = 0
    while any(mac.busy() for mac in bench.macs):
        if request_at(bench.cycle - first):
            bench.mark_request = True
            requests += 1
        await bench.step()
        assert bench.cycle - first < count * 10, "watchdog: line rate"
    await bench.run(limit=2000)
    bench.check_counts()
    assert bench.descs_out == count * PORTS
    for port in range(PORTS):
        assert bench.counts[CNT["overload_fifo"] + port] == 0
        assert bench.counts[CNT["overload_no_cell"] + port] == 0
    rule_mark_summary(dut, bench, requests)
    assert max(bench.mark_cycles) <= MARK_CYCLE_BOUND
    await bench.check_buffer_empty()
    return bench


@cocotb.test()
async def test_rule_mark_every_16(dut):
    """Line rate on both ports with a request every 16 cycles: no overload drop."""
    bench = await line_rate_with_marks(dut, 23, lambda cycle: cycle % 16 == 5)
    assert bench.rule_marks_seen <= len(bench.mark_requests)


@cocotb.test()
async def test_rule_mark_bursts(dut):
    """Line rate on both ports with bursts of 16 requests in consecutive cycles."""
    bench = await line_rate_with_marks(dut, 24, lambda cycle: cycle % 200 < 16)
    assert bench.rule_marks_seen < len(bench.mark_requests)


@cocotb.test()
async def test_rule_mark_line_rate_every_cycle(dut):
    """Line rate on both ports with a request in every cycle: marks never cause a drop."""
    bench = await line_rate_with_marks(dut, 27, lambda cycle: True)
    assert bench.rule_marks_seen < len(bench.mark_requests)


@cocotb.test()
async def test_rule_mark_every_cycle(dut):
    """A request in every cycle under random traffic: every request is covered in bound."""
    bench = Bench(dut, seed=25, parse_ready_share=0.7)
    await bench.start()
    rng = random.Random(2525)
    for port, mac in enumerate(bench.macs):
        frames = [Frame(payload(rng, rng.choice([60, 64, 100, 200, 600]))) for _ in range(120)]
        schedule(frames, bench.cycle + 2 + port)
        mac.frames.extend(frames)
    requests = 0
    while any(mac.busy() for mac in bench.macs):
        bench.mark_request = True
        requests += 1
        await bench.step()
        assert bench.cycle < 100000, "watchdog: traffic"
    await bench.run(limit=3000)
    bench.check_counts()
    rule_mark_summary(dut, bench, requests)
    await bench.check_buffer_empty()


@cocotb.test()
async def test_rule_mark_merge_order(dut):
    """Frames leave the merge in the same order with and without rule marks."""
    orders = []
    for with_marks in [False, True]:
        bench = Bench(dut, seed=26)
        if with_marks:
            await FallingEdge(dut.clk)
            await bench.reset()
        else:
            await bench.start()
        rng = random.Random(2626)
        bench.parse_ready_share = 0.0
        for port, mac in enumerate(bench.macs):
            frames = [Frame(payload(rng, rng.randint(60, 150))) for _ in range(28)]
            schedule(frames, bench.cycle + 2 + port)
            mac.frames.extend(frames)
        # Every frame is queued before the merge runs, so the order depends
        # on the arbitration alone and not on arrival times.
        requests = 0
        for cycle in range(500):
            if with_marks and cycle % 3 == 0:
                bench.mark_request = True
                requests += 1
            if cycle == 300:
                bench.parse_ready_share = 1.0
            await bench.step()
        await bench.run(limit=3000)
        bench.check_counts()
        orders.append([item for item in bench.sequence if item != "rule"])
        if with_marks:
            rule_mark_summary(dut, bench, requests)
    assert len(orders[0]) == 56
    assert orders[0] == orders[1], "marks changed the frame order"


# =============================================================================
# Runner
# =============================================================================

def test_nfm_rx():
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
    import nfm_runner

    here = Path(__file__).resolve().parent
    sources = nfm_runner.read_file_list("nfm_rx")
    for source in nfm_runner.read_file_list("nfm_pbuf"):
        if source not in sources:
            sources.append(source)
    sources += [
        str(nfm_runner.RTL / "check" / "nfm_rx_checker.sv"),
        str(nfm_runner.RTL / "check" / "nfm_pbuf_checker.sv"),
        str(here / "nfm_rx_tb.sv"),
    ]
    nfm_runner.run(
        toplevel="nfm_rx_tb",
        test_module="test_nfm_rx",
        sources=sources,
        test_dir=here,
    )
