# =============================================================================
# test_nfm_record_load.py : all-miss traffic on a cache of dirty lines
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402
from test_nfm_targets import add_rules  # noqa: E402

SEED = 20261226
SHORT_CYCLES = 3000
TRACKERS = 64
LINES = 8192
RECORD_SPAN = 65536

# Record path budget
LIFETIME_BUDGET = 123
MISS_RATE = 0.5176

# Occupancy is sampled once the first fills have returned
RAMP_CYCLES = 256
EXPORT_CHANNEL = 3
EXPORT_RECORDS = 64
BACKLOG_STEP = 8


def traffic_record(number):
    """Records above the filled range, spread over the rest of 65,536 so that consecutive
    frames take different sets."""
    return LINES + (number * 40503) % (RECORD_SPAN - LINES)


def overload_drops(counters, port):
    return counters[m.CNT_OVERLOAD_NO_CELL + port] + counters[m.CNT_OVERLOAD_FIFO + port]

# =============================================================================
# Dirty cache, then all-miss traffic
# =============================================================================


@pyuvm.test()
class NoOverloadDirtyCache(NfmBaseTest):
    """Both ports at line rate with 60-byte frames, each a NetFlow update of its own record,
    on a cache whose every line is valid and dirty, so that every access misses and every miss
    evicts a dirty line. An invalidate of records 0 to 8,191 fills the cache before the
    traffic: it writes whole lines without a DRAM read, and the eight records of each set
    take its eight ways. The run is at full size on the shared build. A build with 64 sets
    runs in a third of the cycles, but it needs a Verilator build of its own, which takes
    about as long as the cycles it saves, and at full size the budget applies as written.

    Occupancy is measured at the DRAM port. A read is outstanding from its AR handshake to its
    R beat and a write from its AW handshake to its B response. A tracker is taken before its
    read is issued and freed after its chain has replayed, and a write-back slot is taken at
    the eviction read, so the port figures are lower bounds of tracker and slot occupancy."""

    # An export and a cache flush at the start of the measured window
    window_export = False
    window_flush = False

    async def body(self):
        env = self.env
        cycles = int(os.environ.get("NFM_TARGET_CYCLES", SHORT_CYCLES))
        per_port = int(cycles / tb.wire_cycles(60))
        frame_count = 2 * per_port
        env.cycle_limit = 400_000
        rng = random.Random(SEED)
        occupancy = tb.DramOccupancy(env, TRACKERS)
        await env.configure(rings=(EXPORT_CHANNEL, m.COMPLETION_RING))
        await env.commands.configure(size_log2=12)

        # DRAM before software: unknown data under the filled range, empty traffic records
        records = [traffic_record(number) for number in range(frame_count)]
        env.check(len(set(records)) == frame_count and min(records) >= LINES,
                  "traffic records overlap each other or the filled range")
        for index in range(LINES):
            env.dram.write_record(index, bytes(rng.randrange(256) for _ in range(64)))
        for index in records:
            env.dram.write_record(index, bytes(64))

        # Fill, with the rules added meanwhile
        fill = await env.commands.submit(m.record_command(m.OP_RECORD_INVALIDATE, 0, 0, LINES))
        flows = [[Flow(port, number, kind=1) for number in range(per_port)] for port in range(2)]
        # The ports alternate in the merge
        rules = [(flows[port][number].key(), record_action(records[2 * number + port], EXPORT_CHANNEL))
                 for port in range(2) for number in range(per_port)]
        adds = await add_rules(env, rules)
        await env.commands.wait(fill)
        failed = sum(1 for command in adds if command.completion["flags"] != m.DONE)
        env.check(failed == 0, f"{failed} of {len(adds)} rule adds failed")
        env.check(occupancy.total_reads == 0 and occupancy.total_writes == 0,
                  f"the fill made {occupancy.total_reads} DRAM reads and {occupancy.total_writes} "
                  f"writes, so it did not leave {LINES} dirty lines")
        before = await env.csr.counters()

        # Traffic
        frames = [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(2)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(2)]

        # Frames taken whose DRAM read is not issued yet
        backlog = []

        async def sample():
            while True:
                backlog.append(sum(env.frames_done) - occupancy.total_reads)
                await ClockCycles(env.dut.clk, BACKLOG_STEP)

        sampler = cocotb.start_soon(sample())
        await ClockCycles(env.dut.clk, RAMP_CYCLES)
        occupancy.start()
        window = flush = None
        if self.window_export:
            # Every record here takes one update, so an exported image equals the model's
            env.rings.watched.add(EXPORT_CHANNEL)
            window = tb.RangeExport(env, LINES, EXPORT_RECORDS, quiet=False)
            await window.submit()
        if self.window_flush:
            flush = await env.commands.submit(m.simple_command(m.OP_CACHE_FLUSH, 0))
        for sender in senders:
            await sender
        last_sent = env.cycle
        occupancy.stop()
        sampler.cancel()
        load = occupancy.summary()
        quarter = max(len(backlog) // 4, 1)
        backlog_peaks = [max(backlog[part * quarter:(part + 1) * quarter] or [0]) for part in range(4)]
        if window is not None:
            await window.finish(100000)
        if flush is not None:
            await env.commands.wait(flush, 100000)
        await env.drain(100000)
        await env.fence(100000)
        await env.wait_until(lambda: occupancy.idle() and env.cycle - occupancy.last_event > 256,
                             100000, "the DRAM port to go quiet")
        after = await env.csr.counters()
        traffic_reads, traffic_writes = occupancy.total_reads, occupancy.total_writes

        # Flush, then every record in DRAM against the model
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=100000)
        flush_writes = occupancy.total_writes - traffic_writes
        wrong = [index for index in range(LINES)
                 if env.dram.read_record(index) != env.model.records.get(index)]
        env.check(not wrong, f"{len(wrong)} invalidated records differ from the model in DRAM, "
                             f"first {wrong[:4]}")

        # Each frame has its own record, so the record tells whether it was dropped
        dropped = [0, 0]
        traffic = set(records)
        for result in env.results:
            index = result.action.record_index if result.action else None
            if result.fate != "aggregated" or index not in traffic:
                env.fail(f"port {result.port}: frame with fate {result.fate} outside the traffic")
                continue
            image = env.dram.read_record(index)
            if image == env.model.records.get(index):
                continue
            if image == bytes(64):
                dropped[result.port] += 1
                env.model.records.set(index, image)
                env.model.counters[m.CNT_AGGREGATED] -= 1
                env.model.counters[m.CNT_EXACT_HIT] -= 1
                continue
            env.fail(f"record {index} differs from the model in DRAM\n"
                     f"  seen     {image.hex()}\n  expected {env.model.records.get(index).hex()}")
        overload_counters = [base + port for base in (m.CNT_OVERLOAD_NO_CELL, m.CNT_OVERLOAD_FIFO)
                             for port in range(m.PORTS)]
        counters = await env.finish(skip=overload_counters)
        for port in range(m.PORTS):
            env.check(env.frames_done[port] == per_port,
                      f"port {port}: {env.frames_done[port]} of {per_port} frames taken")
            env.check(overload_drops(counters, port) == dropped[port],
                      f"port {port}: overload counters {overload_drops(counters, port)}, "
                      f"records left empty {dropped[port]}")

        # Every update a miss, and without a flush in the window every miss a dirty eviction.
        # An export operation can miss, hit, or fetch the line that its record's update hits.
        aggregated = frame_count - sum(dropped)
        exported = EXPORT_RECORDS if self.window_export else 0
        misses = after[m.CNT_CACHE_MISS] - before[m.CNT_CACHE_MISS]
        hits = after[m.CNT_CACHE_HIT] - before[m.CNT_CACHE_HIT]
        env.check(misses + hits == aggregated + exported and hits <= exported,
                  f"CACHE_MISS {misses} and CACHE_HIT {hits} for {aggregated} updates of records "
                  f"not cached and {exported} export operations")
        env.check(aggregated <= traffic_reads <= aggregated + exported,
                  f"{traffic_reads} DRAM reads for {aggregated} updates of records not cached and "
                  f"{exported} export operations")
        if window is None and flush is None:
            env.check(traffic_writes == traffic_reads,
                      f"{traffic_writes} DRAM writes for {traffic_reads} misses on dirty lines")
            env.check(flush_writes == LINES, f"the flush wrote {flush_writes} of {LINES} dirty lines")
        env.check(counters[m.CNT_WRITEBACKS] == occupancy.total_writes,
                  f"WRITEBACKS {counters[m.CNT_WRITEBACKS]}, DRAM writes {occupancy.total_writes}")

        # Occupancy against the budget
        mean_lifetime = load["lifetime_mean"]
        read_rate = load["reads"] / max(load["cycles"], 1)
        env.check(load["read_peak"] <= TRACKERS,
                  f"{load['read_peak']} DRAM reads outstanding, {TRACKERS} trackers")
        env.check(load["write_peak"] <= TRACKERS,
                  f"{load['write_peak']} DRAM writes outstanding, {TRACKERS} write-back slots")
        env.check(load["reads"] > 0 and mean_lifetime <= LIFETIME_BUDGET,
                  f"mean read lifetime {mean_lifetime:.1f} cycles at the DRAM port, budget "
                  f"{LIFETIME_BUDGET} for a whole tracker lifetime")
        overload = sum(dropped)
        lines = [
            f"dirty-cache all-miss{' with export' if window else ''}{' with flush' if flush else ''}: "
            f"{frame_count} frames of 60 bytes in {last_sent - start} cycles on {LINES} dirty lines, "
            f"overload drops {overload} (port 0 {dropped[0]}, port 1 {dropped[1]}), "
            f"DRAM reads {traffic_reads}, writes {traffic_writes}, final flush writes {flush_writes}",
            f"  DRAM port over {load['cycles']} cycles from cycle {RAMP_CYCLES} of the traffic: "
            f"reads {load['reads']} ({read_rate:.4f} per cycle, budget {MISS_RATE}), outstanding "
            f"reads peak {load['read_peak']} mean {load['read_mean']:.1f} (budget "
            f"{TRACKERS} trackers), read lifetime mean {mean_lifetime:.1f} min "
            f"{load['lifetime_min']} max {load['lifetime_max']} (budget {LIFETIME_BUDGET}), "
            f"outstanding writes peak {load['write_peak']} mean {load['write_mean']:.1f}",
            f"  frames taken with no DRAM read yet, peak by quarter of the traffic {backlog_peaks}, "
            f"at the end {backlog[-1] if backlog else 0}"]
        if window is not None:
            lines.append(f"  export of {EXPORT_RECORDS} records from cycle {RAMP_CYCLES} of the traffic "
                         f"completed at {window.command.done_cycle - start}, info {window.info}")
        if flush is not None:
            lines.append(f"  flush from cycle {RAMP_CYCLES} of the traffic completed at "
                         f"{flush.done_cycle - start}")
        report(env, lines)
        env.check(overload == 0, f"{overload} overload drops on a cache of dirty lines")


@pyuvm.test()
class NoOverloadDirtyCacheExport(NoOverloadDirtyCache):
    """The same with an export of 64 records and a cache flush issued as the window starts, as
    in the target run, so that both run while every miss evicts a dirty line."""

    window_export = True
    window_flush = True

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    # One simulation per test on the shared build
    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_record_load"))
    def test_nfm_record_load(testcase):
        run_module("test_nfm_record_load", testcase=testcase)
