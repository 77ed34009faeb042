# =============================================================================
# test_nfm_resets.py : rst_n and por_n under traffic at the top level
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nfm_tb as tb  # noqa: E402
from nfm_stimulus import Flow, delivery_action, m, record_action, spread_record  # noqa: E402
from nfm_tb import NfmBaseTest, report  # noqa: E402

SEED = 20261222
DELIVERY_RING = 2
EXPORT_RING = 3
IRQ_PATTERN = 0x1A5A5
LENGTHS = (60, 60, 60, 100, 300, 1000, 1000, 1518)

# =============================================================================
# Shared steps
# =============================================================================


def mixed_frames(rng, flows, count):
    """Short frames with long ones among them, so that a port is often in mid-frame."""
    return [rng.choice(flows).sent(rng.choice(LENGTHS), 0x10) for _ in range(count)]


async def quiet_register_port(env):
    """Stop the ring reader and let its last register access finish."""
    env.rings.stop()
    master = env.csr.master
    await env.wait_until(lambda: master.write_if.idle() and master.read_if.idle(), 400,
                         "register port idle", step=1)


async def both_in_frame(env, timeout=4000):
    await env.wait_until(lambda: all(env.in_frame), timeout, "both ports in mid-frame", step=1)


class FirstAccesses:
    """A command doorbell, a register write and a register read queued from the release on.
    After a reset the command ring is disabled, so its base, size and enable are written
    behind the doorbell."""

    def __init__(self, env, record):
        self.env = env
        self.record = record

    async def issue(self, after_reset=True):
        env = self.env
        commands = env.commands
        if after_reset:
            commands.size_log2 = 8
            commands.producer = 0
            commands.known_head = 0
        invalidate = m.record_command(m.OP_RECORD_INVALIDATE, 0, self.record, 1)
        self.command = await commands.submit(invalidate, doorbell=False)
        self.tasks = [cocotb.start_soon(env.csr.write(m.REG_CMD_TAIL, commands.producer)),
                      cocotb.start_soon(env.csr.write(m.REG_IRQ_ENABLE, IRQ_PATTERN))]
        self.status = cocotb.start_soon(env.csr.read(m.REG_STATUS))

    async def finish(self, after_reset=True):
        env = self.env
        for task in self.tasks:
            await task
        status = await self.status
        env.check(status & 1 == 1, f"STATUS {status:#x} in the first read after the release")
        readback = await env.csr.read(m.REG_IRQ_ENABLE)
        env.check(readback == IRQ_PATTERN & ((1 << m.RINGS) - 1),
                  f"IRQ_ENABLE reads {readback:#x} after writing {IRQ_PATTERN:#x}")
        if after_reset:
            # DRAM_BASE may change only while no record is cached, so before the fetch
            await env.commit({m.REG_DRAM_BASE_LO: tb.DRAM_BASE & 0xFFFFFFFF,
                              m.REG_DRAM_BASE_HI: tb.DRAM_BASE >> 32})
            await env.csr.write64(m.REG_CMD_BASE_LO, tb.CMD_BASE)
            await env.csr.write(m.REG_CMD_SIZE, env.commands.size_log2)
            await env.rings.configure(m.COMPLETION_RING, 12)
            await env.csr.write(m.REG_CMD_CTRL, 1)
        env.rings.start()
        # No command is fetched before the exact table clear after reset ends
        await env.commands.wait(self.command, tb.EXACT_CLEAR_CYCLES + 4000)
        env.check(self.command.completion["flags"] == m.DONE,
                  f"invalidate behind the first doorbell completed with {self.command.completion}")


def check_first_cycle(env, label):
    """Both receive ports open in one cycle within the bound, and each takes the beat it was
    offered in that cycle. The register port may wait for its valid, but it is never early."""
    ready, transfers = env.first_ready, env.first_transfer
    first = ready.get("tready0")
    env.check(first is not None and ready.get("tready1") == first,
              f"{label}: receive ports became ready in cycles {ready}")
    if first is None:
        return
    env.check(first - env.release_cycle <= tb.INIT_BOUND + 2,
              f"{label}: initialization took {first - env.release_cycle} cycles")
    for port in range(m.PORTS):
        env.check(transfers.get(f"rx{port}") == first,
                  f"{label}: port {port} took its first beat in cycle {transfers.get(f'rx{port}')}, "
                  f"ready from {first}")
    for name in ("aw", "w", "ar"):
        env.check(transfers.get(name, first) >= first,
                  f"{label}: register {name} transfer in cycle {transfers[name]}, before ready {first}")
    latency = {name: transfers[name] - first for name in ("aw", "w", "ar") if name in transfers}
    report(env, [f"{label}: ready {first - env.release_cycle} cycles after the release, "
                 f"register transfers {latency} cycles after ready"])


async def deliveries_after(env, rng, count=60):
    """Delivery traffic on both ports once software has set the block up again."""
    whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
    await env.configure(size_log2=20, commit={m.REG_DEFAULT_ACTION_LO: whole})
    senders = []
    for port in range(m.PORTS):
        flows = [Flow(port, 3000 + number, kind=1) for number in range(8)]
        frames = mixed_frames(rng, flows, count)
        senders.append(cocotb.start_soon(env.rx[port].send_paced(frames, env, rate=0.8)))
    for sender in senders:
        await sender
    await env.drain()

# =============================================================================
# 1. por_n alone in mid-frame
# =============================================================================


@pyuvm.test()
class PorAloneMidFrame(NfmBaseTest):
    """por_n alone while both ports are in mid-frame. It clears the in-frame flags and nothing
    else, so the open frames arrive whole and every counter, setting and ring goes on."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 1)
        whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
        await env.configure(size_log2=20, commit={m.REG_DEFAULT_ACTION_LO: whole})
        flows = [[Flow(port, 100 + number, kind=number % 3) for number in range(8)]
                 for port in range(m.PORTS)]

        for pulse, cycles in enumerate((6, 1, 20)):
            senders = [cocotb.start_soon(env.rx[port].send_paced(mixed_frames(rng, flows[port], 40),
                                                                 env, rate=0.9))
                       for port in range(m.PORTS)]
            await quiet_register_port(env)
            await both_in_frame(env)
            open_frames = [env.rx[port].sent[0] for port in range(m.PORTS)]
            await env.por_pulse(cycles)

            # Accesses from the release on, while the open frames finish
            accesses = FirstAccesses(env, 5000 + pulse)
            await accesses.issue(after_reset=False)
            release = env.release_cycle
            await accesses.finish(after_reset=False)
            for sender in senders:
                await sender
            await env.drain()
            for port, frame in enumerate(open_frames):
                env.check(frame.first_beat == 0 and frame.result.fate == "delivered",
                          f"pulse {pulse}: frame open on port {port} ended as {frame.result.fate} "
                          f"from beat {frame.first_beat}")
            # A receive port never waits after por_n alone
            waits = {name: env.first_transfer[name] - env.first_valid[name] for name in env.first_transfer}
            for port in range(m.PORTS):
                env.check(waits.get(f"rx{port}") == 0,
                          f"pulse {pulse}: port {port} waited {waits.get(f'rx{port}')} cycles after the release")
            env.check(env.first_valid.get("aw", release + 9) - release <= 2,
                      f"pulse {pulse}: the register write was not offered right after the release")
            env.cover(f"por.ready_low.{'yes' if any(env.por_ready_low) else 'no'}")
            report(env, [f"por_n alone for {cycles} cycles: tready low for {env.por_ready_low} cycles, "
                         f"first transfers wait {waits} cycles after their valid"])

        counters = await env.finish()
        env.check(sum(counters[m.CNT_ERR_RESET_CUT + port] for port in range(m.PORTS)) == 0,
                  "por_n alone caused a reset cut")
        env.check(counters[m.CNT_COMMANDS] == 3, f"COMMANDS {counters[m.CNT_COMMANDS]} after three pulses")

# =============================================================================
# 2. rst_n under full traffic
# =============================================================================


@pyuvm.test()
class ResetFullTraffic(NfmBaseTest):
    """rst_n while both ports run at line rate, with DRAM fills, write-backs, ring writes and
    a flush in flight. The AXI slaves are reset with the block, and afterwards DRAM holds
    what was written before the reset and takes no write that the block did not make anew."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 2)
        whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
        await env.configure(size_log2=20, commit={m.REG_DEFAULT_ACTION_LO: whole})
        await env.wait_exact_clear()

        # Record flows spread over the record range, and unmatched flows delivered whole
        record_flows = [[Flow(port, number, kind=1) for number in range(port, 512, 2)]
                        for port in range(m.PORTS)]
        records = {}
        for port in range(m.PORTS):
            for flow in record_flows[port]:
                records[flow] = spread_record(flow.number)
                action = record_action(records[flow], EXPORT_RING)
                await env.commands.submit(m.exact_command(m.OP_EXACT_ADD, 0, flow.key(), action),
                                          doorbell=len(records) % 32 == 0)
        await env.commands.doorbell()
        await env.wait_until(lambda: not env.commands.pending, 40000, "rule adds", step=64)
        delivered_flows = [[Flow(port, 2000 + number, kind=1) for number in range(16)]
                           for port in range(m.PORTS)]

        traffic = []
        for port in range(m.PORTS):
            frames = []
            for _ in range(600):
                flow = rng.choice(record_flows[port] if rng.random() < 0.6 else delivered_flows[port])
                frames.append(flow.sent(1000 if rng.random() < 0.1 else 60, 0x10))
            traffic.append(frames)
        senders = [cocotb.start_soon(env.rx[port].send_paced(traffic[port], env)) for port in range(m.PORTS)]

        # A first flush puts records in DRAM. Then a second flush starts write-backs and a long
        # export starts fills, and neither may finish before the reset.
        await ClockCycles(env.dut.clk, 600)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=20000)
        await ClockCycles(env.dut.clk, 600)
        await quiet_register_port(env)
        await env.commands.submit(m.simple_command(m.OP_CACHE_FLUSH, 0), doorbell=False)
        export = await env.commands.submit(m.record_command(m.OP_RECORD_EXPORT, 0, 0, 16384))
        await quiet_register_port(env)
        host, dram = env.host.write_if, env.dram
        await env.wait_until(lambda: (dram.read_if.pending and dram.write_if.outstanding
                                      and host.outstanding and env.cut_on_both_ports()),
                             3000, "fills, write-backs, ring writes and open frames together", step=1)
        in_flight = (len(dram.read_if.pending), dram.write_if.outstanding, host.outstanding)
        env.check(export.tag in env.commands.pending, "the export completed before the reset")
        await env.reset_block()
        # Beats taken in the cycle of the reset still land, so DRAM is read after it
        written = {index: dram.read_record(index) for index in records.values()}
        late_writes = []
        log_write = dram.write_if.on_address

        def write_after_reset(awid, address, length):
            late_writes.append((env.cycle - env.release_cycle, awid, (address - tb.DRAM_BASE) // 64))
            log_write(awid, address, length)

        dram.write_if.on_address = write_after_reset

        accesses = FirstAccesses(env, records[record_flows[0][0]])
        await accesses.issue()
        await env.wait_initialized()
        await accesses.finish()
        check_first_cycle(env, "rst_n under full traffic")
        for sender in senders:
            await sender
        await env.drain()
        env.check(not late_writes, f"DRAM writes after the reset with no dirty line (cycles after "
                                   f"the release, ID, record): {late_writes[:4]}")
        await deliveries_after(env, rng)

        # DRAM kept the records as the reset left them
        kept = [index for index, image in written.items() if image != dram.read_record(index)]
        for index in kept[:4]:
            env.fail(f"record {index} changed in DRAM after the reset\n  before {written[index].hex()}\n"
                     f"  after  {dram.read_record(index).hex()}")
        touched = sorted(index for index, image in written.items() if image != bytes(64))
        env.check(len(touched) >= 16, f"only {len(touched)} records reached DRAM before the reset")
        for index in touched[:16]:
            await env.export_records(index, 1)
        await env.commands.run(m.simple_command(m.OP_CACHE_FLUSH, 0), timeout=50000)
        env.check(len(late_writes) == 1 and late_writes[-1][2] == accesses.record,
                  f"DRAM writes after the reset for one invalidated record: {late_writes[:4]}")
        env.check(dram.read_record(accesses.record) == bytes(64), "invalidated record not zero in DRAM")
        counters = await env.finish()
        env.check(counters[m.CNT_ERR_RESET_CUT] == 1 and counters[m.CNT_ERR_RESET_CUT + 1] == 1,
                  f"ERR_RESET_CUT {counters[m.CNT_ERR_RESET_CUT:m.CNT_ERR_RESET_CUT + 2]}")
        report(env, [f"rst_n under full traffic: {in_flight[0]} fills, {in_flight[1]} write-backs and "
                     f"{in_flight[2]} ring writes in flight, {len(touched)} records in DRAM kept"])

# =============================================================================
# 3. rst_n and por_n together in mid-frame
# =============================================================================


@pyuvm.test()
class ResetWithPorMidFrame(NfmBaseTest):
    """rst_n and por_n together while both ports are in mid-frame. The flags are clear after
    the reset, so the rest of each open frame is taken as a frame of its own."""

    async def body(self):
        env = self.env
        rng = random.Random(SEED + 3)
        whole = delivery_action(m.ACT_WHOLE, DELIVERY_RING).word()
        await env.configure(commit={m.REG_DEFAULT_ACTION_LO: whole})
        flows = [[Flow(port, 200 + number, kind=1) for number in range(8)] for port in range(m.PORTS)]
        senders = [cocotb.start_soon(env.rx[port].send_paced(mixed_frames(rng, flows[port], 60),
                                                             env, rate=0.9))
                   for port in range(m.PORTS)]
        await ClockCycles(env.dut.clk, 200)
        await quiet_register_port(env)
        await both_in_frame(env)
        open_frames = [env.rx[port].sent[0] for port in range(m.PORTS)]
        await env.reset_block(por=True)

        accesses = FirstAccesses(env, 6000)
        await accesses.issue()
        await env.wait_initialized()
        await accesses.finish()
        check_first_cycle(env, "rst_n with por_n")
        for sender in senders:
            await sender
        await env.drain()
        for port, frame in enumerate(open_frames):
            env.check(frame.first_beat > 0 and not frame.cut,
                      f"port {port}: the rest of the open frame was not taken as a new frame")
            env.cover(f"reset.tail.{frame.result.fate}")
        await deliveries_after(env, rng)
        counters = await env.finish()
        env.check(sum(counters[m.CNT_ERR_RESET_CUT + port] for port in range(m.PORTS)) == 0,
                  "a reset cut was counted with the flags cleared by por_n")
        report(env, [f"rst_n with por_n: open frames resumed from beats "
                     f"{[frame.first_beat for frame in open_frames]} as "
                     f"{[frame.result.fate for frame in open_frames]}"])

# =============================================================================
# 4. The first cycle after initialization
# =============================================================================


@pyuvm.test()
class FirstCycleAccesses(NfmBaseTest):
    """A beat on each port, a register write and a register read offered before initialization
    ends are all taken in its first cycle, after rst_n alone and after rst_n with por_n."""

    async def body(self):
        env = self.env
        await env.configure()
        for por in (False, True):
            label = "rst_n with por_n" if por else "rst_n alone"
            await quiet_register_port(env)
            await env.reset_block(por=por)
            for port in range(m.PORTS):
                env.rx[port].send(Flow(port, 40 + port, kind=1).sent(60))
            accesses = FirstAccesses(env, 7000 + por)
            await accesses.issue()
            await env.wait_initialized()
            await accesses.finish()
            first = env.first_ready.get("tready0")
            for name in ("rx0", "rx1", "aw", "w", "ar"):
                env.check(env.first_transfer.get(name) == first,
                          f"{label}: {name} transfer in cycle {env.first_transfer.get(name)}, "
                          f"first cycle after initialization {first}")
            await env.configure()
            await env.finish()

@pyuvm.test()
class MasterReadyInReset(NfmBaseTest):
    """bready and rready of both AXI masters stay low in reset and initialization, at power-up,
    after rst_n alone and after rst_n with por_n."""

    master_ready_quiet = True

    async def body(self):
        env = self.env
        await env.configure()
        for por in (False, True):
            await quiet_register_port(env)
            await env.reset_block(por=por)
            await env.wait_initialized()
            await env.configure()
        await env.finish()

# =============================================================================
# pytest entry
# =============================================================================


if "COCOTB_TEST_MODULES" not in os.environ:
    from test_nfm_top import run_module

    def test_nfm_resets():
        run_module("test_nfm_resets")
