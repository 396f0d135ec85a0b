# ============================================================================
# model.py : transaction-level reference model of the classifier
# ============================================================================

import bisect
import copy
from dataclasses import dataclass, field
from functools import lru_cache

from env.commands import (
    BOUNDARIES, COUNT_POSITION, DEFAULT_RULE, FIELD_DST, FIELD_SRC, GANG_TILES, PORT_MAX,
    PRIORITY_BITS, PROFILE_DISABLED, PROFILE_IPV4, PROFILE_IPV6, SLOTS,
    TCAM_RULE_BASE, Op, Result, Rule, Status)

# ============================================================================
# Constants
# ============================================================================

L3_NONE = 0
L3_IPV4 = 1
L3_IPV6 = 2

TILE_CHUNKS = 13
CHUNKS_V6 = 37
CHUNK_VALUES = 256
VECTORS_PER_CHUNK = 64
EPOCH_MODULO = 256
PACKET_MAX = (1 << 32) - 1
BYTE_MAX = (1 << 48) - 1

FREE = "free"
LIVE = "live"
STALE = "stale"

PORT_CHUNKS_V4 = {8: FIELD_SRC, 9: FIELD_DST}
PORT_CHUNKS_V6 = {32: FIELD_SRC, 33: FIELD_DST}


# ============================================================================
# Bank state
# ============================================================================

@dataclass
class SlotRecord:
    state: str = FREE
    rule: Rule = None
    action: int = 0
    gen: int = 0
    residue: dict = None

    def copy(self):
        # Rules are never changed once decoded, so the copy shares them. The
        # residue dict is renumbered in place and gets a copy of its own.
        # Attributes added by a subclass model (bad_action) come along.
        twin = SlotRecord.__new__(SlotRecord)
        twin.__dict__.update(self.__dict__)
        if self.residue is not None:
            twin.residue = dict(self.residue)
        return twin


@dataclass
class Bank:
    """One bank of the rule set: what a header of that bank is matched against."""
    profiles: list
    slots: list
    tcam: list
    boundaries: list = field(default_factory=lambda: [[], []])
    default_action: int = 0

    @classmethod
    def reset(cls, num_tiles, tcam_entries):
        return cls(profiles=[PROFILE_IPV4] * num_tiles,
                   slots=[[SlotRecord() for _ in range(SLOTS)] for _ in range(num_tiles)],
                   tcam=[SlotRecord() for _ in range(tcam_entries)])

    def copy(self):
        return Bank(profiles=list(self.profiles),
                    slots=[[record.copy() for record in records] for records in self.slots],
                    tcam=[record.copy() for record in self.tcam],
                    boundaries=[list(points) for points in self.boundaries],
                    default_action=self.default_action)

    def interval(self, field_index, port):
        """Interval index of a port: the number of boundaries at or below it."""
        return bisect.bisect_right(self.boundaries[field_index], port)

    def interval_count(self, field_index):
        return len(self.boundaries[field_index]) + 1

    def on_boundaries(self, field_index, lo, hi):
        points = self.boundaries[field_index]
        lo_ok = lo == 0 or lo in points
        hi_ok = hi == PORT_MAX or (hi + 1) in points
        return lo_ok and hi_ok

    def is_gang_tile(self, tile):
        return self.profiles[tile] == PROFILE_IPV6

    def is_lead(self, tile):
        return tile % GANG_TILES == 0


# ============================================================================
# Matching
# ============================================================================

def _masked_equal(header_value, rule_field):
    value, mask = rule_field
    return (header_value & mask) == (value & mask)


def tile_rule_matches(rule, fields, bank):
    """Tile rule against the header fields, ports through interval indexes."""
    width_mask = (1 << rule.addr_width) - 1
    if not _masked_equal(fields.src_addr, (rule.src_addr[0], rule.src_addr[1] & width_mask)):
        return False
    if not _masked_equal(fields.dst_addr, (rule.dst_addr[0], rule.dst_addr[1] & width_mask)):
        return False
    if not _masked_equal(fields.protocol, rule.protocol):
        return False
    if not _masked_equal(fields.meta, rule.meta):
        return False
    for field_index, port, (lo, hi) in ((FIELD_SRC, fields.src_port, rule.src_port),
                                        (FIELD_DST, fields.dst_port, rule.dst_port)):
        assert bank.on_boundaries(field_index, lo, hi), \
            f"model invariant: rule range {lo}:{hi} off the boundaries"
        index = bank.interval(field_index, port)
        if not bank.interval(field_index, lo) <= index <= bank.interval(field_index, hi):
            return False
    return True


def tcam_key(rule):
    """(value, mask) of a TCAM rule over the 312-bit key."""
    width_mask = (1 << rule.addr_width) - 1
    parts = [
        (rule.meta[0] & 0xFFFF, rule.meta[1] & 0xFFFF, 16),
        (rule.protocol[0] & 0xFF, rule.protocol[1] & 0xFF, 8),
        (rule.dst_port[0] & 0xFFFF, rule.dst_port[1] & 0xFFFF, 16),
        (rule.src_port[0] & 0xFFFF, rule.src_port[1] & 0xFFFF, 16),
        (rule.dst_addr[0] & width_mask, rule.dst_addr[1] & width_mask, 128),
        (rule.src_addr[0] & width_mask, rule.src_addr[1] & width_mask, 128),
    ]
    value = mask = 0
    for part_value, part_mask, width in parts:
        value = (value << width) | part_value
        mask = (mask << width) | part_mask
    return value, mask


def tcam_rule_matches(rule, fields):
    value, mask = tcam_key(rule)
    return (fields.tcam_key() & mask) == (value & mask)


# ============================================================================
# Chunk coverage
# ============================================================================

def _byte(value, position, width):
    return (value >> (width - 8 - 8 * position)) & 0xFF


def chunk_cover(rule, chunk, ipv6, bank):
    """Coverage key of one chunk: ('mask', value, mask) or ('range', a, b)."""
    width = 128 if ipv6 else 32
    address_chunks = 16 if ipv6 else 4
    ports = PORT_CHUNKS_V6 if ipv6 else PORT_CHUNKS_V4
    base = 32 if ipv6 else 8
    if chunk < address_chunks:
        value, mask = rule.src_addr
        return ("mask", _byte(value, chunk, width) & _byte(mask, chunk, width),
                _byte(mask, chunk, width))
    if chunk < 2 * address_chunks:
        value, mask = rule.dst_addr
        position = chunk - address_chunks
        return ("mask", _byte(value, position, width) & _byte(mask, position, width),
                _byte(mask, position, width))
    if chunk in ports:
        field_index = ports[chunk]
        lo, hi = rule.src_port if field_index == FIELD_SRC else rule.dst_port
        return ("range", bank.interval(field_index, lo), bank.interval(field_index, hi))
    if chunk == base + 2:
        value, mask = rule.protocol
        return ("mask", value & mask & 0xFF, mask & 0xFF)
    value, mask = rule.meta
    shift = 8 if chunk == base + 3 else 0
    return ("mask", (value >> shift) & (mask >> shift) & 0xFF, (mask >> shift) & 0xFF)


def _covers(key, chunk_value):
    kind, first, second = key
    if kind == "mask":
        return (chunk_value & second) == first
    return first <= chunk_value <= second


def chunk_vectors(bank, tile, local_chunk):
    """Distinct 256-bit slot vectors held by one chunk memory in one bank."""
    return set(chunk_entries(bank, tile, local_chunk)) | {0}


def chunk_entries(bank, tile, local_chunk):
    """Vector of every table entry of one chunk memory in one bank, over the
    chunk values or, for a port chunk, the intervals. A stale slot with a
    residue holds its bit only on the entries the residue lists."""
    profile = bank.profiles[tile]
    if profile == PROFILE_DISABLED:
        return [0]
    if profile == PROFILE_IPV4:
        lead, chunk, ipv6 = tile, local_chunk, False
        ports = PORT_CHUNKS_V4
    else:
        lead = tile - tile % GANG_TILES
        chunk = (tile % GANG_TILES) * TILE_CHUNKS + local_chunk
        ipv6 = True
        ports = PORT_CHUNKS_V6
        if chunk >= CHUNKS_V6:
            # Beyond the key every rule, live or stale, covers every value
            everyone = 0
            for slot, record in enumerate(bank.slots[lead]):
                if record.state != FREE:
                    held = record.residue is None or record.residue.get((tile, local_chunk))
                    everyone |= (1 << slot) if held else 0
            return [everyone]
    groups = {}
    leftovers = {}
    for slot, record in enumerate(bank.slots[lead]):
        if record.state == FREE:
            continue
        if record.residue is not None:
            for entry in record.residue.get((tile, local_chunk), ()):
                leftovers[entry] = leftovers.get(entry, 0) | (1 << slot)
            continue
        key = chunk_cover(record.rule, chunk, ipv6, bank)
        groups[key] = groups.get(key, 0) | (1 << slot)
    if chunk in ports:
        count = bank.interval_count(ports[chunk])
    else:
        count = CHUNK_VALUES
    entries = [0] * count
    for entry, slot_mask in leftovers.items():
        if entry < count:
            entries[entry] = slot_mask
    for key, slot_mask in groups.items():
        for chunk_value in _covered_values(key, count):
            entries[chunk_value] |= slot_mask
    return entries


@lru_cache(maxsize=4096)
def _covered_values(key, count):
    """Chunk values below count that a coverage key covers, in order."""
    kind, first, second = key
    if kind == "range":
        return range(first, min(second, count - 1) + 1)
    return tuple(value for value in range(count) if (value & second) == first)


# ============================================================================
# Reference model
# ============================================================================

@dataclass
class Expected:
    """Expected completion of one command, independent of header traffic."""
    status: int
    opcode: int
    rule_id: int
    epoch: int
    gen_active: int = 0
    gen_shadow: int = 0
    counts: tuple = None


class Model:
    """Rule list with linear search, banks, epochs, commands and counters."""

    def __init__(self, num_tiles=12, tcam_entries=64):
        self.num_tiles = num_tiles
        self.tcam_entries = tcam_entries
        self.reset()

    def reset(self):
        self.active = Bank.reset(self.num_tiles, self.tcam_entries)
        self.shadow = self.active.copy()
        self.epoch = 0
        self.commits = 0
        self.counters = {}
        self._active_vectors = {}
        # Boundary records of the shadow bank marked known-uncorrectable, as
        # (field, position) with position 127 for the count
        self.boundary_marks = set()
        # TCAM entries whose shadow bank bits are marked known-uncorrectable
        self.tcam_marks = set()

    # ------------------------------------------------------------------------
    # Rule IDs
    # ------------------------------------------------------------------------

    def is_tile_rule(self, rule_id):
        return rule_id < SLOTS * self.num_tiles

    def is_tcam_rule(self, rule_id):
        return TCAM_RULE_BASE <= rule_id < TCAM_RULE_BASE + self.tcam_entries

    def record(self, bank, rule_id):
        if self.is_tile_rule(rule_id):
            return bank.slots[rule_id // SLOTS][rule_id % SLOTS]
        if self.is_tcam_rule(rule_id):
            return bank.tcam[rule_id - TCAM_RULE_BASE]
        return None

    def gang_tiles(self, tile):
        lead = tile - tile % GANG_TILES
        return [lead + position for position in range(GANG_TILES)]

    def target_tiles(self, bank, tile):
        return self.gang_tiles(tile) if bank.profiles[tile] == PROFILE_IPV6 else [tile]

    # ------------------------------------------------------------------------
    # Classification
    # ------------------------------------------------------------------------

    def classify(self, fields, bank=None, epoch=None):
        """Winner over one bank: lowest priority, then lowest rule ID."""
        bank = self.active if bank is None else bank
        epoch = self.epoch if epoch is None else epoch
        best = None
        if fields.l3 in (L3_IPV4, L3_IPV6):
            ipv6 = fields.l3 == L3_IPV6
            wanted = PROFILE_IPV6 if ipv6 else PROFILE_IPV4
            for tile in range(self.num_tiles):
                if bank.profiles[tile] != wanted or (ipv6 and tile % GANG_TILES):
                    continue
                for slot, record in enumerate(bank.slots[tile]):
                    if record.state != LIVE or record.rule.ipv6 != ipv6:
                        continue
                    candidate = (record.rule.priority, SLOTS * tile + slot)
                    if best is not None and candidate >= best[0]:
                        continue
                    if tile_rule_matches(record.rule, fields, bank):
                        best = (candidate, record)
            for entry, record in enumerate(bank.tcam):
                if record.state != LIVE or record.rule.ipv6 != ipv6:
                    continue
                candidate = (record.rule.priority, TCAM_RULE_BASE + entry)
                if best is not None and candidate >= best[0]:
                    continue
                if tcam_rule_matches(record.rule, fields):
                    best = (candidate, record)
        if best is None:
            return Result(hit=0, rule_id=DEFAULT_RULE, action=bank.default_action,
                          epoch=epoch)
        return Result(hit=1, rule_id=best[0][1], action=best[1].action, epoch=epoch)

    # ------------------------------------------------------------------------
    # Counters
    # ------------------------------------------------------------------------

    def _column(self, rule_id, gen):
        columns = self.counters.setdefault(rule_id, [[0, 0], [0, 0]])
        return columns[gen]

    def count(self, result, frame_len, bank=None):
        """Add one header to the counter of its result."""
        bank = self.active if bank is None else bank
        if result.hit and not result.error:
            gen = self.record(bank, result.rule_id).gen
            column = self._column(result.rule_id, gen)
        else:
            column = self._column(DEFAULT_RULE, 0)
        column[0] = min(column[0] + 1, PACKET_MAX)
        column[1] = min(column[1] + frame_len, BYTE_MAX)

    def observe(self, fields, frame_len):
        """Classify one accepted header against the active bank and count it."""
        result = self.classify(fields)
        self.count(result, frame_len)
        return result

    # ------------------------------------------------------------------------
    # Vector budget
    # ------------------------------------------------------------------------

    def active_vectors(self, tile, chunk):
        key = (tile, chunk)
        if key not in self._active_vectors:
            self._active_vectors[key] = chunk_vectors(self.active, tile, chunk)
        return self._active_vectors[key]

    def budget_ok(self, bank_after, tiles):
        for tile in tiles:
            for chunk in range(TILE_CHUNKS):
                union = self.active_vectors(tile, chunk) | chunk_vectors(bank_after, tile, chunk)
                if len(union) > VECTORS_PER_CHUNK:
                    return False
        return True

    def budget_usage(self, tile):
        """Largest union of vectors over the chunk memories of one tile."""
        return max(len(self.active_vectors(tile, chunk) |
                       chunk_vectors(self.shadow, tile, chunk))
                   for chunk in range(TILE_CHUNKS))

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------

    def execute(self, words):
        """Run one command image against the shadow bank, in queue order."""
        opcode = words[0] & 0xF
        rule_id = (words[0] >> 16) & 0xFFF
        handler = {
            Op.INSERT: self._insert,
            Op.DELETE: self._delete,
            Op.MODIFY_ACTION: self._modify,
            Op.ADD_BOUNDARY: self._add_boundary,
            Op.REMOVE_BOUNDARY: self._remove_boundary,
            Op.ASSIGN_PROFILE: self._assign_profile,
            Op.COMMIT: self._commit,
            Op.READ_COUNTERS: self._read_counters,
            Op.RESTORE_BOUNDARY: self._restore_boundary,
        }.get(opcode)
        expected = Expected(Status.MALFORMED, opcode, rule_id, self.epoch)
        if handler is not None:
            outcome = handler(words, rule_id)
            if isinstance(outcome, Expected):
                expected = outcome
            else:
                expected.status = outcome
        expected.epoch = self.epoch
        return expected

    def _decode_rule(self, words):
        ipv6 = bool(words[0] >> 4 & 1)
        width = 4 if ipv6 else 1

        def address(first):
            return sum(words[first + i] << (32 * i) for i in range(width))

        return Rule(
            priority=words[1] & ((1 << PRIORITY_BITS) - 1),
            action=words[2],
            ipv6=ipv6,
            src_addr=(address(8), address(12)),
            dst_addr=(address(16), address(20)),
            src_port=(words[3] & 0xFFFF, words[3] >> 16),
            dst_port=(words[4] & 0xFFFF, words[4] >> 16),
            protocol=(words[5] & 0xFF, (words[5] >> 8) & 0xFF),
            meta=(words[5] >> 16, words[6] & 0xFFFF))

    def _insert(self, words, rule_id):
        rule = self._decode_rule(words)
        priority_bad = words[1] >> PRIORITY_BITS != 0
        if self.is_tile_rule(rule_id):
            if priority_bad or rule.src_port[0] > rule.src_port[1] or \
                    rule.dst_port[0] > rule.dst_port[1]:
                return Status.MALFORMED
            return self._insert_tile(rule_id, rule)
        if self.is_tcam_rule(rule_id):
            if priority_bad:
                return Status.MALFORMED
            return self._insert_tcam(rule_id, rule)
        return Status.MALFORMED

    def _insert_tile(self, rule_id, rule):
        tile, slot = divmod(rule_id, SLOTS)
        profile = self.shadow.profiles[tile]
        if profile == PROFILE_DISABLED:
            return Status.PROFILE_MISMATCH
        if profile == PROFILE_IPV4 and rule.ipv6:
            return Status.PROFILE_MISMATCH
        if profile == PROFILE_IPV6 and (not rule.ipv6 or tile % GANG_TILES):
            return Status.PROFILE_MISMATCH
        record = self.shadow.slots[tile][slot]
        if record.state == LIVE:
            return Status.SLOT_OCCUPIED
        if self.marked_field(FIELD_SRC) or self.marked_field(FIELD_DST):
            return Status.UNCORRECTABLE
        if not (self.shadow.on_boundaries(FIELD_SRC, *rule.src_port) and
                self.shadow.on_boundaries(FIELD_DST, *rule.dst_port)):
            return Status.RANGE_NOT_ON_BOUNDARIES
        after = self.shadow.copy()
        gen = 1 - self.active.slots[tile][slot].gen
        after.slots[tile][slot] = SlotRecord(LIVE, rule, rule.action, gen)
        if not self.budget_ok(after, self.target_tiles(self.shadow, tile)):
            return Status.NO_VECTOR_SPACE
        self.shadow = after
        self.counters.setdefault(rule_id, [[0, 0], [0, 0]])[gen] = [0, 0]
        return Status.DONE

    def _insert_tcam(self, rule_id, rule):
        entry = rule_id - TCAM_RULE_BASE
        if self.shadow.tcam[entry].state == LIVE:
            return Status.SLOT_OCCUPIED
        if self.active.tcam[entry].state == LIVE:
            return Status.TCAM_ENTRY_BUSY
        gen = 1 - self.active.tcam[entry].gen
        self.shadow.tcam[entry] = SlotRecord(LIVE, rule, rule.action, gen)
        self.counters.setdefault(rule_id, [[0, 0], [0, 0]])[gen] = [0, 0]
        return Status.DONE

    def _delete(self, words, rule_id):
        record = self.record(self.shadow, rule_id)
        if record is None:
            return Status.MALFORMED
        if self.is_tcam_rule(rule_id) and rule_id - TCAM_RULE_BASE in self.tcam_marks:
            # Poisoned bits are written zero whatever they held
            self.tcam_marks.discard(rule_id - TCAM_RULE_BASE)
            record.state = FREE
            record.gen = 0
            return Status.DONE
        if record.state == FREE:
            return Status.SLOT_EMPTY
        if self.is_tcam_rule(rule_id):
            record.state = FREE
            return Status.DONE
        tile, slot = divmod(rule_id, SLOTS)
        record.state = STALE
        after = self.shadow.copy()
        after.slots[tile][slot].state = FREE
        after.slots[tile][slot].residue = None
        tiles = self.target_tiles(self.shadow, tile)
        if not self.budget_ok(after, tiles):
            record.residue = self._partial_purge(tiles, slot)
            return Status.DONE_STALE
        self.shadow = after
        return Status.DONE

    def _partial_purge(self, tiles, slot):
        """Clean the vectors that hold the slot bit in ascending order of the
        lowest chunk value whose shadow entry holds each, each one only if
        the budget still holds after it. Returns the table entries of every
        chunk memory that keep the bit."""
        bit = 1 << slot
        residue = {}
        for tile in tiles:
            for chunk in range(TILE_CHUNKS):
                active = self.active_vectors(tile, chunk)
                entries = chunk_entries(self.shadow, tile, chunk)
                holders = {vector for vector in entries if vector & bit}
                for vector in sorted(holders, key=entries.index):
                    trial = [v & ~bit if v == vector else v for v in entries]
                    if len(active | set(trial)) <= VECTORS_PER_CHUNK:
                        entries = trial
                residue[(tile, chunk)] = frozenset(
                    index for index, vector in enumerate(entries) if vector & bit)
        return residue

    def _modify(self, words, rule_id):
        if rule_id == DEFAULT_RULE:
            self.shadow.default_action = words[2]
            return Status.DONE
        record = self.record(self.shadow, rule_id)
        if record is None:
            return Status.MALFORMED
        if record.state != LIVE:
            return Status.SLOT_EMPTY
        record.action = words[2]
        return Status.DONE

    def _add_boundary(self, words, rule_id):
        field_index = FIELD_DST if words[0] >> 5 & 1 else FIELD_SRC
        value = words[1] & 0xFFFF
        points = self.shadow.boundaries[field_index]
        if value == 0:
            return Status.MALFORMED
        if self.marked_field(field_index):
            return Status.UNCORRECTABLE
        if value in points:
            return Status.BOUNDARY_PRESENT
        if len(points) >= BOUNDARIES:
            return Status.BOUNDARY_LIST_FULL
        self._renumber_residues(field_index, split=bisect.bisect_right(points, value))
        bisect.insort(points, value)
        return Status.DONE

    def boundary_in_use(self, bank, field_index, value):
        """A shadow rule, live or stale, ends on either side of the boundary."""
        for tile in range(self.num_tiles):
            for record in bank.slots[tile]:
                if record.state == FREE:
                    continue
                if record.residue is not None:
                    merged = bank.boundaries[field_index].index(value)
                    held = record.residue.get(self.port_chunk_of(bank, tile, field_index), ())
                    if (merged in held) != (merged + 1 in held):
                        return True
                    continue
                lo, hi = record.rule.src_port if field_index == FIELD_SRC \
                    else record.rule.dst_port
                if (lo <= value - 1 <= hi) != (lo <= value <= hi):
                    return True
        return False

    def _remove_boundary(self, words, rule_id):
        field_index = FIELD_DST if words[0] >> 5 & 1 else FIELD_SRC
        value = words[1] & 0xFFFF
        points = self.shadow.boundaries[field_index]
        if self.marked_field(field_index):
            return Status.UNCORRECTABLE
        if value not in points:
            return Status.BOUNDARY_ABSENT
        if self.boundary_in_use(self.shadow, field_index, value):
            return Status.BOUNDARY_IN_USE
        self._renumber_residues(field_index, merge=points.index(value))
        points.remove(value)
        return Status.DONE

    def marked_field(self, field_index):
        return any(marked_field == field_index for marked_field, _ in self.boundary_marks)

    def _restore_boundary(self, words, rule_id):
        """Rewrite a marked record of the shadow list. The model keeps the
        list as its sorted values, so only the lost value itself can be
        restored, which leaves the list as it was."""
        field_index = FIELD_DST if words[0] >> 5 & 1 else FIELD_SRC
        value = words[1] & 0xFFFF
        position = (words[1] >> 16) & 0x7F
        points = self.shadow.boundaries[field_index]
        if words[1] >> 23 or (position == COUNT_POSITION and value > BOUNDARIES):
            return Status.MALFORMED
        if (field_index, position) not in self.boundary_marks:
            return Status.BOUNDARY_PRESENT

        def record(index):
            return points[index] if index < len(points) else 0

        def usable(index):
            return (field_index, index) not in self.boundary_marks

        if position == COUNT_POSITION:
            intact = all(usable(index) for index in range(BOUNDARIES))
            in_order = intact and (value == 0 or record(value - 1) != 0) and \
                (value == BOUNDARIES or record(value) == 0)
        else:
            below_ok = position == 0 or not usable(position - 1) or \
                (record(position - 1) != 0 and record(position - 1) < value)
            above = record(position + 1) if position + 1 < BOUNDARIES else 0
            above_ok = not usable(position + 1) or above == 0 or value < above
            zero_ok = value != 0 or above == 0
            in_order = below_ok and above_ok and zero_ok
        if not in_order:
            return Status.OUT_OF_ORDER
        lost = len(points) if position == COUNT_POSITION else record(position)
        assert value == lost, (f"model: restore of {value} at position {position} of field "
                               f"{field_index}, which held {lost}, is not modelled")
        self.boundary_marks.discard((field_index, position))
        return Status.DONE

    def port_chunk_of(self, bank, tile, field_index):
        """(tile, local chunk) of the port-interval chunk memory of a rule
        held in tile, for an IPv4 tile or an IPv6 gang lead."""
        if bank.profiles[tile] == PROFILE_IPV6:
            return tile + GANG_TILES - 1, 32 + field_index - 2 * TILE_CHUNKS
        return tile, 8 + field_index

    def _renumber_residues(self, field_index, split=None, merge=None):
        """Follow a boundary split of interval `split`, or the merge of
        interval `merge` with the next, in the residues of stale slots."""
        for tile in range(self.num_tiles):
            key = self.port_chunk_of(self.shadow, tile, field_index)
            for record in self.shadow.slots[tile]:
                if record.state == FREE or record.residue is None or key not in record.residue:
                    continue
                renumbered = set()
                for index in record.residue[key]:
                    if split is not None:
                        renumbered |= {index, index + 1} if index == split \
                            else {index + (index > split)}
                    else:
                        renumbered.add(index - (index > merge))
                record.residue[key] = frozenset(renumbered)

    def _assign_profile(self, words, rule_id):
        tile = rule_id // SLOTS
        profile = words[1] & 3
        whole_gang = bool(words[1] >> 2 & 1)
        if tile >= self.num_tiles or profile == 3:
            return Status.MALFORMED
        if profile == PROFILE_IPV6 and not whole_gang:
            return Status.GANG_NOT_ALIGNED
        if whole_gang and (tile % GANG_TILES or tile + GANG_TILES > self.num_tiles):
            return Status.GANG_NOT_ALIGNED
        if not whole_gang and self.shadow.profiles[tile] == PROFILE_IPV6:
            return Status.GANG_NOT_ALIGNED
        tiles = self.gang_tiles(tile) if whole_gang else [tile]
        for member in tiles:
            self.shadow.profiles[member] = profile
            for record in self.shadow.slots[member]:
                record.state = FREE
                record.rule = None
                record.gen = 0
                record.residue = None
        return Status.DONE

    def _commit(self, words, rule_id):
        self.active = self.shadow.copy()
        self.epoch = (self.epoch + 1) % EPOCH_MODULO
        self.commits += 1
        self._active_vectors = {}
        return Status.DONE

    def _read_counters(self, words, rule_id):
        if rule_id != DEFAULT_RULE and not self.is_tile_rule(rule_id) and \
                not self.is_tcam_rule(rule_id):
            return Status.MALFORMED
        columns = self.counters.pop(rule_id, [[0, 0], [0, 0]])
        gen_active = gen_shadow = 0
        if rule_id != DEFAULT_RULE:
            gen_active = self.record(self.active, rule_id).gen
            gen_shadow = self.record(self.shadow, rule_id).gen
        return Expected(Status.DONE, Op.READ_COUNTERS, rule_id, self.epoch,
                        gen_active, gen_shadow,
                        counts=((columns[0][0], columns[0][1]), (columns[1][0], columns[1][1])))


# ============================================================================
# Error semantics
# ============================================================================

# Dependence of a header on a record: a predicate over (fields, bank, model),
# where bank is the bank the header is classified under
EVERY_HEADER = None


@dataclass
class ErrorWindow:
    """Headers that may, or must, get the error result while a record is bad.
    The window is given in header sequence numbers, or in acceptance cycles
    when by_cycle is set. last is inclusive, and None leaves it open."""
    name: str
    first: int = 0
    last: int = None
    depends: object = EVERY_HEADER
    certain: bool = False
    any_action: bool = False
    silent: bool = False
    by_cycle: bool = False

    def covers(self, accepted):
        point = accepted.cycle if self.by_cycle else accepted.seq
        return point >= self.first and (self.last is None or point <= self.last)

    def applies(self, accepted, bank, model):
        if not self.covers(accepted):
            return False
        return self.depends is EVERY_HEADER or self.depends(accepted.fields, bank, model)


def header_chunks(fields, bank):
    """Chunk values a tile reads for an IPv4 header, in chunk order."""
    if fields.l3 != L3_IPV4:
        return []
    return fields.v4_chunks(bank.interval(FIELD_SRC, fields.src_port),
                            bank.interval(FIELD_DST, fields.dst_port))


def rule_chunk_words(rule, bank):
    """Chunk-table words an exact IPv4 tile rule writes, as (chunk, word) pairs.
    Word a of a chunk table holds entries a and a + 128."""
    words = set()
    for chunk in range(TILE_CHUNKS):
        key = chunk_cover(rule, chunk, False, bank)
        for value in range(CHUNK_VALUES):
            if _covers(key, value):
                words.add((chunk, value % 128))
    return words


def reads_chunk_words(words):
    """Predicate: the header reads one of the given chunk-table words."""
    def depends(fields, bank, model):
        return any((chunk, value % 128) in words
                   for chunk, value in enumerate(header_chunks(fields, bank)))
    return depends


def reads_rule_vectors(rule):
    """Predicate: the header reads a vector that holds the rule's slot bit in
    some chunk, which for an exact rule is any header sharing one chunk value."""
    def depends(fields, bank, model):
        return any(_covers(chunk_cover(rule, chunk, False, bank), value)
                   for chunk, value in enumerate(header_chunks(fields, bank)))
    return depends


def reads_rule_vector(rule, chunk):
    """Predicate: the header reads the vector that holds the rule's slot bit
    in one chunk of the rule's tile."""
    def depends(fields, bank, model):
        values = header_chunks(fields, bank)
        return chunk < len(values) and _covers(chunk_cover(rule, chunk, False, bank),
                                               values[chunk])
    return depends


def in_bank(bank_index):
    """Predicate: the header is classified under the given bank."""
    def depends(fields, bank, model):
        return model.epoch % 2 == bank_index
    return depends


class ErrorModel(Model):
    """Model with the error result, bad action words, marked counter words and
    commands refused for an uncorrectable read. Error windows and counter
    flips are planned by the test, since which header meets a bad record is
    decided by the injection that the test arms."""

    def __init__(self, num_tiles=12, tcam_entries=64, windows=(), counter_flips=None):
        super().__init__(num_tiles, tcam_entries)
        self.windows = list(windows)
        self.counter_flips = dict(counter_flips or {})
        self.bad_counters = set()
        self.bad_action_pending = False
        self.bad_profile_pending = False
        self.bad_metadata_pending = False
        self.bad_vector_pending = False

    def reset(self):
        super().reset()
        self.bad_counters = set()
        self.bad_profiles = set()
        self.active_bad_profiles = set()
        self.bad_metadata = set()
        self.bad_vector_tiles = set()

    def error_result(self, bank=None, epoch=None):
        bank = self.active if bank is None else bank
        epoch = self.epoch if epoch is None else epoch
        return Result(hit=0, rule_id=DEFAULT_RULE, action=bank.default_action,
                      epoch=epoch, error=1)

    # ------------------------------------------------------------------------
    # Results
    # ------------------------------------------------------------------------

    def expect_header(self, accepted):
        """Allowed results of one header, the preferred first, and whether any
        action word is allowed in an error result."""
        correct = self.classify(accepted.fields)
        if self.active_bad_profiles:
            return [self.error_result()], False, False
        if correct.hit and getattr(self.record(self.active, correct.rule_id), "bad_action",
                                   False):
            return [self.error_result()], False, False
        error = self.error_result()
        applying = [window for window in self.windows
                    if window.applies(accepted, self.active, self)]
        if any(window.silent for window in applying):
            return [correct, error], any(window.any_action for window in applying), True
        any_action = any(window.any_action for window in applying)
        if any(window.certain for window in applying):
            return [error], any_action, False
        if applying:
            return [correct, error], any_action, False
        return [correct], False, False

    def count_header(self, accepted, result):
        """Count a header as the result it got, and apply a planned counter flip."""
        self.count(result, accepted.header.frame_len)
        flip = self.counter_flips.get(accepted.seq)
        if flip:
            rule_id = result.rule_id if result.hit and not result.error else DEFAULT_RULE
            self.bad_counters.add(rule_id)

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------

    def refuse(self, words):
        """Completion of a command refused for an uncorrectable read."""
        return Expected(Status.UNCORRECTABLE, words[0] & 0xF, (words[0] >> 16) & 0xFFF,
                        self.epoch)

    def leave_stale(self, words):
        """A delete whose purge met an uncorrectable read: the shadow record is
        cleared and the slot stays stale."""
        rule_id = (words[0] >> 16) & 0xFFF
        record = self.record(self.shadow, rule_id)
        assert record is not None and record.state != FREE, \
            f"model: stale delete of rule {rule_id} that is not in the shadow bank"
        record.state = STALE
        return Expected(Status.DONE_STALE, Op.DELETE, rule_id, self.epoch)

    def execute(self, words):
        opcode = words[0] & 0xF
        rule_id = (words[0] >> 16) & 0xFFF
        if self.needs_bad_profile(words):
            return self.refuse(words)
        if self.meets_bad_metadata(words) or self.meets_bad_vector(words):
            return self.refuse_on_metadata(words)
        bad_action = self.bad_action_pending and opcode in (Op.INSERT, Op.MODIFY_ACTION)
        if bad_action:
            self.bad_action_pending = False
        expected = super().execute(words)
        if opcode in (Op.INSERT, Op.MODIFY_ACTION) and expected.status == Status.DONE \
                and rule_id != DEFAULT_RULE:
            self.record(self.shadow, rule_id).bad_action = bad_action
        if opcode == Op.ASSIGN_PROFILE and expected.status == Status.DONE:
            tiles = self.gang_tiles(rule_id // SLOTS) if words[1] >> 2 & 1 \
                else [rule_id // SLOTS]
            self.bad_profiles -= set(tiles)
            self.bad_vector_tiles -= set(tiles)
            if self.bad_profile_pending:
                self.bad_profile_pending = False
                self.bad_profiles.add(min(tiles))
        if self.bad_metadata_pending and opcode == Op.INSERT and expected.status == Status.DONE:
            self.bad_metadata_pending = False
            self.bad_metadata |= set(self.target_tiles(self.shadow, rule_id // SLOTS))
        if self.bad_vector_pending and opcode == Op.INSERT and expected.status == Status.DONE:
            self.bad_vector_pending = False
            self.bad_vector_tiles |= set(self.target_tiles(self.shadow, rule_id // SLOTS))
        if opcode == Op.COMMIT:
            # The resync copies the new active words, errors included, into
            # the other bank, so both banks then hold the bad profiles
            self.active_bad_profiles = set(self.bad_profiles)
        return expected

    def meets_bad_metadata(self, words):
        """An insert or delete whose lanes load an uncorrectable metadata word."""
        opcode = words[0] & 0xF
        rule_id = (words[0] >> 16) & 0xFFF
        if opcode not in (Op.INSERT, Op.DELETE) or not self.is_tile_rule(rule_id):
            return False
        tile = rule_id // SLOTS
        return bool(self.bad_metadata & set(self.target_tiles(self.shadow, tile)))

    def meets_bad_vector(self, words):
        """A delete in a tile whose shadow bank references an uncorrectable
        vector. A purge reads every vector the shadow bank references. An
        insert reads only the vectors of its own entries, which the model does
        not track, so the tests insert nothing into such a tile."""
        opcode = words[0] & 0xF
        rule_id = (words[0] >> 16) & 0xFFF
        if opcode != Op.DELETE or not self.is_tile_rule(rule_id):
            return False
        tile = rule_id // SLOTS
        return bool(self.bad_vector_tiles & set(self.target_tiles(self.shadow, tile)))

    def refuse_on_metadata(self, words):
        """The checks before the table reads still apply. An insert that
        passes them is refused, and a delete leaves its slot stale."""
        shadow = self.shadow.copy()
        counters = copy.deepcopy(self.counters)
        expected = super().execute(words)
        if expected.status not in (Status.DONE, Status.DONE_STALE, Status.NO_VECTOR_SPACE):
            return expected
        self.shadow = shadow
        self.counters = counters
        if words[0] & 0xF == Op.DELETE:
            return self.leave_stale(words)
        return self.refuse(words)

    def rebuild_metadata(self):
        self.bad_metadata = set()

    def needs_bad_profile(self, words):
        """The command needs a shadow profile that is uncorrectable, after
        the checks that come before it."""
        if not self.bad_profiles:
            return False
        opcode = words[0] & 0xF
        rule_id = (words[0] >> 16) & 0xFFF
        tile = rule_id // SLOTS
        if opcode == Op.INSERT:
            priority_bad = words[1] >> PRIORITY_BITS != 0
            ranges_bad = (words[3] & 0xFFFF) > words[3] >> 16 or \
                (words[4] & 0xFFFF) > words[4] >> 16
            return self.is_tile_rule(rule_id) and not priority_bad and not ranges_bad and \
                tile in self.bad_profiles
        if opcode == Op.DELETE:
            return self.is_tile_rule(rule_id) and tile in self.bad_profiles
        if opcode == Op.ADD_BOUNDARY:
            return words[1] & 0xFFFF != 0
        if opcode == Op.REMOVE_BOUNDARY:
            return True
        if opcode == Op.ASSIGN_PROFILE:
            in_gang = tile < self.num_tiles // GANG_TILES * GANG_TILES
            return tile < self.num_tiles and words[1] & 3 != 3 and not words[1] >> 2 & 1 and \
                tile in self.bad_profiles and in_gang
        return False

    def _read_counters(self, words, rule_id):
        expected = super()._read_counters(words, rule_id)
        if isinstance(expected, Expected) and expected.status == Status.DONE and \
                rule_id in self.bad_counters:
            self.bad_counters.discard(rule_id)
            return Expected(Status.UNCORRECTABLE, Op.READ_COUNTERS, rule_id, self.epoch)
        return expected
