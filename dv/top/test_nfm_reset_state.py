# =============================================================================
# test_nfm_reset_state.py : block state after rst_n alone
# =============================================================================

import os
import sys
from pathlib import Path

import pytest
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nfm_stimulus import Flow, delivery_action, m  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

DEFAULT_RING = 9
LONG_FRAME = 2000


def reset_values():
    """Offsets and reset values of every listed register after initialization."""
    values = {m.REG_ID: m.ID_VALUE, m.REG_VERSION: m.VERSION_VALUE, m.REG_STATUS: 1,
              m.REG_IRQ_STATUS: 0, m.REG_IRQ_ENABLE: 0, m.REG_ERR_STATUS: 0, m.REG_ERR_ENABLE: 0}
    for offset, (_, reset) in m.SETTINGS.items():
        values[offset] = reset
        values[offset + m.IN_FORCE_OFFSET] = m.clamp_depth(reset) if offset == m.REG_CUCKOO_DEPTH else reset
    for offset in (m.REG_CMD_BASE_LO, m.REG_CMD_BASE_HI, m.REG_CMD_SIZE, m.REG_CMD_HEAD, m.REG_CMD_TAIL,
                   m.REG_CMD_CTRL):
        values[offset] = 0
    for ring in range(m.RINGS):
        for field in (m.RING_BASE_LO, m.RING_BASE_HI, m.RING_SIZE, m.RING_HEAD, m.RING_TAIL, m.RING_CTRL):
            values[m.ring_register(ring, field)] = 0
    return values


# =============================================================================
# 1. Rules, settings, rings, counters and errors cleared by rst_n
# =============================================================================


@pyuvm.test()
class ResetClearsState(NfmBaseTest):
    """The block is set up with rules, settings, ring traffic, interrupts and an error, then
    reset by rst_n alone. Every register reads its reset value, and once the exact table
    clear has ended the frames that matched the old rules take the reset default action."""

    async def body(self):
        env = self.env
        whole = delivery_action(m.ACT_WHOLE, DEFAULT_RING).word()
        await env.configure(commit={m.REG_KEY_CTRL: 3, m.REG_MAX_FRAME: 9000, m.REG_CUCKOO_DEPTH: 3,
                                    m.REG_DEFAULT_ACTION_LO: whole, m.REG_SCAN_INTERVAL: 9,
                                    m.REG_INACTIVE_TIMEOUT_HI: 7})
        exact_flow = Flow(0, 1900, kind=0)
        wild_flow = Flow(1, 1901, kind=1)
        await env.add_exact(m.replace(exact_flow.key(), rx_port=0, vlan_id=0),
                            delivery_action(m.ACT_TRIM, 2, 40))
        await env.commands.run(m.wild_command(m.OP_WILD_ADD, 0, 7, key=wild_flow.key(),
                                              action=delivery_action(m.ACT_WHOLE, 6),
                                              src_prefix=32, dst_prefix=32, enables=0x0F))

        # Traffic over both rules, a long frame, and one host write error
        failing = {"left": 1}

        def host_error(awid, address):
            if awid == 6 and failing["left"]:
                failing["left"] -= 1
                return True
            return False

        env.host.write_if.error = host_error
        frames = [flow.sent(length) for flow in (exact_flow, wild_flow) for length in (60, 100, 300)]
        frames.append(Flow(0, 1902, kind=1).sent(LONG_FRAME))
        await env.send_both(frames)
        env.host.write_if.error = None
        before = await env.csr.read(m.REG_ERR_STATUS)
        irq_before = int(env.dut.irq.value)
        env.check(before & 4 and irq_before & (1 << 2 | 1 << 6 | 1 << DEFAULT_RING),
                  f"set-up left ERR_STATUS {before:#x} and irq {irq_before:#x}")

        # rst_n alone with the block idle
        await env.quiet_registers()
        await env.reset_block()
        await env.wait_initialized()
        await ClockCycles(env.dut.clk, 4)
        env.check(int(env.dut.irq.value) == 0, f"irq {int(env.dut.irq.value):#x} after the reset")
        wrong = []
        for offset, expected in reset_values().items():
            seen = await env.csr.read(offset)
            if seen != expected:
                wrong.append(f"{offset:#06x} reads {seen:#x}, reset value {expected:#x}")
        counters = await env.csr.counters()
        wrong += [f"counter {index} is {value}" for index, value in enumerate(counters) if value]
        env.check(not wrong, "registers after rst_n:\n  " + "\n  ".join(wrong[:12]))

        # The old rules are gone once the exact table clear has ended, and the reset settings hold
        await env.configure()
        await env.fence(20000)
        after = [flow.sent(length) for flow in (exact_flow, wild_flow) for length in (60, 100, 300)]
        after.append(Flow(0, 1902, kind=1).sent(LONG_FRAME))
        await env.send_both(after)
        for frame in after[:-1]:
            env.check(frame.result.fate == "rule_drop" and frame.result.match_source == m.MATCH_DEFAULT,
                      f"port {frame.port}: frame ended {frame.result.fate} after the reset")
        env.check(after[-1].result.fate == "error", f"{LONG_FRAME}-byte frame ended {after[-1].result.fate}")
        counters = await env.finish()
        report(env, [f"rst_n clears state: {len(reset_values())} registers and 64 counters read, "
                     f"RULE_DROP {counters[m.CNT_RULE_DROP]}, ERR_OVERSIZE {counters[m.CNT_ERR_OVERSIZE]}"])

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import cocotb_tests, run_module

    @pytest.mark.parametrize("testcase", cocotb_tests("test_nfm_reset_state"))
    def test_nfm_reset_state(testcase):
        run_module("test_nfm_reset_state", testcase=testcase)
