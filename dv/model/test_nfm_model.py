# =============================================================================
# test_nfm_model.py : unit tests of the reference model
# =============================================================================

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_model as m  # noqa: E402
from nfm_frames import (  # noqa: E402
    corpus, eth, ipv4_tcp, ipv4_udp, ipv6_fragment_straddle, ipv6_udp, pad)

# =============================================================================
# Frame checks
# =============================================================================


def test_frame_check_priority():
    good = m.frame_beats(bytes(100))
    assert m.check_frame(good, 0, 1518) is None
    assert m.check_frame(good, 1, 1518, reset_cut=True) == m.CAUSE_RESET_CUT
    assert m.check_frame(m.frame_beats(bytes(20)), 1, 1518) == m.CAUSE_MAC
    assert m.check_frame(m.frame_beats(bytes(20)), 0, 1518) == m.CAUSE_RUNT
    assert m.check_frame(m.frame_beats(bytes(59)), 0, 1518) == m.CAUSE_RUNT
    assert m.check_frame(m.frame_beats(bytes(60)), 0, 1518) is None
    assert m.check_frame(m.frame_beats(bytes(1519)), 0, 1518) == m.CAUSE_OVERSIZE
    assert m.check_frame(m.frame_beats(bytes(1518)), 0, 1518) is None
    assert m.check_frame(m.frame_beats(bytes(16384)), 0, 0x3FFF) == m.CAUSE_OVERSIZE


def test_frame_check_keep():
    full = (1 << 64) - 1
    gap_middle = [(bytes(64), full ^ 1), (bytes(64), 0xFF)]
    assert m.check_frame(gap_middle, 0, 1518) == m.CAUSE_KEEP
    holes_last = [(bytes(64), full), (bytes(64), 0b1011)]
    assert m.check_frame(holes_last, 0, 1518) == m.CAUSE_KEEP
    zero_last = [(bytes(64), full), (bytes(64), 0)]
    assert m.check_frame(zero_last, 0, 1518) == m.CAUSE_KEEP
    assert m.check_frame(gap_middle, 1, 1518) == m.CAUSE_MAC
    assert m.frame_bytes([(bytes(range(64)), full), (bytes(64), 0b11)]) == bytes(range(64)) + bytes(2)

# =============================================================================
# Parser against scapy
# =============================================================================


@pytest.mark.parametrize("name,frame", corpus())
def test_walk_key_matches_scapy(name, frame):
    for port in (0, 1):
        assert m.walk_key(frame, port) == m.scapy_flow_key(frame, port), name


def test_walk_flags():
    header = m.walk(ipv4_tcp(flags=0x12, ihl=6))
    assert header.ipv4_options == 1 and header.l4_valid == 1 and header.tcp_flags == 0x12
    assert header.l3_offset == 14 and header.l4_offset == 38 and header.l3_type == 1

    # IPv6 and TCP do not fit a 60-byte frame, the TCP header is cut at the limit
    short = m.walk(pad(eth(0x86DD) + bytes([0x60, 0, 0, 0, 0, 0, 59]) + bytes(33), 60))
    assert short.truncated == 0 and short.l3_type == 2
    cut = ipv6_udp()[:14 + 40] + bytes([0] * 6)
    cut = bytearray(cut)
    cut[14 + 6] = 6
    header = m.walk(bytes(cut))
    assert header.truncated == 1 and header.l4_valid == 0 and header.l4_offset == 54

    third_tag = eth(0x8100) + bytes([0, 5, 0x81, 0]) + bytes([0, 6, 0x81, 0]) + bytes([0, 7, 8, 0])
    header = m.walk(pad(third_tag, 80))
    assert header.malformed == 1 and header.vlan_count == 2 and header.vlan_tci == 5

    bad_ihl = bytearray(ipv4_udp())
    bad_ihl[14] = 0x44
    header = m.walk(bytes(bad_ihl))
    assert header.malformed == 1 and header.l3_type == 0 and header.l3_offset == 14

    header = m.walk(pad(eth(0x0806), 60))
    assert header.ethertype == 0x0806 and header.l3_type == 0 and header.flags() == 0


def test_ipv6_fragment_straddles_beat():
    frame = ipv6_fragment_straddle()
    header = m.walk(frame)
    assert header.fragment == 1 and header.ext_count == 2 and header.l4_valid == 1
    assert header.l4_offset > 64
    assert m.walk_key(frame, 0) == m.scapy_flow_key(frame, 0)


def test_extension_stacks():
    named = dict(corpus())
    header = m.walk(named["ipv6_ext4"])
    assert header.ext_count == 4 and header.malformed == 0 and header.truncated == 0
    assert header.ip_proto == 17 and header.l4_valid == 1
    assert header.l4_offset == 14 + 40 + 8 + 8 + 16 + 16
    assert m.walk_key(named["ipv6_ext4"], 0).dst_port == 2000

    header = m.walk(named["ipv6_ext5"])
    assert header.ext_count == 4 and header.malformed == 1

    # Authentication header lengths in 4-byte units, the rest in 8-byte units
    frame = ipv6_udp(extensions=[(51, 1), (0, 1), (60, 2), (43, 2)], length=200)
    header = m.walk(frame)
    assert header.ext_count == 4 and header.malformed == 0 and header.ip_proto == 17
    assert header.l4_offset == 14 + 40 + 24 + 16 + 24 + 24
    assert m.walk_key(frame, 1) == m.scapy_flow_key(frame, 1)


def test_window_limit():
    # Destination options pushed past byte 256 by a long hop-by-hop header
    frame = ipv6_udp(extensions=[(0, 26)])
    header = m.walk(frame)
    assert header.truncated == 1 and header.l4_valid == 0 and header.ext_count == 0


def test_transport_header_at_limit():
    # IPv4 with 28 option bytes ends at byte 62 of a 62-byte frame
    base = bytearray(pad(eth(0x0800) + bytes([0x4C, 0, 0, 48, 0, 0, 0, 0, 64, 17]) + bytes(38), 62))
    for protocol, truncated in ((17, 1), (6, 1), (1, 1), (58, 1), (47, 0)):
        base[14 + 9] = protocol
        header = m.walk(bytes(base))
        assert header.l3_type == 1 and header.ipv4_options == 1 and header.l4_offset == 0
        assert header.truncated == truncated and header.l4_valid == 0 and header.ip_proto == protocol

# =============================================================================
# Exact table
# =============================================================================


def test_hash_tables_agree():
    table = m.exact_hash()
    rng = random.Random(1)
    for _ in range(20):
        key = rng.getrandbits(311)
        for way in range(4):
            assert table.hash(key, way) == table.hash_slow(key, way)
            assert 0 <= table.index(key, way) < 10240


class TinyHash:
    """Two slots per way, for path and stash tests."""

    def __init__(self, slots):
        self.slots = slots

    def index(self, key, way):
        return self.slots[key][way]

    def indices(self, key):
        return list(self.slots[key])


def test_exact_add_delete_modify():
    table = m.ExactTable()
    assert table.add(5, 0x11, 8).status == m.DONE
    assert table.add(5, 0x12, 8).status == m.EXISTS
    assert table.lookup(5) == 0x11
    assert table.modify(5, 0x13) == m.DONE and table.lookup(5) == 0x13
    assert table.delete(5) == m.DONE and table.delete(5) == m.NOT_FOUND
    assert table.modify(5, 1) == m.NOT_FOUND


def test_exact_ways_path_stash_fail():
    table = m.ExactTable()
    # All keys share slot 0 of every way, except key 9 which also has slot 1 of way 3
    slots = {key: (0, 0, 0, 0) for key in range(1, 20)}
    slots[9] = (0, 0, 0, 1)
    table.hash = TinyHash(slots)
    assert [table.add(key, key, 8).place for key in (1, 2, 3, 4)] == [0, 1, 2, 3]
    # No free slot, so the stash takes the next rules without a search. They have
    # no path either, so no stash move can follow and the layout stays exact.
    assert table.add(5, 5, 8).place == 4 and table.layout_exact
    assert table.add(6, 6, 8).place == 5 and table.layout_exact
    # The delete frees a slot that a stash move can take, so the layout is the design's
    table.delete(2)
    assert not table.layout_exact
    result = table.add(7, 7, 8)
    assert result.status is None and set(result.allowed) == set(range(4 + m.STASH_ENTRIES))
    table.commit_reported(7, 7, m.DONE, 1)
    for entry, key in enumerate(range(10, 16), start=2):
        assert (m.DONE, 4 + entry) in table.allowed_outcomes(table.add(key, key, 8))
        table.commit_reported(key, key, m.DONE, 4 + entry)
    result = table.add(16, 16, 8)
    assert (m.INSERT_FAIL, 0) in table.allowed_outcomes(result)
    table.commit_reported(16, 16, m.INSERT_FAIL, 0)
    assert table.lookup(16) is None


def test_exact_displacement_path():
    table = m.ExactTable()
    slots = {1: (0, 0, 0, 0), 2: (0, 0, 0, 0), 3: (0, 0, 0, 0), 4: (0, 0, 0, 1), 5: (0, 0, 0, 0)}
    table.hash = TinyHash(slots)
    for key in (1, 2, 3):
        table.add(key, key, 8)
    # way 3 slot 0 is free for key 4 only at slot 1, so key 4 goes to way 3 slot 1 path free
    assert table.add(4, 4, 8).place == 3
    result = table.add(5, 5, 8)
    assert result.status == m.DONE and result.place == 3
    assert table.lookup(5) == 5
    assert table.layout_exact
    # Key 6 finds no free slot and goes to the stash without a search
    slots[6] = (0, 0, 0, 0)
    assert table.add(6, 6, 1).place == 4

    # Path: key 8 displaces key 7 from way 0 slot 0 to way 1 slot 1
    table = m.ExactTable()
    table.hash = TinyHash({7: (0, 1, 0, 0), 8: (0, 0, 0, 0), 9: (1, 0, 0, 0), 10: (1, 0, 0, 0),
                           11: (1, 0, 0, 0), 12: (1, 0, 0, 0)})
    for key in (7, 9, 10, 11, 12):
        table.add(key, key, 8)
    table.stash = [100 + entry for entry in range(m.STASH_ENTRIES)]
    result = table.add(8, 8, 8)
    assert result.status == m.DONE and result.displaced == 1 and table.layout_exact
    assert set(table.rules) == {7, 8, 9, 10, 11, 12}
    assert result.place == 0 and table.where[7] == ("way", 1, 1)


def test_exact_open_add_settled_by_report():
    # Key 8 can displace key 7 to way 1 slot 1, or key 10 to way 0 slot 2
    slots = {7: (0, 1, 0, 0), 8: (0, 0, 0, 0), 9: (1, 0, 0, 0), 10: (2, 0, 0, 0),
             11: (1, 0, 0, 0), 12: (1, 0, 0, 0), 13: (2, 3, 3, 3)}

    def build():
        table = m.ExactTable()
        table.hash = TinyHash(slots)
        for key in (7, 9, 13, 10, 11, 12):
            table.add(key, key, 8)
        table.delete(13)
        assert table.where[10] == ("way", 1, 0) and table.layout_exact
        table.stash = [100 + entry for entry in range(m.STASH_ENTRIES)]
        return table

    table = build()
    result = table.add(8, 8, 8)
    assert result.status is None and not table.layout_exact
    assert {(0, 1), (1, 1), (2, 3)} <= result.options
    table.commit_reported(8, 8, m.DONE, 1, 1)
    assert table.layout_exact and table.where[10] == ("way", 0, 2)
    assert table.where[8] == ("way", 1, 0) and table.where[7] == ("way", 0, 0)

    # A report without the move count leaves the layout loose
    table = build()
    table.add(8, 8, 8)
    table.commit_reported(8, 8, m.DONE, 1)
    assert not table.layout_exact and table.lookup(8) == 8


def test_exact_path_longer_than_depth():
    # Key 30 can only move 20 to way 1 slot 5, 21 to way 0 slot 6 and 22 to way 1 slot 7
    slots = {20: (0, 5, 9, 9), 21: (6, 5, 9, 9), 22: (6, 7, 9, 9), 30: (0, 9, 9, 9)}
    for key in (40, 41, 42, 43):
        slots[key] = (9, 9, 9, 9)
    table = m.ExactTable()
    table.hash = TinyHash(slots)
    for key in (40, 41, 42, 43, 22, 21, 20):
        table.add(key, key, 8)
    assert [table.where[key] for key in (20, 21, 22)] == [("way", 0, 0), ("way", 1, 5),
                                                            ("way", 0, 6)]
    assert table.paths(30, 3) == [((0, 0), (1, 5), (0, 6), (1, 7))]
    # With the stash full, an add searches and fails past its depth
    table.stash = [100 + entry for entry in range(m.STASH_ENTRIES)]
    assert table.add(30, 30, 2).status == m.INSERT_FAIL
    result = table.add(30, 30, 3)
    assert result.status == m.DONE and result.displaced == 3 and result.place == 0
    assert table.layout_exact
    assert [table.where[key] for key in (30, 20, 21, 22)] == [("way", 0, 0), ("way", 1, 5),
                                                                ("way", 0, 6), ("way", 1, 7)]


def test_depth_clamp():
    assert m.clamp_depth(0) == 1 and m.clamp_depth(9) == 8 and m.clamp_depth(5) == 5

# =============================================================================
# Wildcard rules
# =============================================================================


def test_wildcard_masks_and_priority():
    key = m.FlowKey(l3_type=1, ip_proto=6, src_addr=m.ipv4_mapped(0x0A000001),
                    dst_addr=m.ipv4_mapped(0x0A000102), src_port=1000, dst_port=80, rx_port=1,
                    vlan_id=3)
    model = m.NfmModel()
    drop = m.Action(kind=m.ACT_DROP)
    whole = m.Action(kind=m.ACT_WHOLE, channel=2)
    rule = m.wild_command(m.OP_WILD_ADD, 1, 5, key=m.FlowKey(l3_type=1, src_addr=m.ipv4_mapped(0x0A000000),
                                                  dst_addr=m.ipv4_mapped(0)),
                          action=whole, src_prefix=8, enables=1)
    assert model.command(rule).status == m.DONE
    assert model.classify(key) == (m.MATCH_WILD, whole)
    rule = m.wild_command(m.OP_WILD_ADD, 2, 3, key=m.FlowKey(dst_port=80), action=drop, enables=8)
    model.command(rule)
    assert model.classify(key) == (m.MATCH_WILD, drop)
    assert model.classify(m.replace(key, dst_port=81)) == (m.MATCH_WILD, whole)
    assert model.command(m.wild_command(m.OP_WILD_DELETE, 3, 3)).status == m.DONE
    assert model.command(m.wild_command(m.OP_WILD_DELETE, 4, 3)).status == m.NOT_FOUND
    assert model.command(m.wild_command(m.OP_WILD_MODIFY, 5, 5, action=drop)).status == m.DONE
    assert model.classify(key) == (m.MATCH_WILD, drop)
    assert model.classify(m.replace(key, src_addr=m.ipv4_mapped(0x0B000001)))[0] == m.MATCH_DEFAULT
    mask = m.wild_mask(1, 24, 0, 0)
    assert mask.src_addr == m.prefix_mask(120) and mask.dst_addr == m.prefix_mask(96)


def test_key_ctrl_masks():
    model = m.NfmModel()
    key = m.FlowKey(l3_type=1, rx_port=1, vlan_id=7)
    hit = m.Action(kind=m.ACT_WHOLE, channel=1)
    model.command(m.exact_command(m.OP_EXACT_ADD, 1, m.FlowKey(l3_type=1), hit))
    assert model.classify(key)[0] == m.MATCH_DEFAULT
    model.write_setting(m.REG_KEY_CTRL, 3)
    assert model.classify(key)[0] == m.MATCH_DEFAULT
    model.commit()
    assert model.classify(key) == (m.MATCH_EXACT, hit)

# =============================================================================
# Records
# =============================================================================


def test_netflow_and_extended():
    image = bytes(64)
    image = m.record_update(image, m.INSTR_NETFLOW, 3, 100, 1000, 0x02)
    image = m.record_update(image, m.INSTR_NETFLOW, 3, 60, 1500, 0x10)
    assert image[0] == 1 and image[1] == 3
    assert m.le(image, 8, 8) == 1000 and m.le(image, 16, 8) == 1500
    assert m.le(image, 24, 8) == 2 and m.le(image, 32, 8) == 160 and image[40] == 0x12
    assert image[41:64] == bytes(23)
    ext = bytes(64)
    for number in range(7):
        ext = m.record_update(ext, m.INSTR_NETFLOW_EXT, 3, 64, 10 * number, number + 1)
    assert list(ext[41:46]) == [1, 2, 3, 4, 5] and ext[46:] == bytes(18)
    # Another channel re-initializes
    again = m.record_update(image, m.INSTR_NETFLOW, 4, 70, 2000, 0)
    assert m.le(again, 24, 8) == 1 and m.le(again, 8, 8) == 2000 and again[1] == 4


def test_tcp_flag_counters():
    image = bytes(64)
    for flags in (0x02, 0x12, 0x10, 0x11, 0xFF):
        image = m.record_update(image, m.INSTR_TCP_FLAGS, 0, 60, 5, flags)
    counts = [m.le(image, 32 + 4 * bit, 4) for bit in range(8)]
    assert m.le(image, 24, 8) == 5
    assert counts == [2, 3, 1, 1, 4, 1, 1, 1]


def test_interarrival():
    image = bytes(64)
    times = [100, 150, 140, 1 << 40] + [(1 << 40) + k for k in range(1, 10)]
    for time in times:
        image = m.record_update(image, m.INSTR_INTERARRIVAL, 1, 60, time, 0)
    assert m.le(image, 2, 2) == len(times) and m.le(image, 24, 8) != 0
    gaps = [m.le(image, 24 + 4 * k, 4) for k in range(10)]
    assert gaps[:4] == [50, 0, 0xFFFFFFFF, 1]
    assert m.le(image, 8, 8) == 100 and m.le(image, 16, 8) == times[-1]
    saturated = bytearray(image)
    m.put_le(saturated, 2, 2, 0xFFFF)
    assert m.le(m.record_update(bytes(saturated), 3, 1, 60, 1, 0), 2, 2) == 0xFFFF


def test_reset_invalidate_and_commands():
    model = m.NfmModel()
    model.rings[5].configure(0x10000, 12, True)
    action = m.Action(kind=m.ACT_RECORD, channel=5, instr=m.INSTR_NETFLOW, record_index=7)
    model.command(m.exact_command(m.OP_EXACT_ADD, 1, m.FlowKey(l3_type=1, ip_proto=17,
                  src_addr=m.ipv4_mapped(0x0A000001), dst_addr=m.ipv4_mapped(0x0A000002),
                  src_port=1, dst_port=2), action))
    frame = ipv4_udp(src="10.0.0.1", dst="10.0.0.2", sport=1, dport=2)
    assert model.receive(0, m.frame_beats(frame), 0, 1234).fate == "aggregated"
    result = model.command(m.record_command(m.OP_RECORD_EXPORT_RESET, 2, 6, 3))
    assert result.status == m.DONE and result.info == 1
    exported = result.exports[0]
    assert exported.record_index == 7 and m.le(exported.data, 16 + 24, 8) == 1
    assert model.records.get(7)[:2] == bytes([1, 5]) and model.records.get(7)[2:] == bytes(62)
    assert model.command(m.record_command(m.OP_RECORD_EXPORT, 3, 7, 1)).info == 1
    assert model.command(m.record_command(m.OP_RECORD_INVALIDATE, 4, 7, 1)).info == 0
    assert model.command(m.record_command(m.OP_RECORD_EXPORT, 5, 7, 1)).info == 0
    assert model.command(m.record_command(m.OP_RECORD_EXPORT, 6, 7, 0)).status == m.BAD_ARG
    assert model.command(m.record_command(m.OP_RECORD_EXPORT, 7, (1 << 20) - 1, 2)).status == m.BAD_ARG
    assert model.command(m.record_command(m.OP_RECORD_EXPORT, 8, (1 << 20) - 1, 1)).status == m.DONE
    assert model.command(m.simple_command(0x7F, 9)).status == m.BAD_OPCODE
    bad_kind = m.exact_command(m.OP_EXACT_ADD, 10, m.FlowKey(), 5)
    assert model.command(bad_kind).status == m.BAD_ARG
    bad_l3 = m.exact_command(m.OP_EXACT_DELETE, 11, m.FlowKey(l3_type=3))
    assert model.command(bad_l3).status == m.BAD_ARG
    assert model.command(m.wild_command(m.OP_WILD_DELETE, 12, 64)).status == m.BAD_ARG
    assert model.command(m.wild_command(m.OP_WILD_ADD, 13, 1, key=m.FlowKey(), src_prefix=129)).status == m.BAD_ARG
    completion = model.command(m.simple_command(m.OP_FENCE, 0xABCD)).completion
    assert completion.data == bytes([5, 0, 0, 0]) + (0xABCD).to_bytes(4, "little") + bytes(8)
    assert model.counters[m.CNT_COMMANDS] == 14


def test_export_ring_full_and_timeout_retry():
    model = m.NfmModel()
    ring = model.rings[2]
    ring.configure(0, 12, True)
    ring.head = 0
    ring.offset = 256 - 1 - 7
    model.records.set(9, m.record_update(bytes(64), 0, 2, 60, 10, 0))
    model.records.set(10, m.record_update(bytes(64), 0, 2, 60, 10, 0))
    result = model.command(m.record_command(m.OP_RECORD_EXPORT_RESET, 1, 9, 2))
    assert result.status == m.RING_FULL and result.info == 1
    assert m.le(model.records.get(10), 24, 8) == 1
    assert model.timeout_check(10, 5000, 100, 0) == "retry"
    assert model.counters[m.CNT_EXPORT_RETRY] == 1
    ring.head = 100
    exported = model.timeout_check(10, 5000, 100, 0)
    assert exported.data[1] == m.REASON_INACTIVE and model.records.get(10) == bytes(64)
    model.records.set(11, m.record_update(bytes(64), 0, 2, 60, 4000, 0))
    exported = model.timeout_check(11, 5000, 10000, 500)
    assert exported.data[1] == m.REASON_ACTIVE and m.le(model.records.get(11), 24, 8) == 0


def test_timeout_skips_record_without_packets():
    model = m.NfmModel()
    model.rings[2].configure(0, 16, True)

    # Active reset, then no packet: neither check exports it again
    model.records.set(11, m.record_update(bytes(64), 0, 2, 60, 4000, 0))
    assert model.timeout_check(11, 5000, 0, 500).data[1] == m.REASON_ACTIVE
    reset = model.records.get(11)
    assert model.timeout_check(11, 90000, 100, 500) is None
    assert model.records.get(11) == reset

    # One packet after the reset makes it eligible again
    model.records.set(11, m.record_update(reset, 0, 2, 60, 80000, 0))
    assert model.timeout_check(11, 90000, 100, 0).data[1] == m.REASON_INACTIVE

    # Inter-arrival counts samples, and a code without packets from DRAM stays put
    model.records.set(12, m.record_update(bytes(64), m.INSTR_INTERARRIVAL, 2, 60, 100, 0))
    assert model.timeout_check(12, 9000, 100, 0).data[1] == m.REASON_INACTIVE
    model.records.set(13, bytes([1, 2]) + bytes(62))
    assert model.timeout_check(13, 9000, 100, 100) is None
    assert model.counters[m.CNT_EXPORTS] == 3


def test_export_split():
    updates = [(0, 1, 60 + n, 100 * n, 0) for n in range(1, 6)]
    image = m.fold_records(updates[:3], bytes(64))
    assert m.export_split(updates, bytes(64), image) == 3
    assert m.export_split(updates, bytes(64), bytes([9]) * 64) is None

# =============================================================================
# Rings, deliveries and fates
# =============================================================================


def test_ring_space():
    ring = m.Ring(0)
    ring.configure(0x2000, 12, True)
    assert ring.units == 256 and ring.space() == 255
    assert ring.fits(255) and not ring.fits(256)
    ring.accept(250)
    assert ring.space() == 5 and ring.fits(5) and not ring.fits(6)
    ring.head = 250
    ring.accept(5)
    assert ring.offset == 255 and ring.space() == 250
    ring.accept(3)
    assert ring.offset == 2
    assert ring.address(257) == 0x2000 + 16
    ring.enabled = False
    assert not ring.fits(1)


def test_ring_disable_and_restart():
    ring = m.Ring(0)
    ring.configure(0x2000, 16, True)
    ring.accept(67)

    # Disabled and enabled again, the ring keeps its entries
    ring.set_enabled(False)
    assert not ring.fits(1) and ring.offset == 67
    ring.head = 10
    ring.set_enabled(True)
    assert ring.offset == 67 and ring.fits(1)
    assert ring.accept(5) == 67

    # A SIZE write restarts it at HEAD, and it takes nothing before the enable
    ring.set_enabled(False)
    ring.size_log2 = 17
    ring.mark_restart()
    ring.head = 1000
    assert ring.offset == 72 and not ring.fits(1)
    ring.set_enabled(True)
    assert ring.offset == 1000 and ring.space() == ring.units - 1 and not ring.restart

    # A restart mark set while enabled holds entries off until the next enable
    ring.mark_restart()
    assert not ring.fits(1)
    ring.set_enabled(True)
    assert ring.fits(1)


def test_deliveries_and_fates():
    model = m.NfmModel()
    for ring in range(3):
        model.rings[ring].configure(0x100000 * (ring + 1), 12, True)
    frame = ipv4_tcp(flags=0x18, payload=40)
    key = m.scapy_flow_key(frame, 1)
    assert model.receive(1, m.frame_beats(frame), 0, 50).fate == "rule_drop"
    model.command(m.exact_command(m.OP_EXACT_ADD, 1, key, m.Action(kind=m.ACT_TRIM, channel=1, trim_len=20)))
    result = model.receive(1, m.frame_beats(frame), 0, 77)
    assert result.fate == "delivered" and result.match_source == m.MATCH_EXACT
    header = m.parse_entry_header(result.entry.data)
    assert header == {"type": 2, "flags": 1 | (1 << 1), "length": 20, "info": len(frame), "time": 77}
    assert result.entry.data[16:] == frame[:20]
    model.command(m.exact_command(m.OP_EXACT_MODIFY, 2, key, m.Action(kind=m.ACT_HEADER, channel=2)))
    result = model.receive(1, m.frame_beats(frame), 0, 78)
    assert result.entry.units == 4 and result.entry.data[16:] == m.walk(frame).pack()
    model.write_setting(m.REG_DEFAULT_ACTION_LO, 0x07)
    model.commit()
    assert model.receive(0, m.frame_beats(frame), 0, 79).fate == "rule_drop"
    model.write_setting(m.REG_DEFAULT_ACTION_LO, 0x00)
    model.commit()
    result = model.receive(0, m.frame_beats(frame), 0, 80)
    assert result.fate == "delivered" and result.entry.units == 1 + m.units_of(len(frame))
    assert model.receive(0, m.frame_beats(bytes(30)), 0, 81).fate == "error"
    model.rings[0].enabled = False
    assert model.receive(0, m.frame_beats(frame), 0, 82).fate == "ring_full"
    (received, fates), (hits, classified) = model.fate_identities()
    assert received == fates == 7 and hits == classified == 6

# =============================================================================
# Completion fields and order
# =============================================================================


def test_completion_bound_and_order():
    add = m.exact_command(m.OP_EXACT_ADD, 1, m.FlowKey(l3_type=1), m.Action())
    delete = m.exact_command(m.OP_EXACT_DELETE, 2, m.FlowKey(l3_type=1))
    export = m.record_command(m.OP_RECORD_EXPORT, 3, 0, 16)
    fence = m.simple_command(m.OP_FENCE, 4)
    assert m.completion_bound(m.OP_EXACT_DELETE, 0) == 64
    assert m.completion_bound(m.OP_EXACT_ADD, 3) == 256
    assert m.completion_bound(m.OP_RECORD_EXPORT, 0) is None
    assert m.completes_first(add, delete)
    assert not m.completes_first(export, add) and not m.completes_first(add, export)
    assert m.completes_first(export, fence) and m.completes_first(fence, export)


def test_completion_order_by_rule():
    first, second = m.FlowKey(l3_type=1, src_port=1), m.FlowKey(l3_type=1, src_port=2)
    add = m.exact_command(m.OP_EXACT_ADD, 1, first, m.Action())
    same = m.exact_command(m.OP_EXACT_DELETE, 2, first)
    other = m.exact_command(m.OP_EXACT_DELETE, 3, second)
    wild = m.wild_command(m.OP_WILD_DELETE, 4, 7)
    assert m.completes_first(add, same) and not m.completes_first(add, other)
    assert not m.completes_first(add, same, later_status=m.BAD_ARG)
    assert m.completes_first(wild, m.wild_command(m.OP_WILD_ADD, 5, 7, first, m.Action()))
    assert not m.completes_first(wild, add)
    assert m.completion_place(m.OP_EXACT_ADD, m.DONE, 0x301) == (1, 3)
    assert m.completion_info(m.OP_EXACT_ADD, m.DONE, 2, 5) == 0x502
