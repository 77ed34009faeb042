# =============================================================================
# parse_model.py : expected flow key and parsed-header record from scapy
# =============================================================================

import socket
from dataclasses import dataclass, field

from scapy.contrib.mpls import MPLS
from scapy.layers.inet import ICMP, IP, TCP, UDP
from scapy.layers.inet6 import (
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
    ICMPv6Unknown,
)
from scapy.layers.ipsec import AH
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import bind_layers

# Bindings scapy lacks by default
bind_layers(Ether, MPLS, type=0x8848)
bind_layers(Dot1Q, MPLS, type=0x8847)
bind_layers(Dot1Q, MPLS, type=0x8848)
bind_layers(Dot1AD, MPLS, type=0x8847)
bind_layers(Dot1AD, MPLS, type=0x8848)

# =============================================================================
# Layouts (nfm_pkg)
# =============================================================================

WINDOW_BYTES = 256
PHDR_BYTES = 48

# desc_t, most significant field first
DESC_FIELDS = [("rule_mark", 1), ("mark_sequence", 8), ("marker", 1), ("rx_port", 1), ("timestamp", 64), ("frame_len", 14),
               ("handle", 11), ("window", WINDOW_BYTES * 8)]

# parsed_t and flow_key_t, most significant field first
KEY_FIELDS = [("l3_type", 2), ("ip_proto", 8), ("src_addr", 128), ("dst_addr", 128),
              ("src_port", 16), ("dst_port", 16), ("rx_port", 1), ("vlan_id", 12)]
KEY_W = sum(width for _, width in KEY_FIELDS)
PARSED_FIELDS = [("rule_mark", 1), ("mark_sequence", 8), ("marker", 1), ("rx_port", 1), ("timestamp", 64), ("frame_len", 14),
                 ("handle", 11), ("key", KEY_W), ("header", PHDR_BYTES * 8)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


# =============================================================================
# Walk rules
# =============================================================================

VLAN_TPIDS = (0x8100, 0x88A8)
MPLS_TYPES = (0x8847, 0x8848)
EXTENSIONS = {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting, 44: IPv6ExtHdrFragment,
              60: IPv6ExtHdrDestOpt, 51: AH}
TRANSPORTS = {6: TCP, 17: UDP, 1: ICMP, 58: ICMPv6Unknown}
MAX_VLANS = 2
MAX_LABELS = 4
MAX_EXTENSIONS = 4
NO_NEXT_HEADER = 59
L4_BYTES = {17: 8, 1: 8, 58: 4}


@dataclass
class Parsed:
    vlan_count: int = 0
    mpls_count: int = 0
    l3_type: int = 0
    ipv4_options: int = 0
    ext_count: int = 0
    fragment: int = 0
    later_fragment: int = 0
    l4_valid: int = 0
    truncated: int = 0
    malformed: int = 0
    ethertype: int = 0
    vlan_tci: int = 0
    l3_offset: int = 0
    l4_offset: int = 0
    ip_proto: int = 0
    ttl: int = 0
    tos: int = 0
    tcp_flags: int = 0
    src_port: int = 0
    dst_port: int = 0
    src_addr: bytes = field(default=bytes(16))
    dst_addr: bytes = field(default=bytes(16))

    def flags(self):
        return (self.vlan_count | self.mpls_count << 2 | self.l3_type << 5 |
                self.ipv4_options << 7 | self.ext_count << 8 | self.fragment << 11 |
                self.later_fragment << 12 | self.l4_valid << 13 | self.truncated << 14 |
                self.malformed << 15)

    def record(self):
        """The 48-byte parsed-header record, byte 0 first."""
        return (self.flags().to_bytes(2, "little") + self.ethertype.to_bytes(2, "little") +
                self.vlan_tci.to_bytes(2, "little") +
                bytes([self.l3_offset, self.l4_offset, self.ip_proto, self.ttl, self.tos,
                       self.tcp_flags]) +
                self.src_port.to_bytes(2, "little") + self.dst_port.to_bytes(2, "little") +
                self.src_addr + self.dst_addr)

    def key(self, rx_port, ignore_port, ignore_vlan):
        return {
            "l3_type": self.l3_type,
            "ip_proto": self.ip_proto,
            "src_addr": int.from_bytes(self.src_addr, "big"),
            "dst_addr": int.from_bytes(self.dst_addr, "big"),
            "src_port": self.src_port,
            "dst_port": self.dst_port,
            "rx_port": 0 if ignore_port else rx_port,
            "vlan_id": 0 if ignore_vlan else self.vlan_tci & 0xFFF,
        }


def mapped_v4(address):
    return bytes(10) + b"\xff\xff" + socket.inet_aton(address)


def extension_bytes(extension):
    """Length from the header's own length field, even where the frame is shorter."""
    if isinstance(extension, IPv6ExtHdrFragment):
        return 8
    if isinstance(extension, AH):
        return (extension.payloadlen + 2) * 4
    return (extension.len + 1) * 8


def as_layer(layer, cls):
    """scapy leaves some payloads as Raw (after AH, ICMP in IPv6); dissect them as cls."""
    if isinstance(layer, cls):
        return layer
    return cls(bytes(layer))


class Walk:
    def __init__(self, frame_len):
        self.limit = min(frame_len, WINDOW_BYTES)
        self.result = Parsed()

    def fits(self, end):
        return end <= self.limit

    def run(self, frame):
        result = self.result
        if not self.fits(14):
            result.truncated = 1
            return result
        ether = Ether(frame)
        result.ethertype = ether.type
        layer = ether.payload
        offset = 14

        # VLAN tags
        while result.ethertype in VLAN_TPIDS:
            if result.vlan_count == MAX_VLANS:
                result.malformed = 1
                return result
            if not self.fits(offset + 4):
                result.truncated = 1
                return result
            assert isinstance(layer, (Dot1Q, Dot1AD)), layer.summary()
            if result.vlan_count == 0:
                result.vlan_tci = layer.prio << 13 | layer.dei << 12 | layer.vlan
            result.vlan_count += 1
            result.ethertype = layer.type
            layer = layer.payload
            offset += 4

        # MPLS labels; scapy picks the layer below the stack from its first nibble
        if result.ethertype in MPLS_TYPES:
            while True:
                if result.mpls_count == MAX_LABELS:
                    result.malformed = 1
                    return result
                if not self.fits(offset + 4):
                    result.truncated = 1
                    return result
                assert isinstance(layer, MPLS), layer.summary()
                result.mpls_count += 1
                bottom = layer.s
                layer = layer.payload
                offset += 4
                if bottom:
                    break
            if offset >= self.limit:
                result.truncated = 1
                return result
            # scapy leaves a header too short to dissect as Raw, so read the nibble
            version = bytes(layer)[0] >> 4
            if isinstance(layer, IP) or version == 4:
                result.ethertype = 0x0800
            elif isinstance(layer, IPv6) or version == 6:
                result.ethertype = 0x86DD
            else:
                return result

        if result.ethertype == 0x0800:
            self.ipv4(layer, offset)
        elif result.ethertype == 0x86DD:
            self.ipv6(layer, offset)
        return result

    def ipv4(self, layer, offset):
        result = self.result
        result.l3_offset = offset
        if not self.fits(offset + 20):
            result.truncated = 1
            return
        ip = as_layer(layer, IP)
        if ip.version != 4 or ip.ihl < 5:
            result.malformed = 1
            return
        if not self.fits(offset + ip.ihl * 4):
            result.truncated = 1
            return
        result.l3_type = 1
        result.ipv4_options = int(ip.ihl > 5)
        result.tos = ip.tos
        result.ttl = ip.ttl
        result.ip_proto = ip.proto
        result.src_addr = mapped_v4(ip.src)
        result.dst_addr = mapped_v4(ip.dst)
        more_fragments = int(ip.flags) & 0x1
        result.fragment = int(bool(more_fragments) or ip.frag != 0)
        result.later_fragment = int(ip.frag != 0)
        if ip.frag == 0:
            self.transport(ip.proto, ip.payload, offset + ip.ihl * 4)

    def ipv6(self, layer, offset):
        result = self.result
        result.l3_offset = offset
        if not self.fits(offset + 40):
            result.truncated = 1
            return
        ip = as_layer(layer, IPv6)
        if ip.version != 6:
            result.malformed = 1
            return
        result.l3_type = 2
        result.tos = ip.tc
        result.ttl = ip.hlim
        result.src_addr = socket.inet_pton(socket.AF_INET6, ip.src)
        result.dst_addr = socket.inet_pton(socket.AF_INET6, ip.dst)
        next_header = ip.nh
        layer = ip.payload
        offset += 40
        while next_header in EXTENSIONS:
            result.ip_proto = next_header
            if result.ext_count == MAX_EXTENSIONS:
                result.malformed = 1
                return
            # Every extension header is at least 8 bytes long
            if not self.fits(offset + 8):
                result.truncated = 1
                return
            extension = as_layer(layer, EXTENSIONS[next_header])
            length = extension_bytes(extension)
            if not self.fits(offset + length):
                result.truncated = 1
                return
            result.ext_count += 1
            offset += length
            next_header = extension.nh
            result.ip_proto = next_header
            layer = extension.payload
            if isinstance(extension, IPv6ExtHdrFragment):
                result.fragment = 1
                if extension.offset != 0:
                    result.later_fragment = 1
                    return
        result.ip_proto = next_header
        if next_header != NO_NEXT_HEADER:
            self.transport(next_header, layer, offset)

    def transport(self, proto, layer, offset):
        result = self.result
        if offset < self.limit:
            result.l4_offset = offset
        if proto not in TRANSPORTS:
            return
        if proto == 6:
            if not self.fits(offset + 20):
                result.truncated = 1
                return
            header = as_layer(layer, TCP)
            if header.dataofs < 5:
                result.malformed = 1
                return
            if not self.fits(offset + header.dataofs * 4):
                result.truncated = 1
                return
            result.src_port = header.sport
            result.dst_port = header.dport
            result.tcp_flags = int(header.flags) & 0xFF
        else:
            if not self.fits(offset + L4_BYTES[proto]):
                result.truncated = 1
                return
            header = as_layer(layer, TRANSPORTS[proto])
            if proto == 17:
                result.src_port = header.sport
                result.dst_port = header.dport
            else:
                result.dst_port = header.type << 8 | header.code
        result.l4_valid = 1


def parse(frame, frame_len):
    """Expected walk result for frame (the whole frame) with the given frame_len."""
    return Walk(frame_len).run(bytes(frame))
