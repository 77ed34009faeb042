# =============================================================================
# nfm_stimulus.py : flows, frames and rules for the top-level tests
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import nfm_frames as frames  # noqa: E402
import nfm_model as m  # noqa: E402

from nfm_tb import SentFrame  # noqa: E402

SIZES = (60, 60, 61, 64, 65, 80, 100, 127, 128, 129, 192, 255, 256, 257, 300, 512, 1000, 1518)
TCP_FLAGS = (0x02, 0x12, 0x10, 0x18, 0x11, 0x04, 0x19, 0xC2)


class Flow:
    """One five-tuple on one port. Its frames differ in length and TCP flags only."""

    def __init__(self, port, number, kind=None, vlan=None):
        self.port = port
        self.number = number
        self.kind = number % 3 if kind is None else kind
        self.vlans = (vlan,) if vlan is not None else ()
        high, low = (number >> 8) & 0xFF, number & 0xFF
        self.ipv4_source = f"10.{port}.{high}.{low}"
        self.ipv4_destination = f"192.168.{high}.{low}"
        self.ipv6_source = f"2001:db8:{port}::{number:x}"
        self.ipv6_destination = f"2001:db8:ffff::{number:x}"
        self.sport = 1024 + (number * 7) % 60000
        self.dport = 80 + number % 1000
        self._key = None
        self._frames = {}

    def frame(self, length=60, flags=0x10):
        """Frames are built once per length and flags, because scapy takes a millisecond a frame."""
        key = (length, flags)
        if key not in self._frames:
            self._frames[key] = self._build(length, flags)
        return self._frames[key]

    def _build(self, length, flags):
        if self.kind == 0:
            return frames.ipv4_tcp(src=self.ipv4_source, dst=self.ipv4_destination, sport=self.sport,
                                   dport=self.dport, flags=flags, length=length, vlans=self.vlans)
        if self.kind == 1:
            return frames.ipv4_udp(src=self.ipv4_source, dst=self.ipv4_destination, sport=self.sport,
                                   dport=self.dport, length=length, vlans=self.vlans)
        return frames.ipv6_udp(src=self.ipv6_source, dst=self.ipv6_destination, sport=self.sport,
                               dport=self.dport, length=max(length, 62))

    def key(self):
        """Expected flow key from scapy's dissection of one of the flow's frames."""
        if self._key is None:
            self._key = m.scapy_flow_key(self.frame(), self.port)
        return self._key

    def sent(self, length=60, flags=0x10, tuser=0):
        return SentFrame(self.port, self.frame(length, flags), tuser=tuser, tag=self)


def random_length(rng, small_share=0.6):
    if rng.random() < small_share:
        return rng.choice((60, 64, 65, 100))
    return rng.choice(SIZES)


def random_frame(rng, flow, small_share=0.6):
    return flow.sent(random_length(rng, small_share), rng.choice(TCP_FLAGS))


def record_action(record_index, channel, instr=m.INSTR_NETFLOW):
    return m.Action(kind=m.ACT_RECORD, channel=channel, instr=instr, record_index=record_index)


def delivery_action(kind, channel, trim_len=0):
    return m.Action(kind=kind, channel=channel, trim_len=trim_len)


def spread_record(number):
    """Records spread over 65,536 indices, distinct for distinct numbers below 65,536."""
    return (number * 40503) % 65536
