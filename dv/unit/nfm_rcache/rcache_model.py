# =============================================================================
# rcache_model.py : flow record model for the record path tests
# =============================================================================

RECORD_BYTES = 64
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

ROP_UPDATE = 0
ROP_EXPORT = 1
ROP_EXPORT_RESET = 2
ROP_INVALIDATE = 3
ROP_TIMEOUT = 4
ROP_FENCE = 5

INSTR_NETFLOW = 0
INSTR_NETFLOW_EXT = 1
INSTR_TCP_FLAGS = 2
INSTR_INTERARRIVAL = 3

REASON_EXPORT = 0
REASON_EXPORT_RESET = 1
REASON_INACTIVE = 2
REASON_ACTIVE = 3


def get(rec, offset, size):
    return int.from_bytes(rec[offset:offset + size], "little")


def put(rec, offset, size, value):
    rec[offset:offset + size] = (value & ((1 << (8 * size)) - 1)).to_bytes(size, "little")


def empty(rec):
    return rec[0] == 0 or rec[0] > 4


def reset_record(rec):
    code, channel = rec[0], rec[1]
    rec[:] = bytes(RECORD_BYTES)
    rec[0], rec[1] = code, channel


def apply_update(rec, instr, channel, length, stamp, flags):
    """Record update steps of the flow record specification."""
    code = instr + 1
    if rec[0] != code or rec[1] != channel:
        rec[:] = bytes(RECORD_BYTES)
        rec[0], rec[1] = code, channel
    packets = get(rec, 24, 8)
    samples = get(rec, 2, 2)
    count = samples if instr == INSTR_INTERARRIVAL else packets
    if count == 0:
        put(rec, 8, 8, stamp)
    if instr in (INSTR_NETFLOW, INSTR_NETFLOW_EXT):
        put(rec, 24, 8, packets + 1)
        put(rec, 32, 8, get(rec, 32, 8) + length)
        rec[40] |= flags
        if instr == INSTR_NETFLOW_EXT and count < 5:
            rec[41 + count] = flags
    elif instr == INSTR_TCP_FLAGS:
        put(rec, 24, 8, packets + 1)
        for bit in range(8):
            if flags >> bit & 1:
                put(rec, 32 + 4 * bit, 4, get(rec, 32 + 4 * bit, 4) + 1)
    else:
        put(rec, 2, 2, min(samples + 1, 0xFFFF))
        if 1 <= count <= 10:
            gap = stamp - get(rec, 16, 8)
            gap = 0 if gap < 0 else min(gap, MASK32)
            put(rec, 24 + 4 * (count - 1), 4, gap)
    put(rec, 16, 8, stamp)


def counted(rec):
    """Whether the record has counted a packet since its last reset."""
    return get(rec, 2, 2) != 0 if rec[0] == INSTR_INTERARRIVAL + 1 else get(rec, 24, 8) != 0


def timeout_reason(rec, now, inactive, active):
    """Reason of a timeout export, or None."""
    if empty(rec) or not counted(rec):
        return None
    if inactive and max(0, now - get(rec, 16, 8)) > inactive:
        return REASON_INACTIVE
    if active and max(0, now - get(rec, 8, 8)) > active:
        return REASON_ACTIVE
    return None


class RecordModel:
    """Records by index, each applied in the order of the record arbiter."""

    def __init__(self, initial):
        self.initial = initial
        self.records = {}
        self.exports = {}
        self.retries = 0
        self.done = {}

    def record(self, index):
        if index not in self.records:
            self.records[index] = bytearray(self.initial(index))
        return self.records[index]

    def apply(self, op, granted, now, inactive, active):
        """Apply one operation; granted(channel) answers a credit claim."""
        rec = self.record(op["record_index"])
        kind = op["kind"]
        index = op["record_index"]
        if kind == ROP_UPDATE:
            apply_update(rec, op["instr"], op["channel"], op["frame_len"], op["timestamp"],
                         op["tcp_flags"])
            return
        if kind == ROP_INVALIDATE:
            rec[:] = bytes(RECORD_BYTES)
            self.done_event(op["cmd_slot"], False, False)
            return
        if kind in (ROP_EXPORT, ROP_EXPORT_RESET):
            reason = REASON_EXPORT if kind == ROP_EXPORT else REASON_EXPORT_RESET
            exported = ring_full = False
            if not empty(rec):
                if granted(rec[1] & 0xF):
                    exported = True
                    self.exports.setdefault(index, []).append((reason, bytes(rec)))
                    if kind == ROP_EXPORT_RESET:
                        reset_record(rec)
                else:
                    ring_full = True
            self.done_event(op["cmd_slot"], exported, ring_full)
            return
        if kind == ROP_TIMEOUT:
            reason = timeout_reason(rec, now, inactive, active)
            if reason is None:
                return
            if granted(rec[1] & 0xF):
                self.exports.setdefault(index, []).append((reason, bytes(rec)))
                if reason == REASON_INACTIVE:
                    rec[:] = bytes(RECORD_BYTES)
                else:
                    reset_record(rec)
            else:
                self.retries += 1

    def done_event(self, slot, exported, ring_full):
        count, sent, full = self.done.get(slot, (0, 0, 0))
        self.done[slot] = (count + 1, sent + int(exported), full + int(ring_full))
