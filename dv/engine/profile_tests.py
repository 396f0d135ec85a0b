# ============================================================================
# profile_tests.py : cocotb tests of dacl_update_profile
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_TILES = 3
MAX_TILES = 12
TBL_LANE_META = 3
TBL_PROFILE = 11
TILE_ID_W = 4

PROFILE_DISABLED = 0
PROFILE_IPV4 = 1
PROFILE_IPV6 = 2


def inject_word(armed, table_id, flip_mask, data=0, tile=0):
    """Packed err_inject_t: data, armed, table, tile, flip mask."""
    return (((data << 1 | armed) << 4 | table_id) << TILE_ID_W | tile) << 8 | flip_mask


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.reports = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.shadow_bank.value = 1
        dut.engine_profile_wr_en.value = 0
        dut.engine_profile_wr_data.value = 0
        dut.engine_profile_resync.value = 0
        dut.regs_unit_inject.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.watch())
        await RisingEdge(dut.clk)

    async def watch(self):
        """Collect every error report word with a flag set."""
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            word = int(self.dut.profile_regs_err.value)
            address = word & 0xFFFF
            table_id = (word >> 16) & 0xF
            uncorrectable = (word >> 20) & 1
            correctable = (word >> 21) & 1
            uncorrectable_count = (word >> 22) & 0x3F
            corrected_count = (word >> 28) & 0x3F
            if correctable or uncorrectable:
                self.reports.append((table_id, address, correctable, uncorrectable,
                                     corrected_count, uncorrectable_count))

    def value(self, bank, tile):
        return field(int(self.dut.profile_unit_value.value), bank * NUM_TILES + tile, 2)

    def bad(self, bank, tile):
        return field(int(self.dut.profile_unit_bad.value), bank * NUM_TILES + tile, 1)

    async def write(self, tiles, profile, inject=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.engine_profile_wr_en.value = sum(1 << tile for tile in tiles)
        dut.engine_profile_wr_data.value = profile
        dut.regs_unit_inject.value = inject
        await ReadOnly()
        done = int(dut.profile_regs_inject_done.value)
        await FallingEdge(dut.clk)
        dut.engine_profile_wr_en.value = 0
        dut.regs_unit_inject.value = 0
        return done

    async def resync(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.engine_profile_resync.value = 1
        await FallingEdge(dut.clk)
        dut.engine_profile_resync.value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)


@cocotb.test()
async def reset_and_named_writes(dut):
    """Every profile resets to IPv4 without an error, and a named write
    changes only its tiles of the shadow bank."""
    bench = Bench(dut)
    await bench.start()
    await bench.idle(2)
    for bank in range(2):
        for tile in range(NUM_TILES):
            assert bench.value(bank, tile) == PROFILE_IPV4, "reset value"
            assert bench.bad(bank, tile) == 0, "reset word flagged"
    assert int(dut.engine_resolve_profile_bad.value) == 0
    assert bench.reports == [], "report after reset: %s" % bench.reports

    await bench.write([1], PROFILE_IPV6)
    await bench.write([0, 2], PROFILE_DISABLED)
    await bench.idle(1)
    assert [bench.value(1, tile) for tile in range(NUM_TILES)] == \
        [PROFILE_DISABLED, PROFILE_IPV6, PROFILE_DISABLED]
    assert [bench.value(0, tile) for tile in range(NUM_TILES)] == [PROFILE_IPV4] * NUM_TILES
    assert bench.reports == []


@cocotb.test()
async def injected_errors(dut):
    """A single flip is corrected and reported once, a double flip marks the
    bank bad until the word is written again, and the lane metadata code
    leaves the profiles alone."""
    bench = Bench(dut)
    await bench.start()

    done = await bench.write([0], PROFILE_IPV6, inject_word(1, TBL_LANE_META, 0x03))
    assert done == 0, "lane metadata injection taken by the profiles"

    done = await bench.write([0], PROFILE_IPV6, inject_word(1, TBL_PROFILE, 0x01))
    assert done == 1, "check-bit injection not applied"
    await bench.idle(3)
    assert bench.value(1, 0) == PROFILE_IPV6, "single check flip not corrected"
    assert bench.bad(1, 0) == 0
    assert bench.reports == [(TBL_PROFILE, MAX_TILES + 0, 1, 0, 1, 0)], bench.reports
    bench.reports.clear()

    done = await bench.write([2], PROFILE_DISABLED, inject_word(1, TBL_PROFILE, 0x01, data=1))
    assert done == 1, "data-bit injection not applied"
    await bench.idle(3)
    assert bench.value(1, 2) == PROFILE_DISABLED, "single data flip not corrected"
    assert bench.reports == [(TBL_PROFILE, MAX_TILES + 2, 1, 0, 1, 0)], bench.reports
    bench.reports.clear()

    done = await bench.write([1], PROFILE_IPV4, inject_word(1, TBL_PROFILE, 0x03))
    assert done == 1
    await bench.idle(3)
    assert bench.bad(1, 1) == 1, "double flip not flagged"
    assert int(dut.engine_resolve_profile_bad.value) == 0b10, "bank flag"
    assert bench.reports == [(TBL_PROFILE, MAX_TILES + 1, 0, 1, 0, 1)], bench.reports
    bench.reports.clear()

    # Resync copies the active bank over the shadow bank word for word
    dut.shadow_bank.value = 0
    await bench.resync()
    await bench.idle(2)
    assert bench.bad(0, 1) == 1, "resync hid an uncorrectable word"
    assert bench.value(0, 0) == PROFILE_IPV6 and bench.value(0, 2) == PROFILE_DISABLED
    assert int(dut.engine_resolve_profile_bad.value) == 0b11
    assert len(bench.reports) == 1 and bench.reports[0][3] == 1, bench.reports
    bench.reports.clear()

    # A clean write repairs the word
    await bench.write([1], PROFILE_IPV4)
    await bench.idle(2)
    assert bench.bad(0, 1) == 0 and bench.value(0, 1) == PROFILE_IPV4
    assert int(dut.engine_resolve_profile_bad.value) == 0b10
    assert bench.reports == [], bench.reports


async def scrub_step(dut, bank):
    await FallingEdge(dut.clk)
    dut.scrub_profile_repair.value = 1 << bank
    await FallingEdge(dut.clk)
    dut.scrub_profile_repair.value = 0


@cocotb.test()
async def restore_from_other_bank(dut):
    """A word not written since the resync that holds an uncorrectable error
    is restored from the other bank by the scrub step of its bank, and a
    resync keeps the clean shadow word when the active one is bad. An
    injection at a resync makes such a word."""
    bench = Bench(dut)
    await bench.start()
    dut.scrub_profile_repair.value = 0

    await bench.write([0], PROFILE_IPV6)
    dut.shadow_bank.value = 0
    await bench.resync()
    await bench.idle(2)
    assert [bench.value(0, tile) for tile in range(NUM_TILES)] == \
        [PROFILE_IPV6, PROFILE_IPV4, PROFILE_IPV4]

    # Two check bits flipped by the resync into bank 0, tile 0
    dut.shadow_bank.value = 0
    await FallingEdge(dut.clk)
    dut.engine_profile_resync.value = 1
    dut.regs_unit_inject.value = inject_word(1, TBL_PROFILE, 0x03)
    await ReadOnly()
    assert int(dut.profile_regs_inject_done.value) == 1
    await FallingEdge(dut.clk)
    dut.engine_profile_resync.value = 0
    dut.regs_unit_inject.value = 0
    await bench.idle(2)
    assert bench.bad(0, 0) == 1 and bench.bad(1, 0) == 0
    assert bench.reports == [(TBL_PROFILE, 0, 0, 1, 0, 1)], bench.reports
    bench.reports.clear()

    # A scrub step of the other bank leaves it, its own step restores it
    await scrub_step(dut, 1)
    await bench.idle(1)
    assert bench.bad(0, 0) == 1
    await scrub_step(dut, 0)
    await bench.idle(1)
    assert bench.bad(0, 0) == 0 and bench.value(0, 0) == PROFILE_IPV6
    assert int(dut.engine_resolve_profile_bad.value) == 0
    assert bench.reports == [], bench.reports

    # Bank 0 bad again and active: the resync into bank 1 keeps its word
    dut.shadow_bank.value = 0
    await FallingEdge(dut.clk)
    dut.engine_profile_resync.value = 1
    dut.regs_unit_inject.value = inject_word(1, TBL_PROFILE, 0x03)
    await FallingEdge(dut.clk)
    dut.engine_profile_resync.value = 0
    dut.regs_unit_inject.value = 0
    await bench.idle(1)
    assert bench.bad(0, 0) == 1
    bench.reports.clear()
    dut.shadow_bank.value = 1
    await bench.resync()
    await bench.idle(2)
    assert bench.bad(1, 0) == 0 and bench.value(1, 0) == PROFILE_IPV6
    await scrub_step(dut, 0)
    await bench.idle(1)
    assert bench.bad(0, 0) == 0 and bench.value(0, 0) == PROFILE_IPV6
    assert bench.reports == [], bench.reports


# Value of each copy of a tile's edited flag after an edit
FLAG_COPIES = {"edited_q": 1, "unedited_q": 0}


async def flag_upset(dut, copy):
    """An upset clears one copy of the edited flag after an uncorrectable
    write to the shadow bank. The scrub step of that bank then leaves the
    word bad rather than restoring the older word of the other bank, and
    the resync copies it as it is rather than keeping the older shadow
    word."""
    bench = Bench(dut)
    await bench.start()
    dut.scrub_profile_repair.value = 0
    tile = 1

    # Edit with two flipped check bits, then the upset of one flag copy
    done = await bench.write([tile], PROFILE_IPV6, inject_word(1, TBL_PROFILE, 0x03))
    assert done == 1
    handle = getattr(dut, copy)
    assert field(int(handle.value), tile, 1) == FLAG_COPIES[copy], copy
    handle.value = int(handle.value) ^ (1 << tile)
    await bench.idle(2)
    assert bench.bad(1, tile) == 1 and bench.bad(0, tile) == 0

    # Scrub step of the edited bank
    await scrub_step(dut, 1)
    await bench.idle(1)
    assert bench.bad(1, tile) == 1, f"{copy}: older profile restored"

    # Commit and resync: the uncorrectable word is copied as it is
    dut.shadow_bank.value = 0
    await bench.resync()
    await bench.idle(2)
    assert bench.bad(0, tile) == 1, f"{copy}: older shadow profile kept"
    assert int(dut.engine_resolve_profile_bad.value) == 0b11


@cocotb.test()
async def edited_flag_upset(dut):
    """Upset of the edited copy of the flags"""
    await flag_upset(dut, "edited_q")


@cocotb.test()
async def unedited_flag_upset(dut):
    """Upset of the inverted copy of the flags"""
    await flag_upset(dut, "unedited_q")
