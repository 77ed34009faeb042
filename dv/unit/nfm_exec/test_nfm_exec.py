# =============================================================================
# test_nfm_exec.py : record execution tests on stage signals, RTL only
# =============================================================================

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(HERE.parent / "nfm_rcache"))

from rcache_env import pack_op, unpack_export  # noqa: E402
from rcache_model import (  # noqa: E402
    REASON_EXPORT,
    REASON_EXPORT_RESET,
    REASON_INACTIVE,
    ROP_EXPORT,
    ROP_EXPORT_RESET,
    ROP_INVALIDATE,
    ROP_TIMEOUT,
    ROP_UPDATE,
    apply_update,
    empty,
    reset_record,
    timeout_reason,
)

SEED = 20261231
LINE_W = 13
PTP_STEP = 3


class CheckFailure(AssertionError):
    pass


def pack_exec_op(op, line):
    return (pack_op(op) << 2) << LINE_W | line


class ExecEnv:
    """Drives both input ports and checks every line write against the model."""

    def __init__(self, dut, seed, lines):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = {line: bytearray(self.rng.randbytes(64)) for line in lines}
        self.model = {line: bytearray(data) for line, data in self.memory.items()}
        self.cycle = 0
        self.flight = deque()
        self.advanced = 0
        self.e0_holds = 0
        self.in_flight = {line: 0 for line in lines}
        self.claim_last = None
        self.grant_rate = 0.7
        self.returns = 0
        self.refusals = 0
        self.inactive = 0
        self.active = 0
        self.exports = 0
        self.checked = 0
        self.held = None
        self.replay = deque()
        self.replay_offer = None

    def ptp(self, cycle):
        return (1 << 40) + PTP_STEP * cycle

    async def start(self):
        d = self.dut
        d.rst_n.value = 1
        await Timer(1, unit="ns")
        d.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(d.clk, 2, unit="ns").start()
        for name in ("track_exec_valid", "data_exec_valid", "out_exec_claim_grant",
                     "track_exec_first", "track_exec_op", "data_exec_op", "track_exec_data",
                     "data_exec_data"):
            getattr(d, name).value = 0
        d.csr_exec_inactive_timeout.value = 0
        d.csr_exec_active_timeout.value = 0
        for _ in range(3):
            await FallingEdge(d.clk)
            self.cycle += 1
        d.rst_n.value = 1

    async def step(self, limit):
        d = self.dut
        await FallingEdge(d.clk)
        self.cycle += 1
        if self.cycle > limit:
            raise CheckFailure(f"watchdog: {limit} cycles")
        d.ptp_time.value = self.ptp(self.cycle)
        d.csr_exec_inactive_timeout.value = self.inactive
        d.csr_exec_active_timeout.value = self.active

        # The line offered includes a write made in this cycle, as the data stage does
        write_line = None
        if int(d.exec_write_valid.value):
            write_line = int(d.exec_write_line.value)
            self.memory[write_line] = bytearray(
                int(d.exec_write_data.value).to_bytes(64, "little"))

        grant = 0
        if int(d.exec_out_claim_valid.value):
            grant = int(self.rng.random() < self.grant_rate)
        d.out_exec_claim_grant.value = grant

        if self.replay_offer is None and self.replay:
            self.replay_offer = self.replay.popleft()
        d.track_exec_valid.value = int(self.replay_offer is not None)
        if self.replay_offer is not None:
            op, line, first = self.replay_offer
            d.track_exec_op.value = pack_exec_op(op, line)
            d.track_exec_first.value = int(first)
            data = self.memory[line] if first else self.rng.randbytes(64)
            d.track_exec_data.value = int.from_bytes(data, "little")
        d.data_exec_valid.value = int(self.held is not None)
        if self.held is not None:
            op, line = self.held
            d.data_exec_op.value = pack_exec_op(op, line)
            d.data_exec_data.value = int.from_bytes(self.memory[line], "little")

        await ReadOnly()
        self.sample()

    def note_e0(self):
        """An operation held in E0 behind a reset of its line takes the time of
        the cycle before it leaves E0."""
        d = self.dut
        if int(d.e0_advance.value):
            self.flight[self.advanced][2] = self.cycle - 1
            self.advanced += 1
        elif int(d.e0_valid_q.value):
            self.e0_holds += 1

    def entry_cycle(self, recorded):
        self.advanced -= 1
        return recorded

    def sample(self):
        d = self.dut
        self.note_e0()
        if self.replay_offer is not None and int(d.exec_track_ready.value):
            op, line, _ = self.replay_offer
            self.flight.append([op, line, None])
            self.replay_offer = None
        if self.held is not None and int(d.exec_data_ready.value):
            op, line = self.held
            self.flight.append([op, line, None])
            self.held = None

        # Every claim is decided in its cycle, and its operation is written in the next
        claim = None
        if int(d.exec_out_claim_valid.value):
            claim = (int(d.exec_out_claim_channel.value), int(d.out_exec_claim_grant.value))
        export = None
        if int(d.exec_out_export_valid.value):
            export = unpack_export(int(d.exec_out_export.value))
        done = None
        if int(d.exec_cmd_done_valid.value):
            done = (int(d.exec_cmd_done_slot.value), int(d.exec_cmd_done_exported.value),
                    int(d.exec_cmd_done_ring_full.value))
        retry = int(d.exec_export_retry.value)
        returned = int(d.exec_out_reserve_return.value)

        if int(d.exec_write_valid.value):
            op, line, entry_cycle = self.flight.popleft()
            entry_cycle = self.entry_cycle(entry_cycle)
            if int(d.exec_write_line.value) != line:
                raise CheckFailure(f"write of line {int(d.exec_write_line.value)}, expected {line}")
            self.in_flight[line] -= 1
            self.check(op, line, entry_cycle, self.claim_last, export, done, retry, returned)
            data = int(d.exec_write_data.value).to_bytes(64, "little")
            if data != bytes(self.model[line]):
                raise CheckFailure(f"line {line} after {op}: {data.hex()} model "
                                   f"{bytes(self.model[line]).hex()}")
            self.checked += 1
        elif export is not None or done is not None or returned:
            raise CheckFailure("export, done or return without a line write")
        self.claim_last = claim

    def check(self, op, line, entry_cycle, claim, export, done, retry, returned):
        rec = self.model[line]
        kind = op["kind"]
        now = self.ptp(entry_cycle)
        reason = None
        need = False
        if kind in (ROP_EXPORT, ROP_EXPORT_RESET):
            need = not empty(rec)
            reason = REASON_EXPORT if kind == ROP_EXPORT else REASON_EXPORT_RESET
        elif kind == ROP_TIMEOUT:
            reason = timeout_reason(rec, now, self.inactive, self.active)
            need = reason is not None
        if need != (claim is not None):
            raise CheckFailure(f"{op}: claim {claim}, expected one {need}")
        granted = need and claim[1] == 1
        if need and claim[0] != rec[1] & 0xF:
            raise CheckFailure(f"claim on channel {claim[0]}")
        if granted:
            if export is None or export["reason"] != reason or export["image"] != bytes(rec) \
                    or export["timestamp"] != now or export["record_index"] != op["record_index"]:
                raise CheckFailure(f"{op}: export {export} expected reason {reason}")
            self.exports += 1
        elif export is not None:
            raise CheckFailure(f"{op}: export without credit")
        if kind in (ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE):
            if done != (op["cmd_slot"], int(granted), int(need and not granted)):
                raise CheckFailure(f"{op}: done {done}")
        elif done is not None:
            raise CheckFailure(f"{op}: unexpected done")
        if retry != int(kind == ROP_TIMEOUT and need and not granted):
            raise CheckFailure(f"{op}: retry {retry}")

        # An operation issued with a reservation uses it for its entry or returns it
        reserved = kind in (ROP_EXPORT, ROP_EXPORT_RESET, ROP_TIMEOUT)
        if returned != int(reserved and not granted):
            raise CheckFailure(f"{op}: reservation return {returned}, granted {granted}")
        self.returns += returned
        self.refusals += int(need and not granted)

        if kind == ROP_UPDATE:
            apply_update(rec, op["instr"], op["channel"], op["frame_len"], op["timestamp"],
                         op["tcp_flags"])
        elif kind == ROP_INVALIDATE:
            rec[:] = bytes(64)
        elif granted and (kind == ROP_EXPORT_RESET or reason == 3):
            reset_record(rec)
        elif granted and reason == REASON_INACTIVE:
            rec[:] = bytes(64)

    def random_op(self, line):
        rng = self.rng
        kind = rng.choices((ROP_UPDATE, ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE,
                            ROP_TIMEOUT), weights=(12, 1, 1, 1, 2))[0]
        instr, channel = self.rules[line]
        if rng.random() < 0.03:
            instr, channel = rng.randrange(4), rng.randrange(16)
        stamp = self.ptp(self.cycle) - rng.choice((0, 5, 300, 9000, 1 << 33))
        return {"kind": kind, "record_index": line * 7, "instr": instr, "channel": channel,
                "frame_len": rng.randint(60, 16383), "timestamp": stamp,
                "tcp_flags": rng.randrange(256), "cmd_slot": rng.randrange(4)}


async def run_random(dut, seed, count, held_rate, chain_rate, inactive=3000, active=20_000,
                     env_class=ExecEnv):
    lines = [3, 4, 8000, 8191]
    env = env_class(dut, seed, lines)
    env.rules = {line: (env.rng.randrange(4), env.rng.randrange(16)) for line in lines}
    env.inactive = inactive
    env.active = active
    await env.start()
    rng = env.rng
    limit = count * 12 + 500
    issued = 0
    while issued < count or env.flight or env.held or env.replay or env.replay_offer:
        if issued < count:
            # A chain starts only on a line with nothing in flight, like a fill
            if env.held is None and rng.random() < held_rate:
                line = rng.choice(lines)
                busy = any(item[1] == line for item in env.replay) or (
                    env.replay_offer is not None and env.replay_offer[1] == line)
                if not busy:
                    env.held = (env.random_op(line), line)
                    env.in_flight[line] += 1
                    issued += 1
            if not env.replay and env.replay_offer is None and rng.random() < chain_rate:
                idle = [line for line in lines if env.in_flight[line] == 0
                        and (env.held is None or env.held[1] != line)]
                if idle:
                    line = rng.choice(idle)
                    for position in range(rng.randint(1, 6)):
                        env.replay.append((env.random_op(line), line, position == 0))
                        env.in_flight[line] += 1
                        issued += 1
        await env.step(limit)
    dut._log.info(f"{env.checked} line writes checked, {env.exports} exports, "
                  f"{env.refusals} refused, {env.returns} reservations returned, "
                  f"{env.e0_holds} cycles held in E0")
    if env.checked < count:
        raise CheckFailure(f"only {env.checked} of {count} operations written")
    if env.exports == 0 or env.refusals == 0 or env.returns == env.refusals:
        raise CheckFailure("exports, refusals and returns without a refusal not all seen")
    if env.e0_holds == 0:
        raise CheckFailure("no operation was held in E0 behind a reset of its line")


# These tests read the E0 stage signals, so they run on the RTL only.
# test_nfm_exec_ports.py holds the port-only tests that also run on a netlist.

@cocotb.test()
async def test_back_to_back_held(dut):
    await run_random(dut, SEED + 1, 3000, 0.95, 0.0)


@cocotb.test()
async def test_replay_and_held_mixed(dut):
    await run_random(dut, SEED + 2, 3000, 0.6, 0.3)


@cocotb.test()
async def test_sparse_traffic(dut):
    await run_random(dut, SEED + 3, 1500, 0.3, 0.05)


@cocotb.test()
async def test_back_to_back_held_second_seed(dut):
    await run_random(dut, SEED + 4, 3000, 0.95, 0.0)


@cocotb.test()
async def test_timeouts_near_threshold(dut):
    """Timeouts of a few cycles, so that checks are decided close to their threshold and a
    wrong *now* shows."""
    await run_random(dut, SEED + 6, 3000, 0.8, 0.1, inactive=60, active=240)


@cocotb.test()
async def test_replay_and_held_second_seed(dut):
    await run_random(dut, SEED + 5, 3000, 0.6, 0.3)


# =============================================================================
# pytest entry point
# =============================================================================

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_nfm_exec():
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_exec")
        sources.append(str(nfm_runner.RTL / "check" / "nfm_exec_checker.sv"))
        nfm_runner.run(
            toplevel="nfm_exec",
            test_module="test_nfm_exec",
            sources=sources,
            test_dir=HERE,
        )
