# ============================================================================
# engine_model.py : reference vector sets, counts and budget for the engine
# ============================================================================

from dataclasses import dataclass, field

SLOTS        = 256
TILE_CHUNKS  = 13
GANG_TILES   = 3
VEC_IDS      = 64
TABLE_WORDS  = 128
MAX_BOUNDS   = 127

PROFILE_DISABLED = 0
PROFILE_IPV4     = 1
PROFILE_IPV6     = 2

# Statuses
DONE                    = 0
DONE_STALE              = 1
SLOT_OCCUPIED           = 2
SLOT_EMPTY              = 3
NO_VECTOR_SPACE         = 4
RANGE_NOT_ON_BOUNDARIES = 5
BOUNDARY_LIST_FULL      = 6
BOUNDARY_PRESENT        = 7
BOUNDARY_ABSENT         = 8
BOUNDARY_IN_USE         = 9
PROFILE_MISMATCH        = 10
GANG_NOT_ALIGNED        = 11
TCAM_ENTRY_BUSY         = 12
UNCORRECTABLE           = 13
MALFORMED               = 14

# Opcodes
OP_INSERT          = 1
OP_DELETE          = 2
OP_MODIFY_ACTION   = 3
OP_ADD_BOUNDARY    = 4
OP_REMOVE_BOUNDARY = 5
OP_ASSIGN_PROFILE  = 6
OP_COMMIT          = 7
OP_READ_COUNTERS   = 8


class SignatureSystem:
    """Stored signatures as equations in the slot constants. Signatures are
    linear over GF(2) with one constant per slot, so every stored
    (vector, signature) pair says that the constants of the vector's slots
    XOR to the signature. The constants themselves are not given, so a pair
    is checked against the pairs taken before it, from every lane and tile."""

    def __init__(self):
        self.rows = {}
        self.pairs = []
        self.compared = 0

    def add(self, vector, sig):
        """Take one pair. Returns None when it agrees with the earlier pairs,
        else the earlier pairs whose vectors XOR to this vector."""
        original = (vector, sig)
        combo = 0
        while vector:
            top = vector.bit_length() - 1
            if top not in self.rows:
                self.rows[top] = (vector, sig, combo | 1 << len(self.pairs))
                self.pairs.append(original)
                return None
            row_vector, row_sig, row_combo = self.rows[top]
            vector ^= row_vector
            sig ^= row_sig
            combo ^= row_combo
        self.compared += 1
        if sig == 0:
            return None
        return [self.pairs[i] for i in range(len(self.pairs)) if combo >> i & 1]


@dataclass
class Rule:
    """A tile rule with byte-wise ternary fields and inclusive port ranges."""
    ipv6: bool = False
    prio: int = 0
    action: int = 0
    src_value: int = 0
    src_mask: int = 0
    dst_value: int = 0
    dst_mask: int = 0
    src_ports: tuple = (0, 0xFFFF)
    dst_ports: tuple = (0, 0xFFFF)
    proto_value: int = 0
    proto_mask: int = 0
    meta_value: int = 0
    meta_mask: int = 0

    def words(self, opcode, rule_id):
        """Command image words of an insert."""
        w = [0] * 32
        w[0] = opcode | (int(self.ipv6) << 4) | (rule_id << 16)
        w[1] = self.prio
        w[2] = self.action
        w[3] = self.src_ports[0] | (self.src_ports[1] << 16)
        w[4] = self.dst_ports[0] | (self.dst_ports[1] << 16)
        w[5] = self.proto_value | (self.proto_mask << 8) | (self.meta_value << 16)
        w[6] = self.meta_mask
        for i in range(4):
            w[8 + i]  = (self.src_value >> (32 * i)) & 0xFFFFFFFF
            w[12 + i] = (self.src_mask >> (32 * i)) & 0xFFFFFFFF
            w[16 + i] = (self.dst_value >> (32 * i)) & 0xFFFFFFFF
            w[20 + i] = (self.dst_mask >> (32 * i)) & 0xFFFFFFFF
        return w


def interval_index(bounds, port):
    return sum(1 for b in bounds if b <= port)


def chunk_cover(rule, chunk, bounds):
    """Set of chunk values (0..255) that a rule covers in key chunk `chunk`
    (IPv4 chunk 0-12 or IPv6 chunk 0-38)."""
    def ternary(value, mask):
        return {v for v in range(256) if (v ^ value) & mask == 0}

    def ports(field_name, rng):
        lo = interval_index(bounds[field_name], rng[0])
        hi = interval_index(bounds[field_name], rng[1])
        return set(range(lo, hi + 1))

    if not rule.ipv6:
        if chunk < 4:
            sh = 24 - 8 * chunk
            return ternary((rule.src_value >> sh) & 0xFF, (rule.src_mask >> sh) & 0xFF)
        if chunk < 8:
            sh = 24 - 8 * (chunk - 4)
            return ternary((rule.dst_value >> sh) & 0xFF, (rule.dst_mask >> sh) & 0xFF)
        if chunk == 8:
            return ports("src", rule.src_ports)
        if chunk == 9:
            return ports("dst", rule.dst_ports)
        if chunk == 10:
            return ternary(rule.proto_value, rule.proto_mask)
        if chunk == 11:
            return ternary(rule.meta_value >> 8, rule.meta_mask >> 8)
        return ternary(rule.meta_value & 0xFF, rule.meta_mask & 0xFF)
    if chunk < 16:
        sh = 120 - 8 * chunk
        return ternary((rule.src_value >> sh) & 0xFF, (rule.src_mask >> sh) & 0xFF)
    if chunk < 32:
        sh = 120 - 8 * (chunk - 16)
        return ternary((rule.dst_value >> sh) & 0xFF, (rule.dst_mask >> sh) & 0xFF)
    if chunk == 32:
        return ports("src", rule.src_ports)
    if chunk == 33:
        return ports("dst", rule.dst_ports)
    if chunk == 34:
        return ternary(rule.proto_value, rule.proto_mask)
    if chunk == 35:
        return ternary(rule.meta_value >> 8, rule.meta_mask >> 8)
    if chunk == 36:
        return ternary(rule.meta_value & 0xFF, rule.meta_mask & 0xFF)
    return set(range(256))


@dataclass
class Bank:
    """Rule state of one bank: per tile, slot -> (rule, live). A stale slot
    that a purge has partly cleaned has a residue, (tile, slot) -> {(tile,
    chunk): table entries that still hold its bit}. Without one its bit is
    set on the whole cover of its rule."""
    profile: list
    slots: dict = field(default_factory=dict)
    bounds: dict = field(default_factory=lambda: {"src": [], "dst": []})
    residue: dict = field(default_factory=dict)

    def copy(self):
        b = Bank(list(self.profile))
        b.slots = {k: dict(v) for k, v in self.slots.items()}
        b.bounds = {"src": list(self.bounds["src"]), "dst": list(self.bounds["dst"])}
        b.residue = {k: dict(v) for k, v in self.residue.items()}
        return b


class EngineModel:
    """Independent model of what the shadow and active chunk tables must
    hold: for every (tile, chunk, value) the set of slots whose rule, live or
    stale, covers that value."""

    def __init__(self, num_tiles):
        self.num_tiles = num_tiles
        self.shadow = Bank([PROFILE_IPV4] * num_tiles)
        for t in range(num_tiles):
            self.shadow.slots[t] = {}
        self.active = self.shadow.copy()

        # Outcome of the last partial purge per chunk memory, one flag per
        # holder in the order taken (True when cleaned)
        self.purge_log = []

    # ------------------------------------------------------------------
    # Vector sets
    # ------------------------------------------------------------------
    def tile_chunk_key(self, bank, tile, chunk):
        """(family, key chunk) a tile chunk holds, or None when unused."""
        prof = bank.profile[tile]
        if prof == PROFILE_IPV4:
            return (False, chunk)
        if prof == PROFILE_IPV6:
            return (True, (tile % GANG_TILES) * TILE_CHUNKS + chunk)
        return None

    def owner_tile(self, bank, tile):
        """Tile whose slots feed this tile's vectors (gang lead for IPv6)."""
        if bank.profile[tile] == PROFILE_IPV6:
            return tile - tile % GANG_TILES
        return tile

    def vectors(self, bank, tile, chunk):
        """List of 256 slot sets, one per chunk value."""
        sets = [0] * 256
        if self.tile_chunk_key(bank, tile, chunk) is None:
            return sets
        _, key_chunk = self.tile_chunk_key(bank, tile, chunk)
        owner = self.owner_tile(bank, tile)
        for slot, (rule, _live) in bank.slots[owner].items():
            if (owner, slot) in bank.residue:
                cover = bank.residue[(owner, slot)].get((tile, chunk), ())
            else:
                cover = chunk_cover(rule, key_chunk, bank.bounds)
            for v in cover:
                sets[v] |= 1 << slot
        return sets

    def budget_ok(self, tile, chunk, after_bank):
        """Vector budget of section 7.3 for one chunk memory."""
        act = set(self.vectors(self.active, tile, chunk))
        aft = set(self.vectors(after_bank, tile, chunk))
        return len(act | aft | {0}) <= VEC_IDS

    def fits(self, after_bank, tiles):
        return all(self.budget_ok(t, c, after_bank) for t in tiles for c in range(TILE_CHUNKS))

    def port_chunk(self, bank, tile, chunk):
        """Field name of a port-interval chunk memory, else None."""
        key = self.tile_chunk_key(bank, tile, chunk)
        if key is None:
            return None
        ipv6, key_chunk = key
        return {8: "src", 9: "dst"}.get(key_chunk) if not ipv6 else \
            {32: "src", 33: "dst"}.get(key_chunk)

    def target_tiles(self, tile, ipv6):
        return [tile + i for i in range(GANG_TILES)] if ipv6 else [tile]

    # ------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------
    def insert(self, tile, slot, rule):
        """Expected status of a tile insert, applied when DONE."""
        prof = self.shadow.profile[tile]
        if (prof == PROFILE_DISABLED or (prof == PROFILE_IPV4 and rule.ipv6) or
                (prof == PROFILE_IPV6 and (not rule.ipv6 or tile % GANG_TILES))):
            return PROFILE_MISMATCH
        cur = self.shadow.slots[tile].get(slot)
        if cur is not None and cur[1]:
            return SLOT_OCCUPIED
        for name, rng in (("src", rule.src_ports), ("dst", rule.dst_ports)):
            b = self.shadow.bounds[name]
            if not ((rng[0] == 0 or rng[0] in b) and (rng[1] == 0xFFFF or rng[1] + 1 in b)):
                return RANGE_NOT_ON_BOUNDARIES
        # A stale slot is judged on the final state only, old bits all gone
        after = self.shadow.copy()
        after.slots[tile][slot] = (rule, True)
        after.residue.pop((tile, slot), None)
        if not self.fits(after, self.target_tiles(tile, rule.ipv6)):
            return NO_VECTOR_SPACE
        self.shadow = after
        return DONE

    def delete(self, tile, slot):
        """Expected status of a delete."""
        self.purge_log = []
        cur = self.shadow.slots[tile].get(slot)
        if cur is None:
            return SLOT_EMPTY
        rule = cur[0]
        self.shadow.slots[tile][slot] = (rule, False)
        tiles = self.target_tiles(tile, rule.ipv6)

        # Full purge
        full = self.shadow.copy()
        del full.slots[tile][slot]
        full.residue.pop((tile, slot), None)
        if self.fits(full, tiles):
            self.shadow = full
            return DONE

        # Partial purge, holders by their lowest shadow entry
        bit = 1 << slot
        residue = {}
        for t in tiles:
            for c in range(TILE_CHUNKS):
                active = set(self.vectors(self.active, t, c)) | {0}
                entries = self.vectors(self.shadow, t, c)
                holders = {v for v in entries if v & bit}
                outcome = []
                for vec in sorted(holders, key=entries.index):
                    trial = [v & ~bit if v == vec else v for v in entries]
                    cleaned = len(active | set(trial)) <= VEC_IDS
                    if cleaned:
                        entries = trial
                    outcome.append(cleaned)
                self.purge_log.append(((t, c), outcome))
                residue[(t, c)] = frozenset(i for i, v in enumerate(entries) if v & bit)
        self.shadow.residue[(tile, slot)] = residue
        return DONE_STALE

    def residue_count(self, tile, slot):
        """Chunk-table entries of the target that still hold a stale bit."""
        cur = self.shadow.slots[tile].get(slot)
        if cur is None:
            return 0
        if (tile, slot) in self.shadow.residue:
            return sum(len(r) for r in self.shadow.residue[(tile, slot)].values())
        return None

    def shift_residues(self, name, split=None, merge=None):
        """Renumber the interval entries that stale residues hold when a
        boundary splits interval `split` or merges `merge` with the next."""
        def renumber(values):
            out = set()
            for i in values:
                if split is not None:
                    out |= {i, i + 1} if i == split else {i + (i > split)}
                else:
                    out.add(i - (i > merge))
            return frozenset(out)

        for residue in self.shadow.residue.values():
            for (t, c), values in residue.items():
                if self.port_chunk(self.shadow, t, c) == name:
                    residue[(t, c)] = renumber(values)

    def port_tables(self, bank):
        """(tile, chunk) of every port-interval table for a field pair."""
        out = []
        for t in range(self.num_tiles):
            if bank.profile[t] == PROFILE_IPV4:
                out.append((t, 8, 9))
            elif bank.profile[t] == PROFILE_IPV6 and t % GANG_TILES == 2:
                out.append((t, 6, 7))
        return out

    def add_boundary(self, dst, value):
        name = "dst" if dst else "src"
        b = self.shadow.bounds[name]
        if value == 0:
            return MALFORMED
        if value in b:
            return BOUNDARY_PRESENT
        if len(b) >= MAX_BOUNDS:
            return BOUNDARY_LIST_FULL
        self.shift_residues(name, split=interval_index(b, value))
        b.append(value)
        b.sort()
        return DONE

    def remove_boundary(self, dst, value):
        name = "dst" if dst else "src"
        b = self.shadow.bounds[name]
        if value not in b:
            return BOUNDARY_ABSENT
        k = b.index(value)
        for t, src_chunk, dst_chunk in self.port_tables(self.shadow):
            sets = self.vectors(self.shadow, t, dst_chunk if dst else src_chunk)
            if sets[k] != sets[k + 1]:
                return BOUNDARY_IN_USE
        self.shift_residues(name, merge=k)
        b.remove(value)
        return DONE

    def assign_profile(self, tile, profile, gang):
        if tile >= self.num_tiles or profile == 3:
            return MALFORMED
        if ((profile == PROFILE_IPV6 and not gang) or
                (gang and (tile % GANG_TILES or tile + GANG_TILES > self.num_tiles)) or
                (not gang and self.shadow.profile[tile] == PROFILE_IPV6)):
            return GANG_NOT_ALIGNED
        tiles = range(tile, tile + GANG_TILES) if gang else [tile]
        for t in tiles:
            self.shadow.profile[t] = profile
            self.shadow.slots[t] = {}
            for key in [k for k in self.shadow.residue if k[0] == t]:
                del self.shadow.residue[key]
        return DONE

    def commit(self):
        self.active = self.shadow.copy()
        return DONE
