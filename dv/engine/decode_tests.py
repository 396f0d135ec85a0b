# ============================================================================
# decode_tests.py : cocotb tests of dacl_update_decode
# ============================================================================

import os
import re
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

NUM_TILES = int(os.environ.get("DACL_NUM_TILES", "1"))
GANG_TILES = 3
WORD_BITS = 32

# Opcodes, statuses and profile codes of the command interface
OP_INSERT = 1
OP_COMMIT = 7
OP_ASSIGN_PROFILE = 6

ST_DONE = 0
ST_GANG_NOT_ALIGNED = 11
ST_UNCORRECTABLE = 13
ST_MALFORMED = 14

PROFILE_DISABLED = 0
PROFILE_IPV4 = 1
PROFILE_IPV6 = 2

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "dacl_update_pkg.sv"


def state_codes():
    """Encoding of cmd_state_e, read from the enum list in the package."""
    text = PACKAGE.read_text()
    body = re.search(r"typedef enum logic \[4:0\] \{([^}]*)\}\s*cmd_state_e", text).group(1)
    names = [name.strip() for name in body.split(",") if name.strip()]
    return {name: index for index, name in enumerate(names)}


STATES = state_codes()


def head_word(opcode, rule_id, ipv6=False):
    return opcode | int(ipv6) << 4 | rule_id << 16


def image(opcode, rule_id, argument=0):
    return head_word(opcode, rule_id) | argument << WORD_BITS


def profile_argument(profile, whole_gang=False):
    return profile | int(whole_gang) << 2


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.shadow = 1
        self.values = [[PROFILE_IPV4] * NUM_TILES for _ in range(2)]
        self.bad = [[False] * NUM_TILES for _ in range(2)]

    def drive_profiles(self):
        value = 0
        bad = 0
        for bank in range(2):
            for tile in range(NUM_TILES):
                value |= self.values[bank][tile] << 2 * (bank * NUM_TILES + tile)
                bad |= int(self.bad[bank][tile]) << (bank * NUM_TILES + tile)
        self.dut.profile_decode_value.value = value
        self.dut.profile_decode_bad.value = bad

    async def decode(self, command, error=False):
        dut = self.dut
        dut.cmd_decode_image.value = command
        dut.cmd_decode_error.value = int(error)
        dut.shadow_bank.value = self.shadow
        dut.cmd_decode_record_shadow.value = 0
        dut.cmd_decode_record_error.value = 0
        dut.cmd_decode_range_error.value = 0
        dut.cmd_decode_range_off.value = 0
        self.drive_profiles()
        await Timer(1, unit="ns")
        return int(dut.decode_cmd_state.value), int(dut.decode_cmd_status.value)

    async def expect_refused(self, command, status, what, error=False):
        state, got = await self.decode(command, error)
        assert state == STATES["S_CPL"] and got == status, \
            f"{what}: state {state}, status {got}, expected completion with status {status}"

    async def expect_state(self, command, name, what):
        state, got = await self.decode(command)
        assert state == STATES[name], \
            f"{what}: state {state} (status {got}), expected {name} ({STATES[name]})"


# ============================================================================
# Uncorrectable shadow profile
# ============================================================================

@cocotb.test()
async def single_tile_rewrites_bad_profile(dut):
    """Below three tiles a single-tile profile command rewrites an
    uncorrectable shadow profile, whatever value the bad word holds. From
    three tiles up it is refused with UNCORRECTABLE."""
    bench = Bench(dut)
    for shadow in (0, 1):
        bench.shadow = shadow
        for raw in range(4):
            bench.values = [[PROFILE_IPV4] * NUM_TILES for _ in range(2)]
            bench.bad = [[False] * NUM_TILES for _ in range(2)]
            bench.values[shadow][0] = raw
            bench.bad[shadow][0] = True
            for profile in (PROFILE_DISABLED, PROFILE_IPV4):
                command = image(OP_ASSIGN_PROFILE, 0, profile_argument(profile))
                what = f"shadow bank {shadow}, bad word {raw}, profile {profile}"
                if NUM_TILES < GANG_TILES:
                    await bench.expect_state(command, "S_PROFILE", what)
                else:
                    await bench.expect_refused(command, ST_UNCORRECTABLE, what)


@cocotb.test()
async def bad_profile_other_refusals(dut):
    """A bad shadow profile still refuses an insert into the tile. Below
    three tiles an IPv6 single-tile command keeps GANG_NOT_ALIGNED. A bad
    active profile alone refuses nothing."""
    bench = Bench(dut)
    bench.bad[bench.shadow][0] = True
    await bench.expect_refused(image(OP_INSERT, 5), ST_UNCORRECTABLE, "insert into tile 0")
    await bench.expect_refused(image(OP_ASSIGN_PROFILE, 0, profile_argument(PROFILE_IPV6)),
                               ST_GANG_NOT_ALIGNED if NUM_TILES < GANG_TILES else
                               ST_UNCORRECTABLE, "IPv6 without the whole-gang bit")
    if NUM_TILES < GANG_TILES:
        await bench.expect_refused(
            image(OP_ASSIGN_PROFILE, 0, profile_argument(PROFILE_IPV4, whole_gang=True)),
            ST_GANG_NOT_ALIGNED, "whole gang that does not exist")
    else:
        await bench.expect_state(
            image(OP_ASSIGN_PROFILE, 0, profile_argument(PROFILE_IPV4, whole_gang=True)),
            "S_PROFILE", "whole-gang rewrite")

    bench.bad = [[False] * NUM_TILES for _ in range(2)]
    bench.bad[1 - bench.shadow][0] = True
    await bench.expect_state(image(OP_ASSIGN_PROFILE, 0, profile_argument(PROFILE_IPV4)),
                             "S_PROFILE", "bad active profile only")
    await bench.expect_refused(image(OP_ASSIGN_PROFILE, NUM_TILES * 256,
                                     profile_argument(PROFILE_IPV4)),
                               ST_MALFORMED, "tile past the last")


# ============================================================================
# Uncorrectable command image
# ============================================================================

@cocotb.test()
async def bad_image_completes(dut):
    """An uncorrectable image completes with UNCORRECTABLE for every opcode,
    the commit included, and never goes on to a commit request."""
    bench = Bench(dut)
    for opcode in range(16):
        await bench.expect_refused(image(opcode, 5), ST_UNCORRECTABLE,
                                   f"bad image of opcode {opcode}", error=True)
    await bench.expect_state(image(OP_COMMIT, 0), "S_COMMIT_REQ", "good commit")
