# =============================================================================
# nfm_frames.py : scapy frame builders for the model and top-level tests
# =============================================================================

import random

from scapy.config import conf

conf.verb = 0

from scapy.contrib.mpls import MPLS  # noqa: E402
from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption_NOP  # noqa: E402
from scapy.layers.inet6 import (  # noqa: E402
    ICMPv6EchoRequest, IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment, IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting, PadN)
from scapy.layers.ipsec import AH  # noqa: E402
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether  # noqa: E402

MAC_DST = "02:00:00:00:00:01"
MAC_SRC = "02:00:00:00:00:02"


def pad(frame, length):
    frame = bytes(frame)
    return frame + bytes(max(0, length - len(frame)))


def eth(ethertype):
    return bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=ethertype))


def _finish(packet, length=60):
    return pad(bytes(packet), length)


def ipv4_tcp(src="10.0.0.1", dst="10.0.0.2", sport=1234, dport=80, flags=0x10, ihl=5,
             payload=0, vlans=(), length=60):
    options = [IPOption_NOP()] * (4 * (ihl - 5)) if ihl > 5 else []
    packet = Ether(dst=MAC_DST, src=MAC_SRC)
    for vlan in vlans:
        packet = packet / Dot1Q(vlan=vlan)
    packet = packet / IP(src=src, dst=dst, options=options) / TCP(sport=sport, dport=dport,
                                                                   flags=flags)
    return _finish(packet / bytes(payload), length)


def ipv4_udp(src="10.0.0.1", dst="10.0.0.2", sport=1000, dport=2000, payload=0, length=60,
             vlans=(), tos=0, ttl=64):
    packet = Ether(dst=MAC_DST, src=MAC_SRC)
    for vlan in vlans:
        packet = packet / Dot1Q(vlan=vlan)
    packet = packet / IP(src=src, dst=dst, tos=tos, ttl=ttl) / UDP(sport=sport, dport=dport)
    return _finish(packet / bytes(payload), length)


def _extension(kind, size, next_header):
    """IPv6 extension header of one kind, size in units of its length field."""
    if kind == 0:
        return IPv6ExtHdrHopByHop(nh=next_header, len=size, autopad=0,
                                  options=[PadN(optdata=bytes(8 * size + 4))])
    if kind == 43:
        return IPv6ExtHdrRouting(nh=next_header, len=size, addresses=["::"] * (size // 2))
    if kind == 60:
        return IPv6ExtHdrDestOpt(nh=next_header, len=size, autopad=0,
                                 options=[PadN(optdata=bytes(8 * size + 4))])
    if kind == 44:
        return IPv6ExtHdrFragment(nh=next_header, offset=size, m=1, id=0x1234)
    # Authentication header of 12 + 8 x (size + 1) bytes, whose length field
    # scapy leaves at 0
    icv = bytes(8 * size + 4)
    return AH(nh=next_header, payloadlen=(12 + len(icv)) // 4 - 2, spi=0x100, seq=1, icv=icv)


def ipv6_udp(src="2001:db8::1", dst="2001:db8::2", sport=1000, dport=2000, extensions=(),
             length=60, tc=0, hlim=64):
    kinds = [kind for kind, _ in extensions] + [17]
    packet = Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src=src, dst=dst, tc=tc, hlim=hlim, nh=kinds[0])
    for index, (kind, size) in enumerate(extensions):
        packet = packet / _extension(kind, size, kinds[index + 1])
    return _finish(packet / UDP(sport=sport, dport=dport), length)


def ipv6_fragment_straddle():
    """Fragment header across bytes 60 to 67, so it straddles the first beat boundary."""
    packet = (Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::10", dst="2001:db8::20")
              / IPv6ExtHdrDestOpt() / IPv6ExtHdrFragment(offset=0, m=1, id=7)
              / UDP(sport=53, dport=5353))
    return _finish(packet, 100)


def corpus():
    """Named frames that both the byte walk and scapy handle."""
    frames = [
        ("ipv4_tcp", ipv4_tcp()),
        ("ipv4_tcp_options", ipv4_tcp(ihl=7, flags=0x02)),
        ("ipv4_udp_vlan", ipv4_udp(vlans=(100,))),
        ("ipv4_udp_qinq", bytes(Ether(dst=MAC_DST, src=MAC_SRC) / Dot1AD(vlan=7) / Dot1Q(vlan=9)
                                / IP() / UDP(sport=5, dport=6)) + bytes(20)),
        ("three_tags", pad(Ether() / Dot1Q(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) / IP(), 80)),
        ("icmp", _finish(Ether() / IP(src="1.2.3.4", dst="5.6.7.8") / ICMP(type=3, code=4))),
        ("ipv4_first_fragment", _finish(Ether() / IP(flags="MF") / UDP(sport=7, dport=8))),
        ("ipv4_later_fragment", _finish(Ether() / IP(frag=100) / UDP(sport=7, dport=8))),
        ("ipv4_gre", _finish(Ether() / IP(proto=47) / bytes(8))),
        ("mpls_ipv4", _finish(Ether() / MPLS(label=5, s=1) / IP() / UDP(sport=9, dport=10))),
        ("mpls3_ipv6", _finish(Ether() / MPLS(s=0) / MPLS(s=0) / MPLS(s=1) / IPv6()
                               / TCP(sport=11, dport=12), 100)),
        ("mpls4_no_bos", pad(Ether() / MPLS(s=0) / MPLS(s=0) / MPLS(s=0) / MPLS(s=0) / IP(), 80)),
        ("mpls_non_ip", _finish(Ether() / MPLS(s=1) / bytes([0x00] * 20))),
        ("vlan_mpls_ipv4", _finish(Ether() / Dot1Q(vlan=33) / MPLS(s=1) / IP() / TCP())),
        ("ipv6_udp", ipv6_udp(length=80)),
        ("ipv6_icmpv6", _finish(Ether() / IPv6() / ICMPv6EchoRequest(), 80)),
        ("ipv6_ext4", ipv6_udp(extensions=[(0, 0), (43, 0), (51, 0), (60, 1)], length=160)),
        ("ipv6_ext5", ipv6_udp(extensions=[(0, 0), (43, 0), (60, 0), (60, 0), (60, 0)],
                               length=160)),
        ("ipv6_first_fragment", ipv6_udp(extensions=[(44, 0)], length=80)),
        ("ipv6_later_fragment", ipv6_udp(extensions=[(0, 0), (44, 9)], length=80)),
        ("ipv6_no_next", _finish(Ether() / IPv6(nh=59), 80)),
        ("ipv6_fragment_straddle", ipv6_fragment_straddle()),
        ("arp", pad(eth(0x0806), 60)),
    ]
    return frames


def random_flow_frame(rng, port_hint=0, length=60, kind=None):
    """A random TCP, UDP or IPv6 UDP frame of at least 60 bytes."""
    kind = kind if kind is not None else rng.randrange(3)
    sport, dport = rng.randrange(1, 65536), rng.randrange(1, 65536)
    if kind == 0:
        source = f"10.{rng.randrange(256)}.{rng.randrange(256)}.{rng.randrange(1, 255)}"
        return ipv4_tcp(src=source, sport=sport, dport=dport, flags=rng.choice((0x02, 0x10, 0x18, 0x11)),
                        length=length)
    if kind == 1:
        source = f"172.16.{rng.randrange(256)}.{rng.randrange(1, 255)}"
        return ipv4_udp(src=source, sport=sport, dport=dport, length=length)
    source = f"2001:db8::{rng.randrange(1, 65536):x}"
    return ipv6_udp(src=source, sport=sport, dport=dport, length=max(length, 62))


def rng_for(seed):
    return random.Random(seed)
