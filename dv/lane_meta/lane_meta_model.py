# ============================================================================
# lane_meta_model.py : word model of the lane metadata RAMs
# ============================================================================

LANE_PAIRS   = 32
INIT_COUNT   = 256
CLEAN        = 0
SINGLE       = 1
DOUBLE       = 2


def flip_weight(mask):
    """Error left by an injection mask, which reaches check bits 6:0"""
    bits = bin(mask & 0x7F).count("1")
    return {0: CLEAN, 1: SINGLE}.get(bits, DOUBLE)


class LaneMetaModel:
    def __init__(self, tiles, ids):
        self.tiles = tiles
        self.ids = ids
        self.counts = [[[0, 0] for _ in range(ids)] for _ in range(tiles)]
        self.sigs = [[0] * ids for _ in range(tiles)]
        self.errors = [[CLEAN] * ids for _ in range(tiles)]
        self.rebuild = None
        for tile in range(tiles):
            self.counts[tile][0] = [INIT_COUNT, INIT_COUNT]

    # ========================================================================
    # Sequences
    # ========================================================================

    def writeback(self, tile, counts, sigs, inject_pair=None, mask=0):
        for vector_id in range(self.ids):
            self.counts[tile][vector_id] = [counts[0][vector_id], counts[1][vector_id]]
            self.sigs[tile][vector_id] = sigs[vector_id]
            self.errors[tile][vector_id] = CLEAN
        if inject_pair is not None:
            for half in range(2):
                self.errors[tile][2 * inject_pair + half] = flip_weight(mask)

    def resync(self, shadow):
        active = 1 - shadow
        for tile in range(self.tiles):
            for vector_id in range(self.ids):
                self.read(tile, vector_id)
                if self.errors[tile][vector_id] == SINGLE:
                    self.errors[tile][vector_id] = CLEAN
                if self.errors[tile][vector_id] == CLEAN:
                    counts = self.counts[tile][vector_id]
                    counts[shadow] = counts[active]

    def rebuild_write(self, tile, pair, counts, sigs):
        for half in range(2):
            vector_id = 2 * pair + half
            self.counts[tile][vector_id] = list(counts[half])
            self.sigs[tile][vector_id] = sigs[half]
            self.errors[tile][vector_id] = CLEAN
        self.rebuild = None

    # ========================================================================
    # Reads
    # ========================================================================

    def read(self, tile, vector_id):
        """Error of one half as a read finds it, holding the first bad word"""
        error = self.errors[tile][vector_id]
        if error == DOUBLE and self.rebuild is None:
            self.rebuild = (tile, vector_id >> 1)
        return error

    def word(self, tile, pair):
        """Expected load answer of one pair: counts by half and bank, the
        signatures and whether either half is uncorrectable"""
        ids = (2 * pair, 2 * pair + 1)
        counts = [list(self.counts[tile][vector_id]) for vector_id in ids]
        sigs = [self.sigs[tile][vector_id] for vector_id in ids]
        bad = any(self.errors[tile][vector_id] == DOUBLE for vector_id in ids)
        return counts, sigs, bad

    def step(self, vector_id, tiles=None):
        """Counts of one scrub step over the given tiles, with the single-bit
        halves corrected"""
        corrected = uncorrectable = 0
        for tile in (range(self.tiles) if tiles is None else tiles):
            error = self.read(tile, vector_id)
            if error == SINGLE:
                corrected += 1
                self.errors[tile][vector_id] = CLEAN
            elif error == DOUBLE:
                uncorrectable += 1
        return corrected, uncorrectable
