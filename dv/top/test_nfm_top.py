# =============================================================================
# test_nfm_top.py : top-level tests of nfm_top against the reference model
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
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import nfm_frames as frames  # noqa: E402
import nfm_stimulus as stim  # noqa: E402
import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m, record_action  # noqa: E402
from nfm_tb import NfmBaseTest, SentFrame, CheckFailure, report  # noqa: E402

SEED = 20261220

# =============================================================================
# 1. One port end to end
# =============================================================================


@pyuvm.test()
class OnePortEndToEnd(NfmBaseTest):
    """Exact rules from the command ring, NetFlow on the record cache, export to one channel."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 1)
        await env.configure()
        export_channel = 1

        # Records hold unknown data until software invalidates them
        for index in range(48):
            env.dram.write_record(index, bytes(rng.randrange(256) for _ in range(64)))
        await env.commands.run(m.record_command(m.OP_RECORD_INVALIDATE, 0, 0, 48))

        flows = [Flow(0, number) for number in range(32)]
        for number, flow in enumerate(flows):
            record = number if number < 30 else 29
            await env.add_exact(flow.key(), record_action(record, export_channel), wait=False)
        await env.wait_until(lambda: not env.commands.pending, 40000, "rule adds")

        unknown = [Flow(0, 1000 + number) for number in range(4)]
        sent = [stim.random_frame(rng, rng.choice(flows + unknown)) for _ in range(400)]
        await env.rx[0].send_paced(sent, env, rate=0.5)
        await env.drain()
        await env.fence()
        await env.export_records(0, 48)
        await env.finish()
        env.check(env.model.counters[m.CNT_AGGREGATED] > 300, "too few aggregated frames")

# =============================================================================
# 2. Both ports, every delivery type, wildcard and default, ring full
# =============================================================================


@pyuvm.test()
class BothPortsAllDeliveries(NfmBaseTest):
    """Whole, trim, header, record and drop to several rings, from both ports."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 2)
        default = delivery_action(m.ACT_WHOLE, 9)
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: default.word() & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: default.word() >> 32})
        env.host.backpressure(0.2)

        # Exact rules of every kind
        kinds = [delivery_action(m.ACT_WHOLE, 2), delivery_action(m.ACT_TRIM, 3, 40),
                 delivery_action(m.ACT_TRIM, 3, 0), delivery_action(m.ACT_TRIM, 3, 2000),
                 delivery_action(m.ACT_HEADER, 4), m.Action(kind=m.ACT_DROP)]
        flows = []
        for port in range(2):
            for number in range(24):
                flow = Flow(port, 100 + number)
                if number < 12:
                    action = kinds[number % len(kinds)]
                else:
                    action = record_action(100 + 12 * port + number - 12, 5, number % 4)
                flows.append(flow)
                await env.add_exact(flow.key(), action, wait=False)
        for index in range(100, 124):
            env.dram.write_record(index, bytes(64))

        # Wildcard rules: prefix, field enables and priority
        wild_key = m.FlowKey(l3_type=1, ip_proto=17, src_addr=m.ipv4_mapped(0),
                             dst_addr=m.ipv4_mapped(0xC0A80700))
        await env.commands.submit(m.wild_command(m.OP_WILD_ADD, 0, 1, key=wild_key,
                                                 action=delivery_action(m.ACT_WHOLE, 6),
                                                 dst_prefix=24, enables=0b11))
        v6_key = m.FlowKey(l3_type=2, src_addr=0x20010DB8000100000000000000000000)
        await env.commands.submit(m.wild_command(m.OP_WILD_ADD, 0, 2, key=v6_key,
                                                 action=delivery_action(m.ACT_HEADER, 7),
                                                 src_prefix=48, enables=0b1))
        await env.commands.submit(m.wild_command(m.OP_WILD_ADD, 0, 40, key=m.FlowKey(rx_port=1),
                                                 action=delivery_action(m.ACT_HEADER, 8),
                                                 enables=0b10000))
        await env.wait_until(lambda: not env.commands.pending, 40000, "rule adds")

        wild_flows = [Flow(0, 0x700 + number, kind=1) for number in range(4)]
        wild_flows += [Flow(1, 0x40 + number, kind=2) for number in range(4)]
        default_flows = [Flow(0, 3000 + number) for number in range(4)]
        default_flows += [Flow(1, 3000 + number) for number in range(4)]

        # Ring 10 holds its head, so it fills, and then software drains it
        await env.rings.configure(10, 12, True, drain=False)
        env.rings.watched.update((5, 10))
        full_flow = Flow(0, 4000, kind=1)
        await env.add_exact(full_flow.key(), delivery_action(m.ACT_WHOLE, 10))

        # Deleted rule with a miss outstanding on its record
        race_flow = Flow(0, 5000)
        race_record = 300
        prior = m.record_update(bytes(64), m.INSTR_NETFLOW, 5, 999, 12345, 0x02)
        env.dram.write_record(race_record, prior)
        await env.add_exact(race_flow.key(), record_action(race_record, 5))

        # Export-and-reset racing updates that wait for a fill
        chain_flow = Flow(1, 5001)
        chain_record = 310
        env.dram.write_record(chain_record, prior)
        await env.add_exact(chain_flow.key(), record_action(chain_record, 5))
        chain = ExportResetRace(env, chain_flow, chain_record, prior)

        # Parser corner cases, the IPv6 fragment header across the first beat boundary included
        straddle = SentFrame(1, frames.ipv6_fragment_straddle())
        await env.add_exact(m.scapy_flow_key(straddle.data, 1), delivery_action(m.ACT_HEADER, 4))
        corner = [SentFrame(1, data) for _, data in frames.corpus()] + [straddle]

        race = RaceTracker(env, race_flow, ring=9)
        env.frame_hook = lambda frame: race.capture(frame) or chain.capture(frame)
        env.scoreboard.delivery_hook = race.delivery
        env.scoreboard.export_hooks.append(chain.export)

        traffic = {0: [], 1: []}
        for _ in range(500):
            flow = rng.choice(flows + wild_flows + default_flows)
            traffic[flow.port].append(stim.random_frame(rng, flow))
        for _ in range(40):
            traffic[0].append(full_flow.sent(rng.choice((60, 200, 400))))
        for frame in corner:
            traffic[1].insert(rng.randrange(len(traffic[1])), frame)
        senders = [cocotb.start_soon(env.rx[port].send_paced(traffic[port], env, rate=0.6))
                   for port in range(2)]

        # Race: a burst of the flow on port 0 and a delete behind it
        await ClockCycles(env.dut.clk, 200)
        burst = [race_flow.sent(60, 0x10) for _ in range(24)]
        race_sender = cocotb.start_soon(env.rx[0].send_paced(burst, env, rate=1.0))
        delete = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, race_flow.key()))
        chain_burst = [chain_flow.sent(60, flags) for flags in stim.TCP_FLAGS * 4]
        chain_sender = cocotb.start_soon(env.rx[1].send_paced(chain_burst, env, rate=1.0))
        await env.wait_until(lambda: len(chain.frames) >= 6, 2000, "export-and-reset race frames", step=1)
        await chain.issue()
        await chain_sender
        await race_sender
        for sender in senders:
            await sender
        await env.commands.wait(delete)
        await env.fence()
        await env.drain()

        # Drain ring 10 and send a second burst into it
        await env.rings.poll([10])
        await env.rings.release(10)
        second = [full_flow.sent(rng.choice((60, 200))) for _ in range(30)]
        await env.rx[0].send_paced(second, env, rate=0.5)
        await env.drain()
        await env.rings.poll([10])
        await env.rings.release(10)

        race.resolve()
        await chain.finish()
        env.frame_hook = None
        env.scoreboard.delivery_hook = None
        env.scoreboard.export_hooks.remove(chain.export)
        await env.export_records(100, 24)
        await env.export_records(race_record, 1)
        await env.finish()
        env.check(env.model.counters[m.CNT_RING_FULL + 10] > 0, "ring 10 never filled")
        for ring in (2, 3, 4, 6, 7, 8, 9, 10):
            env.check(env.scoreboard.matched[ring] > 0, f"no entry checked on ring {ring}")


class ExportResetRace:
    """Export-and-reset of a record while its updates wait for a fill. The exported image must
    be the prior record folded with a prefix of the updates, and the rest lands on the reset
    record."""

    def __init__(self, env, flow, record, prior):
        self.env = env
        self.flow = flow
        self.record = record
        self.prior = prior
        self.frames = []
        self.images = []

    def capture(self, frame):
        if frame.tag is not self.flow:
            return False
        self.frames.append(frame)
        counters = self.env.model.counters
        counters[m.CNT_RX_FRAMES + frame.port] += 1
        counters[m.CNT_EXACT_HIT] += 1
        counters[m.CNT_AGGREGATED] += 1
        return True

    def export(self, ring, data, header):
        if header["info"] != self.record:
            return False
        self.images.append((data[1], data[16:]))
        return True

    async def issue(self):
        self.command = await self.env.commands.submit(
            m.record_command(m.OP_RECORD_EXPORT_RESET, 0, self.record, 1), expect=None)

    async def finish(self):
        env = self.env
        await env.commands.wait(self.command)
        await env.fence()
        final = await env.commands.submit(m.record_command(m.OP_RECORD_EXPORT, 0, self.record, 1),
                                          expect=None)
        await env.commands.wait(final)
        await env.wait_until(lambda: len(self.images) >= 2, 4000, "both race exports")
        env.model.counters[m.CNT_COMMANDS] += 2
        env.model.counters[m.CNT_EXPORTS] += len(self.images)
        env.check(self.command.completion["flags"] == m.DONE and self.command.completion["time"] == 1,
                  f"export-and-reset completion {self.command.completion}")
        env.check([reason for reason, _ in self.images] == [m.REASON_EXPORT_RESET, m.REASON_EXPORT],
                  f"race export reasons {[reason for reason, _ in self.images]}")
        updates = []
        for frame in self.frames:
            header = m.walk(frame.data)
            flags = header.tcp_flags if header.l4_valid and header.ip_proto == 6 else 0
            updates.append((m.INSTR_NETFLOW, 5, len(frame.data), frame.timestamp, flags))
        split = m.export_split(updates, self.prior, self.images[0][1])
        env.check(split is not None, "export-and-reset image is no prefix of the record's updates")
        if split is None or len(self.images) < 2:
            return
        rest = m.fold_records(updates[split:], m.record_reset(self.images[0][1]))
        env.check(rest == self.images[1][1], "updates after export-and-reset are not on the reset record")
        env.model.records.set(self.record, rest)
        tb.report(env, [f"export-and-reset race: {split} of {len(updates)} updates in the exported image"])


class RaceTracker:
    """Frames of one flow whose rule is deleted under traffic. Either outcome is allowed for
    frames between fetch and completion, but once a frame misses the rule, all later ones do."""

    def __init__(self, env, flow, ring):
        self.env = env
        self.flow = flow
        self.ring = ring
        self.frames = []
        self.delivered = set()

    def capture(self, frame):
        if frame.tag is not self.flow or frame.tuser:
            return False
        self.frames.append(frame)
        return True

    def delivery(self, ring, data, header):
        if ring != self.ring or (header["flags"] & 1) != self.flow.port:
            return False
        for frame in self.frames:
            if frame.timestamp == header["time"] and data[16:] == frame.data:
                self.delivered.add(frame.sequence)
                return True
        return False

    def resolve(self):
        env = self.env
        seen = [frame.sequence in self.delivered for frame in self.frames]
        split = seen.index(True) if True in seen else len(seen)
        env.check(all(seen[split:]), f"rule delete: frame order {seen} is not one switch-over")
        env.check(split > 0, "rule delete: no frame matched the rule before the delete")
        aggregated = self.frames[:split]
        action = env.model.exact.lookup(self.flow.key().pack())
        env.check(action is None, "model still holds the deleted rule")
        for frame in aggregated:
            header = m.walk(frame.data)
            flags = header.tcp_flags if header.l4_valid and header.ip_proto == 6 else 0
            index = 300
            image = env.model.records.get(index)
            env.model.records.set(index, m.record_update(image, m.INSTR_NETFLOW, 5, len(frame.data),
                                                         frame.timestamp, flags))
        counters = env.model.counters
        counters[m.CNT_RX_FRAMES + self.flow.port] += len(self.frames)
        counters[m.CNT_EXACT_HIT] += split
        counters[m.CNT_AGGREGATED] += split
        counters[m.CNT_DEFAULT_HIT] += len(self.frames) - split
        counters[m.CNT_DELIVERED + self.ring] += len(self.frames) - split
        tb.report(env, [f"rule delete race: {split} of {len(self.frames)} frames matched before the delete"])

# =============================================================================
# 3. Errors, bad commands and resets
# =============================================================================


def keep_frame(port, flow, keeps, length_beats):
    data = flow.frame(64 * length_beats)
    return SentFrame(port, data, keeps=keeps)


@pyuvm.test()
class FrameChecksAndCommandErrors(NfmBaseTest):
    """Every frame check on both ports, MAX_FRAME commit, bad opcodes and bad arguments."""

    async def body(self):
        env = self.env
        default = delivery_action(m.ACT_WHOLE, 9)
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: default.word()})
        full = (1 << 64) - 1
        for port in range(2):
            flow = Flow(port, 7)
            frames = [
                flow.sent(100, tuser=1),
                flow.sent(59),
                flow.sent(20, tuser=1),
                flow.sent(1519),
                flow.sent(1518),
                keep_frame(port, flow, [full ^ (1 << 5), full, 0xFF], 3),
                keep_frame(port, flow, [full, 0b1011], 2),
                keep_frame(port, flow, [full, 0], 2),
                keep_frame(port, flow, [full, full ^ 1], 2),
                flow.sent(60),
            ]
            frames[5].tuser = 0
            await env.rx[port].send_paced(frames, env, rate=0.5)
        await env.drain()

        # A larger MAX_FRAME applies to frames that start after the commit
        await env.commit({m.REG_MAX_FRAME: 2000})
        flow = Flow(1, 8)
        await env.rx[1].send_paced([flow.sent(1600), flow.sent(2001), flow.sent(2000)], env)
        await env.drain()
        readback = await env.csr.read(m.REG_MAX_FRAME + m.IN_FORCE_OFFSET)
        env.check(readback == 2000, f"in-force MAX_FRAME reads {readback}")

        # Register map spot checks and the depth clamp of the in-force copy
        await env.commit({m.REG_CUCKOO_DEPTH: 12})
        values = {m.REG_ID: m.ID_VALUE, m.REG_VERSION: m.VERSION_VALUE, m.REG_CUCKOO_DEPTH: 12,
                  m.REG_CUCKOO_DEPTH + m.IN_FORCE_OFFSET: 8, 0x0300: 0, 0x1000 + 8 * 63: 0}
        for offset, expected in values.items():
            seen = await env.csr.read(offset)
            env.check(seen == expected, f"register {offset:#06x} reads {seen:#x}, expected {expected:#x}")
        await env.commit({m.REG_CUCKOO_DEPTH: 0})
        seen = await env.csr.read(m.REG_CUCKOO_DEPTH + m.IN_FORCE_OFFSET)
        env.check(seen == 1, f"in-force CUCKOO_DEPTH of 0 reads {seen}, expected 1")

        # Bad commands
        key = Flow(0, 9).key()
        bad = [
            m.simple_command(0x7F, 0), m.simple_command(0x00, 0), m.simple_command(0x21, 0),
            m.exact_command(m.OP_EXACT_ADD, 0, key, 5),
            m.exact_command(m.OP_EXACT_MODIFY, 0, key, 7),
            m.exact_command(m.OP_EXACT_ADD, 0, m.replace(key, l3_type=3), delivery_action(0, 1)),
            m.exact_command(m.OP_EXACT_DELETE, 0, m.replace(key, l3_type=3)),
            m.wild_command(m.OP_WILD_ADD, 0, 64, key=key, action=delivery_action(0, 1)),
            m.wild_command(m.OP_WILD_ADD, 0, 3, key=key, action=delivery_action(0, 1), src_prefix=129),
            m.wild_command(m.OP_WILD_ADD, 0, 3, key=key, action=delivery_action(0, 1), dst_prefix=200),
            m.wild_command(m.OP_WILD_DELETE, 0, 70),
            m.wild_command(m.OP_WILD_MODIFY, 0, 3, action=6),
            m.wild_command(m.OP_WILD_DELETE, 0, 3),
            m.exact_command(m.OP_EXACT_DELETE, 0, key),
            m.exact_command(m.OP_EXACT_MODIFY, 0, key, delivery_action(0, 1)),
            m.record_command(m.OP_RECORD_EXPORT, 0, 5, 0),
            m.record_command(m.OP_RECORD_EXPORT_RESET, 0, (1 << 20) - 4, 5),
            m.record_command(m.OP_RECORD_INVALIDATE, 0, 1 << 20, 1),
            m.exact_command(m.OP_EXACT_ADD, 0, key, delivery_action(0, 1)),
            m.exact_command(m.OP_EXACT_ADD, 0, key, delivery_action(0, 2)),
        ]
        for data in bad:
            await env.commands.submit(data)
        await env.wait_until(lambda: not env.commands.pending, 30000, "bad command completions")
        await env.finish()


@pyuvm.test()
class AxiErrorResponses(NfmBaseTest):
    """SLVERR on host writes, a host command read, DRAM reads and DRAM writes."""

    async def body(self):
        env = self.env
        await env.configure()
        flow = Flow(0, 11)
        await env.add_exact(flow.key(), delivery_action(m.ACT_WHOLE, 2))
        record_flow = Flow(1, 12)
        await env.add_exact(record_flow.key(), record_action(77, 3))

        # Host write errors on ring 2: the entries still count as written
        failing = {"count": 0}

        def host_error(awid, address):
            if awid == 2 and failing["count"] < 3:
                failing["count"] += 1
                return True
            return False

        env.host.write_if.error = host_error
        env.dram.read_if.error = lambda address: address == env.dram.record_address(77)
        await env.rx[0].send_paced([flow.sent(100) for _ in range(6)], env, rate=0.3)
        await env.rx[1].send_paced([record_flow.sent(80) for _ in range(4)], env, rate=0.3)
        await env.drain()

        # DRAM write error on the flush of the dirty record
        env.dram.write_if.error = lambda awid, address: address == env.dram.record_address(77)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0))

        # Host read error on a command beat: bad argument, not carried out
        victim = tb.CMD_BASE + 64 * env.commands.producer
        env.host.read_if.error = lambda address: address == victim
        command = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, flow.key()),
                                            host_read_error=True)
        await env.commands.wait(command)
        env.check(command.completion["flags"] == m.BAD_ARG,
                  f"command with a host read error completed with {command.completion['flags']}")
        env.host.read_if.error = None
        env.host.write_if.error = None
        env.dram.read_if.error = None
        env.dram.write_if.error = None

        # The rule is still there
        await env.rx[0].send_paced([flow.sent(64)], env)
        await env.drain()

        status = await env.csr.read(m.REG_ERR_STATUS)
        env.check(status == 0xF, f"ERR_STATUS {status:#x}, expected 0xf")
        irq = int(env.dut.irq.value)
        env.check((irq >> 16) & 1 == 1, "irq[16] low with enabled errors latched")
        irq_status = await env.csr.read(m.REG_IRQ_STATUS)
        env.check((irq_status >> 16) & 1 == 1, "IRQ_STATUS[16] does not show the error status")
        await env.csr.write(m.REG_IRQ_STATUS, 1 << 16)
        env.check((await env.csr.read(m.REG_IRQ_STATUS)) >> 16 & 1 == 1,
                  "IRQ_STATUS write cleared the error part of bit 16")
        await env.csr.write(m.REG_ERR_STATUS, 0xF)
        env.check(await env.csr.read(m.REG_ERR_STATUS) == 0, "ERR_STATUS not cleared by W1C")
        counters = await env.finish()
        # Error responses in one cycle count once, so the counts are bounded by the injections
        host_errors = env.host.errors_injected + 1
        dram_errors = env.dram.errors_injected + 1
        env.check(2 <= counters[m.CNT_HOST_ERROR] <= host_errors,
                  f"HOST_ERROR {counters[m.CNT_HOST_ERROR]} for {host_errors} error responses")
        env.check(2 <= counters[m.CNT_DRAM_ERROR] <= dram_errors,
                  f"DRAM_ERROR {counters[m.CNT_DRAM_ERROR]} for {dram_errors} error responses")
        await env.fence()
        await env.export_records(77, 1)
        await env.drain()


@pyuvm.test()
class ResetMidTraffic(NfmBaseTest):
    """rst_n in mid-frame on each port, a frame and a register read in the first cycle after."""

    async def body(self):
        env = self.env
        await env.configure()
        for cut_port in (0, 1):
            other = 1 - cut_port
            long_flow = Flow(cut_port, 20)
            await env.rx[other].send_paced([Flow(other, 21).sent(60) for _ in range(8)], env, rate=0.5)
            await env.rx[other].idle()
            await env.quiet_registers()
            env.rx[cut_port].send(long_flow.sent(64 * 20))
            await env.wait_until(lambda: env.in_frame[cut_port], 200, "frame start", step=1)
            await ClockCycles(env.dut.clk, 6)
            await env.reset_block()

            # The idle port presents a frame from the first cycle, and a register read waits
            first = Flow(other, 22).sent(60)
            env.rx[other].send(first)
            status = await env.csr.read(m.REG_STATUS)
            await env.wait_until(lambda: first.last_cycle >= 0, 400, "first frame after reset", step=1)
            # A ready may wait for its valid, so the register port must only not be early
            ready = dict(env.first_ready)
            env.check(status & 1 == 1, f"first register read after reset sees STATUS {status:#x}")
            env.check(ready.get("tready0") == ready.get("tready1") is not None
                      and ready.get("arready", 1 << 30) >= ready["tready0"],
                      f"ports became ready in different cycles after reset: {ready}")
            init = ready.get("tready0", env.cycle) - env.release_cycle
            env.check(init <= tb.INIT_BOUND + 2, f"initialization took {init} cycles")
            env.check(first.first_cycle == ready[f"tready{other}"],
                      f"port {other}: frame accepted in cycle {first.first_cycle}, ready from {ready[f'tready{other}']}")
            await env.configure()
            await env.rx[cut_port].idle()
            await env.rx[cut_port].send_paced([Flow(cut_port, 23).sent(60) for _ in range(4)], env)
            await env.drain()
            counters = await env.finish()
            env.check(counters[m.CNT_ERR_RESET_CUT + cut_port] == 1,
                      f"port {cut_port}: ERR_RESET_CUT {counters[m.CNT_ERR_RESET_CUT + cut_port]}")


@pyuvm.test()
class TimeoutExports(NfmBaseTest):
    """Inactive and active timeouts, with the export ring filling during the burst."""

    async def body(self):
        env = self.env
        await env.configure()
        channel, first, count = 12, 500, 64
        await env.rings.configure(channel, 12, True, drain=False)
        env.rings.watched.add(channel)

        # Records written straight into DRAM, as if earlier traffic had built them
        for index in range(first, first + count):
            image = m.record_update(bytes(64), index % 4, channel, 100 + index, env.ptp_value - 5000, 0x12)
            env.dram.write_record(index, image)
        tracker = TimeoutTracker(env, m.REASON_INACTIVE, 1000)
        env.scoreboard.export_hooks.append(tracker.export)
        await env.commit({m.REG_SCAN_FIRST: first, m.REG_SCAN_COUNT: count, m.REG_SCAN_INTERVAL: 4,
                          m.REG_INACTIVE_TIMEOUT_LO: 1000, m.REG_SCAN_CTRL: 1})

        # The 4 KB ring holds 51 export entries, so the burst meets a full ring
        await ClockCycles(env.dut.clk, 3000)
        await env.rings.poll([channel])
        env.check(len(tracker.images) < count, "export ring never filled during the burst")
        env.rings.drain[channel] = True
        await env.rings.release(channel)
        await env.wait_until(lambda: len(tracker.images) >= count, 40000, "every timeout export")
        await env.commit({m.REG_SCAN_CTRL: 0})
        retries = await env.csr.counter(m.CNT_EXPORT_RETRY)
        env.check(retries > 0, "no EXPORT_RETRY while the ring was full")
        env.check(sorted(tracker.images) == list(range(first, first + count)),
                  "timeout exports are not one per record")

        # Active timeout: export, then reset
        active = TimeoutTracker(env, m.REASON_ACTIVE, 2000)
        env.scoreboard.export_hooks.remove(tracker.export)
        env.scoreboard.export_hooks.append(active.export)
        for index in range(700, 716):
            image = m.record_update(bytes(64), m.INSTR_NETFLOW, channel, 64, env.ptp_value - 9000, 0)
            image = m.record_update(image, m.INSTR_NETFLOW, channel, 64, env.ptp_value - 10, 0)
            env.dram.write_record(index, image)
        await env.commit({m.REG_SCAN_FIRST: 700, m.REG_SCAN_COUNT: 16, m.REG_INACTIVE_TIMEOUT_LO: 0,
                          m.REG_ACTIVE_TIMEOUT_LO: 2000, m.REG_SCAN_CTRL: 1})
        await env.wait_until(lambda: len(active.images) >= 16, 40000, "every active timeout export")
        await ClockCycles(env.dut.clk, 500)
        await env.commit({m.REG_SCAN_CTRL: 0})
        await ClockCycles(env.dut.clk, 500)
        await env.rings.poll([channel])
        tb.report(env, [f"timeouts: {len(tracker.images)} inactive exports with {retries} retries, "
                        f"{len(active.images)} active exports"])
        env.scoreboard.export_hooks.remove(active.export)
        await env.fence()
        await env.export_records(first, count)
        await env.finish(skip=(m.CNT_EXPORT_RETRY,))


class TimeoutTracker:
    """Timeout exports checked against the record image the model holds at that point."""

    def __init__(self, env, reason, timeout):
        self.env = env
        self.reason = reason
        self.timeout = timeout
        self.images = {}

    def export(self, ring, data, header):
        env = self.env
        index, image = header["info"], data[16:]
        env.model.counters[m.CNT_EXPORTS] += 1
        if index in self.images:
            env.fail(f"record {index}: exported again by a timeout with no packet since its reset")
            return True
        expected = env.model.records.get(index)
        env.check(image == expected, f"record {index}: timeout export differs from the model\n"
                                     f"  seen     {image.hex()}\n  expected {expected.hex()}")
        env.check(data[1] == self.reason, f"record {index}: export reason {data[1]}")
        last = m.le(expected, 16 if self.reason == m.REASON_INACTIVE else 8, 8)
        env.check(header["time"] - last > self.timeout,
                  f"record {index}: exported at {header['time']}, reference time {last}")
        self.images[index] = image
        reset = bytes(64) if self.reason == m.REASON_INACTIVE else m.record_reset(expected)
        env.model.records.set(index, reset)
        return True


# =============================================================================
# 5. Whole delivery at line rate
# =============================================================================


class WholeDeliveryLineRate(NfmBaseTest):
    """Whole delivery of one frame size on both ports at line rate, checked entry by entry."""

    length = 60
    cycles = 2000

    async def body(self):
        env = self.env
        cycles = int(os.environ.get("NFM_TARGET_CYCLES", self.cycles))
        env.cycle_limit = env.cycle + 3 * cycles + 60000
        # The default action needs no rule command, so no wait for the exact table clear
        whole = delivery_action(m.ACT_WHOLE, 0).word()
        await env.configure(size_log2=20, commit={m.REG_DEFAULT_ACTION_LO: whole})
        env.rings.interval = 256
        count = int(cycles / tb.wire_cycles(self.length))
        start = env.cycle
        senders = []
        for port in range(2):
            flows = [Flow(port, number, kind=1) for number in range(64)]
            frames = [flows[number % 64].sent(self.length) for number in range(count)]
            senders.append(cocotb.start_soon(env.rx[port].send_paced(frames, env)))
        for sender in senders:
            await sender
        sent_cycles = env.cycle - start
        counters = await env.finish()
        overload = sum(counters[m.CNT_OVERLOAD_NO_CELL + port] + counters[m.CNT_OVERLOAD_FIFO + port]
                       for port in range(2))
        report(env, [f"whole delivery {self.length}-byte frames ({self.length + 4} on the wire): "
                     f"{2 * count} frames in {sent_cycles} cycles, overload drops {overload}, "
                     f"entries checked {env.scoreboard.matched[0]}"])
        env.check(overload == 0, f"{overload} overload drops at line rate")


@pyuvm.test()
class WholeDelivery64(WholeDeliveryLineRate):
    length = 60


@pyuvm.test()
class WholeDelivery69(WholeDeliveryLineRate):
    length = 65

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:

    def sources():
        import nfm_runner

        files = nfm_runner.read_file_list("nfm_top")
        names = {Path(name).name for name in files}
        # A unit's checker joins the build once the top contains the unit
        for checker in sorted((nfm_runner.RTL / "check").glob("*_checker.sv")):
            if checker.name.replace("_checker", "") in names:
                files.append(str(checker))
        return files

    def run_module(module, extra_env=None, testcase=None):
        import nfm_runner

        build_root = Path(os.environ.get("NFM_BUILD_DIR", nfm_runner.REPO / "build"))
        environment = {"NFM_REPORT_DIR": str(build_root)}
        environment.update(extra_env or {})
        nfm_runner.run(toplevel="nfm_top", test_module=module, sources=sources(),
                       test_dir=Path(__file__).resolve().parent, build_name="nfm_top_verify",
                       testcase=testcase, extra_env=environment)

    def cocotb_tests(module):
        import nfm_runner

        return nfm_runner.declared_tests(Path(__file__).resolve().parent / f"{module}.py")

    # One simulation per test, all on one build, so that they run in parallel
    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_top"))
    def test_nfm_top(testcase):
        run_module("test_nfm_top", testcase=testcase)
