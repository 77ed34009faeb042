# =============================================================================
# gates_monitor.py : unknown output check on a netlist
# =============================================================================

import os

from cocotb.triggers import RisingEdge

from gates_ports import HANDSHAKES, port_classes


def unknown_bits(text):
    return sum(1 for bit in text if bit not in "01")


class OutputMonitor:
    """Samples the outputs at every rising clock edge after a reset release."""

    def __init__(self, dut, unit, outputs=None):
        outputs = outputs or os.environ["NFM_GATES_OUTPUTS"].split()
        control, payload = port_classes(unit, outputs)
        self.dut = dut
        self.control = [(name, getattr(dut, name)) for name in control]
        self.payload = [(name, getattr(dut, name), valid, getattr(dut, valid))
                        for name, valid in payload.items()]
        self.handshakes = [(f"{valid} and {ready}", getattr(dut, valid), getattr(dut, ready))
                           for valid, ready in HANDSHAKES.get(unit, [])]
        self.handshake_cycles = {name: 0 for name, _, _ in self.handshakes}
        self.cycles = 0
        self.releases = 0
        self.valid_cycles = {valid: 0 for _, _, valid, _ in self.payload}
        self.failures = {}

    def fail(self, name, cycle, text):
        if name not in self.failures:
            self.failures[name] = {"release": self.releases, "cycle": cycle, "cycles": 0,
                                   "bits": 0, "width": len(text), "value": text[:64]}
        failure = self.failures[name]
        failure["cycles"] += 1
        failure["bits"] = max(failure["bits"], unknown_bits(text))

    async def run(self):
        """Checks from the first edge with rst_n high after rst_n was low."""
        armed = False
        in_reset = False
        cycle = 0
        while True:
            await RisingEdge(self.dut.clk)
            reset = self.dut.rst_n.value
            if not reset.is_resolvable:
                continue
            if not int(reset):
                self.releases += int(not in_reset)
                in_reset = True
                armed = True
                cycle = 0
                continue
            in_reset = False
            if armed:
                self.sample(cycle)
                cycle += 1

    def sample(self, cycle):
        self.cycles += 1
        for name, handle in self.control:
            value = handle.value
            if not value.is_resolvable:
                self.fail(name, cycle, str(value))

        # A payload element is checked while its valid bit is high. A valid that
        # is itself unknown is a control failure already.
        high = set()
        for name, handle, valid_name, valid in self.payload:
            valid_value = valid.value
            if not valid_value.is_resolvable or not int(valid_value):
                continue
            high.add(valid_name)
            value = handle.value
            if value.is_resolvable:
                continue
            bits = str(value)[::-1]
            lanes = len(valid_value)
            width = len(bits) // lanes
            valid_bits = int(valid_value)
            for lane in range(lanes):
                element = bits[lane * width:(lane + 1) * width]
                if valid_bits >> lane & 1 and unknown_bits(element):
                    label = name if lanes == 1 else f"{name}[{lane}]"
                    self.fail(label, cycle, element[::-1])
        for valid_name in high:
            self.valid_cycles[valid_name] += 1
        for name, valid, ready in self.handshakes:
            if valid.value.is_resolvable and ready.value.is_resolvable \
                    and int(valid.value) and int(ready.value):
                self.handshake_cycles[name] += 1

    def report(self, log):
        """Logs the sample counts and every failure, and returns the failure lines."""
        log.info(f"outputs checked in {self.cycles} cycles after {self.releases} reset releases: "
                 f"{len(self.control)} control, {len(self.payload)} payload")
        for valid, count in self.valid_cycles.items():
            log.info(f"payload of {valid} checked in {count} cycles")
        for name, count in self.handshake_cycles.items():
            log.info(f"handshakes of {name} in {count} cycles")
        lines = []
        for name, failure in self.failures.items():
            kind = "control" if any(name == control for control, _ in self.control) else "payload"
            lines.append(f"{kind} output {name}: {failure['bits']} of {failure['width']} bits "
                         f"unknown in {failure['cycles']} cycles, first {failure['cycle']} cycles "
                         f"after release {failure['release']} (value {failure['value']})")
        for line in lines:
            log.error(line)
        return lines
