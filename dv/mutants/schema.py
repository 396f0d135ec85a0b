# ============================================================================
# schema.py : places every mutant row behind a run-time selector
# ============================================================================

import re
from collections import defaultdict
from dataclasses import dataclass, field

SELECTOR = "dacl_mutant_selected"
PLUSARG = "dacl_mutant"
HAND_COLUMNS = ["id", "file", "line", "old", "new"]

# Line endings that continue an expression or a literal on the next line
CONTINUED = ("&&", "||", "&", "|", "^", "+", "-", "*", "?", ":", "=", "(", "{", ",", "~", "!")


class SchemaError(Exception):
    pass


@dataclass
class Statement:
    file: str
    first: int
    last: int
    rows: list = field(default_factory=list)


def number(mutant_id):
    return int(mutant_id.lstrip("M"))


def selected(mutant_id):
    return f"({SELECTOR} == {number(mutant_id)})"


def code(text):
    return text.split("//", 1)[0].rstrip()


def same_code(text, old):
    return " ".join(text.split()) == " ".join(old.split())


# ============================================================================
# Hand table
# ============================================================================

def read_hand_table(path):
    """Hand-written schema lines, by row. The id column may name several
    rows that share lines (comma separated), and the new text names the
    selector as $selected. A new text of "copy" gives the row a tree copy of
    its own, for rows that change the structure at elaboration."""
    if not path.is_file():
        return {}
    lines = [line for line in path.read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    if not lines or lines[0].split("\t") != HAND_COLUMNS:
        raise SchemaError(f"{path.name}: header must be {' '.join(HAND_COLUMNS)}")
    table = defaultdict(list)
    for count, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(HAND_COLUMNS) or not fields[2].isdigit():
            raise SchemaError(f"{path.name}: row {count} cannot be parsed")
        ids, file, line_number, old, new = fields
        table[ids].append((file, int(line_number), old, new.replace("$selected", SELECTOR)))
    return dict(table)


def hand_ids(table):
    owned = {}
    for key in table:
        for mutant_id in key.split(","):
            owned[mutant_id] = key
    return owned


# ============================================================================
# Statements
# ============================================================================

def find_line(lines, mutant):
    """Index of the row's line. A line that moved is taken when its text
    occurs exactly once in the file, and anything else refuses the row."""
    index = mutant.line - 1
    if 0 <= index < len(lines) and same_code(lines[index], mutant.old):
        return index
    matches = [i for i, text in enumerate(lines) if same_code(text, mutant.old)]
    if len(matches) != 1:
        raise SchemaError(f"{mutant.id}: old text found {len(matches)} times in {mutant.file}, "
                          f"not at line {mutant.line}")
    return matches[0]


def statement_span(lines, index):
    if split_port(code(lines[index])):
        return index, index
    first = index
    while first > 0 and code(lines[first - 1]).strip().endswith(CONTINUED):
        first -= 1
    last = index
    while last < len(lines) - 1:
        tail = code(lines[last]).strip()
        if tail.endswith(";") or tail.endswith("begin"):
            break
        last += 1
    return first, last


def mutated_line(text, mutant):
    indent = text[:len(text) - len(text.lstrip())]
    if mutant.old not in text:
        return indent + mutant.new
    if text.count(mutant.old) != 1:
        raise SchemaError(f"{mutant.id}: old text found {text.count(mutant.old)} times on its line")
    return text.replace(mutant.old, mutant.new, 1).rstrip("\n")


# ============================================================================
# Schema forms
# ============================================================================

def top_level_equals(text):
    """Position of the assignment's = sign, skipping comparisons"""
    depth = 0
    for position, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "=" and depth == 0:
            before = text[position - 1] if position else ""
            after = text[position + 1] if position + 1 < len(text) else ""
            if before not in "=!<>" and after != "=":
                return position
    return -1


def split_assign(text):
    match = re.match(r"(\s*assign\s+)", text)
    if not match or not text.rstrip().endswith(";"):
        return None
    equals = top_level_equals(text[match.end():])
    if equals < 0:
        return None
    equals += match.end()
    return text[:equals + 1], text[equals + 1:text.rstrip().rindex(";")].strip()


def split_condition(text):
    """Head, condition and tail of an if or else-if line ending in begin"""
    match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", text)
    if not match or not text.rstrip().endswith("begin"):
        return None
    tail = text.rstrip()[:-len("begin")].rstrip()
    if not tail.endswith(")"):
        return None
    return match.group(1), tail[match.end():-1], ") begin"


def split_for(text):
    match = re.match(r"(\s*for\s*\()([^;]*;)([^;]*)(;.*)$", text, re.S)
    if not match:
        return None
    return match.group(1) + match.group(2), match.group(3).strip(), match.group(4)


def split_port(text):
    match = re.match(r"(\s*\.\w+\s*\()(.*)(\)\s*,?)\s*$", text, re.S)
    if not match:
        return None
    return match.group(1), match.group(2), match.group(3)


def ternary(choices, original):
    text = "".join(f"{selected(mutant_id)} ? ({part}) : " for mutant_id, part in choices)
    return f"{text}({original})"


def schema_text(original, mutated):
    """Schema of one statement. mutated holds (id, mutated text) pairs."""
    indent = original[:len(original) - len(original.lstrip())]
    for split in (split_port, split_assign, split_condition, split_for):
        parts = split(original)
        if not parts:
            continue
        others = [(mutant_id, split(text)) for mutant_id, text in mutated]
        if all(other and other[0].strip() == parts[0].strip() and
               other[2:] == parts[2:] for _, other in others):
            if split is split_assign:
                head, body = parts
                return f"{head} {ternary([(i, o[1]) for i, o in others], body)};"
            head, body, tail = parts
            body = ternary([(i, o[1]) for i, o in others], body)
            if split is split_for:
                return f"{head} {body}{tail}"
            if split is split_port:
                return f"{head}{body}{tail}"
            return f"{head}({body}{tail}"
    if not original.rstrip().endswith(";") or original.lstrip().startswith(
            ("assign", "localparam", "parameter", "logic", "wire")):
        raise SchemaError("no run-time form for: " + " ".join(original.split()))
    text = ""
    for mutant_id, statement in mutated:
        text += f"{indent}if {selected(mutant_id)} begin\n{statement}\n{indent}end else "
    return f"{text}begin\n{original}\n{indent}end"


# ============================================================================
# Apply to a tree copy
# ============================================================================

def declaration(lines):
    """Index after the module's port list, where the selector goes"""
    for index, text in enumerate(lines):
        if re.match(r"\s*module\b", text):
            for end in range(index, len(lines)):
                if code(lines[end]).strip() == ");":
                    return end + 1
    raise SchemaError("no module port list found")


SELECTOR_LINES = [
    "",
    f"  int unsigned {SELECTOR} = 0;",
    f"  initial void'($value$plusargs(\"{PLUSARG}=%d\", {SELECTOR}));",
    "",
]


def apply_schema(mutants, tree, hand_table):
    """Place every row of mutants in the copy. Returns the rows that need a
    copy of their own and a note per row whose line moved."""
    owned = hand_ids(hand_table)
    separate = []
    notes = {}
    edits = defaultdict(dict)
    statements = {}
    texts = {}

    def lines_of(file):
        if file not in texts:
            path = tree / file
            if not path.is_file():
                raise SchemaError(f"no file {file}")
            texts[file] = path.read_text().splitlines()
        return texts[file]

    # Rows of the hand table
    done = set()
    for mutant in mutants:
        key = owned.get(mutant.id)
        if not key or key in done:
            continue
        done.add(key)
        entries = hand_table[key]
        if any(new == "copy" for _, _, _, new in entries):
            separate += [m for m in mutants if m.id in key.split(",")]
            continue
        for file, line, old, new in entries:
            lines = lines_of(file)
            if not (0 < line <= len(lines) and same_code(lines[line - 1], old)):
                raise SchemaError(f"{key}: hand line {file}:{line} does not hold its old text")
            if line - 1 in edits[file]:
                raise SchemaError(f"{key}: line {file}:{line} is edited twice")
            indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
            edits[file][line - 1] = (line - 1, indent + new)
        for mutant_id in key.split(","):
            match = next((m for m in mutants if m.id == mutant_id), None)
            if match:
                line_index = find_line(lines_of(match.file), match)
                if line_index + 1 != match.line:
                    notes[match.id] = f"moved to line {line_index + 1}"

    # Rows derived from their line, grouped by the statement that holds them
    for mutant in mutants:
        if mutant.id in owned:
            continue
        lines = lines_of(mutant.file)
        index = find_line(lines, mutant)
        if index + 1 != mutant.line:
            notes[mutant.id] = f"moved to line {index + 1}"
        first, last = statement_span(lines, index)
        key = (mutant.file, first)
        if key in statements and statements[key].last != last:
            raise SchemaError(f"{mutant.id}: statements overlap in {mutant.file}")
        statements.setdefault(key, Statement(mutant.file, first, last)).rows.append(
            (mutant, index))

    for statement in statements.values():
        lines = lines_of(statement.file)
        span = range(statement.first, statement.last + 1)
        original = "\n".join(code(lines[i]) for i in span)
        mutated = []
        for mutant, index in statement.rows:
            changed = [code(lines[i]) if i != index else code(mutated_line(lines[i], mutant))
                       for i in span]
            mutated.append((mutant.id, "\n".join(changed)))
        try:
            text = schema_text(original, mutated)
        except SchemaError as error:
            ids = " ".join(mutant.id for mutant, _ in statement.rows)
            raise SchemaError(f"{ids}: {error}") from None
        for i in span:
            if i in edits[statement.file]:
                raise SchemaError(f"{statement.file}:{i + 1} is edited twice")
        edits[statement.file][statement.first] = (statement.last, text)

    # Replace from the bottom of each file, then declare the selector
    for file, changes in edits.items():
        lines = lines_of(file)
        for first in sorted(changes, reverse=True):
            last, text = changes[first]
            lines[first:last + 1] = text.split("\n")
        at = declaration(lines)
        lines[at:at] = SELECTOR_LINES
        (tree / file).write_text("\n".join(lines) + "\n")
    return separate, notes
