# =============================================================================
# test_nfm_out.py : ring writer tests against the ring model, RTL only
# =============================================================================

import logging
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from cocotbext.axi.memory import Memory

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from bench_signals import Readers, Writers  # noqa: E402
from nfm_out_model import (  # noqa: E402
    ACT_HEADER, ACT_TRIM, ACT_WHOLE, BEAT_BYTES, CHANNELS, CNT_DELIVERED, CNT_HOST_ERROR,
    CNT_RING_FULL, COMPLETION_RING, EXPORT_UNITS, RINGS, UNIT_BYTES, RingModel, completion_entry,
    delivery_entry, delivery_payload_bytes, export_entry, pack,
)

LONG = os.environ.get("NFM_LONG", "0") == "1"
CLOCK_NS = 2
CELLS = 2048
ENTRY_DEPTH = 128
EXPORT_SLOTS = 4
RESERVE_ISSUERS = 2
ISSUERS = ("export", "cmd")
RING_CONFIG_W = 64 + 5 + 32 + 1 + 1
PORTS_OPEN_CYCLES = 4
MEMORY_BYTES = 1 << 23
RING_REGION = 0x40000
RING_ORIGIN = 0x100000
RESERVE_READY = tuple(f"out_{issuer}_reserve_ready" for issuer in ISSUERS)
RESERVE = tuple(f"{issuer}_out_reserve" for issuer in ISSUERS)


class ErrorRam(AxiRamWrite):
    """Host memory that answers SLVERR for writes inside one window."""

    error_window = None

    async def _write(self, address, data):
        if self.error_window and self.error_window[0] <= address < self.error_window[1]:
            raise ValueError("write into error window")
        await super()._write(address, data)


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


class ReorderHost:
    """Host memory that returns B responses out of order across IDs, in order per ID."""

    def __init__(self, dut, rng, backpressure, latency):
        self.dut = dut
        self.port_read = Readers(dut)
        self.port_write = Writers(dut)
        self.rng = rng
        self.backpressure = backpressure
        self.latency = latency
        self.memory = Memory(size=MEMORY_BYTES)
        self.bursts = []
        self.beats = []
        self.responses = []
        self.last_due = {}
        self.presented = None
        self.reordered = 0

    def read(self, address, length):
        return self.memory.read(address, length)

    def write(self, address, data):
        self.memory.write(address, data)

    def observe(self, cycle):
        read = self.port_read
        if read["m_host_awvalid"]() and read["m_host_awready"]():
            self.bursts.append((read["m_host_awid"](), read["m_host_awaddr"](),
                                read["m_host_awlen"]() + 1))
        if read["m_host_wvalid"]() and read["m_host_wready"]():
            self.beats.append((read["m_host_wdata"](), read["m_host_wstrb"](),
                               read["m_host_wlast"]()))
        while self.bursts and len(self.beats) >= self.bursts[0][2]:
            awid, address, count = self.bursts.pop(0)
            for beat in range(count):
                data, strobe, last = self.beats.pop(0)
                assert last == int(beat == count - 1), "wlast does not match awlen"
                raw = data.to_bytes(BEAT_BYTES, "little")
                for lane in range(BEAT_BYTES):
                    if (strobe >> lane) & 1:
                        self.memory.write(address + beat * BEAT_BYTES + lane, raw[lane:lane + 1])
            due = max(cycle + self.rng.randint(1, self.latency), self.last_due.get(awid, 0) + 1)
            self.last_due[awid] = due
            self.responses.append((due, awid))
        if self.presented is not None and read["m_host_bready"]():
            self.responses.remove(self.presented)
            self.presented = None

    def drive_cycle(self, cycle):
        drive = self.port_write
        drive["m_host_awready"].set(int(self.rng.random() >= self.backpressure))
        drive["m_host_wready"].set(int(self.rng.random() >= self.backpressure))
        if self.presented is None:
            heads = {}
            for response in self.responses:
                heads.setdefault(response[1], response)
            ready = [response for response in heads.values() if response[0] <= cycle]
            if ready:
                self.presented = self.rng.choice(ready)
                if self.presented != self.responses[0]:
                    self.reordered += 1
        drive["m_host_bvalid"].set(int(self.presented is not None))
        drive["m_host_bid"].set(self.presented[1] if self.presented else 0)
        drive["m_host_bresp"].set(0)


class Env:
    """Drivers, host memory, packet buffer model and ring checks."""

    def __init__(self, dut, seed, ring_sizes, backpressure=0.0, b_delay=0.0, frame_gap=0.0,
                 reorder_latency=0):
        self.dut = dut
        self.read = Readers(dut)
        self.drive = Writers(dut)
        self.rng = random.Random(seed)
        self.ring_sizes = ring_sizes
        self.backpressure = backpressure
        self.frame_gap = frame_gap
        self.cycle = 0
        self.host = None
        if reorder_latency:
            self.host = ReorderHost(dut, random.Random(seed + 4), backpressure, reorder_latency)
            self.ram = self.host
            self.reset_model()
            return
        self.ram = ErrorRam(AxiWriteBus.from_prefix(dut, "m_host"), dut.clk, dut.rst_n,
                            reset_active_level=False, size=MEMORY_BYTES)
        self.ram.log.setLevel(logging.ERROR)
        if backpressure:
            self.ram.aw_channel.set_pause_generator(pause_pattern(random.Random(seed + 1), backpressure))
            self.ram.w_channel.set_pause_generator(pause_pattern(random.Random(seed + 2), backpressure))
        if b_delay:
            self.ram.b_channel.set_pause_generator(pause_pattern(random.Random(seed + 3), b_delay))
        self.reset_model()

    # -------------------------------------------------------------------------
    # Model state
    # -------------------------------------------------------------------------

    def reset_model(self):
        self.rings = []
        for index in range(RINGS):
            base = RING_ORIGIN + index * RING_REGION + 0x3000
            ring = RingModel(index, base, self.ring_sizes[index])
            ring.image = bytearray(self.rng.getrandbits(8) | 1 for _ in range(ring.size))
            self.ram.write(base, bytes(ring.image))
            self.rings.append(ring)
        self.pending_heads = {}
        self.drain_delay = [(0, 20)] * RINGS
        self.frames = {}
        self.owner = {}
        self.next_id = 0
        self.free_handles = list(range(CELLS))
        self.rng.shuffle(self.free_handles)
        self.handle_fate = {}
        self.read_queue = []
        self.read_limit = None
        self.read_beats = []
        self.data_valid = False
        self.deliveries = []
        self.delivery_valid = False
        self.decision = None
        self.exports = []
        self.completions = []
        self.completion_valid = False
        self.completion_sent = []
        self.completion_latency = []
        self.claim_channel = None
        self.reserve_rate = 0.0
        self.issuers = ISSUERS
        self.need_rate = 0.8
        self.hold_cycles = (2, 60)
        self.claim_channels = list(range(CHANNELS))
        self.ops = []
        self.ready_predicted = None
        self.reserved = 0
        self.reserve_takes = 0
        self.reserve_waits = 0
        self.return_next = False
        self.returns = 0
        self.claim_grants = 0
        self.claim_refusals = 0
        self.waits_with_room = 0
        self.counters = [0] * 64
        self.expected_counters = [0] * 64
        self.accepted = 0
        self.grants_missed = 0
        self.b_errors = 0
        self.write_beats = 0
        self.completion_stalls = 0
        self.bursts = 0
        self.tails = [0] * RINGS
        self.tails_seen = None
        self.size_override = {}
        self.restart_pulse = set()

    # -------------------------------------------------------------------------
    # Ring settings
    # -------------------------------------------------------------------------

    def drive_config(self):
        value = 0
        for ring in self.rings:
            size_log2 = self.size_override.get(ring.index, ring.size_register())
            field = pack([(ring.base_register(), 64), (size_log2, 5), (ring.head, 32), (int(ring.enable), 1),
                          (int(ring.index in self.restart_pulse), 1)])
            ring.drive_enable(self.cycle)
            value |= field << (RING_CONFIG_W * ring.index)
        self.drive["csr_ring_config"].set(value)

    def enable_rings(self, rings):
        for index in rings:
            self.rings[index].enable = True
        self.drive_config()

    def disable_rings(self, rings):
        for index in rings:
            self.rings[index].enable = False
        self.drive_config()

    def restart_rings(self, rings):
        """A BASE or SIZE write to each ring, seen by nfm_out as a restart pulse of one cycle."""
        for index in rings:
            self.rings[index].mark(self.cycle)
            self.restart_pulse.add(index)
        self.drive_config()

    def move_ring(self, index, base=None, size_log2=None):
        """New BASE or SIZE for a disabled ring, in force from its restart."""
        ring = self.rings[index]
        if base is not None:
            ring.next_base = base
        if size_log2 is not None:
            ring.next_size_log2 = size_log2
        self.restart_rings([index])

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------

    def new_delivery(self, channel, kind=None, frame_len=None, trim=None):
        if not self.free_handles:
            return None
        handle = self.free_handles.pop()
        if kind is None:
            kind = self.rng.choice([ACT_WHOLE, ACT_WHOLE, ACT_TRIM, ACT_HEADER])
        if frame_len is None:
            frame_len = self.rng.choice([60, 61, 64, 65, 100, 128, 129, 200, 255, 256, 300,
                                         self.rng.randint(60, 1518)])
        if trim is None:
            trim = self.rng.choice([0, 1, 16, 47, 48, 64, 65, 96, 128, 5000, self.rng.randint(0, 1600)])
        frame = bytes(self.rng.getrandbits(8) for _ in range(frame_len))
        self.frames[handle] = frame
        self.next_id += 1
        self.owner[handle] = self.next_id
        return {"id": self.next_id,
            "kind": kind, "channel": channel, "trim": trim, "handle": handle,
            "frame_len": frame_len, "rx_port": self.rng.getrandbits(1),
            "timestamp": self.rng.getrandbits(64), "match": self.rng.randint(0, 2),
            "phdr": self.rng.getrandbits(384),
        }

    def offer(self, delivery):
        if delivery is not None:
            self.deliveries.append(delivery)

    def offer_completion(self):
        self.completions.append({"tag": self.rng.getrandbits(32), "status": self.rng.randint(0, 7),
                                 "info": self.rng.getrandbits(64)})

    def drive_delivery(self):
        drive = self.drive
        if not self.delivery_valid and self.deliveries and self.rng.random() >= self.frame_gap:
            delivery = self.deliveries[0]
            drive["exact_out_delivery"].set(pack([
                (delivery["kind"], 3), (delivery["channel"], 4), (delivery["trim"], 14),
                (delivery["handle"], 11), (delivery["frame_len"], 14), (delivery["rx_port"], 1),
                (delivery["timestamp"], 64), (delivery["match"], 2), (delivery["phdr"], 384)]))
            self.delivery_valid = True
        drive["exact_out_delivery_valid"].set(int(self.delivery_valid))

    def drive_completion(self):
        drive = self.drive
        if not self.completion_valid and self.completions:
            completion = self.completions[0]
            drive["cmd_out_completion"].set(pack([(completion["tag"], 32),
                                                  (completion["status"], 8),
                                                  (completion["info"], 64)]))
            self.completion_valid = True
        drive["cmd_out_completion_valid"].set(int(self.completion_valid))

    def drive_reservations(self):
        """The export issuers take reservations while nfm_out offers them, and each reserved
        operation reaches the claim stage after a random trip through the record path."""
        drive = self.drive
        ready = self.reserve_ready()
        for issuer, port in zip(ISSUERS, RESERVE):
            take = 0
            if issuer not in self.issuers:
                drive[port].set(0)
                continue
            if self.reserve_rate and self.rng.random() < self.reserve_rate:
                if ready:
                    take = 1
                    low, high = self.hold_cycles
                    self.ops.append({"due": self.cycle + self.rng.randint(low, high),
                                     "need": self.rng.random() < self.need_rate,
                                     "channel": self.rng.choice(self.claim_channels)})
                    self.reserved += 1
                    self.reserve_takes += 1
                elif self.cycle > self.ports_open + 2:
                    self.reserve_waits += 1
                    if self.room() >= RESERVE_ISSUERS + 3:
                        self.waits_with_room += 1
            drive[port].set(take)

    def reserve_ready(self):
        """Values read here are those of the cycle that just ended, so the registered ready
        of the coming cycle is taken from its input, and checked against the port later."""
        read = self.read
        open_next = ENTRY_DEPTH - read["taken_next"]()
        ready = read["port_enable_q"]() and open_next >= RESERVE_ISSUERS
        self.ready_predicted = ready
        return ready

    def room(self):
        """Queue entries free for certain: entries not yet past their tail, deliveries and
        exports on their way, and reservations all count as taken."""
        queued = sum(len(ring.expected) for ring in self.rings[:CHANNELS])
        queued += len(self.exports) + int(self.decision is not None) + int(self.delivery_valid)
        return ENTRY_DEPTH - queued - self.reserved

    def drive_claim_and_export(self):
        drive = self.drive
        # One reserved operation a cycle reaches the claim stage. One that needs no export,
        # or whose claim is refused, returns its reservation in the next cycle.
        drive["exec_out_reserve_return"].set(int(self.return_next))
        if self.return_next:
            self.reserved -= 1
            self.returns += 1
        self.return_next = False
        self.claim_channel = None
        due = [op for op in self.ops if op["due"] <= self.cycle]
        if due:
            op = due[0]
            self.ops.remove(op)
            if op["need"]:
                self.claim_channel = op["channel"]
            else:
                self.return_next = True
        drive["exec_out_claim_valid"].set(int(self.claim_channel is not None))
        drive["exec_out_claim_channel"].set(self.claim_channel or 0)
        self.export_now = None
        due = [export for export in self.exports if export["due"] <= self.cycle]
        if due:
            self.export_now = due[0]
            self.exports.remove(due[0])
            export = self.export_now
            drive["exec_out_export"].set(pack([(export["record"], 20), (export["channel"], 4),
                                               (export["reason"], 8), (export["timestamp"], 64),
                                               (export["image"], 512)]))
        drive["exec_out_export_valid"].set(int(self.export_now is not None))
        if self.export_now is not None:
            self.reserved -= 1

    # -------------------------------------------------------------------------
    # Packet buffer read port model
    # -------------------------------------------------------------------------

    def drive_pbuf(self):
        drive = self.drive
        # Long stalls now and then, so that the read and free queues fill
        stalled = self.backpressure and self.cycle % 300 < 40
        # Like nfm_pbuf, a limited model takes no read while earlier frames are still unsent
        read_room = self.read_limit is None or len(self.read_queue) < self.read_limit
        drive["out_pbuf_read_ready"].set(int(read_room and not stalled and self.rng.random() >= self.backpressure))
        drive["out_pbuf_free_ready"].set(int(not stalled and self.rng.random() >= self.backpressure))
        if not self.data_valid and self.read_beats and self.read_beats[0][0] <= self.cycle:
            if self.rng.random() >= self.backpressure:
                _, data, keep, last = self.read_beats[0]
                drive["pbuf_out_data_data"].set(data)
                drive["pbuf_out_data_keep"].set(keep)
                drive["pbuf_out_data_last"].set(last)
                self.data_valid = True
        drive["pbuf_out_data_valid"].set(int(self.data_valid))

    def queue_read(self, handle, count):
        frame = self.frames.get(handle)
        assert frame is not None, f"read of unknown handle {handle}"
        owner = self.owner[handle]
        assert owner not in self.handle_fate, f"handle {handle} used twice"
        self.handle_fate[owner] = ("read", count)
        start = max(self.cycle + 3, self.read_beats[-1][0] if self.read_beats else 0)
        beats = (count + BEAT_BYTES - 1) // BEAT_BYTES
        for beat in range(beats):
            chunk = frame[beat * BEAT_BYTES:min(count, (beat + 1) * BEAT_BYTES)]
            junk = bytes(self.rng.getrandbits(8) for _ in range(BEAT_BYTES - len(chunk)))
            data = int.from_bytes(chunk + junk, "little")
            keep = (1 << len(chunk)) - 1
            self.read_beats.append((start, data, keep, int(beat == beats - 1)))
        self.read_queue.append(handle)

    def release_handle(self, handle):
        del self.frames[handle]
        del self.owner[handle]
        self.free_handles.insert(0, handle)

    # -------------------------------------------------------------------------
    # Ring checks
    # -------------------------------------------------------------------------

    def read_ring(self, ring, start, length):
        offset = start * UNIT_BYTES
        first = min(length, ring.size - offset)
        data = self.ram.read(ring.base + offset, first)
        if first < length:
            data += self.ram.read(ring.base, length - first)
        return data

    def tail_moved(self, ring, new_tail):
        walk = ring.tail
        moved = ring.distance(ring.tail, new_tail)
        covered = 0
        while covered < moved:
            assert ring.expected, f"ring {ring.index}: tail {new_tail} passes every accepted entry"
            start, data = ring.expected.pop(0)
            assert start == walk, f"ring {ring.index}: entry at {start}, walk at {walk}"
            written = self.read_ring(ring, start, len(data))
            assert written == data, (f"ring {ring.index}: entry at unit {start} differs\n"
                                     f" got  {written.hex()}\n want {data.hex()}")
            if ring.index == COMPLETION_RING:
                accepted = self.completion_sent.pop(0)
                self.completion_latency.append(self.cycle - accepted)
            covered += len(data) // UNIT_BYTES
            walk = (walk + len(data) // UNIT_BYTES) % ring.units
        assert covered == moved, f"ring {ring.index}: tail {new_tail} inside an entry"
        ring.tail = new_tail
        low, high = self.drain_delay[ring.index]
        self.pending_heads[ring.index] = (self.cycle + self.rng.randint(low, high), new_tail)

    def drive_heads(self):
        changed = False
        for index, (due, value) in list(self.pending_heads.items()):
            if due <= self.cycle:
                self.rings[index].set_head(self.cycle, value)
                del self.pending_heads[index]
                changed = True
        if changed:
            self.drive_config()

    # -------------------------------------------------------------------------
    # One cycle of monitoring, model update and driving
    # -------------------------------------------------------------------------

    def observe(self):
        read = self.read
        cycle = self.cycle - 1
        if self.host is not None:
            self.host.observe(cycle)

        # Registered reservation ready, as predicted when the cycle was driven
        if self.ready_predicted is not None:
            for name, issuer in zip(RESERVE_READY, ISSUERS):
                seen = read[name]()
                assert seen == self.ready_predicted, f"{issuer} reservation ready {seen}"

        # Tails first, because a restart in this cycle needs the tail of this cycle
        self.observe_tails(cycle)
        for ring in self.rings:
            if ring.try_restart(cycle) is not None and ring.image is None:
                ring.image = bytearray(self.ram.read(ring.base, ring.size))
            ring.track_size(self.size_override.get(ring.index, ring.size_register()))

        # Delivery port accepted last cycle is decided in this one
        decided = self.decision
        self.decision = None
        if decided is not None:
            self.decide(decided, cycle)

        # Claims see the space a delivery of the same cycle leaves
        claim_valid = read["exec_out_claim_valid"]()
        if claim_valid:
            self.check_claim(read["exec_out_claim_channel"](),
                             read["out_exec_claim_grant"](), cycle)
        else:
            assert read["out_exec_claim_grant"]() == 0, "grant without claim"

        # Completions
        if self.completion_valid:
            completion_ready = read["cmd_out_completion_ready"]()
            if not completion_ready:
                ring = self.rings[COMPLETION_RING]
                if ring.open(cycle) and ring.free_units(cycle) < 1:
                    self.completion_stalls += 1
            else:
                ring = self.rings[COMPLETION_RING]
                assert ring.open(cycle) and ring.free_units(cycle) >= 1, \
                    "completion accepted into a full ring"
                ring.reserve += 1
                completion = self.completions.pop(0)
                ring.place(completion_entry(completion))
                self.completion_sent.append(cycle)
                self.completion_valid = False

        # Exports arriving last cycle take their place in this one
        delivery_ready = read["exact_out_delivery_ready"]()
        if read["exec_out_export_valid"]():
            assert delivery_ready == 0, "delivery accepted beside an export"
            export = self.last_export
            ring = self.rings[export["channel"]]
            ring.credits -= 1
            ring.place(export_entry(export))

        # Delivery port
        if self.delivery_valid and delivery_ready:
            self.decision = self.deliveries.pop(0)
            self.delivery_valid = False
            self.accepted += 1

        # Packet buffer ports
        if read["out_pbuf_read_valid"]() and read["out_pbuf_read_ready"]():
            handle = read["out_pbuf_read_handle"]()
            self.queue_read(handle, read["out_pbuf_read_byte_count"]())
        if self.data_valid and read["pbuf_out_data_ready"]():
            _, _, _, last = self.read_beats.pop(0)
            self.data_valid = False
            if last:
                self.release_handle(self.read_queue.pop(0))
        if read["out_pbuf_free_valid"]() and read["out_pbuf_free_ready"]():
            handle = read["out_pbuf_free_handle"]()
            assert handle in self.frames, f"free of unknown handle {handle}"
            owner = self.owner[handle]
            assert owner not in self.handle_fate, f"handle {handle} used twice"
            self.handle_fate[owner] = ("free", 0)
            self.release_handle(handle)

        # Host bus rules
        if read["m_host_awvalid"]() and read["m_host_awready"]():
            self.check_burst(read["m_host_awid"](), read["m_host_awaddr"](),
                             read["m_host_awlen"](), read["m_host_awsize"](),
                             read["m_host_awburst"]())
        if read["m_host_wvalid"]() and read["m_host_wready"]():
            self.write_beats += 1
        if read["m_host_bvalid"]() and read["m_host_bready"]() and read["m_host_bresp"]():
            self.b_errors += 1

    def observe_tails(self, cycle):
        read = self.read
        increments = read["out_csr_counter_inc"]()
        while increments:
            low = increments & -increments
            self.counters[low.bit_length() - 1] += 1
            increments ^= low
        tails = read["out_csr_ring_tail"]()
        irq = read["out_csr_ring_irq"]()
        for ring in self.rings:
            if ring.mark_to == cycle - 1:
                # Restarted in the cycle before, with no interrupt
                tail = (tails >> (32 * ring.index)) & 0xFFFFFFFF
                assert tail == ring.tail, f"ring {ring.index}: restarted to {tail}, model {ring.tail}"
                assert not (irq >> ring.index) & 1, f"ring {ring.index}: interrupt on restart"
                self.tails[ring.index] = tail
        # With no interrupt and the tails of the last cycle, no ring has moved
        if not irq and tails == self.tails_seen:
            return
        for ring in self.rings:
            tail = (tails >> (32 * ring.index)) & 0xFFFFFFFF
            moved = tail != self.tails[ring.index]
            pulse = bool((irq >> ring.index) & 1)
            assert pulse == moved, (f"ring {ring.index}: tail {self.tails[ring.index]} to {tail}, "
                                    f"interrupt {int(pulse)}")
            if moved:
                self.tails[ring.index] = tail
                self.tail_moved(ring, tail)
        self.tails_seen = tails

    def decide(self, delivery, cycle):
        ring = self.rings[delivery["channel"]]
        count = delivery_payload_bytes(delivery)
        entry = delivery_entry(delivery, self.frames[delivery["handle"]])
        units = len(entry) // UNIT_BYTES
        if ring.open(cycle) and ring.free_units(cycle) >= units:
            ring.reserve += units
            ring.place(entry)
            self.expected_counters[CNT_DELIVERED + ring.index] += 1
            reads = delivery["kind"] != ACT_HEADER and count > 0
            self.expect_fate(delivery["id"], ("read", count) if reads else ("free", 0))
        else:
            self.expected_counters[CNT_RING_FULL + ring.index] += 1
            self.expect_fate(delivery["id"], ("free", 0))

    def expect_fate(self, owner, fate):
        self.fates_expected[owner] = fate

    def check_claim(self, channel, granted, cycle):
        ring = self.rings[channel]
        space = ring.open(cycle) and ring.free_units(cycle) >= EXPORT_UNITS
        if granted:
            assert space, f"channel {channel}: grant without space"
            ring.reserve += EXPORT_UNITS
            ring.credits += 1
            self.claim_grants += 1
            # The entry follows its grant in the next cycle, as nfm_exec sends it
            self.exports.append({
                "due": self.cycle, "channel": channel,
                "record": self.rng.getrandbits(20), "reason": self.rng.randint(0, 3),
                "timestamp": self.rng.getrandbits(64), "image": self.rng.getrandbits(512)})
            return
        self.claim_refusals += 1
        self.return_next = True
        if space:
            self.grants_missed += 1
            self.dut._log.info("missed grant cycle %d ch %d free %d dbg %s", cycle, channel,
                               ring.free_units(cycle), self.debug())

    def check_burst(self, awid, address, length, size, burst):
        self.bursts += 1
        assert size == 6 and burst == 1, "burst size or type"
        assert length < 16, "burst over 16 beats"
        assert address % BEAT_BYTES == 0, "unaligned burst"
        assert (address & 0xFFF) + (length + 1) * BEAT_BYTES <= 0x1000, "burst crosses 4 KB"
        ring = self.rings[awid]
        assert ring.base <= address and address + (length + 1) * BEAT_BYTES <= ring.base + ring.size, \
            f"burst of ring {awid} outside it"

    async def run(self, cycles, offer=None, watchdog=None):
        """Run for a number of cycles, calling offer(env) before driving each one."""
        end = self.cycle + cycles
        while self.cycle < end:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.observe()
            if offer is not None:
                offer(self)
            self.drive_cycle()

    def drive_cycle(self):
        if self.restart_pulse:
            self.restart_pulse = set()
            self.drive_config()
        if self.host is not None:
            self.host.drive_cycle(self.cycle)
        self.drive_heads()
        self.drive_delivery()
        self.drive_completion()
        self.drive_reservations()
        self.drive_claim_and_export()
        self.last_export = self.export_now
        self.drive_pbuf()

    async def drain(self, limit):
        """Stop offering and wait until every accepted entry is committed."""
        start = self.cycle
        self.reserve_rate = 0.0
        while True:
            busy = (self.deliveries or self.delivery_valid or self.decision or self.exports
                    or self.ops or self.return_next or self.claim_channel is not None
                    or self.completions or self.completion_valid
                    or any(ring.expected or ring.credits for ring in self.rings))
            if not busy:
                break
            assert self.cycle - start < limit, "watchdog: entries not committed: " + self.state()
            await self.run(1)
        await self.run(20)

    def state(self):
        rings = [(r.index, r.tail, r.alloc, len(r.expected), r.credits, r.expected[0][0] if r.expected else None)
                 for r in self.rings if r.expected or r.credits]
        return (f"deliveries {len(self.deliveries)} valid {self.delivery_valid} exports {len(self.exports)} "
                f"completions {len(self.completions)} reads {len(self.read_queue)} beats {len(self.read_beats)} "
                f"rings (index, tail, alloc, entries, credits, first) {rings} " + self.debug())

    def debug(self):
        d = self.dut
        names = ["u_burst.outstanding_q", "u_burst.released_q", "u_burst.write_count", "u_burst.burst_count",
                 "m_host_awvalid", "m_host_wvalid", "m_host_awready", "m_host_wready", "m_host_bvalid",
                 "u_burst.response_seq_q", "u_burst.issue_seq_q", "u_burst.checkpoint_count_q",
                 "u_writer.fill_q", "u_writer.written_q", "pending_q", "slots_q", "open_slots",
                 "u_burst.tail_q",
                 "free_q", "unit_mask_q", "u_writer.pos_q"]
        out = [f"counters {[(i, c) for i, c in enumerate(self.counters) if c]}"]

        for name in names:
            handle = d
            for part in name.split("."):
                handle = getattr(handle, part)
            out.append(f"{name}={int(handle.value):x}")
        return " ".join(out)

    async def quiesce(self):
        """Disable every ring, restart it at a new head and enable it again. A ring that
        still held entries or credits would not restart."""
        enabled = [ring.index for ring in self.rings if ring.enable]
        self.disable_rings(range(RINGS))
        await self.run(5)
        for ring in self.rings:
            ring.set_head(self.cycle, self.rng.randrange(ring.units))
        self.pending_heads = {}
        self.restart_rings(range(RINGS))
        await self.run(5)
        self.enable_rings(range(RINGS))
        await self.run(10)
        for ring in self.rings:
            assert ring.mark_to is not None, f"ring {ring.index}: no restart, entries or credits held"
            assert self.tails[ring.index] == ring.head, f"ring {ring.index}: tail not at the new head"
        self.disable_rings(set(range(RINGS)) - set(enabled))

    def check_final(self):
        for index in range(64):
            if index in (CNT_HOST_ERROR,):
                continue
            assert self.counters[index] == self.expected_counters[index], \
                f"counter {index}: {self.counters[index]} != {self.expected_counters[index]}"
        assert self.counters[CNT_HOST_ERROR] == self.b_errors, "host error count"
        assert self.handle_fate == self.fates_expected, "frame reads and frees"
        for ring in self.rings:
            image = self.ram.read(ring.base, ring.size)
            assert image == bytes(ring.image), f"ring {ring.index}: memory differs from the model"
        assert self.grants_missed == 0, f"{self.grants_missed} claims refused with space"
        assert self.waits_with_room == 0, f"{self.waits_with_room} reservations waited with room"
        assert self.reserved == 0, f"model holds {self.reserved} reservations"
        self.check_design_reservations()

    def check_design_reservations(self):
        dut = self.dut
        assert int(dut.open_slots.value) == int(dut.slots_q.value), \
            f"design holds {int(dut.slots_q.value) - int(dut.open_slots.value)} reservations"


# =============================================================================
# Setup
# =============================================================================

async def start(dut, seed, ring_sizes=None, backpressure=0.0, b_delay=0.0, frame_gap=0.0,
                reorder_latency=0, env_class=None):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    env_class = env_class or Env
    env = env_class(dut, seed, ring_sizes or [14] * RINGS, backpressure, b_delay, frame_gap,
                    reorder_latency)
    # Every write of these ports goes through the writers of the environment
    for name in ("exact_out_delivery_valid", "exec_out_claim_valid", "exec_out_export_valid",
                 "export_out_reserve", "cmd_out_reserve", "exec_out_reserve_return",
                 "cmd_out_completion_valid", "pbuf_out_data_valid", "out_pbuf_read_ready",
                 "out_pbuf_free_ready", "exact_out_delivery", "exec_out_claim_channel",
                 "exec_out_export", "cmd_out_completion", "pbuf_out_data_data", "pbuf_out_data_keep",
                 "pbuf_out_data_last", "csr_ring_config"):
        env.drive[name].set(0)
    if reorder_latency:
        env.host.port_write["m_host_awready"].set(0)
        env.host.port_write["m_host_wready"].set(0)
        env.host.port_write["m_host_bvalid"].set(0)
    env.fates_expected = {}
    env.last_export = None
    env.drive_config()
    for _ in range(5):
        await RisingEdge(dut.clk)
    check_idle_in_reset(dut)
    dut.rst_n.value = 1
    env.ports_open = env.cycle + PORTS_OPEN_CYCLES
    return env


def check_idle_in_reset(dut):
    for name in ("m_host_awvalid", "m_host_wvalid", "m_host_bready", "exact_out_delivery_ready",
                 "cmd_out_completion_ready", "out_export_reserve_ready", "out_cmd_reserve_ready",
                 "out_exec_claim_grant",
                 "out_pbuf_read_valid",
                 "out_pbuf_free_valid", "pbuf_out_data_ready"):
        assert int(getattr(dut, name).value) == 0, f"{name} active in reset"


def offer_random(channels, rate, completion_rate=0.0):
    def offer(env):
        if env.rng.random() < rate and len(env.deliveries) < 4:
            env.offer(env.new_delivery(env.rng.choice(channels)))
        if env.rng.random() < completion_rate and len(env.completions) < 4:
            env.offer_completion()
    return offer


def offer_paced(channels, rate, frame_len, completion_every=0):
    """Deliveries at a fixed rate per cycle, queued when the port holds them back."""
    state = {"credit": 0.0, "next": 0}

    def offer(env):
        state["credit"] += rate
        if state["credit"] >= 1.0:
            state["credit"] -= 1.0
            channel = channels[state["next"] % len(channels)]
            state["next"] += 1
            env.offer(env.new_delivery(channel, kind=ACT_WHOLE, frame_len=frame_len))
        if completion_every and env.cycle % completion_every == 0:
            env.offer_completion()
    return offer


# =============================================================================
# Tests
# =============================================================================

# These tests read the reservation count registers, so they run on the RTL
# only. test_nfm_out_ports.py holds the port-only tests that also run on a
# netlist.

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_entry_types(dut):
    """Every entry type on several rings under random backpressure."""
    env = await start(dut, 1, backpressure=0.3, b_delay=0.5, frame_gap=0.3)
    env.enable_rings(list(range(CHANNELS - 1)) + [COMPLETION_RING])
    env.reserve_rate = 0.05
    cycles = 6000 if LONG else 2500
    await env.run(cycles, offer_random(list(range(CHANNELS)), 0.4, 0.05))
    await env.drain(20000)
    env.check_final()
    await env.quiesce()
    kinds = {d for d in env.fates_expected.values()}
    assert ("free", 0) in kinds and any(k == "read" for k, _ in kinds)
    assert env.expected_counters[CNT_RING_FULL + CHANNELS - 1] > 0, "disabled ring took no drop"
    dut._log.info("accepted %d deliveries, %d completions", env.accepted, len(env.completion_latency))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ring_fill_and_wrap(dut):
    """Small rings fill, drop, wrap and drain as software advances the head."""
    env = await start(dut, 2, ring_sizes=[12] * RINGS, backpressure=0.2, b_delay=0.3)
    env.enable_rings([0, 1, 2, 3, COMPLETION_RING])
    env.drain_delay = [(100, 600)] * RINGS
    env.reserve_rate = 0.02
    cycles = 8000 if LONG else 3000
    await env.run(cycles, offer_random([0, 1, 2, 3], 0.5, 0.2))
    await env.drain(40000)
    env.check_final()
    await env.quiesce()
    drops = sum(env.expected_counters[CNT_RING_FULL + c] for c in range(4))
    wraps = [ring.placed_units // ring.units for ring in env.rings[:4]]
    splits = [ring.split_entries for ring in env.rings[:4]]
    dut._log.info("drops %d, delivered %d, wraps %s, entries split at the ring end %s", drops,
                  sum(env.expected_counters[CNT_DELIVERED + c] for c in range(4)), wraps, splits)
    assert drops > 0, "rings never filled"
    assert min(wraps) >= 2 and min(splits) >= 1, "rings did not wrap"
    assert env.completion_stalls > 0, "completion ring never filled"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_claims_race_deliveries(dut):
    """Export claims on the channels that deliveries are filling."""
    env = await start(dut, 3, ring_sizes=[12] * RINGS, backpressure=0.1, b_delay=0.2)
    env.enable_rings([0, 1, 2, COMPLETION_RING])
    env.drain_delay = [(50, 400)] * RINGS
    env.reserve_rate = 0.3

    def offer(env):
        if env.rng.random() < 0.5 and len(env.deliveries) < 4:
            env.offer(env.new_delivery(env.rng.choice([0, 1, 2]), kind=ACT_HEADER))
    cycles = 6000 if LONG else 2500
    await env.run(cycles, offer)
    await env.drain(40000)
    env.check_final()
    await env.quiesce()
    assert sum(env.expected_counters[CNT_RING_FULL + c] for c in range(3)) > 0, "no ring filled"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reserve_waits_for_queue(dut):
    """Issuers wait at their issue point while the entry queue is full, and no reserved
    claim on a ring with room is refused."""
    env = await start(dut, 17, ring_sizes=[16] * RINGS, reorder_latency=8)
    env.enable_rings(list(range(RINGS)))
    env.claim_channels = [0, 1]
    env.reserve_rate = 0.2
    offer = offer_paced([2, 3], 0.2, 60)
    await env.run(300, offer)
    assert env.reserve_waits == 0, "reservations waited before the queue filled"
    # The host takes no write for a while, so the packer stops and the queue fills.
    env.host.backpressure = 1.0
    await env.run(400, offer)
    waits = env.reserve_waits
    env.host.backpressure = 0.0
    await env.run(600, offer)
    await env.drain(20000)
    env.check_final()
    refused = sum(env.expected_counters[CNT_RING_FULL + c] for c in range(CHANNELS))
    dut._log.info("issuers waited %d cycles, %d reservations, %d grants, %d returns, "
                  "%d deliveries dropped", waits, env.reserve_takes, env.claim_grants, env.returns,
                  refused)
    assert waits > 0, "the entry queue never filled"
    assert refused == 0 and env.claim_refusals == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_export_slots_kept(dut):
    """Deliveries that fill the entry queue leave EXPORT_SLOTS open entries, of which one
    issuer reserves all but the last at once, and then waits."""
    env = await start(dut, 23, ring_sizes=[16] * RINGS, reorder_latency=8)
    env.enable_rings(list(range(RINGS)))
    env.claim_channels = [0]
    env.hold_cycles = (5000, 5000)
    await env.run(50)
    env.host.backpressure = 1.0
    offer = offer_paced([2, 3], 0.5, 200)
    await env.run(600, offer)
    assert env.delivery_valid and not int(dut.exact_out_delivery_ready.value), \
        "deliveries still taken with the host stopped"
    assert int(dut.open_slots.value) == EXPORT_SLOTS, f"open entries {int(dut.open_slots.value)}"

    # One issuer takes reservations until one open entry is left, as two may take at once
    env.reserve_rate = 1.0
    env.issuers = ("export",)
    await env.run(100, offer)
    dut._log.info("with the host stopped: %d reservations, %d cycles of wait",
                  env.reserve_takes, env.reserve_waits)
    assert env.reserve_takes == EXPORT_SLOTS - RESERVE_ISSUERS + 1, \
        f"{env.reserve_takes} reservations taken"
    assert env.reserve_waits > 0 and int(dut.open_slots.value) == RESERVE_ISSUERS - 1

    env.reserve_rate = 0.0
    for op in env.ops:
        op["due"] = env.cycle
    env.host.backpressure = 0.0
    await env.run(400, offer)
    await env.drain(20000)
    env.check_final()
    assert sum(env.expected_counters[CNT_RING_FULL + c] for c in range(CHANNELS)) == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reserve_pool_and_reset(dut):
    """With an empty queue one issuer reserves ENTRY_DEPTH - 1 entries and both together all
    of them. Returns free them again, and a reset while they are held frees every one."""
    env = await start(dut, 29, ring_sizes=[16] * RINGS, reorder_latency=8)
    env.enable_rings(list(range(RINGS)))
    env.hold_cycles = (100000, 100000)
    env.reserve_rate = 1.0
    env.issuers = ("cmd",)
    await env.run(ENTRY_DEPTH + 40)
    assert env.reserve_takes == ENTRY_DEPTH - 1, f"one issuer took {env.reserve_takes}"
    assert env.reserve_waits > 0

    # Three returns leave four entries open
    env.reserve_rate = 0.0
    for op in env.ops[:3]:
        op["due"], op["need"] = env.cycle, False
    await env.run(10)
    assert env.returns == 3
    env.reserve_rate = 1.0
    env.issuers = ISSUERS
    await env.run(40)
    # Four entries open, taken two a cycle down to none
    assert env.reserve_takes == ENTRY_DEPTH - 1 + 4, f"{env.reserve_takes} taken after returns"
    assert int(dut.open_slots.value) == 0 and int(dut.out_export_reserve_ready.value) == 0

    # Reset with every entry reserved
    dut.rst_n.value = 0
    for name in ("export_out_reserve", "cmd_out_reserve", "exec_out_reserve_return",
                 "exec_out_claim_valid", "exec_out_export_valid"):
        env.drive[name].set(0)
    for _ in range(3):
        await RisingEdge(dut.clk)
        check_idle_in_reset(dut)
    env.reset_model()
    env.fates_expected = {}
    env.last_export = None
    env.drive_config()
    dut.rst_n.value = 1
    env.ports_open = env.cycle + PORTS_OPEN_CYCLES
    env.enable_rings(list(range(RINGS)))
    env.hold_cycles = (5, 60)
    env.reserve_rate = 0.3
    await env.run(800, offer_random(list(range(CHANNELS)), 0.3))
    await env.drain(20000)
    env.check_final()
    assert env.claim_grants > 0 and env.returns > 0
    assert int(dut.open_slots.value) == ENTRY_DEPTH, f"open entries {int(dut.open_slots.value)} when idle"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reserved_claims_full_and_disabled(dut):
    """Reserved exports to a full ring and to a disabled ring are refused, return their
    reservation and free its entry, while those to a ring with room are granted."""
    env = await start(dut, 31, ring_sizes=[12] * RINGS, backpressure=0.1)
    env.enable_rings([0, 2, COMPLETION_RING])
    env.drain_delay = [(0, 10)] * RINGS
    env.drain_delay[0] = (10**9, 10**9)
    env.claim_channels = [0, 1, 2]
    env.need_rate = 1.0
    env.reserve_rate = 0.4
    await env.run(1500 if not LONG else 4000)
    await env.drain(20000)
    env.check_final()
    dut._log.info("%d grants, %d refused, %d returns", env.claim_grants, env.claim_refusals,
                  env.returns)
    assert env.claim_refusals > 0 and env.returns == env.claim_refusals
    assert env.rings[0].free_units(env.cycle) < EXPORT_UNITS, "ring 0 never filled"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_completion_latency(dut):
    """Completions between full-rate deliveries, with their latency in cycles."""
    env = await start(dut, 4, ring_sizes=[16] * RINGS)
    env.enable_rings(list(range(RINGS)))
    env.drain_delay = [(0, 10)] * RINGS
    cycles = 12000 if LONG else 3000
    offer = offer_paced(list(range(CHANNELS)), 0.52, 60, completion_every=37)

    def mixed(env):
        offer(env)
        if env.cycle % 101 == 0:
            env.offer(env.new_delivery(5, kind=ACT_WHOLE, frame_len=1500))
    await env.run(cycles, mixed)
    await env.drain(20000)
    env.check_final()
    await env.quiesce()
    worst = max(env.completion_latency)
    mean = sum(env.completion_latency) / len(env.completion_latency)
    dut._log.info("completion latency: %d completions, mean %.1f, worst %d cycles",
                  len(env.completion_latency), mean, worst)
    assert worst <= 64, f"completion took {worst} cycles"


async def rate_test(dut, seed, frame_len, rate, beat_budget):
    env = await start(dut, seed, ring_sizes=[16] * RINGS)
    env.enable_rings(list(range(RINGS)))
    env.drain_delay = [(0, 10)] * RINGS
    cycles = 20000 if LONG else 4000
    offer = offer_paced(list(range(CHANNELS)), rate, frame_len)
    await env.run(200, offer)
    first_cycle, first_accepted = env.cycle, env.accepted
    first_beats, first_bursts = env.write_beats, env.bursts
    await env.run(cycles, offer)
    achieved = (env.accepted - first_accepted) / (env.cycle - first_cycle)
    beat_rate = (env.write_beats - first_beats) / (env.cycle - first_cycle)
    burst_length = (env.write_beats - first_beats) / max(1, env.bursts - first_bursts)
    backlog = len(env.deliveries)
    await env.drain(20000)
    env.check_final()
    await env.quiesce()
    drops = sum(env.expected_counters[CNT_RING_FULL + c] for c in range(CHANNELS))
    dut._log.info("%d-byte frames: offered %.4f, accepted %.4f per cycle, backlog %d, drops %d, "
                  "host beats %.3f per cycle, %.2f beats per burst",
                  frame_len, rate, achieved, backlog, drops, beat_rate, burst_length)
    assert drops == 0
    assert backlog <= 8 and achieved >= rate - 0.005, f"rate {achieved:.4f} below {rate}"
    assert beat_rate <= beat_budget, f"host beats {beat_rate:.3f} per cycle, entries not merged"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_rate_60_byte(dut):
    """Whole delivery of 60-byte frames at 0.52 per cycle over 16 rings."""
    await rate_test(dut, 5, 60, 0.5176, 0.66)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_rate_65_byte(dut):
    """Whole delivery of 65-byte frames at line rate for 69-byte wire frames."""
    await rate_test(dut, 6, 65, 0.4885, 0.745)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_jumbo_frames(dut):
    """Frames up to 16383 bytes split into 16-beat bursts, with completions between them."""
    env = await start(dut, 11, ring_sizes=[16] * RINGS, backpressure=0.1, b_delay=0.2)
    env.enable_rings([0, 1, 2, COMPLETION_RING])
    env.drain_delay = [(0, 50)] * RINGS

    def offer(env):
        if env.rng.random() < 0.02 and len(env.deliveries) < 2:
            length = env.rng.choice([9000, 16383, 4096, 4097, env.rng.randint(1519, 16383)])
            env.offer(env.new_delivery(env.rng.choice([0, 1]), kind=ACT_WHOLE, frame_len=length))
        if env.rng.random() < 0.01 and len(env.deliveries) < 2:
            env.offer(env.new_delivery(2, kind=ACT_TRIM, frame_len=16383, trim=env.rng.randint(1, 16383)))
        if env.rng.random() < 0.02 and len(env.completions) < 2:
            env.offer_completion()
    await env.run(5000 if LONG else 2000, offer)
    await env.drain(40000)
    env.check_final()
    await env.quiesce()
    worst = max(env.completion_latency)
    dut._log.info("jumbo: %d deliveries, %d bursts, completion latency worst %d cycles",
                  env.accepted, env.bursts, worst)
    assert env.accepted >= 20 and worst <= 64


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ring_disable_and_move(dut):
    """A ring disabled under traffic drops, drains and keeps its tail through a HEAD write,
    then restarts at its new head after a BASE write and the enable."""
    env = await start(dut, 9, ring_sizes=[13] * RINGS, backpressure=0.2, b_delay=0.3)
    env.enable_rings([0, 1, COMPLETION_RING])
    env.reserve_rate = 0.05
    offer = offer_random([0, 1], 0.5)
    for restart in range(3):
        await env.run(600, offer)
        ring = env.rings[1]
        env.disable_rings([1])
        dropped = env.expected_counters[CNT_RING_FULL + 1]
        await env.run(400, offer)
        assert env.expected_counters[CNT_RING_FULL + 1] > dropped, "disabled ring took no drop"
        assert not ring.expected and not ring.credits, "disabled ring did not drain"
        kept = env.tails[1]
        assert kept == ring.alloc, f"disabled ring: tail {kept}, last entry ends at {ring.alloc}"
        new_head = env.rng.randrange(ring.units)
        ring.set_head(env.cycle, new_head)
        env.pending_heads.pop(1, None)
        env.drive_config()
        await env.run(10, offer)
        assert env.tails[1] == kept, "HEAD write moved the tail of the disabled ring"
        env.restart_rings([1])
        await env.run(5, offer)
        env.enable_rings([1])
        await env.run(10, offer)
        assert ring.restarts == restart + 1, f"ring 1: {ring.restarts} restarts"
    await env.run(600, offer)
    await env.drain(20000)
    env.check_final()
    await env.quiesce()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_responses_out_of_order(dut):
    """B responses reordered across rings with long random latency."""
    env = await start(dut, 10, ring_sizes=[12] * RINGS, backpressure=0.2, reorder_latency=150)
    env.enable_rings(list(range(RINGS)))
    env.drain_delay = [(0, 100)] * RINGS
    env.reserve_rate = 0.05
    cycles = 8000 if LONG else 3000
    await env.run(cycles, offer_random(list(range(CHANNELS)), 0.5, 0.05))
    await env.drain(20000)
    env.check_final()
    await env.quiesce()
    dut._log.info("responses out of order: %d", env.host.reordered)
    assert env.host.reordered > 100


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Reset during traffic, then a delivery in the first cycle after reset."""
    env = await start(dut, 7, backpressure=0.2, b_delay=0.3)
    env.enable_rings([0, 1, 2, COMPLETION_RING])
    env.reserve_rate = 0.05
    await env.run(700, offer_random([0, 1, 2], 0.5, 0.05))
    dut.rst_n.value = 0
    for ring in env.rings:
        ring.enable = False
        ring.head = 0
    env.drive_config()
    for name in ("exact_out_delivery_valid", "exec_out_claim_valid", "exec_out_export_valid",
                 "export_out_reserve", "cmd_out_reserve", "exec_out_reserve_return",
                 "cmd_out_completion_valid", "pbuf_out_data_valid"):
        env.drive[name].set(0)
    for _ in range(4):
        await RisingEdge(dut.clk)
        check_idle_in_reset(dut)
    env.reset_model()
    env.fates_expected = {}
    env.last_export = None
    env.drive_config()
    await RisingEdge(dut.clk)
    env.enable_rings([0, 1, 2, COMPLETION_RING])
    env.offer(env.new_delivery(1, kind=ACT_WHOLE, frame_len=100))
    env.drive_delivery()
    dut.rst_n.value = 1
    env.ports_open = env.cycle + PORTS_OPEN_CYCLES
    env.reserve_rate = 0.05
    await env.run(1500, offer_random([0, 1, 2], 0.5, 0.05))
    await env.drain(20000)
    env.check_final()
    await env.quiesce()
    assert env.expected_counters[CNT_DELIVERED + 1] > 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_host_write_errors(dut):
    """Error responses are counted and the ring still advances."""
    env = await start(dut, 8, b_delay=0.2)
    env.enable_rings([0, 1, COMPLETION_RING])
    ring = env.rings[1]
    env.ram.error_window = (ring.base, ring.base + ring.size)
    await env.run(1500, offer_random([0], 0.3))
    env.ram.error_window = None
    await env.drain(20000)
    assert env.b_errors == 0
    env.ram.error_window = (ring.base, ring.base + ring.size)
    saved = bytes(ring.image)

    def offer(env):
        if env.rng.random() < 0.2 and len(env.deliveries) < 2:
            env.offer(env.new_delivery(1, kind=ACT_HEADER))
    # Writes to the error window are lost, so software sees the old bytes
    env.tail_moved = lambda ring_model, tail, env=env: skip_check(env, ring_model, tail)
    await env.run(600, offer)
    await env.drain(20000)
    ring.image = bytearray(saved)
    env.ram.error_window = None
    env.check_final()
    await env.quiesce()
    assert env.b_errors > 0 and env.counters[CNT_HOST_ERROR] == env.b_errors


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reserved_size_while_disabled(dut):
    """Disabled rings hold SIZE values above 24, drop their deliveries, then run at a legal size."""
    env = await start(dut, 12, ring_sizes=[12] * RINGS, backpressure=0.1, b_delay=0.2)
    reserved = {1: 25, 2: 28, 3: 31}
    env.size_override = dict(reserved)
    env.enable_rings([0, COMPLETION_RING])
    env.reserve_rate = 0.05
    env.claim_channels = [0, 1, 2, 3]
    offer = offer_random([0, 1, 2, 3], 0.5, 0.05)
    await env.run(1500, offer)
    for index in reserved:
        assert env.expected_counters[CNT_RING_FULL + index] > 0, f"ring {index} took no delivery"
        assert env.expected_counters[CNT_DELIVERED + index] == 0
        assert env.tails[index] == 0, f"ring {index}: tail moved while disabled"

    # Legal size first, enable afterwards
    env.size_override = {}
    env.restart_rings(list(reserved))
    await env.run(10, offer)
    env.enable_rings(list(reserved))
    await env.run(2500, offer)
    await env.drain(40000)
    env.check_final()
    await env.quiesce()
    for index in reserved:
        ring = env.rings[index]
        assert env.expected_counters[CNT_DELIVERED + index] > 0, f"ring {index} delivered nothing"
        assert ring.placed_units > ring.units, f"ring {index} did not wrap at its legal size"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_partial_beat_behind_stalled_host(dut):
    """A lone partial beat waits while the host takes no write, and is written once it does."""
    env = await start(dut, 13, ring_sizes=[16] * RINGS, reorder_latency=8)
    env.enable_rings([0, 1, COMPLETION_RING])
    env.drain_delay = [(0, 10)] * RINGS
    env.host.backpressure = 1.0

    # One entry of five units leaves one lane of ring 1 in its assembly register
    env.offer(env.new_delivery(1, kind=ACT_WHOLE, frame_len=60))
    ring = env.rings[1]
    for _ in range(20):
        await env.run(1)
        if ring.expected:
            break
    assert ring.expected, "ring 1 entry not accepted"

    # Ring 0 fills the queued beats, so nothing more reaches the host side
    await env.run(60, offer_paced([0], 0.5, 200))
    stalled = 0
    for _ in range(300):
        await env.run(1)
        stalled += int(dut.beat_room.value) == 0
    assert stalled > 200, f"packer had room in {300 - stalled} of 300 stalled cycles"
    assert env.tails[1] == 0 and len(ring.expected) == 1, "ring 1 entry written without the host"

    env.host.backpressure = 0.0
    await env.drain(20000)
    assert not ring.expected and env.tails[1] == 5, f"ring 1 tail {env.tails[1]}"
    env.check_final()
    await env.quiesce()



async def fill_and_stop(env, deliveries, completions, frame_len=None):
    """Entries written to ring 1 and the completion ring and never read, so HEAD stays."""
    env.drain_delay = [(10**9, 10**9)] * RINGS
    for _ in range(deliveries):
        if frame_len is None:
            env.offer(env.new_delivery(1))
        else:
            env.offer(env.new_delivery(1, kind=ACT_WHOLE, frame_len=frame_len))
    for _ in range(completions):
        env.offer_completion()
    await env.drain(20000)
    env.pending_heads = {}


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_disabled_ring_keeps_entries(dut):
    """Five deliveries and four completions are written and not read, software takes one
    completion, and both rings are disabled. Their tails stay for 200 cycles."""
    env = await start(dut, 41, ring_sizes=[14] * RINGS, backpressure=0.1)
    env.enable_rings([1, COMPLETION_RING])
    await fill_and_stop(env, 5, 4)
    ring, completion = env.rings[1], env.rings[COMPLETION_RING]
    completion.set_head(env.cycle, 1)
    env.disable_rings([1, COMPLETION_RING])
    await env.run(200)
    dut._log.info("ring 1 tail %d, completion ring tail %d after 200 disabled cycles",
                  env.tails[1], env.tails[COMPLETION_RING])
    assert env.expected_counters[CNT_DELIVERED + 1] == 5
    assert env.tails[1] == ring.alloc and ring.alloc != 0, f"ring 1: tail {env.tails[1]}"
    assert env.tails[COMPLETION_RING] == completion.alloc == 4, \
        f"completion ring: tail {env.tails[COMPLETION_RING]}"
    env.check_final()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_entries_decided_before_disable(dut):
    """A delivery and a completion decided while the host takes no write, and both rings
    disabled in the next cycle. Once the host takes writes, both entries are behind the
    tails, which then stay."""
    env = await start(dut, 42, ring_sizes=[14] * RINGS, reorder_latency=8)
    env.enable_rings([1, COMPLETION_RING])
    await fill_and_stop(env, 3, 2)
    ring, completion = env.rings[1], env.rings[COMPLETION_RING]
    env.host.backpressure = 1.0
    env.offer(env.new_delivery(1, kind=ACT_WHOLE, frame_len=100))
    env.offer_completion()
    for _ in range(50):
        await env.run(1)
        if ring.expected and completion.expected:
            break
    assert ring.expected and completion.expected, "delivery or completion not decided"
    env.disable_rings([1, COMPLETION_RING])
    before = (env.tails[1], env.tails[COMPLETION_RING])
    await env.run(100)
    assert (env.tails[1], env.tails[COMPLETION_RING]) == before, "tail moved with no write taken"
    env.host.backpressure = 0.0
    await env.run(200)
    assert not ring.expected and not completion.expected, "entries not behind the tails"
    assert env.tails[1] == ring.alloc and env.tails[COMPLETION_RING] == completion.alloc == 3
    assert env.expected_counters[CNT_DELIVERED + 1] == 4
    env.check_final()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_restart_after_size_write(dut):
    """Rings holding written entries are disabled and get a new SIZE and HEAD. The tails stay
    until the enable, then both rings are empty at HEAD and their next entries start there."""
    env = await start(dut, 43, ring_sizes=[14] * RINGS, backpressure=0.1)
    env.enable_rings([1, COMPLETION_RING])
    await fill_and_stop(env, 5, 4)
    ring, completion = env.rings[1], env.rings[COMPLETION_RING]
    env.disable_rings([1, COMPLETION_RING])
    await env.run(20)
    before = (env.tails[1], env.tails[COMPLETION_RING])
    heads = {1: 100, COMPLETION_RING: 7}
    for index, head in heads.items():
        env.move_ring(index, size_log2=13)
        env.rings[index].set_head(env.cycle, head)
    env.drive_config()
    await env.run(20)
    assert (env.tails[1], env.tails[COMPLETION_RING]) == before, "tail moved before the enable"
    env.enable_rings([1, COMPLETION_RING])
    await env.run(10)
    assert ring.restarts == 1 and completion.restarts == 1, "ring not restarted"
    assert env.tails[1] == 100 and env.tails[COMPLETION_RING] == 7, \
        f"tails {env.tails[1]} and {env.tails[COMPLETION_RING]} after the restart"

    # The next entries start at HEAD
    env.drain_delay = [(0, 10)] * RINGS
    env.offer(env.new_delivery(1, kind=ACT_WHOLE, frame_len=200))
    env.offer_completion()
    for _ in range(20):
        await env.run(1)
        if ring.expected and completion.expected:
            break
    assert ring.expected[0][0] == 100 and completion.expected[0][0] == 7
    await env.run(400, offer_random([1], 0.3, 0.05))
    await env.drain(20000)
    env.check_final()
    await env.quiesce()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_move_with_entries_in_flight(dut):
    """A delivery past the end of a smaller ring and a completion are decided while the host
    takes no write. Both rings are disabled and get a new SIZE, the completion ring also a
    new BASE, and both are enabled again. The entries are written where they were decided,
    and only then do the rings restart at HEAD with the new values."""
    env = await start(dut, 44, ring_sizes=[14] * RINGS, reorder_latency=8)
    env.enable_rings([1, COMPLETION_RING])
    await fill_and_stop(env, 6, 2, frame_len=1500)
    ring, completion = env.rings[1], env.rings[COMPLETION_RING]
    assert ring.alloc >= (1 << 13) // UNIT_BYTES, f"ring 1 ends at unit {ring.alloc}"
    env.host.backpressure = 1.0
    env.offer(env.new_delivery(1, kind=ACT_WHOLE, frame_len=1500))
    env.offer_completion()
    for _ in range(50):
        await env.run(1)
        if ring.expected and completion.expected:
            break
    assert ring.expected and completion.expected, "delivery or completion not decided"
    env.disable_rings([1, COMPLETION_RING])
    await env.run(5)
    env.move_ring(1, size_log2=13)
    env.move_ring(COMPLETION_RING, base=completion.base + 0x10000, size_log2=13)
    heads = {1: 100, COMPLETION_RING: 7}
    for index, head in heads.items():
        env.rings[index].set_head(env.cycle, head)
    env.drive_config()
    await env.run(5)
    env.enable_rings([1, COMPLETION_RING])
    await env.run(50)
    assert ring.restarts == 0 and completion.restarts == 0, "restart with entries in flight"

    env.host.backpressure = 0.0
    await env.run(300)
    assert ring.restarts == 1 and completion.restarts == 1, \
        f"restarts {ring.restarts} and {completion.restarts}, tails {env.tails[1]} and {env.tails[COMPLETION_RING]}"
    assert env.tails[1] == 100 and env.tails[COMPLETION_RING] == 7

    # The next entries start at HEAD under the new values
    env.drain_delay = [(0, 10)] * RINGS
    await env.run(400, offer_random([1], 0.3, 0.05))
    await env.drain(20000)
    env.check_final()
    await env.quiesce()


def watch_write_rings(env):
    """Ring of every write address the host takes, in order."""
    dut = env.dut
    rings = []
    observe = env.host.observe

    def observe_rings(cycle):
        if int(dut.m_host_awvalid.value) and int(dut.m_host_awready.value):
            rings.append(int(dut.m_host_awid.value))
        observe(cycle)

    env.host.observe = observe_rings
    return rings


async def accept_completions_stalled(env, count):
    """Completions offered and taken within 100 cycles while the host takes no write."""
    for _ in range(count):
        env.offer_completion()
    for _ in range(100):
        await env.run(1)
        if not env.completions and not env.completion_valid:
            break
    assert not env.completions and not env.completion_valid, "completion not accepted"
    await env.run(100)
    assert env.host.bursts == [], "host took a write while stalled"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_completion_ahead_of_queued_bursts(dut):
    """With the host taking no write, bursts of rings 1 and 2 queue and a completion is
    accepted behind them. Completions go first between bursts, so once the host takes writes
    again at most the one burst already presented goes before each completion burst."""
    env = await start(dut, 21, ring_sizes=[16] * RINGS, reorder_latency=8)
    env.enable_rings([1, 2, COMPLETION_RING])
    env.drain_delay = [(0, 10)] * RINGS
    addresses = watch_write_rings(env)

    # Frame lengths, frames and completions of each round
    rounds = ((60, 12, 1), (200, 8, 1), (1500, 4, 1), (100, 10, 2), (700, 6, 2))
    for frame_len, frames, completions in rounds:
        env.host.backpressure = 1.0
        for index in range(frames):
            env.offer(env.new_delivery(1 + index % 2, kind=ACT_WHOLE, frame_len=frame_len))
        stalled = 0
        for _ in range(2000):
            await env.run(1)
            stalled = stalled + 1 if int(dut.beat_room.value) == 0 else 0
            if stalled == 50:
                break
        assert stalled == 50, f"{frame_len}-byte frames: ring beats never filled the queues"
        await accept_completions_stalled(env, completions)

        # Release, then every completion burst ahead of the second ring burst
        released = len(addresses)
        env.host.backpressure = 0.0
        await env.drain(20000)
        after = addresses[released:]
        ring_positions = [position for position, ring in enumerate(after) if ring != COMPLETION_RING]
        completion_positions = [position for position, ring in enumerate(after) if ring == COMPLETION_RING]
        dut._log.info("%d-byte frames, %d completions: bursts after release %s", frame_len, completions,
                      after)
        assert len(ring_positions) >= 3, f"{frame_len}-byte frames: only {len(ring_positions)} ring bursts waited"
        assert completion_positions, "no completion burst"
        assert max(completion_positions) < ring_positions[1], \
            f"{frame_len}-byte frames: completion bursts at {completion_positions} after ring bursts {ring_positions}"
    env.check_final()
    await env.quiesce()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_deliveries_behind_stalled_host(dut):
    """With the host taking no write, frame reads wait behind the packer and the delivery port
    still takes every delivery, so a held host never holds the lookup stream for a read. A
    completion accepted behind them is written behind at most the burst already presented."""
    env = await start(dut, 23, ring_sizes=[16] * RINGS, reorder_latency=8)
    env.enable_rings([1, 2, COMPLETION_RING])
    env.drain_delay = [(0, 10)] * RINGS
    addresses = watch_write_rings(env)
    env.host.backpressure = 1.0
    env.read_limit = 2
    await env.run(20)

    # Every delivery is taken while its frame read waits
    frames = 48
    for index in range(frames):
        env.offer(env.new_delivery(1 + index % 2, kind=ACT_WHOLE, frame_len=env.rng.randint(60, 1500)))
    most_reads = 0
    for _ in range(400):
        await env.run(1)
        most_reads = max(most_reads, int(dut.u_read_queue.count_q.value))
        if not env.deliveries and not env.delivery_valid and env.decision is None:
            break
    assert not env.deliveries and not env.delivery_valid, \
        f"{env.accepted} of {frames} deliveries taken with the host stalled, {most_reads} reads waiting"
    assert most_reads > frames // 2, f"only {most_reads} frame reads waited"
    assert sum(env.expected_counters[CNT_RING_FULL + c] for c in range(CHANNELS)) == 0, "delivery dropped"

    # A completion behind them goes first once the host takes writes
    await accept_completions_stalled(env, 1)
    env.host.backpressure = 0.0
    await env.drain(40000)
    dut._log.info("%d frame reads waited, bursts after release %s", most_reads, addresses)
    assert COMPLETION_RING in addresses[:2], f"completion burst at {addresses.index(COMPLETION_RING)}"
    assert len([ring for ring in addresses if ring != COMPLETION_RING]) >= 3, "ring bursts did not wait"
    env.check_final()
    await env.quiesce()


def skip_check(env, ring, tail):
    moved = ring.distance(ring.tail, tail)
    covered = 0
    while covered < moved:
        _, data = ring.expected.pop(0)
        covered += len(data) // UNIT_BYTES
    assert covered == moved, "tail inside an entry"
    ring.tail = tail
    env.pending_heads[ring.index] = (env.cycle + 5, tail)


# =============================================================================
# Runner
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    def test_nfm_out():
        sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_out")
        sources.append(str(nfm_runner.RTL / "check" / "nfm_out_checker.sv"))
        nfm_runner.run(
            toplevel="nfm_out",
            test_module="test_nfm_out",
            sources=sources,
            test_dir=Path(__file__).resolve().parent,
        )
