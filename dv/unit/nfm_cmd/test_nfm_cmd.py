# =============================================================================
# test_nfm_cmd.py : command engine unit tests
# =============================================================================

import collections
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bench_signals import Readers, Writers  # noqa: E402

from nfm_cmd_models import (  # noqa: E402
    action_fields,
    ACTION, BAD_ARG, BAD_OPCODE, CMD_RING, CNT_COMMANDS, CNT_INSERT_FAIL, COMPLETION, DONE,
    EXACT_ENTRY, EXISTS, INSERT_FAIL, NOT_FOUND, OP_CACHE_FLUSH, OP_EXACT_ADD, OP_EXACT_DELETE,
    OP_EXACT_MODIFY, OP_FENCE, OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET, OP_RECORD_INVALIDATE,
    OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY, RECORD_KIND, RECORD_OP, RING_FULL, ROP_INVALIDATE,
    RECORDS, STASH, TABLE_OP, TABLE_RESULT, TOP_FENCE, TOP_READ, TOP_WRITE_SLOT, TOP_WRITE_STASH,
    TOP_WRITE_WILD, INFO_MOVES_LSB, WAY_DEPTH, WAYS, DEPTH_MAX, Command, FakeHash, RuleTableModel,
    action_word, key_int)

CLOCK_NS = 2
HOST_ID_CMD_READ = 17
CMD_SLOTS = 4

MEMORY_BYTES = 1 << 20

# Entry fields of the table model
ENTRY_VALID_LSB = EXACT_ENTRY.width - 1
ENTRY_KEY_LSB = ACTION.width
ENTRY_KEY_MASK = (1 << (ENTRY_VALID_LSB - ENTRY_KEY_LSB)) - 1


def value_of(signal):
    return int(signal.value)


def entry_key(word):
    """Key of a valid table entry, None for an empty one."""
    if (word >> ENTRY_VALID_LSB) & 1:
        return (word >> ENTRY_KEY_LSB) & ENTRY_KEY_MASK
    return None


class SlotTable(dict):
    """Way slots by (way, index), with the slots that hold each key kept beside them."""

    def __init__(self):
        super().__init__()
        self.holders = {}

    def __setitem__(self, slot, word):
        old_key = entry_key(self.get(slot, 0))
        if old_key is not None:
            slots = self.holders[old_key]
            del slots[slot]
            if not slots:
                del self.holders[old_key]
        super().__setitem__(slot, word)
        new_key = entry_key(word)
        if new_key is not None:
            self.holders.setdefault(new_key, {})[slot] = None

    def slots_of(self, key):
        return self.holders.get(key, {})

# =============================================================================
# Testbench models of the neighbours
# =============================================================================


class ExactModel:
    """nfm_exact's table-operation port: applies writes in stream order, answers reads late."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.ways = SlotTable()
        self.stash = [0] * STASH
        self.wild = [0] * 64
        self.pending = []
        self.move_from = None
        self.move_key = None
        self.beside_seen = False
        self.beside_writes = 0
        self.moves = 0
        self.stash_moves = 0
        self.stash_peak = 0
        self.reads = 0
        self.writes = 0
        self.ops = []
        self.ready_chance = 1.0
        self.delay = (1, 40)

    def reset(self):
        self.ways = SlotTable()
        self.stash = [0] * STASH
        self.wild = [0] * 64
        self.pending = []
        self.move_from = None
        self.move_key = None
        self.beside_seen = False

    _entry_key = staticmethod(entry_key)

    def _result(self, op):
        key = EXACT_ENTRY.unpack(op["entry"])["key"]
        index = [self.env.hash.index(key, way) for way in range(WAYS)]
        entries = [self.ways.get((way, index[way]), 0) for way in range(WAYS)]
        stash_hit = 0
        stash_hit_index = 0
        stash_free = 0
        for i, word in enumerate(self.stash):
            if self._entry_key(word) == key:
                stash_hit, stash_hit_index = 1, i
            if not (word >> ENTRY_VALID_LSB) & 1:
                stash_free |= 1 << i
        return TABLE_RESULT.pack({"fence": 0, "cmd_slot": op["cmd_slot"], "walk": op["walk"],
                                  "index": index,
                                  "way_entry": entries, "stash_hit": stash_hit,
                                  "stash_hit_index": stash_hit_index, "stash_free": stash_free})

    def _check_slot_write(self, word, where):
        """A move copies a rule before its old place is overwritten, and no rule vanishes. One
        write of a command beside a path may come between, on another rule and another slot."""
        new_key = self._entry_key(word)
        old_key = self._entry_key(self.ways.get(where, 0))
        if self.move_from is not None and where != self.move_from:
            if not self.beside_allowed(where, old_key, new_key):
                self.env.fail(f"copy to a new slot not followed by a write of its old place "
                              f"{self.move_from}")
            self.ways[where] = word
            return
        self.move_from = None
        self.move_key = None
        self.beside_seen = False
        if new_key is not None:
            copies = [slot for slot in self.ways.slots_of(new_key) if slot != where]
            stashed = [i for i, other in enumerate(self.stash) if self._entry_key(other) == new_key]
            if len(copies) + len(stashed) > 1:
                self.env.fail(f"key written at {where} already in {copies} and stash {stashed}")
            if copies:
                self.move_from = copies[0]
                self.move_key = new_key
                self.moves += 1
            elif stashed:
                # A stash move: the stash entry is cleared by the next write
                self.move_from = ("stash", stashed[0])
                self.stash_moves += 1
        self.ways[where] = word
        if old_key is not None and new_key is not None and old_key != new_key:
            visible = bool(self.ways.slots_of(old_key))
            if not visible:
                self.env.fail(f"rule overwritten at {where} is in no other slot")

    def beside_allowed(self, where, old_key, new_key):
        """The first write between two writes of a path, which leaves the moving rule alone and
        adds no second copy of any rule."""
        if self.beside_seen or self.move_key is None:
            return False
        if self.move_key in (old_key, new_key):
            return False
        if new_key is not None and new_key != old_key and (
                self.ways.slots_of(new_key) or any(self._entry_key(word) == new_key
                                                   for word in self.stash)):
            return False
        self.beside_seen = True
        self.beside_writes += 1
        return True

    def _check_unique(self, word, where):
        """A write never makes a second valid copy of a key."""
        key = self._entry_key(word)
        if key is None:
            return
        for slot in self.ways.slots_of(key):
            if slot != where:
                self.env.fail(f"duplicate key written at {where}, already at {slot}")
        for i, other in enumerate(self.stash):
            if ("stash", i) != where and self._entry_key(other) == key:
                self.env.fail(f"duplicate key written at {where}, already in stash {i}")

    def accept(self, op):
        self.ops.append(op["kind"])
        cycle = self.env.cycle
        if op["kind"] == TOP_READ:
            if self.env.fence_open is not None:
                self.env.fail("table read while a fence is open")
            self.reads += 1
            self.pending.append((cycle + self.rng.randint(*self.delay), self._result(op)))
        elif op["kind"] == TOP_FENCE:
            self.env.fence_op_seen(op)
            result = TABLE_RESULT.pack({"fence": 1, "cmd_slot": op["cmd_slot"]})
            self.pending.append((cycle + self.rng.randint(*self.delay), result))
            self.env.rcache.schedule_fence(cycle + self.rng.randint(1, 60))
        else:
            self.writes += 1
            if op["kind"] == TOP_WRITE_SLOT:
                where = (op["way"], op["index"])
                word = op["entry"]
                self._check_slot_write(word, where)
                self.env.expect_write((TOP_WRITE_SLOT, where, word))
            elif op["kind"] == TOP_WRITE_STASH:
                word = op["entry"]
                old_key = self._entry_key(self.stash[op["stash_index"]])
                if self.move_from == ("stash", op["stash_index"]) and word == 0:
                    self.move_from = None
                elif self.move_from is not None and (
                        old_key is None or old_key != self._entry_key(word)
                        or not self.beside_allowed(("stash", op["stash_index"]), old_key, old_key)):
                    self.env.fail("stash write in the middle of a move")
                self._check_unique(word, ("stash", op["stash_index"]))
                self.stash[op["stash_index"]] = word
                in_use = sum(1 for other in self.stash if self._entry_key(other) is not None)
                self.stash_peak = max(self.stash_peak, in_use)
                self.env.expect_write((TOP_WRITE_STASH, op["stash_index"], word))
            elif op["kind"] == TOP_WRITE_WILD:
                self.wild[op["wild_index"]] = op["rule"]
                self.env.expect_write((TOP_WRITE_WILD, op["wild_index"], op["rule"]))
            else:
                self.env.fail(f"unknown table operation {op['kind']}")

    def start(self):
        drive = self.env.drive
        drive["cmd_exact_op_ready"].set(0)
        drive["exact_cmd_result_valid"].set(0)
        drive["exact_cmd_result"].set(0)

    def cycle(self):
        env = self.env
        read, drive = env.read, env.drive
        if env.in_reset:
            drive["cmd_exact_op_ready"].set(0)
            drive["exact_cmd_result_valid"].set(0)
            drive["exact_cmd_clear_done"].set(0)
            return
        # The table clear takes one cycle per way entry after reset
        drive["exact_cmd_clear_done"].set(int(env.cycle - env.released_at >= WAY_DEPTH))
        if read["cmd_exact_op_valid"]() and read["cmd_exact_op_ready"]():
            self.accept(TABLE_OP.unpack(read["cmd_exact_op"]()))
        drive["cmd_exact_op_ready"].set(int(self.rng.random() < self.ready_chance))
        due = [item for item in self.pending if item[0] <= env.cycle] if self.pending else None
        if due:
            item = self.rng.choice(due)
            self.pending.remove(item)
            drive["exact_cmd_result"].set(item[1])
            drive["exact_cmd_result_valid"].set(1)
            if item[1] >> (TABLE_RESULT.width - 1):
                env.fence_results += 1
        else:
            drive["exact_cmd_result_valid"].set(0)


class RcacheModel:
    """Record path: takes record operations, reports each done late and in any order."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.reports = []
        self.flush_at = []
        self.fence_at = []
        self.ready_chance = 1.0
        self.delay = (1, 80)
        self.flushes = 0
        # Cycles in which the arbiter refuses command operations, and whether
        # packet updates are offered beside them (by default in every such cycle)
        self.busy = None
        self.packets = True

    def reset(self):
        self.reports = []
        self.flush_at = []
        self.fence_at = []

    def schedule_fence(self, cycle):
        self.fence_at.append(cycle)

    def start(self):
        drive = self.env.drive
        for name in ("cmd_rcache_op_ready", "rcache_cmd_done_valid", "rcache_cmd_done_slot",
                     "rcache_cmd_done_exported", "rcache_cmd_done_ring_full",
                     "rcache_cmd_flush_done", "rcache_cmd_fence_passed", "rcache_cmd_packet_ahead"):
            drive[name].set(0)

    def cycle(self):
        env = self.env
        read, drive = env.read, env.drive
        cycle = env.cycle
        if env.in_reset:
            drive["cmd_rcache_op_ready"].set(0)
            drive["rcache_cmd_done_valid"].set(0)
            drive["rcache_cmd_flush_done"].set(0)
            drive["rcache_cmd_fence_passed"].set(0)
            drive["rcache_cmd_packet_ahead"].set(0)
            return
        if read["cmd_rcache_op_valid"]() and read["cmd_rcache_op_ready"]():
            op = RECORD_OP.unpack(read["cmd_rcache_op"]())
            exported, ring_full = env.expect_record_op(op)
            self.reports.append((cycle + self.rng.randint(*self.delay), op["cmd_slot"],
                                 exported, ring_full))
        if read["cmd_rcache_flush_request"]():
            env.flush_request_seen()
            self.flush_at.append(cycle + self.rng.randint(1, 100))
        ready = self.rng.random() < self.ready_chance
        busy = bool(self.busy and self.busy(cycle))
        drive["cmd_rcache_op_ready"].set(int(ready and not busy))
        drive["rcache_cmd_packet_ahead"].set(int(busy and self.packets))
        due = [item for item in self.reports if item[0] <= cycle] if self.reports else None
        if due:
            item = self.rng.choice(due)
            self.reports.remove(item)
            drive["rcache_cmd_done_slot"].set(item[1])
            drive["rcache_cmd_done_exported"].set(item[2])
            drive["rcache_cmd_done_ring_full"].set(item[3])
            drive["rcache_cmd_done_valid"].set(1)
        else:
            drive["rcache_cmd_done_valid"].set(0)
        flush = bool(self.flush_at) and any(at <= cycle for at in self.flush_at)
        self.flush_at = [at for at in self.flush_at if at > cycle] if flush else self.flush_at
        drive["rcache_cmd_flush_done"].set(int(flush))
        if flush:
            env.flush_done_sent()
        fence = bool(self.fence_at) and any(at <= cycle for at in self.fence_at)
        self.fence_at = [at for at in self.fence_at if at > cycle] if fence else self.fence_at
        drive["rcache_cmd_fence_passed"].set(int(fence))
        if fence:
            env.fence_passed_sent()

class MarkModel:
    """Stream side of the rule-change barrier: each mark request returns after a random delay.

    Markers pass the lookup read point in request order. The model keeps, for the value it
    drives, the cycle of the request behind it, so that a table write can be checked against
    the fetch of its command.
    """

    LIMIT = 127

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.delay = (1, 40)
        self.reset()

    def reset(self):
        self.issued = 0
        self.returned = 0
        self.pending = collections.deque()
        self.last_due = 0
        self.driven_cover = -1
        self.visible = -1
        self.peak = 0

    def start(self):
        self.env.drive["exact_cmd_mark_sequence"].set(0)

    def cycle(self):
        env = self.env
        read, drive = env.read, env.drive
        if env.in_reset:
            self.reset()
            drive["exact_cmd_mark_sequence"].set(0)
            return
        # The value driven in the cycle that just ended is what the design sampled
        self.visible = self.driven_cover
        cycle = env.cycle
        if read["cmd_rx_mark_request"]():
            sequence = read["cmd_rx_mark_sequence"]()
            self.issued += 1
            if sequence != self.issued % 256:
                env.fail(f"mark request {self.issued} carries sequence {sequence}")
            fetches = env.fetch_cycles
            if len(fetches) < self.issued or fetches[self.issued - 1] not in (cycle, cycle - 1):
                env.fail(f"mark request {self.issued} not in the cycle of its fetch or the next")
            if self.issued - self.returned > self.LIMIT:
                env.fail(f"{self.issued - self.returned} mark requests outstanding")
            self.peak = max(self.peak, self.issued - self.returned)
            self.last_due = max(self.last_due, cycle + self.rng.randint(*self.delay))
            self.pending.append((self.last_due, self.issued, cycle))
        while self.pending and self.pending[0][0] <= cycle:
            _, number, issued_at = self.pending.popleft()
            self.returned = number
            self.driven_cover = issued_at
        drive["exact_cmd_mark_sequence"].set(self.returned % 256)


class ErrorHost:
    """Host memory that answers chosen ring entries with SLVERR, for the error path."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.data = {}
        self.errors = {}
        self.bursts = []
        self.error_beats = 0

    def write(self, address, data, error=False):
        for i in range(0, len(data), 64):
            self.data[address + i] = data[i:i + 64]
            self.errors[address + i] = error

    async def run(self):
        dut = self.env.dut
        dut.m_host_arready.value = 0
        dut.m_host_rvalid.value = 0
        beat = None
        while True:
            await RisingEdge(dut.clk)
            if self.env.in_reset:
                self.bursts, beat = [], None
                dut.m_host_arready.value = 0
                dut.m_host_rvalid.value = 0
                continue
            if value_of(dut.m_host_arvalid) and value_of(dut.m_host_arready):
                address = value_of(dut.m_host_araddr)
                for i in range(value_of(dut.m_host_arlen) + 1):
                    self.bursts.append((address + 64 * i, i == value_of(dut.m_host_arlen)))
            if beat is not None and value_of(dut.m_host_rvalid) and value_of(dut.m_host_rready):
                beat = None
            dut.m_host_arready.value = int(self.rng.random() < 0.5)
            if beat is None and self.bursts and self.rng.random() < 0.7:
                beat = self.bursts.pop(0)
                address, last = beat
                error = self.errors.get(address, False)
                self.error_beats += int(error)
                dut.m_host_rdata.value = int.from_bytes(self.data.get(address, bytes(64)), "little")
                dut.m_host_rresp.value = 2 if error else 0
                dut.m_host_rlast.value = int(last)
                dut.m_host_rid.value = HOST_ID_CMD_READ
                dut.m_host_rvalid.value = 1
            elif beat is None:
                dut.m_host_rvalid.value = 0

# =============================================================================
# Environment: ring producer, expectations and checks
# =============================================================================


class Env:
    def __init__(self, dut, seed, ring_base=0x10000, size_log2=6, index_choices=(5, 10239, 4100),
                 depth=DEPTH_MAX):
        self.dut = dut
        self.depth = depth
        self.rng = random.Random(seed)
        self.drive = Writers(dut)
        self.read = Readers(dut)
        self.hash = FakeHash(seed, list(index_choices))
        self.ring_base = ring_base
        self.size_log2 = size_log2
        self.cycle = 0
        self.in_reset = True
        self.released_at = 0
        self.errors = []
        self.exact = ExactModel(self)
        self.rcache = RcacheModel(self)
        self.marks = MarkModel(self)
        self.completion_ready_chance = 1.0
        self.host_pause = 0.0
        self.memory = None
        self.new_epoch()

    def new_epoch(self):
        """State that a reset of the block clears: the table, the ring and every expectation."""
        self.model = RuleTableModel(self.hash, self.depth)
        self.tail = 0
        self.produced = 0
        self.commands = []
        self.by_tag = {}
        self.observed_writes = []
        self.observed_covers = []
        self.record_ops = collections.deque()
        self.last_record_op = {}
        self.completed = 0
        self.commands_pulses = 0
        self.read_error_pulses = 0
        self.replans = 0
        self.beside_commands = 0
        self.stash_moves = 0
        self.stash_move_displacements = 0
        self.fetch_cycles = []
        self.completion_cycles = {}
        self.insert_fail_pulses = 0
        self.insert_fails = 0
        self.fence_open = None
        self.flush_requests = 0
        self.flushes_completed = 0
        self.flush_dones = 0
        self.fence_passed = 0
        self.fence_results = 0
        self.exact.reset()
        self.rcache.reset()

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        assert False, self.errors[-1]

    # Expectations -------------------------------------------------------------

    def add_commands(self, commands):
        """Queue commands for the ring.

        Record commands are decided now, because the record path model needs
        each outcome as the operations arrive. Every other command is applied
        to the rule table model when it completes, in completion order, which
        is the order in which rule commands take effect.
        """
        for cmd in commands:
            index = len(self.commands)
            cmd.index = index
            cmd.result = None
            cmd.writes = []
            cmd.displaced = 0
            cmd.rule = RuleTableModel.rule_of(cmd)
            cmd.expected = None
            assert cmd.tag not in self.by_tag, "tags must be unique within a run"
            self.by_tag[cmd.tag] = index
            self.commands.append(cmd)
            if cmd.opcode in RECORD_KIND:
                status = RuleTableModel.rejected(cmd)
                info = 0
                if status is None:
                    flags = []
                    for _ in range(cmd.count):
                        if RECORD_KIND[cmd.opcode] == ROP_INVALIDATE:
                            flags.append((0, 0))
                        else:
                            full = self.rng.random() < cmd.ring_full_chance
                            flags.append((0, 1) if full else (1, 0))
                    info = sum(f[0] for f in flags)
                    status = RING_FULL if any(f[1] for f in flags) else DONE
                    for i, f in enumerate(flags):
                        self.record_ops.append((index, RECORD_KIND[cmd.opcode], cmd.first + i, f))
                cmd.expected = (status, info)

    def expect_write(self, write):
        if self.fence_open is not None:
            self.fail("table write while a fence is open")
        self.observed_writes.append(write)
        self.observed_covers.append(self.marks.visible)

    def expect_record_op(self, op):
        if not self.record_ops:
            self.fail("unexpected record operation")
        index, kind, record, flags = self.record_ops.popleft()
        self.last_record_op[index] = self.cycle
        if self.fence_open is not None and index > self.fence_open:
            self.fail("record operation of a command behind an open fence")
        if (op["kind"], op["record_index"]) != (kind, record):
            self.fail(f"command {index}: record op {op['kind']} {op['record_index']}, "
                      f"expected {kind} {record}")
        for name in ("instr", "channel", "frame_len", "timestamp", "tcp_flags"):
            if op[name] != 0:
                self.fail(f"record op field {name} not zero")
        return flags

    def fence_op_seen(self, op):
        self.fence_open = self.next_fence_index()
        if self.marks.visible < self.fetch_cycles[self.fence_open]:
            self.fail(f"fence {self.fence_open} marker sent before the marker of its fetch passed")
        self.fence_results = 0
        self.fence_passed = 0

    def next_fence_index(self):
        # A fence is done once its completion shows, before software takes it
        for cmd in self.commands:
            if self.is_fence(cmd.index) and cmd.index not in self.completion_cycles:
                return cmd.index
        self.fail("fence operation with no fence command pending")
        return None

    def flush_request_seen(self):
        self.flush_requests += 1

    def flush_done_sent(self):
        self.flush_dones += 1

    def fence_passed_sent(self):
        self.fence_passed += 1

    def is_fence(self, index):
        cmd = self.commands[index]
        return cmd.opcode == OP_FENCE and not getattr(cmd, "read_error", False)

    def fence_completing(self, index):
        """A fence completes once its marker has passed and every older command has completed."""
        if self.fence_open != index or self.fence_passed == 0 or self.fence_results == 0:
            self.fail("fence completed before its marker passed")
        if any(i not in self.completion_cycles for i in range(index)):
            self.fail("fence completed ahead of an older command")
        self.fence_open = None

    def check_order(self, cmd):
        """The orders that the specification keeps between completions."""
        for older in self.commands[:cmd.index]:
            if older.result is not None:
                continue
            if self.is_fence(older.index):
                self.fail(f"command {cmd.index} completed ahead of the fence {older.index}")
            if cmd.rule is not None and older.rule == cmd.rule:
                self.fail(f"command {cmd.index} completed ahead of command {older.index} "
                          f"on the same rule")

    def completion(self, word):
        fields = COMPLETION.unpack(word)
        index = self.by_tag.get(fields["tag"])
        if index is None or self.commands[index].result is not None:
            self.fail(f"completion with no command pending: {fields}")
        cmd = self.commands[index]
        self.check_order(cmd)
        got = (fields["status"], fields["info"])
        if cmd.expected is None:
            # Stash moves made before the command took effect come first, and a write
            # made between two writes of a path stands behind the path's writes
            while True:
                trial = self.model.snapshot()
                moved_before = trial.displacements
                status, info, writes = trial.apply(cmd)
                start = 0
                seen = self.observed_writes[:len(writes)]
                if (status, info) == got and seen == writes:
                    break
                if not self.take_stash_move():
                    start = self.beside_offset(writes)
                    seen = self.observed_writes[start:start + len(writes)]
                    break
            self.model = trial
            cmd.displaced = self.model.displacements - moved_before
            cmd.writes = writes
            for cover, write in zip(self.observed_covers[start:start + len(writes)], writes):
                if cover < self.fetch_cycles[index]:
                    self.fail(f"command {index}: table write {write[:2]} entered before the "
                              f"marker of its fetch in cycle {self.fetch_cycles[index]} passed")
            if start:
                self.beside_commands += 1
            del self.observed_writes[start:start + len(writes)]
            del self.observed_covers[start:start + len(writes)]
            for expected, write in zip(writes, seen + [None] * len(writes)):
                if write is None:
                    self.fail(f"command {index}: table write {expected[:2]} never made")
                elif expected != write:
                    self.fail(f"command {index}: table write {write[:2]} (word {write[2]:#x}), "
                              f"expected {expected[:2]} (word {expected[2]:#x})")
        else:
            status, info = cmd.expected
        if got != (status, info):
            self.fail(f"command {index} opcode {cmd.opcode:#x}: completion {got}, "
                      f"expected {(status, info)}")
        cmd.result = (status, info)
        if cmd.opcode == OP_CACHE_FLUSH and status == DONE:
            # The n-th flush completes only after the n-th flush done pulse
            if self.flush_dones <= self.flushes_completed:
                self.fail("flush completed before the flush finished")
            self.flushes_completed += 1
        if status == INSERT_FAIL:
            self.insert_fails += 1
        self.completed += 1

    def beside_offset(self, writes):
        """Where the single write of a command that committed between two writes of a path
        stands in the stream: behind the path writes made so far, else at the head."""
        if len(writes) != 1 or self.observed_writes[:1] == writes:
            return 0
        for place, write in enumerate(self.observed_writes[:DEPTH_MAX + 2]):
            if write == writes[0]:
                return place
            if write[0] != TOP_WRITE_SLOT:
                break
        return 0

    def take_stash_move(self):
        """Apply the stash move at the head of the write stream, if a whole one is there."""
        end = next((i for i, write in enumerate(self.observed_writes)
                    if write[0] != TOP_WRITE_SLOT), None)
        if end is None or end == 0:
            return False
        writes = self.observed_writes[:end + 1]
        error = self.model.stash_move(writes)
        if error is not None:
            return False
        del self.observed_writes[:end + 1]
        del self.observed_covers[:end + 1]
        self.stash_moves += 1
        self.stash_move_displacements += len(writes) - 2
        return True

    def pauses(self, chance):
        rng = random.Random(self.rng.getrandbits(32))
        while True:
            yield rng.random() < chance

    # Ring producer ------------------------------------------------------------

    def ring_word(self, tail, enable=1):
        return CMD_RING.pack({"base": self.ring_base, "size_log2": self.size_log2,
                              "tail": tail, "enable": enable})

    async def producer(self, burst=(1, 12), gap=(0, 30)):
        size = 1 << self.size_log2
        while True:
            await ClockCycles(self.dut.clk, self.rng.randint(*gap) + 1)
            if self.in_reset:
                continue
            head = value_of(self.dut.cmd_csr_head)
            free = size - 1 - ((self.tail - head) % size)
            count = min(free, self.rng.randint(*burst), len(self.commands) - self.produced)
            for _ in range(count):
                cmd = self.commands[self.produced]
                if isinstance(self.memory, ErrorHost):
                    self.memory.write(self.ring_base + 64 * self.tail, cmd.to_bytes(),
                                      getattr(cmd, "read_error", False))
                else:
                    self.memory.write(self.ring_base + 64 * self.tail, cmd.to_bytes())
                self.tail = (self.tail + 1) % size
                self.produced += 1
            if count:
                self.dut.csr_cmd_ring.value = self.ring_word(self.tail)

    def completions(self):
        read = self.read
        self.cycle += 1
        if not self.in_reset:
            valid = read["cmd_out_completion_valid"]()
            if valid:
                tag = COMPLETION.unpack(read["cmd_out_completion"]())["tag"]
                index = self.by_tag.get(tag)
                if index is not None and index not in self.completion_cycles:
                    self.completion_cycles[index] = self.cycle
                    if self.is_fence(index):
                        self.fence_completing(index)
            if valid and read["cmd_out_completion_ready"]():
                self.completion(read["cmd_out_completion"]())
            self.read_error_pulses += read["cmd_csr_read_error"]()
            # Coverage only: how often a plan went stale and was made again
            self.replans += read["u_engine.commit_stale"]()
            counters = read["cmd_csr_counter_inc"]()
            self.commands_pulses += (counters >> CNT_COMMANDS) & 1
            self.insert_fail_pulses += (counters >> CNT_INSERT_FAIL) & 1
            if counters & ~((1 << CNT_COMMANDS) | (1 << CNT_INSERT_FAIL)):
                self.fail("counter pulse outside COMMANDS and INSERT_FAIL")
        ready = 0 if self.in_reset else int(self.rng.random() < self.completion_ready_chance)
        self.drive["cmd_out_completion_ready"].set(ready)

    def ar_monitor(self):
        read = self.read
        arvalid = read["m_host_arvalid"]()
        # The edge on which the reset is applied still shows the values
        # from before it, whichever model runs first
        if self.in_reset:
            if self.ar_was_in_reset and arvalid:
                self.fail("arvalid in reset")
            self.ar_was_in_reset = True
            return
        self.ar_was_in_reset = False
        if arvalid and self.cycle - self.released_at < WAY_DEPTH:
            self.fail(f"command read {self.cycle - self.released_at} cycles after reset, "
                      f"before the table clear of {WAY_DEPTH} cycles has ended")
        if read["m_host_rvalid"]() and read["m_host_rready"]():
            self.fetch_cycles.append(self.cycle)
        if arvalid and read["m_host_arready"]():
            address = read["m_host_araddr"]()
            beats = read["m_host_arlen"]() + 1
            if read["m_host_arid"]() != HOST_ID_CMD_READ:
                self.fail("wrong read ID")
            if read["m_host_arsize"]() != 6 or read["m_host_arburst"]() != 1:
                self.fail("read burst is not INCR of 64-byte beats")
            if beats > CMD_SLOTS or (address % 4096) + 64 * beats > 4096:
                self.fail(f"read burst of {beats} beats at {address:#x} breaks a limit")
            end = self.ring_base + 64 * (1 << self.size_log2)
            if address < self.ring_base or address + 64 * beats > end or address % 64:
                self.fail(f"read burst at {address:#x} outside the ring")

    async def models(self):
        """Neighbour models and monitors, in this order on every rising edge."""
        self.exact.start()
        self.rcache.start()
        self.drive["cmd_out_completion_ready"].set(0)
        self.ar_was_in_reset = self.in_reset
        self.marks.start()
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.exact.cycle()
            self.rcache.cycle()
            self.completions()
            self.ar_monitor()
            self.marks.cycle()

    async def start(self, error_host=False):
        from cocotbext.axi import AxiBus, AxiRamRead
        dut = self.dut
        dut.rst_n.value = 0
        dut.csr_cmd_ring.value = self.ring_word(0, enable=0)
        dut.csr_cmd_cuckoo_depth.value = self.depth
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        if error_host:
            self.memory = ErrorHost(self)
            cocotb.start_soon(self.memory.run())
        else:
            bus = AxiBus.from_prefix(dut, "m_host")
            self.memory = AxiRamRead(bus.read, dut.clk, dut.rst_n, reset_active_level=False,
                                     size=MEMORY_BYTES)
            if self.host_pause:
                # Address and data stalls on the host read channels
                self.memory.ar_channel.set_pause_generator(self.pauses(self.host_pause))
                self.memory.r_channel.set_pause_generator(self.pauses(self.host_pause))
        cocotb.start_soon(self.models())
        await ClockCycles(dut.clk, 5)
        await self.release_reset()
        # Tests start once the table clear has ended, as software does
        await ClockCycles(dut.clk, WAY_DEPTH + 4)

    async def release_reset(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self.released_at = self.cycle
        # Enable and ring the doorbell in the first cycle after reset
        dut.csr_cmd_ring.value = self.ring_word(self.tail)

    async def reset_block(self, cycles=4):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        dut.csr_cmd_ring.value = self.ring_word(0, enable=0)
        await ClockCycles(dut.clk, cycles)
        self.new_epoch()
        await self.release_reset()
        await ClockCycles(dut.clk, WAY_DEPTH + 4)

    async def wait_all(self, limit):
        """Cycle watchdog: every expected completion must arrive within the limit."""
        start = self.cycle
        while self.completed < len(self.commands):
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                self.fail(f"watchdog: {self.completed} of {len(self.commands)} completions "
                          f"after {limit} cycles")
        await ClockCycles(self.dut.clk, 20)
        # Stash moves still running end within the same limit
        while value_of(self.dut.u_engine.move_active):
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                self.fail("watchdog: stash move still running")
        while self.take_stash_move():
            pass

    def final_checks(self):
        self.dut._log.info(
            f"{self.completed} completions, {self.exact.reads} reads, {self.exact.writes} writes, "
            f"{self.exact.moves} moves, {self.model.displacements} displaced, "
            f"{self.insert_fails} insert failures, {self.replans} plans made again, "
            f"{self.stash_moves} stash moves, at most {self.exact.stash_peak} stash entries in use, "
            f"cycle {self.cycle}")
        assert not self.errors, self.errors
        assert not self.observed_writes, \
            f"table writes of no completed command: {self.observed_writes[:3]}"
        assert not self.record_ops, f"record operations never issued: {self.record_ops[:3]}"
        assert self.commands_pulses == self.completed, \
            f"COMMANDS pulses {self.commands_pulses}, completions {self.completed}"
        assert self.insert_fail_pulses == self.insert_fails, \
            f"INSERT_FAIL pulses {self.insert_fail_pulses}, failures {self.insert_fails}"
        assert value_of(self.dut.cmd_csr_head) == self.tail, "head does not reach the tail"
        assert self.exact.move_from is None, "a move was left half done"

# =============================================================================
# Stimulus
# =============================================================================


def random_key(rng):
    return {"l3_type": rng.choice([1, 2]), "ip_proto": rng.choice([6, 17]),
            "src_addr": rng.getrandbits(128), "dst_addr": rng.getrandbits(128),
            "src_port": rng.getrandbits(16), "dst_port": rng.getrandbits(16),
            "rx_port": rng.getrandbits(1), "vlan_id": rng.getrandbits(12)}


def random_action(rng):
    return action_word(kind=rng.randint(0, 4), channel=rng.getrandbits(4),
                       trim_len=rng.getrandbits(14), instr=rng.getrandbits(2),
                       record_index=rng.getrandbits(20))


class Stimulus:
    def __init__(self, rng, keys=12):
        self.rng = rng
        self.keys = [random_key(rng) for _ in range(keys)]
        self.tag = 0x1000

    def next_tag(self):
        self.tag += 1
        return self.tag

    def exact(self, opcode, key=None):
        key = key if key is not None else self.rng.choice(self.keys)
        return Command(opcode, self.next_tag(), key=key, action=random_action(self.rng))

    def wild(self, opcode, index=None):
        rng = self.rng
        return Command(opcode, self.next_tag(), key=random_key(rng), action=random_action(rng),
                       src_prefix=rng.randint(0, 128), dst_prefix=rng.randint(0, 128),
                       field_enable=rng.getrandbits(6),
                       wild_index=index if index is not None else rng.randint(0, 7))

    def record(self, opcode, first=None, count=None, ring_full_chance=0.0):
        rng = self.rng
        count = count if count is not None else rng.randint(1, 24)
        first = first if first is not None else rng.randint(0, RECORDS - count)
        cmd = Command(opcode, self.next_tag(), first=first, count=count)
        cmd.ring_full_chance = ring_full_chance
        return cmd

    def random_command(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.40:
            return self.exact(OP_EXACT_ADD)
        if pick < 0.62:
            return self.exact(OP_EXACT_DELETE)
        if pick < 0.74:
            return self.exact(OP_EXACT_MODIFY)
        if pick < 0.80:
            return self.wild(rng.choice([OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY]))
        if pick < 0.88:
            return self.record(rng.choice([OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET,
                                           OP_RECORD_INVALIDATE]),
                               ring_full_chance=rng.choice([0.0, 0.2]))
        if pick < 0.92:
            return Command(OP_FENCE, self.next_tag())
        if pick < 0.95:
            return Command(OP_CACHE_FLUSH, self.next_tag())
        if pick < 0.97:
            return Command(rng.choice([0x00, 0x07, 0x13, 0x21, 0x31, 0xFF]), self.next_tag())
        cmd = self.exact(OP_EXACT_ADD)
        cmd.action = (cmd.action & ~7) | rng.randint(5, 7)
        return cmd


def fill_table(env, load, ways_entries):
    """Fill the ways through the model alone, as if earlier commands had, and return the keys.

    The stash is held full while filling, so that adds take displacement paths
    and the engine starts with an empty stash of its own.
    """
    present = []
    env.model.stash = [(None, 0)] * STASH
    while len(present) < int(load * WAYS * ways_entries):
        key = random_key(env.rng)
        status, _, writes = env.model.apply(Command(OP_EXACT_ADD, 0, key=key, action=0))
        if status == DONE:
            present.append(key)
        for kind, where, word in writes:
            if kind == TOP_WRITE_SLOT:
                env.exact.ways[where] = word
            else:
                env.exact.stash[where] = word
    env.model.stash = [None] * STASH
    return present


def stress(env, level):
    """Backpressure and latency settings; level 0 is a quiet neighbourhood."""
    env.exact.ready_chance = [1.0, 0.6, 0.3][level]
    env.exact.delay = [(1, 4), (1, 40), (20, 90)][level]
    env.rcache.ready_chance = [1.0, 0.5, 0.3][level]
    env.rcache.delay = [(1, 4), (1, 80), (10, 200)][level]
    env.completion_ready_chance = [1.0, 0.5, 0.2][level]
    env.host_pause = [0.0, 0.3, 0.6][level]

# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_directed(dut):
    """Each opcode once with an outcome worked out by hand."""
    env = Env(dut, seed=1)
    await env.start()
    cocotb.start_soon(env.producer())
    stim = Stimulus(env.rng)
    key_a, key_b = stim.keys[0], stim.keys[1]
    bad_l3 = stim.exact(OP_EXACT_ADD, key_a)
    bad_l3.raw_l3 = 3
    bad_action = stim.exact(OP_EXACT_MODIFY, key_a)
    bad_action.action = action_word(kind=6)
    ipv4_add = stim.wild(OP_WILD_ADD, 3)
    ipv4_add.key["l3_type"] = 1
    ipv4_add.src_prefix, ipv4_add.dst_prefix = 24, 32
    ipv4_long = stim.wild(OP_WILD_ADD, 4)
    ipv4_long.key["l3_type"] = 1
    ipv4_long.src_prefix, ipv4_long.dst_prefix = 8, 33
    commands = [
        stim.exact(OP_EXACT_ADD, key_a),
        stim.exact(OP_EXACT_ADD, key_a),
        stim.exact(OP_EXACT_MODIFY, key_a),
        stim.exact(OP_EXACT_MODIFY, key_b),
        stim.exact(OP_EXACT_DELETE, key_b),
        stim.exact(OP_EXACT_DELETE, key_a),
        stim.exact(OP_EXACT_DELETE, key_a),
        bad_l3,
        bad_action,
        stim.wild(OP_WILD_MODIFY, 3),
        ipv4_add,
        ipv4_long,
        stim.wild(OP_WILD_MODIFY, 3),
        stim.wild(OP_WILD_DELETE, 3),
        stim.wild(OP_WILD_DELETE, 3),
        stim.wild(OP_WILD_ADD, 64),
        stim.record(OP_RECORD_EXPORT, first=100, count=5),
        stim.record(OP_RECORD_INVALIDATE, first=RECORDS - 1, count=1),
        stim.record(OP_RECORD_EXPORT_RESET, first=RECORDS - 3, count=4),
        stim.record(OP_RECORD_EXPORT, first=7, count=0),
        Command(OP_CACHE_FLUSH, stim.next_tag()),
        Command(OP_FENCE, stim.next_tag()),
        Command(0x22, stim.next_tag()),
    ]
    env.add_commands(commands)
    await env.wait_all(4000)
    env.final_checks()
    hand = [DONE, EXISTS, DONE, NOT_FOUND, NOT_FOUND, DONE, NOT_FOUND, BAD_ARG, BAD_ARG,
            NOT_FOUND, DONE, BAD_ARG, DONE, DONE, NOT_FOUND, BAD_ARG, DONE, DONE, BAD_ARG,
            BAD_ARG, DONE, DONE, BAD_OPCODE]
    assert [c.result[0] for c in commands] == hand, "model disagrees with the worked outcomes"
    assert commands[16].result[1] == 5 and commands[17].result[1] == 0


async def random_run(dut, seed, count, level, keys=24, choices=(5, 10239)):
    env = Env(dut, seed=seed, index_choices=choices)
    stress(env, level)
    await env.start()
    cocotb.start_soon(env.producer())
    stim = Stimulus(env.rng, keys=keys)
    env.add_commands([stim.random_command() for _ in range(count)])
    await env.wait_all(400 * count)
    env.final_checks()
    return env


@cocotb.test()
async def test_random_quiet(dut):
    """Random commands on a crowded table with short latencies."""
    env = await random_run(dut, seed=11, count=300, level=0)
    assert env.insert_fails > 0, "stimulus never filled a candidate set and the stash"


@cocotb.test()
async def test_random_backpressure(dut):
    """Random commands with long read latency and backpressure everywhere."""
    count = 1500 if os.environ.get("NFM_LONG") else 250
    env = await random_run(dut, seed=12, count=count, level=1)
    assert env.replans > 0, "no stale read was ever planned again"


@cocotb.test()
async def test_overlap_stale(dut):
    """Overlapped commands on one candidate set, so that younger reads go stale. The stash
    starts full, so an add into the full set searches, and a write to the set after the
    search read it makes the add plan again."""
    env = Env(dut, seed=21, index_choices=(77,))
    stress(env, 2)
    env.completion_ready_chance = 1.0
    await env.start()
    rows = PathRows(env)
    for i in range(STASH):
        env.model.stash[i], env.exact.stash[i] = rows.entry(random_key(env.rng))
    cocotb.start_soon(env.producer(burst=(8, 16), gap=(0, 2)))
    stim = Stimulus(env.rng, keys=6)
    commands = []
    for _ in range(30):
        key = env.rng.choice(stim.keys)
        commands += [stim.exact(OP_EXACT_ADD, key), stim.exact(OP_EXACT_ADD, key),
                     stim.exact(OP_EXACT_DELETE, key), stim.exact(OP_EXACT_ADD, key),
                     stim.exact(OP_EXACT_MODIFY, env.rng.choice(stim.keys)),
                     stim.exact(OP_EXACT_ADD, env.rng.choice(stim.keys))]
    env.add_commands(commands)
    await env.wait_all(200 * len(commands))
    env.final_checks()
    assert env.replans > 0, "overlap never produced a stale read"


@cocotb.test()
async def test_stale_path(dut):
    """An older delete on a younger add's path, and two paths to one free slot."""
    env = Env(dut, seed=91)
    stress(env, 2)
    env.completion_ready_chance = 1.0
    stim = Stimulus(env.rng, keys=0)
    mapping = {}
    fixed = env.hash.index
    env.hash.index = lambda key, way: mapping.get((key, way)) or fixed(key, way)

    def rule(indices):
        key = random_key(env.rng)
        for way, index in enumerate(indices):
            mapping[(key_int(key), way)] = index
        return key

    def place(key, slot):
        action = action_word(record_index=env.rng.getrandbits(20))
        env.model.ways[slot] = (key_int(key), action)
        env.exact.ways[slot] = EXACT_ENTRY.pack({"valid": 1, "key": key_int(key),
                                                 "action": ACTION.pack(action_fields(action))})

    await env.start()
    cocotb.start_soon(env.producer(burst=(8, 8), gap=(0, 0)))
    for round_index in range(16):
        base = 1000 + 64 * round_index
        # Delete on the path: the add of new_key would move victim 1 away
        row = base + 1
        new_key = rule([row] * WAYS)
        victims = [rule([row if u == w else row + 1 for u in range(WAYS)]) for w in range(WAYS)]
        for way, victim in enumerate(victims):
            place(victim, (way, row))
        # Two paths to one free slot: (1, free_row) is the only way out for the
        # way 0 rule of both sets
        free_row, first_row, second_row = base + 11, base + 21, base + 25
        for way in (2, 3):
            place(rule([base + 40 + way] * WAYS), (way, free_row))
        first = rule([first_row] * WAYS)
        second = rule([second_row] * WAYS)
        for row_used in (first_row, second_row):
            for way in range(WAYS):
                place(rule([row_used if u == way else free_row for u in range(WAYS)]), (way, row_used))
        commands = [stim.exact(OP_EXACT_DELETE, victims[1]), stim.exact(OP_EXACT_ADD, new_key),
                    stim.exact(OP_EXACT_ADD, first), stim.exact(OP_EXACT_ADD, second)]
        env.add_commands(commands)
        await env.wait_all(4000)
        statuses = [c.result[0] for c in commands]
        assert statuses[:3] == [DONE, DONE, DONE], statuses
    env.final_checks()
    assert env.replans > 0, "no plan went stale"


@cocotb.test()
async def test_cuckoo(dut):
    """Displacement paths at several depth settings on a crowded table with a full stash."""
    env = Env(dut, seed=61, index_choices=(3, 9, 10239, 8191))
    await env.start()
    cocotb.start_soon(env.producer())
    # Commands come from their own stream, so that the design's timing does not
    # change which rounds need a displacement
    stim_rng = random.Random(62)
    stim = Stimulus(stim_rng, keys=28)
    displacements = 0
    for depth, level in ((8, 1), (1, 0), (2, 2), (0, 0), (15, 1)):
        # Each depth setting runs on an empty table after a reset of the block
        env.depth = depth
        dut.csr_cmd_cuckoo_depth.value = depth
        stress(env, level)
        await env.reset_block()
        # The stash is loaded full behind the engine's back, so that its copy stays
        # empty and adds with their slots taken search for paths
        for i in range(STASH):
            key = key_int(random_key(stim_rng))
            action = random_action(stim_rng)
            env.model.stash[i] = (key, action)
            env.exact.stash[i] = EXACT_ENTRY.pack({"valid": 1, "key": key,
                                                   "action": ACTION.pack(action_fields(action))})
        commands = [stim.exact(OP_EXACT_ADD) for _ in range(20)]
        for _ in range(60):
            commands.append(stim.exact(stim_rng.choice([OP_EXACT_ADD, OP_EXACT_ADD,
                                                        OP_EXACT_DELETE, OP_EXACT_MODIFY])))
        env.add_commands(commands)
        await env.wait_all(400 * len(commands))
        env.final_checks()
        assert env.model.displacements > 0, f"depth {depth}: no add needed a displacement"
        displacements += env.model.displacements
    assert env.exact.moves > 0 and displacements > 0


class PathRows:
    """Table contents whose only way out of a new key's set is a path of a chosen length."""

    def __init__(self, env):
        self.env = env
        self.mapping = {}
        self.placed = []
        fixed = env.hash.index
        env.hash.index = lambda key, way: self.mapping.get((key, way)) or fixed(key, way)

    def rule(self, own_way, own_row, other_row):
        key = random_key(self.env.rng)
        for way in range(WAYS):
            self.mapping[(key_int(key), way)] = own_row if way == own_way else other_row
        return key

    def entry(self, key):
        action = random_action(self.env.rng)
        word = EXACT_ENTRY.pack({"valid": 1, "key": key_int(key),
                                 "action": ACTION.pack(action_fields(action))})
        return (key_int(key), action), word

    def place(self, key, slot):
        self.env.model.ways[slot], self.env.exact.ways[slot] = self.entry(key)
        self.placed.append((key, slot))

    def build(self, base, moves, stash_full):
        """Rows of full sets, one per move, then a row with only way 3 free.

        The rule at way w of row k has its other candidates in row k + 1, so
        the only way out of the new key's set is a path of exactly this many
        moves. The rules of the last row lead back to the new key's row.
        """
        env = self.env
        rows = [base + 16 * level for level in range(moves + 1)]
        new_key = self.rule(0, rows[0], rows[0])
        for level in range(moves):
            for way in range(WAYS):
                self.place(self.rule(way, rows[level], rows[level + 1]), (way, rows[level]))
        for way in range(WAYS - 1):
            self.place(self.rule(way, rows[moves], rows[0]), (way, rows[moves]))
        if stash_full:
            for i in range(STASH):
                env.model.stash[i], env.exact.stash[i] = self.entry(random_key(env.rng))
        return new_key


@cocotb.test()
async def test_cuckoo_depth_limit(dut):
    """Adds with a free stash entry or a full stash, against paths near the depth setting.

    An add whose slots are taken goes to a free stash entry without a search,
    and a stash move then takes the rule out along the path when the depth
    setting allows it. With the stash full the add searches itself.
    """
    env = Env(dut, seed=65)
    stress(env, 1)
    stim = Stimulus(env.rng, keys=0)
    rows = PathRows(env)

    await env.start()
    cocotb.start_soon(env.producer())
    # Depth setting, moves needed, stash full, outcome, moved out of the stash later
    cases = [(1, 2, False, "stash", False), (8, 2, False, "stash", True),
             (0, 2, False, "stash", False), (2, 2, True, "path", False),
             (2, 3, True, "fail", False), (8, 3, True, "path", False),
             (3, 3, False, "stash", True), (1, 3, False, "stash", False)]
    for number, (depth, moves, stash_full, outcome, drained) in enumerate(cases):
        env.depth = depth
        dut.csr_cmd_cuckoo_depth.value = depth
        await env.reset_block()
        moves_before = env.exact.moves
        stash_moves_before = env.exact.stash_moves
        new_key = rows.build(2000 + 256 * number, moves, stash_full)
        cmd = stim.exact(OP_EXACT_ADD, new_key)
        env.add_commands([cmd])
        await env.wait_all(4000)
        env.final_checks()
        (status, info), writes = cmd.result, cmd.writes
        if outcome == "path":
            assert status == DONE and info & 0xF < WAYS and info >> INFO_MOVES_LSB == moves \
                and len(writes) == moves + 1, (depth, moves, status, info, len(writes))
            assert all(kind == TOP_WRITE_SLOT for kind, _, _ in writes)
        elif outcome == "stash":
            assert (status, info) == (DONE, 4) and writes[0][:2] == (TOP_WRITE_STASH, 0), \
                (depth, moves, status, info)
        else:
            assert status == INSERT_FAIL and not writes, (depth, moves, status)
        moved = env.exact.moves - moves_before
        assert moved == (moves if outcome == "path" or drained else 0), \
            f"depth {depth}: {moved} rules moved for a path of {moves}"
        stash_moved = env.exact.stash_moves - stash_moves_before
        assert stash_moved == int(drained) and (env.model.stash[0] is None) == drained, \
            f"depth {depth}: {stash_moved} stash moves for a path of {moves}"


@cocotb.test()
async def test_replan_bound(dut):
    """An add with a two-move path while younger modifies keep writing the sets of its
    search and a stash move writes one of them. After its first re-plan no younger
    command or move writes before it, so it completes within 64 cycles of fetch plus 64
    per move, with table operations getting 48 % of lookup slots."""
    env = Env(dut, seed=67)
    env.exact.ready_chance = 0.48
    env.exact.delay = (8, 12)
    env.completion_ready_chance = 1.0
    stim = Stimulus(env.rng, keys=0)
    rows = PathRows(env)
    await env.start()
    cocotb.start_soon(env.producer(burst=(4, 4), gap=(0, 0)))
    late_adds = []
    for number in range(6):
        base = 2000 + 256 * number
        new_key = rows.build(base, 2, True)
        middle, last = base + 16, base + 32
        # The last row gets a second free slot, so that a stash move can take one and
        # leave the add its path
        del env.model.ways[(2, last)]
        del env.exact.ways[(2, last)]
        writers = [key for key, (way, row) in rows.placed if row in (middle, last)]
        # The mover's set is the middle row, so its only way out is a one-move path into
        # the last row. It enters the stash entry freed for it.
        mover = rows.rule(0, middle, middle)
        env.model.stash[STASH - 1] = None
        env.exact.stash[STASH - 1] = 0
        enter = stim.exact(OP_EXACT_ADD, mover)
        add = stim.exact(OP_EXACT_ADD, new_key)
        younger = [stim.exact(OP_EXACT_MODIFY, env.rng.choice(writers)) for _ in range(16)]
        replans, stash_moves = env.replans, env.stash_moves
        env.add_commands([enter, add] + younger)
        await env.wait_all(20000)
        assert enter.result[0] == DONE, enter.result
        # The two adds take effect in either order, and the add can find the stash entry
        # free when it goes first
        assert add.result[0] == DONE, add.result
        late, worst = late_completions(env, [add])
        dut._log.info(f"round {number}: {add.result[1] >> INFO_MOVES_LSB} moves, "
                      f"{env.replans - replans} plans made again, "
                      f"{env.stash_moves - stash_moves} stash moves, add latency margin "
                      f"{-worst} cycles")
        late_adds += late
    env.final_checks()
    assert env.replans > 0, "no plan went stale"
    assert env.stash_moves > 0, "no stash move ran beside the adds"
    assert not late_adds, f"late adds (index, cycles, moves): {late_adds}"


@cocotb.test()
async def test_walk_read_order(dut):
    """A young add with a short path beside an older add searching a long one. Walk reads go
    oldest first, and the older search has at most four reads in flight, so the short search
    still gets lookup slots: both complete as the model gives and within 64 cycles of fetch
    plus 64 per move, with table operations getting 48 % of lookup slots."""
    env = Env(dut, seed=71)
    env.exact.ready_chance = 0.48
    env.exact.delay = (8, 12)
    env.completion_ready_chance = 1.0
    stim = Stimulus(env.rng, keys=0)
    rows = PathRows(env)
    await env.start()
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(12, 20)))
    late_adds = []
    for number, (long_moves, short_moves) in enumerate(((8, 1), (7, 2), (8, 2), (6, 1))):
        base = 1000 + 512 * number
        long_key = rows.build(base, long_moves, True)
        short_key = rows.build(base + 256, short_moves, True)
        adds = [stim.exact(OP_EXACT_ADD, long_key), stim.exact(OP_EXACT_ADD, short_key)]
        env.add_commands(adds)
        await env.wait_all(20000)
        for add, moves in zip(adds, (long_moves, short_moves)):
            assert add.result[0] == DONE, add.result
            assert add.result[1] >> INFO_MOVES_LSB == moves, add.result
        late, worst = late_completions(env, adds)
        dut._log.info(f"round {number}: paths of {long_moves} and {short_moves} moves, worst "
                      f"margin {-worst} cycles")
        late_adds += late
    env.final_checks()
    assert not late_adds, f"late adds (index, cycles, moves): {late_adds}"


async def loaded_bench(dut, seed):
    """Tables 85 % full, and table operations get 48 % of lookup slots."""
    ways_entries = min(1024, WAY_DEPTH)
    env = Env(dut, seed=seed, size_log2=8, index_choices=tuple(range(ways_entries)))
    env.exact.ready_chance = 0.48
    env.exact.delay = (8, 12)
    await env.start()
    stim = Stimulus(env.rng, keys=0)
    present = fill_table(env, 0.85, ways_entries)
    return env, stim, present


@cocotb.test()
async def test_update_rate(dut):
    """Adds and deletes at 85 % load, table operations getting 48 % of lookup slots."""
    env, stim, present = await loaded_bench(dut, 81)

    cocotb.start_soon(env.producer(burst=(64, 64), gap=(0, 0)))
    start_cycle = env.cycle
    adds = 0
    for i in range(400):
        if i % 2:
            cmd = stim.exact(OP_EXACT_DELETE, present.pop(env.rng.randrange(len(present))))
        else:
            cmd = stim.exact(OP_EXACT_ADD, random_key(env.rng))
            adds += 1
        env.add_commands([cmd])
        if cmd.opcode == OP_EXACT_ADD:
            present.append(cmd.key)
    await env.wait_all(100000)
    cycles = env.cycle - start_cycle - 20
    rate = cycles / env.completed
    dut._log.info(f"{rate:.1f} cycles per add or delete at 85 % load, "
                  f"{env.insert_fails} of {adds} adds failed, "
                  f"{env.exact.moves} rules moved, {env.exact.reads} reads")
    env.final_checks()
    assert rate <= 16.0, f"{rate:.1f} cycles per table update"
    assert env.insert_fails < 0.01 * adds, f"{env.insert_fails} of {adds} adds failed"


def moves_of(cmd):
    """Moves reported by the completion of an exact add that took a path, else 0."""
    status, info = cmd.result
    if cmd.opcode == OP_EXACT_ADD and status == DONE and info & 0xF < WAYS:
        return info >> INFO_MOVES_LSB
    return 0


def late_completions(env, commands):
    """Commands completed later than 64 cycles after fetch plus 64 per move, and the worst excess."""
    late = []
    worst = None
    for cmd in commands:
        moves = moves_of(cmd)
        assert moves == cmd.displaced, f"command {cmd.index}: {moves} moves reported"
        latency = env.completion_cycles[cmd.index] - env.fetch_cycles[cmd.index]
        excess = latency - 64 - 64 * moves
        worst = excess if worst is None else max(worst, excess)
        if excess > 0:
            late.append((cmd.index, latency, moves))
    return late, worst


def latency_setup(env, stim, present, count):
    commands = []
    for i in range(count):
        if i % 2:
            cmd = stim.exact(OP_EXACT_DELETE, present.pop(env.rng.randrange(len(present))))
        else:
            cmd = stim.exact(OP_EXACT_ADD, random_key(env.rng))
            present.append(cmd.key)
        commands.append(cmd)
    return commands


LATENCY_SEEDS = [85, 3, 17, 29, 41, 53, 67, 79, 97]


@cocotb.test()
@cocotb.parametrize(seed=LATENCY_SEEDS)
async def test_completion_latency(dut, seed):
    """Completion within 64 cycles of fetch plus 64 per move, at 85 % load."""
    env, stim, present = await loaded_bench(dut, seed)
    env.add_commands(latency_setup(env, stim, present, 120))
    # One command every 32 cycles, so that the ring never queues behind itself
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(31, 31)))
    await env.wait_all(40000)
    env.final_checks()
    late, worst = late_completions(env, env.commands)
    moved = sum(moves_of(c) for c in env.commands)
    for index, _, _ in late:
        around = [(c.index, env.fetch_cycles[c.index], env.completion_cycles[c.index], moves_of(c))
                  for c in env.commands if abs(c.index - index) < 8]
        dut._log.info(f"late {index}: (index, fetch, completion, moves) nearby {around}")
    dut._log.info(f"seed {seed}: {len(late)} of {len(env.commands)} completions late, worst "
                  f"{worst} cycles past 64 + 64 per move, {moved} moves")
    assert not late, f"late completions (index, cycles, moves): {late[:5]}"


@cocotb.test()
async def test_stash_drain(dut):
    """Adds and deletes every 16 cycles at 85 % load: every completion within its bound, and the
    background moves empty the stash while the commands still arrive."""
    env, stim, present = await loaded_bench(dut, 93)
    count = 240
    env.add_commands(latency_setup(env, stim, present, count))
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(15, 15)))

    # Stash entries in use, every cycle from the middle of the stream to its last fetch
    used = []
    while len(env.fetch_cycles) < count:
        await RisingEdge(dut.clk)
        if len(env.fetch_cycles) >= count // 2:
            used.append(sum(1 for word in env.exact.stash if env.exact._entry_key(word) is not None))
    await env.wait_all(60000)
    env.final_checks()
    late, worst = late_completions(env, env.commands)
    dut._log.info(f"stash under adds and deletes every 16 cycles: peak {env.exact.stash_peak}, "
                  f"second half mean {sum(used) / len(used):.2f} and least {min(used)} entries, "
                  f"{env.stash_moves} stash moves, {env.insert_fails} insert failures, worst "
                  f"{worst} cycles past 64 + 64 per move")
    assert not late, f"late completions (index, cycles, moves): {late[:5]}"
    assert min(used) == 0, f"the stash never emptied in the second half, least {min(used)} entries"
    assert env.insert_fails == 0, f"{env.insert_fails} adds failed"


@cocotb.test()
async def test_stash_add_latency(dut):
    """Adds whose slots are taken and whose only path is longer than the largest depth go to
    the stash within 64 cycles, and stay there."""
    env = Env(dut, seed=66)
    env.exact.ready_chance = 0.48
    env.exact.delay = (8, 12)
    stim = Stimulus(env.rng, keys=0)
    rows = PathRows(env)
    await env.start()
    commands = []
    for number in range(4):
        commands.append(stim.exact(OP_EXACT_ADD, rows.build(2000 + 256 * number, 9, False)))
    env.add_commands(commands)
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(63, 63)))
    await env.wait_all(20000)
    env.final_checks()
    assert all(c.result[0] == DONE and c.result[1] & 0xF >= WAYS for c in commands), \
        [c.result for c in commands]
    assert env.stash_moves == 0, f"{env.stash_moves} rules moved out of the stash with no path"
    late, worst = late_completions(env, commands)
    dut._log.info(f"adds placed in the stash: worst {worst} cycles past 64")
    assert not late, f"late completions (index, cycles, moves): {late}"


@cocotb.test()
async def test_stash_freed_during_search(dut):
    """Adds fetched 1 to 25 cycles after a delete of a stash rule, whose slots are taken and
    whose only path is longer than the largest depth. An add that reads the stash full before
    the delete's write searches, takes the freed entry without waiting for its search, and
    completes within 64 cycles of its fetch."""
    env = Env(dut, seed=69)
    env.exact.ready_chance = 0.48
    env.exact.delay = (8, 12)
    stim = Stimulus(env.rng, keys=0)
    rows = PathRows(env)
    await env.start()
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(0, 24)))

    # Stash rules whose own sets lead nowhere within the largest depth
    stash_keys = []
    for i in range(STASH):
        key = rows.rule(0, 2000, 2000)
        env.model.stash[i], env.exact.stash[i] = rows.entry(key)
        stash_keys.append(key)

    adds = []
    for number in range(8):
        new_key = rows.build(2000 + 256 * number, DEPTH_MAX + 1, False)
        entry = env.rng.randrange(STASH)
        add = stim.exact(OP_EXACT_ADD, new_key)
        delete = stim.exact(OP_EXACT_DELETE, stash_keys[entry])
        replans = env.replans
        env.add_commands([delete, add])
        await env.wait_all(20000)
        assert delete.result == (DONE, 0), delete.result
        assert add.result == (DONE, WAYS + entry), (number, entry, add.result)
        dut._log.info(f"round {number}: delete fetched {env.fetch_cycles[delete.index]} and "
                      f"done {env.completion_cycles[delete.index]}, add fetched "
                      f"{env.fetch_cycles[add.index]} and done {env.completion_cycles[add.index]}, "
                      f"{env.replans - replans} plans made again")
        stash_keys[entry] = new_key
        adds.append(add)
    env.final_checks()
    late, worst = late_completions(env, adds)
    dut._log.info(f"adds placed in a freed stash entry: worst {worst} cycles past 64")
    assert not late, f"late completions (index, cycles, moves): {late}"


@cocotb.test()
async def test_rules_beside_export(dut):
    """A rule add and delete behind an export of 65,536 records, each within its latency."""
    env, stim, present = await loaded_bench(dut, 87)
    export = stim.record(OP_RECORD_EXPORT, first=0, count=min(65536, RECORDS),
                         ring_full_chance=0.01)
    rules = latency_setup(env, stim, present, 2)
    env.add_commands([export] + rules)
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(31, 31)))
    start = env.cycle
    while any(c.result is None for c in rules):
        await RisingEdge(dut.clk)
        assert env.cycle - start < 4000, "rule commands still waiting behind the export"
    assert export.result is None, "the export finished before the rule commands"
    await env.wait_all(80000)
    env.final_checks()
    late, worst = late_completions(env, rules)
    dut._log.info(f"rule commands behind a {export.count}-record export: worst {worst} cycles "
                  f"past 64 + 64 per move, export completed at cycle "
                  f"{env.completion_cycles[export.index]}")
    assert not late, f"late completions (index, cycles, moves): {late}"


@cocotb.test()
async def test_records(dut):
    """Record ranges with done reports out of order and refused exports."""
    env = Env(dut, seed=31)
    stress(env, 1)
    await env.start()
    cocotb.start_soon(env.producer())
    stim = Stimulus(env.rng)
    commands = []
    for _ in range(40):
        opcode = env.rng.choice([OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET, OP_RECORD_INVALIDATE])
        commands.append(stim.record(opcode, count=env.rng.randint(1, 40),
                                    ring_full_chance=env.rng.choice([0.0, 0.05, 0.5])))
        if env.rng.random() < 0.3:
            commands.append(stim.exact(OP_EXACT_ADD))
    commands.append(stim.record(OP_RECORD_EXPORT, first=RECORDS - 10, count=11))
    commands.append(stim.record(OP_RECORD_EXPORT, first=RECORDS, count=1))
    commands.append(stim.record(OP_RECORD_EXPORT, first=0, count=RECORDS + 1))
    env.add_commands(commands)
    assert any(c.expected[0] == RING_FULL for c in commands if c.expected)
    await env.wait_all(20000)
    env.final_checks()


@cocotb.test()
async def test_record_latency(dut):
    """A record command with nothing ahead of it issues its last operation within 64 + n cycles of
    fetch while the record path takes one operation per cycle."""
    env = Env(dut, seed=35)
    env.rcache.delay = (1, 4)
    await env.start()
    stim = Stimulus(env.rng)
    commands = []
    for _ in range(30):
        opcode = env.rng.choice([OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET, OP_RECORD_INVALIDATE])
        commands.append(stim.record(opcode, count=env.rng.randint(1, 300)))
    env.add_commands(commands)
    # One command at a time, each fetched after the one before has completed
    cocotb.start_soon(env.producer(burst=(1, 1), gap=(340, 340)))
    await env.wait_all(40000)
    env.final_checks()
    worst = None
    late = []
    for cmd in commands:
        if cmd.index > 0:
            assert env.completion_cycles[cmd.index - 1] < env.fetch_cycles[cmd.index], \
                f"command {cmd.index} fetched before the one ahead completed"
        excess = env.last_record_op[cmd.index] - env.fetch_cycles[cmd.index] - 64 - cmd.count
        worst = excess if worst is None else max(worst, excess)
        if excess > 0:
            late.append((cmd.index, cmd.count, excess))
    dut._log.info(f"record commands: worst {worst} cycles past 64 + n to the last operation")
    assert not late, f"record commands late (index, count, cycles over): {late[:5]}"


async def range_beside_busy_arbiter(dut, seed, load_end, packets):
    """A 60-record export while the record arbiter refuses all but one cycle of 40 until
    load_end cycles from the start, with or without packet updates offered beside it.
    Returns the cycles at which the arbiter took an operation and the end of the load."""
    env = Env(dut, seed=seed)
    await env.start()
    load_end += env.cycle
    env.rcache.busy = lambda cycle: cycle < load_end and cycle % 40 != 0
    env.rcache.packets = packets
    cocotb.start_soon(env.producer())
    stim = Stimulus(env.rng)
    export = stim.record(OP_RECORD_EXPORT, first=100, count=60)
    taken = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if value_of(dut.cmd_rcache_op_valid) and value_of(dut.cmd_rcache_op_ready):
                taken.append(env.cycle)

    cocotb.start_soon(watch())
    env.add_commands([export])
    await env.wait_all(40000)
    env.final_checks()
    assert len(taken) == export.count, f"{len(taken)} operations for {export.count} records"
    return taken, load_end


@cocotb.test()
async def test_records_paced(dut):
    """A range while the record arbiter serves packet updates in all but one cycle of 40:
    after a wait of 32 cycles, never three operations within 256 cycles. One per cycle
    again once 256 cycles have passed without such a wait."""
    pace = 256
    taken, load_end = await range_beside_busy_arbiter(dut, seed=57, load_end=3000, packets=True)
    loaded = [cycle for cycle in taken if cycle < load_end]
    close = [(first, third) for first, third in zip(loaded, loaded[2:]) if third - first < pace]
    free = [later - earlier for earlier, later in zip(taken, taken[1:]) if earlier > load_end]
    dut._log.info(f"range under load: {len(loaded)} operations before cycle {load_end} at "
                  f"{loaded}, gaps after the load {free[:4]}")
    assert len(loaded) >= 3 and not close, f"three operations within {pace} cycles: {close}"
    assert free and max(free) <= 2, f"gaps without load {free}"


@cocotb.test()
async def test_records_unpaced_without_packets(dut):
    """A range that the record arbiter refuses in all but one cycle of 40 for room alone, with
    no packet update beside it: the waits reach the age limit but never pace the range, so
    an operation is taken at every cycle the arbiter takes one."""
    taken, load_end = await range_beside_busy_arbiter(dut, seed=58, load_end=3000, packets=False)
    loaded = [cycle for cycle in taken if cycle < load_end]
    gaps = [later - earlier for earlier, later in zip(loaded, loaded[1:])]
    dut._log.info(f"range without packets: {len(loaded)} operations before cycle {load_end}, "
                  f"largest gap {max(gaps) if gaps else None}")
    assert len(loaded) >= 40 and max(gaps) <= 41, f"range paced without packet updates: gaps {gaps}"


@cocotb.test()
async def test_ring_wrap(dut):
    """Small ring across a 4 KB boundary, wrapped many times."""
    env = Env(dut, seed=41, ring_base=0x20F00, size_log2=4)
    await env.start()
    cocotb.start_soon(env.producer(burst=(1, 15), gap=(0, 5)))
    stim = Stimulus(env.rng)
    env.add_commands([stim.random_command() for _ in range(200)])
    await env.wait_all(80000)
    env.final_checks()


@cocotb.test()
async def test_read_error(dut):
    """Ring entries read with an error response complete with bad argument."""
    env = Env(dut, seed=71, size_log2=5)
    stress(env, 1)
    await env.start(error_host=True)
    cocotb.start_soon(env.producer())
    stim = Stimulus(env.rng)
    commands = []
    for _ in range(150):
        cmd = stim.random_command()
        cmd.read_error = env.rng.random() < 0.15
        commands.append(cmd)
    env.add_commands(commands)
    await env.wait_all(60000)
    env.final_checks()
    errors = sum(1 for c in commands if c.read_error)
    assert env.memory.error_beats == errors and env.read_error_pulses == errors, \
        f"{env.read_error_pulses} error pulses for {errors} error beats"


@cocotb.test()
async def test_reset_midstream(dut):
    """Reset with commands in flight, then a new ring from the first cycle."""
    env = Env(dut, seed=51)
    stress(env, 1)
    await env.start()
    cocotb.start_soon(env.producer())
    stim = Stimulus(env.rng)
    env.add_commands([stim.random_command() for _ in range(120)])
    start = env.cycle
    while env.completed < 30:
        await RisingEdge(dut.clk)
        assert env.cycle - start < 40000, "watchdog before reset"
    await ClockCycles(dut.clk, env.rng.randint(0, 20))
    assert env.completed < len(env.commands), "reset came after the traffic"
    await env.reset_block()
    env.add_commands([stim.random_command() for _ in range(120)])
    await env.wait_all(60000)
    env.final_checks()

# =============================================================================
# pytest entry
# =============================================================================


SMALL_SIZES = {"EXACT_WAY_DEPTH": 256, "EXACT_STASH_DEPTH": 4, "RECORD_COUNT": 65536}
SMALL_TESTS = ["test_directed", "test_random_quiet", "test_cuckoo", "test_records",
               "test_update_rate"]

if "COCOTB_TEST_MODULES" not in os.environ:
    def sources():
        sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
        import nfm_runner

        files = nfm_runner.read_file_list("nfm_cmd")
        files.append(str(nfm_runner.RTL / "check" / "nfm_cmd_checker.sv"))
        files.append(str(nfm_runner.RTL / "check" / "nfm_cmd_formal_checker.sv"))
        files.append(str(nfm_runner.RTL / "check" / "nfm_cmd_visibility_checker.sv"))
        return nfm_runner, files

    def test_nfm_cmd():
        nfm_runner, files = sources()
        nfm_runner.run(
            toplevel="nfm_cmd",
            test_module="test_nfm_cmd",
            sources=files,
            test_dir=Path(__file__).resolve().parent,
        )

    def test_nfm_cmd_small():
        """The tests that do not place rules by hand, at the reduced layout sizes."""
        nfm_runner, files = sources()
        if os.environ.get("NFM_TESTCASE"):
            return
        nfm_runner.run(
            toplevel="nfm_cmd",
            test_module="test_nfm_cmd",
            sources=files,
            test_dir=Path(__file__).resolve().parent,
            parameters=SMALL_SIZES,
            testcase=SMALL_TESTS,
            extra_env={"NFM_EXACT_WAY_DEPTH": "256", "NFM_EXACT_STASH_DEPTH": "4",
                       "NFM_RECORD_COUNT": "65536"},
            build_name="nfm_cmd_small",
        )
