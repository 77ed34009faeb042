# =============================================================================
# test_nfm_parse.py : nfm_parse unit tests
# =============================================================================

import os
import random
import sys
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.contrib.mpls import MPLS
from scapy.layers.inet import ICMP, IP, IPOption_NOP, TCP, UDP
from scapy.layers.inet6 import (
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
    ICMPv6EchoRequest,
    ICMPv6Unknown,
    PadN,
)
from scapy.layers.ipsec import AH
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

sys.path.insert(0, str(Path(__file__).resolve().parent))
import parse_model  # noqa: E402

LONG = os.environ.get("NFM_LONG") == "1"
CLOCK_NS = 2
MIN_FRAME = 60
HANDLE_W = 11
MAX_FRAME_LEN = (1 << 14) - 1
PARSE_LATENCY = 9

# =============================================================================
# Frames
# =============================================================================


def random_mac(rng):
    return ":".join(f"{rng.randrange(256):02x}" for _ in range(6))


def random_v4(rng):
    return ".".join(str(rng.randrange(256)) for _ in range(4))


def random_v6(rng):
    return ":".join(f"{rng.randrange(65536):x}" for _ in range(8))


def payload(rng, low=0, high=64):
    return Raw(bytes(rng.randrange(256) for _ in range(rng.randint(low, high))))


def vlan_tag(rng, kind=None):
    kind = kind or rng.choice([Dot1Q, Dot1AD])
    return kind(prio=rng.randrange(8), dei=rng.randrange(2), vlan=rng.randrange(4096))


def label_stack(rng, count, bottom=True):
    labels = None
    for index in range(count):
        last = bottom and index == count - 1
        label = MPLS(label=rng.randrange(1 << 20), cos=rng.randrange(8), s=int(last),
                     ttl=rng.randrange(256))
        labels = label if labels is None else labels / label
    return labels


def transport(rng, kind, icmp6=False):
    if kind == "tcp":
        words = rng.randrange(11)
        return TCP(sport=rng.randrange(65536), dport=rng.randrange(65536),
                   flags=rng.randrange(512), options=[("NOP", None)] * (4 * words))
    if kind == "udp":
        return UDP(sport=rng.randrange(65536), dport=rng.randrange(65536))
    if kind == "icmp" and icmp6:
        if rng.random() < 0.5:
            return ICMPv6EchoRequest(id=rng.randrange(65536))
        return ICMPv6Unknown(type=rng.randrange(256), code=rng.randrange(256))
    if kind == "icmp":
        return ICMP(type=rng.randrange(256), code=rng.randrange(256))
    return None


def extension(rng, kind, next_header):
    if kind == "hop":
        return IPv6ExtHdrHopByHop(nh=next_header, options=[PadN(optdata=bytes(rng.randrange(40)))])
    if kind == "dst":
        return IPv6ExtHdrDestOpt(nh=next_header, options=[PadN(optdata=bytes(rng.randrange(40)))])
    if kind == "route":
        return IPv6ExtHdrRouting(nh=next_header,
                                 addresses=[random_v6(rng) for _ in range(rng.randrange(3))])
    if kind == "frag":
        return IPv6ExtHdrFragment(nh=next_header, offset=0, m=rng.randrange(2),
                                  id=rng.randrange(1 << 32))
    icv_words = rng.randrange(1, 6)
    return AH(nh=next_header, payloadlen=icv_words + 1, spi=rng.randrange(1 << 32),
              icv=bytes(rng.randrange(256) for _ in range(4 * icv_words)))


PROTO_OF = {"tcp": 6, "udp": 17, "icmp": 1, "hop": 0, "dst": 60, "route": 43, "frag": 44,
            "ah": 51}


def ipv6_chain(rng, extensions, final, later_fragment=False):
    """IPv6 header, extension headers and a final header; final is a name or a number."""
    final_proto = PROTO_OF.get(final, final) if isinstance(final, str) else final
    if final == "icmp":
        final_proto = 58
    protos = [PROTO_OF[kind] for kind in extensions] + [final_proto]
    packet = IPv6(src=random_v6(rng), dst=random_v6(rng), tc=rng.randrange(256),
                  fl=rng.randrange(1 << 20), hlim=rng.randrange(256), nh=protos[0])
    for index, kind in enumerate(extensions):
        header = extension(rng, kind, protos[index + 1])
        if kind == "frag" and later_fragment:
            header.offset = rng.randrange(1, 1 << 13)
        packet = packet / header
    layer = transport(rng, final, icmp6=True) if isinstance(final, str) else None
    if layer is not None and not (later_fragment and "frag" in extensions):
        packet = packet / layer
    return packet / payload(rng)


def ipv4_packet(rng, final="tcp", option_words=0, first_fragment=False, later_fragment=False,
                proto=None):
    layer = transport(rng, final) if proto is None else None
    ip = IP(src=random_v4(rng), dst=random_v4(rng), tos=rng.randrange(256),
            ttl=rng.randrange(256), id=rng.randrange(65536),
            options=[IPOption_NOP()] * (4 * option_words))
    if proto is not None:
        ip.proto = proto
    if first_fragment:
        ip.flags = "MF"
    if later_fragment:
        ip.frag = rng.randrange(1, 1 << 13)
        ip.flags = rng.choice(["MF", 0])
        if layer is not None:
            ip.proto = PROTO_OF[final]
            layer = Raw(bytes(layer))
    packet = ip / layer if layer is not None else ip
    return packet / payload(rng)


def ethernet(rng, vlans=0, ethertype=None, tag_kinds=None):
    frame = Ether(dst=random_mac(rng), src=random_mac(rng))
    for index in range(vlans):
        kind = tag_kinds[index] if tag_kinds else None
        frame = frame / vlan_tag(rng, kind)
    if ethertype is not None:
        frame.lastlayer().type = ethertype
    return frame


def frame_bytes(packet):
    data = bytes(packet)
    if len(data) < MIN_FRAME:
        data += bytes(MIN_FRAME - len(data))
    return data


def random_packet(rng):
    """One frame from a random mix of header stacks."""
    vlans = rng.choices([0, 1, 2, 3], weights=[50, 25, 20, 3])[0]
    labels = rng.choices([0, 1, 2, 3, 4, 5], weights=[65, 8, 8, 8, 8, 3])[0]
    l3 = rng.choices(["ipv4", "ipv6", "arp", "other"], weights=[45, 45, 5, 5])[0]
    if labels and l3 in ("arp", "other"):
        l3 = "mpls_other"
    frame = ethernet(rng, vlans)
    if labels:
        mpls_type = rng.choice([0x8847, 0x8848])
        frame.lastlayer().type = mpls_type
        frame = frame / label_stack(rng, labels, bottom=labels <= 4)
    final = rng.choices(["tcp", "udp", "icmp", 47, 50, 132], weights=[35, 30, 15, 5, 5, 5])[0]
    if l3 == "ipv4":
        later = rng.random() < 0.1
        first = not later and rng.random() < 0.1
        option_words = rng.choice([0, 0, 0, 1, 3, 10])
        if isinstance(final, str):
            body = ipv4_packet(rng, final, option_words, first, later)
        else:
            body = ipv4_packet(rng, option_words=option_words, later_fragment=later,
                               proto=final)
        if rng.random() < 0.03:
            body.version = 6
        if rng.random() < 0.03:
            body.ihl = rng.randrange(5)
        if final == "tcp" and not later and rng.random() < 0.03:
            body[TCP].dataofs = rng.randrange(5)
    elif l3 == "ipv6":
        count = rng.choices([0, 1, 2, 3, 4, 5], weights=[40, 20, 15, 10, 10, 5])[0]
        kinds = [rng.choice(["hop", "dst", "route", "frag", "ah"]) for _ in range(count)]
        if rng.random() < 0.1:
            final = 59
        later = "frag" in kinds and rng.random() < 0.3
        body = ipv6_chain(rng, kinds, final, later_fragment=later)
        if rng.random() < 0.03:
            body.version = 4
    elif l3 == "arp":
        if not labels:
            frame.lastlayer().type = 0x0806
        body = ARP(psrc=random_v4(rng), pdst=random_v4(rng))
    elif l3 == "mpls_other":
        body = Raw(bytes([rng.choice([0x00, 0x10, 0x50, 0x70, 0xA0, 0xF0])]) +
                   bytes(rng.randrange(256) for _ in range(40)))
    else:
        frame.lastlayer().type = rng.choice([0x88CC, 0x22F0, 0x9000, 0x0842])
        body = payload(rng, 10, 60)
    return frame / body


# =============================================================================
# Stimulus items
# =============================================================================


@dataclass
class Item:
    desc: int
    marker: bool
    fields: dict
    parsed: object = None
    frame: bytes = b""
    name: str = ""


def packet_item(rng, packet, frame_len=None, name=""):
    data = frame_bytes(packet) if not isinstance(packet, bytes) else packet
    if frame_len is None:
        frame_len = len(data)
    visible = min(frame_len, len(data), parse_model.WINDOW_BYTES)
    window = data[:visible] + bytes(rng.randrange(256)
                                    for _ in range(parse_model.WINDOW_BYTES - visible))
    fields = {
        "marker": 0,
        "rx_port": rng.randrange(2),
        "timestamp": rng.randrange(1 << 64),
        "frame_len": frame_len,
        "handle": rng.randrange(1 << HANDLE_W),
        "window": int.from_bytes(window, "little"),
    }
    parsed = parse_model.parse(data, frame_len)
    return Item(parse_model.pack(parse_model.DESC_FIELDS, fields), False, fields, parsed, data,
                name)


def marker_item(rng):
    fields = {
        "marker": 1,
        "rx_port": rng.randrange(2),
        "timestamp": rng.randrange(1 << 64),
        "frame_len": rng.randrange(1 << 14),
        "handle": rng.randrange(1 << HANDLE_W),
        "window": rng.randrange(1 << (8 * parse_model.WINDOW_BYTES)),
    }
    return Item(parse_model.pack(parse_model.DESC_FIELDS, fields), True, fields, name="marker")


def rule_mark_item(rng, sequence):
    """A rule mark: a marker that must not switch the key masks."""
    item = marker_item(rng)
    item.fields.update({"rule_mark": 1, "mark_sequence": sequence})
    item.desc = parse_model.pack(parse_model.DESC_FIELDS, item.fields)
    item.name = f"rule mark {sequence}"
    return item


# =============================================================================
# Bench
# =============================================================================


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.expected = deque()
        self.active_ignore = (0, 0)
        self.csr = (0, 0)
        self.cycle = 0
        self.accepted = 0
        self.received = 0
        self.checked_packets = 0
        self.accept_cycles = []
        self.output_cycles = []
        self.mask_uses = {}
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

    def drive_idle(self):
        dut = self.dut
        dut.rx_parse_valid.value = 0
        dut.rx_parse_desc.value = 0
        dut.parse_exact_ready.value = 0
        dut.csr_parse_key_ignore_port.value = self.csr[0]
        dut.csr_parse_key_ignore_vlan.value = self.csr[1]

    async def reset(self, cycles=5):
        self.drive_idle()
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            assert int(self.dut.rx_parse_ready.value) == 0, "ready high in reset"
            assert int(self.dut.parse_exact_valid.value) == 0, "output valid in reset"
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.expected.clear()
        self.active_ignore = (0, 0)

    def set_csr(self, port, vlan):
        self.csr = (port, vlan)
        self.dut.csr_parse_key_ignore_port.value = port
        self.dut.csr_parse_key_ignore_vlan.value = vlan

    def on_accept(self, item):
        self.accepted += 1
        self.accept_cycles.append(self.cycle)
        if item.marker:
            if not item.fields.get("rule_mark"):
                self.active_ignore = self.csr
            self.expected.append((item, None))
        else:
            self.expected.append((item, self.active_ignore))
            self.mask_uses[self.active_ignore] = self.mask_uses.get(self.active_ignore, 0) + 1

    def check_output(self, word):
        assert self.expected, f"cycle {self.cycle}: output with nothing expected"
        item, ignore = self.expected.popleft()
        self.received += 1
        self.output_cycles.append(self.cycle)
        got = parse_model.unpack(parse_model.PARSED_FIELDS, word)
        assert got["marker"] == int(item.marker), (
            f"cycle {self.cycle}: marker bit {got['marker']} for {item.name}")
        for name in ("rule_mark", "mark_sequence"):
            assert got[name] == item.fields.get(name, 0), (
                f"cycle {self.cycle}: {name} {got[name]} for {item.name}")
        if item.marker:
            return
        for name in ("rx_port", "timestamp", "frame_len", "handle"):
            assert got[name] == item.fields[name], (
                f"{item.name}: {name} {got[name]:#x} expected {item.fields[name]:#x}")
        expected_key = item.parsed.key(item.fields["rx_port"], *ignore)
        got_key = parse_model.unpack(parse_model.KEY_FIELDS, got["key"])
        record = got["header"].to_bytes(parse_model.PHDR_BYTES, "little")
        expected_record = item.parsed.record()
        problems = [f"key.{name} {got_key[name]:#x} expected {expected_key[name]:#x}"
                    for name in expected_key if got_key[name] != expected_key[name]]
        problems += [f"record byte {i}: {record[i]:#04x} expected {expected_record[i]:#04x}"
                     for i in range(parse_model.PHDR_BYTES) if record[i] != expected_record[i]]
        if problems:
            raise AssertionError(
                f"{item.name} frame_len {item.fields['frame_len']} ({item.parsed}):\n  " +
                "\n  ".join(problems) + f"\n  frame {item.frame[:160].hex()}")
        self.checked_packets += 1

    async def run(self, items, valid_rate=1.0, ready_rate=1.0, max_cycles=None, csr_rate=0.0,
                  reset_at=(), reset_cycles=4):
        """Drive items, check every output, then drain; fails past max_cycles."""
        dut = self.dut
        rng = self.rng
        max_cycles = max_cycles or 40 * len(items) + 200
        start = self.cycle
        index = 0
        pending = None
        accepted_last = False
        resets = sorted(reset_at)
        release_cycle = None
        quiet = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle - start <= max_cycles, (
                f"watchdog: {self.cycle - start} cycles, {self.received} of {self.accepted} out")

            # Drive
            if accepted_last:
                pending = None
            if resets and self.accepted >= resets[0]:
                resets.pop(0)
                dut.rst_n.value = 0
                self.expected.clear()
                self.active_ignore = (0, 0)
                for _ in range(reset_cycles):
                    dut.parse_exact_ready.value = rng.random() < ready_rate
                    await ReadOnly()
                    assert int(dut.rx_parse_ready.value) == 0, "ready high in reset"
                    assert int(dut.parse_exact_valid.value) == 0, "output valid in reset"
                    await RisingEdge(dut.clk)
                    self.cycle += 1
                dut.rst_n.value = 1
                release_cycle = self.cycle
            if pending is None and index < len(items) and rng.random() < valid_rate:
                pending = items[index]
                index += 1
                dut.rx_parse_desc.value = pending.desc
            if release_cycle is not None and pending is None and index < len(items):
                pending = items[index]
                index += 1
                dut.rx_parse_desc.value = pending.desc
            dut.rx_parse_valid.value = int(pending is not None)
            dut.parse_exact_ready.value = int(rng.random() < ready_rate)
            if csr_rate and rng.random() < csr_rate:
                self.set_csr(rng.randrange(2), rng.randrange(2))

            # Sample
            await ReadOnly()
            accepted_last = pending is not None and int(dut.rx_parse_ready.value) == 1
            if accepted_last:
                if release_cycle is not None:
                    assert self.cycle - release_cycle <= 1, "first access after reset waited"
                self.on_accept(pending)
            release_cycle = None if accepted_last else release_cycle
            if int(dut.parse_exact_valid.value) and int(dut.parse_exact_ready.value):
                self.check_output(dut.parse_exact_parsed.value.to_unsigned())
            # Drain, then watch for stray outputs
            if index >= len(items) and (pending is None or accepted_last) and not self.expected:
                quiet += 1
                if quiet > 20:
                    break
        assert not self.expected
        assert int(dut.parse_exact_valid.value) == 0, "output after every item was received"


async def start(dut, seed):
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


# =============================================================================
# Directed frames
# =============================================================================


def directed_packets(rng):
    cases = []

    def add(name, packet, frame_len=None):
        cases.append(packet_item(rng, packet, frame_len, name))

    # Plain, tagged and labelled IPv4 and IPv6
    for final in ["tcp", "udp", "icmp"]:
        add(f"ipv4 {final}", ethernet(rng) / ipv4_packet(rng, final))
        add(f"ipv6 {final}", ethernet(rng) / ipv6_chain(rng, [], final))
    for proto in [47, 50, 132, 2, 0, 51, 59]:
        add(f"ipv4 proto {proto}", ethernet(rng) / ipv4_packet(rng, proto=proto))
    for proto in [59, 50, 47, 1]:
        add(f"ipv6 next header {proto}", ethernet(rng) / ipv6_chain(rng, [], proto))
    add("ipv6 icmp proto 1", ethernet(rng) / IPv6(nh=1) / ICMP(type=8, code=3) / payload(rng))
    for vlans, kinds in [(1, [Dot1Q]), (1, [Dot1AD]), (2, [Dot1AD, Dot1Q]), (2, [Dot1Q, Dot1Q]),
                         (2, [Dot1AD, Dot1AD])]:
        add(f"{vlans} vlan ipv4", ethernet(rng, vlans, tag_kinds=kinds) / ipv4_packet(rng))
        add(f"{vlans} vlan ipv6",
            ethernet(rng, vlans, tag_kinds=kinds) / ipv6_chain(rng, [], "udp"))
    add("3 vlan", ethernet(rng, 3) / ipv4_packet(rng))
    for vlans in [0, 1, 2]:
        for labels in [1, 2, 3, 4]:
            for mpls_type in [0x8847, 0x8848]:
                frame = ethernet(rng, vlans, ethertype=mpls_type) / label_stack(rng, labels)
                add(f"{vlans} vlan {labels} mpls ipv4", frame / ipv4_packet(rng, "udp"))
                frame = ethernet(rng, vlans, ethertype=mpls_type) / label_stack(rng, labels)
                add(f"{vlans} vlan {labels} mpls ipv6", frame / ipv6_chain(rng, ["hop"], "tcp"))
        frame = ethernet(rng, vlans, ethertype=0x8847) / label_stack(rng, 5, bottom=False)
        add(f"{vlans} vlan 5 mpls", frame / MPLS(s=1) / ipv4_packet(rng))
        frame = ethernet(rng, vlans, ethertype=0x8847) / label_stack(rng, 2)
        add(f"{vlans} vlan mpls non-ip", frame / Raw(b"\x00\x00" + bytes(60)))
        frame = ethernet(rng, vlans, ethertype=0x8847) / label_stack(rng, 1)
        add(f"{vlans} vlan mpls nibble 5", frame / Raw(b"\x55" + bytes(60)))

    # IPv4 options and fragments
    for words in range(1, 11):
        add(f"ipv4 {words} option words", ethernet(rng) / ipv4_packet(rng, "tcp", words))
    add("ipv4 first fragment", ethernet(rng) / ipv4_packet(rng, "tcp", first_fragment=True))
    add("ipv4 later fragment tcp", ethernet(rng) / ipv4_packet(rng, "tcp", later_fragment=True))
    add("ipv4 later fragment icmp", ethernet(rng) / ipv4_packet(rng, "icmp", later_fragment=True))

    # IPv6 extension headers, each kind and mixes
    for kind in ["hop", "dst", "route", "frag", "ah"]:
        for final in ["tcp", "udp", "icmp"]:
            add(f"ipv6 {kind} {final}", ethernet(rng) / ipv6_chain(rng, [kind], final))
    for chain in [["hop", "dst"], ["hop", "route", "dst"], ["hop", "ah", "route", "dst"],
                  ["hop", "frag", "ah", "dst"], ["ah", "ah", "ah", "ah"],
                  ["frag", "dst", "dst", "dst"]]:
        add(f"ipv6 {'+'.join(chain)}", ethernet(rng, 1) / ipv6_chain(rng, chain, "tcp"))
        add(f"ipv6 {'+'.join(chain)} no next", ethernet(rng) / ipv6_chain(rng, chain, 59))
    for chain in [["hop", "dst", "route", "ah", "dst"], ["dst"] * 5, ["hop", "dst", "route",
                                                                      "frag", "ah"]]:
        add(f"ipv6 fifth extension {chain[-1]}", ethernet(rng) / ipv6_chain(rng, chain, "udp"))
    add("ipv6 first fragment", ethernet(rng) / ipv6_chain(rng, ["frag"], "udp"))
    for reserved in range(1, 4):
        # Reserved bits beside the offset, and a nonzero reserved byte, change nothing
        packet = ethernet(rng) / ipv6_chain(rng, ["frag", "dst"], "tcp")
        packet[IPv6ExtHdrFragment].res1 = rng.randrange(1, 256)
        packet[IPv6ExtHdrFragment].res2 = reserved
        add(f"ipv6 first fragment reserved {reserved}", packet)
    add("ipv6 later fragment", ethernet(rng) / ipv6_chain(rng, ["frag"], "udp",
                                                          later_fragment=True))
    add("ipv6 later fragment after two", ethernet(rng, 2) / ipv6_chain(
        rng, ["hop", "route", "frag"], "tcp", later_fragment=True))

    # Non-IP
    add("arp", ethernet(rng) / ARP(psrc=random_v4(rng)))
    add("vlan arp", ethernet(rng, 1) / ARP())
    add("lldp", ethernet(rng, ethertype=0x88CC) / payload(rng, 40, 40))

    # Malformed headers
    bad = ipv4_packet(rng)
    bad.version = 6
    add("ipv4 version 6", ethernet(rng) / bad)
    for ihl in range(5):
        bad = ipv4_packet(rng, "udp")
        bad.ihl = ihl
        add(f"ipv4 ihl {ihl}", ethernet(rng) / bad)
    bad = ipv6_chain(rng, [], "tcp")
    bad.version = 4
    add("ipv6 version 4", ethernet(rng) / bad)
    for offset in range(5):
        bad = ipv4_packet(rng, "tcp")
        bad[TCP].dataofs = offset
        add(f"tcp data offset {offset}", ethernet(rng) / bad)
    return cases


def window_limit_packets(rng):
    """Headers that end at, or run past, the 256-byte window."""
    cases = []

    def add(name, packet, frame_len=None):
        cases.append(packet_item(rng, packet, frame_len, name))

    def padded_hop(nh, length):
        # Hop-by-hop header of exactly length bytes (a multiple of 8)
        return IPv6ExtHdrHopByHop(nh=nh, options=[PadN(optdata=bytes(length - 4))])

    # TCP starting between bytes 214 and 254, ending at or past byte 256
    for vlans in [0, 1, 2]:
        for length in [160, 168, 176, 184, 192]:
            start = 14 + 4 * vlans + 40 + length
            room = (256 - start) // 4
            for tcp_words in sorted({5, max(5, room), max(5, min(15, room + 1))}):
                packet = (ethernet(rng, vlans) / IPv6(nh=0) / padded_hop(6, length) /
                          TCP(options=[("NOP", None)] * (4 * (tcp_words - 5))) /
                          payload(rng, 100, 300))
                add(f"tcp at {start} words {tcp_words}", packet)
    # Extension header straddling and past 256
    for length in [184, 192, 200, 208, 216, 240, 248]:
        packet = (ethernet(rng, 2) / IPv6(nh=0) / padded_hop(60, length) /
                  IPv6ExtHdrDestOpt(nh=17) / UDP() / payload(rng, 200, 300))
        add(f"hop {length} then destination options", packet)
    # Frames longer than the window with everything inside
    add("long frame", ethernet(rng) / ipv4_packet(rng, "tcp") / payload(rng, 1000, 1400))
    add("jumbo length", ethernet(rng) / ipv6_chain(rng, ["hop"], "udp"), MAX_FRAME_LEN)
    # IPv6 fragment header across a 64-byte beat boundary
    for vlans, before in [(0, 8), (1, 0), (2, 0), (0, 72), (2, 64), (0, 136)]:
        for later in [False, True]:
            packet = ethernet(rng, vlans) / IPv6(nh=0 if before else 44)
            if before:
                packet = packet / padded_hop(44, before)
            fragment = IPv6ExtHdrFragment(nh=6, m=1, id=rng.randrange(1 << 32),
                                          offset=rng.randrange(1, 1 << 13) if later else 0)
            packet = packet / fragment / TCP(sport=rng.randrange(65536)) / payload(rng, 8, 40)
            start = len(packet) - len(packet[IPv6ExtHdrFragment])
            assert start // 64 != (start + 7) // 64, start
            add(f"fragment at {start}, {vlans} vlan, later {later}", packet)
    return cases


def cut_frames(rng):
    """Deep header stacks cut at every frame length."""
    stacks = [
        ethernet(rng, 2, ethertype=0x8847) / label_stack(rng, 4) /
        ipv6_chain(rng, ["hop", "route", "frag", "ah"], "tcp"),
        ethernet(rng, 1) / ipv4_packet(rng, "tcp", option_words=6),
        ethernet(rng, 2) / ipv4_packet(rng, "udp"),
        ethernet(rng, 1, ethertype=0x8848) / label_stack(rng, 2) / ipv6_chain(rng, ["dst"], "icmp"),
        ethernet(rng) / ipv4_packet(rng, "icmp"),
        ethernet(rng, 3) / ipv4_packet(rng),
    ]
    cases = []
    for number, stack in enumerate(stacks):
        data = bytes(stack)
        for frame_len in range(0, min(len(data), 200) + 1):
            cases.append(packet_item(rng, data, frame_len, f"stack {number} cut at {frame_len}"))
    return cases


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_directed(dut):
    """Every header combination once, no backpressure."""
    bench = await start(dut, 1)
    items = directed_packets(bench.rng)
    await bench.run(items)
    assert bench.checked_packets == len(items)


@cocotb.test()
async def test_window_limit(dut):
    """Headers around the end of the window and a fragment header across a beat."""
    bench = await start(dut, 2)
    items = window_limit_packets(bench.rng)
    await bench.run(items, valid_rate=0.7, ready_rate=0.7)
    assert bench.checked_packets == len(items)
    assert any(item.parsed.truncated for item in items)
    assert any(item.parsed.l4_valid and item.parsed.l4_offset >= 230 for item in items)


@cocotb.test()
async def test_cut_frames(dut):
    """Headers cut by the frame end at every length."""
    bench = await start(dut, 3)
    items = cut_frames(bench.rng)
    await bench.run(items, valid_rate=0.9, ready_rate=0.8)
    assert bench.checked_packets == len(items)


@cocotb.test()
async def test_random_backpressure(dut):
    """Random header mix under random valid gaps and output stalls."""
    bench = await start(dut, 4)
    count = 6000 if LONG else 1200
    items = [packet_item(bench.rng, random_packet(bench.rng), name=f"random {i}")
             for i in range(count)]
    for i in range(0, count, 7):
        if bench.rng.random() < 0.3:
            data = items[i].frame
            items[i] = packet_item(bench.rng, data, bench.rng.randrange(len(data) + 1),
                                   f"random {i} cut")
    for valid_rate, ready_rate in [(1.0, 0.5), (0.6, 1.0), (0.9, 0.2)]:
        part = count // 3
        chunk, items = items[:part], items[part:]
        await bench.run(chunk, valid_rate, ready_rate)
    assert bench.checked_packets > count // 2


@cocotb.test()
async def test_markers(dut):
    """Commit markers switch the key masks at their place in the stream."""
    bench = await start(dut, 5)
    rng = bench.rng
    items = []
    for i in range(600):
        if rng.random() < 0.12:
            items.append(marker_item(rng))
        else:
            packet = ethernet(rng, rng.choice([0, 1, 2])) / ipv4_packet(rng, "udp")
            items.append(packet_item(rng, packet, name=f"packet {i}"))
    await bench.run(items, valid_rate=0.8, ready_rate=0.6, csr_rate=0.3)
    assert sum(item.marker for item in items) > 40
    for masks in [(0, 0), (0, 1), (1, 0), (1, 1)]:
        assert bench.mask_uses.get(masks, 0) >= 10, f"masks {masks} used too little"


@cocotb.test()
async def test_rule_marks(dut):
    """Rule marks pass in stream order with their sequence and leave the key masks alone."""
    bench = await start(dut, 7)
    rng = bench.rng
    items = []
    sequence = 0
    for i in range(600):
        roll = rng.random()
        if roll < 0.05:
            items.append(marker_item(rng))
        elif roll < 0.25:
            sequence = (sequence + 1) & 0xFF
            items.append(rule_mark_item(rng, sequence))
        else:
            packet = ethernet(rng, rng.choice([0, 1, 2])) / ipv4_packet(rng, "udp")
            items.append(packet_item(rng, packet, name=f"packet {i}"))
    await bench.run(items, valid_rate=0.8, ready_rate=0.6, csr_rate=0.3)
    assert sum(bool(item.fields.get("rule_mark")) for item in items) > 80
    assert bench.checked_packets > 300


@cocotb.test()
async def test_reset_mid_stream(dut):
    """Reset while packets are in flight, then traffic from the first cycle after."""
    bench = await start(dut, 6)
    rng = bench.rng
    items = [packet_item(rng, random_packet(rng), name=f"random {i}") for i in range(500)]
    items.insert(100, marker_item(rng))
    bench.set_csr(1, 0)
    await bench.run(items, valid_rate=0.9, ready_rate=0.5, reset_at=(60, 150, 300),
                    csr_rate=0.05)
    assert bench.checked_packets > 300


@cocotb.test()
async def test_throughput(dut):
    """One descriptor per cycle in and out with the output always ready."""
    bench = await start(dut, 7)
    rng = bench.rng
    count = 300
    items = [packet_item(rng, random_packet(rng), name=f"random {i}") for i in range(count)]
    await bench.run(items)
    accepts = bench.accept_cycles
    outputs = bench.output_cycles
    accept_span = accepts[-1] - accepts[0] + 1
    output_span = outputs[-1] - outputs[0] + 1
    assert accept_span == count, f"accepted {count} in {accept_span} cycles"
    assert output_span == count, f"output {count} in {output_span} cycles"
    latency = outputs[0] - accepts[0]
    assert latency == PARSE_LATENCY, f"latency {latency} cycles"
    dut._log.info(f"{count} descriptors in {accept_span} cycles, latency {latency} cycles")


# =============================================================================
# Runner
# =============================================================================


def test_nfm_parse():
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
    import nfm_runner

    sources = nfm_runner.read_file_list("nfm_parse")
    sources.append(str(nfm_runner.RTL / "check" / "nfm_parse_checker.sv"))
    nfm_runner.run(
        toplevel="nfm_parse",
        test_module="test_nfm_parse",
        sources=sources,
        test_dir=Path(__file__).resolve().parent,
    )

