# =============================================================================
# nfm_out_model.py : ring and entry model of the delivery unit
# =============================================================================

RINGS = 17
CHANNELS = 16
COMPLETION_RING = 16
UNIT_BYTES = 16
BEAT_BYTES = 64
EXPORT_UNITS = 5
HEAD_LAG = 3
RESTART_HEAD_LAG = 2
SIZE_LOG2_MIN = 12
SIZE_LOG2_MAX = 24
ENABLE_LAG = 1

ACT_WHOLE = 0
ACT_TRIM = 1
ACT_HEADER = 2

ENTRY_WHOLE = 1
ENTRY_TRIMMED = 2
ENTRY_HEADER = 3
ENTRY_EXPORT = 4
ENTRY_COMPLETION = 5

CNT_DELIVERED = 16
CNT_RING_FULL = 32
CNT_HOST_ERROR = 58


def size_units(size_log2):
    """Ring size in units that the design takes from a SIZE value, reserved values clamped."""
    return 1 << (min(max(size_log2, SIZE_LOG2_MIN), SIZE_LOG2_MAX) - 4)


def pack(fields):
    """Packed struct value from (value, width) pairs, most significant first."""
    value = 0
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def entry_header(entry_type, flags, length, info, timestamp):
    return (bytes([entry_type, flags]) + length.to_bytes(2, "little")
            + info.to_bytes(4, "little") + timestamp.to_bytes(8, "little"))


def pad_units(data):
    return data + bytes((-len(data)) % UNIT_BYTES)


def delivery_payload_bytes(delivery):
    if delivery["kind"] == ACT_TRIM:
        return min(delivery["trim"], delivery["frame_len"])
    if delivery["kind"] == ACT_HEADER:
        return 48
    return delivery["frame_len"]


def delivery_entry(delivery, frame):
    """Bytes of the ring entry for one delivery."""
    count = delivery_payload_bytes(delivery)
    entry_type = {ACT_WHOLE: ENTRY_WHOLE, ACT_TRIM: ENTRY_TRIMMED, ACT_HEADER: ENTRY_HEADER}[delivery["kind"]]
    flags = (delivery["match"] << 1) | delivery["rx_port"]
    header = entry_header(entry_type, flags, count, delivery["frame_len"], delivery["timestamp"])
    if delivery["kind"] == ACT_HEADER:
        payload = delivery["phdr"].to_bytes(48, "little")
    else:
        payload = frame[:count]
    return pad_units(header + payload)


def export_entry(export):
    header = entry_header(ENTRY_EXPORT, export["reason"], 64, export["record"], export["timestamp"])
    return header + export["image"].to_bytes(64, "little")


def completion_entry(completion):
    return entry_header(ENTRY_COMPLETION, completion["status"], 0, completion["tag"], completion["info"])


class RingModel:
    """One ring as software and the specification see it."""

    def __init__(self, index, base, size_log2):
        self.index = index
        self.base = base
        self.size = 1 << size_log2
        self.size_log2 = size_log2
        self.units = self.size // UNIT_BYTES
        self.enable = False
        self.head = 0
        self.head_history = [(-(10**9), 0)]
        self.enable_history = [(-(10**9), False)]
        self.mark_from = None
        self.mark_to = None
        self.restarts = 0
        self.next_base = None
        self.next_size_log2 = None
        self.loaded_units = None
        self.settled = (False, False)
        self.reserve = 0
        self.alloc = 0
        self.tail = 0
        self.credits = 0
        self.expected = []
        self.image = bytearray(self.size)
        self.placed_units = 0
        self.split_entries = 0

    def set_head(self, cycle, value):
        self.head = value
        self.head_history.append((cycle, value))
        if len(self.head_history) > 16:
            self.head_history = self.head_history[-16:]

    def drive_enable(self, cycle):
        """Note the enable driven from this cycle on."""
        if self.enable_history[-1][1] != self.enable:
            self.enable_history.append((cycle, self.enable))
            self.enable_history = self.enable_history[-16:]

    def enabled(self, cycle):
        """The enable that decides in a cycle, with CTRL writes seen ENABLE_LAG cycles late."""
        value = self.enable_history[0][1]
        for when, enable in self.enable_history:
            if when <= cycle - ENABLE_LAG:
                value = enable
        return value

    def base_register(self):
        return self.base if self.next_base is None else self.next_base

    def size_register(self):
        return self.size_log2 if self.next_size_log2 is None else self.next_size_log2

    def mark(self, cycle):
        """A BASE or SIZE write in a cycle closes the ring from the next cycle on."""
        if self.mark_from is None or self.mark_to is not None:
            self.mark_from = cycle + 1
            self.mark_to = None

    def marked(self, cycle):
        """Whether the restart mark is held in a cycle, up to and including its restart."""
        if self.mark_from is None or cycle < self.mark_from:
            return False
        return self.mark_to is None or cycle <= self.mark_to

    def open(self, cycle):
        """Whether the ring takes entries in a cycle: enabled and not waiting for a restart."""
        return self.enabled(cycle) and not self.marked(cycle)

    def idle(self):
        """Nothing in flight: every entry placed is behind the tail and no credit is held."""
        return self.tail == self.alloc and not self.expected and not self.credits

    def try_restart(self, cycle):
        """Restart in a cycle in which the marked ring is enabled with nothing in flight.
        The tail, write offset and space start again at the head of RESTART_HEAD_LAG cycles
        before, and a new BASE or SIZE takes effect. Entries written before keep the values
        they were decided with. Returns the new tail, or None."""
        if self.mark_to is not None or not self.marked(cycle):
            return None
        if not self.enabled(cycle) or not self.idle() or self.settled != (True, True):
            return None
        self.mark_to = cycle
        self.restarts += 1
        if self.next_base is not None or self.next_size_log2 is not None:
            self.base = self.base_register()
            self.size_log2 = self.size_register()
            self.size = 1 << self.size_log2
            self.units = self.size // UNIT_BYTES
            self.next_base = self.next_size_log2 = None
            self.image = None
        position = self.head_at(cycle - RESTART_HEAD_LAG)
        self.tail = self.alloc = self.reserve = position
        return position

    def track_size(self, driven_size_log2):
        """The design takes SIZE only in a cycle with nothing in flight, and restarts only
        once the size it holds has matched the register for the two cycles before."""
        target = size_units(driven_size_log2)
        self.settled = (self.loaded_units == target, self.settled[0])
        if self.idle():
            self.loaded_units = target

    def head_at(self, cycle):
        value = self.head_history[0][1]
        for when, head in self.head_history:
            if when <= cycle:
                value = head
        return value

    def free_units(self, cycle):
        """Free space in a cycle, with head writes seen HEAD_LAG cycles late."""
        mask = self.units - 1
        return mask - ((self.reserve - self.head_at(cycle - HEAD_LAG)) & mask)

    def place(self, data):
        """Append an entry at the allocation point and return its start."""
        start = self.alloc
        units = len(data) // UNIT_BYTES
        self.placed_units += units
        if start + units > self.units:
            self.split_entries += 1
        for offset, byte in enumerate(data):
            self.image[(start * UNIT_BYTES + offset) % self.size] = byte
        self.alloc = (self.alloc + len(data) // UNIT_BYTES) % self.units
        self.expected.append((start, data))
        return start

    def distance(self, first, second):
        return (second - first) % self.units
