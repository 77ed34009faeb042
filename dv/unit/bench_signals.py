# =============================================================================
# bench_signals.py : cheap per-cycle reads and writes of ports
# =============================================================================

from cocotb.handle import LogicObject, _GPISetAction, _schedule_write

# The value objects of cocotb cost several times the simulation of a unit, so
# the per-cycle loops go to the simulator object of each handle. Writes still
# go through the cocotb write queue, so they land at the same point of the
# time step as a write to handle.value. Verilator has two states only, so a
# read never holds X or Z, and int() would fail on one anyway.


def reader(handle):
    """Function that returns the value of a port as an unsigned int."""
    raw = getattr(handle, "_handle", None)
    if raw is None:
        # A stand-in object of a port view, with a value of its own
        return lambda: int(handle.value)
    get = raw.get_signal_val_binstr
    return lambda: int(get(), 2)


class Writer:
    """Deposit on one port, skipped when the value is the one last written.

    Every write of the port must go through its writer, so that the last value
    written is the value the port holds.
    """

    __slots__ = ("handle", "width", "limit", "setter", "text", "last")

    def __init__(self, handle):
        self.handle = handle
        self.width = len(handle)
        self.limit = 1 << self.width
        # Same simulator calls as cocotb: a string for one bit or over 32 bits
        self.text = isinstance(handle, LogicObject) or self.width > 32
        raw = handle._handle
        self.setter = raw.set_signal_val_binstr if self.text else raw.set_signal_val_int
        self.last = None

    def set(self, value):
        if value == self.last:
            return
        if not 0 <= value < self.limit:
            raise ValueError(f"{value!r} out of range for {self.width}-bit {self.handle._path}")
        self.last = value
        if self.text:
            value = format(value, f"0{self.width}b")
        _schedule_write(self.handle, self.setter, _GPISetAction.DEPOSIT, value)


def lookup(dut, name):
    """Handle of a port, or of an inner signal by its dotted path."""
    handle = dut
    for part in name.split("."):
        handle = getattr(handle, part)
    return handle


class Readers(dict):
    """Readers by port name, each made on its first use, as the handle would be."""

    def __init__(self, dut):
        super().__init__()
        self.dut = dut

    def __missing__(self, name):
        function = self[name] = reader(lookup(self.dut, name))
        return function


class Writers(dict):
    """Writers by port name, each made on its first use."""

    def __init__(self, dut):
        super().__init__()
        self.dut = dut

    def __missing__(self, name):
        writer = self[name] = Writer(lookup(self.dut, name))
        return writer
