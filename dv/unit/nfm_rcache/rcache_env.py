# =============================================================================
# rcache_env.py : record path testbench, DRAM slave and credit port
# =============================================================================

import os
import random
import sys
from collections import deque
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from rcache_model import RECORD_BYTES, ROP_FENCE, RecordModel

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bench_signals import Readers, Writers  # noqa: E402

PERIOD_NS = 2
DRAM_LATENCY = 115
OP_WIDTH = 117
EXPORT_WIDTH = 608
WRITE_ID_BASE = 64

BURST_FIELDS = ("len", "size", "burst", "cache", "prot", "lock")
BURST_PORTS = {channel: [f"m_dram_{channel}{name}" for name in BURST_FIELDS]
               for channel in ("ar", "aw")}
BURST_EXPECTED = (0, 6, 1, 3, 0, 0)

# Sizes of the build under test, as "sets,ways,trackers,records"
SIZES = os.environ.get("NFM_RCACHE_SIZES", "1024,8,64,1048576")
SETS, WAYS, TRACKERS, RECORDS = (int(value) for value in SIZES.split(","))

# Counter indices of the register specification
CNT_EXPORTS = 53
CNT_EXPORT_RETRY = 54
CNT_DRAM_ERROR = 57
CNT_CACHE_HIT = 60
CNT_CACHE_MISS = 61
CNT_WRITEBACKS = 62


def pack_op(op):
    return (op["kind"] << 114 | op["record_index"] << 94 | op["instr"] << 92
            | op["channel"] << 88 | op["frame_len"] << 74 | op["timestamp"] << 10
            | op["tcp_flags"] << 2 | op["cmd_slot"])


def make_op(kind, index, instr=0, channel=0, length=0, stamp=0, flags=0, slot=0):
    return {"kind": kind, "record_index": index, "instr": instr, "channel": channel,
            "frame_len": length, "timestamp": stamp, "tcp_flags": flags, "cmd_slot": slot}


def unpack_export(value):
    mask64 = (1 << 64) - 1
    return {
        "image": (value & ((1 << 512) - 1)).to_bytes(RECORD_BYTES, "little"),
        "timestamp": value >> 512 & mask64,
        "reason": value >> 576 & 0xFF,
        "channel": value >> 584 & 0xF,
        "record_index": value >> 588 & 0xFFFFF,
    }


class CheckFailure(AssertionError):
    pass


class Dram:
    """Single-beat AXI4 slave with a fixed read latency and random B latency."""

    def __init__(self, rng, base, initial):
        self.rng = rng
        self.base = base
        self.initial = initial
        self.memory = {}
        self.ar_ready_rate = 1.0
        self.aw_ready_rate = 1.0
        self.w_ready_rate = 1.0
        self.b_latency = (1, 40)
        self.read_latency = DRAM_LATENCY
        self.read_error = set()
        self.write_error = set()
        self.clear()

    def clear(self):
        self.reads = []
        self.r_head = None
        self.aw = deque()
        self.w = deque()
        self.writes = []
        self.b_head = None
        self.outstanding = {}
        self.reads_issued = 0
        self.writes_issued = 0
        self.written = []
        self.max_outstanding_reads = 0

    def index(self, addr):
        offset = addr - self.base
        if offset % RECORD_BYTES or not 0 <= offset < RECORDS * RECORD_BYTES:
            raise CheckFailure(f"DRAM address {addr:#x} is not a record address")
        return offset // RECORD_BYTES

    def read(self, index):
        if index not in self.memory:
            self.memory[index] = bytes(self.initial(index))
        return self.memory[index]

    def claim(self, index, what):
        if index in self.outstanding:
            raise CheckFailure(f"record {index}: {what} while {self.outstanding[index]} outstanding")
        self.outstanding[index] = what


class Env:
    """Drives the record path ports once per cycle and checks against the model."""

    def __init__(self, dut, seed, initial=None, base=0x4000_0000):
        self.dut = dut
        self.rng = random.Random(seed)
        if initial is None:
            def initial(index):
                return random.Random(seed * 7919 + index).randbytes(RECORD_BYTES)
        self.dram = Dram(self.rng, base, initial)
        self.model = RecordModel(self.dram.read)
        self.base = base
        self.cycle = 0
        self.limit = 0
        self.ptp = 1_000_000
        self.inactive = 0
        self.active = 0
        self.refuse = set()
        self.packets = deque()
        self.packet_offer = None
        self.fifo = deque()
        self.commands = deque()
        self.command_offer = None
        self.checks = deque()
        self.check_offer = None
        self.flush_request = False
        self.flush_done = 0
        self.fences = 0
        self.fences_expected = 0
        self.exports = {}
        self.export_count = 0
        self.expected_claims = 0
        self.counters = {}
        self.read_errors = 0
        self.write_errors = 0
        self.fifo_max = 0
        self.backpressure = 0
        self.accepted = 0
        self.grant_pending = False
        self.watch_trackers = False
        self.tracker_born = {}
        self.tracker_busy = 0
        self.tracker_life_max = 0
        self.drive = Writers(dut)
        self.read = Readers(dut)
        self.packet_word = self.command_word = self.check_word = 0

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self, limit):
        self.limit = limit
        # A falling reset edge before the first clock edge resets every flop
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        clock = Clock(self.dut.clk, PERIOD_NS, unit="ns")
        clock.start()
        drive = self.drive
        drive["csr_rcache_dram_base"].set(self.base)
        for name in ("exact_rcache_op_valid", "cmd_rcache_op_valid", "export_rcache_op_valid",
                     "cmd_rcache_flush_request", "out_exec_claim_grant", "m_dram_arready",
                     "m_dram_awready", "m_dram_wready", "m_dram_rvalid", "m_dram_bvalid"):
            drive[name].set(0)
        for name in ("exact_rcache_op", "cmd_rcache_op", "export_rcache_op", "m_dram_rid",
                     "m_dram_rdata", "m_dram_rresp", "m_dram_bid", "m_dram_bresp"):
            drive[name].set(0)
        drive["m_dram_rlast"].set(1)
        drive["csr_exec_inactive_timeout"].set(0)
        drive["csr_exec_active_timeout"].set(0)
        drive["ptp_time"].set(self.ptp)
        await self.reset(4)

    async def reset(self, cycles):
        """Reset the block and the DRAM model together, in mid-traffic if need be."""
        await FallingEdge(self.dut.clk)
        self.count_cycle()
        self.dut.rst_n.value = 0
        self.dram.clear()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.drive["m_dram_rvalid"].set(0)
            self.drive["m_dram_bvalid"].set(0)
            self.count_cycle()
        # Cached state is lost; DRAM keeps its records
        self.model.records = {}
        self.model.exports = {}
        self.exports = {}
        self.packets.clear()
        self.fifo.clear()
        self.commands.clear()
        self.checks.clear()
        self.packet_offer = self.command_offer = self.check_offer = None
        self.grant_pending = False
        self.expected_claims = 0
        self.counters = {}
        self.accepted = 0
        self.export_count = 0
        self.model.retries = 0
        self.model.done = {}
        self._done = {}
        self.dut.rst_n.value = 1

    def count_cycle(self):
        self.cycle += 1
        if self.cycle > self.limit:
            raise CheckFailure(f"watchdog: {self.limit} cycles passed")

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.count_cycle()
        drive = self.drive
        read = self.read
        drive["ptp_time"].set(self.ptp)
        drive["csr_exec_inactive_timeout"].set(self.inactive)
        drive["csr_exec_active_timeout"].set(self.active)

        # Streams toward the record path
        if self.packet_offer is None and self.packets:
            self.packet_offer = self.packets.popleft()
            self.packet_word = pack_op(self.packet_offer)
        drive["exact_rcache_op_valid"].set(int(self.packet_offer is not None))
        if self.packet_offer is not None:
            drive["exact_rcache_op"].set(self.packet_word)
        if self.command_offer is None and self.commands:
            self.command_offer = self.commands.popleft()
            self.command_word = pack_op(self.command_offer)
        drive["cmd_rcache_op_valid"].set(int(self.command_offer is not None))
        if self.command_offer is not None:
            drive["cmd_rcache_op"].set(self.command_word)
        if self.check_offer is None and self.checks:
            self.check_offer = self.checks.popleft()
            self.check_word = pack_op(self.check_offer)
        drive["export_rcache_op_valid"].set(int(self.check_offer is not None))
        if self.check_offer is not None:
            drive["export_rcache_op"].set(self.check_word)
        drive["cmd_rcache_flush_request"].set(int(self.flush_request))
        self.flush_request = False

        # Credit port answers in the cycle of the claim
        grant = 0
        if read["exec_out_claim_valid"]():
            channel = read["exec_out_claim_channel"]()
            grant = int(channel not in self.refuse)
            self.expected_claims += grant
        drive["out_exec_claim_grant"].set(grant)

        # DRAM slave
        dram = self.dram
        rng = self.rng
        drive["m_dram_arready"].set(int(rng.random() < dram.ar_ready_rate))
        drive["m_dram_awready"].set(int(rng.random() < dram.aw_ready_rate))
        drive["m_dram_wready"].set(int(rng.random() < dram.w_ready_rate))
        if dram.r_head is None and dram.reads and dram.reads[0][0] <= self.cycle:
            dram.r_head = dram.reads.pop(0)
        if dram.r_head is not None:
            _, ident, index = dram.r_head
            drive["m_dram_rvalid"].set(1)
            drive["m_dram_rid"].set(ident)
            drive["m_dram_rdata"].set(int.from_bytes(dram.read(index), "little"))
            drive["m_dram_rresp"].set(2 if index in dram.read_error else 0)
        else:
            drive["m_dram_rvalid"].set(0)
        if dram.b_head is None and dram.writes:
            ready = [w for w in dram.writes if w[0] <= self.cycle]
            if ready:
                dram.b_head = rng.choice(ready)
                dram.writes.remove(dram.b_head)
        if dram.b_head is not None:
            _, ident, index, _ = dram.b_head
            drive["m_dram_bvalid"].set(1)
            drive["m_dram_bid"].set(ident)
            drive["m_dram_bresp"].set(2 if index in dram.write_error else 0)
        else:
            drive["m_dram_bvalid"].set(0)

        await ReadOnly()
        self.sample()

    def sample(self):
        dram = self.dram
        read = self.read

        # Arbiter order, the order of each record
        if self.packet_offer is not None:
            if read["exact_rcache_op_ready"]():
                self.fifo.append(self.packet_offer)
                self.packet_offer = None
            else:
                self.backpressure += 1
        count = read["fifo_count"]()
        self.fifo_max = max(self.fifo_max, count)
        if read["arb_fifo_ready"]() and read["fifo_arb_valid"]():
            op = self.fifo.popleft()
            if op["kind"] == ROP_FENCE:
                self.fences_expected += 1
            else:
                self.apply(op)
        if self.command_offer is not None and read["cmd_rcache_op_ready"]():
            self.apply(self.command_offer)
            self.command_offer = None
        if self.check_offer is not None and read["export_rcache_op_ready"]():
            self.apply(self.check_offer)
            self.check_offer = None
        if read["rcache_cmd_fence_passed"]():
            self.fences += 1
        if read["rcache_cmd_flush_done"]():
            self.flush_done += 1

        # Exports and completions
        export_valid = read["exec_out_export_valid"]()
        if self.grant_pending:
            if not export_valid:
                raise CheckFailure("granted claim without an export entry")
        if export_valid:
            if not self.grant_pending:
                raise CheckFailure("export entry without a granted claim")
            entry = unpack_export(read["exec_out_export"]())
            # Time moves only while the record path is idle, so now is the driven value
            if entry["timestamp"] != self.ptp:
                raise CheckFailure(f"export time {entry['timestamp']}, PTP time {self.ptp}")
            self.exports.setdefault(entry["record_index"], []).append(entry)
            self.export_count += 1
        self.grant_pending = bool(read["exec_out_claim_valid"]()
                                  and read["out_exec_claim_grant"]())
        if read["rcache_cmd_done_valid"]():
            slot = read["rcache_cmd_done_slot"]()
            count, sent, full = self.done.get(slot, (0, 0, 0))
            self.done[slot] = (count + 1, sent + read["rcache_cmd_done_exported"](),
                               full + read["rcache_cmd_done_ring_full"]())

        # Counters and errors
        inc = read["rcache_csr_counter_inc"]()
        if inc:
            for bit in (CNT_EXPORTS, CNT_EXPORT_RETRY, CNT_DRAM_ERROR, CNT_CACHE_HIT,
                        CNT_CACHE_MISS, CNT_WRITEBACKS):
                if inc >> bit & 1:
                    self.counters[bit] = self.counters.get(bit, 0) + 1
        self.read_errors += read["rcache_csr_dram_read_error"]()
        self.write_errors += read["rcache_csr_dram_write_error"]()

        # Tracker lifetime, from allocation to the cycle it is free again.
        # Only the trackers that changed since the last sample are visited.
        if self.watch_trackers:
            valid = read["track_tag_valid"]()
            changed = valid ^ self.tracker_busy
            while changed:
                low = changed & -changed
                changed ^= low
                tracker = low.bit_length() - 1
                if valid & low:
                    self.tracker_born[tracker] = self.cycle
                else:
                    life = self.cycle - self.tracker_born.pop(tracker)
                    self.tracker_life_max = max(self.tracker_life_max, life)
            self.tracker_busy = valid

        # DRAM channels
        if read["m_dram_arvalid"]() and read["m_dram_arready"]():
            self.check_burst("ar")
            ident = read["m_dram_arid"]()
            if ident >= TRACKERS:
                raise CheckFailure(f"read ID {ident} is not a tracker")
            index = dram.index(read["m_dram_araddr"]())
            dram.claim(index, "read")
            dram.reads.append((self.cycle + dram.read_latency, ident, index))
            dram.reads_issued += 1
            reads = sum(1 for v in dram.outstanding.values() if v == "read")
            dram.max_outstanding_reads = max(dram.max_outstanding_reads, reads)
        if dram.r_head is not None and read["m_dram_rready"]():
            del dram.outstanding[dram.r_head[2]]
            dram.r_head = None
        if read["m_dram_awvalid"]() and read["m_dram_awready"]():
            self.check_burst("aw")
            ident = read["m_dram_awid"]()
            if not WRITE_ID_BASE <= ident < WRITE_ID_BASE + TRACKERS:
                raise CheckFailure(f"write ID {ident} out of range")
            index = dram.index(read["m_dram_awaddr"]())
            dram.claim(index, "write")
            dram.aw.append((ident, index))
            dram.writes_issued += 1
            dram.written.append(index)
        if read["m_dram_wvalid"]() and read["m_dram_wready"]():
            if read["m_dram_wstrb"]() != (1 << 64) - 1 or not read["m_dram_wlast"]():
                raise CheckFailure("write beat without full strobes and last")
            dram.w.append(read["m_dram_wdata"]().to_bytes(RECORD_BYTES, "little"))
        # A write counts as done when its response is given
        while dram.aw and dram.w:
            ident, index = dram.aw.popleft()
            low, high = dram.b_latency
            dram.writes.append((self.cycle + self.rng.randint(low, high), ident, index,
                                dram.w.popleft()))
        if dram.b_head is not None and read["m_dram_bready"]():
            _, _, index, data = dram.b_head
            dram.memory[index] = data
            del dram.outstanding[index]
            dram.b_head = None

    def check_burst(self, channel):
        read = self.read
        values = tuple(read[name]() for name in BURST_PORTS[channel])
        if values != BURST_EXPECTED:
            raise CheckFailure(f"{channel} fields {dict(zip(BURST_FIELDS, values))}")

    def apply(self, op):
        self.accepted += 1
        self.model.apply(op, lambda channel: channel not in self.refuse, self.ptp,
                         self.inactive, self.active)

    @property
    def done(self):
        if not hasattr(self, "_done"):
            self._done = {}
        return self._done

    # -------------------------------------------------------------------------
    # Helpers
    # -------------------------------------------------------------------------

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def idle(self):
        return not (self.packets or self.packet_offer or self.fifo or self.commands
                    or self.command_offer or self.checks or self.check_offer)

    async def wait_idle(self):
        while not self.idle():
            await self.step()

    async def flush(self):
        """Flush with every operation past the arbiter and wait for its end."""
        await self.wait_idle()
        done = self.flush_done
        self.flush_request = True
        await self.step()
        while self.flush_done == done:
            await self.step()
        await self.run(2)
        if int(self.dut.rcache_csr_flush_busy.value):
            raise CheckFailure("flush busy after its completion")

    def drained(self):
        d = self.dut
        busy = (d.u_tag.t0_valid_q, d.u_tag.t1_valid_q,
                d.u_tag.u_park.valid_q, d.data_tag_flight_valid, d.exec_tag_flight_valid,
                d.track_tag_valid)
        return not any(int(signal.value) for signal in busy)

    async def settle(self, cycles=200):
        """Let the operations past the arbiter finish. At small sizes misses
        can queue for several DRAM round trips, so the stages are watched too."""
        await self.wait_idle()
        await self.run(cycles)
        while not self.drained():
            await self.step()

    def check_records(self):
        """Every record in DRAM after a flush equals the model."""
        for index, rec in self.model.records.items():
            if index in self.dram.outstanding:
                raise CheckFailure(f"record {index} still has a DRAM transaction")
            actual = self.dram.read(index)
            if actual != bytes(rec):
                raise CheckFailure(f"record {index}: DRAM {actual.hex()} model {bytes(rec).hex()}")

    def check_exports(self):
        expected = self.model.exports
        for index in set(expected) | set(self.exports):
            want = expected.get(index, [])
            got = self.exports.get(index, [])
            if len(want) != len(got):
                raise CheckFailure(f"record {index}: {len(got)} exports, model {len(want)}")
            for (reason, image), entry in zip(want, got):
                if entry["reason"] != reason or entry["image"] != image:
                    raise CheckFailure(f"record {index}: export {entry['reason']} "
                                      f"{entry['image'].hex()} model {reason} {image.hex()}")
                if entry["channel"] != image[1] & 0xF:
                    raise CheckFailure(f"record {index}: export channel {entry['channel']}")
                if entry["timestamp"] > self.ptp:
                    raise CheckFailure(f"record {index}: export time {entry['timestamp']}")
        if self.model.done != self.done:
            raise CheckFailure(f"completions {self.done} model {self.model.done}")
        if self.counters.get(CNT_EXPORT_RETRY, 0) != self.model.retries:
            raise CheckFailure(f"export retries {self.counters.get(CNT_EXPORT_RETRY, 0)} "
                              f"model {self.model.retries}")
        if self.counters.get(CNT_EXPORTS, 0) != self.export_count:
            raise CheckFailure("export counter differs from export entries")

    def check_counters(self):
        looked = self.counters.get(CNT_CACHE_HIT, 0) + self.counters.get(CNT_CACHE_MISS, 0)
        if looked != self.accepted:
            raise CheckFailure(f"hits plus misses {looked}, operations {self.accepted}")
        if self.counters.get(CNT_WRITEBACKS, 0) != self.dram.writes_issued:
            raise CheckFailure(f"write-back counter {self.counters.get(CNT_WRITEBACKS, 0)}, "
                              f"writes {self.dram.writes_issued}")
