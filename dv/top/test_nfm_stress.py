# =============================================================================
# test_nfm_stress.py : stash churn and slow host under full traffic
# =============================================================================

import os
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, RangeExport, report  # noqa: E402
from test_nfm_commands import SlotSolver, latency_lines  # noqa: E402
from test_nfm_targets import add_rules, all_miss_traffic, check_touched_records, overload_drops  # noqa: E402

SEED = 20261225
LONG = os.environ.get("NFM_LONG") == "1"
SHORT_CYCLES = 3000
SHORT_RULES = 2000
UPDATE_INTERVAL = 16
STASH_DELETE_SHARE = 0.25
OCCUPANCY_BUCKET = 2000

TRAFFIC_CHANNEL = 3
TIMEOUT_CHANNEL = 5
RESET_CHANNEL = 6
TIMEOUT_FIRST = 200_000
RESET_FIRST = 300_000
INACTIVE_NS = 50_000
HOST_BEAT_PERIOD = 4
STALL_CYCLES = 1000
STALL_EXPORT_RECORDS = 512
# Frames that reach the last beat this close to the end of a stall may still be in the pipeline
PIPELINE_CYCLES = 300


def setting(name, default):
    return int(os.environ.get(name, default))


def write_cycle(env, command):
    fetch = env.host.read_if.fetch_cycle.get(command.address, -1)
    return fetch, (fetch + command.latency if command.latency >= 0 and fetch >= 0 else -1)

# =============================================================================
# 1. Stash occupancy from add completions
# =============================================================================


class StashView:
    """Stash entries as the add completions report them. A delete of a key reported in the
    stash frees its entry, and an add reported in an entry still holding an undeleted key
    shows that the key was moved out in the background. Whether a stash entry was free when
    an add read the table is decided afterwards, from the write cycles of all completions."""

    def __init__(self):
        self.holder = [None] * m.STASH_ENTRIES
        self.entry_of = {}
        self.claims = defaultdict(list)
        self.frees = defaultdict(list)
        self.searches = []
        self.placements = []
        self.moved_out = []
        self.timeline = []

    def add_done(self, key, fetch, written, status, place, moves):
        if status == m.DONE and place >= 4:
            entry = place - 4
            if self.holder[entry] is not None:
                self.moved_out.append((written, self.holder[entry]))
                self.entry_of.pop(self.holder[entry], None)
            self.holder[entry] = key
            self.entry_of[key] = entry
            self.claims[entry].append((fetch, written))
            self.placements.append((fetch, written, entry))
        elif status == m.INSERT_FAIL or (status == m.DONE and moves > 0):
            self.searches.append((fetch, written, status, moves))
        self.timeline.append((written, self.occupied()))

    def delete_done(self, key, written):
        entry = self.entry_of.pop(key, None)
        if entry is not None and self.holder[entry] == key:
            self.holder[entry] = None
            self.frees[entry].append(written)

    def occupied(self):
        return sum(1 for holder in self.holder if holder is not None)

    def free_at(self, entry, fetch, written):
        """Whether the entry was surely free when an add fetched at `fetch` and written at
        `written` read the table: a delete freed it before the fetch, and no add that could
        have taken effect before this one's completion claimed it after that delete."""
        for freed in self.frees[entry]:
            if freed >= fetch:
                continue
            if not any(claim_fetch < written and claim_written > freed
                       for claim_fetch, claim_written in self.claims[entry]):
                return True
        return False

    def violations(self):
        lines = []
        for fetch, written, status, moves in self.searches:
            free = [entry for entry in range(m.STASH_ENTRIES) if self.free_at(entry, fetch, written)]
            if free:
                lines.append(f"add fetched at {fetch} completed with status {status} after {moves} moves "
                             f"while stash entries {free} were free")
        for fetch, written, entry in self.placements:
            lower = [other for other in range(entry) if self.free_at(other, fetch, written)]
            if lower:
                lines.append(f"add fetched at {fetch} took stash entry {entry} while entries {lower} "
                             f"were free")
        return lines

    def buckets(self, start, size):
        """Fewest and most entries known held, stash placements and moves out, per bucket."""
        rows = defaultdict(lambda: [m.STASH_ENTRIES, 0, 0, 0, 0])
        for cycle, held in self.timeline:
            row = rows[(cycle - start) // size]
            row[0], row[1] = min(row[0], held), max(row[1], held)
        for _, written, _ in self.placements:
            rows[(written - start) // size][2] += 1
        for written, _ in self.moved_out:
            rows[(written - start) // size][3] += 1
        for _, written, _, _ in self.searches:
            rows[(written - start) // size][4] += 1
        return [f"    cycles {size * bucket}+: held {row[0]} to {row[1]}, stash placements {row[2]}, "
                f"moved out {row[3]}, path searches {row[4]}" for bucket, row in sorted(rows.items())
                if bucket >= 0]


@pyuvm.test()
class StashChurn(NfmBaseTest):
    """Adds and deletes every 16 cycles at 85 % table load under lookups at full rate on both
    ports, with the stash full when the churn starts. Every completion must meet its latency
    bound, fewer than 1 % of adds may fail, and every add must follow steps 2 and 3 of the
    insertion rule against the stash entries the completions show to be free."""

    async def body(self):
        env = self.env
        cycles = setting("NFM_TARGET_CYCLES", SHORT_CYCLES)
        load = setting("NFM_TABLE_RULES", SHORT_RULES)
        rng = random.Random(SEED)
        env.cycle_limit = 40_000_000
        # A frame that misses its rule shows up as a whole delivery on ring 15
        whole = m.Action(kind=m.ACT_WHOLE, channel=15).word()
        await env.configure(size_log2=20, commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: whole})
        await env.commands.configure(size_log2=12)
        await env.wait_exact_clear()
        drop = m.Action(kind=m.ACT_DROP)
        await self.before_fill(rng, drop)

        # Table fill
        stable = [Flow(0, number, kind=1) for number in range(512)]
        filler = [m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0B000000 + number),
                            dst_addr=m.ipv4_mapped(0x0C000000 + number), src_port=number & 0xFFFF,
                            dst_port=7) for number in range(max(load - len(stable), 0))]
        fill = await add_rules(env, [(flow.key(), drop) for flow in stable] + [(key, drop) for key in filler])
        env.check(all(command.completion["flags"] == m.DONE for command in fill[:len(stable)]),
                  "a stable rule could not be added")
        live = [key for key, command in zip(filler, fill[len(stable):])
                if command.completion["flags"] == m.DONE]
        fill_failures = sum(1 for command in fill if command.completion["flags"] == m.INSERT_FAIL)

        # Stash fill: keys solved onto four slots that hold rules. No delete has run, so every
        # slot the model has seen taken is still taken.
        solver = SlotSolver(rng)
        stash_keys = []
        while len(stash_keys) < m.STASH_ENTRIES:
            key = solver.key(await self.taken_slots(solver, rng, drop))
            if key.pack() not in env.model.exact.rules and key not in stash_keys:
                stash_keys.append(key)

        view = StashView()
        updates, opening = [], []
        live_keys = {key.pack(): key for key in live}

        def add_done(command, status, info):
            place, moves = m.completion_place(m.OP_EXACT_ADD, status, info)
            fetch, written = write_cycle(env, command)
            view.add_done(command.key.pack(), fetch, written, status, place, moves)
            if status == m.DONE:
                live.append(command.key)
                live_keys[command.key.pack()] = command.key

        def delete_done(command, status, info):
            view.delete_done(command.key.pack(), write_cycle(env, command)[1])

        # Churn under full-rate lookups of the stable rules from both ports, opened by the adds
        # that fill the stash
        per_port = int(cycles / tb.wire_cycles(60))
        frames = [[tb.SentFrame(port, rng.choice(stable).frame(60)) for _ in range(per_port)]
                  for port in range(m.PORTS)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(m.PORTS)]
        next_key = len(filler)
        while env.cycle - start < cycles:
            issue = start + UPDATE_INTERVAL * (len(updates) + 1)
            if env.cycle < issue:
                await ClockCycles(env.dut.clk, issue - env.cycle)
            in_stash = sorted(packed for packed in view.entry_of if packed in live_keys)
            if len(opening) < len(stash_keys):
                key = stash_keys[len(opening)]
                data, check = m.exact_command(m.OP_EXACT_ADD, 0, key, drop), add_done
            elif in_stash and rng.random() < STASH_DELETE_SHARE:
                key = live_keys.pop(rng.choice(in_stash))
                live.remove(key)
                data, check = m.exact_command(m.OP_EXACT_DELETE, 0, key), delete_done
            elif rng.random() < 0.5 or not live:
                key = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0B000000 + next_key),
                                dst_addr=m.ipv4_mapped(0x0C000000 + next_key), src_port=next_key & 0xFFFF,
                                dst_port=7)
                next_key += 1
                data, check = m.exact_command(m.OP_EXACT_ADD, 0, key, drop), add_done
            else:
                key = live.pop(rng.randrange(len(live)))
                live_keys.pop(key.pack(), None)
                data, check = m.exact_command(m.OP_EXACT_DELETE, 0, key), delete_done
            command = await env.commands.submit(data, check=check, doorbell="posted")
            command.key = key
            if len(opening) < len(stash_keys):
                opening.append(command)
            updates.append(command)
        update_cycles = env.cycle - start
        for sender in senders:
            await sender
        await env.wait_until(lambda: not env.commands.pending, 50000, "update completions")
        counters = await env.finish()
        env.check(counters[m.CNT_DEFAULT_HIT] == 0,
                  f"{counters[m.CNT_DEFAULT_HIT]} frames of stable flows missed their rule")

        # Stash full at the start of the churn
        opening_places = [m.completion_place(m.OP_EXACT_ADD, command.completion["flags"],
                                             command.completion["time"]) for command in opening]
        opening_stash = sum(1 for command, (place, _) in zip(opening, opening_places)
                            if command.completion["flags"] == m.DONE and place >= 4)
        opening_search = any(command.completion["flags"] == m.INSERT_FAIL or moves > 0
                             for command, (_, moves) in zip(opening, opening_places))
        if opening_stash < m.STASH_ENTRIES and not opening_search:
            raise CheckFailure(f"stash not shown full at the start: {opening_stash} adds placed in it "
                               f"and none searched a path, places {opening_places}")

        # Latency, failures, insertion steps
        commands = updates
        added = [command for command in commands if command.data[0] == m.OP_EXACT_ADD]
        failures = sum(1 for command in added if command.completion["flags"] == m.INSERT_FAIL)
        unmeasured = [command for command in commands if command.latency < 0]
        late = env.commands.late(commands)
        latencies = [command.latency for command in commands if command.latency >= 0]
        margin = min((command.bound - command.latency for command in commands if command.latency >= 0),
                     default=None)
        moves = defaultdict(int)
        for command in added:
            if command.completion["flags"] == m.DONE:
                moves[command.moves] += 1
        rate = len(updates) / max(update_cycles, 1)
        report(env, [
            f"stash churn: load {len(live) + len(stable)} rules ({100 * (len(live) + len(stable)) / 40960:.1f} % "
            f"of 40,960 slots), fill failures {fill_failures}, opening adds placed in the stash "
            f"{opening_stash} of {len(opening)}",
            f"  {len(updates)} updates in {update_cycles} cycles (one per {1 / rate:.1f} cycles), "
            f"{len(added)} adds, insertion failures {failures}, overload drops {overload_drops(counters)}",
            f"  stash placements {len(view.placements)}, keys moved out {len(view.moved_out)}, adds that "
            f"searched a path {len(view.searches)}, adds by moves {dict(sorted(moves.items()))}",
            f"  completion latency from fetch: max {max(latencies, default=-1)}, mean "
            f"{sum(latencies) / max(len(latencies), 1):.1f}, worst margin {margin}, late {len(late)}",
            "  stash entries known held, by time from the start of the churn:"]
            + view.buckets(start, OCCUPANCY_BUCKET))
        for command in opening:
            env.cover("stash_churn.opening_" + ("stash" if command.completion["time"] & 0xF >= 4 else "way"))
        if view.moved_out:
            env.cover("stash_churn.moved_out")
        env.check(not unmeasured, f"latency not measured for {len(unmeasured)} commands")
        env.check(not late, f"{len(late)} completions later than their bound:\n"
                  + "\n".join(latency_lines(late[:12])), latency=True)
        env.check(failures * 100 < len(added), f"{failures} insertion failures in {len(added)} adds")
        env.check(overload_drops(counters) == 0, f"{overload_drops(counters)} overload drops")
        violations = view.violations()
        env.check(not violations, f"{len(violations)} adds against steps 2 and 3 of the insertion rule:\n"
                  + "\n".join(violations[:12]))
        env.check(rate >= 1 / (UPDATE_INTERVAL + 0.5), f"updates issued at one per {1 / rate:.1f} cycles")

    async def before_fill(self, rng, action):
        """Rules added to the empty table ahead of the fill, none here."""

    async def taken_slots(self, solver, rng, action):
        """One taken slot per way. A way with no rule yet, as at low load, gets one added on a
        slot whose lower ways are taken, so it lands in that way."""
        env = self.env
        slots = []
        for way in range(m.EXACT_WAYS):
            taken = sorted(env.model.exact.slots[way])
            if taken:
                slots.append(rng.choice(taken))
                continue
            free = [rng.randrange(m.EXACT_WAY_ENTRIES) for _ in range(m.EXACT_WAYS - way)]
            blocker = solver.key(slots + free)
            command = await env.add_exact(blocker, action)
            if m.completion_place(m.OP_EXACT_ADD, command.completion["flags"], command.completion["time"]) != (way, 0):
                raise CheckFailure(f"rule meant for way {way} completed with info {command.completion['time']:#x}")
            slots.append(free[0])
        return slots

# =============================================================================
# 2. Exports behind a slow host
# =============================================================================


def netflow_image(index, channel, last_time):
    image = m.record_update(bytes(m.RECORD_BYTES), m.INSTR_NETFLOW, channel, 64 + index % 900,
                            last_time - 4000, 0x12)
    return m.record_update(image, m.INSTR_NETFLOW, channel, 60 + index % 700, last_time, 0x10)


def host_pace(period):
    """Write ready on one cycle of every `period`."""
    while True:
        yield False
        for _ in range(period - 1):
            yield True


def host_full_rate(env):
    for channel in (env.host.write_if.aw_channel, env.host.write_if.w_channel):
        channel.clear_pause_generator()
        channel.pause = False


class TimeoutExports:
    """Inactive timeout exports of one range, each checked against the model's image and
    taken once. A record whose export met a full ring stays due and comes on a later pass."""

    def __init__(self, env, first, count):
        self.env = env
        self.first = first
        self.count = count
        self.order = []

    def export(self, ring, data, header):
        index = header["info"]
        if not self.first <= index < self.first + self.count or data[1] != m.REASON_INACTIVE:
            return False
        env = self.env
        env.model.counters[m.CNT_EXPORTS] += 1
        if index in self.order:
            env.fail(f"record {index}: second timeout export")
            return True
        image = env.model.records.get(index)
        env.check(data[16:] == image and ring == TIMEOUT_CHANNEL,
                  f"ring {ring}: timeout export of record {index} differs from the model\n"
                  f"  seen     {data[16:].hex()}\n  expected {image.hex()}")
        env.check(header["time"] - m.le(image, 16, 8) > INACTIVE_NS,
                  f"record {index}: exported at {header['time']}, last time {m.le(image, 16, 8)}")
        env.model.records.set(index, bytes(m.RECORD_BYTES))
        self.order.append(index)
        return True

    def retried(self):
        """Records exported after a record of higher index. Every record is due from the first
        pass, and a pass walks in index order, so each of them met a full ring at least once."""
        highest, late = -1, 0
        for index in self.order:
            late += index < highest
            highest = max(highest, index)
        return late


@pyuvm.test()
class SlowHostExports(NfmBaseTest):
    """All-miss NetFlow traffic of 64-byte wire frames on both ports while the host takes one
    write beat in four cycles, a timeout burst exports its range into a small ring and an
    export-and-reset runs. No frame may be dropped for overload, every export must equal the
    model, and every record that missed its export must be exported later or counted."""

    async def body(self):
        env = self.env
        cycles = setting("NFM_TARGET_CYCLES", SHORT_CYCLES)
        timeout_count = setting("NFM_TIMEOUT_RECORDS", 512)
        reset_count = setting("NFM_RESET_RECORDS", 256)
        env.cycle_limit = 8_000_000
        await env.configure(size_log2=20)
        await env.commands.configure(size_log2=12)
        # 4 KB rings of 51 export entries, whose heads software holds until half the traffic
        for channel in (TIMEOUT_CHANNEL, RESET_CHANNEL):
            await env.rings.configure(channel, 12, drain=False)
            env.rings.watched.add(channel)
        await env.wait_exact_clear()

        per_port = int(cycles / tb.wire_cycles(60))
        flows, rules = all_miss_traffic(per_port, TRAFFIC_CHANNEL)
        adds = await add_rules(env, rules)
        env.check(all(command.completion["flags"] == m.DONE for command in adds), "a traffic rule failed")

        # Records built earlier, all due for an inactive timeout, and a range to export and reset
        old_time = env.ptp_value - 10 * INACTIVE_NS
        for index in range(TIMEOUT_FIRST, TIMEOUT_FIRST + timeout_count):
            env.dram.write_record(index, netflow_image(index, TIMEOUT_CHANNEL, old_time))
        for index in range(RESET_FIRST, RESET_FIRST + reset_count):
            env.dram.write_record(index, netflow_image(index, RESET_CHANNEL, env.ptp_value))
        timeouts = TimeoutExports(env, TIMEOUT_FIRST, timeout_count)
        env.scoreboard.export_hooks.append(timeouts.export)

        # Slow host from here on
        env.host.write_if.w_channel.set_pause_generator(host_pace(HOST_BEAT_PERIOD))
        frames = [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(m.PORTS)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, cycles // 10)
        await env.commit({m.REG_SCAN_FIRST: TIMEOUT_FIRST, m.REG_SCAN_COUNT: timeout_count,
                          m.REG_SCAN_INTERVAL: 1, m.REG_INACTIVE_TIMEOUT_LO: INACTIVE_NS, m.REG_SCAN_CTRL: 1})
        scan_start = env.cycle - start
        await ClockCycles(env.dut.clk, cycles // 10)
        reset = RangeExport(env, RESET_FIRST, reset_count, reset=True)
        await reset.submit()
        reset_start = env.cycle - start
        await ClockCycles(env.dut.clk, max(cycles // 2 - (env.cycle - start), 0))
        for channel in (TIMEOUT_CHANNEL, RESET_CHANNEL):
            env.rings.drain[channel] = True
            await env.rings.release(channel)
        released = env.cycle - start
        for sender in senders:
            await sender
        traffic_cycles = env.cycle - start
        await reset.finish(400000)
        reset_done = reset.command.done_cycle - start
        await env.wait_until(lambda: len(timeouts.order) >= timeout_count, 400000,
                             f"timeout exports of {timeout_count} records", step=64)
        timeouts_done = env.cycle - start
        await env.commit({m.REG_SCAN_CTRL: 0})
        host_full_rate(env)
        env.scoreboard.export_hooks.remove(timeouts.export)

        # A record that missed the export-and-reset is unchanged, so a second pass sends every
        # record, the reset ones with their reset image
        await env.drain(100000)
        await env.fence(100000)
        await env.rings.configure(RESET_CHANNEL, 20)
        again = RangeExport(env, RESET_FIRST, reset_count)
        await again.run(400000)
        env.check(again.info == reset_count, f"second export sent {again.info} of {reset_count} records")
        touched = await check_touched_records(env, 400000)
        counters = await env.finish(skip=(m.CNT_EXPORT_RETRY,))

        retries = counters[m.CNT_EXPORT_RETRY]
        late = timeouts.retried()
        missed = reset_count - reset.info
        overload = overload_drops(counters)
        report(env, [
            f"slow host exports: host write ready one cycle in {HOST_BEAT_PERIOD}, {2 * per_port} frames "
            f"in {traffic_cycles} cycles on {touched} records, overload drops {overload}",
            f"  heads held until cycle {released}; timeout scan from cycle {scan_start}: {timeout_count} records exported by cycle "
            f"{timeouts_done}, {late} of them after a record of higher index, EXPORT_RETRY {retries}",
            f"  export-and-reset of {reset_count} records from cycle {reset_start}: status "
            f"{reset.status}, {reset.info} sent, completed at cycle {reset_done}; second pass sent {again.info}"])
        env.cover("slow_host.export_retry" if retries else "slow_host.no_retry")
        env.cover("slow_host.reset_ring_full" if missed else "slow_host.reset_done")
        env.check(overload == 0, f"{overload} overload drops behind a slow host")
        env.check(retries >= late, f"EXPORT_RETRY {retries}, but {late} timeout exports came on a later pass")
        env.check(retries > 0 or missed > 0, "no export met a full ring, so the test proves nothing")

# =============================================================================
# 3. Host write channel stalled during an export burst
# =============================================================================


@pyuvm.test()
class HostWriteStall(NfmBaseTest):
    """All-miss NetFlow traffic on both ports while a timeout burst and a command export run
    and the host write channel stalls for 1,000 cycles. Packet updates must go on through the
    stall, with no overload drop, and every record and export must equal the model."""

    async def body(self):
        env = self.env
        cycles = setting("NFM_STALL_TRAFFIC_CYCLES", 4 * STALL_CYCLES)
        env.cycle_limit = 4_000_000
        await env.configure(size_log2=20)
        await env.commands.configure(size_log2=12)
        env.rings.watched.update((TIMEOUT_CHANNEL, RESET_CHANNEL))
        await env.wait_exact_clear()
        per_port = int(cycles / tb.wire_cycles(60))
        flows, rules = all_miss_traffic(per_port, TRAFFIC_CHANNEL)
        adds = await add_rules(env, rules)
        env.check(all(command.completion["flags"] == m.DONE for command in adds), "a traffic rule failed")
        old_time = env.ptp_value - 10 * INACTIVE_NS
        for index in range(RESET_FIRST, RESET_FIRST + STALL_EXPORT_RECORDS):
            env.dram.write_record(index, netflow_image(index, RESET_CHANNEL, env.ptp_value))
        for index in range(TIMEOUT_FIRST, TIMEOUT_FIRST + STALL_EXPORT_RECORDS):
            env.dram.write_record(index, netflow_image(index, TIMEOUT_CHANNEL, old_time))
        timeouts = TimeoutExports(env, TIMEOUT_FIRST, STALL_EXPORT_RECORDS)
        env.scoreboard.export_hooks.append(timeouts.export)

        frames = [[flow.sent(60, 0x18) for flow in flows[port]] for port in range(m.PORTS)]
        start = env.cycle
        senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env)) for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, 400)
        await env.commit({m.REG_SCAN_FIRST: TIMEOUT_FIRST, m.REG_SCAN_COUNT: STALL_EXPORT_RECORDS,
                          m.REG_SCAN_INTERVAL: 1, m.REG_INACTIVE_TIMEOUT_LO: INACTIVE_NS, m.REG_SCAN_CTRL: 1})
        export = RangeExport(env, RESET_FIRST, STALL_EXPORT_RECORDS)
        await export.submit()
        await env.wait_until(lambda: export.seen and timeouts.order, 20000, "the first export entries",
                             step=4)

        # Stall both write channels, and count the packet updates meanwhile
        writer = env.host.write_if
        for channel in (writer.aw_channel, writer.w_channel):
            channel.pause = True
        stall_start = env.cycle
        if export.command.done.is_set() or len(timeouts.order) == STALL_EXPORT_RECORDS:
            raise CheckFailure("an export burst finished before the stall")
        exported_before = len(export.seen) + len(timeouts.order)
        aggregated_start = await env.csr.counter(m.CNT_AGGREGATED)
        counted_from = env.cycle
        await ClockCycles(env.dut.clk, STALL_CYCLES - (env.cycle - stall_start))
        aggregated_end = await env.csr.counter(m.CNT_AGGREGATED)
        stall_end = env.cycle
        host_full_rate(env)
        arrived = sum(1 for port_frames in frames for frame in port_frames
                      if counted_from <= frame.last_cycle < stall_end - PIPELINE_CYCLES)
        for sender in senders:
            await sender
        await export.finish(200000)
        await env.wait_until(lambda: len(timeouts.order) >= STALL_EXPORT_RECORDS, 200000,
                             "every timeout export", step=64)
        await env.commit({m.REG_SCAN_CTRL: 0})
        env.scoreboard.export_hooks.remove(timeouts.export)
        await env.drain(100000)
        await env.fence(100000)
        touched = await check_touched_records(env, 400000)
        counters = await env.finish()

        updated = aggregated_end - aggregated_start
        overload = overload_drops(counters)
        report(env, [
            f"host write stall: {STALL_CYCLES} cycles from cycle {stall_start - start} of the traffic, "
            f"{2 * per_port} frames on {touched} records, overload drops {overload}",
            f"  AGGREGATED rose by {updated} during the stall, {arrived} frames had their last beat in it "
            f"{PIPELINE_CYCLES} cycles or more before its end",
            f"  {exported_before} export entries read before the stall; command export of "
            f"{STALL_EXPORT_RECORDS} records status {export.status}, {export.info} sent; "
            f"{len(timeouts.order)} timeout exports"])
        env.check(overload == 0, f"{overload} overload drops while the host write channel stalled")
        env.check(updated >= arrived > 0, f"AGGREGATED rose by {updated} during the stall, while {arrived} "
                                          f"frames arrived well before its end")

# =============================================================================
# pytest entries
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_stress"))
    def test_nfm_stress_short(testcase):
        run_module("test_nfm_stress", testcase=testcase)

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the 20,000-cycle runs")
    def test_nfm_stash_churn_long():
        run_module("test_nfm_stress", {"NFM_TARGET_CYCLES": "20000", "NFM_TABLE_RULES": "34816"},
                   testcase=["StashChurn"])

    @pytest.mark.long
    @pytest.mark.skipif(not LONG, reason="set NFM_LONG=1 for the 20,000-cycle runs")
    def test_nfm_slow_host_long():
        run_module("test_nfm_stress", {"NFM_TARGET_CYCLES": "20000", "NFM_TIMEOUT_RECORDS": "4096",
                                       "NFM_RESET_RECORDS": "1024"}, testcase=["SlowHostExports"])
