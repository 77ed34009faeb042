# =============================================================================
# test_nfm_parse_edges.py : header walk limits, bad versions and key fields
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import delivery_action, m  # noqa: E402
from nfm_tb import CheckFailure, NfmBaseTest, SentFrame, report  # noqa: E402

HEADER_RING = 4
DEFAULT_RING = 9
MACS = bytes.fromhex("020000000001020000000002")
SOURCE4, DESTINATION4 = 0x0A090001, 0xC0A80901
SOURCE6, DESTINATION6 = 0x20010DB8000900000000000000000001, 0x20010DB8000900000000000000000002

# =============================================================================
# Header bytes
# =============================================================================


def ether(ethertype, tags=()):
    """Ethernet header with (TPID, TCI) tags ahead of the type."""
    out = bytearray(MACS)
    for tpid, tci in tags:
        out += tpid.to_bytes(2, "big") + tci.to_bytes(2, "big")
    return bytes(out + ethertype.to_bytes(2, "big"))


def labels(bottom_flags):
    return b"".join(((100 + index) << 12 | bottom << 8 | 64).to_bytes(4, "big")
                    for index, bottom in enumerate(bottom_flags))


def ipv4(proto, ihl=5, version=4, tos=0, ttl=64, fragment=0):
    header = bytearray(4 * max(ihl, 5))
    header[0] = (version << 4) | ihl
    header[1] = tos
    header[6:8] = fragment.to_bytes(2, "big")
    header[8] = ttl
    header[9] = proto
    header[12:16] = SOURCE4.to_bytes(4, "big")
    header[16:20] = DESTINATION4.to_bytes(4, "big")
    header[20:] = bytes([1]) * (len(header) - 20)
    return bytes(header)


def ipv6(next_header, traffic_class=0, hop_limit=64, version=6):
    word = (version << 28) | (traffic_class << 20)
    return (word.to_bytes(4, "big") + bytes(2) + bytes([next_header, hop_limit])
            + SOURCE6.to_bytes(16, "big") + DESTINATION6.to_bytes(16, "big"))


def hop_by_hop(next_header, length_field):
    return bytes([next_header, length_field]) + bytes(8 * (length_field + 1) - 2)


def tcp(source, destination, flags, data_offset=5):
    header = bytearray(4 * max(data_offset, 5))
    header[0:2] = source.to_bytes(2, "big")
    header[2:4] = destination.to_bytes(2, "big")
    header[12] = data_offset << 4
    header[13] = flags
    return bytes(header)


def udp(source, destination):
    return source.to_bytes(2, "big") + destination.to_bytes(2, "big") + bytes(4)


def fit(data, length):
    """Cut or pad the frame to its length."""
    return data[:length].ljust(length, b"\0")


def mapped(address):
    return m.ipv4_mapped(address)


IPV4_KEY = dict(l3_type=1, src_addr=mapped(SOURCE4), dst_addr=mapped(DESTINATION4))
IPV6_KEY = dict(l3_type=2, src_addr=SOURCE6, dst_addr=DESTINATION6)

# =============================================================================
# Cases: frame, parsed-header fields and key fields written from the rules
# =============================================================================


def edge_cases():
    ipv6_truncated = ether(0x8848, [(0x88A8, 0x2005), (0x8100, 0x0006)]) + labels([0, 0, 0, 1]) + ipv6(17)
    return [
        ("ipv4 tos and ttl", fit(ether(0x0800) + ipv4(17, tos=0xB8, ttl=7) + udp(5001, 53), 60),
         dict(tos=0xB8, ttl=7, l3_offset=14, l4_offset=34, l4_valid=1),
         dict(IPV4_KEY, ip_proto=17, src_port=5001, dst_port=53)),
        ("ipv6 traffic class and hop limit", fit(ether(0x86DD) + ipv6(17, 0xA5, 3) + udp(5002, 54), 70),
         dict(tos=0xA5, ttl=3, l3_offset=14, l4_offset=54, l4_valid=1),
         dict(IPV6_KEY, ip_proto=17, src_port=5002, dst_port=54)),
        ("ipv4 version 6", fit(ether(0x0800) + ipv4(17, version=6) + udp(5003, 55), 60),
         dict(malformed=1, l3_offset=14, l3_type=0, l4_offset=0, ttl=0), {}),
        ("ipv4 ihl 4", fit(ether(0x0800) + ipv4(17, ihl=4) + udp(5004, 56), 60),
         dict(malformed=1, l3_offset=14, l3_type=0), {}),
        ("ipv6 version 4", fit(ether(0x86DD) + ipv6(17, version=4) + udp(5006, 57), 70),
         dict(malformed=1, l3_offset=14, l3_type=0), {}),
        ("ipv6 past the frame behind two tags and four labels", fit(ipv6_truncated, 70),
         dict(truncated=1, vlan_count=2, vlan_tci=0x2005, mpls_count=4, ethertype=0x86DD, l3_offset=38,
              l3_type=0), dict(vlan_id=5)),
        ("four labels to ipv4", fit(ether(0x8847) + labels([0, 0, 0, 1]) + ipv4(17) + udp(5008, 58), 80),
         dict(mpls_count=4, ethertype=0x0800, l3_offset=30, l4_offset=50, l4_valid=1, malformed=0),
         dict(IPV4_KEY, ip_proto=17, src_port=5008, dst_port=58)),
        ("mpls 0x8848 without ip", fit(ether(0x8848) + labels([1]) + bytes(20), 60),
         dict(mpls_count=1, ethertype=0x8848, l3_type=0, l3_offset=0), {}),
        ("mpls 0x8848 to ipv6 tcp", fit(ether(0x8848) + labels([0, 1]) + ipv6(6) + tcp(5010, 443, 0x12), 100),
         dict(mpls_count=2, ethertype=0x86DD, l3_offset=22, l4_offset=62, tcp_flags=0x12, l4_valid=1),
         dict(IPV6_KEY, ip_proto=6, src_port=5010, dst_port=443)),
        ("tcp data offset 4", fit(ether(0x0800) + ipv4(6) + tcp(5011, 80, 0x02, data_offset=4), 60),
         dict(malformed=1, l4_offset=34, l4_valid=0, tcp_flags=0, l3_type=1),
         dict(IPV4_KEY, ip_proto=6)),
        ("tcp cut by a 60-byte frame behind two tags",
         fit(ether(0x0800, [(0x88A8, 0x0011), (0x8100, 0x0012)]) + ipv4(6) + tcp(5012, 80, 0x18), 60),
         dict(truncated=1, vlan_count=2, l3_offset=22, l4_offset=42, l4_valid=0, tcp_flags=0),
         dict(IPV4_KEY, ip_proto=6, vlan_id=0x011)),
        ("udp starting at the limit", fit(ether(0x0800) + ipv4(17, ihl=12), 62),
         dict(truncated=1, ipv4_options=1, l3_type=1, l4_offset=0, l4_valid=0),
         dict(IPV4_KEY, ip_proto=17)),
        ("tcp starting at the limit behind hop-by-hop", fit(ether(0x86DD) + ipv6(0) + hop_by_hop(6, 1), 70),
         dict(truncated=1, ext_count=1, l3_type=2, l4_offset=0, l4_valid=0, ip_proto=6),
         dict(IPV6_KEY, ip_proto=6)),
        ("gre starting at the limit", fit(ether(0x0800) + ipv4(47, ihl=12), 62),
         dict(truncated=0, ipv4_options=1, l3_type=1, l4_offset=0), dict(IPV4_KEY, ip_proto=47)),
        ("icmp cut two bytes short", fit(ether(0x0800) + ipv4(1, ihl=15) + bytes([3, 1]) + bytes(6), 80),
         dict(truncated=1, ipv4_options=1, l3_type=1, l4_offset=74, l4_valid=0),
         dict(IPV4_KEY, ip_proto=1)),
        ("icmp ending at the limit", fit(ether(0x0800) + ipv4(1, ihl=15) + bytes([3, 1]) + bytes(6), 82),
         dict(truncated=0, l4_offset=74, l4_valid=1), dict(IPV4_KEY, ip_proto=1, dst_port=0x0301)),
        ("icmpv6 in four bytes", fit(ether(0x86DD) + ipv6(58) + bytes([1, 3, 0, 0]), 60),
         dict(truncated=0, l4_offset=54, l4_valid=1), dict(IPV6_KEY, ip_proto=58, dst_port=0x0103)),
        ("hop-by-hop then no next header", fit(ether(0x86DD) + ipv6(0) + hop_by_hop(59, 0), 80),
         dict(ext_count=1, ip_proto=59, l4_offset=0, truncated=0, l4_valid=0), dict(IPV6_KEY, ip_proto=59)),
        ("outer tag with priority bits",
         fit(ether(0x0800, [(0x88A8, 0xA12C), (0x8100, 0x3190)]) + ipv4(17) + udp(5020, 60), 80),
         dict(vlan_count=2, vlan_tci=0xA12C, l3_offset=22, l4_valid=1),
         dict(IPV4_KEY, ip_proto=17, src_port=5020, dst_port=60, vlan_id=0x12C)),
        ("tagged arp", fit(ether(0x0806, [(0x8100, 0x0ABC)]), 60),
         dict(vlan_count=1, vlan_tci=0x0ABC, ethertype=0x0806, l3_type=0), dict(vlan_id=0xABC)),
        ("one 0x88a8 tag", fit(ether(0x86DD, [(0x88A8, 0x0077)]) + ipv6(17) + udp(5022, 61), 80),
         dict(vlan_count=1, l3_offset=18, l4_offset=58, l4_valid=1),
         dict(IPV6_KEY, ip_proto=17, src_port=5022, dst_port=61, vlan_id=0x77)),
        ("tcp options and high flags", fit(ether(0x0800) + ipv4(6) + tcp(5023, 8080, 0xC2, data_offset=8), 80),
         dict(l4_offset=34, l4_valid=1, tcp_flags=0xC2), dict(IPV4_KEY, ip_proto=6, src_port=5023, dst_port=8080)),
        ("ipv4 later fragment of tcp", fit(ether(0x0800) + ipv4(6, fragment=0x0010) + tcp(5024, 81, 0xFF), 60),
         dict(fragment=1, later_fragment=1, l4_offset=0, l4_valid=0, tcp_flags=0), dict(IPV4_KEY, ip_proto=6)),
        ("ipv6 authentication then later fragment",
         fit(ether(0x86DD) + ipv6(51) + bytes([44, 1]) + bytes(10) + bytes([6, 0, 0, 5 << 3]) + bytes(4)
             + tcp(5025, 82, 0xFF), 100),
         dict(ext_count=2, fragment=1, later_fragment=1, ip_proto=6, l4_offset=0, l4_valid=0),
         dict(IPV6_KEY, ip_proto=6)),
    ]

# =============================================================================
# 1. Edge headers delivered as parsed headers
# =============================================================================


@pyuvm.test()
class ParserEdgeHeaders(NfmBaseTest):
    """Frames at the limits of the header walk on both ports: bad IP versions and lengths,
    headers that end at or past the limit, four labels, 0x8848, the 4-byte ICMPv6 header,
    traffic class and TOS, tag priority bits and later fragments of TCP. The parsed-header
    fields and key fields of each case are written out from the rules and must agree with
    the model. Each key gets an exact rule with header delivery, so the entry checks the
    parsed-header record and the match checks the key."""

    async def body(self):
        env = self.env
        default = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: default})
        await env.wait_exact_clear()

        # scapy reads fields past the limit, so the model takes the key of the byte walk
        env.model.key_source = "walk"
        slips = []
        keys = set()
        sent = []
        for name, data, fields, key_fields in edge_cases():
            header = m.walk(data)
            for field, value in fields.items():
                if getattr(header, field) != value:
                    slips.append(f"{name}: {field} {getattr(header, field):#x}, rule gives {value:#x}")
            for port in range(m.PORTS):
                key = m.FlowKey(rx_port=port, **key_fields)
                if m.walk_key(data, port) != key:
                    slips.append(f"{name}: walk key {m.walk_key(data, port)}, rule gives {key}")
                keys.add(key)
                sent.append(SentFrame(port, data, tag=name))
        if slips:
            raise CheckFailure("model against the rules:\n  " + "\n  ".join(slips))
        for key in sorted(keys, key=lambda key: key.pack()):
            await env.add_exact(key, delivery_action(m.ACT_HEADER, HEADER_RING), wait=False)
        await env.wait_until(lambda: not env.commands.pending, 20000, "rule adds")

        for port in range(m.PORTS):
            await env.rx[port].send_paced([frame for frame in sent if frame.port == port], env, rate=0.5)
        await env.drain()
        counters = await env.finish()
        env.check(env.scoreboard.matched[HEADER_RING] == len(sent),
                  f"{env.scoreboard.matched[HEADER_RING]} header entries for {len(sent)} frames")
        env.check(counters[m.CNT_EXACT_HIT] == len(sent), f"EXACT_HIT {counters[m.CNT_EXACT_HIT]} for {len(sent)}")
        report(env, [f"parser edges: {len(edge_cases())} cases on both ports, {len(keys)} keys, "
                     f"{env.scoreboard.matched[HEADER_RING]} header entries checked"])

# =============================================================================
# 2. Options of an IPv4 header cut by the limit
# =============================================================================


@pyuvm.test()
class TruncatedIpv4Options(NfmBaseTest):
    """An IPv4 header with an IHL of 15 in a 60-byte frame, and one with an IHL of 12 that
    ends two bytes past the limit of a 60-byte frame, delivered as parsed headers by the
    default action on both ports. The fixed part fits and the IHL is legal, but the header
    ends past the limit and is not parsed, so the flags are truncated alone."""

    async def body(self):
        env = self.env
        header = delivery_action(m.ACT_HEADER, HEADER_RING).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: header})
        cases = [fit(ether(0x0800) + ipv4(6, ihl=15), 60), fit(ether(0x0800) + ipv4(17, ihl=12), 60)]
        for data in cases:
            walked = m.walk(data)
            if (walked.ipv4_options, walked.truncated, walked.malformed, walked.l3_offset, walked.l3_type) != \
                    (0, 1, 0, 14, 0):
                raise CheckFailure(f"model: walk flags {walked.flags():#06x} for {data.hex()}")
        sent = [SentFrame(port, data) for port in range(m.PORTS) for data in cases]
        for port in range(m.PORTS):
            await env.rx[port].send_paced([frame for frame in sent if frame.port == port], env, rate=0.5)
        await env.drain()
        await env.finish()
        report(env, [f"truncated IPv4 options: {env.scoreboard.matched[HEADER_RING]} header entries checked"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_parse_edges"))
    def test_nfm_parse_edges(testcase):
        run_module("test_nfm_parse_edges", testcase=testcase)
