# ============================================================================
# tcam_cmd_tests.py : TCAM insert, delete and modify command unit tests
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from records import ACTION_WR, COUNTER_REQ, TCAM_BANK_BITS, TCAM_RULE_BASE, TCAM_WR, reset

OP_INSERT, OP_DELETE, OP_MODIFY_ACTION = 1, 2, 3
DONE, SLOT_OCCUPIED, SLOT_EMPTY = 0, 2, 3
TCAM_ENTRY_BUSY, UNCORRECTABLE = 12, 13
STATUS_NAMES = {DONE: "DONE", SLOT_OCCUPIED: "SLOT_OCCUPIED", SLOT_EMPTY: "SLOT_EMPTY",
                TCAM_ENTRY_BUSY: "TCAM_ENTRY_BUSY", UNCORRECTABLE: "UNCORRECTABLE"}

# Largest entry index of the widest build, and the cycles a column write
# stays pending in the command unit
LAST_ENTRY = 63
PENDING_CYCLES = 3
TIMEOUT = 40


def bits(valid, action_col=0, counter_gen=0):
    return {"valid": valid, "action_col": action_col, "counter_gen": counter_gen}


def image(opcode, entry, prio=7, action=0x1234_5678):
    words = [0] * 32
    words[0] = opcode | ((TCAM_RULE_BASE + entry) << 16)
    words[1] = prio
    words[2] = action
    return sum(word << (32 * index) for index, word in enumerate(words))


class Bench:
    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.cmd_tcam_start.value = 0
        dut.cmd_tcam_image.value = 0
        dut.cmd_tcam_active.value = 0
        dut.cmd_tcam_shadow.value = 0
        dut.cmd_tcam_active_error.value = 0
        dut.cmd_tcam_shadow_error.value = 0
        dut.cmd_tcam_action_pending.value = 0
        dut.cmd_tcam_counter_pending.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await reset(dut)
        await FallingEdge(dut.clk)

    async def run(self, opcode, entry, active, shadow, active_error=0, shadow_error=0):
        """One command with the bank bits and marks the command unit read.
        Returns the status and every TCAM write, action and counter request
        it made."""
        dut = self.dut
        dut.cmd_tcam_image.value = image(opcode, entry)
        dut.cmd_tcam_active.value = TCAM_BANK_BITS.pack(**active)
        dut.cmd_tcam_shadow.value = TCAM_BANK_BITS.pack(**shadow)
        dut.cmd_tcam_active_error.value = active_error
        dut.cmd_tcam_shadow_error.value = shadow_error
        dut.cmd_tcam_start.value = 1
        await FallingEdge(dut.clk)
        dut.cmd_tcam_start.value = 0

        seen = {"status": None, "writes": [], "actions": [], "counters": []}
        action_left = counter_left = 0
        for _ in range(TIMEOUT):
            write = TCAM_WR.unpack(dut.engine_tcam_wr.value)
            if write["content_wr"] or write["bank_wr"]:
                seen["writes"].append(write)
            action = ACTION_WR.unpack(dut.tcam_cmd_action.value)
            counter = COUNTER_REQ.unpack(dut.tcam_cmd_counter.value)
            done = int(dut.tcam_cmd_done.value)
            if done and seen["status"] is None:
                seen["status"] = int(dut.tcam_cmd_status.value)
            if action["valid"]:
                seen["actions"].append(action)
            if counter["valid"]:
                seen["counters"].append(counter)

            # Column writes wait for their maintenance slot in the command unit
            action_left = PENDING_CYCLES if action["valid"] else max(0, action_left - 1)
            counter_left = PENDING_CYCLES if counter["valid"] else max(0, counter_left - 1)
            await FallingEdge(dut.clk)
            dut.cmd_tcam_action_pending.value = int(action_left > 0)
            dut.cmd_tcam_counter_pending.value = int(counter_left > 0)
        assert seen["status"] is not None, "command never completed"
        return seen


def expect_status(seen, status, what):
    assert seen["status"] == status, "%s: status %s, expected %s" % (
        what, STATUS_NAMES.get(seen["status"], seen["status"]), STATUS_NAMES[status])


def expect_unchanged(seen, what):
    assert not seen["writes"], f"{what}: TCAM written {seen['writes']}"
    assert not seen["actions"] and not seen["counters"], f"{what}: column requests {seen}"


def expect_bank_write(seen, entry, written, what):
    assert not seen["actions"] and not seen["counters"], f"{what}: column requests {seen}"
    assert len(seen["writes"]) == 1, f"{what}: writes {seen['writes']}"
    write = seen["writes"][0]
    assert write["bank_wr"] == 1 and write["content_wr"] == 0 and write["entry"] == entry, \
        f"{what}: write {write}"
    assert TCAM_BANK_BITS.unpack(write["bank_bits"]) == written, \
        f"{what}: bank bits {TCAM_BANK_BITS.unpack(write['bank_bits'])}, expected {written}"


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def delete_statuses(dut):
    """A delete reads the shadow bank only. It answers SLOT_EMPTY and writes
    nothing when the shadow bits decode and are invalid, also for an entry
    deleted earlier in the batch or poisoned in the active bank. Live bits
    are written invalid with their columns kept, and poisoned bits invalid
    with zero columns."""
    bench = Bench(dut)
    await bench.start()

    for entry in (LAST_ENTRY, 15, 0):
        seen = await bench.run(OP_DELETE, entry, bits(0), bits(0))
        expect_status(seen, SLOT_EMPTY, f"never inserted, entry {entry}")
        expect_unchanged(seen, f"never inserted, entry {entry}")

    seen = await bench.run(OP_DELETE, 9, bits(1, 1, 1), bits(0, 1, 1))
    expect_status(seen, SLOT_EMPTY, "deleted earlier in the batch")
    expect_unchanged(seen, "deleted earlier in the batch")

    for active, shadow in ((bits(1, 0, 1), bits(1, 1, 0)), (bits(0), bits(1, 1, 1))):
        seen = await bench.run(OP_DELETE, 12, active, shadow)
        expect_status(seen, DONE, "live entry")
        expect_bank_write(seen, 12, bits(0, shadow["action_col"], shadow["counter_gen"]),
                          "live entry")

    seen = await bench.run(OP_DELETE, 4, bits(1, 1, 0), bits(0, 1, 1), active_error=1)
    expect_status(seen, SLOT_EMPTY, "invalid entry poisoned in the active bank")
    expect_unchanged(seen, "invalid entry poisoned in the active bank")

    seen = await bench.run(OP_DELETE, 4, bits(1, 1, 0), bits(1, 0, 1), active_error=1)
    expect_status(seen, DONE, "live entry poisoned in the active bank")
    expect_bank_write(seen, 4, bits(0, 0, 1), "live entry poisoned in the active bank")

    for active_error in (0, 1):
        for shadow in (bits(0, 1, 1), bits(1, 1, 1)):
            seen = await bench.run(OP_DELETE, 3, bits(0), shadow, active_error=active_error,
                                   shadow_error=1)
            expect_status(seen, DONE, "poisoned entry")
            expect_bank_write(seen, 3, bits(0), "poisoned entry")


@cocotb.test()
async def insert_and_modify_statuses(dut):
    """Insert and modify action read both banks, so bits marked in either
    bank refuse them with UNCORRECTABLE and nothing written. Otherwise an
    insert writes the content, takes the columns opposite to the active
    bank's and writes the shadow bits after the column writes, and a modify
    writes the action into the column opposite to the active bank's."""
    bench = Bench(dut)
    await bench.start()

    for opcode in (OP_INSERT, OP_MODIFY_ACTION):
        shadow = bits(0) if opcode == OP_INSERT else bits(1, 0, 1)
        for active_error, shadow_error in ((1, 0), (0, 1), (1, 1)):
            what = f"opcode {opcode}, marks {active_error} {shadow_error}"
            seen = await bench.run(opcode, 21, bits(0), shadow, active_error=active_error,
                                   shadow_error=shadow_error)
            expect_status(seen, UNCORRECTABLE, what)
            expect_unchanged(seen, what)

    for active, shadow, status in ((bits(0), bits(1), SLOT_OCCUPIED),
                                   (bits(1), bits(0), TCAM_ENTRY_BUSY)):
        seen = await bench.run(OP_INSERT, 21, active, shadow)
        expect_status(seen, status, f"insert over {active} {shadow}")
        expect_unchanged(seen, f"insert over {active} {shadow}")

    seen = await bench.run(OP_MODIFY_ACTION, 21, bits(1), bits(0))
    expect_status(seen, SLOT_EMPTY, "modify of an entry invalid in the shadow bank")
    expect_unchanged(seen, "modify of an entry invalid in the shadow bank")

    active = bits(0, 1, 0)
    seen = await bench.run(OP_INSERT, LAST_ENTRY, active, bits(0))
    expect_status(seen, DONE, "insert")
    writes = seen["writes"]
    assert [(w["content_wr"], w["bank_wr"], w["entry"]) for w in writes] == \
        [(1, 0, LAST_ENTRY), (0, 1, LAST_ENTRY)], f"insert: writes {writes}"
    assert TCAM_BANK_BITS.unpack(writes[1]["bank_bits"]) == bits(1, 0, 1), f"insert: {writes}"
    assert [a["column"] for a in seen["actions"]] == [0], f"insert: {seen['actions']}"
    assert [c["column"] for c in seen["counters"]] == [1], f"insert: {seen['counters']}"

    seen = await bench.run(OP_MODIFY_ACTION, 8, bits(1, 0, 1), bits(1, 1, 0))
    expect_status(seen, DONE, "modify")
    writes = seen["writes"]
    assert len(writes) == 1 and writes[0]["bank_wr"] == 1 and writes[0]["entry"] == 8, \
        f"modify: writes {writes}"
    assert TCAM_BANK_BITS.unpack(writes[0]["bank_bits"]) == bits(1, 1, 0), f"modify: {writes}"
    assert [a["column"] for a in seen["actions"]] == [1] and not seen["counters"], \
        f"modify: {seen}"
