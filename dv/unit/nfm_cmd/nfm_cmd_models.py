# =============================================================================
# nfm_cmd_models.py : command formats and rule table model for nfm_cmd tests
# =============================================================================

import os
import random

# =============================================================================
# Packed struct layouts, most significant field first
# =============================================================================


class Packed:
    """A packed struct: fields are (name, width) or (name, Packed) or (name, (Packed|width, count))."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(self._field_width(kind) for _, kind in fields)

        # Field positions, worked out once: name, kind, width, mask, shift, element
        # and element width
        self.layout = []
        shift = self.width
        for name, kind in fields:
            width = self._field_width(kind)
            shift -= width
            element, element_width = None, 0
            if isinstance(kind, tuple):
                element = kind[0]
                element_width = self._field_width(element)
            self.layout.append((name, kind, width, (1 << width) - 1, shift, element,
                                element_width))

    @staticmethod
    def _field_width(kind):
        if isinstance(kind, tuple):
            element, count = kind
            return Packed._field_width(element) * count
        if isinstance(kind, Packed):
            return kind.width
        return kind

    def pack(self, values):
        word = 0
        for name, kind, width, mask, _, element, element_width in self.layout:
            value = values.get(name, 0)
            if element is not None:
                count = kind[1]
                packed = 0
                for i in range(count):
                    item = value[i] if value else 0
                    if isinstance(element, Packed):
                        item = element.pack(item) if isinstance(item, dict) else item
                    packed |= (item & ((1 << element_width) - 1)) << (i * element_width)
                value = packed
            elif isinstance(kind, Packed) and isinstance(value, dict):
                value = kind.pack(value)
            word = (word << width) | (value & mask)
        return word

    def unpack(self, word):
        values = {}
        for name, kind, _, mask, shift, element, element_width in self.layout:
            value = (word >> shift) & mask
            if element is not None:
                element_mask = (1 << element_width) - 1
                items = []
                for i in range(kind[1]):
                    item = (value >> (i * element_width)) & element_mask
                    items.append(element.unpack(item) if isinstance(element, Packed) else item)
                value = items
            elif isinstance(kind, Packed):
                value = kind.unpack(value)
            values[name] = value
        return values


FLOW_KEY = Packed([("l3_type", 2), ("ip_proto", 8), ("src_addr", 128), ("dst_addr", 128),
                   ("src_port", 16), ("dst_port", 16), ("rx_port", 1), ("vlan_id", 12)])
ACTION = Packed([("kind", 3), ("channel", 4), ("trim_len", 14), ("instr", 2), ("record_index", 20)])
EXACT_ENTRY = Packed([("valid", 1), ("key", FLOW_KEY.width), ("action", ACTION.width)])
WILD_RULE = Packed([("valid", 1), ("value", FLOW_KEY.width), ("mask", FLOW_KEY.width),
                    ("action", ACTION.width)])
TABLE_OP = Packed([("kind", 3), ("cmd_slot", 2), ("walk", 2), ("way", 2), ("index", 14), ("stash_index", 3),
                   ("wild_index", 6), ("entry", EXACT_ENTRY.width), ("rule", WILD_RULE.width)])
TABLE_RESULT = Packed([("fence", 1), ("cmd_slot", 2), ("walk", 2), ("index", (14, 4)),
                       ("way_entry", (EXACT_ENTRY.width, 4)), ("stash_hit", 1),
                       ("stash_hit_index", 3), ("stash_free", 8)])
RECORD_OP = Packed([("kind", 3), ("record_index", 20), ("instr", 2), ("channel", 4),
                    ("frame_len", 14), ("timestamp", 64), ("tcp_flags", 8), ("cmd_slot", 2)])
COMPLETION = Packed([("tag", 32), ("status", 8), ("info", 64)])
CMD_RING = Packed([("base", 64), ("size_log2", 5), ("tail", 32), ("enable", 1)])

TOP_READ, TOP_WRITE_SLOT, TOP_WRITE_STASH, TOP_WRITE_WILD, TOP_FENCE = range(5)
ROP_EXPORT, ROP_EXPORT_RESET, ROP_INVALIDATE = 1, 2, 3

OP_EXACT_ADD, OP_EXACT_DELETE, OP_EXACT_MODIFY = 0x01, 0x02, 0x03
OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY = 0x04, 0x05, 0x06
OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET, OP_RECORD_INVALIDATE = 0x10, 0x11, 0x12
OP_CACHE_FLUSH, OP_FENCE = 0x20, 0x30

DONE, EXISTS, NOT_FOUND, INSERT_FAIL, RING_FULL, BAD_ARG, BAD_OPCODE, UNSUPPORTED = range(8)

# Sizes of the build under test, full size unless the runner sets them
WAY_DEPTH = int(os.environ.get("NFM_EXACT_WAY_DEPTH", 10240))
STASH = int(os.environ.get("NFM_EXACT_STASH_DEPTH", 8))
RECORDS = int(os.environ.get("NFM_RECORD_COUNT", 1 << 20))

WAYS = 4
DEPTH_MAX = 8
WILD_RULES = 64
INFO_MOVES_LSB = 8
CNT_INSERT_FAIL = 55
CNT_COMMANDS = 56

RECORD_KIND = {OP_RECORD_EXPORT: ROP_EXPORT, OP_RECORD_EXPORT_RESET: ROP_EXPORT_RESET,
               OP_RECORD_INVALIDATE: ROP_INVALIDATE}

# =============================================================================
# Commands as software writes them
# =============================================================================


def action_word(kind=3, channel=0, trim_len=0, instr=0, record_index=0):
    return (kind | channel << 4 | trim_len << 8 | instr << 24 | record_index << 32)


def action_fields(word):
    return {"kind": word & 7, "channel": (word >> 4) & 0xF, "trim_len": (word >> 8) & 0x3FFF,
            "instr": (word >> 24) & 3, "record_index": (word >> 32) & 0xFFFFF}


class Command:
    """One 64-byte ring entry and the fields the model needs."""

    def __init__(self, opcode, tag, key=None, action=0, src_prefix=0, dst_prefix=0,
                 field_enable=0, wild_index=0, first=0, count=0, raw_l3=None):
        self.opcode = opcode
        self.tag = tag
        self.key = key or {}
        self.action = action
        self.src_prefix = src_prefix
        self.dst_prefix = dst_prefix
        self.field_enable = field_enable
        self.wild_index = wild_index
        self.first = first
        self.count = count
        self.raw_l3 = raw_l3

    def to_bytes(self):
        data = bytearray(64)
        data[0] = self.opcode
        data[4:8] = self.tag.to_bytes(4, "little")
        if self.opcode in (OP_RECORD_EXPORT, OP_RECORD_EXPORT_RESET, OP_RECORD_INVALIDATE):
            data[8:12] = self.first.to_bytes(4, "little")
            data[12:16] = self.count.to_bytes(4, "little")
            return bytes(data)
        key = self.key
        data[8:16] = self.action.to_bytes(8, "little")
        data[16:32] = key.get("src_addr", 0).to_bytes(16, "big")
        data[32:48] = key.get("dst_addr", 0).to_bytes(16, "big")
        data[48:50] = key.get("src_port", 0).to_bytes(2, "little")
        data[50:52] = key.get("dst_port", 0).to_bytes(2, "little")
        data[52] = key.get("ip_proto", 0)
        data[53] = key.get("l3_type", 0) if self.raw_l3 is None else self.raw_l3
        vlan = key.get("vlan_id", 0) | key.get("rx_port", 0) << 12
        data[54:56] = vlan.to_bytes(2, "little")
        data[56] = self.src_prefix
        data[57] = self.dst_prefix
        data[58] = self.field_enable
        data[59] = self.wild_index
        return bytes(data)


def key_int(key):
    return FLOW_KEY.pack(key)


def wild_mask(src_prefix, dst_prefix, enable):
    full = (1 << 128) - 1
    mask = {
        "src_addr": full ^ (full >> src_prefix),
        "dst_addr": full ^ (full >> dst_prefix),
        "l3_type": 3 if enable & 1 else 0,
        "ip_proto": 0xFF if enable & 2 else 0,
        "src_port": 0xFFFF if enable & 4 else 0,
        "dst_port": 0xFFFF if enable & 8 else 0,
        "rx_port": 1 if enable & 16 else 0,
        "vlan_id": 0xFFF if enable & 32 else 0,
    }
    return FLOW_KEY.pack(mask)

# =============================================================================
# Small fake hash so that keys collide often
# =============================================================================


class FakeHash:
    def __init__(self, seed, choices):
        self.seed = seed
        self.choices = choices
        self.cache = {}

    def index(self, key, way):
        entry = (key, way)
        if entry not in self.cache:
            rng = random.Random(hash((self.seed, key, way)) & 0xFFFFFFFF)
            self.cache[entry] = rng.choice(self.choices) % WAY_DEPTH
        return self.cache[entry]

# =============================================================================
# Rule table model from the specification
# =============================================================================


class RuleTableModel:
    """Applies commands in the order they take effect and gives each its completion and writes."""

    def __init__(self, fake_hash, depth_setting=DEPTH_MAX):
        self.hash = fake_hash
        # A depth setting of 0 reads as 1 and one past the maximum as the maximum
        self.depth = min(max(depth_setting, 1), DEPTH_MAX)
        self.ways = {}
        self.stash = [None] * STASH
        self.wild = [None] * WILD_RULES
        self.displacements = 0
        self.longest_path = 0
        self.walks = 0

    def snapshot(self):
        """A copy of the table state that shares the hash."""
        other = RuleTableModel.__new__(RuleTableModel)
        other.__dict__.update(self.__dict__)
        other.ways = dict(self.ways)
        other.stash = list(self.stash)
        other.wild = list(self.wild)
        return other

    def stash_move(self, writes):
        """Apply a stash move seen in the write stream, or return why it is not one.

        A stash move is a run of slot writes, each a rule of the table written
        to one of its own slots, the last one the rule of a stash entry, then
        that entry cleared. Afterwards every rule is held once with its action.
        """
        if len(writes) < 2 or writes[-1][0] != TOP_WRITE_STASH or writes[-1][2] != 0:
            return "not a run of slot writes ending in a stash clear"
        entry = writes[-1][1]
        held = self.stash[entry]
        if held is None:
            return f"stash entry {entry} is already empty"
        if len(writes) - 2 > self.depth:
            return f"{len(writes) - 2} moves past the depth {self.depth}"
        before = dict(self.ways)
        rules = {key: action for key, action in before.values()}
        rules[held[0]] = held[1]
        ways = dict(before)
        for kind, slot, word in writes[:-1]:
            if kind != TOP_WRITE_SLOT:
                return "stash clear before the rule reached a slot"
            fields = EXACT_ENTRY.unpack(word)
            key = fields["key"]
            if not fields["valid"] or key not in rules:
                return f"slot {slot} written with a rule the table does not hold"
            if self.hash.index(key, slot[0]) != slot[1]:
                return f"rule written to slot {slot}, which is not its own"
            if fields["action"] != ACTION.pack(action_fields(rules[key])):
                return f"rule written to slot {slot} with another action"
            ways[slot] = (key, rules[key])
        if writes[-2][2] != self._entry_word(*held):
            return "last slot write is not the rule of the stash entry"
        placed = {}
        for slot, (key, _) in ways.items():
            placed[key] = placed.get(key, 0) + 1
        if any(count != 1 for count in placed.values()) or set(placed) != set(rules):
            return "a rule is lost or held twice after the move"
        self.ways = ways
        self.stash[entry] = None
        return None

    def _find(self, key):
        for way in range(WAYS):
            slot = (way, self.hash.index(key, way))
            entry = self.ways.get(slot)
            if entry is not None and entry[0] == key:
                return ("slot", slot)
        for i, entry in enumerate(self.stash):
            if entry is not None and entry[0] == key:
                return ("stash", i)
        return None

    @staticmethod
    def _entry_word(key, action):
        if key is None:
            return 0
        return EXACT_ENTRY.pack({"valid": 1, "key": key, "action": ACTION.pack(action_fields(action))})

    def _displace(self, key, action):
        """Cuckoo path by four walks from the rule's own candidate set, run level by level.

        Walk n leaves through way n of the rule's candidates. Each later step of
        walks 0 and 1 takes the lowest way of the moved rule's candidates that is
        not on that walk's path, and walks 2 and 3 take the first such way from
        the low bits of the set's way 0 index on. After each level the shortest path wins, ties going to
        the lowest walk, and the free slot is the lowest free way of the set. No
        walk moves more rules than the depth setting.
        """
        walks = []
        for way in range(WAYS):
            slot = (way, self.hash.index(key, way))
            walks.append([(slot, self.ways[slot])])
        length = 1
        while True:
            reads = []
            for path in walks:
                if path is None:
                    reads.append(None)
                    continue
                current = path[-1][1][0]
                reads.append([(way, self.hash.index(current, way)) for way in range(WAYS)])
            for n, candidates in enumerate(reads):
                if candidates is None:
                    continue
                free = [slot for slot in candidates if slot not in self.ways]
                if free:
                    path = walks[n]
                    writes = []
                    target = free[0]
                    for slot, victim in reversed(path):
                        writes.append((TOP_WRITE_SLOT, target, self._entry_word(*victim)))
                        self.ways[target] = victim
                        target = slot
                    writes.append((TOP_WRITE_SLOT, target, self._entry_word(key, action)))
                    self.ways[target] = (key, action)
                    self.displacements += len(path)
                    self.longest_path = max(self.longest_path, len(path))
                    self.walks = max(self.walks, n + 1)
                    return DONE, target[0] | len(path) << INFO_MOVES_LSB, writes
            if length == self.depth:
                return None
            for n, candidates in enumerate(reads):
                if candidates is None:
                    continue
                on_path = {slot for slot, _ in walks[n]}
                choices = [slot for slot in candidates if slot not in on_path]
                if n >= 2:
                    # Walks 2 and 3 start from the way given by the low bits of the way 0 index
                    start = candidates[0][1] % WAYS
                    choices.sort(key=lambda slot: (slot[0] - start) % WAYS)
                walks[n] = walks[n] + [(choices[0], self.ways[choices[0]])] if choices else None
            if all(path is None for path in walks):
                return None
            length += 1

    @staticmethod
    def rejected(cmd):
        """Status of a command refused before it touches any state, else None."""
        op = cmd.opcode
        bad_key = cmd.raw_l3 is not None and cmd.raw_l3 > 2
        bad_action = (cmd.action & 7) > 4
        if getattr(cmd, "read_error", False):
            return BAD_ARG
        if op in (OP_EXACT_ADD, OP_EXACT_DELETE, OP_EXACT_MODIFY):
            if bad_key or (op != OP_EXACT_DELETE and bad_action):
                return BAD_ARG
            return None
        if op in (OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY):
            if cmd.wild_index >= WILD_RULES or (op != OP_WILD_DELETE and bad_action):
                return BAD_ARG
            l3_type = cmd.raw_l3 if cmd.raw_l3 is not None else (cmd.key or {}).get("l3_type", 0)
            prefix_limit = 32 if l3_type == 1 else 128
            if op == OP_WILD_ADD and (bad_key or cmd.src_prefix > prefix_limit
                                      or cmd.dst_prefix > prefix_limit):
                return BAD_ARG
            return None
        if op in RECORD_KIND:
            if (cmd.count == 0 or cmd.count > RECORDS or cmd.first >= RECORDS
                    or cmd.first + cmd.count > RECORDS):
                return BAD_ARG
            return None
        if op in (OP_CACHE_FLUSH, OP_FENCE):
            return None
        return BAD_OPCODE

    @staticmethod
    def rule_of(cmd):
        """The exact key or wildcard index a valid rule command names, else None."""
        if RuleTableModel.rejected(cmd) is not None:
            return None
        if cmd.opcode in (OP_EXACT_ADD, OP_EXACT_DELETE, OP_EXACT_MODIFY):
            return ("exact", key_int(cmd.key))
        if cmd.opcode in (OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY):
            return ("wild", cmd.wild_index)
        return None

    def apply(self, cmd):
        """Return (status, info, writes); writes are (kind, address, word)."""
        op = cmd.opcode
        refused = self.rejected(cmd)
        if refused is not None:
            return refused, 0, []
        if op in (OP_EXACT_ADD, OP_EXACT_DELETE, OP_EXACT_MODIFY):
            key = key_int(cmd.key)
            found = self._find(key)
            if op == OP_EXACT_ADD:
                if found:
                    return EXISTS, 0, []
                for way in range(WAYS):
                    slot = (way, self.hash.index(key, way))
                    if slot not in self.ways:
                        self.ways[slot] = (key, cmd.action)
                        return DONE, way, [(TOP_WRITE_SLOT, slot, self._entry_word(key, cmd.action))]
                for i in range(STASH):
                    if self.stash[i] is None:
                        self.stash[i] = (key, cmd.action)
                        return DONE, 4 + i, [(TOP_WRITE_STASH, i, self._entry_word(key, cmd.action))]
                placed = self._displace(key, cmd.action)
                if placed:
                    return placed
                return INSERT_FAIL, 0, []
            if not found:
                return NOT_FOUND, 0, []
            kind, where = found
            new = (key, cmd.action) if op == OP_EXACT_MODIFY else None
            word = self._entry_word(*new) if new else 0
            if kind == "slot":
                if new:
                    self.ways[where] = new
                else:
                    del self.ways[where]
                return DONE, 0, [(TOP_WRITE_SLOT, where, word)]
            self.stash[where] = new
            return DONE, 0, [(TOP_WRITE_STASH, where, word)]
        if op in (OP_WILD_ADD, OP_WILD_DELETE, OP_WILD_MODIFY):
            l3_type = cmd.raw_l3 if cmd.raw_l3 is not None else (cmd.key or {}).get("l3_type", 0)
            ipv4_rule = l3_type == 1
            action = ACTION.pack(action_fields(cmd.action))
            if op == OP_WILD_ADD:
                base = 96 if ipv4_rule else 0
                mask = wild_mask(base + cmd.src_prefix, base + cmd.dst_prefix, cmd.field_enable)
                value = key_int(cmd.key) & mask
                self.wild[cmd.wild_index] = (value, mask)
                rule = WILD_RULE.pack({"valid": 1, "value": value, "mask": mask, "action": action})
                return DONE, 0, [(TOP_WRITE_WILD, cmd.wild_index, rule)]
            current = self.wild[cmd.wild_index]
            if current is None:
                return NOT_FOUND, 0, []
            if op == OP_WILD_DELETE:
                self.wild[cmd.wild_index] = None
                return DONE, 0, [(TOP_WRITE_WILD, cmd.wild_index, 0)]
            rule = WILD_RULE.pack({"valid": 1, "value": current[0], "mask": current[1],
                                   "action": action})
            return DONE, 0, [(TOP_WRITE_WILD, cmd.wild_index, rule)]
        if op in RECORD_KIND:
            return None, None, []
        return DONE, 0, []
