# ============================================================================
# test_host.py : register block, queues and software header
# ============================================================================

import ast
import re
import shutil
import subprocess
from pathlib import Path

import pytest

import sim

ROOT = Path(__file__).resolve().parents[2]
HOST_DIR = ROOT / "dv" / "host"
INTERFACE = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "dacl_regs.h"
PACKAGE = ROOT / "rtl" / "dacl_pkg.sv"

HOST_SOURCES = [
    ROOT / "rtl" / "dacl_pkg.sv",
    ROOT / "rtl" / "dacl_secded_enc.sv",
    ROOT / "rtl" / "dacl_secded_dec.sv",
    ROOT / "rtl" / "dacl_ram_1r1w.sv",
    ROOT / "rtl" / "dacl_reset_sync.sv",
    ROOT / "rtl" / "dacl_regs_errors.sv",
    ROOT / "rtl" / "dacl_regs.sv",
    ROOT / "rtl" / "dacl_regs_checker.sv",
    ROOT / "rtl" / "dacl_regs_errors_checker.sv",
    ROOT / "rtl" / "dacl_cmd_queue.sv",
    ROOT / "rtl" / "dacl_cmd_queue_checker.sv",
    HOST_DIR / "dacl_host_harness.sv",
]


# ============================================================================
# Simulation
# ============================================================================

def test_host_regs_sim():
    sim.run("dacl_host_harness", "test_host_regs", HOST_DIR, sources=HOST_SOURCES,
            build_name="host/regs")


# ============================================================================
# Specification parser
# ============================================================================

def rst_sections(text):
    """Section number -> body text, from the numbered headings."""
    lines = text.splitlines()
    sections = {}
    current = None
    body = []
    for index, line in enumerate(lines):
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        heading = re.match(r"^(\d+(?:\.\d+)?) \S", line)
        if heading and re.fullmatch(r"[=\-]{3,}", underline) and len(underline) == len(line):
            if current is not None:
                sections[current] = "\n".join(body)
            current = heading.group(1)
            body = []
        elif current is not None:
            body.append(line)
    if current is not None:
        sections[current] = "\n".join(body)
    return sections


def rst_tables(section):
    """Every list-table of a section as a list of rows without the header."""
    tables = []
    lines = section.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip() != ".. list-table::":
            index += 1
            continue
        index += 1
        header_rows = None
        while index < len(lines) and lines[index].strip().startswith(":"):
            option = re.fullmatch(r"\s*:header-rows:\s*(\d+)", lines[index])
            if option:
                header_rows = int(option.group(1))
            index += 1
        assert header_rows == 1, "list-table without one header row"
        rows = []
        while index < len(lines):
            line = lines[index]
            if not line.strip():
                index += 1
                continue
            if not line.startswith("   "):
                break
            row_start = re.match(r"^   \* - ?(.*)$", line)
            cell_start = re.match(r"^     - ?(.*)$", line)
            continuation = re.match(r"^       (\S.*)$", line)
            if row_start:
                rows.append([row_start.group(1).strip()])
            elif cell_start and rows:
                rows[-1].append(cell_start.group(1).strip())
            elif continuation and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + continuation.group(1).strip()).strip()
            else:
                raise AssertionError(f"unparsed list-table line: {line!r}")
            index += 1
        widths = {len(row) for row in rows}
        assert len(widths) == 1, f"ragged list-table: {rows[0]}"
        tables.append(rows[1:])
    return tables


def bit_fields(text):
    """[hi:lo] description pairs of a register or word description."""
    fields = []
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*(.*?)(?=,?\s*\[\d|$)", text):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) is not None else high
        description = re.sub(r"\s+", " ", match.group(3)).strip().rstrip(",.").strip()
        fields.append((high, low, description))
    return fields


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def code_name(text):
    match = re.fullmatch(r"``([A-Z0-9_]+)``", text.strip())
    assert match, f"expected a literal name, got {text!r}"
    return match.group(1)


# ============================================================================
# Header parser
# ============================================================================

ALLOWED_NODES = (ast.Expression, ast.BinOp, ast.LShift, ast.BitOr, ast.Constant, ast.Name,
                 ast.Load)


def header_defines(text):
    """Macro name -> integer value. Anything but plain integer macros fails."""
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    defines = {}
    guard = None
    for line in text.splitlines():
        line = line.strip()
        if not line:
            continue
        if re.fullmatch(r"#ifndef DACL_REGS_H", line):
            guard = "open"
            continue
        if re.fullmatch(r"#define DACL_REGS_H", line) and guard == "open":
            guard = "defined"
            continue
        if line == "#endif" and guard == "defined":
            guard = "closed"
            continue
        match = re.fullmatch(r"#define\s+(DACL_[A-Z0-9_]+)\s+(.+)", line)
        assert match, f"unparsed header line: {line!r}"
        name, expression = match.groups()
        assert name not in defines, f"{name} defined twice"
        expression = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expression)
        tree = ast.parse(expression, mode="eval")
        for node in ast.walk(tree):
            assert isinstance(node, ALLOWED_NODES), f"{name}: unsupported expression {expression}"
            if isinstance(node, ast.Name):
                assert node.id in defines, f"{name}: {node.id} not defined before use"
        defines[name] = eval(compile(tree, "dacl_regs.h", "eval"), {"__builtins__": {}},
                             dict(defines))
    assert guard == "closed", "include guard missing or malformed"
    return defines


# ============================================================================
# Names the header gives to the fields of the specification
# ============================================================================

REGISTER_FIELDS = {
    ("CONFIG", "``NumTiles``"): "DACL_CONFIG_NUM_TILES",
    ("CONFIG", "``TcamEntries``"): "DACL_CONFIG_TCAM_ENTRIES",
    ("CONFIG", "lookup latency (23)"): "DACL_CONFIG_LATENCY",
    ("VERSION", "minor version"): "DACL_VERSION_MINOR",
    ("VERSION", "major version"): "DACL_VERSION_MAJOR",
    ("STATUS", "``INIT_BUSY``"): "DACL_STATUS_INIT_BUSY",
    ("STATUS", "``ENGINE_BUSY`` (a command is executing)"): "DACL_STATUS_ENGINE_BUSY",
    ("STATUS", "``EPOCH_BUSY`` (a commit's drain or resync is in progress)"):
        "DACL_STATUS_EPOCH_BUSY",
    ("STATUS", "``OVERFLOW`` (copy of ``IRQ_STATUS.CMD_OVERFLOW``)"): "DACL_STATUS_OVERFLOW",
    ("EPOCH", "active epoch"): "DACL_EPOCH_ACTIVE",
    ("QUEUE_LEVEL", "command queue level"): "DACL_QUEUE_LEVEL_CMD",
    ("QUEUE_LEVEL", "completion queue level"): "DACL_QUEUE_LEVEL_CPL",
    ("IRQ_MASK", "enable per cause. ``irq`` is high while any enabled cause is set"):
        "DACL_IRQ_MASK_ENABLE",
    ("ERR_CORR_LOG", "address"): "DACL_ERR_LOG_ADDRESS",
    ("ERR_CORR_LOG", "table"): "DACL_ERR_LOG_TABLE",
    ("ERR_CORR_LOG", "valid"): "DACL_ERR_LOG_VALID",
    ("ERR_COUNTS", "corrected errors"): "DACL_ERR_COUNTS_CORR",
    ("ERR_COUNTS", "uncorrectable errors, both saturating. Any write clears both"):
        "DACL_ERR_COUNTS_UNCORR",
    ("ERR_INJECT", "``ARMED``"): "DACL_ERR_INJECT_ARMED",
    ("ERR_INJECT", "``DATA`` (the mask flips data bits instead of check bits)"):
        "DACL_ERR_INJECT_DATA",
    ("ERR_INJECT", "``BOTH_COPIES`` (chunk tables only, the flip reaches L and E)"):
        "DACL_ERR_INJECT_BOTH_COPIES",
    ("ERR_INJECT", "table"): "DACL_ERR_INJECT_TABLE",
    ("ERR_INJECT", "tile"): "DACL_ERR_INJECT_TILE",
    ("ERR_INJECT", "flip mask. ``ARMED`` clears itself when the flip has been applied"):
        "DACL_ERR_INJECT_FLIP",
    ("SCRUB_CONTROL", "``ENABLE``"): "DACL_SCRUB_CONTROL_ENABLE",
    ("SCRUB_CONTROL", "``INTERVAL`` (idle cycles after each scrub step)"):
        "DACL_SCRUB_CONTROL_INTERVAL",
    ("SCRUB_GUARD", "guard interval in cycles, 0 turns the guard off"):
        "DACL_SCRUB_GUARD_INTERVAL",
    ("SCRUB_ERRORS", "corrected errors found by the scrubber"): "DACL_SCRUB_ERRORS_CORR",
    ("SCRUB_ERRORS", "uncorrectable errors found by the scrubber, both saturating. Any write "
                     "clears both"): "DACL_SCRUB_ERRORS_UNCORR",
}

RESET_VALUES = {"ID": "DACL_ID_VALUE", "VERSION": "DACL_VERSION_VALUE",
                "STATUS": "DACL_STATUS_RESET"}

TABLE_NAMES = {
    "Chunk table, lookup copy": "DACL_TBL_CHUNK_L",
    "Chunk table, engine copy": "DACL_TBL_CHUNK_E",
    "Vector memory": "DACL_TBL_VECTOR",
    "Lane metadata": "DACL_TBL_LANE_META",
    "Slot records, master copy": "DACL_TBL_SLOT_RECORD",
    "TCAM entries": "DACL_TBL_TCAM",
    "Port boundaries": "DACL_TBL_BOUNDARY",
    "Action RAM": "DACL_TBL_ACTION",
    "Rule counters": "DACL_TBL_COUNTER",
    "Command queue": "DACL_TBL_CMD_QUEUE",
    "Completion queue": "DACL_TBL_CPL_QUEUE",
    "Tile profiles": "DACL_TBL_PROFILE",
    "Slot records, lookup copy": "DACL_TBL_SLOT_LOOKUP",
    "Default action": "DACL_TBL_DEFAULT",
}

WALK_NAMES = {"Tiles, all at once", "Action RAM", "Counters", "Queues", "Update engine"}

OPCODE_NAMES = {
    "Insert rule": "DACL_OP_INSERT",
    "Delete rule": "DACL_OP_DELETE",
    "Modify action": "DACL_OP_MODIFY_ACTION",
    "Add port boundary": "DACL_OP_ADD_BOUNDARY",
    "Remove port boundary": "DACL_OP_REMOVE_BOUNDARY",
    "Assign profile": "DACL_OP_ASSIGN_PROFILE",
    "Commit": "DACL_OP_COMMIT",
    "Read and clear counters": "DACL_OP_READ_COUNTERS",
    "Restore boundary": "DACL_OP_RESTORE_BOUNDARY",
}

HEAD_FIELDS = {
    "Opcode": "DACL_CMD_OPCODE",
    "``IPV6``: rule family of an insert": "DACL_CMD_IPV6",
    "``FIELD_DST``: boundary commands, restore boundary included, act on the destination "
    "port field (0 selects the source port field)": "DACL_CMD_FIELD_DST",
    "Rule ID, or ``256 * tile`` for a profile command": "DACL_CMD_RULE_ID",
}

ARGUMENT_FIELDS = {
    "boundary value": "DACL_CMD_BOUNDARY",
    "position": "DACL_CMD_POSITION",
    "profile": "DACL_CMD_PROFILE",
    "whole gang": "DACL_CMD_WHOLE_GANG",
}

# Rule image: description -> (word macro, field macro or None)
IMAGE_FIELDS = {
    "priority": ("DACL_CMD_WORD_ARG", "DACL_CMD_PRIO"),
    "Action word": ("DACL_CMD_WORD_ACTION", None),
    "source port low": ("DACL_CMD_WORD_SRC_PORT", "DACL_CMD_PORT_LO"),
    "source port high": ("DACL_CMD_WORD_SRC_PORT", "DACL_CMD_PORT_HI"),
    "source port value": ("DACL_CMD_WORD_SRC_PORT", "DACL_CMD_PORT_VALUE"),
    "source port mask": ("DACL_CMD_WORD_SRC_PORT", "DACL_CMD_PORT_MASK"),
    "destination port low": ("DACL_CMD_WORD_DST_PORT", "DACL_CMD_PORT_LO"),
    "destination port high": ("DACL_CMD_WORD_DST_PORT", "DACL_CMD_PORT_HI"),
    "destination port value": ("DACL_CMD_WORD_DST_PORT", "DACL_CMD_PORT_VALUE"),
    "destination port mask": ("DACL_CMD_WORD_DST_PORT", "DACL_CMD_PORT_MASK"),
    "protocol value": ("DACL_CMD_WORD_PROTO", "DACL_CMD_PROTO_VALUE"),
    "protocol mask": ("DACL_CMD_WORD_PROTO", "DACL_CMD_PROTO_MASK"),
    "metadata value": ("DACL_CMD_WORD_PROTO", "DACL_CMD_META_VALUE"),
    "metadata mask": ("DACL_CMD_WORD_META_MASK", "DACL_CMD_META_MASK"),
    "Source address value": ("DACL_CMD_WORD_SRC_VALUE", None),
    "Source address mask": ("DACL_CMD_WORD_SRC_MASK", None),
    "Destination address value": ("DACL_CMD_WORD_DST_VALUE", None),
    "Destination address mask": ("DACL_CMD_WORD_DST_MASK", None),
}

COMPLETION_FIELDS = {
    "status": ("DACL_CPL_WORD_HEAD", "DACL_CPL_STATUS"),
    "opcode": ("DACL_CPL_WORD_HEAD", "DACL_CPL_OPCODE"),
    "rule ID": ("DACL_CPL_WORD_HEAD", "DACL_CPL_RULE_ID"),
    "valid": ("DACL_CPL_WORD_HEAD", "DACL_CPL_VALID"),
    "Header sequence number, see below": ("DACL_CPL_WORD_SEQ", None),
    "epoch (the new epoch for a commit, the active epoch otherwise)":
        ("DACL_CPL_WORD_INFO", "DACL_CPL_EPOCH"),
    "counter generation of the active bank": ("DACL_CPL_WORD_INFO", "DACL_CPL_GEN_ACTIVE"),
    "counter generation of the shadow bank (read and clear only)":
        ("DACL_CPL_WORD_INFO", "DACL_CPL_GEN_SHADOW"),
    "Packets of generation 0": ("DACL_CPL_WORD_PKTS0", None),
    "Bytes of generation 0, bits 31:0": ("DACL_CPL_WORD_BYTES0", None),
    "bytes of generation 0, bits 47:32": ("DACL_CPL_WORD_BYTES_HI", "DACL_CPL_BYTES0_HI"),
    "bytes of generation 1, bits 47:32": ("DACL_CPL_WORD_BYTES_HI", "DACL_CPL_BYTES1_HI"),
    "Packets of generation 1": ("DACL_CPL_WORD_PKTS1", None),
    "Bytes of generation 1, bits 31:0": ("DACL_CPL_WORD_BYTES1", None),
}


# ============================================================================
# Header against the specification
# ============================================================================

class HeaderCheck:

    def __init__(self, defines):
        self.defines = defines
        self.checked = set()
        self.errors = []

    def expect(self, name, value, where):
        self.checked.add(name)
        if name not in self.defines:
            self.errors.append(f"{where}: {name} missing")
        elif self.defines[name] != value:
            self.errors.append(f"{where}: {name} = {self.defines[name]:#x}, "
                               f"specification gives {value:#x}")

    def expect_field(self, base, high, low, where):
        self.expect(base + "_SHIFT", low, where)
        self.expect(base + "_MASK", field_mask(high, low), where)


def check_registers(check, sections):
    tables = rst_tables(sections["6"])
    assert len(tables) == 1, "section 6 should hold the register table"
    seen_fields = set()
    for offset, name, access, reset, contents in tables[0]:
        ranged = re.fullmatch(r"``([A-Z_]+)\[0\.\.(\d+)\]``", name)
        plain = re.fullmatch(r"``([A-Z_]+)``", name)
        assert ranged or plain, f"unparsed register name {name!r}"
        register = (ranged or plain).group(1)
        offsets = re.fullmatch(r"(0x[0-9A-F]+)(?: to (0x[0-9A-F]+))?", offset)
        assert offsets, f"unparsed offset {offset!r}"
        base = int(offsets.group(1), 16)
        check.expect(f"DACL_REG_{register}", base, f"offset of {register}")
        if ranged:
            assert offsets.group(2), f"{register}: ranged name without an offset range"
            words = (int(offsets.group(2), 16) - base) // 4 + 1
            assert words == int(ranged.group(2)) + 1, f"{register}: range and name disagree"
            check.expect(f"DACL_{register}_WORDS", words, f"size of {register}")
        assert access in ("RO", "RW", "WO"), f"{register}: unparsed access {access!r}"
        if reset not in ("", "0"):
            value = int(reset, 16) if reset.startswith("0x") else int(reset)
            assert register in RESET_VALUES, f"{register}: reset {reset} has no header name"
            check.expect(RESET_VALUES[register], value, f"reset of {register}")
        if register == "ERR_UNCORR_LOG":
            assert "same layout" in contents and not bit_fields(contents)
            continue
        for high, low, description in bit_fields(contents):
            key = (register, description)
            assert key in REGISTER_FIELDS, f"{register}: unknown field {description!r}"
            seen_fields.add(key)
            check.expect_field(REGISTER_FIELDS[key], high, low, f"{register}[{high}:{low}]")
    missing = set(REGISTER_FIELDS) - seen_fields
    assert not missing, f"fields no longer in the specification: {sorted(missing)}"


def check_tables_and_causes(check, sections):
    tables = rst_tables(sections["6.1"])
    assert len(tables) >= 2, "section 6.1 should hold the table codes and data-bit tables"
    assert {row[1] for row in tables[0]} == set(TABLE_NAMES), "error table list changed"
    for code, table in tables[0]:
        check.expect(TABLE_NAMES[table], int(code), f"table {table}")

    tables = rst_tables(sections["6.3"])
    assert len(tables) == 1, "section 6.3 should hold the walk table"
    assert {row[0] for row in tables[0]} == WALK_NAMES, "walk list changed"

    tables = rst_tables(sections["6.2"])
    assert len(tables) == 1
    assert len(tables[0]) == 5
    for bit, name, _ in tables[0]:
        cause = code_name(name)
        check.expect(f"DACL_IRQ_{cause}_BIT", int(bit), f"cause {cause}")
        check.expect(f"DACL_IRQ_{cause}", 1 << int(bit), f"cause {cause}")


def check_commands(check, sections):
    section = sections["7"]
    tables = rst_tables(section)
    assert len(tables) == 2, "section 7 should hold the word 0 and opcode tables"
    assert re.search(r"Word 0 of every command", section)
    check.expect("DACL_CMD_WORD_HEAD", 0, "command word 0")

    seen = set()
    for bits, description in tables[0]:
        match = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
        assert match, f"unparsed bit range {bits!r}"
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        if description.startswith("Reserved"):
            continue
        assert description in HEAD_FIELDS, f"unknown word 0 field {description!r}"
        seen.add(description)
        check.expect_field(HEAD_FIELDS[description], high, low, f"word 0 [{bits}]")
    assert seen == set(HEAD_FIELDS), "word 0 fields changed"

    seen = set()
    arguments = set()
    for opcode, command, words in tables[1]:
        assert command in OPCODE_NAMES, f"unknown command {command!r}"
        seen.add(command)
        check.expect(OPCODE_NAMES[command], int(opcode), f"opcode of {command}")
        argument = re.search(r"\b1 \((.*)\)", words)
        if argument:
            for high, low, description in bit_fields(argument.group(1)):
                assert description in ARGUMENT_FIELDS, f"unknown argument {description!r}"
                arguments.add(description)
                check.expect_field(ARGUMENT_FIELDS[description], high, low,
                                   f"word 1 of {command}")
    assert seen == set(OPCODE_NAMES), "opcode list changed"
    assert arguments == set(ARGUMENT_FIELDS), "word 1 arguments changed"

    tables = rst_tables(sections["7.1"])
    assert len(tables) == 1
    seen = set()
    address_words = set()
    for word, tile_rule, tcam_rule in tables[0]:
        span = re.fullmatch(r"(\d+)(?: to (\d+))?", word)
        assert span, f"unparsed word {word!r}"
        first = int(span.group(1))
        if span.group(2):
            address_words.add(int(span.group(2)) - first + 1)
        for text in (tile_rule, tcam_rule if tcam_rule != "Same" else tile_rule):
            fields = bit_fields(text) or [(None, None, text)]
            for high, low, description in fields:
                assert description in IMAGE_FIELDS, f"unknown rule image field {description!r}"
                seen.add(description)
                word_macro, field_macro = IMAGE_FIELDS[description]
                check.expect(word_macro, first, f"rule image word {word}")
                if field_macro:
                    check.expect_field(field_macro, high, low, f"rule image word {word}")
    assert seen == set(IMAGE_FIELDS), "rule image fields changed"
    assert address_words == {4}, f"address spans {address_words}"
    check.expect("DACL_CMD_ADDR_WORDS", 4, "address words")


def check_completions(check, sections):
    tables = rst_tables(sections["8"])
    assert len(tables) == 2, "section 8 should hold the layout and status tables"
    seen = set()
    for word, contents in tables[0]:
        fields = bit_fields(contents) or [(None, None, contents)]
        for high, low, description in fields:
            assert description in COMPLETION_FIELDS, f"unknown completion field {description!r}"
            seen.add(description)
            word_macro, field_macro = COMPLETION_FIELDS[description]
            check.expect(word_macro, int(word), f"completion word {word}")
            if field_macro:
                check.expect_field(field_macro, high, low, f"completion word {word}")
    assert seen == set(COMPLETION_FIELDS), "completion fields changed"

    assert len(tables[1]) == 16
    for code, status in tables[1]:
        check.expect(f"DACL_ST_{code_name(status)}", int(code), f"status {status}")


def check_rule_ids(check, sections):
    section = sections["4.1"]
    tcam = re.search(r"TCAM entry ``i`` is rule ``(\d+) \+ i``", section)
    default = re.search(r"Rule (\d+) names the default action", section)
    assert tcam and default, "rule ID assignment not found in section 4.1"
    check.expect("DACL_TCAM_RULE_BASE", int(tcam.group(1)), "TCAM rule base")
    check.expect("DACL_DEFAULT_RULE_ID", int(default.group(1)), "default rule")


def check_profiles(check):
    # The interface document names the profiles but gives no codes, so the
    # codes are taken from the shared package
    package = PACKAGE.read_text()
    body = re.search(r"typedef enum logic \[1:0\] \{(.*?)\} profile_e;", package, re.S)
    assert body, "profile_e not found in dacl_pkg.sv"
    entries = re.findall(r"PROFILE_([A-Z0-9]+)\s*=\s*2'd(\d+)", body.group(1))
    assert len(entries) == 3, f"unparsed profile_e: {entries}"
    for name, code in entries:
        check.expect(f"DACL_PROFILE_{name}", int(code), f"profile {name}")


def test_header_matches_interface():
    sections = rst_sections(INTERFACE.read_text())
    for number in ("4.1", "6", "6.1", "6.2", "7", "7.1", "8"):
        assert number in sections, f"section {number} not found in interface.rst"
    check = HeaderCheck(header_defines(HEADER.read_text()))
    check_registers(check, sections)
    check_tables_and_causes(check, sections)
    check_commands(check, sections)
    check_completions(check, sections)
    check_rule_ids(check, sections)
    check_profiles(check)
    unchecked = sorted(set(check.defines) - check.checked)
    assert not check.errors, "\n".join(check.errors)
    assert not unchecked, f"header macros with no counterpart: {unchecked}"


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        pytest.fail("no C compiler found for the header check")
    source = tmp_path / "header_check.c"
    source.write_text('#include "dacl_regs.h"\n#include "dacl_regs.h"\n'
                      "unsigned int dacl_first_register = DACL_REG_ID;\n")
    result = subprocess.run([compiler, "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror",
                             "-fsyntax-only", "-I", str(HEADER.parent), str(source)],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
