#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or check the table against the RTL."""

import argparse
import math
import re
import subprocess
import sys
from collections import Counter
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FILE_LIST = ROOT / "rtl" / "bsu_rtl.f"
PACKAGE = "rtl/bsu_pkg.sv"
NOT_UNITS = {"rtl/bsu_pkg.sv", "rtl/bsu_top.sv"}
TABLE = Path(__file__).resolve().parent / "mutants.tsv"

# The histogram engine draws over its own list. Its packages, its top and the
# primitives that the suppressor's draw already covers are left out.
ENGINE_FILE_LIST = ROOT / "rtl" / "bsu_hist.f"
ENGINE_PACKAGE = "rtl/bsu_hist_pkg.sv"
ENGINE_NOT_UNITS = {"rtl/bsu_hist_pkg.sv", "rtl/bsu_hist_log_pkg.sv", "rtl/bsu_hist_top.sv",
                    "rtl/bsu_fifo.sv", "rtl/bsu_reset_sync.sv"}

FIRST_DRAW = 30
FIRST_WORD = "batiscan"

HEADER = ("# Deliberate test bugs for measuring the testbenches. A row is only ever applied to "
          "a copy of the RTL, never to the design itself.")
COLUMNS = ("id", "file", "line", "class", "operator", "old", "new", "test", "status")

# Unit testbench of every RTL file
UNIT_OF = {
    "bsu_reset_sync": "ingress",
    "bsu_fifo": "ingress",
    "bsu_ingress": "ingress",
    "bsu_classifier": "ingress",
    "bsu_scheduler": "engine",
    "bsu_scorer": "engine",
    "bsu_scorer_lane": "engine",
    "bsu_egress": "egress",
    "bsu_egress_admit": "egress",
    "bsu_egress_pages": "egress",
    "bsu_egress_arbiter": "egress",
    "bsu_regfile": "regfile",
    "bsu_regfile_head": "regfile",
    "bsu_sram_1p": "former",
    "bsu_line_store": "former",
    "bsu_window_regs": "former",
    "bsu_window_former": "former",
}

# Test of every engine file: the unit testbenches where they exist, else a
# short list of top-level scenes in the four-state simulator, and the register
# header test for the register file
ENGINE_SCENES = "python3 dv/run_hist_tests.py --tests dv/tests/hist_mutant_scenes.txt --sim sim4 -j 2"
ENGINE_TEST_OF = {
    "bsu_sram_2p": "make -C dv/unit/hist_accum sim",
    "bsu_hist_accum": "make -C dv/unit/hist_accum sim",
    "bsu_hist_lane": "make -C dv/unit/hist_lane sim",
    "bsu_hist_scan": "make -C dv/unit/hist_lane sim",
    "bsu_hist_hit_fifo": ENGINE_SCENES,
    "bsu_hist_ingress": ENGINE_SCENES,
    "bsu_hist_divider": ENGINE_SCENES,
    "bsu_hist_echo": ENGINE_SCENES,
    "bsu_hist_regfile": "make -C dv/hist_header sim",
    "bsu_hist_regfile_head": "make -C dv/hist_header sim",
}

# Only synthesis builds the macro tiles of the RAM wrappers, so no testbench
# could catch a fault in them.
SKIPPED_BLOCKS = {"rtl/bsu_sram_1p.sv": {"g_macros"}, "rtl/bsu_sram_2p.sv": {"g_macros"}}

# An assigned name that holds one of these words is control logic
CONTROL_WORDS = {
    "abort", "accept", "arm", "busy", "commit", "count", "credit", "decide", "done", "empty",
    "en", "enable", "end", "error", "full", "give", "gnt", "grant", "index", "irq", "kind",
    "last", "level", "mask", "next", "onehot", "open", "owner", "page", "pending", "phase",
    "pick", "pop", "ptr", "push", "ready", "req", "room", "second", "sel", "slot", "start",
    "state", "stay", "take", "turn", "valid", "verdict", "wait", "we",
}

KEYWORDS = {
    "always", "always_comb", "always_ff", "always_latch", "assign", "begin", "case", "casez",
    "default", "else", "end", "endcase", "endfunction", "endmodule", "for", "function", "if",
    "import", "initial", "module", "priority", "return", "typedef", "unique",
}
DECLARATION_WORDS = {
    "bit", "genvar", "inout", "input", "int", "integer", "localparam", "logic", "output",
    "parameter", "reg", "var", "wire",
}
BIT_TYPES = {"bit", "logic", "reg", "wire"}

STRUCTURE = re.compile(r"(end\s*)?(else\s*)?(begin(\s*:\s*\w+)?)?|end(case|function|module)|"
                       r"always_comb(\s+begin)?|always_ff\s*@.*|always_latch(\s+begin)?|"
                       r"import\s.*")
GENERATE_IF = re.compile(r"(end\s+)?(else\s+)?if\s*\(.*\)\s*begin\s*:\s*\w+")
CONDITION = re.compile(r"(end\s+)?(else\s+)?(unique\s+|priority\s+)?(if|case|casez)\s*\(")


@dataclass
class Candidate:
    path: str
    line: int
    text: str
    kind: str
    operator: str
    new: str


@dataclass
class Parsed:
    regions: list
    condition: tuple = None
    value: tuple = None
    target: str = "other"
    control: bool = False


@dataclass
class OpenStatement:
    condition: bool
    control: bool
    level: int


# Text helpers

def strip_comment(text):
    position = text.find("//")
    return text if position < 0 else text[:position]


def nesting(text, paren=0):
    """Parenthesis, bracket and brace depth at every character, and the final parenthesis depth."""
    bracket = brace = 0
    depth = []
    for char in text:
        paren -= char == ")"
        bracket -= char == "]"
        brace -= char == "}"
        depth.append((paren, bracket, brace))
        paren += char == "("
        bracket += char == "["
        brace += char == "{"
    return depth, paren


def matching_paren(text, open_at):
    level = 0
    for index in range(open_at, len(text)):
        level += text[index] == "("
        level -= text[index] == ")"
        if level == 0:
            return index
    return -1


def split_top(text, separator):
    parts = [""]
    level = 0
    for char in text:
        level += char in "([{"
        level -= char in ")]}"
        if char == separator and level == 0:
            parts.append("")
        else:
            parts[-1] += char
    return parts


def assignment_operator(text):
    """Position and length of the first assignment operator outside any brackets."""
    depth, _ = nesting(text)
    for index in range(len(text)):
        if depth[index] != (0, 0, 0):
            continue
        if text[index:index + 2] in ("<=", "|=", "&=", "^=", "+=", "-="):
            return index, 2
        if (text[index] == "=" and text[index + 1:index + 2] != "="
                and text[index - 1:index] not in ("=", "!", "<", ">")):
            return index, 1
    return -1, 0


def is_binary(text, index):
    before = text[:index].rstrip()[-1:]
    return bool(before) and (before.isalnum() or before in "_)]}'")


def is_control_name(text):
    """True when a name, selects left out, holds a control word.

    Words of four letters or more also count at the end of a token, as in rvalid or tlast.
    """
    tokens = {token for word in re.findall(r"\w+", re.sub(r"\[[^\]]*\]", "", text))
              for token in word.lower().split("_")}
    return any(token in CONTROL_WORDS or any(len(word) > 3 and token.endswith(word)
                                             for word in CONTROL_WORDS) for token in tokens)


def statement_end(lines, first, done):
    """Index of the line where the text gathered from lines[first] satisfies done."""
    text = ""
    for index in range(first, len(lines)):
        text += " " + strip_comment(lines[index]).strip()
        if done(text.strip()):
            return index
    raise SystemExit(f"unterminated statement from line {first + 1}")


def closes_at_semicolon(text):
    depth, paren = nesting(text)
    return paren == 0 and depth[-1][2] == 0 and text.endswith(";")


def closes_parens(text):
    return nesting(text)[1] == 0


# Types

def parse_declaration(code):
    """Names declared by one declaration, as name -> (type, dimensions)."""
    code = code.rstrip(";,").strip()
    code = re.sub(r"^(input|output|inout)\s+", "", code)
    code = re.sub(r"^(var|localparam|parameter)\s+", "", code)
    match = re.match(r"(\w+)(?:\s+(?:unsigned|signed))?\s*((?:\[[^\]]*\]\s*)*)(.*)$", code)
    if not match or not match.group(3).strip():
        return {}
    type_name, packed, rest = match.groups()
    declared = {}
    for part in split_top(rest, ","):
        name = re.match(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)$", part.split("=")[0].strip())
        if name:
            declared[name.group(1)] = (type_name, packed.count("[") + name.group(2).count("["))
    return declared


class Types:
    """Typedefs and struct fields seen by one unit."""

    def __init__(self):
        self.typedefs = {}
        self.fields = {}

    def copy(self):
        other = Types()
        other.typedefs = dict(self.typedefs)
        other.fields = {name: set(kinds) for name, kinds in self.fields.items()}
        return other

    def add_typedef(self, text):
        name = re.search(r"(\w+)\s*;\s*$", text).group(1)
        head = text.split("{")[0]
        if "enum" in head:
            self.typedefs[name] = ("enum", 0)
        elif "struct" in head:
            self.typedefs[name] = ("struct", 0)
            body = text[text.index("{") + 1:text.rindex("}")]
            for field in body.split(";"):
                for field_name, (field_type, dims) in parse_declaration(field).items():
                    self.fields.setdefault(field_name, set()).add(self.resolve(field_type, dims))
        else:
            for type_name, (base, dims) in parse_declaration(text[len("typedef"):]).items():
                self.typedefs[type_name] = self.resolve(base, dims)

    def resolve(self, type_name, dims):
        if type_name in BIT_TYPES:
            return ("bit", dims)
        if type_name in self.typedefs:
            base, inner = self.typedefs[type_name]
            return (base, inner + dims)
        if type_name.endswith("_e"):
            return ("enum", dims)
        return ("other", dims)

    def is_type(self, word):
        return word in self.typedefs or re.fullmatch(r"\w+_[te]", word) is not None


def target_kind(target, names, types):
    """'bit', 'enum' or 'other' for the left-hand side of an assignment."""
    target = target.strip()
    path = re.findall(r"(\w+)((?:\[[^\]]*\])*)", target)
    if target.startswith("{") or not path:
        return "other"
    if len(path) > 1:
        field, selects = path[-1]
        kinds = types.fields.get(field, set())
        if any(base == "enum" for base, _ in kinds):
            return "enum"
        if kinds == {("bit", 0)} and not selects:
            return "bit"
        return "other"
    name, selects = path[0]
    base, dims = names.get(name, ("other", 0))
    if base == "enum" and not selects:
        return "enum"
    if base == "bit" and ":" not in selects and selects.count("[") == dims:
        return "bit"
    return "other"


# Lines of logic

def logic_lines(path, lines, types):
    """Indices of lines that may hold logic, and the names the unit declares."""
    names = {}
    keep = set()
    skipped = SKIPPED_BLOCKS.get(path, set())
    index = 0
    while index < len(lines):
        code = strip_comment(lines[index]).strip()
        word = re.match(r"[`$]?\w*", code).group()
        label = re.search(r"\bbegin\s*:\s*(\w+)", code)

        if (label and label.group(1) in skipped) or word == "initial":
            level = 1
            while level > 0:
                index += 1
                text = strip_comment(lines[index])
                level += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        elif code.startswith("`ifndef BSU_ASSERTIONS_OFF"):
            level = 1
            while level > 0:
                index += 1
                text = strip_comment(lines[index]).strip()
                level += text.startswith(("`ifdef", "`ifndef")) - text.startswith("`endif")
        elif code.startswith("`define"):
            while lines[index].rstrip().endswith("\\"):
                index += 1
        elif code.startswith("`"):
            index = statement_end(lines, index, closes_parens)
        elif word == "module":
            last = statement_end(lines, index,
                                 lambda text: "(" in text and closes_at_semicolon(text))
            for number in range(index, last + 1):
                names.update({name: types.resolve(*declared) for name, declared in
                              parse_declaration(strip_comment(lines[number])).items()})
            index = last
        elif word == "typedef":
            last = statement_end(lines, index, closes_at_semicolon)
            types.add_typedef(" ".join(strip_comment(line).strip()
                                       for line in lines[index:last + 1]))
            index = last
        elif word == "function":
            index = statement_end(lines, index, closes_at_semicolon)
        elif word in DECLARATION_WORDS or (types.is_type(word) and re.match(
                r"\w+\s*(\[[^\]]*\]\s*)*\s\w", code)):
            last = statement_end(lines, index, closes_at_semicolon)
            declaration = " ".join(strip_comment(line).strip() for line in lines[index:last + 1])
            names.update({name: types.resolve(*declared)
                          for name, declared in parse_declaration(declaration).items()})
            index = last
        elif word and word not in KEYWORDS and re.match(r"\w+\s*(#\s*\(|\w+\s*\()", code):
            index = statement_end(lines, index, closes_at_semicolon)
        elif (not code or word == "for" or STRUCTURE.fullmatch(code) or GENERATE_IF.fullmatch(code)
              or re.search(r"\$(fatal|error|warning|info|display)", code)):
            pass
        else:
            keep.add(index)
        index += 1
    return keep, names


def is_counter(target, value):
    """True when the value steps a signal named like the target by a constant."""
    name = re.match(r"\s*(\w+)", target)
    if not name:
        return False
    base = re.sub(r"_(d|q|next)$", "", name.group(1))
    constant = r"(\d+'[bdh]\d+|\w*'\(\d+\)|\d+)"
    return re.search(rf"\b{base}(_(d|q))?\b(\[[^\]]*\])*\s*[+-]\s*{constant}", value) is not None


def parse_line(code, open_statement, in_case, function, names, types):
    """Mutable regions and class of one line, and the statement left open after it."""
    if open_statement:
        _, level = nesting(code, open_statement.level)
        closed = level <= 0 if open_statement.condition else code.endswith(";")
        still_open = None if closed else OpenStatement(open_statement.condition,
                                                       open_statement.control, level)
        return Parsed([(0, len(code))], control=open_statement.control), still_open

    parsed = Parsed([])
    position = 0
    prefix = CONDITION.match(code)
    if prefix:
        parsed.control = True
        open_at = prefix.end() - 1
        close_at = matching_paren(code, open_at)
        if close_at < 0:
            parsed.regions.append((open_at + 1, len(code)))
            return parsed, OpenStatement(True, True, nesting(code)[1])
        parsed.regions.append((open_at + 1, close_at))
        if prefix.group(4) == "if":
            parsed.condition = (open_at + 1, close_at)
        position = close_at + 1
    elif code.startswith("return"):
        closed = code.endswith(";")
        control = is_control_name(function)
        parsed = Parsed([(len("return"), len(code) - closed)], control=control)
        return parsed, None if closed else OpenStatement(False, control, 0)
    else:
        otherwise = re.match(r"(end\s+)?else\b\s*", code)
        if otherwise:
            position = otherwise.end()
        elif in_case:
            depth, _ = nesting(code)
            colons = [i for i, char in enumerate(code) if char == ":" and depth[i] == (0, 0, 0)
                      and code[i - 1:i] != ":" and code[i + 1:i + 2] != ":"]
            op_at, _ = assignment_operator(code)
            if colons and (op_at < 0 or colons[0] < op_at):
                position = colons[0] + 1

    tail = code[position:]
    position += len(tail) - len(tail.lstrip())
    if code.startswith("assign ", position):
        position += len("assign ")
    tail = code[position:]
    op_at, op_len = assignment_operator(tail)
    if op_at <= 0:
        return (parsed if parsed.regions else None), None

    target = tail[:op_at]
    start = position + op_at + op_len
    start += code[start:start + 1] == " "
    closed = code.endswith(";")
    end = len(code) - closed
    parsed.regions.append((start, end))
    parsed.target = target_kind(target, names, types)
    parsed.control = (parsed.control or parsed.target == "bit" or is_control_name(target)
                      or is_counter(target, code[start:end]))
    if not closed:
        return parsed, OpenStatement(False, parsed.control, 0)

    # A compound assignment such as "count += x" gets no stuck value
    if op_len == 1 or tail.startswith("<=", op_at):
        parsed.value = (start, end)
    return parsed, None


# Operators, in the order they are tried

def first_match(text, pattern, mask, depth, binary=False):
    for match in re.finditer(pattern, text):
        index = match.start()
        if mask[index] and depth[index][1] == 0 and (not binary or is_binary(text, index)):
            return match
    return None


def replace(text, match, new):
    return text[:match.start()] + new + text[match.end():]


def swap_arms(text, mask, depth):
    question = next((i for i, char in enumerate(text)
                     if char == "?" and mask[i] and depth[i][1] == 0), -1)
    if question < 0:
        return None
    level = depth[question]
    nested = 0
    colon = -1
    for index in range(question + 1, len(text)):
        if depth[index] != level:
            continue
        if text[index] == "?":
            nested += 1
        elif text[index] == ":" and nested:
            nested -= 1
        elif text[index] == ":":
            colon = index
            break
    if colon < 0:
        return None
    end = colon + 1
    while end < len(text) and depth[end] >= level and text[end] not in ",;" or (
            end < len(text) and depth[end] > level):
        end += 1
    if end == len(text) and text.rstrip().endswith(("&&", "||", "+", "-", "|", "&", "(")):
        return None
    if end == len(text) and level[0] == 0 and not text.endswith(";"):
        return None
    first = text[question + 1:colon].strip()
    second = text[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return f"{text[:question].rstrip()} ? {second} : {first}{text[end:]}"


def mutate(text, parsed):
    """First operator that applies to the line, as (operator, new text), or None."""
    depth, _ = nesting(text)
    mask = [any(start <= i < end for start, end in parsed.regions) for i in range(len(text))]

    match = first_match(text, r"(?<![=!<>])(==|!=)(?!=)", mask, depth)
    if match:
        return "eq_ne", replace(text, match, "!=" if match.group() == "==" else "==")

    match = first_match(text, r"(?<![<>=!\-|])(<=|>=|<|>)(?![<>=])", mask, depth)
    if match:
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        return "lt_le", replace(text, match, swapped)

    match = first_match(text, r"&&|\|\|", mask, depth)
    if match:
        return "and_or", replace(text, match, "||" if match.group() == "&&" else "&&")

    if parsed.condition:
        start, end = parsed.condition
        inner = text[start:end].strip()
        if re.fullmatch(r"!\s*\w[\w.]*(\[[^\]]*\])*", inner):
            inverted = inner[1:].strip()
        else:
            inverted = f"!({inner})"
        return "invert_if", text[:start] + inverted + text[end:]

    match = first_match(text, r"(?<![+\-])[+\-](?![+\-:=>])", mask, depth, binary=True)
    if match:
        return "add_sub", replace(text, match, "-" if match.group() == "+" else "+")

    match = first_match(text, r"(?<![\w'$.])\d+(?![\w'.])", mask, depth)
    if match:
        return "const_plus_one", replace(text, match, str(int(match.group()) + 1))

    swapped = swap_arms(text, mask, depth)
    if swapped:
        return "swap_arms", swapped

    match = first_match(text, r"(?<![&|~^!])[&|](?![&|=\-])", mask, depth, binary=True)
    if match:
        return "bit_and_or", replace(text, match, "|" if match.group() == "&" else "&")

    match = first_match(text, r"!(?!=)|~(?![&|^])", mask, depth)
    if match:
        return "drop_not", replace(text, match, "")

    match = first_match(text, r"(?<![\w'])(1'b[01]|'[01])(?![\w'])", mask, depth)
    if match and parsed.target != "enum":
        flipped = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[match.group()]
        return "flip_const", replace(text, match, flipped)

    if parsed.value and parsed.target != "enum":
        start, end = parsed.value
        stuck = "1'b0" if parsed.target == "bit" else "'0"
        return "stuck", text[:start] + stuck + text[end:]
    return None


def scan(path, package_types):
    lines = (ROOT / path).read_text().splitlines()
    types = package_types.copy()
    keep, names = logic_lines(path, lines, types)
    repeats = Counter(line.strip() for line in lines)
    function = ""
    case_depth = 0
    open_statement = None
    found = []

    for index, line in enumerate(lines):
        code = strip_comment(line).strip()
        header = re.match(r"function\b.*?(\w+)\s*\(", code)
        if header:
            function = header.group(1)
        elif code.startswith("endfunction"):
            function = ""
        if code.startswith("endcase"):
            case_depth -= 1
        elif re.match(r"(unique\s+|priority\s+)?case[z]?\s*\(", code):
            case_depth += 1
        if index not in keep:
            continue

        parsed, open_statement = parse_line(code, open_statement, case_depth > 0, function,
                                            names, types)
        text = line.strip()
        if parsed is None or repeats[text] != 1:
            continue
        result = mutate(text, parsed)
        if result and result[1] != text:
            found.append(Candidate(path, index + 1, text,
                                   "control" if parsed.control else "data", *result))
    return found


def unit_files():
    return [entry for entry in FILE_LIST.read_text().split()
            if not entry.startswith("+") and entry not in NOT_UNITS]


def package_types():
    types = Types()
    lines = (ROOT / PACKAGE).read_text().splitlines()
    index = 0
    while index < len(lines):
        if strip_comment(lines[index]).strip().startswith("typedef"):
            last = statement_end(lines, index, closes_at_semicolon)
            types.add_typedef(" ".join(strip_comment(line).strip()
                                       for line in lines[index:last + 1]))
            index = last
        index += 1
    return types


def test_of(path):
    stem = Path(path).stem
    if stem in ENGINE_TEST_OF:
        return ENGINE_TEST_OF[stem]
    unit = UNIT_OF.get(stem)
    if unit is None:
        raise SystemExit(f"no unit testbench is known for {path}")
    return f"make -C dv/unit/{unit} sim"


# Drawing

def apportion(total, weights, minimum, cap):
    """Largest-remainder shares of total within minimum and cap, ties going to the earlier unit."""
    weight_sum = sum(weights)
    quota = [total * weight / weight_sum if weight_sum else 0.0 for weight in weights]
    seats = [min(cap[i], max(minimum[i], math.floor(quota[i]))) for i in range(len(weights))]
    while sum(seats) < total:
        growing = [i for i in range(len(seats)) if seats[i] < cap[i]]
        if not growing:
            raise SystemExit("not enough candidate lines for the draw")
        seats[max(growing, key=lambda i: (quota[i] - seats[i], -i))] += 1
    while sum(seats) > total:
        shrinking = [i for i in range(len(seats)) if seats[i] > minimum[i]]
        if not shrinking:
            raise SystemExit("the minimum share per unit exceeds the draw")
        seats[min(shrinking, key=lambda i: (quota[i] - seats[i], -i))] -= 1
    return seats


def quotas(paths, candidates, total):
    control = [sum(c.kind == "control" for c in candidates if c.path == p) for p in paths]
    data = [sum(c.kind == "data" for c in candidates if c.path == p) for p in paths]
    lines = [control[i] + data[i] for i in range(len(paths))]
    floor = 1 if total >= len(paths) else 0
    per_unit = apportion(total, lines, [min(floor, n) for n in lines], lines)

    control_total = total // 2
    shares = [per_unit[i] * control[i] / lines[i] if lines[i] else 0.0
              for i in range(len(paths))]
    low = [max(0, per_unit[i] - data[i]) for i in range(len(paths))]
    high = [min(per_unit[i], control[i]) for i in range(len(paths))]
    if not sum(low) <= control_total <= sum(high):
        raise SystemExit("no split of the draw gives half control lines")
    per_control = apportion(control_total, shares, low, high)

    wanted = {}
    for i, path in enumerate(paths):
        wanted[(path, "control")] = per_control[i]
        wanted[(path, "data")] = per_unit[i] - per_control[i]
    return wanted


def shuffled(keys, word):
    command = f"shuf --random-source=<(yes {word})"
    result = subprocess.run(["bash", "-c", command], input="".join(k + "\n" for k in keys),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def draw(paths, candidates, total, word):
    by_key = {f"{c.path}:{c.line}": c for c in candidates}
    wanted = quotas(paths, candidates, total)
    taken = Counter()
    picked = []
    for key in shuffled(list(by_key), word):
        candidate = by_key[key]
        slot = (candidate.path, candidate.kind)
        if taken[slot] < wanted[slot]:
            taken[slot] += 1
            picked.append(candidate)
    order = {path: i for i, path in enumerate(paths)}
    return sorted(picked, key=lambda c: (order[c.path], c.line))


# Table

def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or not line.strip() or tuple(fields) == COLUMNS:
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def format_table(rows):
    out = [HEADER, "\t".join(COLUMNS)]
    out += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    return "\n".join(out) + "\n"


def rows_of(picked, first_id):
    rows = []
    for number, candidate in enumerate(picked, start=first_id):
        if "\t" in candidate.text + candidate.new:
            raise SystemExit(f"{candidate.path}:{candidate.line} holds a tab")
        rows.append({
            "id": f"M{number:02d}",
            "file": candidate.path,
            "line": candidate.line,
            "class": candidate.kind,
            "operator": candidate.operator,
            "old": candidate.text,
            "new": candidate.new,
            "test": test_of(candidate.path),
            "status": "",
        })
    return rows


def check(rows):
    failures = 0
    moved = 0
    retired = [row for row in rows if row["status"].startswith("retired")]
    rows = [row for row in rows if not row["status"].startswith("retired")]
    for row in retired:
        print(f"{row['id']}  retired")
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            problem = "file is gone"
        else:
            hits = [i + 1 for i, line in enumerate(path.read_text().splitlines())
                    if line.strip() == row["old"]]
            problem = ""
            if not hits:
                problem = "line is gone"
            elif len(hits) > 1:
                problem = f"old text occurs on {len(hits)} lines"
            elif row["new"] == row["old"]:
                problem = "new text equals old text"
            elif hits[0] != int(row["line"]):
                moved += 1
                print(f"{row['id']}  {row['file']}:{row['line']}  now on line {hits[0]}")
        if problem:
            failures += 1
            print(f"{row['id']}  {row['file']}:{row['line']}  {problem}")
    print(f"{len(rows) - failures} of {len(rows)} rows match the RTL, {moved} of them on another line")
    return failures == 0


def summary(rows, paths):
    for path in paths:
        mine = [row for row in rows if row["file"] == path]
        control = sum(row["class"] == "control" for row in mine)
        print(f"{path:28s} {len(mine):2d} rows, {control} control")
    control = sum(row["class"] == "control" for row in rows)
    print(f"{len(rows)} rows, {control} control, {len(rows) - control} data")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--check", action="store_true",
                        help="check every row against the RTL and draw nothing")
    parser.add_argument("--add", type=int, metavar="N",
                        help="append N rows on lines that are not in the table yet")
    parser.add_argument("--word", default=FIRST_WORD,
                        help="word that yes repeats as the random source of shuf")
    parser.add_argument("--list", action="store_true",
                        help="print every candidate line with its class and fault")
    parser.add_argument("--engine", action="store_true",
                        help="draw over the histogram engine's files instead of the suppressor's")
    args = parser.parse_args()

    if args.engine:
        global FILE_LIST, PACKAGE, NOT_UNITS
        FILE_LIST, PACKAGE, NOT_UNITS = ENGINE_FILE_LIST, ENGINE_PACKAGE, ENGINE_NOT_UNITS

    if not re.fullmatch(r"\w+", args.word):
        parser.error("the random word must be letters, digits or underscores")
    paths = unit_files()
    if args.check:
        return 0 if check(read_table(args.table)) else 1

    types = package_types()
    candidates = [c for path in paths for c in scan(path, types)]
    if args.list:
        for c in candidates:
            print(f"{c.path}:{c.line}\t{c.kind}\t{c.operator}\t{c.text}\t{c.new}")
        return 0

    if args.add is not None:
        if not args.table.exists():
            parser.error(f"{args.table} does not exist yet")
        if args.word == FIRST_WORD:
            parser.error("a later draw needs a random word of its own")
        rows = read_table(args.table)
        used = {(row["file"], row["old"]) for row in rows}
        fresh = [c for c in candidates if (c.path, c.text) not in used]
        first_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
        rows += rows_of(draw(paths, fresh, args.add, args.word), first_id)
        args.table.write_text(format_table(rows))
        summary(rows, paths)
        return 0

    rows = rows_of(draw(paths, candidates, FIRST_DRAW, args.word), 1)
    text = format_table(rows)
    if args.table.exists() and read_table(args.table):
        if args.table.read_text() != text:
            print(f"{args.table} holds a draw that differs from this one. The table only grows, "
                  "so use --add with a new word, or --table to write elsewhere.")
            return 1
        print(f"{args.table} unchanged")
    else:
        args.table.parent.mkdir(parents=True, exist_ok=True)
        args.table.write_text(text)
    summary(rows, paths)
    return 0


if __name__ == "__main__":
    sys.exit(main())
