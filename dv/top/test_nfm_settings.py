# =============================================================================
# test_nfm_settings.py : key masks, default action and MAX_FRAME in force
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
import pyuvm

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

DEFAULT_RING = 9
JUMBO = 12000

# =============================================================================
# Shared steps
# =============================================================================


def twin_frames(flow, vlans, count, length=100):
    """The same IP packet on both ports, each port with its own outer VLAN ID."""
    sent = []
    for number in range(count):
        for port in range(m.PORTS):
            twin = Flow(flow.port, flow.number, kind=flow.kind, vlan=vlans[port])
            sent.append((port, tb.SentFrame(port, twin.frame(length + 4 * number, 0x10 + number))))
    return sent


async def send_all(env, sent, rate=0.5):
    frames = [[frame for port, frame in sent if port == number] for number in range(m.PORTS)]
    senders = [cocotb.start_soon(env.rx[port].send_paced(frames[port], env, rate=rate))
               for port in range(m.PORTS)]
    for sender in senders:
        await sender
    await env.drain()
    return [frame for _, frame in sent]


def check_outcomes(env, frames, fate, source, ring, label):
    for frame in frames:
        result = frame.result
        env.check(result.fate == fate and result.match_source == source
                  and (ring is None or result.action.channel == ring),
                  f"{label}: port {frame.port} frame ended {result.fate}, source {result.match_source}, "
                  f"channel {result.action.channel if result.action else None}")

# =============================================================================
# 1. KEY_CTRL masks and the default action
# =============================================================================


@pyuvm.test()
class KeyMasksAndDefaultAction(NfmBaseTest):
    """Rules under KEY_CTRL 3 and then 0. A masked field zeroes the key on both lookups, a rule
    with a masked field set never matches, and the parsed header keeps the unmasked values.
    A default action with an invalid kind drops the frame."""

    async def body(self):
        env = self.env
        default = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(commit={m.REG_KEY_CTRL: 3, m.REG_DEFAULT_ACTION_LO: default})

        # Exact rules, one for the masked key and two with a masked field set
        tcp = Flow(0, 700, kind=0)
        udp = Flow(0, 701, kind=1)
        plain = Flow(0, 702, kind=0)
        tcp_key = m.replace(Flow(0, 700, kind=0, vlan=100).key(), rx_port=0, vlan_id=0)
        udp_key = m.replace(Flow(0, 701, kind=1, vlan=100).key(), rx_port=0)
        plain_key = m.replace(plain.key(), rx_port=1)
        env.check(udp_key.vlan_id == 100, f"VLAN ID {udp_key.vlan_id} in the key of a tagged flow")
        await env.add_exact(tcp_key, delivery_action(m.ACT_HEADER, 4))
        await env.add_exact(udp_key, delivery_action(m.ACT_HEADER, 7))
        await env.add_exact(plain_key, delivery_action(m.ACT_WHOLE, 2))

        # Wildcard rule on IPv4 UDP with rx_port and vlan_id compared against zero
        wild_key = m.FlowKey(l3_type=1, ip_proto=17, src_addr=m.ipv4_mapped(0), dst_addr=m.ipv4_mapped(0))
        await env.commands.run(m.wild_command(m.OP_WILD_ADD, 0, 3, key=wild_key,
                                              action=delivery_action(m.ACT_TRIM, 6, 30),
                                              enables=0b110011))

        # Masked: the TCP twins hit their exact rule from both VLANs, the UDP twins only the
        # wildcard rule, and the untagged flow misses its rule on port 1
        masked = await send_all(env, twin_frames(tcp, (100, 200), 4) + twin_frames(udp, (100, 300), 4)
                                + twin_frames(plain, (None, None), 4))
        check_outcomes(env, masked[:8], "delivered", m.MATCH_EXACT, 4, "KEY_CTRL 3, TCP twins")
        check_outcomes(env, masked[8:16], "delivered", m.MATCH_WILD, 6, "KEY_CTRL 3, UDP twins")
        check_outcomes(env, masked[16:], "delivered", m.MATCH_DEFAULT, DEFAULT_RING, "KEY_CTRL 3, untagged")

        # Unmasked: only the rules whose key names the port and VLAN match
        await env.commit({m.REG_KEY_CTRL: 0})
        unmasked = await send_all(env, twin_frames(tcp, (100, 200), 2) + twin_frames(udp, (100, 300), 2)
                                  + twin_frames(plain, (None, None), 2))
        check_outcomes(env, unmasked[:4], "delivered", m.MATCH_DEFAULT, DEFAULT_RING, "KEY_CTRL 0, TCP twins")
        udp_frames = unmasked[4:8]
        check_outcomes(env, [frame for frame in udp_frames if frame.port == 0], "delivered", m.MATCH_EXACT, 7,
                       "KEY_CTRL 0, UDP on port 0")
        check_outcomes(env, [frame for frame in udp_frames if frame.port == 1], "delivered",
                       m.MATCH_DEFAULT, DEFAULT_RING, "KEY_CTRL 0, UDP on port 1")
        check_outcomes(env, [frame for frame in unmasked[8:] if frame.port == 1], "delivered",
                       m.MATCH_EXACT, 2, "KEY_CTRL 0, untagged on port 1")

        # Invalid kinds in DEFAULT_ACTION act as drop
        for kind in (5, 7):
            await env.commit({m.REG_DEFAULT_ACTION_LO: kind | (DEFAULT_RING << 4)})
            dropped = await send_all(env, twin_frames(Flow(0, 800 + kind, kind=0), (None, None), 3))
            check_outcomes(env, dropped, "rule_drop", m.MATCH_DEFAULT, None, f"default kind {kind}")
        for offset in (m.REG_KEY_CTRL, m.REG_DEFAULT_ACTION_LO):
            seen = await env.csr.read(offset + m.IN_FORCE_OFFSET)
            expected = env.model.in_force_readback(offset)
            env.check(seen == expected, f"in-force {offset:#06x} reads {seen:#x}, expected {expected:#x}")
        counters = await env.finish()
        env.check(counters[m.CNT_RULE_DROP] == 12, f"RULE_DROP {counters[m.CNT_RULE_DROP]}, expected 12")
        report(env, [f"key masks: {env.scoreboard.matched[4]} header entries of the masked rule, "
                     f"{env.scoreboard.matched[6]} wildcard trims, RULE_DROP {counters[m.CNT_RULE_DROP]}"])

# =============================================================================
# 2. MAX_FRAME taken at the first beat
# =============================================================================


@pyuvm.test()
class MaxFrameAtFirstBeat(NfmBaseTest):
    """Jumbo frames whose first beat comes before a COMMIT write that changes MAX_FRAME and
    whose last beat comes after the commit has completed. Each is checked against the old
    value, and the frames that start afterwards against the new one."""

    async def body(self):
        env = self.env
        default = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(size_log2=20, commit={m.REG_DEFAULT_ACTION_LO: default})
        flow = Flow(0, 900, kind=1)
        outcomes = []
        for old, new in ((1518, 14000), (14000, 1518)):
            env.check(env.model.max_frame == old, f"model MAX_FRAME {env.model.max_frame}, expected {old}")
            await env.csr.write(m.REG_MAX_FRAME, new)
            env.model.write_setting(m.REG_MAX_FRAME, new)

            # The frame is in transfer from before the COMMIT write until after the commit
            open_frame = env.rx[0].send(flow.sent(JUMBO))
            await env.wait_until(lambda: open_frame.first_cycle >= 0, 400, "first beat", step=1)
            await env.csr.write(m.REG_COMMIT, 1)
            await env.wait_commit()
            env.model.commit()
            committed = env.cycle
            after = env.rx[0].send(flow.sent(JUMBO))
            await env.drain()
            env.check(open_frame.last_cycle > committed,
                      f"frame open across the commit ended at {open_frame.last_cycle}, commit done at {committed}")
            expected = ("error", "delivered") if new > old else ("delivered", "error")
            seen = (open_frame.result.fate, after.result.fate)
            env.check(seen == expected, f"MAX_FRAME {old} to {new}: fates {seen}, expected {expected}")
            outcomes.append(f"{old} to {new}: {seen}")
        await env.finish()
        report(env, ["MAX_FRAME at the first beat: " + ", ".join(outcomes)])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_settings"))
    def test_nfm_settings(testcase):
        run_module("test_nfm_settings", testcase=testcase)
