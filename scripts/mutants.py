#!/usr/bin/env python3
# RTL mutant table

import argparse
import concurrent.futures
import csv
import fnmatch
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
TABLE_NOTE = ("# Deliberate test faults, drawn by scripts/mutants.py draw and applied only to copies "
              "under build/mutants by scripts/mutants.py run. The RTL never contains them.")
DRAW_PREFIX = "# Draw with seed "
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "class", "operator", "old_text", "new_text", "test", "status",
           "reason"]
CLASSES = ("control", "datapath")
MAX_WAIVED = 2

# Units in the draw, each with its files and the test variant that exercises them
# A pattern is matched against the path from the repository root. The first unit that
# matches a file owns it.
UNITS = [
    ("fft_core", ["rtl/common/hr_fft_*.sv", "rtl/common/hr_cmul3.sv"], "fft_core/default"),
    ("crc32", ["rtl/common/hr_crc32_128.sv"], "crc32/default"),
    ("log2", ["rtl/common/hr_log2.sv"], "log2/default"),
    ("div", ["rtl/common/hr_div_pipe.sv"], "div/a32_b16_q16"),
    ("fifo", ["rtl/common/hr_fifo.sv", "rtl/common/hr_fifo_flops.sv"], "fifo/flop_w16_d16"),
    ("fifo", ["rtl/common/hr_fifo_ram.sv"], "fifo/ram_w32_d16"),
    ("skid", ["rtl/common/hr_skid.sv"], "skid/default"),
    ("ram", ["rtl/common/hr_ram_sp.sv", "rtl/common/hr_ram_1r1w.sv"], "ram/behavioural"),
    ("round_sat", ["rtl/common/hr_round_sat.sv"], "round_sat/in8_out5"),
    ("reset_sync", ["rtl/common/hr_reset_sync.sv"], "reset_sync/default"),
    ("ingress", ["rtl/ingest/hr_ingress.sv", "rtl/ingest/hr_ingress_header.sv"],
     "ingress/default"),
    ("aligner", ["rtl/ingest/hr_aligner*.sv", "rtl/ingest/hr_frag_map.sv"], "aligner/default"),
    ("conditioner", ["rtl/ingest/hr_conditioner*.sv"], "conditioner/default"),
    ("range_fft", ["rtl/ingest/hr_range_fft*.sv"], "range_fft/default"),
    ("ingest_chain", ["rtl/ingest/hr_cube_writer*.sv"], "ingest_chain/default"),
    ("doppler", ["rtl/post/hr_doppler*.sv"], "doppler/full"),
    ("cfar", ["rtl/post/hr_cfar*.sv"], "cfar/full"),
    ("report", ["rtl/post/hr_report*.sv"], "report/default"),
    ("regs", ["rtl/top/hr_regs*.sv"], "regs/default"),
    ("frame_seq", ["rtl/top/hr_frame_seq*.sv"], "frame_seq/default"),
]

# Package and generated files are never drawn
EXCLUDED_FILES = ["rtl/common/hr_pkg.sv", "rtl/common/hr_twiddle_rom.sv"]

# Lines that only one build of a unit elaborates, keyed by file and the enclosing generate
# block label or `ifdef macro
SCOPE_TESTS = {
    ("rtl/common/hr_fifo.sv", "g_ram"): "fifo/ram_w32_d16",
    ("rtl/common/hr_ram_sp.sv", "HR_ASAP7_MACROS"): "ram/macros",
    ("rtl/common/hr_ram_1r1w.sv", "HR_ASAP7_MACROS"): "ram/macros",
    ("rtl/common/hr_round_sat.sv", "g_wide"): "round_sat/in6_out8",
}

# Words of a target name that mark control logic
CONTROL_WORDS = {
    "valid", "ready", "enable", "fire", "take", "accept", "stall", "mode", "count", "counter",
    "pointer", "address", "addr", "index", "slot", "producer", "consumer", "cursor", "timer",
    "credit", "remaining", "pending", "busy", "done", "start", "open", "full", "empty", "grant",
    "request", "select", "last", "first", "pulse", "irq", "error", "kind", "phase", "push", "pop",
    "load", "hit", "active",
}

# Operators in the order they are tried
OPERATORS = [
    ("eq", "== to !="),
    ("ne", "!= to =="),
    ("lt", "< to <="),
    ("le", "<= to <"),
    ("gt", "> to >="),
    ("ge", ">= to >"),
    ("and", "&& to ||"),
    ("or", "|| to &&"),
    ("not", "! dropped"),
    ("add", "+ to -"),
    ("sub", "- to +"),
    ("ternary", "?: branches swapped"),
    ("shift", "<< to >>, >> to <<, >>> to >>"),
    ("bitand", "& to |"),
    ("bitor", "| to &"),
    ("xor", "^ to |"),
    ("invert", "~ dropped"),
    ("literal", "lowest bit of a literal flipped"),
    ("fill", "'0 to '1, '1 to '0"),
    ("index", "constant index moved by one"),
]

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<literal>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+)
  | (?P<fill>'[01xXzZ](?![\w']))
  | (?P<tick>'[({])
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<directive>`\w+)
  | (?P<op><<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~|->|\+:|-:|::|\+\+|--|.)
""", re.VERBOSE)

OPENERS = {"(": ")", "[": "]", "{": "}", "'(": ")", "'{": "}"}
CLOSERS = {")", "]", "}"}
DECLARATION_TYPES = {"logic", "bit", "wire", "reg", "var", "int", "integer", "byte", "shortint",
                     "longint", "genvar", "signed", "unsigned"}
PROCEDURE_KEYWORDS = {"always", "always_ff", "always_comb", "always_latch", "initial", "final"}
BLOCK_WORDS = {"begin", "end", "else", "endcase", "endfunction", "endtask", "endmodule",
               "endpackage", "endgenerate", "generate", "join", "join_any", "join_none", "fork",
               "default"}
LOOP_KEYWORDS = {"for", "while", "repeat", "foreach", "forever", "do"}
QUALIFIERS = {"unique", "unique0", "priority"}


class Token:
    __slots__ = ("kind", "text", "start", "end", "depth", "in_index", "fixed")

    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.depth = 0
        self.in_index = False
        self.fixed = False


class Candidate:
    def __init__(self, path, number, raw, mutation_class, operator, new_raw, test, scope):
        self.path = path
        self.number = number
        self.raw = raw
        self.mutation_class = mutation_class
        self.operator = operator
        self.new_raw = new_raw
        self.test = test
        self.scope = scope


def say(message):
    print(message, flush=True)


def normalize(text):
    return " ".join(text.split())


# ---------------------------------------------------------------------------
# Source scanning

def strip_comments(lines):
    # Blank out comments and strings in place, so that columns still match the source
    code_lines = []
    in_block = False
    for line in lines:
        chars = list(line)
        index = 0
        in_string = False
        while index < len(chars):
            pair = line[index:index + 2]
            if in_block:
                if pair == "*/":
                    chars[index] = chars[index + 1] = " "
                    in_block = False
                    index += 2
                    continue
                chars[index] = " "
            elif in_string:
                if line[index] == "\\":
                    chars[index] = " "
                    if index + 1 < len(chars):
                        chars[index + 1] = " "
                    index += 2
                    continue
                if line[index] == '"':
                    in_string = False
                chars[index] = " "
            elif pair == "//":
                for rest in range(index, len(chars)):
                    chars[rest] = " "
                break
            elif pair == "/*":
                chars[index] = chars[index + 1] = " "
                in_block = True
                index += 2
                continue
            elif line[index] == '"':
                in_string = True
                chars[index] = " "
            index += 1
        code_lines.append("".join(chars))
    return code_lines


def tokenize(code):
    tokens = []
    for match in TOKEN_RE.finditer(code):
        if match.lastgroup == "space":
            continue
        tokens.append(Token(match.lastgroup, match.group(), match.start(), match.end()))
    return tokens


def mark_depths(tokens):
    # Record bracket depth, index context, cast widths and replication counts
    stack = []
    for position, token in enumerate(tokens):
        token.depth = len(stack)
        token.in_index = "[" in stack
        if token.text in OPENERS:
            stack.append(token.text if token.text in ("(", "[") else "{")
        elif token.text in CLOSERS and stack:
            stack.pop()
            token.depth = len(stack)
        if token.text == "'(" and position > 0:
            previous = tokens[position - 1]
            if previous.kind in ("ident", "number"):
                previous.fixed = True
            elif previous.text == ")":
                close_level = 0
                for back in range(position - 1, -1, -1):
                    if tokens[back].text == ")":
                        close_level += 1
                    elif tokens[back].text in ("(", "'("):
                        close_level -= 1
                        if close_level == 0:
                            for inner in range(back, position):
                                tokens[inner].fixed = True
                            break
    for position, token in enumerate(tokens):
        if token.text not in ("{", "'{"):
            continue
        level = 0
        for forward in range(position + 1, len(tokens)):
            text = tokens[forward].text
            if level == 0 and text in ("{", "'{"):
                if forward > position + 1:
                    for inner in range(position + 1, forward):
                        tokens[inner].fixed = True
                break
            if level == 0 and text in (",", "}"):
                break
            if text in ("(", "[", "'("):
                level += 1
            elif text in (")", "]"):
                level -= 1
                if level < 0:
                    break


def statement_kind(tokens, procedural, in_case):
    if not tokens:
        return "empty"
    lead = [token.text for token in tokens]
    position = 0
    while position < len(lead) and lead[position] in ("end", "else", "begin"):
        position += 1
    if position > 0 and (position == len(lead) or lead[position] == ":"):
        return "block"
    while position < len(lead) and lead[position] in QUALIFIERS:
        position += 1
    if position >= len(lead):
        return "block"
    head = lead[position]
    if head == "if":
        return "if" if procedural else "generate"
    if head in ("case", "casez", "casex"):
        return "case" if procedural else "generate"
    if head in LOOP_KEYWORDS:
        return "loop"
    if head in BLOCK_WORDS:
        return "block"
    if head == "assign":
        return "assign"
    if head in ("localparam", "parameter"):
        return "param"
    if head in ("input", "output", "inout", "ref"):
        return "port"
    if head in ("typedef", "struct", "enum", "union"):
        return "typedef"
    if head in ("module", "package", "interface", "program"):
        return "header"
    if head in ("import", "export"):
        return "import"
    if head in ("function", "task"):
        return "function"
    if head in PROCEDURE_KEYWORDS:
        return "procedure"
    if head == "return":
        return "return"
    if tokens[position].kind == "directive":
        return "directive"
    if head in DECLARATION_TYPES or head == "automatic" or head == "static":
        return "declaration"
    if tokens[position].kind == "ident":
        rest = lead[position + 1:]
        # Skip a package scope on a type name
        if len(rest) >= 2 and rest[0] == "::":
            rest = rest[2:]
        if rest and rest[0] == "#":
            return "instance"
        if len(rest) >= 2 and re.match(r"[A-Za-z_]", rest[0]) and rest[1] == "(":
            return "instance"
        if rest and re.match(r"[A-Za-z_]", rest[0]) and not procedural:
            return "declaration"
        if rest and re.match(r"[A-Za-z_]", rest[0]) and re.search(r"_[te]$", head):
            return "declaration"
    if in_case and procedural:
        level = 0
        for text in lead[position:]:
            if text in ("(", "[", "{", "'(", "'{"):
                level += 1
            elif text in (")", "]", "}"):
                level -= 1
            elif level == 0 and text in ("=", "<="):
                break
            elif level == 0 and text == ":":
                return "case_item"
    if tokens[position].kind in ("number", "literal") and in_case and procedural:
        return "case_item"
    return "statement" if procedural else "other"


def statement_complete(tokens, depth_after, kind, saw_paren, first_line):
    if depth_after > 0:
        return False
    if not tokens:
        return True
    last = tokens[-1].text
    if kind == "header":
        return last == ";" and (saw_paren or first_line)
    if kind == "case" and last == ")":
        return True
    if last == ";":
        return True
    words = [token.text for token in tokens]
    if "begin" in words:
        begin_at = len(words) - 1 - words[::-1].index("begin")
        tail = words[begin_at + 1:]
        if not tail or (len(tail) == 2 and tail[0] == ":"):
            return True
    if last in BLOCK_WORDS or last in ("endcase", "endfunction", "endtask"):
        return True
    if len(words) >= 2 and words[-2] == ":" and words[0] in ("end", "endcase"):
        return True
    if last == ":" and kind in ("case_item", "block", "generate"):
        return True
    if last.startswith("`") or kind == "directive":
        return True
    return False


def assignment_index(tokens, start):
    # Find the assignment operator of a statement at bracket depth zero
    base = tokens[start].depth if start < len(tokens) else 0
    for position in range(start, len(tokens)):
        token = tokens[position]
        if token.depth == base and token.text in ("=", "<=") and not token.in_index:
            return position
    return None


def label_end(tokens):
    # Return the position after the label of a case item
    for position, token in enumerate(tokens):
        if token.text == ":" and token.depth == tokens[0].depth:
            return position + 1
    return None


def condition_span(tokens):
    # Return the token range inside the first parenthesis after if or case
    for position, token in enumerate(tokens):
        if token.text in ("if", "case", "casez", "casex"):
            if position + 1 < len(tokens) and tokens[position + 1].text == "(":
                level = 0
                for forward in range(position + 1, len(tokens)):
                    if tokens[forward].text in ("(", "'("):
                        level += 1
                    elif tokens[forward].text == ")":
                        level -= 1
                        if level == 0:
                            return position + 2, forward
                return position + 2, len(tokens)
    return None


def target_of(tokens, assign_at):
    # Describe the assigned signal: its name, struct field and index count
    target = {"base": "", "field": "", "indexes": 0, "slice": False}
    position = 0
    while position < assign_at:
        token = tokens[position]
        if token.kind == "ident" and token.text != "assign" and not target["base"]:
            target["base"] = token.text
        elif token.text == "." and position + 1 < assign_at and target["base"]:
            target["field"] = tokens[position + 1].text
            target["indexes"] = 0
            position += 1
        elif token.text == "[" and target["base"]:
            level = 0
            for forward in range(position, assign_at):
                text = tokens[forward].text
                if text == "[":
                    level += 1
                elif text == "]":
                    level -= 1
                    if level == 0:
                        break
                elif level == 1 and text in (":", "+:", "-:"):
                    target["slice"] = True
            target["indexes"] += 1
            position = forward
        elif token.text == "{":
            break
        position += 1
    return target


def enum_types():
    # Collect every enum type name of the RTL, packages included
    names = set()
    for source in sorted((ROOT / "rtl").glob("*/*.sv")):
        text = "\n".join(strip_comments(source.read_text().split("\n")))
        for match in re.finditer(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", text):
            names.add(match.group(1))
    return names


DECLARATION_RE = re.compile(
    r"^\s*(?:input|output|inout)?\s*(?:var\s+)?(\w+(?:::\w+)?)\b\s*(?:signed|unsigned)?\s*"
    r"((?:\[[^\]]*\]\s*)*)(\w+)\b\s*((?:\[[^\]]*\]\s*)*)(?:[,;)]|$)")


def parse_declarations(code_lines):
    # Map each declared signal to its type and its packed and unpacked dimension counts
    shapes = {}
    for code in code_lines:
        match = DECLARATION_RE.match(code)
        if not match:
            continue
        type_name = match.group(1).split("::")[-1]
        shapes[match.group(3)] = (type_name, match.group(2).count("["), match.group(4).count("["))
    return shapes


def struct_fields():
    # Map every packed struct field name of the RTL to its shapes
    fields = {}
    for source in sorted((ROOT / "rtl").glob("*/*.sv")):
        text = "\n".join(strip_comments(source.read_text().split("\n")))
        for body in re.findall(r"typedef\s+struct\s+packed\s*\{([^}]*)\}", text):
            for line in body.split(";"):
                match = DECLARATION_RE.match(line.strip() + ";")
                if match:
                    shape = (match.group(1).split("::")[-1], match.group(2).count("["), 0)
                    fields.setdefault(match.group(3), set()).add(shape)
    return fields


def name_words(name):
    # Split a name at underscores and at lower-to-upper case steps
    spaced = re.sub(r"([a-z0-9])([A-Z])", r"\1_\2", name)
    return {word.lower() for word in spaced.split("_") if word}


def stem(name):
    return re.sub(r"_(?:[qd]|s\d+|s\d+_q)$", "", name)


def counter_stems(lines):
    # Find signals that are updated from their own value by an add or subtract
    stems = set()
    for line in lines:
        tokens = line["tokens"]
        if line["continuation"] or line["kind"] not in ("assign", "statement", "case_item"):
            continue
        start = label_end(tokens) if line["kind"] == "case_item" else 0
        if start is None:
            continue
        assign_at = assignment_index(tokens, start)
        if assign_at is None:
            continue
        base = target_of(tokens[start:], assign_at - start)["base"]
        if not base:
            continue
        right = tokens[assign_at + 1:]
        own = any(token.kind == "ident" and stem(token.text) == stem(base) for token in right)
        step = any(token.text in ("+", "-") and not token.in_index and is_binary(right, index)
                   for index, token in enumerate(right))
        if own and step:
            stems.add(stem(base))
    return stems


def data_operators(tokens):
    # Tell whether an expression computes a value with arithmetic or bitwise operators and
    # compares nothing
    found = False
    for position, token in enumerate(tokens):
        if token.in_index or token.fixed:
            continue
        if token.text in ("==", "!=", "<", "<=", ">", ">=", "&&", "||", "!", "?"):
            return False
        if token.text in ("^", "~^", "^~", "*"):
            found = True
        if token.text in ("+", "-", "&", "|") and is_binary(tokens, position):
            found = True
    return found


def single_bit(shape, target):
    if shape is None or target["slice"]:
        return False
    type_name, packed, unpacked = shape
    return type_name in ("logic", "bit", "wire", "reg") and target["indexes"] == packed + unpacked


def classify(kind, target, line_tokens, shapes, fields, enums, counters, data_value):
    if kind in ("if", "case"):
        return "control"
    if any(token.text == "?" for token in line_tokens):
        return "control"
    if not target or not target["base"]:
        return "datapath"
    base = target["base"]
    field = target["field"]
    if field:
        field_shapes = fields.get(field, set())
        if field_shapes and all(shape[0] in enums for shape in field_shapes):
            return "control"
        if field_shapes and not data_value and all(single_bit(shape, target)
                                                   for shape in field_shapes):
            return "control"
    else:
        shape = shapes.get(base)
        if shape is not None and shape[0] in enums:
            return "control"
        if single_bit(shape, target) and not data_value:
            return "control"
    if stem(base) in counters:
        return "control"
    if (name_words(base) | name_words(field)) & CONTROL_WORDS:
        return "control"
    return "datapath"


# ---------------------------------------------------------------------------
# Operators

def operand_is_constant(token, loop_names):
    if token is None:
        return False
    if token.kind in ("number", "literal", "fill"):
        return True
    return token.kind == "ident" and (token.text[0].isupper() or token.text in loop_names)


def neighbour(tokens, position, step):
    target = position + step
    if 0 <= target < len(tokens):
        return tokens[target]
    return None


def is_binary(tokens, position):
    previous = neighbour(tokens, position, -1)
    if previous is None:
        return False
    return previous.kind in ("ident", "number", "literal", "fill") or previous.text in CLOSERS


def both_constant(tokens, position, loop_names):
    return (operand_is_constant(neighbour(tokens, position, -1), loop_names)
            and operand_is_constant(neighbour(tokens, position, 1), loop_names))


def replace(raw, token, text):
    return raw[:token.start] + text + raw[token.end:]


def flip_literal(text):
    match = re.fullmatch(r"(\d[\d_]*)?'([sS]?)([bBoOdDhH])([0-9a-fA-FxXzZ?_]+)", text)
    if match:
        prefix = text[:match.start(4)]
        digits = match.group(4)
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
    elif re.fullmatch(r"\d[\d_]*", text):
        prefix = ""
        digits = text
        base = 10
    else:
        return None
    position = len(digits.rstrip("_")) - 1
    char = digits[position]
    if char.lower() in "xz?":
        return None
    value = int(char, 16) ^ 1
    if value >= base:
        return None
    flipped = format(value, "X" if char.isupper() else "x")
    return prefix + digits[:position] + flipped + digits[position + 1:]


def ternary_swap(raw, tokens, region):
    for position in region:
        token = tokens[position]
        if token.text != "?" or token.in_index:
            continue
        depth = token.depth
        nested = 0
        colon = None
        end = None
        for forward in range(position + 1, len(tokens)):
            other = tokens[forward]
            if other.depth < depth:
                if colon is not None:
                    end = forward
                break
            if other.depth != depth:
                continue
            if other.text == "?":
                nested += 1
            elif other.text == ":":
                if nested:
                    nested -= 1
                elif colon is None:
                    colon = forward
                else:
                    break
            elif other.text in (";", ","):
                if colon is not None:
                    end = forward
                break
        if colon is None or end is None or colon == position + 1 or end == colon + 1:
            return None
        first = raw[tokens[position + 1].start:tokens[colon - 1].end]
        second = raw[tokens[colon + 1].start:tokens[end - 1].end]
        return (raw[:tokens[position + 1].start] + second
                + raw[tokens[colon - 1].end:tokens[colon + 1].start] + first
                + raw[tokens[end - 1].end:])
    return None


def index_shift(raw, tokens, region):
    for position in region:
        if tokens[position].text != "[" or position + 2 >= len(tokens):
            continue
        high = tokens[position + 1]
        if high.kind != "number":
            continue
        if tokens[position + 2].text == "]":
            value = int(high.text.replace("_", ""))
            moved = value - 1 if value > 0 else value + 1
            return raw[:high.start] + str(moved) + raw[high.end:]
        if (position + 4 < len(tokens) and tokens[position + 2].text == ":"
                and tokens[position + 3].kind == "number" and tokens[position + 4].text == "]"):
            low = tokens[position + 3]
            high_value = int(high.text.replace("_", ""))
            low_value = int(low.text.replace("_", ""))
            step = -1 if min(high_value, low_value) > 0 else 1
            return (raw[:high.start] + str(high_value + step) + raw[high.end:low.start]
                    + str(low_value + step) + raw[low.end:])
    return None


def apply_operator(name, raw, tokens, region, loop_names):
    simple = {
        "eq": {"==": "!=", "===": "!=="},
        "ne": {"!=": "==", "!==": "==="},
        "lt": {"<": "<="},
        "le": {"<=": "<"},
        "gt": {">": ">="},
        "ge": {">=": ">"},
        "and": {"&&": "||"},
        "or": {"||": "&&"},
        "shift": {"<<": ">>", ">>": "<<", ">>>": ">>"},
        "bitand": {"&": "|"},
        "bitor": {"|": "&"},
        "xor": {"^": "|"},
    }
    if name == "ternary":
        return ternary_swap(raw, tokens, region)
    if name == "index":
        return index_shift(raw, tokens, region)
    for position in region:
        token = tokens[position]
        if token.in_index or token.fixed:
            continue
        if name in simple and token.text in simple[name]:
            if name in ("eq", "ne", "lt", "le", "gt", "ge", "shift") and \
                    both_constant(tokens, position, loop_names):
                continue
            return replace(raw, token, simple[name][token.text])
        if name == "not" and token.text == "!":
            return raw[:token.start] + raw[token.end:]
        if name in ("add", "sub") and token.text == ("+" if name == "add" else "-"):
            if is_binary(tokens, position) and not both_constant(tokens, position, loop_names):
                return replace(raw, token, "-" if name == "add" else "+")
        if name == "invert" and token.text in ("~", "~&", "~|", "~^"):
            return replace(raw, token, token.text[1:])
        if name == "literal" and token.kind in ("literal", "number"):
            following = neighbour(tokens, position, 1)
            if following is not None and following.text == "'(":
                continue
            flipped = flip_literal(token.text)
            if flipped is not None:
                return replace(raw, token, flipped)
        if name == "fill" and token.kind == "fill" and token.text in ("'0", "'1"):
            return replace(raw, token, "'1" if token.text == "'0" else "'0")
    return None


# ---------------------------------------------------------------------------
# Candidate lines

def unit_test(path):
    for unit, patterns, test in UNITS:
        if any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            return unit, test
    return None, None


def unit_files(units=None):
    files = []
    for source in sorted((ROOT / "rtl").glob("*/*.sv")):
        path = source.relative_to(ROOT).as_posix()
        if path in EXCLUDED_FILES:
            continue
        unit, _ = unit_test(path)
        if unit is None or (units and unit not in units):
            continue
        files.append(path)
    return files


def scan_file(path):
    # Walk the file line by line and return every line with its statement context
    raw_lines = (ROOT / path).read_text().split("\n")
    code_lines = strip_comments(raw_lines)
    shapes = parse_declarations(code_lines)
    lines = []
    frames = []
    ifdefs = []
    pending_procedure = False
    function_depth = 0
    depth = 0
    kind = None
    statement_lines = []
    saw_paren = False
    for number, code in enumerate(code_lines, start=1):
        tokens = tokenize(code)
        mark_depths(tokens)
        for token in tokens:
            token.depth += depth
        procedural = function_depth > 0 or any(
            frame[0] == "procedure" for frame in frames)
        in_case = bool(frames) and frames[-1][0] == "case"
        labels = [frame[1] for frame in frames if frame[1]] + [name for name in ifdefs if name]
        continuation = kind is not None
        if not continuation:
            kind = statement_kind(tokens, procedural, in_case) if tokens else None
            statement_lines = []
            saw_paren = False
        if tokens:
            statement_lines.append(number)
        lines.append({
            "number": number,
            "raw": raw_lines[number - 1],
            "tokens": tokens,
            "kind": kind,
            "continuation": continuation,
            "procedural": procedural,
            "function": function_depth > 0,
            "labels": labels,
        })

        # Track preprocessor branches
        stripped = code.strip()
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            words = stripped.split()
            name = words[1] if len(words) > 1 else ""
            ifdefs.append(name if words[0] == "`ifdef" else "!" + name)
        elif stripped.startswith("`else") and ifdefs:
            name = ifdefs.pop()
            ifdefs.append(name[1:] if name.startswith("!") else "!" + name)
        elif stripped.startswith("`endif") and ifdefs:
            ifdefs.pop()

        # Track blocks, procedures and functions
        for position, token in enumerate(tokens):
            text = token.text
            if text in PROCEDURE_KEYWORDS:
                pending_procedure = True
            elif text in ("function", "task"):
                function_depth += 1
            elif text in ("endfunction", "endtask"):
                function_depth -= 1
            elif text == "begin":
                label = ""
                if position + 2 < len(tokens) and tokens[position + 1].text == ":":
                    label = tokens[position + 2].text
                frames.append(("procedure" if pending_procedure else "begin", label))
                pending_procedure = False
            elif text in ("case", "casez", "casex"):
                frames.append(("case", ""))
            elif text in ("end", "endcase") and frames:
                frames.pop()
        if pending_procedure and tokens and tokens[-1].text == ";":
            raise SystemExit(f"mutants: {path}:{number}: a procedure without begin is not "
                             f"supported")

        # Close the statement
        for token in tokens:
            if token.text in OPENERS:
                depth += 1
                saw_paren = True
            elif token.text in CLOSERS:
                depth -= 1
        if kind is not None and statement_complete(tokens, depth, kind, saw_paren,
                                                   len(statement_lines) == 1):
            kind = None
        if not tokens and kind is not None and depth == 0 and not statement_lines:
            kind = None
    return lines, shapes


def elaboration_functions(files):
    # Functions called only from localparam declarations or from other such functions
    bodies = {}
    calls = {}
    for path in files:
        lines, _ = scan_file(path)
        current = None
        for line in lines:
            texts = [token.text for token in line["tokens"]]
            if "function" in texts:
                position = texts.index("function")
                names = [texts[index] for index in range(position, len(texts) - 1)
                         if texts[index + 1] == "("]
                if names:
                    current = names[-1]
                    bodies[current] = (path, line["number"])
                    continue
            if "endfunction" in texts:
                current = None
                continue
            for index in range(len(texts) - 1):
                if texts[index + 1] == "(" and line["tokens"][index].kind == "ident":
                    calls.setdefault(texts[index], []).append(
                        (current, line["kind"] == "param"))
    elaboration = set(bodies)
    changed = True
    while changed:
        changed = False
        for name in sorted(elaboration):
            for caller, in_param in calls.get(name, []):
                if not in_param and (caller is None or caller not in elaboration):
                    elaboration.discard(name)
                    changed = True
                    break
    return elaboration


def literal_localparam(tokens):
    # A logic or bit localparam whose value is written as literals only
    texts = [token.text for token in tokens]
    if len(texts) < 2 or texts[0] != "localparam" or texts[1] != "logic":
        return False
    assign_at = assignment_index(tokens, 0)
    if assign_at is None:
        return False
    return literal_only(tokens[assign_at + 1:])


def literal_only(tokens):
    return all(token.kind in ("literal", "number", "fill") or token.text in
               (",", "{", "}", "'{", ";") for token in tokens)


def candidates(files):
    elaboration = elaboration_functions(files)
    enums = enum_types()
    fields = struct_fields()
    found = []
    for path in files:
        lines, shapes = scan_file(path)
        counters = counter_stems(lines)
        loop_names = set(re.findall(r"\b(?:genvar|for\s*\(\s*int(?:\s+unsigned)?)\s+(\w+)",
                                    (ROOT / path).read_text()))
        _, default_test = unit_test(path)
        function_name = None
        statement = {}
        for line in lines:
            tokens = line["tokens"]
            texts = [token.text for token in tokens]
            if "function" in texts:
                position = texts.index("function")
                names = [texts[index] for index in range(position, len(texts) - 1)
                         if texts[index + 1] == "("]
                function_name = names[-1] if names else function_name
            if not line["continuation"]:
                statement = {"kind": line["kind"], "target": None, "param": False}
            kind = line["kind"]
            if not tokens or kind is None:
                continue
            if "endfunction" in texts:
                function_name = None
                continue
            if line["function"] and function_name in elaboration:
                continue

            # Pick the region of the line that may be changed
            region = None
            effective = kind
            if kind == "param":
                if not line["continuation"]:
                    statement["param"] = literal_localparam(tokens)
                    if statement["param"]:
                        assign_at = assignment_index(tokens, 0)
                        statement["target"] = {"base": texts[assign_at - 1], "field": "",
                                               "indexes": 0, "slice": False}
                        region = range(assign_at + 1, len(tokens))
                elif statement["param"] and literal_only(tokens):
                    region = range(len(tokens))
            elif kind in ("assign", "statement", "return", "case_item"):
                if line["continuation"]:
                    region = range(len(tokens))
                    effective = statement.get("effective", kind)
                else:
                    start = 0
                    if kind == "case_item":
                        start = label_end(tokens)
                        if start is None:
                            continue
                    if kind == "return":
                        region = range(1, len(tokens))
                    else:
                        assign_at = assignment_index(tokens, start)
                        if assign_at is None:
                            continue
                        statement["target"] = target_of(tokens[start:], assign_at - start)
                        statement["data"] = data_operators(tokens[assign_at + 1:])
                        region = range(assign_at + 1, len(tokens))
                        effective = "assignment"
                    statement["effective"] = effective
            elif kind in ("if", "case") and line["procedural"]:
                if line["continuation"]:
                    region = range(len(tokens))
                else:
                    span = condition_span(tokens)
                    if span is None:
                        continue
                    condition = [token.text for token in tokens[span[0]:span[1]]]
                    # Leave the reset test of a flop alone, it belongs to the flop template
                    if len(condition) == 2 and condition[0] == "!" and "rst" in condition[1]:
                        continue
                    region = range(span[0], span[1])
            if region is None or len(region) == 0:
                continue

            mutation_class = classify(kind if kind in ("if", "case") else effective,
                                      statement.get("target"), tokens, shapes, fields, enums,
                                      counters, statement.get("data", False))
            raw = line["raw"]
            for operator, _ in OPERATORS:
                new_raw = apply_operator(operator, raw, tokens, list(region), loop_names)
                if new_raw is not None and normalize(new_raw) != normalize(raw):
                    test = default_test
                    for label in line["labels"]:
                        test = SCOPE_TESTS.get((path, label), test)
                    found.append(Candidate(path, line["number"], raw, mutation_class, operator,
                                           new_raw, test, "/".join(line["labels"])))
                    break
    return found


# ---------------------------------------------------------------------------
# Table

def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    reader = csv.DictReader(lines)
    if reader.fieldnames != COLUMNS:
        raise SystemExit(f"mutants: {shown(TABLE)} does not have the columns "
                         f"{', '.join(COLUMNS)}")
    rows = list(reader)
    for row in rows:
        if None in row or any(row[column] is None for column in COLUMNS):
            raise SystemExit(f"mutants: row {row.get('id')} of {shown(TABLE)} does "
                             f"not have {len(COLUMNS)} fields")
    return rows


def read_draws():
    # Return the draw records kept as comment lines of the table
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return [line.rstrip("\n") for line in handle if line.startswith(DRAW_PREFIX)]


def write_table(rows, draws):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    temporary = TABLE.with_suffix(".tmp")
    with temporary.open("w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        for draw in draws:
            handle.write(draw + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)
    temporary.replace(TABLE)


def random_stream(seed, label, size=1 << 20):
    # Expand the seed into a fixed byte stream for shuf --random-source
    blocks = []
    counter = 0
    while len(blocks) * 32 < size:
        blocks.append(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
        counter += 1
    return b"".join(blocks)[:size]


def shuf_draw(keys, count, seed, label):
    if shutil.which("shuf") is None:
        raise SystemExit("mutants: shuf is not on PATH")
    if len(keys) < count:
        raise SystemExit(f"mutants: only {len(keys)} {label} candidates for {count} draws")
    folder = WORK / "draw"
    folder.mkdir(parents=True, exist_ok=True)
    listing = folder / f"{label}.txt"
    source = folder / f"{label}.random"
    listing.write_text("".join(key + "\n" for key in keys))
    source.write_bytes(random_stream(seed, label))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}",
                             str(listing)], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise SystemExit(f"mutants: shuf failed: {result.stderr.strip()}")
    picked = result.stdout.split()
    if len(picked) != count:
        raise SystemExit(f"mutants: shuf returned {len(picked)} lines, expected {count}")
    return picked


def next_id(rows, draws):
    # Continue after the highest id ever drawn, so that a removed row's id is not reused
    ids = [row["id"] for row in rows] + re.findall(r"\bM\d+\b", " ".join(draws))
    return max((int(identifier[1:]) for identifier in ids), default=0) + 1


def command_list(arguments):
    files = unit_files(arguments.units)
    found = candidates(files)
    WORK.mkdir(parents=True, exist_ok=True)
    output = WORK / "candidates.csv"
    with output.open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["file", "line", "class", "operator", "old_text", "new_text", "test",
                         "scope"])
        for item in found:
            writer.writerow([item.path, item.number, item.mutation_class, item.operator,
                             item.raw.strip(), item.new_raw.strip(), item.test, item.scope])
    for mutation_class in CLASSES:
        total = sum(1 for item in found if item.mutation_class == mutation_class)
        say(f"list: {total} {mutation_class} candidates")
    say(f"list: {len(files)} files, written to {shown(output)}")
    return 0


def command_draw(arguments):
    rows = read_table()
    draws = read_draws()
    if any(draw.startswith(f"{DRAW_PREFIX}{arguments.seed}:") for draw in draws):
        raise SystemExit(f"draw: seed {arguments.seed} was used before, pick a new one")
    taken_lines = {(row["file"], int(row["line"])) for row in rows}
    taken_texts = {(row["file"], normalize(row["old_text"])) for row in rows}
    files = unit_files(arguments.units)
    say(f"draw: scanning {len(files)} files")
    found = [item for item in candidates(files)
             if (item.path, item.number) not in taken_lines
             and (item.path, normalize(item.raw)) not in taken_texts]
    by_key = {f"{item.path}:{item.number}": item for item in found}
    counts = {"control": arguments.control, "datapath": arguments.datapath}
    drawn = []
    for mutation_class in CLASSES:
        keys = [f"{item.path}:{item.number}" for item in found
                if item.mutation_class == mutation_class]
        say(f"draw: {len(keys)} {mutation_class} candidates, drawing {counts[mutation_class]}")
        if counts[mutation_class]:
            drawn += [by_key[key] for key in shuf_draw(keys, counts[mutation_class],
                                                       arguments.seed, mutation_class)]

    # Append the new rows after the existing ones
    identifier = next_id(rows, draws)
    new_rows = []
    for item in drawn:
        new_rows.append({
            "id": f"M{identifier:02d}",
            "file": item.path,
            "line": str(item.number),
            "class": item.mutation_class,
            "operator": item.operator,
            "old_text": item.raw.strip(),
            "new_text": item.new_raw.strip(),
            "test": item.test,
            "status": "",
            "reason": "",
        })
        identifier += 1
    if not new_rows:
        say("draw: nothing to draw")
        return 0
    for row in new_rows:
        say(f"draw: {row['id']} {row['file']}:{row['line']} {row['class']} {row['operator']} "
            f"-> {row['test']}")
    if arguments.dry_run:
        say(f"draw: dry run, {len(new_rows)} rows not written")
        return 0
    command = f"python3 scripts/mutants.py draw --seed {arguments.seed}"
    if arguments.control != 15 or arguments.datapath != 15:
        command += f" --control {arguments.control} --datapath {arguments.datapath}"
    if arguments.units:
        command += f" --units {','.join(arguments.units)}"
    draws.append(f"{DRAW_PREFIX}{arguments.seed}: {new_rows[0]['id']} to {new_rows[-1]['id']}, "
                 f"{command}")
    write_table(rows + new_rows, draws)
    say(f"draw: {len(new_rows)} rows added to {shown(TABLE)}, "
        f"{len(rows) + len(new_rows)} in all")
    changed = uncommitted([row["file"] for row in new_rows])
    for path in changed:
        say(f"draw: warning: {path} has uncommitted changes, so its rows must be committed "
            f"with it")
    return 0


def uncommitted(paths):
    if shutil.which("git") is None or not (ROOT / ".git").exists():
        return []
    result = subprocess.run(["git", "status", "--porcelain", "--"] + sorted(set(paths)),
                            cwd=ROOT, capture_output=True, text=True, check=False)
    return [line[3:] for line in result.stdout.splitlines() if line.strip()]


# ---------------------------------------------------------------------------
# Runs

def shown(path):
    try:
        return path.relative_to(ROOT).as_posix()
    except ValueError:
        return str(path)


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", destination / "rtl")
    shutil.copytree(ROOT / "dv", destination / "dv", ignore=shutil.ignore_patterns("mutants"))
    shutil.copy2(ROOT / "Makefile", destination / "Makefile")
    (destination / "scripts").mkdir()
    shutil.copy2(ROOT / "scripts" / "run_test.sh", destination / "scripts" / "run_test.sh")


def run_test(folder, test, timeout):
    # Build and run one test variant in a copy, then read its status file
    target = f"build/test/{test}/status"
    test_folder = folder / "build" / "test" / test
    log = folder / "make.log"
    with log.open("w") as handle:
        process = subprocess.Popen(["make", "--no-print-directory", "-C", str(folder), target],
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # Stop the whole process group, because make leaves its children running
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"no result within {timeout} s"
    last = ""
    if (test_folder / "run.log").exists():
        lines = (test_folder / "run.log").read_text(errors="replace").strip().splitlines()
        last = lines[-1] if lines else ""
    status = folder / target
    if status.exists():
        verdict = status.read_text().strip()
        if verdict == "pass":
            return "pass", last
        if verdict == "fail":
            return "fail", last or "no output"
    if not (test_folder / "obj" / "Vtb").exists():
        return "build error", f"build log in {shown(test_folder / 'build.log')}"
    return "error", f"make exited {code} without a status, log in {shown(log)}"


def apply_row(row, folder):
    # Replace the one line in the copy, matching the old text with any spacing
    source = folder / row["file"]
    if not source.exists():
        return f"{row['file']} is gone"
    lines = source.read_text().split("\n")
    number = int(row["line"])
    old_text = normalize(row["old_text"])
    if number < 1 or number > len(lines) or normalize(lines[number - 1]) != old_text:
        moved = [index + 1 for index, text in enumerate(lines) if normalize(text) == old_text]
        hint = f", the text is now at line {moved[0]}" if len(moved) == 1 else ""
        return f"old text is not on line {number}{hint}"
    indent = re.match(r"\s*", lines[number - 1]).group()
    lines[number - 1] = indent + row["new_text"]
    source.write_text("\n".join(lines))
    return None


def settle(rows):
    # Judge the rows marked waived or equivalent in the table, which are not run
    settled = {}
    waived = 0
    for row in rows:
        status = row["status"]
        reason = row["reason"].strip()
        if status == "waived":
            waived += 1
            if not reason:
                settled[row["id"]] = ("failed", "waived without a reason")
            elif waived > MAX_WAIVED:
                settled[row["id"]] = ("failed", f"waived, but only {MAX_WAIVED} rows may be")
            else:
                settled[row["id"]] = ("passed", f"waived: {reason}")
        elif status == "equivalent":
            proof = proof_file(reason)
            if proof is None:
                settled[row["id"]] = ("failed", f"equivalent, but the proof '{reason}' is missing")
    return settled


def proof_file(reason):
    # Take the proof file from the first word of the reason
    words = reason.split()
    if not words or not words[0].endswith(".sby") or not (ROOT / words[0]).is_file():
        return None
    return ROOT / words[0]


def run_proof(row, timeout):
    # Lay the unchanged and the faulty RTL side by side and run the proof on them
    proof = proof_file(row["reason"].strip())
    folder = WORK / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "gold" / "rtl")
    shutil.copytree(ROOT / "rtl", folder / "gate" / "rtl")
    problem = apply_row(row, folder / "gate")
    if problem:
        return "failed", f"proof not run, {problem}"
    for source in proof.parent.iterdir():
        if source.is_file():
            shutil.copy2(source, folder / source.name)
    if shutil.which("sby") is None:
        return "failed", "proof not run, sby is not on PATH"
    log = folder / "sby.log"
    with log.open("w") as handle:
        process = subprocess.Popen(["sby", "-f", proof.name], cwd=folder, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "failed", f"proof undecided within {timeout} s"
    status_file = folder / proof.stem / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    lines = log.read_text(errors="replace").splitlines()
    proved = [line.split("engine_0: ", 1)[-1].strip() for line in lines if "Property proved" in line]
    if status == "PASS" and proved:
        return "passed", f"equivalent, {shown(proof)}: {proved[-1]}"
    return "failed", f"equivalent, but {shown(proof)} ended {status}, log in {shown(log)}"


def command_run(arguments):
    rows = read_table()
    if not rows:
        say(f"run: {shown(TABLE)} has no rows")
        say("0 passed, 1 failed")
        return 1
    known = {row["id"] for row in rows}
    unknown = [identifier for identifier in arguments.ids if identifier not in known]
    if unknown:
        raise SystemExit(f"run: unknown ids {', '.join(unknown)}")
    selected = [row for row in rows if not arguments.ids or row["id"] in arguments.ids]
    settled = settle(rows)
    results = {row["id"]: settled[row["id"]] for row in selected if row["id"] in settled}
    proofs = [row for row in selected
              if row["status"] == "equivalent" and row["id"] not in settled]
    to_run = [row for row in selected if row["id"] not in settled and row not in proofs]
    say(f"run: {len(selected)} rows, {len(to_run)} to run, {len(proofs)} proofs to run, "
        f"{len(results)} settled in the table, {arguments.jobs} in parallel")
    lock = threading.Lock()

    # Run every needed test once on an unchanged copy
    tests = sorted({row["test"] for row in to_run})
    baseline = {}
    base = WORK / "base"
    if tests:
        say(f"run: copying the unchanged tree to {shown(base)}")
        copy_tree(base)

    def run_baseline(test):
        outcome, detail = run_test(base, test, arguments.timeout)
        with lock:
            baseline[test] = outcome
            say(f"baseline: {test} {outcome} ({detail})")

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        list(pool.map(run_baseline, tests))

    # Apply each row to its own copy and run its test
    finished = []
    verdicts = {"fail": "killed", "pass": "survived", "build error": "build error",
                "timeout": "timeout", "error": "error"}

    def run_row(row):
        identifier = row["id"]
        if baseline.get(row["test"]) != "pass":
            outcome = ("no baseline", f"{row['test']} does not pass on the unchanged copy")
        else:
            folder = WORK / identifier
            copy_tree(folder)
            problem = apply_row(row, folder)
            if problem:
                outcome = ("does not apply", problem)
            else:
                started = time.monotonic()
                verdict, detail = run_test(folder, row["test"], arguments.timeout)
                outcome = (verdicts[verdict], f"{detail}, {time.monotonic() - started:.0f} s")
        with lock:
            results[identifier] = outcome
            finished.append(identifier)
            say(f"run: [{len(finished)}/{len(to_run)}] {identifier} {row['file']}:{row['line']} "
                f"{row['operator']} -> {outcome[0]}: {outcome[1]}")

    # Run the equivalence proof of each row marked equivalent
    def run_equivalence(row):
        started = time.monotonic()
        say(f"proof: {row['id']} {row['file']}:{row['line']} started")
        outcome, detail = run_proof(row, arguments.timeout)
        with lock:
            results[row["id"]] = (outcome, f"{detail}, {time.monotonic() - started:.0f} s")
            say(f"proof: {row['id']} -> {outcome}: {results[row['id']][1]}")

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        jobs = [pool.submit(run_row, row) for row in to_run]
        jobs += [pool.submit(run_equivalence, row) for row in proofs]
        for job in jobs:
            job.result()

    # Record the outcome of every row that was run
    for row in rows:
        if row["id"] in finished:
            row["status"] = results[row["id"]][0]
    write_table(rows, read_draws())

    # Summarize
    say("")
    say(f"{'mutant':<7} {'file:line':<47} {'test':<23} result")
    passed = 0
    failed = 0
    counts = {}
    for row in selected:
        outcome, _ = results[row["id"]]
        location = f"{row['file']}:{row['line']}"
        say(f"{row['id']:<7} {location:<47} {row['test']:<23} {outcome}")
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome in ("killed", "passed"):
            passed += 1
        else:
            failed += 1
    say("")
    say("run: " + ", ".join(f"{counts[name]} {name}" for name in sorted(counts)))
    for row in selected:
        outcome, detail = results[row["id"]]
        if outcome == "passed":
            say(f"run: {row['id']} counted as passed, {detail}")
        elif outcome == "failed":
            say(f"run: {row['id']} counted as failed, {detail}")
        elif outcome == "survived":
            say(f"run: {row['id']} survived, so it needs a new test or an equivalence proof")
        elif outcome in ("build error", "does not apply"):
            say(f"run: {row['id']} {outcome}, which is no kill, so the row leaves the table "
                f"({detail})")
        elif outcome != "killed":
            say(f"run: {row['id']} {outcome}, which is no kill ({detail})")
    say(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Draw and run the RTL mutant table.")
    parser.add_argument("--work", default="build/mutants",
                        help="work folder for copies, logs and draw files (default: %(default)s)")
    commands = parser.add_subparsers(dest="command", required=True)

    listing = commands.add_parser("list", help="write every candidate line to build/mutants")
    listing.add_argument("--units", type=lambda text: text.split(","), default=None)

    draw = commands.add_parser("draw", help="draw new rows and append them to the table")
    draw.add_argument("--seed", required=True, help="seed text of the shuf random source")
    draw.add_argument("--control", type=int, default=15)
    draw.add_argument("--datapath", type=int, default=15)
    draw.add_argument("--units", type=lambda text: text.split(","), default=None,
                      help="comma-separated units to draw from (default: all listed)")
    draw.add_argument("--dry-run", action="store_true", help="print the rows without writing")

    run = commands.add_parser("run", help="apply each row to a copy and run its test")
    run.add_argument("ids", nargs="*")
    run.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    run.add_argument("--timeout", type=int, default=1800,
                     help="wall-clock limit per build and run in seconds")

    arguments = parser.parse_args()
    global WORK
    WORK = (ROOT / arguments.work).resolve()
    if arguments.command == "list":
        return command_list(arguments)
    if arguments.command == "draw":
        return command_draw(arguments)
    return command_run(arguments)


if __name__ == "__main__":
    sys.exit(main())
