# ============================================================================
# dacl_structs.py : bit packing of the dacl_pkg records used by the tests
# ============================================================================

"""Packed-struct layouts of dacl_pkg, most significant field first."""


class Struct:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        word = int(word)
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


def pack_array(struct_width, words):
    """Packed array [n-1:0] of equal-width elements, element 0 lowest."""
    result = 0
    for index, word in enumerate(words):
        result |= int(word) << (index * struct_width)
    return result


def unpack_array(struct_width, count, word):
    word = int(word)
    mask = (1 << struct_width) - 1
    return [(word >> (index * struct_width)) & mask for index in range(count)]


SLOTS = 256
TILE_CHUNKS = 13
GANG_CHUNKS = 39
VEC_IDS = 64

L3_NONE, L3_IPV4, L3_IPV6 = 0, 1, 2
PROFILE_DISABLED, PROFILE_IPV4, PROFILE_IPV6 = 0, 1, 2
VEC_NOP, VEC_READ_SET, VEC_COMPARE, VEC_WRITE = 0, 1, 2, 3
TBL_CHUNK_L, TBL_CHUNK_E, TBL_VECTOR, TBL_SLOT_RECORD = 0, 1, 2, 4
TBL_CHUNK_BOTH = 14
TCAM_RULE_BASE = 3072
DEFAULT_RULE_ID = 4095

PIPE_TAG = Struct(("error", 1), ("hdr_valid", 1), ("maint_valid", 1), ("epoch", 8), ("l3", 2),
                  ("frame_len", 16))
CHUNK_REQ = Struct(("rd_en", 1), ("rd_addr", 7), ("wr_en", 1), ("wr_addr", 7),
                   ("wr_mask", 4), ("wr_poison", 4), ("wr_data", 24))
CHUNK_RSP = Struct(("repair_busy", 1), ("rd_valid", 1), ("rd_data", 24), ("rd_uncorrectable", 4))
VEC_REQ = Struct(("op", 2), ("id", 6), ("bit_value", 1), ("slot", 8))
VEC_RSP = Struct(("valid", 1), ("equal", 1), ("changed", 1), ("uncorrectable", 1))
ERR_INJECT = Struct(("data", 1), ("armed", 1), ("table_id", 4), ("tile", 4), ("flip_mask", 8))
ERR_REPORT = Struct(("corrected_count", 6), ("uncorrectable_count", 6), ("correctable", 1), ("uncorrectable", 1), ("table_id", 4),
                    ("address", 16))
SCRUB_REQ = Struct(("valid", 1), ("table_id", 4), ("address", 16))
SCRUB_RSP = Struct(("done", 1), ("corrected", 6), ("uncorrectable", 6))
TILE_ERR_REPORT = Struct(("corrected_count", 8), ("uncorrectable_count", 8), ("correctable", 1),
                         ("uncorrectable", 1), ("corrected_table_id", 4),
                         ("corrected_address", 16), ("uncorrectable_table_id", 4),
                         ("uncorrectable_address", 16))
TILE_SCRUB_RSP = Struct(("done", 1), ("corrected", 8), ("uncorrectable", 8))
SLOT_RECORD = Struct(("valid", 1), ("stale", 1), ("prio", 14), ("action_col", 1),
                     ("counter_gen", 1))
WINNER = Struct(("hit", 1), ("error", 1), ("rule_id", 12), ("prio", 14),
                ("action_col", 1), ("counter_gen", 1))
RECORD_WR = Struct(("wr_en", 1), ("tile", 4), ("slot", 8), ("record", 18))
RECORD_RD = Struct(("rd_en", 1), ("tile", 4), ("slot", 8))
RECORD_RSP = Struct(("valid", 1), ("bank1", 18), ("bank0", 18), ("uncorrectable", 1))


def half_index(entry, bank):
    """Position of [entry][bank] in a packed [1:0][1:0] array."""
    return 2 * entry + bank


def pack_chunk_word(ids):
    """ids[entry][bank] -> chunk_word_t."""
    word = 0
    for entry in range(2):
        for bank in range(2):
            word |= ids[entry][bank] << (6 * half_index(entry, bank))
    return word


def unpack_chunk_word(word):
    return [[(word >> (6 * half_index(entry, bank))) & 0x3F for bank in range(2)]
            for entry in range(2)]


def pack_lookup_key(l3, v6_chunks, v4_chunks):
    v6 = pack_array(8, v6_chunks)
    v4 = pack_array(8, v4_chunks)
    return (l3 << (8 * (GANG_CHUNKS + TILE_CHUNKS))) | (v6 << (8 * TILE_CHUNKS)) | v4
