# =============================================================================
# test_nfm_csr.py : register block tests against the register header
# =============================================================================

import math
import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

REPO = Path(__file__).resolve().parents[3]
HEADER = REPO / "include" / "nfm_regs.h"
PACKAGE = REPO / "rtl" / "nfm_pkg.sv"

PERIOD_NS = 2
LONG = os.environ.get("NFM_LONG", "0") == "1"
SEED = 20261220

RINGS = 17
COUNTERS = 64
SOURCES = ["rx", "exact", "cmd", "rcache", "out"]


# =============================================================================
# Register header
# =============================================================================

def parse_header(path=HEADER):
    """Object-like NFM_ macros of the header with their integer values."""
    values = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+(NFM_\w+)\s+(.+?)\s*(/\*.*)?$", line)
        if not match or "(" in match.group(1) or line.split()[1].endswith("("):
            continue
        if re.match(r"#define\s+NFM_\w+\(", line):
            continue
        text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)(ull|u)\b", r"\1", match.group(2))
        values[match.group(1)] = eval(text, {"__builtins__": {}}, dict(values))
    return values


H = parse_header()

BLOCK_NAMES = {"RING_BASE", "RING_STRIDE", "COUNTER_BASE", "COUNTER_STRIDE", "ACTIVE_OFFSET"}

# Access type of each register, from the register map of the specification
CONTROL_ACCESS = {
    "ID": "RO", "VERSION": "RO", "STATUS": "RO", "COMMIT": "WO",
    "IRQ_STATUS": "W1C", "IRQ_ENABLE": "RW", "ERR_STATUS": "W1C", "ERR_ENABLE": "RW",
}
SETTING_NAMES = [
    "MAX_FRAME", "KEY_CTRL", "DEFAULT_ACTION_LO", "DEFAULT_ACTION_HI", "CUCKOO_DEPTH",
    "DRAM_BASE_LO", "DRAM_BASE_HI", "SCAN_FIRST", "SCAN_COUNT", "SCAN_INTERVAL", "SCAN_CTRL",
    "INACTIVE_TIMEOUT_LO", "INACTIVE_TIMEOUT_HI", "ACTIVE_TIMEOUT_LO", "ACTIVE_TIMEOUT_HI",
]
CMD_ACCESS = {
    "CMD_BASE_LO": "RW", "CMD_BASE_HI": "RW", "CMD_SIZE": "RW", "CMD_HEAD": "RO",
    "CMD_TAIL": "RW", "CMD_CTRL": "RW",
}
RING_ACCESS = {
    "RING_BASE_LO": "RW", "RING_BASE_HI": "RW", "RING_SIZE": "RW", "RING_HEAD": "RW",
    "RING_TAIL": "RO", "RING_CTRL": "RW",
}


def field_mask(name):
    """Union of the field masks NFM_<name>_<field>_MASK."""
    mask = 0
    for key, value in H.items():
        if key.startswith(f"NFM_{name}_") and key.endswith("_MASK"):
            mask |= value
    return mask


class Register:
    def __init__(self, name, offset, access, reset, mask, live=None):
        self.name = name
        self.offset = offset
        self.access = access
        self.reset = reset
        self.mask = mask
        self.live = live

    def __repr__(self):
        return f"{self.name}@{self.offset:#06x}"


def register_map():
    """Every register of the block from the header and the access table."""
    registers = []
    for name, access in CONTROL_ACCESS.items():
        registers.append(Register(name, H[f"NFM_REG_{name}"], access, H[f"NFM_{name}_RESET"],
                                  field_mask(name)))
    for name in SETTING_NAMES:
        offset = H[f"NFM_REG_{name}"]
        reset = H[f"NFM_{name}_RESET"]
        registers.append(Register(name, offset, "RW", reset, field_mask(name)))
        registers.append(Register(f"ACTIVE_{name}", offset + H["NFM_REG_ACTIVE_OFFSET"], "RO",
                                  reset, 0, live=("active", name)))
    for name, access in CMD_ACCESS.items():
        registers.append(Register(name, H[f"NFM_REG_{name}"], access, H[f"NFM_{name}_RESET"],
                                  field_mask(name), live=("cmd_head",) if access == "RO" else None))
    for ring in range(RINGS):
        for name, access in RING_ACCESS.items():
            offset = H["NFM_REG_RING_BASE"] + H["NFM_REG_RING_STRIDE"] * ring + H[f"NFM_{name}"]
            registers.append(Register(f"{name}[{ring}]", offset, access, H[f"NFM_{name}_RESET"],
                                      field_mask(name),
                                      live=("ring_tail", ring) if access == "RO" else None))
    for index in range(COUNTERS):
        base = H["NFM_REG_COUNTER_BASE"] + H["NFM_REG_COUNTER_STRIDE"] * index
        registers.append(Register(f"COUNTER_LO[{index}]", base, "RO", 0, 0, live=("lo", index)))
        registers.append(Register(f"COUNTER_HI[{index}]", base + 4, "RO", 0, 0, live=("hi", index)))
    return registers


REGISTERS = register_map()
BY_OFFSET = {reg.offset: reg for reg in REGISTERS}


# =============================================================================
# Package layout
# =============================================================================

def package_constants(text):
    env = {"clog2": lambda x: max(0, math.ceil(math.log2(x)))}
    for name, expr in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        if "$bits" in expr:
            continue
        env[name] = eval(expr.replace("$clog2", "clog2").replace("/", "//"), {}, env)
    return env


def package_struct(name, text=None):
    """Fields of a packed struct as (name, lsb, width), MSB field first in the source."""
    text = text or PACKAGE.read_text()
    env = package_constants(text)
    enums = {e: int(w) + 1 for w, e in
             re.findall(r"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{[^}]*\}\s*(\w+);", text)}
    body = re.search(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*" + name + ";", text).group(1)
    fields = []
    for line in body.splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        match = re.match(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+);", line)
        kind, dims, field = match.groups()
        width = enums.get(kind, 1)
        for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", dims):
            width *= eval(high, {}, env) - eval(low, {}, env) + 1
        fields.append((field, width))
    total = sum(w for _, w in fields)
    layout = {}
    position = total
    for field, width in fields:
        position -= width
        layout[field] = (position, width)
    return layout, total


SETTINGS_LAYOUT, SETTINGS_W = package_struct("settings_t")
RING_LAYOUT, RING_W = package_struct("ring_config_t")
CMD_RING_LAYOUT, CMD_RING_W = package_struct("cmd_ring_config_t")


def unpack(value, layout):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}


# =============================================================================
# Reference model of the settings registers
# =============================================================================

def settings_from_words(words):
    """settings_t fields from shadow register values, as the register map defines them."""
    depth = words["CUCKOO_DEPTH"] & 0xF
    return {
        "max_frame": words["MAX_FRAME"] & H["NFM_MAX_FRAME_BYTES_MASK"],
        "key_ignore_port": (words["KEY_CTRL"] >> H["NFM_KEY_CTRL_IGNORE_PORT_SHIFT"]) & 1,
        "key_ignore_vlan": (words["KEY_CTRL"] >> H["NFM_KEY_CTRL_IGNORE_VLAN_SHIFT"]) & 1,
        "default_action": (words["DEFAULT_ACTION_HI"] << 32) | words["DEFAULT_ACTION_LO"],
        "cuckoo_depth": min(max(depth, H["NFM_CUCKOO_DEPTH_MIN"]), H["NFM_CUCKOO_DEPTH_MAX"]),
        "dram_base": (words["DRAM_BASE_HI"] << 32) | (words["DRAM_BASE_LO"] & ~0x3F),
        "scan_first": words["SCAN_FIRST"],
        "scan_count": words["SCAN_COUNT"],
        "scan_interval": words["SCAN_INTERVAL"],
        "scan_enable": words["SCAN_CTRL"] & 1,
        "inactive_timeout": (words["INACTIVE_TIMEOUT_HI"] << 32) | words["INACTIVE_TIMEOUT_LO"],
        "active_timeout": (words["ACTIVE_TIMEOUT_HI"] << 32) | words["ACTIVE_TIMEOUT_LO"],
    }


def words_from_settings(settings):
    """Register view of committed settings (the active copy)."""
    return {
        "MAX_FRAME": settings["max_frame"],
        "KEY_CTRL": settings["key_ignore_port"] | (settings["key_ignore_vlan"] << 1),
        "DEFAULT_ACTION_LO": settings["default_action"] & 0xFFFFFFFF,
        "DEFAULT_ACTION_HI": settings["default_action"] >> 32,
        "CUCKOO_DEPTH": settings["cuckoo_depth"],
        "DRAM_BASE_LO": settings["dram_base"] & 0xFFFFFFFF,
        "DRAM_BASE_HI": settings["dram_base"] >> 32,
        "SCAN_FIRST": settings["scan_first"],
        "SCAN_COUNT": settings["scan_count"],
        "SCAN_INTERVAL": settings["scan_interval"],
        "SCAN_CTRL": settings["scan_enable"],
        "INACTIVE_TIMEOUT_LO": settings["inactive_timeout"] & 0xFFFFFFFF,
        "INACTIVE_TIMEOUT_HI": settings["inactive_timeout"] >> 32,
        "ACTIVE_TIMEOUT_LO": settings["active_timeout"] & 0xFFFFFFFF,
        "ACTIVE_TIMEOUT_HI": settings["active_timeout"] >> 32,
    }


RESET_WORDS = {name: H[f"NFM_{name}_RESET"] for name in SETTING_NAMES}


class RegisterModel:
    """Expected value of every register, updated by the accesses the test makes."""

    def __init__(self):
        self.value = {reg.offset: reg.reset for reg in REGISTERS}
        self.active = dict(RESET_WORDS)
        self.ring_tail = [0] * RINGS
        self.cmd_head = 0
        self.status = 0
        self.counters = [0] * COUNTERS

    def write(self, offset, data, strobe=0xF):
        reg = BY_OFFSET.get(offset & ~3)
        if reg is None or reg.access != "RW":
            return
        enable = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1) & reg.mask
        self.value[reg.offset] = (self.value[reg.offset] & ~enable) | (data & enable)

    def read(self, offset):
        reg = BY_OFFSET.get(offset & ~3)
        if reg is None or reg.access == "WO":
            return 0
        if reg.name == "STATUS":
            return self.status
        if reg.live is None:
            return self.value[reg.offset]
        kind = reg.live[0]
        if kind == "active":
            return self.active[reg.live[1]]
        if kind == "ring_tail":
            return self.ring_tail[reg.live[1]]
        if kind == "cmd_head":
            return self.cmd_head
        if kind == "lo":
            return self.counters[reg.live[1]] & 0xFFFFFFFF
        return self.counters[reg.live[1]] >> 32

    def shadow_words(self):
        return {name: self.value[H[f"NFM_REG_{name}"]] for name in SETTING_NAMES}


# =============================================================================
# Testbench
# =============================================================================

def pause_generator(rng, probability):
    while True:
        yield rng.random() < probability


class Env:
    def __init__(self, dut, seed=SEED):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.master = None
        self.requests = 0

    async def start(self, ready_units=1):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        cocotb.start_soon(self._count_cycles())
        for name in ["s_csr_awvalid", "s_csr_wvalid", "s_csr_arvalid", "s_csr_bready",
                     "s_csr_rready", "s_csr_awaddr", "s_csr_araddr", "s_csr_wdata",
                     "s_csr_wstrb", "s_csr_awprot", "s_csr_arprot",
                     "rx_csr_commit_inserted", "exact_csr_commit_done", "out_csr_ring_tail",
                     "out_csr_ring_irq", "cmd_csr_head", "rcache_csr_dram_read_error",
                     "rcache_csr_dram_write_error", "out_csr_host_write_error",
                     "cmd_csr_read_error", "rcache_csr_flush_busy"]:
            getattr(dut, name).value = 0
        for source in SOURCES:
            getattr(dut, f"{source}_csr_counter_inc").value = 0
        dut.units_csr_ready.value = ready_units
        await self.reset()

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def attach_master(self, pause=0.0):
        bus = AxiLiteBus.from_prefix(self.dut, "s_csr")
        self.master = AxiLiteMaster(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
        if pause:
            for channel in [self.master.write_if.aw_channel, self.master.write_if.w_channel,
                            self.master.write_if.b_channel, self.master.read_if.ar_channel,
                            self.master.read_if.r_channel]:
                channel.set_pause_generator(pause_generator(random.Random(self.rng.random()),
                                                            pause))
        return self.master

    async def read(self, offset):
        resp = await self.master.read(offset, 4)
        assert resp.resp == AxiResp.OKAY, f"read {offset:#06x}: response {resp.resp}"
        return int.from_bytes(resp.data, "little")

    async def write(self, offset, value, strobe=0xF):
        if strobe == 0xF:
            resp = await self.master.write(offset, (value & 0xFFFFFFFF).to_bytes(4, "little"))
            assert resp.resp == AxiResp.OKAY, f"write {offset:#06x}: response {resp.resp}"
            return
        # Contiguous byte lanes only, as AxiLiteMaster derives strobes from address and length
        lanes = [b for b in range(4) if strobe >> b & 1]
        first, last = lanes[0], lanes[-1]
        data = ((value >> (8 * first)) & ((1 << (8 * (last - first + 1))) - 1))
        resp = await self.master.write(offset + first,
                                       data.to_bytes(last - first + 1, "little"))
        assert resp.resp == AxiResp.OKAY

    async def pulse(self, signal, value=1):
        await FallingEdge(self.dut.clk)
        signal.value = value
        await FallingEdge(self.dut.clk)
        signal.value = 0


async def run_with_watchdog(coro, cycles):
    """Fails the test when the body runs past the cycle budget."""
    await with_timeout(coro, cycles * PERIOD_NS, "ns")


def settings_port(dut, name):
    return unpack(int(getattr(dut, name).value), SETTINGS_LAYOUT)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_reset_values(dut):
    """ID, VERSION and every register's reset value; STATUS.ready follows the units."""
    env = Env(dut)
    await env.start(ready_units=0)
    env.attach_master()
    model = RegisterModel()

    async def body():
        assert await env.read(H["NFM_REG_ID"]) == H["NFM_ID_RESET"] == 0x4E464D55
        assert await env.read(H["NFM_REG_VERSION"]) == H["NFM_VERSION_RESET"]
        for reg in REGISTERS:
            got = await env.read(reg.offset)
            assert got == model.read(reg.offset), f"{reg}: {got:#x} after reset"
        assert settings_port(dut, "csr_settings_snapshot") == settings_from_words(RESET_WORDS)
        assert settings_port(dut, "csr_settings_inserted") == settings_from_words(RESET_WORDS)
        assert settings_port(dut, "csr_settings_active") == settings_from_words(RESET_WORDS)
        assert int(dut.irq.value) == 0
        dut.units_csr_ready.value = 1
        await ClockCycles(dut.clk, 2)
        assert await env.read(H["NFM_REG_STATUS"]) == H["NFM_STATUS_READY_MASK"]
        dut.rcache_csr_flush_busy.value = 1
        await ClockCycles(dut.clk, 2)
        assert await env.read(H["NFM_REG_STATUS"]) == \
            H["NFM_STATUS_READY_MASK"] | H["NFM_STATUS_FLUSH_BUSY_MASK"]
        dut.rcache_csr_flush_busy.value = 0
        await ClockCycles(dut.clk, 2)
        assert await env.read(H["NFM_REG_STATUS"]) == H["NFM_STATUS_READY_MASK"]

    await run_with_watchdog(body(), 50_000)


@cocotb.test()
async def test_walking_patterns(dut):
    """Walking one and zero on every register: RW bits hold, RO and reserved bits do not."""
    env = Env(dut, SEED + 1)
    await env.start()
    env.attach_master()
    model = RegisterModel()
    model.status = H["NFM_STATUS_READY_MASK"]
    patterns = [1 << b for b in range(32)] + [~(1 << b) & 0xFFFFFFFF for b in range(32)]
    if not LONG:
        patterns = patterns[::3] + [0xFFFFFFFF, 0]
    targets = [reg for reg in REGISTERS
               if reg.access in ("RW", "RO") and not reg.name.startswith("COUNTER")]

    async def body():
        for reg in targets:
            for pattern in patterns:
                await env.write(reg.offset, pattern)
                model.write(reg.offset, pattern)
                got = await env.read(reg.offset)
                assert got == model.read(reg.offset), \
                    f"{reg} after writing {pattern:#010x}: read {got:#010x}"
            if reg.access == "RW":
                assert model.read(reg.offset) & ~reg.mask == reg.reset & ~reg.mask
        # Every other register kept its value through the walks
        for reg in REGISTERS:
            if reg.access != "WO" and not reg.name.startswith("COUNTER"):
                assert await env.read(reg.offset) == model.read(reg.offset), f"{reg} disturbed"

    await run_with_watchdog(body(), 400_000 if LONG else 200_000)


@cocotb.test()
async def test_byte_strobes(dut):
    """Partial writes change only the strobed byte lanes."""
    env = Env(dut, SEED + 2)
    await env.start()
    env.attach_master()
    model = RegisterModel()

    async def body():
        targets = [reg for reg in REGISTERS if reg.access == "RW"]
        for reg in env.rng.sample(targets, 20):
            await env.write(reg.offset, 0xFFFFFFFF)
            model.write(reg.offset, 0xFFFFFFFF)
            for strobe in [0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0xE]:
                data = env.rng.getrandbits(32)
                await env.write(reg.offset, data, strobe)
                model.write(reg.offset, data, strobe)
                got = await env.read(reg.offset)
                assert got == model.read(reg.offset), f"{reg} strobe {strobe:#x}: {got:#x}"

    await run_with_watchdog(body(), 100_000)


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped addresses read 0 with OKAY and ignore writes."""
    env = Env(dut, SEED + 3)
    await env.start()
    env.attach_master()
    model = RegisterModel()
    model.status = H["NFM_STATUS_READY_MASK"]
    holes = [0x0020, 0x00FC, 0x011C, 0x021C, 0x0140, 0x0240, 0x0300, 0x0418, 0x041C,
             0x07FC, 0x0818, 0x081C, 0x0A18, 0x0A20, 0x0A40, 0x0FFC, 0x1200, 0x2000,
             0x8000, 0xFFFC]
    holes += [a & ~3 for a in (env.rng.getrandbits(16) for _ in range(200))
              if (a & ~3) not in BY_OFFSET]

    async def body():
        for offset in holes:
            assert offset not in BY_OFFSET
            await env.write(offset, 0xFFFFFFFF)
            assert await env.read(offset) == 0, f"{offset:#06x} reads non-zero"
        for reg in REGISTERS:
            if reg.access != "WO" and not reg.name.startswith("COUNTER"):
                assert await env.read(reg.offset) == model.read(reg.offset), f"{reg} disturbed"

    await run_with_watchdog(body(), 100_000)


@cocotb.test()
async def test_w1c_and_irq(dut):
    """IRQ_STATUS and ERR_STATUS set by pulses, cleared by writing 1; irq = status & enable."""
    env = Env(dut, SEED + 4)
    await env.start()
    env.attach_master()
    irq_status = 0
    err_status = 0
    irq_enable = 0
    err_enable = 0
    errors = [dut.rcache_csr_dram_read_error, dut.rcache_csr_dram_write_error,
              dut.out_csr_host_write_error, dut.cmd_csr_read_error]
    error_bits = [H["NFM_ERR_STATUS_DRAM_READ_MASK"], H["NFM_ERR_STATUS_DRAM_WRITE_MASK"],
                  H["NFM_ERR_STATUS_HOST_WRITE_MASK"], H["NFM_ERR_STATUS_HOST_READ_MASK"]]

    def expected_irq():
        value = irq_status & irq_enable
        if err_status & err_enable:
            value |= H["NFM_IRQ_COMPLETION"]
        return value

    def expected_irq_status():
        value = irq_status
        if err_status & err_enable:
            value |= H["NFM_IRQ_COMPLETION"]
        return value

    async def check():
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == expected_irq(), \
            f"irq {int(dut.irq.value):#x} expected {expected_irq():#x}"
        assert await env.read(H["NFM_REG_IRQ_STATUS"]) == expected_irq_status()
        assert await env.read(H["NFM_REG_ERR_STATUS"]) == err_status

    async def body():
        nonlocal irq_status, err_status, irq_enable, err_enable
        for _ in range(40):
            choice = env.rng.randrange(6)
            if choice == 0:
                bits = env.rng.getrandbits(RINGS)
                await env.pulse(dut.out_csr_ring_irq, bits)
                irq_status |= bits
            elif choice == 1:
                index = env.rng.randrange(4)
                await env.pulse(errors[index])
                err_status |= error_bits[index]
            elif choice == 2:
                bits = env.rng.getrandbits(32)
                await env.write(H["NFM_REG_IRQ_STATUS"], bits)
                irq_status &= ~bits
            elif choice == 3:
                bits = env.rng.getrandbits(32)
                await env.write(H["NFM_REG_ERR_STATUS"], bits)
                err_status &= ~bits
            elif choice == 4:
                irq_enable = env.rng.getrandbits(32) & H["NFM_IRQ_ENABLE_RING_MASK"]
                await env.write(H["NFM_REG_IRQ_ENABLE"], irq_enable)
            else:
                err_enable = env.rng.getrandbits(4)
                await env.write(H["NFM_REG_ERR_ENABLE"], err_enable)
            await check()

        # A pulse in the cycle of the clear keeps the bit set
        await env.write(H["NFM_REG_IRQ_STATUS"], 0x1FFFF)
        await env.write(H["NFM_REG_ERR_STATUS"], 0xF)
        irq_status = 0
        err_status = 0
        dut.out_csr_ring_irq.value = 0x00005
        dut.rcache_csr_dram_write_error.value = 1
        await env.write(H["NFM_REG_IRQ_STATUS"], 0x1FFFF)
        await env.write(H["NFM_REG_ERR_STATUS"], 0xF)
        dut.out_csr_ring_irq.value = 0
        dut.rcache_csr_dram_write_error.value = 0
        irq_status = 0x00005
        err_status = H["NFM_ERR_STATUS_DRAM_WRITE_MASK"]
        await check()

    await run_with_watchdog(body(), 100_000)


class CounterDriver:
    """Drives random increments and keeps the reference count per counter and cycle."""

    def __init__(self, env, density):
        self.env = env
        self.density = density
        self.totals = [0] * COUNTERS
        self.history = []
        self.running = True
        self.focus = list(range(COUNTERS))

    async def run(self):
        dut = self.env.dut
        rng = random.Random(self.env.rng.random())
        while True:
            await FallingEdge(dut.clk)
            values = {}
            for source in SOURCES:
                bits = 0
                if self.running:
                    for index in self.focus:
                        if rng.random() < self.density:
                            bits |= 1 << index
                            self.totals[index] += 1
                values[source] = bits
            for source in SOURCES:
                getattr(dut, f"{source}_csr_counter_inc").value = values[source]
            self.history.append((self.env.cycle, list(self.totals)))

    def totals_at(self, cycle):
        for when, totals in reversed(self.history):
            if when <= cycle:
                return totals
        return [0] * COUNTERS


async def read_counter(env, index):
    low = await env.read(H["NFM_REG_COUNTER_BASE"] + H["NFM_REG_COUNTER_STRIDE"] * index)
    high = await env.read(H["NFM_REG_COUNTER_BASE"] + H["NFM_REG_COUNTER_STRIDE"] * index + 4)
    return (high << 32) | low


def preload(dut, index, low, high):
    """Sets one counter through its state so that carries happen within the test."""
    lows = int(dut.counters_i.counters_low_q.value)
    highs = int(dut.counters_i.counters_high_q.value)
    lows = (lows & ~(0xFFFFFFFF << (32 * index))) | (low << (32 * index))
    highs = (highs & ~(0xFFFFFFFF << (32 * index))) | (high << (32 * index))
    dut.counters_i.counters_low_q.value = lows
    dut.counters_i.counters_high_q.value = highs


async def counter_bench(dut, seed):
    """Bench with a pausing master and an idle counter driver already running."""
    env = Env(dut, seed)
    await env.start()
    env.attach_master(pause=0.2)
    driver = CounterDriver(env, density=0.3)
    driver.running = False
    cocotb.start_soon(driver.run())
    await ClockCycles(dut.clk, 4)
    return env, driver


# test_counters preloads the counter flops to reach the carries, so it runs on
# the RTL only. test_nfm_csr_ports.py holds the counter test for a netlist.

@cocotb.test()
async def test_counters(dut):
    """Summed increments from all sources, carries, and the high-word latch (RTL only)."""
    env, driver = await counter_bench(dut, SEED + 5)

    async def body():
        # Counters near a carry of the low half
        base = {}
        for index in range(0, COUNTERS, 4):
            base[index] = ((index + 1) << 32) | (0xFFFFFFFF - 8 * index)
            await FallingEdge(dut.clk)
            preload(dut, index, base[index] & 0xFFFFFFFF, base[index] >> 32)
        await ClockCycles(dut.clk, 2)

        # Reads in traffic fall between the counts before and after the read
        driver.running = True
        for _ in range(300 if LONG else 80):
            index = env.rng.randrange(COUNTERS)
            start = env.cycle
            value = await read_counter(env, index)
            end = env.cycle
            low_bound = driver.totals_at(start - 4)[index] + base.get(index, 0)
            high_bound = driver.totals_at(end)[index] + base.get(index, 0)
            assert low_bound <= value <= high_bound, \
                f"counter {index}: {value:#x} outside [{low_bound:#x}, {high_bound:#x}]"

        # Exact values once quiet
        driver.running = False
        await ClockCycles(dut.clk, 5)
        for index in range(COUNTERS):
            expected = driver.totals[index] + base.get(index, 0)
            got = await read_counter(env, index)
            assert got == expected, f"counter {index}: {got:#x} expected {expected:#x}"
        crossed = [i for i in base if (driver.totals[i] + base[i]) >> 32 != base[i] >> 32]
        assert len(crossed) > 4, "too few counters crossed a carry"

        # The latch holds the high half across a carry until the next low read
        index = 8
        preload(dut, index, 0xFFFFFFFD, 0x55)
        total = (0x55 << 32) | 0xFFFFFFFD
        await ClockCycles(dut.clk, 2)
        low = await env.read(H["NFM_REG_COUNTER_BASE"] + H["NFM_REG_COUNTER_STRIDE"] * index)
        assert low == 0xFFFFFFFD
        driver.focus = [index]
        start_total = driver.totals[index]
        driver.running = True
        while driver.totals[index] - start_total < 10:
            await RisingEdge(dut.clk)
        driver.running = False
        await ClockCycles(dut.clk, 5)
        total += driver.totals[index] - start_total
        assert total >> 32 == 0x56, "test did not cross a carry"
        high_offset = H["NFM_REG_COUNTER_BASE"] + H["NFM_REG_COUNTER_STRIDE"] * index + 4
        assert await env.read(high_offset) == 0x55, "high half not latched"
        assert await env.read(high_offset) == 0x55, "latch lost on a second high read"
        assert await read_counter(env, index) == total

    await run_with_watchdog(body(), 200_000)


class CommitResponder:
    """Plays nfm_rx and nfm_exact: inserts the marker and reports it done after delays."""

    def __init__(self, env, insert_delay=3, done_delay=12):
        self.env = env
        self.insert_delay = insert_delay
        self.done_delay = done_delay
        self.requests = []
        self.hold = False

    async def _wait(self, cycles, honor_hold):
        """False when reset hits during the wait, as nfm_rx and nfm_exact reset too."""
        dut = self.env.dut
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                return False
        while honor_hold and self.hold:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                return False
        return True

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.csr_rx_commit_request.value) and int(dut.rst_n.value):
                self.requests.append(self.env.cycle)
                if not await self._wait(self.insert_delay, honor_hold=False):
                    continue
                await self.env.pulse(dut.rx_csr_commit_inserted)
                if not await self._wait(self.done_delay, honor_hold=True):
                    continue
                await self.env.pulse(dut.exact_csr_commit_done)


@cocotb.test()
async def test_commit(dut):
    """Shadow to snapshot at COMMIT, marker insertion, active copy at done, held commit."""
    env = Env(dut, SEED + 6)
    await env.start()
    env.attach_master()
    model = RegisterModel()
    responder = CommitResponder(env)
    cocotb.start_soon(responder.run())
    pending_mask = H["NFM_STATUS_COMMIT_PENDING_MASK"]

    async def write_settings(rng):
        for name in SETTING_NAMES:
            value = rng.getrandbits(32)
            if name == "CUCKOO_DEPTH":
                value = rng.choice([0, 3, 8, 9, 15])
            await env.write(H[f"NFM_REG_{name}"], value)
            model.write(H[f"NFM_REG_{name}"], value)

    async def check_active(expected_words):
        for name in SETTING_NAMES:
            offset = H[f"NFM_REG_{name}"] + H["NFM_REG_ACTIVE_OFFSET"]
            got = await env.read(offset)
            assert got == expected_words[name], \
                f"active {name}: {got:#x} expected {expected_words[name]:#x}"

    async def body():
        reset_settings = settings_from_words(RESET_WORDS)

        # Shadow writes change nothing until COMMIT
        await write_settings(env.rng)
        first = settings_from_words(model.shadow_words())
        for name in SETTING_NAMES:
            assert await env.read(H[f"NFM_REG_{name}"]) == model.shadow_words()[name]
        assert settings_port(dut, "csr_settings_snapshot") == reset_settings
        await check_active(RESET_WORDS)

        # A COMMIT write with bit 0 clear is no commit
        await env.write(H["NFM_REG_COMMIT"], 0xFFFFFFFE)
        await ClockCycles(dut.clk, 4)
        assert not responder.requests
        assert await env.read(H["NFM_REG_COMMIT"]) == 0

        # Commit: snapshot at once, inserted copy at the marker, active copy at done
        responder.hold = True
        await env.write(H["NFM_REG_COMMIT"], H["NFM_COMMIT_GO_MASK"])
        await ClockCycles(dut.clk, 2)
        assert len(responder.requests) == 1
        assert settings_port(dut, "csr_settings_snapshot") == first
        assert await env.read(H["NFM_REG_STATUS"]) & pending_mask
        await ClockCycles(dut.clk, responder.insert_delay + 4)
        assert settings_port(dut, "csr_settings_inserted") == first
        assert settings_port(dut, "csr_settings_active") == reset_settings
        await check_active(RESET_WORDS)

        # A second COMMIT while pending is held, and copies the shadow when issued
        await write_settings(env.rng)
        second = settings_from_words(model.shadow_words())
        await env.write(H["NFM_REG_COMMIT"], 1)
        await env.write(H["NFM_REG_COMMIT"], 1)
        await ClockCycles(dut.clk, 30)
        assert len(responder.requests) == 1
        assert settings_port(dut, "csr_settings_snapshot") == first
        assert await env.read(H["NFM_REG_STATUS"]) & pending_mask
        responder.hold = False
        while len(responder.requests) < 2:
            await RisingEdge(dut.clk)
        responder.hold = True
        assert settings_port(dut, "csr_settings_active") == first
        await ReadOnly()
        assert settings_port(dut, "csr_settings_snapshot") == second
        await RisingEdge(dut.clk)
        await check_active(words_from_settings(first))
        assert await env.read(H["NFM_REG_STATUS"]) & pending_mask
        responder.hold = False
        await ClockCycles(dut.clk, responder.insert_delay + responder.done_delay + 10)
        assert len(responder.requests) == 2, "collapsed COMMIT writes issued twice"
        assert not await env.read(H["NFM_REG_STATUS"]) & pending_mask
        await check_active(words_from_settings(second))
        assert settings_port(dut, "csr_settings_active") == second
        assert settings_port(dut, "csr_settings_inserted") == second

        # The shadow keeps the raw depth, the active copy the clamped one
        for raw, used in [(0, 1), (12, 8), (5, 5)]:
            await env.write(H["NFM_REG_CUCKOO_DEPTH"], raw)
            await env.write(H["NFM_REG_COMMIT"], 1)
            await ClockCycles(dut.clk, responder.insert_delay + responder.done_delay + 10)
            assert await env.read(H["NFM_REG_CUCKOO_DEPTH"]) == raw
            assert await env.read(H["NFM_REG_ACTIVE_OFFSET"] + H["NFM_REG_CUCKOO_DEPTH"]) == used

    await run_with_watchdog(body(), 100_000)


@cocotb.test()
async def test_rings_and_command_ring(dut):
    """Ring and command-ring registers reach the config ports; tails and head read back."""
    env = Env(dut, SEED + 7)
    await env.start()
    env.attach_master(pause=0.3)
    model = RegisterModel()

    def reg_offset(ring, name):
        return H["NFM_REG_RING_BASE"] + H["NFM_REG_RING_STRIDE"] * ring + H[f"NFM_{name}"]

    async def body():
        tails = [env.rng.getrandbits(20) for _ in range(RINGS)]
        dut.out_csr_ring_tail.value = sum(t << (32 * r) for r, t in enumerate(tails))
        head = env.rng.getrandbits(16)
        dut.cmd_csr_head.value = head
        for ring in range(RINGS):
            for name in ["RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_HEAD", "RING_CTRL"]:
                value = env.rng.getrandbits(32)
                await env.write(reg_offset(ring, name), value)
                model.write(reg_offset(ring, name), value)
        for name in ["CMD_BASE_LO", "CMD_BASE_HI", "CMD_SIZE", "CMD_TAIL", "CMD_CTRL"]:
            value = env.rng.getrandbits(32)
            await env.write(H[f"NFM_REG_{name}"], value)
            model.write(H[f"NFM_REG_{name}"], value)
        await ClockCycles(dut.clk, 2)

        packed = int(dut.csr_ring_config.value)
        for ring in range(RINGS):
            got = unpack(packed >> (RING_W * ring), RING_LAYOUT)
            value = lambda name: model.value[reg_offset(ring, name)]
            assert got["base"] == (value("RING_BASE_HI") << 32) | value("RING_BASE_LO"), ring
            assert got["base"] & 0xFFF == 0
            assert got["size_log2"] == value("RING_SIZE") & H["NFM_RING_SIZE_LOG2_MASK"]
            assert got["head"] == value("RING_HEAD") & H["NFM_RING_HEAD_UNITS_MASK"]
            assert got["enable"] == value("RING_CTRL") & 1
            assert await env.read(reg_offset(ring, "RING_TAIL")) == tails[ring]
            assert await env.read(reg_offset(ring, "RING_HEAD")) == value("RING_HEAD")
        got = unpack(int(dut.csr_cmd_ring.value), CMD_RING_LAYOUT)
        value = lambda name: model.value[H[f"NFM_REG_{name}"]]
        assert got["base"] == (value("CMD_BASE_HI") << 32) | value("CMD_BASE_LO")
        assert got["base"] & 0x3F == 0
        assert got["size_log2"] == value("CMD_SIZE") & H["NFM_CMD_SIZE_LOG2_MASK"]
        assert got["tail"] == value("CMD_TAIL") & H["NFM_CMD_TAIL_INDEX_MASK"]
        assert got["enable"] == value("CMD_CTRL") & 1
        assert await env.read(H["NFM_REG_CMD_HEAD"]) == head
        await env.write(H["NFM_REG_CMD_HEAD"], 0xFFFFFFFF)
        assert await env.read(H["NFM_REG_CMD_HEAD"]) == head

    await run_with_watchdog(body(), 100_000)


@cocotb.test()
async def test_ring_restart_pulse(dut):
    """Each write of BASE_LO, BASE_HI or SIZE of a ring gives a restart pulse of one cycle on
    that ring alone. HEAD, TAIL, CTRL and command-ring writes give none."""
    env = Env(dut, SEED + 11)
    await env.start()
    env.attach_master(pause=0.3)
    restart_names = ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE")
    pulses = [0] * RINGS
    long_pulses = []

    async def watch():
        last = 0
        while True:
            await RisingEdge(dut.clk)
            packed = int(dut.csr_ring_config.value)
            now = 0
            for ring in range(RINGS):
                if unpack(packed >> (RING_W * ring), RING_LAYOUT)["restart"]:
                    now |= 1 << ring
                    pulses[ring] += 1
            if now & last:
                long_pulses.append(now & last)
            last = now

    def reg_offset(ring, name):
        return H["NFM_REG_RING_BASE"] + H["NFM_REG_RING_STRIDE"] * ring + H[f"NFM_{name}"]

    async def body():
        cocotb.start_soon(watch())
        expected = [0] * RINGS
        names = list(restart_names) + ["RING_HEAD", "RING_TAIL", "RING_CTRL"]
        for _ in range(200):
            ring = env.rng.randrange(RINGS)
            name = env.rng.choice(names)
            await env.write(reg_offset(ring, name), env.rng.getrandbits(32))
            expected[ring] += int(name in restart_names)
            if env.rng.random() < 0.2:
                command = env.rng.choice(["CMD_BASE_LO", "CMD_BASE_HI", "CMD_SIZE", "CMD_CTRL"])
                await env.write(H[f"NFM_REG_{command}"], env.rng.getrandbits(32))
            await ClockCycles(dut.clk, 2)
            assert pulses == expected, f"after {name} of ring {ring}: pulses {pulses}, expected {expected}"
        assert not long_pulses, f"restart held for more than one cycle: {long_pulses}"
        assert all(expected), "a ring got no restart write"

    await run_with_watchdog(body(), 100_000)


@cocotb.test()
async def test_random_access_backpressure(dut):
    """Random reads and writes over the whole map with stalls on all five channels."""
    env = Env(dut, SEED + 8)
    await env.start()
    env.attach_master(pause=0.4)
    model = RegisterModel()
    model.status = H["NFM_STATUS_READY_MASK"]
    candidates = [reg.offset for reg in REGISTERS if not reg.name.startswith("COUNTER")]

    async def body():
        for _ in range(3000 if LONG else 600):
            if env.rng.random() < 0.15:
                offset = env.rng.getrandbits(16) & ~3
            else:
                offset = env.rng.choice(candidates)
            if offset == H["NFM_REG_COMMIT"] or offset in (H["NFM_REG_IRQ_STATUS"],
                                                           H["NFM_REG_ERR_STATUS"]):
                continue
            if env.rng.random() < 0.5:
                value = env.rng.getrandbits(32)
                strobe = env.rng.choice([0xF, 0xF, 0x1, 0x3, 0xC, 0x8])
                await env.write(offset, value, strobe)
                model.write(offset, value, strobe)
            else:
                expected = model.read(offset)
                got = await env.read(offset)
                if expected is not None:
                    assert got == expected, f"{offset:#06x}: {got:#x} expected {expected:#x}"

    await run_with_watchdog(body(), 200_000)


async def raw_read(dut, offset, limit=50):
    """One read by hand, called between edges; valid is presented at once."""
    dut.s_csr_araddr.value = offset
    dut.s_csr_arvalid.value = 1
    dut.s_csr_rready.value = 1
    for _ in range(limit):
        await ReadOnly()
        ready = int(dut.s_csr_arready.value)
        await RisingEdge(dut.clk)
        if ready:
            break
    else:
        raise AssertionError("arready never came")
    await FallingEdge(dut.clk)
    dut.s_csr_arvalid.value = 0
    for _ in range(limit):
        await ReadOnly()
        if int(dut.s_csr_rvalid.value):
            data = int(dut.s_csr_rdata.value)
            assert int(dut.s_csr_rresp.value) == 0
            await FallingEdge(dut.clk)
            dut.s_csr_rready.value = 0
            return data
        await FallingEdge(dut.clk)
    raise AssertionError("rvalid never came")


async def raw_write(dut, offset, value, limit=50, send_data=True):
    """One write by hand, called between edges; address and data presented together."""
    dut.s_csr_awaddr.value = offset
    dut.s_csr_wdata.value = value
    dut.s_csr_wstrb.value = 0xF
    dut.s_csr_awvalid.value = 1
    dut.s_csr_wvalid.value = int(send_data)
    dut.s_csr_bready.value = 1
    aw_done = False
    w_done = not send_data
    for _ in range(limit):
        await ReadOnly()
        aw_now = int(dut.s_csr_awvalid.value) and int(dut.s_csr_awready.value)
        w_now = int(dut.s_csr_wvalid.value) and int(dut.s_csr_wready.value)
        await FallingEdge(dut.clk)
        aw_done = aw_done or bool(aw_now)
        w_done = w_done or bool(w_now)
        if aw_done:
            dut.s_csr_awvalid.value = 0
        if w_done:
            dut.s_csr_wvalid.value = 0
        if aw_done and w_done:
            break
    else:
        raise AssertionError("write address or data never accepted")
    for _ in range(limit):
        await ReadOnly()
        if int(dut.s_csr_bvalid.value):
            assert int(dut.s_csr_bresp.value) == 0
            await FallingEdge(dut.clk)
            dut.s_csr_bready.value = 0
            return
        await FallingEdge(dut.clk)
    raise AssertionError("bvalid never came")


@cocotb.test()
async def test_reset_mid_access(dut):
    """Reset during writes, reads and counting; ports closed in reset; access in cycle one."""
    env = Env(dut, SEED + 9)
    await env.start()
    env.attach_master(pause=0.3)
    driver = CounterDriver(env, density=0.2)
    cocotb.start_soon(driver.run())
    responder = CommitResponder(env)
    cocotb.start_soon(responder.run())
    model = RegisterModel()
    model.status = H["NFM_STATUS_READY_MASK"]

    async def traffic():
        targets = [reg for reg in REGISTERS if reg.access == "RW"]
        while True:
            reg = env.rng.choice(targets)
            env.master.init_write(reg.offset, env.rng.getrandbits(32).to_bytes(4, "little"))
            env.master.init_read(env.rng.choice(REGISTERS).offset, 4)
            if env.rng.random() < 0.1:
                env.master.init_write(H["NFM_REG_COMMIT"], b"\x01\x00\x00\x00")
            await ClockCycles(dut.clk, env.rng.randrange(1, 6))

    async def body():
        for round_index in range(4 if LONG else 2):
            task = cocotb.start_soon(traffic())
            await ClockCycles(dut.clk, 200 + env.rng.randrange(50))
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            task.cancel()
            driver.running = False
            for _ in range(6):
                await RisingEdge(dut.clk)
                await ReadOnly()
                for name in ["s_csr_awready", "s_csr_wready", "s_csr_arready",
                             "s_csr_bvalid", "s_csr_rvalid", "csr_rx_commit_request"]:
                    assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            await ClockCycles(dut.clk, 6)
            driver.totals = [0] * COUNTERS
            await env.master.wait()
            for reg in REGISTERS:
                if reg.access != "WO":
                    got = await env.read(reg.offset)
                    assert got == model.read(reg.offset), f"{reg}: {got:#x} after reset"
            for port in ["csr_settings_snapshot", "csr_settings_inserted",
                         "csr_settings_active"]:
                assert settings_port(dut, port) == settings_from_words(RESET_WORDS), port
            driver.running = True

    await run_with_watchdog(body(), 200_000)


@cocotb.test()
async def test_w1c_event_in_clear_cycle(dut):
    """An event sampled at the edge where a clear takes effect (bvalid rises) stays set."""
    env = Env(dut, SEED + 11)
    await env.start()
    bit = 1 << 3

    async def body():
        await FallingEdge(dut.clk)
        for pulse_cycle in range(6):
            await raw_write(dut, H["NFM_REG_IRQ_STATUS"], 0x1FFFF)
            assert await raw_read(dut, H["NFM_REG_IRQ_STATUS"]) == 0

            # Clear of bit 3 presented at falling edge 0, event in cycle pulse_cycle
            for name, value in [("s_csr_awaddr", H["NFM_REG_IRQ_STATUS"]), ("s_csr_wdata", bit),
                                ("s_csr_wstrb", 0xF), ("s_csr_awvalid", 1), ("s_csr_wvalid", 1),
                                ("s_csr_bready", 0)]:
                getattr(dut, name).value = value
            response_edge = None
            for cycle in range(12):
                dut.out_csr_ring_irq.value = bit if cycle == pulse_cycle else 0
                await ReadOnly()
                aw_now = int(dut.s_csr_awvalid.value) and int(dut.s_csr_awready.value)
                w_now = int(dut.s_csr_wvalid.value) and int(dut.s_csr_wready.value)
                if response_edge is None and int(dut.s_csr_bvalid.value):
                    response_edge = cycle
                await FallingEdge(dut.clk)
                if aw_now:
                    dut.s_csr_awvalid.value = 0
                if w_now:
                    dut.s_csr_wvalid.value = 0
            dut.out_csr_ring_irq.value = 0
            assert response_edge is not None, "no write response"
            dut.s_csr_bready.value = 1
            await FallingEdge(dut.clk)
            dut.s_csr_bready.value = 0

            # bvalid first seen in cycle response_edge rose at the edge that starts it, the
            # edge that also samples the event of cycle response_edge - 1
            kept = pulse_cycle + 1 >= response_edge
            got = await raw_read(dut, H["NFM_REG_IRQ_STATUS"])
            assert bool(got & bit) == kept, \
                f"event in cycle {pulse_cycle}, response in {response_edge}: status {got:#x}"

    await run_with_watchdog(body(), 5_000)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """Read and write presented in the first cycle after reset complete correctly."""
    env = Env(dut, SEED + 10)
    await env.start()

    async def body():
        # Read of ID presented as reset ends
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        assert await raw_read(dut, H["NFM_REG_ID"]) == H["NFM_ID_RESET"]

        # Write presented as reset ends, with data ahead of the address afterwards
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await raw_write(dut, H["NFM_REG_SCAN_INTERVAL"], 0x1234)
        assert await raw_read(dut, H["NFM_REG_SCAN_INTERVAL"]) == 0x1234
        assert await raw_read(dut, H["NFM_REG_SCAN_FIRST"]) == H["NFM_SCAN_FIRST_RESET"]

        # Write data alone first, then the address
        dut.s_csr_wdata.value = 0xABCDE
        dut.s_csr_wstrb.value = 0xF
        dut.s_csr_wvalid.value = 1
        dut.s_csr_bready.value = 0
        await ReadOnly()
        assert int(dut.s_csr_wready.value) == 1
        await FallingEdge(dut.clk)
        dut.s_csr_wvalid.value = 0
        await ClockCycles(dut.clk, 3)
        await ReadOnly()
        assert int(dut.s_csr_bvalid.value) == 0, "write response without an address"
        await FallingEdge(dut.clk)
        await raw_write(dut, H["NFM_REG_SCAN_FIRST"], 0, send_data=False)
        assert await raw_read(dut, H["NFM_REG_SCAN_FIRST"]) == 0xABCDE

    await run_with_watchdog(body(), 5_000)


# =============================================================================
# pytest entry points
# =============================================================================

# Package constants and their names in the header
PACKAGE_CONSTANTS = (
    (r"localparam\s+logic\s*\[[^\]]*\]\s+(REG_\w+)\s*=\s*16'h([0-9A-Fa-f_]+);",  "",            16),
    (r"localparam\s+logic\s*\[[^\]]*\]\s+(RING_\w+)\s*=\s*16'h([0-9A-Fa-f_]+);", "",            16),
    (r"\b(CNT_\w+)\s*=\s*(\d+)",                                                 "",            10),
    (r"\b(OP_\w+)\s*=\s*8'h([0-9A-Fa-f]+)",                                      "",            16),
    (r"\bSTATUS_(\w+)\s*=\s*8'd(\d+)",                                           "CMD_STATUS_", 10),
    (r"\bENTRY_(\w+)\s*=\s*8'd(\d+)",                                            "ENTRY_",      10),
    (r"\bEXPORT_(\w+)\s*=\s*8'd(\d+)",                                           "EXPORT_",     10),
    (r"\bACT_(\w+)\s*=\s*3'd(\d+)",                                              "ACTION_",     10),
    (r"\bINSTR_(\w+)\s*=\s*2'd(\d+)",                                            "INSTR_",      10),
)

if "COCOTB_TEST_MODULES" not in os.environ:
    sys.path.insert(0, str(REPO / "dv" / "common"))

    def test_header_matches_package():
        """Offsets, counter indices, opcodes, statuses and entry types agree with nfm_pkg."""
        text = PACKAGE.read_text()
        checked = 0
        for pattern, prefix, base in PACKAGE_CONSTANTS:
            for name, value in re.findall(pattern, text):
                assert H[f"NFM_{prefix}{name}"] == int(value.replace("_", ""), base), name
                checked += 1
        assert H["NFM_ID_RESET"] == int(re.search(r"NFM_ID\s*=\s*32'h([0-9A-F]+)", text)
                                         .group(1), 16)
        assert H["NFM_VERSION_RESET"] == int(re.search(
            r"NFM_VERSION\s*=\s*32'h([0-9A-F_]+)", text).group(1).replace("_", ""), 16)
        assert H["NFM_MAX_FRAME_RESET"] == 1518
        assert H["NFM_CUCKOO_DEPTH_RESET"] == int(re.search(
            r"CUCKOO_DEPTH_RESET\s*=\s*4'd(\d+)", text).group(1))
        assert H["NFM_SCAN_INTERVAL_RESET"] == int(re.search(
            r"SCAN_INTERVAL_RESET\s*=\s*16'd(\d+)", text).group(1))
        # Action word fields against action_from_word
        for field, high, low in re.findall(r"action\.(\w+)\s*=\s*(?:\w+'\()?word\[(\d+):(\d+)\]",
                                           text):
            name = {"kind": "KIND", "channel": "CHANNEL", "trim_len": "TRIM_LEN",
                    "instr": "INSTR", "record_index": "RECORD_INDEX"}[field]
            mask = ((1 << (int(high) - int(low) + 1)) - 1) << int(low)
            assert H[f"NFM_ACTION_{name}_MASK"] == mask, field
            assert H[f"NFM_ACTION_{name}_SHIFT"] == int(low), field
            checked += 1
        assert checked > 80
        # Every register of the map has an offset, a reset value and fields
        for reg in REGISTERS:
            if reg.access == "RW":
                assert reg.mask, f"{reg} has no writable field"

    def test_nfm_csr():
        import nfm_runner

        sources = nfm_runner.read_file_list("nfm_csr")
        sources.append(str(REPO / "rtl" / "check" / "nfm_csr_checker.sv"))
        nfm_runner.run(
            toplevel="nfm_csr",
            test_module="test_nfm_csr",
            sources=sources,
            test_dir=Path(__file__).resolve().parent,
        )
