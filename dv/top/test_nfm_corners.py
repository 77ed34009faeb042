# =============================================================================
# test_nfm_corners.py : parser stacks, ring ends and exact table corners
# =============================================================================

import ipaddress
import os
import random
import sys
from pathlib import Path

import pytest
import pyuvm
from scapy.contrib.mpls import MPLS
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN
from scapy.layers.ipsec import AH
from scapy.layers.l2 import Dot1Q, Ether

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import nfm_frames as frames  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, RangeExport, SentFrame, report  # noqa: E402
from test_nfm_commands import SlotPool, SlotSolver, latency_lines  # noqa: E402

SEED = 20261226
RING_UNITS_4K = 256

# =============================================================================
# Frames and keys
# =============================================================================


def hop_by_hop(length_field, next_header):
    """Hop-by-Hop header of (length_field + 1) x 8 bytes, padded with one PadN option."""
    return IPv6ExtHdrHopByHop(nh=next_header, options=[PadN(optdata=bytes(8 * length_field + 2))])


def destination_options(length_field, next_header):
    return IPv6ExtHdrDestOpt(nh=next_header, options=[PadN(optdata=bytes(8 * length_field + 2))])


def ether():
    return Ether(dst=frames.MAC_DST, src=frames.MAC_SRC)


def stack_frames():
    """Frames with two MPLS labels, three IPv6 extension headers, and stacks that end past
    byte 256, each with the name of its case."""
    source, destination = "2001:db8:7::1", "2001:db8:7::2"
    ipv6 = IPv6(src=source, dst=destination)
    cases = [
        ("mpls2_ipv4_udp", frames.pad(ether() / MPLS(label=100, s=0) / MPLS(label=200, s=1)
                                      / IP(src="10.7.0.1", dst="10.7.0.2") / UDP(sport=4001, dport=53), 80)),
        ("mpls2_ipv6_tcp", frames.pad(ether() / MPLS(label=7, s=0) / MPLS(label=8, s=1)
                                      / ipv6 / TCP(sport=4002, dport=443, flags=0x18), 120)),
        ("vlan_mpls2_ipv4_tcp", frames.pad(ether() / Dot1Q(vlan=12) / MPLS(label=9, s=0) / MPLS(label=10, s=1)
                                           / IP(src="10.7.0.3", dst="10.7.0.4")
                                           / TCP(sport=4003, dport=22, flags=0x02), 90)),
        ("ipv6_ext3", frames.ipv6_udp(src=source, dst=destination, sport=4004, dport=4789,
                                      extensions=[(0, 0), (43, 0), (60, 1)], length=140)),
        # scapy leaves the AH length at 0, so it is set here for the 4-byte ICV
        ("ipv6_ext3_ah", frames.pad(ether() / IPv6(src=source, dst=destination, nh=60)
                                    / IPv6ExtHdrDestOpt(nh=51)
                                    / AH(nh=43, payloadlen=2, spi=0x100, seq=1, icv=bytes(4))
                                    / IPv6ExtHdrRouting(nh=17) / UDP(sport=4005, dport=4790), 160)),
        ("ipv6_ext3_fragment", frames.ipv6_udp(src=source, dst=destination, sport=4006, dport=4791,
                                               extensions=[(0, 0), (44, 0), (60, 0)], length=120)),
        ("ipv6_ext3_later_fragment", frames.ipv6_udp(src=source, dst="2001:db8:7::3", sport=4010, dport=4794,
                                                     extensions=[(0, 0), (60, 0), (44, 9)], length=120)),
    ]

    # Each with the ip_proto of its key, because the header that does not fit gives no field
    truncated = [
        ("hop_by_hop_to_262", 0, frames.pad(ether() / ipv6 / hop_by_hop(25, 17)
                                            / UDP(sport=4007, dport=4792), 300)),
        ("udp_to_262", 17, frames.pad(ether() / ipv6 / hop_by_hop(24, 17)
                                      / UDP(sport=4008, dport=4793), 320)),
        ("tcp_options_to_290", 6, frames.pad(ether() / ipv6 / destination_options(21, 6)
                                             / TCP(sport=4009, dport=179, flags=0x10, dataofs=15,
                                                   options=[("NOP", None)] * 40), 400)),
    ]
    addresses = (int(ipaddress.IPv6Address(source)), int(ipaddress.IPv6Address(destination)))
    return cases, truncated, addresses


def key_frame(key, port, length=80):
    """IPv6 UDP frame whose key, with rx_port masked, is the one given."""
    data = frames.ipv6_udp(src=str(ipaddress.IPv6Address(key.src_addr)),
                           dst=str(ipaddress.IPv6Address(key.dst_addr)),
                           sport=key.src_port, dport=key.dst_port, length=length)
    seen = m.mask_key(m.scapy_flow_key(data, port), 1)
    if seen != key:
        raise CheckFailure(f"frame for key {key} dissects as {seen}")
    return SentFrame(port, data)


def closed_group(solver, slots):
    """Four keys sharing one slot tuple. Once they fill it, none of them can move."""
    keys = [solver.key(slots) for _ in range(m.EXACT_WAYS)]
    if len(set(keys)) != len(keys):
        raise CheckFailure("solver gave one key twice")
    return keys

# =============================================================================
# Ring helpers
# =============================================================================


async def place_ring(env, ring, head, size_log2=12, drain=True):
    """A SIZE write restarts the ring at HEAD when it is enabled, so the first entry goes to
    unit `head`."""
    await env.csr.write(m.ring_register(ring, m.RING_CTRL), 0)
    await env.csr.write(m.ring_register(ring, m.RING_SIZE), size_log2)
    await env.csr.write(m.ring_register(ring, m.RING_HEAD), head)
    await env.rings.configure(ring, size_log2, True, drain)
    tail = await env.csr.read(m.ring_register(ring, m.RING_TAIL)) & 0xFFFFF
    env.check(env.rings.read_unit[ring] == head and tail == head,
              f"ring {ring}: HEAD {env.rings.read_unit[ring]} and TAIL {tail} after HEAD {head} was written")

# =============================================================================
# 1. Header stacks
# =============================================================================


@pyuvm.test()
class ParserStacks(NfmBaseTest):
    """Two MPLS labels, three IPv6 extension headers and stacks past byte 256 on both ports,
    each matched by an exact rule on its key and delivered as a parsed-header entry."""

    async def body(self):
        env = self.env
        header_channel, default_channel = 4, 9
        default = delivery_action(m.ACT_WHOLE, default_channel).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: default & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: default >> 32})
        await env.wait_exact_clear()

        # scapy dissects past the window, so the keys of truncated stacks come from the byte
        # walk, checked against the key written out by hand
        env.model.key_source = "walk"
        cases, truncated, (source, destination) = stack_frames()
        sent = []
        for port in range(m.PORTS):
            for name, data in cases:
                key = m.walk_key(data, port)
                if m.scapy_flow_key(data, port) != key:
                    raise CheckFailure(f"{name}: scapy and walk keys differ, walk key {key}")
                sent.append((name, port, data, key))
            for name, proto, data in truncated:
                key = m.walk_key(data, port)
                expected = m.FlowKey(l3_type=2, ip_proto=proto, src_addr=source, dst_addr=destination,
                                     rx_port=port)
                if key != expected or not m.walk(data).truncated:
                    raise CheckFailure(f"{name}: walk key {key}, expected {expected}")
                sent.append((name, port, data, key))
        if len({key for _, _, _, key in sent}) != len(sent):
            raise CheckFailure("two stacks share one key")
        for name, port, data, key in sent:
            await env.add_exact(key, delivery_action(m.ACT_HEADER, header_channel), wait=False)
        await env.wait_until(lambda: not env.commands.pending, 20000, "rule adds")

        # Each stack hits its rule, and after the deletes the default action
        for passes in range(2):
            for port in range(m.PORTS):
                traffic = [SentFrame(port, data) for _, frame_port, data, _ in sent if frame_port == port]
                await env.rx[port].send_paced(traffic, env, rate=0.5)
            await env.drain()
            for name, port, data, key in sent if passes == 0 else ():
                await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, key))
            await env.wait_until(lambda: not env.commands.pending, 20000, "rule deletes")
        await env.finish()

        truncated_frames = sum(1 for result in env.results if result.header and result.header.truncated)
        exact = env.model.counters[m.CNT_EXACT_HIT]
        env.check(exact == len(sent), f"{exact} exact hits for {len(sent)} stacks with rules")
        env.check(env.scoreboard.matched[header_channel] == len(sent),
                  f"{env.scoreboard.matched[header_channel]} header entries for {len(sent)} stacks")
        for point in ("parse.mpls2", "parse.ipv6_ext3", "parse.truncated"):
            env.check(env.coverage.get(point, 0) > 0, f"{point} not reached")
        report(env, [f"parser stacks: {len(sent)} frames per pass, {truncated_frames} truncated"])

# =============================================================================
# 2. Ring ends
# =============================================================================


@pyuvm.test()
class RingEnds(NfmBaseTest):
    """Trimmed, header and export entries split at the end of 4 KB rings, completions in the
    last units of the completion ring, and a ring held full by frames from port 1."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 2)
        default = delivery_action(m.ACT_WHOLE, 15).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: default & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: default >> 32})
        await env.wait_exact_clear()

        # Start unit and trim length of each ring
        trimmed = {2: (253, 50), 3: (255, 100), 5: (250, 1000), 11: (254, 0)}
        headers = {6: 253, 7: 254, 8: 255, 12: 252}
        for ring, (head, _) in trimmed.items():
            await place_ring(env, ring, head)
        for ring, head in headers.items():
            await place_ring(env, ring, head)

        flows = {}
        number = 0
        for ring, (_, trim) in trimmed.items():
            for port in range(m.PORTS):
                flow = Flow(port, 6000 + number, kind=number % 3)
                number += 1
                flows.setdefault(ring, []).append(flow)
                await env.add_exact(flow.key(), delivery_action(m.ACT_TRIM, ring, trim), wait=False)
        for ring in headers:
            for port in range(m.PORTS):
                flow = Flow(port, 6000 + number, kind=number % 3)
                number += 1
                flows.setdefault(ring, []).append(flow)
                await env.add_exact(flow.key(), delivery_action(m.ACT_HEADER, ring), wait=False)
        await env.wait_until(lambda: not env.commands.pending, 20000, "rule adds")

        # Three frames a flow, so each ring passes its end with both ports' entries
        for port in range(m.PORTS):
            traffic = []
            for ring_flows in flows.values():
                flow = ring_flows[port]
                traffic += [flow.sent(rng.choice((60, 129, 300))) for _ in range(3)]
            rng.shuffle(traffic)
            await env.rx[port].send_paced(traffic, env, rate=0.4)
        await env.drain()

        # Export entries split after three units and after the header
        for ring, head in {13: 253, 14: 255}.items():
            await place_ring(env, ring, head)
            first = 700 + 16 * ring
            for index in range(first, first + 2):
                image = m.record_update(bytes(64), m.INSTR_NETFLOW, ring, 100 + index,
                                        env.ptp_value - 50, 0x10)
                env.dram.write_record(index, image)
            await env.export_records(first, 2)

        # Completion ring placed two units before its end, with wildcard rules no frame matches
        unused = m.FlowKey(l3_type=1, ip_proto=99)
        await place_ring(env, m.COMPLETION_RING, RING_UNITS_4K - 2)
        for index in range(6):
            await env.commands.submit(m.wild_command(m.OP_WILD_ADD, 0, 40 + index, key=unused,
                                                     action=delivery_action(m.ACT_DROP, 0), enables=0b11))
        await env.fence()
        tail = await env.csr.read(m.ring_register(m.COMPLETION_RING, m.RING_TAIL)) & 0xFFFFF
        env.check(tail == 5, f"completion ring TAIL {tail} after 7 completions from unit 254")
        for index in range(6):
            await env.commands.submit(m.wild_command(m.OP_WILD_DELETE, 0, 40 + index))
        await env.wait_until(lambda: not env.commands.pending, 20000, "wildcard deletes")

        # Ring 10 held full by port 1: 17 frames of 14 units, one of 17 units fills the rest
        full_ring = 10
        await place_ring(env, full_ring, 0, drain=False)
        env.rings.watched.add(full_ring)
        full_flow = Flow(1, 6100, kind=1)
        await env.add_exact(full_flow.key(), delivery_action(m.ACT_WHOLE, full_ring))
        burst = [full_flow.sent(200) for _ in range(17)] + [full_flow.sent(256)]
        burst += [full_flow.sent(60) for _ in range(3)] + [full_flow.sent(200) for _ in range(2)]
        await env.rx[1].send_paced(burst, env, rate=0.5)
        await env.drain()
        await env.rings.poll([full_ring])
        dropped = env.model.counters[m.CNT_RING_FULL + full_ring]
        env.check(dropped == 5 and env.rings.read_unit[full_ring] == RING_UNITS_4K - 1,
                  f"ring {full_ring}: {dropped} drops, tail at unit {env.rings.read_unit[full_ring]}")

        # After software frees the ring, port 1 fills it past its end
        await env.rings.release(full_ring)
        await env.rx[1].send_paced([full_flow.sent(200) for _ in range(4)], env, rate=0.5)
        await env.drain()
        await env.rings.poll([full_ring])
        await env.rings.release(full_ring)
        await env.finish()

        for point in [f"ring.wrap.type{kind}" for kind in (m.ENTRY_WHOLE, m.ENTRY_TRIMMED, m.ENTRY_HEADER,
                                                            m.ENTRY_EXPORT)] + ["fate.ring_full.port1"]:
            env.check(env.coverage.get(point, 0) > 0, f"{point} not reached")
        for ring in list(trimmed) + list(headers):
            matched = env.scoreboard.matched[ring]
            env.check(matched == 6, f"ring {ring}: {matched} of 6 entries")
        report(env, [f"ring ends: {dropped} ring-full drops on ring {full_ring} from port 1, "
                     f"split entries {env.coverage.get('ring.wrap.type2', 0)} trimmed and "
                     f"{env.coverage.get('ring.wrap.type3', 0)} header, "
                     f"{env.coverage.get('ring.wrap.type4', 0)} export"])

@pyuvm.test()
class ExportRingFull(NfmBaseTest):
    """An export of more records than its 4 KB ring can hold, with the host reading entries
    but never moving HEAD. The ring keeps one unit free, so it takes 51 entries of five units,
    and the command completes with ring full and a count of 51."""

    async def body(self):
        env = self.env
        await env.configure()
        await env.wait_exact_clear()

        ring = 9
        await place_ring(env, ring, 0, drain=False)
        env.rings.watched.add(ring)
        first, count = 3000, 64
        for index in range(first, first + count):
            image = m.record_update(bytes(64), m.INSTR_NETFLOW, ring, 100 + index, env.ptp_value - 50, 0x10)
            env.dram.write_record(index, image)

        export = RangeExport(env, first, count)
        await export.run()
        fits = (RING_UNITS_4K - 1) // (1 + m.units_of(64))
        env.check(export.status == m.RING_FULL and export.info == fits,
                  f"export of {count} records into a ring of {fits} entries: status {export.status}, "
                  f"{export.info} sent")
        await env.rings.release(ring)
        await env.finish()
        report(env, [f"export into a full ring: status {export.status}, {export.info} of {count} sent, "
                     f"latency {export.command.latency} cycles"])

# =============================================================================
# 3. Insertion failure
# =============================================================================


@pyuvm.test()
class ExactInsertFail(NfmBaseTest):
    """Keys that share one slot tuple fill the four ways and the stash, and the next add
    fails. A delete frees a stash entry, which the failed key then takes."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 3)
        channel, default_channel = 3, 9
        default = delivery_action(m.ACT_WHOLE, default_channel).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_DEFAULT_ACTION_LO: default & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: default >> 32})
        await env.wait_exact_clear()

        solver = SlotSolver(rng)
        pool = SlotPool(rng)
        slots = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
        keys = [solver.key(slots) for _ in range(m.EXACT_WAYS + m.STASH_ENTRIES + 2)]
        if len(set(keys)) != len(keys):
            raise CheckFailure("solver gave one key twice")
        action = delivery_action(m.ACT_WHOLE, channel)

        # Four ways, then the eight stash entries in order
        places = []
        for key in keys[:m.EXACT_WAYS + m.STASH_ENTRIES]:
            command = await env.add_exact(key, action)
            places.append(command.completion["time"])
        env.check(places == list(range(m.EXACT_WAYS + m.STASH_ENTRIES)),
                  f"adds of one slot tuple took places {places}")

        failed_key = keys[m.EXACT_WAYS + m.STASH_ENTRIES]
        failed = await env.add_exact(failed_key, action)
        env.check(failed.expected.status == m.INSERT_FAIL, f"model gives status {failed.expected.status}")
        env.check((failed.completion["flags"], failed.completion["time"]) == (m.INSERT_FAIL, 0),
                  f"add with no slot, path or stash entry: status {failed.completion['flags']} "
                  f"info {failed.completion['time']:#x}")
        again = await env.add_exact(keys[5], action)
        env.check(again.completion["flags"] == m.EXISTS,
                  f"add of a stash key: status {again.completion['flags']}")

        # The failed key and one in the stash are looked up on both ports
        probes = [keys[0], keys[6], failed_key]
        await self.lookups(env, probes)

        # A delete frees stash entry 2, which the failed key takes, and the table is full again
        await env.commands.run(m.exact_command(m.OP_EXACT_DELETE, 0, keys[6]))
        retry = await env.add_exact(failed_key, action)
        env.check(retry.completion["time"] == m.EXACT_WAYS + 2,
                  f"failed key added after a stash delete took place {retry.completion['time']:#x}")
        last = await env.add_exact(keys[-1], action)
        env.check(last.completion["flags"] == m.INSERT_FAIL,
                  f"second failed add: status {last.completion['flags']}")
        await self.lookups(env, probes + [keys[-1]])
        counters = await env.finish()
        env.check(counters[m.CNT_INSERT_FAIL] == 2, f"INSERT_FAIL {counters[m.CNT_INSERT_FAIL]}")
        report(env, [f"insertion failure: places {places}, latencies "
                     f"{[command.latency for command in (failed, retry, last)]} cycles"])

    async def lookups(self, env, keys):
        for port in range(m.PORTS):
            await env.rx[port].send_paced([key_frame(key, port) for key in keys], env, rate=0.5)
        await env.drain()

# =============================================================================
# 4. Adds contending for one slot
# =============================================================================


class ContendedSlot:
    """The first add has one displacement path of `length` moves, whose free end is the only
    free slot of the second add. Twelve rules on a closed slot tuple fill its slots and the
    stash first, so every add must search and a stash move never finds a way out. The add
    that loses the slot has no path left and fails."""

    def __init__(self, solver, pool, length):
        self.length = length
        closed = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
        self.stash_fill = [solver.key(closed) for _ in range(m.EXACT_WAYS + m.STASH_ENTRIES)]

        # The chain ends in way 0 and its free slot is in way 1
        self.ways = [(length - 1 - step) % 2 for step in range(length + 1)]
        self.indices = [pool.fresh(way) for way in self.ways]
        shared = tuple(pool.fresh(way) for way in range(m.EXACT_WAYS))
        self.group = closed_group(solver, shared)
        self.chain = []
        for step in range(1, length + 1):
            slots = [None, None, shared[2], shared[3]]
            slots[self.ways[step - 1]] = self.indices[step - 1]
            slots[self.ways[step]] = self.indices[step]
            self.chain.append(solver.key(slots))
        self.first = solver.key(self.edge(shared, 0))
        self.second = solver.key(self.edge(shared, length))

    def edge(self, shared, step):
        slots = [None, None, shared[2], shared[3]]
        slots[self.ways[step]] = self.indices[step]
        slots[1 - self.ways[step]] = shared[1 - self.ways[step]]
        return slots

    def setup_order(self):
        return self.stash_fill + self.group + self.chain[::-1]

    def keys(self):
        return self.stash_fill + self.group + self.chain + [self.first, self.second]

    def outcomes(self, rival, cut):
        """(status, place, moves) of the adds in ring order, and with the rival command first.
        A delete of chain rule `cut` frees a slot that the first add reaches in cut - 1 moves."""
        start = self.ways[0]
        if rival == "delete":
            return ((m.DONE, start, self.length),), ((m.DONE, start, cut - 1),)
        failed = (m.INSERT_FAIL, 0, 0)
        ring_order = ((m.DONE, start, self.length), failed)
        second_first = (failed, (m.DONE, self.ways[self.length], 0))
        return ring_order, second_first


@pyuvm.test()
class ContestedAdds(NfmBaseTest):
    """Two adds in one doorbell contend for one free slot while the stash is full. The younger
    needs no search, so it may take effect before the older one finishes its eight-move
    search. Whichever add loses the slot fails."""

    rival = "add"
    cut = 3

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 4)
        channel, default_channel = 3, 9
        default = delivery_action(m.ACT_WHOLE, default_channel).word()
        await env.configure(commit={m.REG_KEY_CTRL: 1, m.REG_CUCKOO_DEPTH: 8,
                                    m.REG_DEFAULT_ACTION_LO: default & 0xFFFFFFFF,
                                    m.REG_DEFAULT_ACTION_HI: default >> 32})
        await env.wait_exact_clear()

        solver = SlotSolver(rng)
        pool = SlotPool(rng)
        setup = ContendedSlot(solver, pool, 8)
        keys = setup.keys()
        if len(set(keys)) != len(keys):
            raise CheckFailure("solver gave one key twice")
        action = delivery_action(m.ACT_WHOLE, channel)

        # Stash fill first, then the group and the chain from its free end
        issued = []
        for key in setup.setup_order():
            issued.append(await env.add_exact(key, action))
        if not env.model.exact.layout_exact:
            raise CheckFailure("set-up adds left the model's layout open")
        stash = [env.model.exact.where.get(key.pack()) for key in setup.stash_fill[m.EXACT_WAYS:]]
        if stash != [("stash", entry) for entry in range(m.STASH_ENTRIES)]:
            raise CheckFailure(f"stash fill at {stash}")
        for step, key in enumerate(setup.chain):
            where = env.model.exact.where.get(key.pack())
            if where != ("way", setup.ways[step], setup.indices[step]):
                raise CheckFailure(f"chain rule {step + 1} at {where}")

        # Both commands in one doorbell, the add with the long search first
        first = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, setup.first, action),
                                          doorbell=False)
        if self.rival == "add":
            second = await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, setup.second, action))
            adds = (first, second)
        else:
            deleted = setup.chain[self.cut - 1]
            second = await env.commands.submit(m.exact_command(m.OP_EXACT_DELETE, 0, deleted))
            adds = (first,)
        ring_order, rival_first = setup.outcomes(self.rival, self.cut)
        predicted = tuple((command.expected.status, command.expected.info, command.expected.displaced)
                          for command in adds)
        if predicted != ring_order:
            raise CheckFailure(f"model predicts {predicted}, planned {ring_order}")
        await env.commands.wait(first)
        await env.commands.wait(second)
        issued += [first, second]
        seen = tuple((command.completion["flags"],)
                     + m.completion_place(m.OP_EXACT_ADD, command.completion["flags"],
                                          command.completion["time"])
                     for command in adds)
        env.check(seen in (ring_order, rival_first),
                  f"add and {self.rival} in contention: (status, place, moves) {seen}, "
                  f"allowed {ring_order} or {rival_first}")
        if self.rival == "delete":
            env.check(second.completion["flags"] == m.DONE,
                      f"delete in contention: status {second.completion['flags']}")

        # Every rule held is found from both ports, and a deleted or failed one is not
        if self.rival == "add":
            missing = setup.second if seen == ring_order else setup.first
            held = [key for key in keys if key != missing]
        else:
            missing = deleted
            held = [key for key in keys if key not in (deleted, setup.second)]
        for port in range(m.PORTS):
            await env.rx[port].send_paced([key_frame(key, port) for key in held + [missing]], env, rate=0.5)
        counters = await env.finish()
        env.check(env.model.counters[m.CNT_EXACT_HIT] == 2 * len(held),
                  f"{env.model.counters[m.CNT_EXACT_HIT]} exact hits for {2 * len(held)} held keys")
        failures = 1 if self.rival == "add" else 0
        env.check(counters[m.CNT_INSERT_FAIL] == failures,
                  f"INSERT_FAIL {counters[m.CNT_INSERT_FAIL]}, expected {failures}")
        rival = "an add" if self.rival == "add" else "a delete"
        order = "ring order" if seen == ring_order else f"{rival} first"
        report(env, [f"add contending with {rival}: {order}, (status, place, moves) {seen}, "
                     f"latencies {first.latency} of {first.bound} and {second.latency} of "
                     f"{second.bound} cycles"])

        # Latency of every completion
        unmeasured = [command for command in issued if command.latency < 0]
        env.check(not unmeasured, f"latency not measured for tags {[hex(command.tag) for command in unmeasured]}")
        late = env.commands.late(issued)
        env.check(not late, "completions later than their bound:\n" + "\n".join(latency_lines(late)),
                  latency=True)


@pyuvm.test()
class ContestedDelete(ContestedAdds):
    """An add with an eight-move search, the stash full, and in the same doorbell a delete of
    the third rule on its path. If the delete takes effect first, the add plans again and
    needs two moves."""

    rival = "delete"

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_corners"))
    def test_nfm_corners(testcase):
        run_module("test_nfm_corners", testcase=testcase)
