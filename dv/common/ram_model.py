# ============================================================================
# ram_model.py : cycle models of the RAM wrappers
# ============================================================================


class RamSpModel:
    """One port. A read returns data after the edge and holds it until the
    next read. Words never written read as None."""

    def __init__(self, depth):
        self.mem = [None] * depth
        self.rdata = None

    def clock(self, en, we, addr, wdata):
        if en and we:
            self.mem[addr] = wdata
        elif en:
            self.rdata = self.mem[addr]


class Ram1r1wModel:
    """One read and one masked write per cycle. A read of the word written
    in the same cycle returns the old word."""

    def __init__(self, depth, width):
        self.mem = [None] * depth
        self.width = width
        self.rd_data = None

    def clock(self, wr_en, wr_addr, wr_data, wr_mask, rd_en, rd_addr):
        if rd_en:
            self.rd_data = self.mem[rd_addr]
        if wr_en:
            old = self.mem[wr_addr]
            full = (1 << self.width) - 1
            if old is None and wr_mask != full:
                self.mem[wr_addr] = None
            else:
                old = old or 0
                self.mem[wr_addr] = (old & ~wr_mask & full) | (wr_data & wr_mask)
