# =============================================================================
# nfm_model.py : transaction-level reference model of nfm_top
# =============================================================================

import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tools"))

from gen_hash_table import matrices  # noqa: E402

# =============================================================================
# Sizes and codes
# =============================================================================

PORTS = 2
BEAT_BYTES = 64
WINDOW_BYTES = 256
MIN_FRAME = 60
FRAME_LEN_LIMIT = 16383
KEY_BITS = 311

CHANNELS = 16
RINGS = 17
COMPLETION_RING = 16
UNIT_BYTES = 16
RECORDS = 1 << 20
RECORD_BYTES = 64
EXPORT_UNITS = 5

EXACT_WAYS = 4
EXACT_WAY_ENTRIES = 10240
STASH_ENTRIES = 8
WILD_RULES = 64

ACT_WHOLE, ACT_TRIM, ACT_HEADER, ACT_RECORD, ACT_DROP = range(5)
INSTR_NETFLOW, INSTR_NETFLOW_EXT, INSTR_TCP_FLAGS, INSTR_INTERARRIVAL = range(4)
MATCH_DEFAULT, MATCH_EXACT, MATCH_WILD = range(3)

ENTRY_WHOLE, ENTRY_TRIMMED, ENTRY_HEADER, ENTRY_EXPORT, ENTRY_COMPLETION = range(1, 6)
REASON_EXPORT, REASON_EXPORT_RESET, REASON_INACTIVE, REASON_ACTIVE = range(4)

DONE, EXISTS, NOT_FOUND, INSERT_FAIL, RING_FULL, BAD_ARG, BAD_OPCODE, UNSUPPORTED = range(8)

OP_EXACT_ADD = 0x01
OP_EXACT_DELETE = 0x02
OP_EXACT_MODIFY = 0x03
OP_WILD_ADD = 0x04
OP_WILD_DELETE = 0x05
OP_WILD_MODIFY = 0x06
OP_RECORD_EXPORT = 0x10
OP_RECORD_EXPORT_RESET = 0x11
OP_RECORD_INVALIDATE = 0x12
OP_CACHE_FLUSH = 0x20
OP_FENCE = 0x30

RULE_OPCODES = (OP_EXACT_ADD, OP_EXACT_DELETE, OP_EXACT_MODIFY, OP_WILD_ADD, OP_WILD_DELETE,
                OP_WILD_MODIFY)
RECORD_OPCODES = (OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET, OP_RECORD_INVALIDATE)
OPCODES = RULE_OPCODES + RECORD_OPCODES + (OP_CACHE_FLUSH, OP_FENCE)

# Frame check causes in priority order
CAUSE_RESET_CUT = "reset_cut"
CAUSE_MAC = "mac"
CAUSE_KEEP = "keep"
CAUSE_RUNT = "runt"
CAUSE_OVERSIZE = "oversize"

# =============================================================================
# Counters and registers
# =============================================================================

CNT_RX_FRAMES = 0
CNT_ERR_MAC = 2
CNT_ERR_RUNT = 4
CNT_ERR_OVERSIZE = 6
CNT_ERR_KEEP = 8
CNT_ERR_RESET_CUT = 10
CNT_OVERLOAD_NO_CELL = 12
CNT_OVERLOAD_FIFO = 14
CNT_DELIVERED = 16
CNT_RING_FULL = 32
CNT_AGGREGATED = 48
CNT_RULE_DROP = 49
CNT_EXACT_HIT = 50
CNT_WILD_HIT = 51
CNT_DEFAULT_HIT = 52
CNT_EXPORTS = 53
CNT_EXPORT_RETRY = 54
CNT_INSERT_FAIL = 55
CNT_COMMANDS = 56
CNT_DRAM_ERROR = 57
CNT_HOST_ERROR = 58
CNT_COMMITS = 59
CNT_CACHE_HIT = 60
CNT_CACHE_MISS = 61
CNT_WRITEBACKS = 62
COUNTERS = 64

CAUSE_COUNTER = {
    CAUSE_RESET_CUT: CNT_ERR_RESET_CUT,
    CAUSE_MAC: CNT_ERR_MAC,
    CAUSE_KEEP: CNT_ERR_KEEP,
    CAUSE_RUNT: CNT_ERR_RUNT,
    CAUSE_OVERSIZE: CNT_ERR_OVERSIZE,
}

REG_ID = 0x0000
REG_VERSION = 0x0004
REG_STATUS = 0x0008
REG_COMMIT = 0x000C
REG_IRQ_STATUS = 0x0010
REG_IRQ_ENABLE = 0x0014
REG_ERR_STATUS = 0x0018
REG_ERR_ENABLE = 0x001C

REG_MAX_FRAME = 0x0100
REG_KEY_CTRL = 0x0104
REG_DEFAULT_ACTION_LO = 0x0108
REG_DEFAULT_ACTION_HI = 0x010C
REG_CUCKOO_DEPTH = 0x0110
REG_DRAM_BASE_LO = 0x0114
REG_DRAM_BASE_HI = 0x0118
REG_SCAN_FIRST = 0x0120
REG_SCAN_COUNT = 0x0124
REG_SCAN_INTERVAL = 0x0128
REG_SCAN_CTRL = 0x012C
REG_INACTIVE_TIMEOUT_LO = 0x0130
REG_INACTIVE_TIMEOUT_HI = 0x0134
REG_ACTIVE_TIMEOUT_LO = 0x0138
REG_ACTIVE_TIMEOUT_HI = 0x013C
IN_FORCE_OFFSET = 0x0100

REG_CMD_BASE_LO = 0x0400
REG_CMD_BASE_HI = 0x0404
REG_CMD_SIZE = 0x0408
REG_CMD_HEAD = 0x040C
REG_CMD_TAIL = 0x0410
REG_CMD_CTRL = 0x0414

REG_RING = 0x0800
RING_STRIDE = 0x20
RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_SIZE = 0x08
RING_HEAD = 0x0C
RING_TAIL = 0x10
RING_CTRL = 0x14

REG_COUNTER = 0x1000

ID_VALUE = 0x4E464D55
VERSION_VALUE = 0x00010000

# Shadow settings: offset, writable mask, reset value
SETTINGS = {
    REG_MAX_FRAME: (0x3FFF, 1518),
    REG_KEY_CTRL: (0x3, 0),
    REG_DEFAULT_ACTION_LO: (0xFFFFFFFF, 0x00000004),
    REG_DEFAULT_ACTION_HI: (0xFFFFFFFF, 0),
    REG_CUCKOO_DEPTH: (0xF, 8),
    REG_DRAM_BASE_LO: (0xFFFFFFC0, 0),
    REG_DRAM_BASE_HI: (0xFFFFFFFF, 0),
    REG_SCAN_FIRST: (0xFFFFF, 0),
    REG_SCAN_COUNT: (0x1FFFFF, 0),
    REG_SCAN_INTERVAL: (0xFFFF, 64),
    REG_SCAN_CTRL: (0x1, 0),
    REG_INACTIVE_TIMEOUT_LO: (0xFFFFFFFF, 0),
    REG_INACTIVE_TIMEOUT_HI: (0xFFFFFFFF, 0),
    REG_ACTIVE_TIMEOUT_LO: (0xFFFFFFFF, 0),
    REG_ACTIVE_TIMEOUT_HI: (0xFFFFFFFF, 0),
}


def ring_register(ring, offset):
    return REG_RING + RING_STRIDE * ring + offset


def counter_register(index):
    return REG_COUNTER + 8 * index


def clamp_depth(depth):
    return min(max(depth, 1), 8)

# =============================================================================
# Byte helpers
# =============================================================================


def le(data, offset, size):
    return int.from_bytes(data[offset:offset + size], "little")


def be(data, offset, size):
    return int.from_bytes(data[offset:offset + size], "big")


def put_le(buffer, offset, size, value):
    buffer[offset:offset + size] = (value & ((1 << (8 * size)) - 1)).to_bytes(size, "little")


def units_of(byte_count):
    return (byte_count + UNIT_BYTES - 1) // UNIT_BYTES

# =============================================================================
# Frame checks
# =============================================================================


def frame_beats(data, keeps=None):
    """Beats of a frame as (64 data bytes, keep mask), contiguous keep unless given."""
    beats = []
    if keeps is not None:
        for index, keep in enumerate(keeps):
            chunk = data[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
            beats.append((chunk.ljust(BEAT_BYTES, b"\0"), keep))
        return beats
    for start in range(0, max(len(data), 1), BEAT_BYTES):
        chunk = data[start:start + BEAT_BYTES]
        beats.append((chunk.ljust(BEAT_BYTES, b"\0"), (1 << len(chunk)) - 1))
    return beats


def frame_bytes(beats):
    """Frame contents: the bytes whose keep bit is set, in beat and lane order."""
    out = bytearray()
    for data, keep in beats:
        for lane in range(BEAT_BYTES):
            if (keep >> lane) & 1:
                out.append(data[lane])
    return bytes(out)


def keep_ok(beats):
    full = (1 << BEAT_BYTES) - 1
    for data, keep in beats[:-1]:
        if keep != full:
            return False
    last = beats[-1][1]
    return last != 0 and (last & (last + 1)) == 0


def check_frame(beats, tuser, max_frame, reset_cut=False):
    """First failing frame check of section 4.2, or None."""
    length = sum(bin(keep).count("1") for _, keep in beats)
    if reset_cut:
        return CAUSE_RESET_CUT
    if tuser:
        return CAUSE_MAC
    if not keep_ok(beats):
        return CAUSE_KEEP
    if length < MIN_FRAME:
        return CAUSE_RUNT
    if length > max_frame or length > FRAME_LEN_LIMIT:
        return CAUSE_OVERSIZE
    return None

# =============================================================================
# Flow key and parsed-header record
# =============================================================================


@dataclass(frozen=True)
class FlowKey:
    l3_type: int = 0
    ip_proto: int = 0
    src_addr: int = 0
    dst_addr: int = 0
    src_port: int = 0
    dst_port: int = 0
    rx_port: int = 0
    vlan_id: int = 0

    def pack(self):
        value = self.l3_type & 3
        value = (value << 8) | (self.ip_proto & 0xFF)
        value = (value << 128) | self.src_addr
        value = (value << 128) | self.dst_addr
        value = (value << 16) | self.src_port
        value = (value << 16) | self.dst_port
        value = (value << 1) | self.rx_port
        value = (value << 12) | self.vlan_id
        return value

    @classmethod
    def unpack(cls, value):
        return cls(l3_type=(value >> 309) & 3, ip_proto=(value >> 301) & 0xFF,
                   src_addr=(value >> 173) & ((1 << 128) - 1),
                   dst_addr=(value >> 45) & ((1 << 128) - 1),
                   src_port=(value >> 29) & 0xFFFF, dst_port=(value >> 13) & 0xFFFF,
                   rx_port=(value >> 12) & 1, vlan_id=value & 0xFFF)

    def command_bytes(self):
        """Bytes 16 to 55 of a rule command."""
        out = bytearray(40)
        out[0:16] = self.src_addr.to_bytes(16, "big")
        out[16:32] = self.dst_addr.to_bytes(16, "big")
        put_le(out, 32, 2, self.src_port)
        put_le(out, 34, 2, self.dst_port)
        out[36] = self.ip_proto
        out[37] = self.l3_type
        put_le(out, 38, 2, (self.rx_port << 12) | self.vlan_id)
        return bytes(out)

    @classmethod
    def from_command(cls, command):
        port_vlan = le(command, 54, 2)
        return cls(l3_type=command[53], ip_proto=command[52],
                   src_addr=be(command, 16, 16), dst_addr=be(command, 32, 16),
                   src_port=le(command, 48, 2), dst_port=le(command, 50, 2),
                   rx_port=(port_vlan >> 12) & 1, vlan_id=port_vlan & 0xFFF)


def ipv4_mapped(address):
    return (0xFFFF << 32) | address


def mask_key(key, key_ctrl):
    """KEY_CTRL bit 0 removes rx_port, bit 1 removes vlan_id."""
    if key_ctrl & 1:
        key = replace(key, rx_port=0)
    if key_ctrl & 2:
        key = replace(key, vlan_id=0)
    return key


@dataclass
class ParsedHeader:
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
    src_addr: int = 0
    dst_addr: int = 0

    def flags(self):
        return (self.vlan_count | (self.mpls_count << 2) | (self.l3_type << 5)
                | (self.ipv4_options << 7) | (self.ext_count << 8) | (self.fragment << 11)
                | (self.later_fragment << 12) | (self.l4_valid << 13) | (self.truncated << 14)
                | (self.malformed << 15))

    def pack(self):
        out = bytearray(48)
        put_le(out, 0, 2, self.flags())
        put_le(out, 2, 2, self.ethertype)
        put_le(out, 4, 2, self.vlan_tci)
        out[6] = self.l3_offset
        out[7] = self.l4_offset
        out[8] = self.ip_proto
        out[9] = self.ttl
        out[10] = self.tos
        out[11] = self.tcp_flags
        put_le(out, 12, 2, self.src_port)
        put_le(out, 14, 2, self.dst_port)
        out[16:32] = self.src_addr.to_bytes(16, "big")
        out[32:48] = self.dst_addr.to_bytes(16, "big")
        return bytes(out)

    def key(self, rx_port):
        return FlowKey(l3_type=self.l3_type, ip_proto=self.ip_proto, src_addr=self.src_addr,
                       dst_addr=self.dst_addr, src_port=self.src_port, dst_port=self.dst_port,
                       rx_port=rx_port, vlan_id=self.vlan_tci & 0xFFF)

# =============================================================================
# Header walk over the parse window
# =============================================================================

VLAN_TYPES = (0x8100, 0x88A8)
MPLS_TYPES = (0x8847, 0x8848)
IPV6_EXTENSIONS = (0, 43, 44, 51, 60)


def walk(frame):
    """Byte walk of section 5.2 over the first 256 bytes, giving the parsed-header record."""
    limit = min(len(frame), WINDOW_BYTES)
    header = ParsedHeader()
    if 14 > limit:
        header.truncated = 1
        return header
    ethertype = be(frame, 12, 2)
    header.ethertype = ethertype
    offset = 14

    # tags
    while ethertype in VLAN_TYPES:
        if header.vlan_count == 2:
            header.malformed = 1
            return header
        if offset + 4 > limit:
            header.truncated = 1
            return header
        if header.vlan_count == 0:
            header.vlan_tci = be(frame, offset, 2)
        ethertype = be(frame, offset + 2, 2)
        header.ethertype = ethertype
        header.vlan_count += 1
        offset += 4

    # labels
    if ethertype in MPLS_TYPES:
        while True:
            if offset + 4 > limit:
                header.truncated = 1
                return header
            label = be(frame, offset, 4)
            header.mpls_count += 1
            offset += 4
            if label & 0x100:
                break
            if header.mpls_count == 4:
                header.malformed = 1
                return header
        if offset >= limit:
            header.truncated = 1
            return header
        nibble = frame[offset] >> 4
        if nibble == 4:
            ethertype = 0x0800
        elif nibble == 6:
            ethertype = 0x86DD
        else:
            return header
        header.ethertype = ethertype

    if ethertype == 0x0800:
        proto = _walk_ipv4(frame, offset, limit, header)
    elif ethertype == 0x86DD:
        proto = _walk_ipv6(frame, offset, limit, header)
    else:
        return header
    if proto is None:
        return header
    offset, protocol = proto
    _walk_l4(frame, offset, limit, protocol, header)
    return header


def _walk_ipv4(frame, offset, limit, header):
    header.l3_offset = offset
    if offset + 20 > limit:
        header.truncated = 1
        return None
    version, ihl = frame[offset] >> 4, frame[offset] & 15
    if version != 4 or ihl < 5:
        header.malformed = 1
        return None
    if offset + 4 * ihl > limit:
        header.truncated = 1
        return None
    header.l3_type = 1
    header.ipv4_options = int(ihl > 5)
    header.tos = frame[offset + 1]
    header.ttl = frame[offset + 8]
    header.ip_proto = frame[offset + 9]
    header.src_addr = ipv4_mapped(be(frame, offset + 12, 4))
    header.dst_addr = ipv4_mapped(be(frame, offset + 16, 4))
    fragment_word = be(frame, offset + 6, 2)
    more, fragment_offset = (fragment_word >> 13) & 1, fragment_word & 0x1FFF
    if more or fragment_offset:
        header.fragment = 1
    if fragment_offset:
        header.later_fragment = 1
        return None
    return offset + 4 * ihl, header.ip_proto


def _walk_ipv6(frame, offset, limit, header):
    header.l3_offset = offset
    if offset + 40 > limit:
        header.truncated = 1
        return None
    if frame[offset] >> 4 != 6:
        header.malformed = 1
        return None
    header.l3_type = 2
    header.tos = ((frame[offset] & 15) << 4) | (frame[offset + 1] >> 4)
    header.ttl = frame[offset + 7]
    header.src_addr = be(frame, offset + 8, 16)
    header.dst_addr = be(frame, offset + 24, 16)
    next_header = frame[offset + 6]
    header.ip_proto = next_header
    offset += 40
    while next_header in IPV6_EXTENSIONS:
        if header.ext_count == 4:
            header.malformed = 1
            return None
        if next_header == 44:
            size = 8
            if offset + size > limit:
                header.truncated = 1
                return None
        else:
            if offset + 2 > limit:
                header.truncated = 1
                return None
            if next_header == 51:
                size = (frame[offset + 1] + 2) * 4
            else:
                size = (frame[offset + 1] + 1) * 8
            if offset + size > limit:
                header.truncated = 1
                return None
        header.ext_count += 1
        following = frame[offset]
        if next_header == 44:
            header.fragment = 1
            if be(frame, offset + 2, 2) >> 3:
                header.later_fragment = 1
                header.ip_proto = following
                return None
        next_header = following
        header.ip_proto = next_header
        offset += size
    if next_header == 59:
        return None
    return offset, next_header


def _walk_l4(frame, offset, limit, protocol, header):
    if offset >= limit:
        # A transport header that starts at the limit cannot end before it
        if protocol in (1, 6, 17, 58):
            header.truncated = 1
        return
    header.l4_offset = offset
    if protocol == 6:
        if offset + 20 > limit:
            header.truncated = 1
            return
        data_offset = frame[offset + 12] >> 4
        if data_offset < 5:
            header.malformed = 1
            return
        if offset + 4 * data_offset > limit:
            header.truncated = 1
            return
        header.src_port = be(frame, offset, 2)
        header.dst_port = be(frame, offset + 2, 2)
        header.tcp_flags = frame[offset + 13]
        header.l4_valid = 1
    elif protocol == 17:
        if offset + 8 > limit:
            header.truncated = 1
            return
        header.src_port = be(frame, offset, 2)
        header.dst_port = be(frame, offset + 2, 2)
        header.l4_valid = 1
    elif protocol in (1, 58):
        size = 8 if protocol == 1 else 4
        if offset + size > limit:
            header.truncated = 1
            return
        header.dst_port = (frame[offset] << 8) | frame[offset + 1]
        header.l4_valid = 1


def walk_key(frame, rx_port):
    return walk(frame).key(rx_port)

# =============================================================================
# Flow key from scapy's dissection (independent of the byte walk)
# =============================================================================

_SCAPY_READY = False


def _scapy_setup():
    global _SCAPY_READY
    if _SCAPY_READY:
        return
    from scapy.config import conf
    conf.verb = 0
    from scapy.contrib.mpls import MPLS
    from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
    from scapy.packet import bind_layers
    bind_layers(Ether, MPLS, type=0x8848)
    bind_layers(Dot1Q, MPLS, type=0x8847)
    bind_layers(Dot1Q, MPLS, type=0x8848)
    bind_layers(Dot1AD, MPLS, type=0x8847)
    bind_layers(Dot1AD, MPLS, type=0x8848)
    bind_layers(Dot1Q, Dot1AD, type=0x88A8)
    _SCAPY_READY = True


def scapy_flow_key(frame, rx_port):
    """Flow key of section 5.3 from scapy's own layers, for frames whose headers fit the window."""
    _scapy_setup()
    from scapy.contrib.mpls import MPLS
    from scapy.layers.inet import ICMP, IP, TCP, UDP
    from scapy.layers.inet6 import (IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
                                    IPv6ExtHdrHopByHop, IPv6ExtHdrRouting)
    from scapy.layers.ipsec import AH
    from scapy.layers.l2 import Dot1AD, Dot1Q, Ether

    packet = Ether(bytes(frame[:WINDOW_BYTES]))
    vlan_id = 0
    layer = packet.payload
    tags = 0
    while isinstance(layer, (Dot1Q, Dot1AD)):
        tags += 1
        if tags == 3:
            return FlowKey(rx_port=rx_port, vlan_id=vlan_id)
        if tags == 1:
            vlan_id = layer.vlan
        layer = layer.payload
    labels = 0
    while isinstance(layer, MPLS):
        labels += 1
        if not layer.s and labels == 4:
            return FlowKey(rx_port=rx_port, vlan_id=vlan_id)
        layer = layer.payload
    key = FlowKey(rx_port=rx_port, vlan_id=vlan_id)

    if isinstance(layer, IP):
        if layer.version != 4 or layer.ihl < 5:
            return key
        key = replace(key, l3_type=1, ip_proto=layer.proto,
                      src_addr=ipv4_mapped(int.from_bytes(bytes(map(int, layer.src.split("."))), "big")),
                      dst_addr=ipv4_mapped(int.from_bytes(bytes(map(int, layer.dst.split("."))), "big")))
        if layer.frag:
            return key
        protocol = layer.proto
        upper = layer.payload
    elif isinstance(layer, IPv6):
        if layer.version != 6:
            return key
        import ipaddress
        key = replace(key, l3_type=2, ip_proto=layer.nh,
                      src_addr=int(ipaddress.IPv6Address(layer.src)),
                      dst_addr=int(ipaddress.IPv6Address(layer.dst)))
        protocol = layer.nh
        upper = layer.payload
        extension_classes = {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting, 44: IPv6ExtHdrFragment,
                             51: AH, 60: IPv6ExtHdrDestOpt}
        walked = 0
        while protocol in extension_classes:
            if walked == 4:
                return key
            if not isinstance(upper, extension_classes[protocol]):
                # scapy leaves the layer after AH as raw bytes
                upper = extension_classes[protocol](bytes(upper))
            walked += 1
            following = upper.nh
            key = replace(key, ip_proto=following)
            if protocol == 44 and upper.offset:
                return key
            protocol = following
            upper = upper.payload
        if protocol == 59:
            return key
    else:
        return key

    if protocol == 6:
        segment = upper if isinstance(upper, TCP) else TCP(bytes(upper))
        return replace(key, src_port=segment.sport, dst_port=segment.dport)
    if protocol == 17:
        datagram = upper if isinstance(upper, UDP) else UDP(bytes(upper))
        return replace(key, src_port=datagram.sport, dst_port=datagram.dport)
    if protocol == 1:
        message = upper if isinstance(upper, ICMP) else ICMP(bytes(upper))
        return replace(key, dst_port=(message.type << 8) | message.code)
    if protocol == 58:
        raw = bytes(upper)
        return replace(key, dst_port=(raw[0] << 8) | raw[1])
    return key


def scapy_tcp_flags(frame):
    """TCP flags byte from scapy, 0 for a packet without a TCP layer."""
    _scapy_setup()
    from scapy.layers.inet import TCP
    from scapy.layers.l2 import Ether
    packet = Ether(bytes(frame[:WINDOW_BYTES]))
    return int(packet[TCP].flags) if packet.haslayer(TCP) else 0

# =============================================================================
# Action word
# =============================================================================


@dataclass(frozen=True)
class Action:
    kind: int = ACT_DROP
    channel: int = 0
    trim_len: int = 0
    instr: int = 0
    record_index: int = 0

    def word(self):
        return ((self.kind & 7) | ((self.channel & 15) << 4) | ((self.trim_len & 0x3FFF) << 8)
                | ((self.instr & 3) << 24) | ((self.record_index & 0xFFFFF) << 32))

    @classmethod
    def from_word(cls, word):
        return cls(kind=word & 7, channel=(word >> 4) & 15, trim_len=(word >> 8) & 0x3FFF,
                   instr=(word >> 24) & 3, record_index=(word >> 32) & 0xFFFFF)

    def valid(self):
        return self.kind <= ACT_DROP

# =============================================================================
# Exact table
# =============================================================================


class ExactHash:
    """H3 slot indices from the generator's matrices."""

    def __init__(self):
        self.rows = matrices()
        self.tables = []
        for way in range(EXACT_WAYS):
            per_byte = []
            for byte in range((KEY_BITS + 7) // 8):
                table = [0] * 256
                for value in range(256):
                    h = 0
                    for bit in range(8):
                        index = 8 * byte + bit
                        if (value >> bit) & 1 and index < KEY_BITS:
                            h ^= self.rows[way][index]
                    table[value] = h
                per_byte.append(table)
            self.tables.append(per_byte)

    def hash(self, key_value, way):
        h = 0
        for byte, table in enumerate(self.tables[way]):
            h ^= table[(key_value >> (8 * byte)) & 0xFF]
        return h

    def hash_slow(self, key_value, way):
        h = 0
        for index in range(KEY_BITS):
            if (key_value >> index) & 1:
                h ^= self.rows[way][index]
        return h

    def index(self, key_value, way):
        return (self.hash(key_value, way) * 5) >> 3

    def indices(self, key_value):
        return [self.index(key_value, way) for way in range(EXACT_WAYS)]


_HASH = None


def exact_hash():
    global _HASH
    if _HASH is None:
        _HASH = ExactHash()
    return _HASH


@dataclass
class AddResult:
    status: int
    place: int = 0
    displaced: int = 0
    # Places the design may report when the model cannot pick one
    allowed: tuple = ()
    # (place, moves) pairs the design may report for an add left open
    options: frozenset = frozenset()


class ExactTable:
    """Rules by key (always exact) and a slot layout that stays exact until a stash move or
    a contested add leaves it to the design."""

    def __init__(self):
        self.hash = exact_hash()
        self.rules = {}
        self.slots = [dict() for _ in range(EXACT_WAYS)]
        self.where = {}
        self.stash = [None] * STASH_ENTRIES
        self.layout_exact = True
        self.index_cache = {}
        self.stash_depth = 8

    def lookup(self, key_value):
        return self.rules.get(key_value)

    def _free(self, way, index):
        return index not in self.slots[way]

    def _index(self, key_value, way):
        indices = self.index_cache.get(key_value)
        if indices is None:
            indices = tuple(self.hash.index(key_value, other) for other in range(EXACT_WAYS))
            if len(self.index_cache) > 200000:
                self.index_cache.clear()
            self.index_cache[key_value] = indices
        return indices[way]

    def walk(self, key_value, number, depth):
        """Path of walk `number` of section 6.4 as a tuple of (way, index), or None."""
        path = [(number, self._index(key_value, number))]
        for _ in range(depth):
            rule = self.slots[path[-1][0]][path[-1][1]]
            slots = [(way, self._index(rule, way)) for way in range(EXACT_WAYS)]
            free = [slot for slot in slots if self._free(*slot)]
            if free:
                return tuple(path) + (free[0],)

            # Walks 2 and 3 start their way order at bits 1:0 of the way 0 index
            if number >= 2:
                first = slots[0][1] & 3
                slots = slots[first:] + slots[:first]
            onward = [slot for slot in slots if slot not in path]
            if not onward:
                return None
            path.append(onward[0])
        return None

    def search(self, key_value, depth):
        """Shortest path of the four walks, the lowest walk on a tie, or None."""
        paths = [self.walk(key_value, number, depth) for number in range(EXACT_WAYS)]
        return min((path for path in paths if path), key=len, default=None)

    def add(self, key_value, action_word, depth):
        depth = clamp_depth(depth)
        if key_value in self.rules:
            return AddResult(EXISTS)
        if self.layout_exact:
            for way in range(EXACT_WAYS):
                index = self._index(key_value, way)
                if self._free(way, index):
                    self._place(key_value, action_word, way, index)
                    return AddResult(DONE, place=way)
            entry = self._free_stash()
            if entry is not None:
                self.stash[entry] = key_value
                self.rules[key_value] = action_word
                self.where[key_value] = ("stash", entry)
                self._check_stash_moves(depth)
                return AddResult(DONE, place=4 + entry)
            path = self.search(key_value, depth)
            if path is None:
                return AddResult(INSERT_FAIL)
            self._move_along(path, key_value, action_word)
            return AddResult(DONE, place=path[0][0], displaced=len(path) - 1)
        # Loose layout: the design's report is taken and checked for sense. A stash
        # move may have emptied any entry the model still fills, and adds still in
        # flight ahead of this one may have taken entries the model sees free, so
        # any stash entry is allowed.
        stash_places = tuple(4 + entry for entry in range(STASH_ENTRIES))
        allowed = tuple(range(EXACT_WAYS)) + stash_places
        options = frozenset((way, moves) for way in range(EXACT_WAYS) for moves in range(depth + 1))
        options |= {(place, 0) for place in stash_places}
        return AddResult(None, place=-1, allowed=allowed, options=options)

    def _check_stash_moves(self, depth):
        """Leave the layout to the design once a stash rule could be moved into the ways.

        The block moves such a rule, and the rules on its path, at a time the
        model cannot know. A stash rule with no free slot and no path stays put.
        """
        self.stash_depth = depth
        for key_value in self.stash:
            if key_value is None:
                continue
            free = any(self._free(way, self._index(key_value, way)) for way in range(EXACT_WAYS))
            if free or self.search(key_value, depth) is not None:
                self.layout_exact = False
                return

    def _free_stash(self):
        for entry in range(STASH_ENTRIES):
            if self.stash[entry] is None:
                return entry
        return None

    def allowed_outcomes(self, result, held=()):
        """(status, place) pairs the design may report for an add the model left open. Stash
        entries in held count as taken."""
        outcomes = {(DONE, place) for place in result.allowed}
        if all(entry is not None or index in held for index, entry in enumerate(self.stash)):
            outcomes.add((INSERT_FAIL, 0))
        return outcomes

    def commit_reported(self, key_value, action_word, status, place):
        """Take the design's outcome of an add made while the layout is loose."""
        if status != DONE:
            return
        where = self.where.pop(key_value, None)
        if where and where[0] == "way" and self.slots[where[1]].get(where[2]) == key_value:
            del self.slots[where[1]][where[2]]
        elif where and where[0] == "stash" and self.stash[where[1]] == key_value:
            self.stash[where[1]] = None
        if place >= 4:
            moved_out = self.stash[place - 4]
            if moved_out is not None and self.where.get(moved_out) == ("stash", place - 4):
                # A stash move took that rule into a way the model does not know
                del self.where[moved_out]
            self.stash[place - 4] = key_value
            self.where[key_value] = ("stash", place - 4)
        else:
            index = self._index(key_value, place)
            previous = self.slots[place].get(index)
            if previous is not None and self.where.get(previous) == ("way", place, index):
                del self.where[previous]
            self.slots[place][index] = key_value
            self.where[key_value] = ("way", place, index)
        self.rules[key_value] = action_word

    def _place(self, key_value, action_word, way, index):
        self.slots[way][index] = key_value
        self.where[key_value] = ("way", way, index)
        self.rules[key_value] = action_word

    def _move_along(self, path, key_value, action_word):
        for step in range(len(path) - 1, 0, -1):
            source, target = path[step - 1], path[step]
            moved = self.slots[source[0]][source[1]]
            self.slots[target[0]][target[1]] = moved
            self.where[moved] = ("way",) + target
        self._place(key_value, action_word, *path[0])

    def delete(self, key_value):
        if key_value not in self.rules:
            return NOT_FOUND
        del self.rules[key_value]
        where = self.where.pop(key_value, None)
        if where and where[0] == "stash":
            self.stash[where[1]] = None
        elif where and self.slots[where[1]].get(where[2]) == key_value:
            del self.slots[where[1]][where[2]]
            if self.layout_exact:
                self._check_stash_moves(self.stash_depth)
        return DONE

    def modify(self, key_value, action_word):
        if key_value not in self.rules:
            return NOT_FOUND
        self.rules[key_value] = action_word
        return DONE

    def load(self):
        return len(self.rules)

# =============================================================================
# Wildcard rules
# =============================================================================


def prefix_mask(length):
    length = min(length, 128)
    return ((1 << length) - 1) << (128 - length)


def wild_mask(l3_type, src_prefix, dst_prefix, enables):
    """Mask key of section 6.5 as a FlowKey of all-ones fields."""
    if l3_type == 1:
        src_prefix, dst_prefix = 96 + src_prefix, 96 + dst_prefix
    return FlowKey(l3_type=3 if enables & 1 else 0, ip_proto=0xFF if enables & 2 else 0,
                   src_addr=prefix_mask(src_prefix), dst_addr=prefix_mask(dst_prefix),
                   src_port=0xFFFF if enables & 4 else 0, dst_port=0xFFFF if enables & 8 else 0,
                   rx_port=1 if enables & 16 else 0, vlan_id=0xFFF if enables & 32 else 0)


@dataclass
class WildRule:
    value: int
    mask: int
    action_word: int


class WildTable:
    def __init__(self):
        self.rules = [None] * WILD_RULES

    def lookup(self, key_value):
        for index, rule in enumerate(self.rules):
            if rule is not None and (key_value & rule.mask) == (rule.value & rule.mask):
                return index, rule.action_word
        return None

# =============================================================================
# Flow records
# =============================================================================


def record_code(image):
    return image[0]


def record_empty(image):
    return image[0] == 0 or image[0] > 4


def record_update(image, instr, channel, length, timestamp, tcp_flags):
    """Update of section 9.2 on a 64-byte image, giving the new image."""
    record = bytearray(image)
    if record[0] != instr + 1 or record[1] != channel:
        record = bytearray(RECORD_BYTES)
        record[0] = instr + 1
        record[1] = channel
    if instr == INSTR_INTERARRIVAL:
        count = le(record, 2, 2)
    else:
        count = le(record, 24, 8)
    if count == 0:
        put_le(record, 8, 8, timestamp)
    last_time = le(record, 16, 8)
    if instr in (INSTR_NETFLOW, INSTR_NETFLOW_EXT):
        put_le(record, 24, 8, count + 1)
        put_le(record, 32, 8, le(record, 32, 8) + length)
        record[40] |= tcp_flags
        if instr == INSTR_NETFLOW_EXT and count < 5:
            record[41 + count] = tcp_flags
    elif instr == INSTR_TCP_FLAGS:
        put_le(record, 24, 8, count + 1)
        for bit in range(8):
            if (tcp_flags >> bit) & 1:
                offset = 32 + 4 * bit
                put_le(record, offset, 4, le(record, offset, 4) + 1)
    else:
        put_le(record, 2, 2, min(count + 1, 0xFFFF))
        if 1 <= count <= 10:
            gap = timestamp - last_time if timestamp >= last_time else 0
            put_le(record, 24 + 4 * (count - 1), 4, min(gap, 0xFFFFFFFF))
    put_le(record, 16, 8, timestamp)
    return bytes(record)


def record_reset(image):
    record = bytearray(RECORD_BYTES)
    record[0], record[1] = image[0], image[1]
    return bytes(record)


def record_channel(image):
    return image[1] & 15


def record_packets(image):
    """Packets counted since the last reset, the sample count for inter-arrival."""
    if image[0] == INSTR_INTERARRIVAL + 1:
        return le(image, 2, 2)
    return le(image, 24, 8)


def timeout_due(image, now, inactive, active):
    """Export reason a timeout check at time now gives, or None."""
    # A record reset by an earlier export holds zero times, so it would time out at once
    if record_empty(image) or record_packets(image) == 0:
        return None
    if inactive and max(now - le(image, 16, 8), 0) > inactive:
        return REASON_INACTIVE
    if active and max(now - le(image, 8, 8), 0) > active:
        return REASON_ACTIVE
    return None


class RecordStore:
    """Record images by index; records never written read as their DRAM contents."""

    def __init__(self, dram=None):
        self.images = {}
        self.dram = dram

    def get(self, index):
        if index in self.images:
            return self.images[index]
        if self.dram is not None:
            return bytes(self.dram(index))
        return bytes(RECORD_BYTES)

    def set(self, index, image):
        self.images[index] = bytes(image)

# =============================================================================
# Entries
# =============================================================================


def entry_header(entry_type, flags, length, info, time):
    out = bytearray(16)
    out[0] = entry_type
    out[1] = flags
    put_le(out, 2, 2, length)
    put_le(out, 4, 4, info)
    put_le(out, 8, 8, time)
    return bytes(out)


@dataclass
class Entry:
    """One ring entry: its bytes without padding, and which bytes the check ignores."""
    ring: int
    data: bytes
    kind: int
    rx_port: int = 0
    ignore_time: bool = False
    record_index: int = -1
    tag: int = -1

    @property
    def units(self):
        return units_of(len(self.data))


def delivery_entry(action, frame, rx_port, timestamp, match_source, header):
    length = len(frame)
    flags = rx_port | (match_source << 1)
    if action.kind == ACT_WHOLE:
        payload, kind = frame, ENTRY_WHOLE
    elif action.kind == ACT_TRIM:
        payload, kind = frame[:min(action.trim_len, length)], ENTRY_TRIMMED
    else:
        payload, kind = header.pack(), ENTRY_HEADER
    data = entry_header(kind, flags, len(payload), length, timestamp) + payload
    return Entry(ring=action.channel, data=data, kind=kind, rx_port=rx_port)


def export_entry(index, image, reason, time=0):
    data = entry_header(ENTRY_EXPORT, reason, RECORD_BYTES, index, time) + bytes(image)
    return Entry(ring=record_channel(image), data=data, kind=ENTRY_EXPORT, ignore_time=True,
                 record_index=index)


def completion_entry(tag, status, info=0):
    data = entry_header(ENTRY_COMPLETION, status, 0, tag, info)
    return Entry(ring=COMPLETION_RING, data=data, kind=ENTRY_COMPLETION, tag=tag)


def parse_entry_header(data):
    return {"type": data[0], "flags": data[1], "length": le(data, 2, 2), "info": le(data, 4, 4),
            "time": le(data, 8, 8)}

# =============================================================================
# Rings
# =============================================================================


class Ring:
    """Space accounting of section 8.5 in 16-byte units, and the restart of section 11.6."""

    def __init__(self, number):
        self.number = number
        self.base = 0
        self.size_log2 = 12
        self.head = 0
        self.offset = 0
        self.enabled = False
        self.restart = False

    @property
    def units(self):
        return (1 << self.size_log2) // UNIT_BYTES

    def space(self):
        return (self.head - self.offset - 1) % self.units

    def fits(self, units):
        return self.enabled and not self.restart and units <= self.space()

    def mark_restart(self):
        self.restart = True

    def set_enabled(self, enabled):
        # The model has no entries in flight, so a marked ring restarts at the enable itself
        self.enabled = enabled
        if enabled and self.restart:
            self.offset = self.head
            self.restart = False

    def accept(self, units):
        start = self.offset
        self.offset = (self.offset + units) % self.units
        return start

    def address(self, unit):
        return self.base + UNIT_BYTES * (unit % self.units)

    def configure(self, base, size_log2, enabled):
        self.base, self.size_log2 = base, size_log2
        self.mark_restart()
        self.set_enabled(enabled)


def ring_image(read, ring, start_unit, entry_units):
    """Bytes of an entry of a ring that starts at a unit, across the wrap."""
    out = bytearray()
    for unit in range(start_unit, start_unit + entry_units):
        out += read(ring.address(unit), UNIT_BYTES)
    return bytes(out)

# =============================================================================
# Commands
# =============================================================================


def command_header(opcode, tag):
    out = bytearray(64)
    out[0] = opcode
    put_le(out, 4, 4, tag)
    return out


def exact_command(opcode, tag, key, action=None):
    out = command_header(opcode, tag)
    put_le(out, 8, 8, action.word() if isinstance(action, Action) else (action or 0))
    out[16:56] = key.command_bytes()
    return bytes(out)


def wild_command(opcode, tag, index, key=None, action=None, src_prefix=0, dst_prefix=0,
                 enables=0):
    out = command_header(opcode, tag)
    put_le(out, 8, 8, action.word() if isinstance(action, Action) else (action or 0))
    if key is not None:
        out[16:56] = key.command_bytes()
    out[56] = src_prefix
    out[57] = dst_prefix
    out[58] = enables
    out[59] = index
    return bytes(out)


def record_command(opcode, tag, first, count):
    out = command_header(opcode, tag)
    put_le(out, 8, 4, first)
    put_le(out, 12, 4, count)
    return bytes(out)


def simple_command(opcode, tag):
    return bytes(command_header(opcode, tag))

# =============================================================================
# Completion fields and order
# =============================================================================

LATENCY_BASE = 64
LATENCY_PER_MOVE = 64
EXACT_OPCODES = (OP_EXACT_ADD, OP_EXACT_DELETE, OP_EXACT_MODIFY)
WILD_OPCODES = (OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY)


def completion_place(opcode, status, info):
    """Place and number of moves of an exact add from its completion info (section 7.3)."""
    if opcode != OP_EXACT_ADD or status != DONE:
        return 0, 0
    return info & 0xF, (info >> 8) & 0xF


def completion_info(opcode, status, place, moves):
    """Info field of a completion the model predicts in full."""
    if opcode == OP_EXACT_ADD and status == DONE:
        return place | (moves << 8)
    return place


def completion_bound(opcode, moves):
    """Cycles from fetch to completion write allowed to one rule command."""
    if opcode not in RULE_OPCODES:
        return None
    return LATENCY_BASE + LATENCY_PER_MOVE * moves


def rule_name(data, status=None):
    """The rule a command names, for ordering. A rejected command names none."""
    if status in (BAD_ARG, BAD_OPCODE):
        return None
    if data[0] in EXACT_OPCODES:
        return ("exact", FlowKey.from_command(data).pack())
    if data[0] in WILD_OPCODES:
        return ("wild", data[59])
    return None


def completes_first(earlier, later, earlier_status=None, later_status=None):
    """Whether a command must complete before a later one of the ring (section 13.9)."""
    if OP_FENCE in (earlier[0], later[0]):
        return True
    name = rule_name(earlier, earlier_status)
    return name is not None and name == rule_name(later, later_status)

# =============================================================================
# Block model
# =============================================================================


@dataclass
class FrameResult:
    port: int
    fate: str
    cause: str = None
    match_source: int = MATCH_DEFAULT
    action: Action = None
    entry: Entry = None
    key: FlowKey = None
    header: ParsedHeader = None


@dataclass
class CommandResult:
    completion: Entry
    status: int
    info: int = 0
    exports: list = field(default_factory=list)
    allowed_places: tuple = ()
    displaced: int = 0
    options: frozenset = frozenset()


class NfmModel:
    """Whole-block model. Calls come in the merged order the testbench can vouch for."""

    def __init__(self, dram=None, key_source="scapy"):
        self.shadow = {offset: reset for offset, (_, reset) in SETTINGS.items()}
        self.in_force = dict(self.shadow)
        self.exact = ExactTable()
        self.wild = WildTable()
        self.records = RecordStore(dram)
        self.rings = [Ring(number) for number in range(RINGS)]
        self.counters = [0] * COUNTERS
        self.key_source = key_source
        self.supported = set(OPCODES)

    # -------------------------------------------------------------------------
    # Settings
    # -------------------------------------------------------------------------

    def write_setting(self, offset, value):
        mask, _ = SETTINGS[offset]
        self.shadow[offset] = value & mask

    def commit(self):
        self.in_force = dict(self.shadow)
        self.counters[CNT_COMMITS] += 1

    def setting(self, offset):
        return self.in_force[offset]

    def in_force_readback(self, offset):
        value = self.in_force[offset]
        if offset == REG_CUCKOO_DEPTH:
            value = clamp_depth(value)
        return value

    @property
    def max_frame(self):
        return self.in_force[REG_MAX_FRAME]

    @property
    def key_ctrl(self):
        return self.in_force[REG_KEY_CTRL]

    @property
    def default_action(self):
        return Action.from_word(self.in_force[REG_DEFAULT_ACTION_LO]
                                | (self.in_force[REG_DEFAULT_ACTION_HI] << 32))

    @property
    def cuckoo_depth(self):
        return clamp_depth(self.in_force[REG_CUCKOO_DEPTH])

    # -------------------------------------------------------------------------
    # Frames
    # -------------------------------------------------------------------------

    def flow_key(self, frame, rx_port):
        if self.key_source == "scapy":
            return scapy_flow_key(frame, rx_port)
        return walk_key(frame, rx_port)

    def classify(self, key):
        masked = mask_key(key, self.key_ctrl).pack()
        word = self.exact.lookup(masked)
        if word is not None:
            return MATCH_EXACT, Action.from_word(word)
        hit = self.wild.lookup(masked)
        if hit is not None:
            return MATCH_WILD, Action.from_word(hit[1])
        action = self.default_action
        if not action.valid():
            action = replace(action, kind=ACT_DROP)
        return MATCH_DEFAULT, action

    def receive(self, port, beats, tuser, timestamp, reset_cut=False, max_frame=None,
                overload=None):
        """One frame at its last beat, taken to its fate."""
        self.counters[CNT_RX_FRAMES + port] += 1
        cause = check_frame(beats, tuser, self.max_frame if max_frame is None else max_frame,
                            reset_cut)
        if cause is not None:
            self.counters[CAUSE_COUNTER[cause] + port] += 1
            return FrameResult(port, "error", cause=cause)
        if overload is not None:
            self.counters[overload + port] += 1
            return FrameResult(port, "overload")
        frame = frame_bytes(beats)
        header = walk(frame)
        key = self.flow_key(frame, port)
        source, action = self.classify(key)
        self.counters[(CNT_DEFAULT_HIT, CNT_EXACT_HIT, CNT_WILD_HIT)[source]] += 1
        result = FrameResult(port, "", match_source=source, action=action, key=key,
                             header=header)
        if action.kind == ACT_DROP:
            self.counters[CNT_RULE_DROP] += 1
            result.fate = "rule_drop"
        elif action.kind == ACT_RECORD:
            self.counters[CNT_AGGREGATED] += 1
            result.fate = "aggregated"
            image = self.records.get(action.record_index)
            self.records.set(action.record_index,
                             record_update(image, action.instr, action.channel, len(frame),
                                           timestamp, header.tcp_flags if header.l4_valid
                                           and header.ip_proto == 6 else 0))
        else:
            entry = delivery_entry(action, frame, port, timestamp, source, header)
            ring = self.rings[action.channel]
            if ring.fits(entry.units):
                ring.accept(entry.units)
                self.counters[CNT_DELIVERED + action.channel] += 1
                result.fate = "delivered"
            else:
                self.counters[CNT_RING_FULL + action.channel] += 1
                result.fate = "ring_full"
            result.entry = entry
        return result

    # -------------------------------------------------------------------------
    # Record operations
    # -------------------------------------------------------------------------

    def export_credit(self, channel):
        ring = self.rings[channel]
        if ring.fits(EXPORT_UNITS):
            ring.accept(EXPORT_UNITS)
            return True
        return False

    def record_operation(self, opcode, index, credit=None):
        """One record operation of a command. Returns (export entry or None, credit refused)."""
        image = self.records.get(index)
        if opcode == OP_RECORD_INVALIDATE:
            self.records.set(index, bytes(RECORD_BYTES))
            return None, False
        if record_empty(image):
            return None, False
        channel = record_channel(image)
        granted = self.export_credit(channel) if credit is None else credit
        if not granted:
            return None, True
        self.counters[CNT_EXPORTS] += 1
        if opcode == OP_RECORD_EXPORT:
            return export_entry(index, image, REASON_EXPORT), False
        self.records.set(index, record_reset(image))
        return export_entry(index, image, REASON_EXPORT_RESET), False

    def timeout_check(self, index, now, inactive, active, credit=None):
        """Timeout check of section 9.4. Returns the export entry, None, or 'retry'."""
        image = self.records.get(index)
        reason = timeout_due(image, now, inactive, active)
        if reason is None:
            return None
        granted = self.export_credit(record_channel(image)) if credit is None else credit
        if not granted:
            self.counters[CNT_EXPORT_RETRY] += 1
            return "retry"
        self.counters[CNT_EXPORTS] += 1
        if reason == REASON_INACTIVE:
            self.records.set(index, bytes(RECORD_BYTES))
        else:
            self.records.set(index, record_reset(image))
        return export_entry(index, image, reason, now)

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------

    def command(self, data, host_read_error=False):
        opcode, tag = data[0], le(data, 4, 4)
        result = self._command(opcode, tag, data, host_read_error)
        if result.status is not None:
            result.completion = completion_entry(tag, result.status, result.info)
        self.counters[CNT_COMMANDS] += 1
        return result

    def _command(self, opcode, tag, data, host_read_error):
        if host_read_error:
            return CommandResult(None, BAD_ARG)
        if opcode not in OPCODES:
            return CommandResult(None, BAD_OPCODE)
        if opcode not in self.supported:
            return CommandResult(None, UNSUPPORTED)
        action = Action.from_word(le(data, 8, 8))
        key = FlowKey.from_command(data)
        if opcode in RULE_OPCODES:
            uses_action = opcode in (OP_EXACT_ADD, OP_EXACT_MODIFY, OP_WILD_ADD, OP_WILD_MODIFY)
            uses_key = opcode in (OP_EXACT_ADD, OP_EXACT_DELETE, OP_EXACT_MODIFY, OP_WILD_ADD)
            wildcard = opcode in (OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY)
            if uses_action and not action.valid():
                return CommandResult(None, BAD_ARG)
            if uses_key and data[53] > 2:
                return CommandResult(None, BAD_ARG)
            if wildcard and data[59] > 63:
                return CommandResult(None, BAD_ARG)
            prefix_limit = 32 if data[53] == 1 else 128
            if opcode == OP_WILD_ADD and (data[56] > prefix_limit or data[57] > prefix_limit):
                return CommandResult(None, BAD_ARG)
        if opcode == OP_EXACT_ADD:
            outcome = self.exact.add(key.pack(), action.word(), self.cuckoo_depth)
            if outcome.status is None:
                return CommandResult(None, None, allowed_places=outcome.allowed,
                                     options=outcome.options)
            if outcome.status == INSERT_FAIL:
                self.counters[CNT_INSERT_FAIL] += 1
            info = outcome.place if outcome.status == DONE else 0
            return CommandResult(None, outcome.status, info, allowed_places=outcome.allowed,
                                 displaced=outcome.displaced)
        if opcode == OP_EXACT_DELETE:
            return CommandResult(None, self.exact.delete(key.pack()))
        if opcode == OP_EXACT_MODIFY:
            return CommandResult(None, self.exact.modify(key.pack(), action.word()))
        if opcode == OP_WILD_ADD:
            mask = wild_mask(data[53], data[56], data[57], data[58]).pack()
            self.wild.rules[data[59]] = WildRule(key.pack() & mask, mask, action.word())
            return CommandResult(None, DONE)
        if opcode == OP_WILD_DELETE:
            if self.wild.rules[data[59]] is None:
                return CommandResult(None, NOT_FOUND)
            self.wild.rules[data[59]] = None
            return CommandResult(None, DONE)
        if opcode == OP_WILD_MODIFY:
            rule = self.wild.rules[data[59]]
            if rule is None:
                return CommandResult(None, NOT_FOUND)
            rule.action_word = action.word()
            return CommandResult(None, DONE)
        if opcode in RECORD_OPCODES:
            first, count = le(data, 8, 4), le(data, 12, 4)
            if count == 0 or first + count > RECORDS:
                return CommandResult(None, BAD_ARG)
            exports = []
            refused = False
            for index in range(first, first + count):
                entry, no_credit = self.record_operation(opcode, index)
                refused |= no_credit
                if entry is not None:
                    exports.append(entry)
            info = 0 if opcode == OP_RECORD_INVALIDATE else len(exports)
            return CommandResult(None, RING_FULL if refused else DONE, info, exports=exports)
        return CommandResult(None, DONE)

    def settle_add(self, data, status, place):
        """Take the design's outcome of an exact add that the model left open."""
        key_value = FlowKey.from_command(data).pack()
        self.exact.commit_reported(key_value, le(data, 8, 8), status, place)
        if status == INSERT_FAIL:
            self.counters[CNT_INSERT_FAIL] += 1

    # -------------------------------------------------------------------------
    # Counters
    # -------------------------------------------------------------------------

    def fate_identities(self, counters=None):
        """Both sides of the two identities of section 12."""
        c = self.counters if counters is None else counters
        received = c[CNT_RX_FRAMES] + c[CNT_RX_FRAMES + 1]
        errors = sum(c[base + port] for base in (CNT_ERR_MAC, CNT_ERR_RUNT, CNT_ERR_OVERSIZE,
                                                 CNT_ERR_KEEP, CNT_ERR_RESET_CUT,
                                                 CNT_OVERLOAD_NO_CELL, CNT_OVERLOAD_FIFO)
                     for port in range(PORTS))
        rings = sum(c[CNT_DELIVERED + ring] + c[CNT_RING_FULL + ring] for ring in range(CHANNELS))
        fates = errors + c[CNT_RULE_DROP] + c[CNT_AGGREGATED] + rings
        hits = c[CNT_EXACT_HIT] + c[CNT_WILD_HIT] + c[CNT_DEFAULT_HIT]
        classified = c[CNT_RULE_DROP] + c[CNT_AGGREGATED] + rings
        return (received, fates), (hits, classified)


def fold_records(operations, image):
    """Image after a list of (instr, channel, length, time, flags) updates."""
    for operation in operations:
        image = record_update(image, *operation)
    return image


def export_split(updates, start_image, exported):
    """Number of updates folded into an exported image, or None when no prefix gives it."""
    image = start_image
    if image == exported:
        return 0
    for count, operation in enumerate(updates, start=1):
        image = record_update(image, *operation)
        if image == exported:
            return count
    return None
