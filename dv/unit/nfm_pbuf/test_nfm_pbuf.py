# =============================================================================
# test_nfm_pbuf.py : packet buffer testbench
# =============================================================================

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# The small build sets the cell count through the environment
CELLS = int(os.environ.get("NFM_CELL_COUNT", "2048"))
BANKS = 8
SLOTS = CELLS // BANKS
CELL_BEATS = 4
BEAT_BYTES = 64
CELL_W = 11
WRITE_W = CELL_W + 2 + 512
LINK_W = 2 * CELL_W
FREE_W = CELL_W + 1
PORTS = 2

# Line rate in bytes per core cycle: 100 Gb/s at 575 MHz
LINE_BYTES_PER_CYCLE = 100e9 / 8 / 575e6
WIRE_OVERHEAD = 4 + 20  # FCS, preamble and inter-frame gap


def wire_cycles(frame_len):
    return (frame_len + WIRE_OVERHEAD) / LINE_BYTES_PER_CYCLE


def expected_beats(data, byte_count):
    """Beats of a read of the first byte_count bytes: (data, keep, last)."""
    beats = []
    count = (byte_count + BEAT_BYTES - 1) // BEAT_BYTES
    for index in range(count):
        chunk = data[index * BEAT_BYTES:min(byte_count, (index + 1) * BEAT_BYTES)]
        keep = (1 << len(chunk)) - 1
        beats.append((int.from_bytes(chunk, "little"), keep, index == count - 1))
    return beats


# =============================================================================
# Ingress port model
# =============================================================================

class Frame:
    def __init__(self, data, start, fate, trim=None, gaps=None):
        self.data = data
        self.start = start
        self.fate = fate  # read, exact, out, drop
        self.trim = trim
        self.gaps = gaps or {}  # idle cycles ahead of a beat, by beat index
        self.cells = []
        self.no_cell = False
        self.end_cycle = None


class Writer:
    """Drives one port of the cell interface the way nfm_rx does."""

    def __init__(self, port):
        self.port = port
        self.pending = deque()
        self.frame = None
        self.beat = 0
        self.idle = 0
        self.requested = False
        self.open = False
        self.open_q = False
        self.done = []
        self.no_cell_frames = 0

    def busy(self):
        return self.frame is not None or bool(self.pending)

    def plan(self, cycle):
        """Beat to be written in the next cycle, if any: (frame, beat index)."""
        if self.frame is not None:
            if self.idle == 0 and self.beat < (len(self.frame.data) + BEAT_BYTES - 1) // BEAT_BYTES:
                return self.frame, self.beat
            return None
        if self.pending and self.pending[0].start <= cycle + 1:
            return self.pending[0], 0
        return None

    def drive(self, cycle, offer_valid, offer_cell):
        """Returns (write, link, request, free) for this cycle."""
        write = None
        link = None
        free = None
        # The open flag is a flop in nfm_rx: it shows the state after the last cycle.
        self.open_q = self.open
        if self.frame is None and self.pending and self.pending[0].start <= cycle:
            self.frame = self.pending.popleft()
            self.beat = 0
            self.idle = 0
        if self.frame is not None and self.idle:
            # No beat this cycle, and the cell stays open as in nfm_rx
            assert not offer_valid, "offer without request"
            self.idle -= 1
        elif self.frame is not None:
            frame = self.frame
            beats = (len(frame.data) + BEAT_BYTES - 1) // BEAT_BYTES
            last = self.beat == beats - 1
            if self.beat % CELL_BEATS == 0 and not frame.no_cell:
                assert self.requested
                if offer_valid:
                    if frame.cells:
                        link = (frame.cells[-1], offer_cell)
                    frame.cells.append(offer_cell)
                else:
                    frame.no_cell = True
            elif self.beat % CELL_BEATS == 0:
                assert not offer_valid, "offer without request"
            else:
                assert not offer_valid, "offer without request"
            if not frame.no_cell:
                chunk = frame.data[self.beat * BEAT_BYTES:(self.beat + 1) * BEAT_BYTES]
                write = (frame.cells[-1], self.beat % CELL_BEATS, int.from_bytes(chunk, "little"))
                self.open = (self.beat % CELL_BEATS != CELL_BEATS - 1) and not last
            else:
                self.open = False
            self.beat += 1
            self.idle = frame.gaps.get(self.beat, 0)
            if last:
                frame.end_cycle = cycle
                if frame.no_cell:
                    self.no_cell_frames += 1
                    frame.fate = "drop"
                if frame.fate == "drop" and frame.cells:
                    free = (frame.cells[0], len(frame.cells) == 1)
                self.done.append(frame)
                self.frame = None
        else:
            assert not offer_valid, "offer without request"
        # Request for the beat of the next cycle
        nxt = self.plan(cycle)
        self.requested = False
        if nxt is not None:
            frame, beat = nxt
            if beat % CELL_BEATS == 0 and not frame.no_cell:
                self.requested = True
        return write, link, self.requested, free


# =============================================================================
# Testbench
# =============================================================================

class Bench:
    def __init__(self, dut, seed, data_ready_share=1.0, free_valid_share=1.0):
        self.dut = dut
        self.random = random.Random(seed)
        self.cycle = 0
        self.writers = [Writer(port) for port in range(PORTS)]
        self.reads = deque()
        self.expected = deque()
        self.exact_frees = deque()
        self.out_frees = deque()
        self.data_ready_share = data_ready_share
        self.free_valid_share = free_valid_share
        self.read_backlog_max = 0
        self.beats_out = 0
        self.read_valid = False
        self.exact_valid = False
        self.out_valid = False
        self.pending_free = [None, None]
        self.held_cells = set()
        self.beat_cycles = []
        self.read_cycles = []
        self.links_together = 0
        self.links_one_bank = 0
        # Bank after each port's last cell, where its next search starts
        self.search_start = [0, BANKS // 2]

    async def start(self, cycles_reset=5):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(cycles_reset):
            await FallingEdge(dut.clk)
            assert int(dut.pbuf_ready.value) == 0, "ready during reset"
        dut.rst_n.value = 1
        await self.wait_ready()

    async def wait_ready(self, bound=300):
        for _ in range(bound):
            await FallingEdge(self.dut.clk)
            if int(self.dut.pbuf_ready.value):
                return
        raise AssertionError("pbuf_ready not asserted within bound")

    def idle_inputs(self):
        dut = self.dut
        dut.rx_pbuf_cell_request.value = 0
        dut.rx_pbuf_cell_open.value = 0
        dut.rx_pbuf_write_valid.value = 0
        dut.rx_pbuf_write.value = 0
        dut.rx_pbuf_link_valid.value = 0
        dut.rx_pbuf_link.value = 0
        dut.rx_pbuf_free_valid.value = 0
        dut.rx_pbuf_free.value = 0
        dut.exact_pbuf_free_valid.value = 0
        dut.exact_pbuf_free_handle.value = 0
        dut.out_pbuf_free_valid.value = 0
        dut.out_pbuf_free_handle.value = 0
        dut.out_pbuf_read_valid.value = 0
        dut.out_pbuf_read_handle.value = 0
        dut.out_pbuf_read_byte_count.value = 0
        dut.pbuf_out_data_ready.value = 0

    def busy(self):
        return (any(w.busy() for w in self.writers) or self.reads or self.expected
                or self.exact_frees or self.out_frees or any(self.pending_free))

    def settle(self, frame, port):
        """Hand a finished frame to its consumer."""
        if frame.fate == "read":
            count = len(frame.data) if frame.trim is None else frame.trim
            self.reads.append((frame.cells[0], count, frame.data))
        elif frame.fate == "exact":
            self.exact_frees.append(frame.cells[0])
        elif frame.fate == "out":
            self.out_frees.append(frame.cells[0])

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # Ingress ports
        offer_valid = int(dut.pbuf_rx_cell_valid.value)
        offer_cells = int(dut.pbuf_rx_cell.value)
        writes = 0
        write_valid = 0
        links = 0
        link_valid = 0
        requests = 0
        opens = 0
        frees = 0
        free_valid = 0
        link_cells = []
        for port, writer in enumerate(self.writers):
            valid = (offer_valid >> port) & 1
            cell = (offer_cells >> (CELL_W * port)) & ((1 << CELL_W) - 1)
            assert not valid or cell < CELLS, f"cell {cell} out of range"
            if valid:
                assert cell not in self.held_cells, f"cell {cell} offered twice"
                self.held_cells.add(cell)
                self.search_start[port] = (cell + 1) % BANKS
            done_before = len(writer.done)
            write, link, request, free = writer.drive(self.cycle, valid, cell)
            if write is not None:
                wcell, beat, data = write
                writes |= ((wcell << (2 + 512)) | (beat << 512) | data) << (WRITE_W * port)
                write_valid |= 1 << port
            if link is not None:
                links |= ((link[0] << CELL_W) | link[1]) << (LINK_W * port)
                link_valid |= 1 << port
                link_cells.append(link[0])
            if request:
                requests |= 1 << port
            if writer.open_q:
                opens |= 1 << port
            if free is not None:
                frees |= ((free[0] << 1) | int(free[1])) << (FREE_W * port)
                free_valid |= 1 << port
            for frame in writer.done[done_before:]:
                if frame.fate == "drop":
                    for c in frame.cells:
                        self.held_cells.discard(c)
                    writer.done.remove(frame)
                else:
                    self.settle(frame, port)
        if len(link_cells) == PORTS:
            self.links_together += 1
            self.links_one_bank += int(link_cells[0] % BANKS == link_cells[1] % BANKS)
        dut.rx_pbuf_write.value = writes
        dut.rx_pbuf_write_valid.value = write_valid
        dut.rx_pbuf_link.value = links
        dut.rx_pbuf_link_valid.value = link_valid
        dut.rx_pbuf_cell_request.value = requests
        dut.rx_pbuf_cell_open.value = opens
        dut.rx_pbuf_free.value = frees
        dut.rx_pbuf_free_valid.value = free_valid

        # Frame reads: a request stays until it is taken
        if not self.read_valid and self.reads:
            self.read_valid = True
        if self.read_valid:
            handle, count, _ = self.reads[0]
            dut.out_pbuf_read_valid.value = 1
            dut.out_pbuf_read_handle.value = handle
            dut.out_pbuf_read_byte_count.value = count
        else:
            dut.out_pbuf_read_valid.value = 0
        self.read_backlog_max = max(self.read_backlog_max, len(self.reads))

        # Frees by handle
        if not self.exact_valid and self.exact_frees and self.random.random() < self.free_valid_share:
            self.exact_valid = True
        dut.exact_pbuf_free_valid.value = int(self.exact_valid)
        dut.exact_pbuf_free_handle.value = self.exact_frees[0] if self.exact_valid else 0
        if not self.out_valid and self.out_frees and self.random.random() < self.free_valid_share:
            self.out_valid = True
        dut.out_pbuf_free_valid.value = int(self.out_valid)
        dut.out_pbuf_free_handle.value = self.out_frees[0] if self.out_valid else 0

        data_ready = self.random.random() < self.data_ready_share
        dut.pbuf_out_data_ready.value = int(data_ready)

        await ReadOnly()

        # Handshakes at the coming edge
        if self.read_valid and int(dut.out_pbuf_read_ready.value):
            handle, count, data = self.reads.popleft()
            self.read_cycles.append(self.cycle)
            for beat in expected_beats(data, count):
                self.expected.append(beat)
            self.read_valid = False
            self.release_frame(handle)
        if self.exact_valid and int(dut.exact_pbuf_free_ready.value):
            self.release_frame(self.exact_frees.popleft())
            self.exact_valid = False
        if self.out_valid and int(dut.out_pbuf_free_ready.value):
            self.release_frame(self.out_frees.popleft())
            self.out_valid = False
        if data_ready and int(dut.pbuf_out_data_valid.value):
            assert self.expected, f"cycle {self.cycle}: unexpected data beat"
            data, keep, last = self.expected.popleft()
            got_data = int(dut.pbuf_out_data_data.value)
            got_keep = int(dut.pbuf_out_data_keep.value)
            got_last = int(dut.pbuf_out_data_last.value)
            assert got_keep == keep, f"cycle {self.cycle}: keep {got_keep:x} expected {keep:x}"
            assert got_last == int(last), f"cycle {self.cycle}: last {got_last} expected {last}"
            assert got_data == data, f"cycle {self.cycle}: data mismatch"
            self.beats_out += 1
            self.beat_cycles.append(self.cycle)

    def release_frame(self, handle):
        for writer in self.writers:
            for frame in writer.done:
                if frame.cells and frame.cells[0] == handle:
                    for cell in frame.cells:
                        self.held_cells.discard(cell)
                    writer.done.remove(frame)
                    return
        raise AssertionError(f"release of unknown handle {handle}")

    async def run(self, limit):
        start = self.cycle
        while self.busy():
            await self.step()
            assert self.cycle - start < limit, f"watchdog: still busy after {limit} cycles"
        # Let the walker finish the last frees
        for _ in range(80):
            await self.step()

    async def drain_allocation(self):
        """Take every cell the buffer can hand out and check that all are free."""
        dut = self.dut
        taken = set()
        quiet = 0
        cycle = 0
        while quiet < 8:
            await FallingEdge(dut.clk)
            cycle += 1
            assert cycle < 4 * CELLS, "watchdog: allocation drain"
            valid = int(dut.pbuf_rx_cell_valid.value)
            cells = int(dut.pbuf_rx_cell.value)
            got = False
            writes = 0
            for port in range(PORTS):
                if (valid >> port) & 1:
                    cell = (cells >> (CELL_W * port)) & ((1 << CELL_W) - 1)
                    assert cell < CELLS, f"cell {cell} out of range"
                    assert cell not in taken, f"cell {cell} handed out twice"
                    taken.add(cell)
                    got = True
                    writes |= (cell << (2 + 512)) << (WRITE_W * port)
            quiet = 0 if got else quiet + 1
            # Every offered cell gets its first beat, as nfm_rx does.
            dut.rx_pbuf_write.value = writes
            dut.rx_pbuf_write_valid.value = valid
            dut.rx_pbuf_link_valid.value = 0
            dut.rx_pbuf_free_valid.value = 0
            dut.rx_pbuf_cell_open.value = 0
            dut.rx_pbuf_cell_request.value = 3
        dut.rx_pbuf_cell_request.value = 0
        return taken


def random_frame(rng, start, fates, max_len=2000):
    roll = rng.random()
    if roll < 0.5:
        length = rng.randint(60, 300)
    elif roll < 0.9:
        length = rng.randint(60, max_len)
    else:
        length = rng.randint(60, 9600)
    data = bytes(rng.getrandbits(8) for _ in range(length))
    fate = rng.choice(fates)
    trim = None
    if fate == "read" and rng.random() < 0.5:
        trim = rng.randint(0, length)
    return Frame(data, start, fate, trim)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_line_rate_69(dut):
    """Both ports at line rate with 65-byte frames, every frame read whole."""
    bench = Bench(dut, seed=1)
    await bench.start()
    frames = int(os.environ.get("NFM_PBUF_FRAMES", "3000" if os.environ.get("NFM_LONG") else "1200"))
    rng = random.Random(11)
    for writer in bench.writers:
        origin = bench.cycle + 4 + writer.port
        for index in range(frames):
            data = bytes(rng.getrandbits(8) for _ in range(65))
            writer.pending.append(Frame(data, origin + int(index * wire_cycles(65)), "read"))
    start = bench.cycle
    await bench.run(limit=int(frames * wire_cycles(65)) + 400)
    cycles = bench.cycle - start
    for writer in bench.writers:
        assert writer.no_cell_frames == 0, "overload at line rate"
    assert bench.beats_out == 2 * 2 * frames
    # The reader keeps pace with 0.977 beats per cycle when it never stalls.
    assert bench.read_backlog_max <= 2, f"read backlog reached {bench.read_backlog_max}"
    dut._log.info("%d beats in %d cycles, read backlog at most %d", bench.beats_out, cycles,
                  bench.read_backlog_max)
    taken = await bench.drain_allocation()
    assert len(taken) == CELLS


@cocotb.test()
async def test_random_trim_free(dut):
    """Random frame sizes, trimmed reads, frees from every source, backpressure."""
    bench = Bench(dut, seed=2, data_ready_share=0.6, free_valid_share=0.5)
    await bench.start()
    rng = random.Random(22)
    count = 600 if os.environ.get("NFM_LONG") else 220
    for writer in bench.writers:
        start = bench.cycle + 3
        for _ in range(count):
            frame = random_frame(rng, start, ["read", "read", "exact", "out", "drop"])
            writer.pending.append(frame)
            start += int(wire_cycles(len(frame.data))) + rng.choice([0, 0, 0, 5, 40])
    await bench.run(limit=count * 400)
    assert not bench.expected
    for writer in bench.writers:
        assert writer.no_cell_frames == 0
    taken = await bench.drain_allocation()
    assert len(taken) == CELLS


@cocotb.test()
async def test_reader_full_rate(dut):
    """Back-to-back reads of multi-cell and short frames return one beat per cycle."""
    bench = Bench(dut, seed=6)
    await bench.start()
    rng = random.Random(66)
    held = []
    for writer in bench.writers:
        start = bench.cycle + 2
        for _ in range(30):
            length = rng.choice([65, 129, 256, 257, 700, 1000, rng.randint(60, 3000)])
            frame = Frame(bytes(rng.getrandbits(8) for _ in range(length)), start, "hold")
            writer.pending.append(frame)
            held.append(frame)
            start += 1 + length // 64
    while any(w.busy() for w in bench.writers):
        await bench.step()
        assert bench.cycle < 20000, "watchdog: write"
    rng.shuffle(held)
    total = 0
    for frame in held:
        count = len(frame.data) if rng.random() < 0.7 else rng.randint(1, len(frame.data))
        bench.reads.append((frame.cells[0], count, frame.data))
        total += (count + 63) // 64
    await bench.run(limit=total + 400)
    assert bench.beats_out == total
    span = bench.beat_cycles[-1] - bench.beat_cycles[0] + 1
    assert span == total, f"{total} beats took {span} cycles"
    # First beat four cycles after the cycle in which the request is taken
    assert bench.beat_cycles[0] - bench.read_cycles[0] == 4
    taken = await bench.drain_allocation()
    assert len(taken) == CELLS


@cocotb.test()
async def test_frees_together(dut):
    """Drops from both ports on one bank in one cycle, with exact and out frees."""
    bench = Bench(dut, seed=7)
    await bench.start()
    rng = random.Random(77)
    held = [[], []]
    for port, writer in enumerate(bench.writers):
        start = bench.cycle + 2
        for index in range(48):
            length = 600 if index % 6 == 0 else 200
            frame = Frame(bytes(rng.getrandbits(8) for _ in range(length)), start, "hold")
            writer.pending.append(frame)
            held[port].append(frame)
            start += 1 + length // 64
    while any(w.busy() for w in bench.writers):
        await bench.step()
        assert bench.cycle < 5000, "watchdog: write"
    singles = [[f for f in held[port] if len(f.cells) == 1] for port in range(PORTS)]
    chains = [f for port in range(PORTS) for f in held[port] if len(f.cells) > 1]
    # Pair single-cell frames of the two ports that sit in one bank
    pairs = []
    for frame in list(singles[0]):
        match = next((other for other in singles[1]
                      if other.cells[0] % BANKS == frame.cells[0] % BANKS), None)
        if match is not None:
            singles[0].remove(frame)
            singles[1].remove(match)
            pairs.append((frame, match))
    assert len(pairs) >= 8, "too few same-bank pairs"
    exact_chain = chains[0::2]
    out_chain = chains[1::2]
    await FallingEdge(dut.clk)
    bench.idle_inputs()
    dut.pbuf_out_data_ready.value = 1
    for cycle in range(len(pairs) + len(singles[0]) + len(singles[1]) + 40):
        frees = 0
        valid = 0
        if cycle < len(pairs):
            for port in range(PORTS):
                frees |= ((pairs[cycle][port].cells[0] << 1) | 1) << (FREE_W * port)
            valid = 3
        elif cycle - len(pairs) < len(singles[0]) + len(singles[1]):
            rest = singles[0] + singles[1]
            frame = rest[cycle - len(pairs)]
            port = 0 if frame in singles[0] else 1
            frees = ((frame.cells[0] << 1) | 1) << (FREE_W * port)
            valid = 1 << port
        dut.rx_pbuf_free.value = frees
        dut.rx_pbuf_free_valid.value = valid
        dut.exact_pbuf_free_valid.value = int(bool(exact_chain))
        dut.exact_pbuf_free_handle.value = exact_chain[0].cells[0] if exact_chain else 0
        dut.out_pbuf_free_valid.value = int(bool(out_chain))
        dut.out_pbuf_free_handle.value = out_chain[0].cells[0] if out_chain else 0
        await ReadOnly()
        if exact_chain and int(dut.exact_pbuf_free_ready.value):
            exact_chain.pop(0)
        if out_chain and int(dut.out_pbuf_free_ready.value):
            out_chain.pop(0)
        await FallingEdge(dut.clk)
    assert not exact_chain and not out_chain, "frees not taken"
    bench.idle_inputs()
    for _ in range(120):
        await FallingEdge(dut.clk)
    taken = await bench.drain_allocation()
    assert len(taken) == CELLS


@cocotb.test()
async def test_exhaust_and_recover(dut):
    """One port fills all 2,048 cells, the next frame finds none, then all are freed."""
    bench = Bench(dut, seed=3)
    await bench.start()
    rng = random.Random(33)
    writer = bench.writers[0]
    frames = []
    for index in range(CELLS + 3):
        data = bytes(rng.getrandbits(8) for _ in range(256))
        frame = Frame(data, bench.cycle + 2 + 4 * index, "hold")
        frames.append(frame)
        writer.pending.append(frame)
    while writer.busy():
        await bench.step()
        assert bench.cycle < 20 * CELLS, "watchdog: fill"
    # With the other port idle every bank is open to port 0.
    assert [f.no_cell for f in frames] == [False] * CELLS + [True] * 3
    assert len({f.cells[0] for f in frames[:CELLS]}) == CELLS
    # Free every second frame by exact and the others by a read
    for index, frame in enumerate(frames[:CELLS]):
        if index % 2:
            bench.exact_frees.append(frame.cells[0])
        else:
            bench.reads.append((frame.cells[0], 256, frame.data))
    bench.data_ready_share = 1.0
    await bench.run(limit=8 * CELLS)
    taken = await bench.drain_allocation()
    assert len(taken) == CELLS


@cocotb.test()
async def test_links_one_bank(dut):
    """Both ports link from cells of one bank in one cycle, after a gap in the
    frame of port 0, and then random frames with gaps between beats."""
    bench = Bench(dut, seed=8)
    await bench.start()
    rng = random.Random(88)

    beats = 0

    def frame(length, start, gaps=None):
        nonlocal beats
        beats += (length + BEAT_BYTES - 1) // BEAT_BYTES
        return Frame(bytes(rng.getrandbits(8) for _ in range(length)), start, "read", gaps=gaps)

    # Port 0 fills its cell A and waits, and port 1 meanwhile gets a cell B in
    # the bank of A, because A is no longer open. Both then open a new cell
    # in the same cycle. A warm-up frame on port 1 first moves its search to
    # the bank that A will take, with every bank holding free cells.
    rounds = 8
    for _ in range(rounds):
        cell = rng.choice((1, 2))
        gap = rng.randint(5, 7)
        first = bench.search_start[0]
        warm = (first + cell - 1 - bench.search_start[1]) % BANKS
        origin = bench.cycle + 2
        if warm:
            bench.writers[1].pending.append(frame(warm * CELL_BEATS * BEAT_BYTES, origin))
            origin += warm * CELL_BEATS + 4
        length = rng.randint(4 * cell * BEAT_BYTES + 1, 1100)
        bench.writers[0].pending.append(frame(length, origin, gaps={4 * cell: gap}))
        bench.writers[1].pending.append(frame(rng.randint(257, 1100), origin + 4 * cell + gap - 4))
        before = bench.links_one_bank
        await bench.run(limit=600)
        assert bench.links_one_bank > before, "the ports did not link from one bank in one cycle"
    directed = bench.links_one_bank

    # Frames of 257 to 1,100 bytes at line rate on average, with gaps of up
    # to eight cycles between beats
    count = 400 if os.environ.get("NFM_LONG") else 150
    for writer in bench.writers:
        start = bench.cycle + 2 + writer.port
        for _ in range(count):
            length = rng.randint(257, 1100)
            gaps = {beat: rng.choice((0, 0, 0, 1, 2, 3, 5, 6, 7, 8))
                    for beat in range(1, (length + BEAT_BYTES - 1) // BEAT_BYTES)}
            writer.pending.append(frame(length, start, gaps))
            start += int(wire_cycles(length))
    await bench.run(limit=count * 200)
    for writer in bench.writers:
        assert writer.no_cell_frames == 0, "a frame found no cell"
    assert not bench.expected
    assert bench.beats_out == beats, f"{bench.beats_out} beats read of {beats}"
    dut._log.info("%d cycles with links on both ports, %d from one bank (%d directed)",
                  bench.links_together, bench.links_one_bank, directed)
    taken = await bench.drain_allocation()
    assert len(taken) == CELLS


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then a cell request in the first ready cycle."""
    bench = Bench(dut, seed=4, data_ready_share=0.8)
    await bench.start()
    rng = random.Random(44)
    for writer in bench.writers:
        start = bench.cycle + 2
        for _ in range(60):
            frame = random_frame(rng, start, ["read", "exact", "out"])
            writer.pending.append(frame)
            start += int(wire_cycles(len(frame.data)))
    for _ in range(700):
        await bench.step()
    await FallingEdge(dut.clk)
    assert any(w.frame is not None for w in bench.writers) or bench.expected, \
        "reset was meant to hit traffic"
    dut.rst_n.value = 0
    bench.idle_inputs()
    dut.exact_pbuf_free_valid.value = 1
    dut.out_pbuf_free_valid.value = 1
    dut.out_pbuf_read_valid.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pbuf_ready.value) == 0
        assert int(dut.pbuf_out_data_valid.value) == 0
        assert int(dut.pbuf_rx_cell_valid.value) == 0
        assert int(dut.out_pbuf_read_ready.value) == 0, "read taken in reset"
        assert int(dut.exact_pbuf_free_ready.value) == 0, "free taken in reset"
        assert int(dut.out_pbuf_free_ready.value) == 0, "free taken in reset"
    await FallingEdge(dut.clk)
    bench.idle_inputs()
    dut.rst_n.value = 1
    await bench.wait_ready(bound=4)
    # First ready cycle: a cell request on both ports
    dut.rx_pbuf_cell_request.value = 3
    await FallingEdge(dut.clk)
    dut.rx_pbuf_cell_request.value = 0
    assert int(dut.pbuf_rx_cell_valid.value) == 3, "first-cycle request not served"
    first_cells = int(dut.pbuf_rx_cell.value)
    assert int(dut.pbuf_out_data_valid.value) == 0
    # Write one beat into each cell, then read both back, which frees them.
    fresh = Bench(dut, seed=5)
    writes = 0
    for port in range(PORTS):
        cell = (first_cells >> (CELL_W * port)) & ((1 << CELL_W) - 1)
        data = bytes(rng.getrandbits(8) for _ in range(64))
        writes |= ((cell << (2 + 512)) | int.from_bytes(data, "little")) << (WRITE_W * port)
        frame = Frame(data, 0, "read")
        frame.cells = [cell]
        fresh.writers[port].done.append(frame)
        fresh.held_cells.add(cell)
        fresh.reads.append((cell, 64, data))
    dut.rx_pbuf_write.value = writes
    dut.rx_pbuf_write_valid.value = 3
    await fresh.run(limit=200)
    # New traffic after reset
    for writer in fresh.writers:
        start = fresh.cycle + 2
        for _ in range(40):
            frame = random_frame(rng, start, ["read", "exact", "drop"])
            writer.pending.append(frame)
            start += int(wire_cycles(len(frame.data)))
    await fresh.run(limit=40000)
    taken = await fresh.drain_allocation()
    assert len(taken) == CELLS


# =============================================================================
# Runner
# =============================================================================

def test_nfm_pbuf():
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
    import nfm_runner

    sources = nfm_runner.read_file_list("nfm_pbuf")
    sources.append(str(nfm_runner.RTL / "check" / "nfm_pbuf_checker.sv"))
    nfm_runner.run(
        toplevel="nfm_pbuf",
        test_module="test_nfm_pbuf",
        sources=sources,
        test_dir=Path(__file__).resolve().parent,
    )


def test_nfm_pbuf_small():
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
    import nfm_runner

    sources = nfm_runner.read_file_list("nfm_pbuf")
    sources.append(str(nfm_runner.RTL / "check" / "nfm_pbuf_checker.sv"))
    nfm_runner.run(
        toplevel="nfm_pbuf",
        test_module="test_nfm_pbuf",
        sources=sources,
        test_dir=Path(__file__).resolve().parent,
        parameters={"CELL_COUNT": 256},
        extra_env={"NFM_CELL_COUNT": "256"},
        build_name="nfm_pbuf_small",
    )
