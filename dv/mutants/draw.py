#!/usr/bin/env python3
"""Draw one-line RTL mutants and write them to the mutant table.

Candidate lines are statement lines of rtl/bmcr_*.sv (package excluded) on
which one of the fault operators applies. Lines are drawn with shuf, whose
random source is expanded from the seed given on the command line, and each
line takes the first operator of OPERATORS that applies to it.

  draw.py --seed-file dv/mutants/seed.txt [--control 15] [--data 15] [--append] [--list]
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "ci", "status",
           "note"]

# fault operators, in the order they are tried on a line
OPERATORS = ["equality", "relation", "logic", "arithmetic", "reset", "constant", "negation", "index"]

# default test of a unit, refined by hand in the table before the first run
UNIT_TEST = {
    "top": "bringup",
    "ingress": "missing_packet",
    "timebase": "bringup",
    "scheduler": "resample_ratio1",
    "resampler": "unit_resampler",
    "codec_port": "ref_bypass",
    "framer": "ref_bypass",
    "registers": "registers",
    "wrappers": "bringup",
    "servo": "unit_servo_random",
    "rate_estimator": "unit_rate_random",
}

UNIT_OF_FILE = [
    (r"bmcr_top\.sv", "top"),
    (r"bmcr_(ingress|ingress_fifo|ts_store)\.sv", "ingress"),
    (r"bmcr_timebase\.sv", "timebase"),
    (r"bmcr_sched\w*\.sv", "scheduler"),
    (r"bmcr_resampler\.sv", "resampler"),
    (r"bmcr_codec_port\.sv", "codec_port"),
    (r"bmcr_tdm_framer\.sv", "framer"),
    (r"bmcr_regs\w*\.sv", "registers"),
    (r"bmcr_(sync|reset_sync|toggle_sync|sp_ram|async_fifo)\.sv", "wrappers"),
    (r"bmcr_servo\.sv", "servo"),
    (r"bmcr_rate_est\.sv", "rate_estimator"),
]

KEYWORDS = {
    "module", "endmodule", "begin", "end", "if", "else", "case", "endcase", "unique", "unique0",
    "priority", "default", "for", "assign", "always", "always_ff", "always_comb", "always_latch",
    "initial", "function", "endfunction", "return", "posedge", "negedge", "or", "import",
    "automatic", "generate", "endgenerate", "typedef", "enum", "struct", "packed", "localparam",
    "parameter", "logic", "bit", "wire", "reg", "int", "integer", "genvar", "input", "output",
    "inout", "signed", "unsigned", "type", "var", "byte", "shortint", "longint",
}
DECL_WORDS = {
    "logic", "bit", "wire", "reg", "int", "integer", "byte", "shortint", "longint", "genvar",
    "localparam", "parameter", "input", "output", "inout", "var", "typedef", "import",
}

# tokens
TOKEN_RE = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<str>"(?:[^"\\]|\\.)*")
  | (?P<sys>\$[A-Za-z_]\w*)
  | (?P<num>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+ | '[01xXzZ](?![\w']) | \d[\d_]*(?:\.\d+)?)
  | (?P<id>[A-Za-z_]\w*(?:::[A-Za-z_]\w*)*)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|\+\+|--|~&|~\||~\^|\^~|::
          |[-+*/%<>=!~&|^?:;,.()\[\]{}'#@])
    """,
    re.VERBOSE,
)


class Token:
    __slots__ = ("kind", "text", "start", "end")

    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end

    def __repr__(self):
        return f"{self.kind}:{self.text}"


def tokenize(text):
    tokens = []
    pos = 0
    while pos < len(text):
        match = TOKEN_RE.match(text, pos)
        if not match:
            raise ValueError(f"cannot read {text[pos:pos + 20]!r}")
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        pos = match.end()
    return tokens


def strip_comments(lines):
    """Blank out // and /* */ comments, keeping line numbers and columns."""
    out = []
    in_block = False
    for line in lines:
        result = []
        index = 0
        while index < len(line):
            if in_block:
                close = line.find("*/", index)
                if close < 0:
                    result.append(" " * (len(line) - index))
                    index = len(line)
                else:
                    result.append(" " * (close + 2 - index))
                    index = close + 2
                    in_block = False
            elif line.startswith("//", index):
                result.append(" " * (len(line) - index))
                index = len(line)
            elif line.startswith("/*", index):
                in_block = True
            elif line[index] == '"':
                close = index + 1
                while close < len(line) and line[close] != '"':
                    close += 2 if line[close] == "\\" else 1
                result.append(line[index:close + 1])
                index = close + 1
            else:
                result.append(line[index])
                index += 1
        out.append("".join(result).rstrip())
    return out


# declarations and types
class TypeInfo:
    def __init__(self, base, packed=0, unpacked=0, flags=False):
        self.base = base
        self.packed = packed
        self.unpacked = unpacked
        # one bit per stream, [NumStreams-1:0]
        self.flags = flags


def count_dims(tokens, index):
    """Count bracketed dimensions from tokens[index]; return (count, next index)."""
    count = 0
    while index < len(tokens) and tokens[index].text == "[":
        depth = 0
        while index < len(tokens):
            if tokens[index].text == "[":
                depth += 1
            elif tokens[index].text == "]":
                depth -= 1
                if depth == 0:
                    break
            index += 1
        index += 1
        count += 1
    return count, index


def parse_declaration(tokens, types, variables):
    """Record the names declared by one declaration statement (tokens without ';')."""
    index = 0
    while index < len(tokens) and tokens[index].text in ("input", "output", "inout", "var",
                                                         "automatic", "const", "static"):
        index += 1
    if index >= len(tokens):
        return
    word = tokens[index].text
    if word in ("localparam", "parameter", "typedef", "genvar", "import"):
        return
    if word in ("logic", "bit", "wire", "reg"):
        base = "bit"
    elif word in ("int", "integer", "byte", "shortint", "longint"):
        base = "int"
    elif tokens[index].kind == "id":
        base = word
    else:
        return
    index += 1
    while index < len(tokens) and tokens[index].text in ("signed", "unsigned"):
        index += 1
    dims_start = index
    packed, index = count_dims(tokens, index)
    flags = base == "bit" and "".join(t.text for t in tokens[dims_start:index]) == "[NumStreams-1:0]"
    while index < len(tokens):
        if tokens[index].kind != "id":
            break
        name = tokens[index].text
        unpacked, index = count_dims(tokens, index + 1)
        variables[name] = TypeInfo(base, packed, unpacked, flags)
        depth = 0
        while index < len(tokens):
            text = tokens[index].text
            if text in "([{":
                depth += 1
            elif text in ")]}":
                depth -= 1
            elif text == "," and depth == 0:
                index += 1
                break
            index += 1


def parse_typedefs(text, types):
    """Find enums, packed structs and vector typedefs in a whole source text."""
    flat = " ".join(strip_comments(text.splitlines()))
    for match in re.finditer(r"typedef\s+enum\b[^{]*\{([^}]*)\}\s*(\w+)\s*;", flat):
        members = [m.split("=")[0].strip() for m in match.group(1).split(",") if m.strip()]
        types[match.group(2)] = {"kind": "enum", "members": members}
    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", flat):
        fields = {}
        for field in match.group(1).split(";"):
            if field.strip():
                parse_declaration(tokenize(field), types, fields)
        types[match.group(2)] = {"kind": "struct", "fields": fields}
    for match in re.finditer(r"typedef\s+(logic|bit)\b([^;{}]*?)(\w+)\s*;", flat):
        if "[" in match.group(2):
            types[match.group(3)] = {"kind": "vector"}


def target_kind(tokens, types, variables):
    """Return 'bit', 'enum', 'multi' or None (unknown) for an assignment target."""
    if not tokens or tokens[0].kind != "id":
        return "multi" if tokens and tokens[0].text == "{" else None
    info = variables.get(tokens[0].text)
    if info is None:
        return None
    base, packed, unpacked, flags = info.base, info.packed, info.unpacked, info.flags
    index = 1
    while index < len(tokens):
        text = tokens[index].text
        if text == "[":
            depth = 0
            slice_select = False
            start = index
            while index < len(tokens):
                if tokens[index].text == "[":
                    depth += 1
                elif tokens[index].text == "]":
                    depth -= 1
                    if depth == 0:
                        break
                elif tokens[index].text in (":", "+:", "-:") and depth == 1:
                    slice_select = True
                index += 1
            index += 1
            if unpacked:
                unpacked -= 1
            elif slice_select:
                return "multi"
            elif packed:
                packed -= 1
            elif base in types and types[base]["kind"] in ("struct", "vector"):
                base, packed = "bit", 0
            elif index - start > 0 and base == "int":
                base, packed = "bit", 0
            else:
                return None
        elif text == "." and index + 1 < len(tokens):
            if packed or unpacked or base not in types or types[base]["kind"] != "struct":
                return None
            field = types[base]["fields"].get(tokens[index + 1].text)
            if field is None:
                return None
            base, packed, unpacked, flags = field.base, field.packed, field.unpacked, field.flags
            index += 2
        else:
            break
    if packed == 1 and not unpacked and flags:
        return "bit"
    if packed or unpacked:
        return "multi"
    if base == "bit":
        return "bit"
    if base in types and types[base]["kind"] == "enum":
        return "enum"
    return "multi"


# one operator on one line
def is_operand_end(token):
    return token is not None and (token.kind in ("id", "num", "str") or token.text in (")", "]", "}"))


def bracket_depths(tokens):
    """Depth inside [] for each token; a cast width such as (A + 1)'(x) counts as inside."""
    depths = []
    depth = 0
    for token in tokens:
        if token.text == "]":
            depth -= 1
        depths.append(depth)
        if token.text == "[":
            depth += 1
    for index, token in enumerate(tokens):
        if token.text != ")" or index + 1 >= len(tokens) or tokens[index + 1].text != "'":
            continue
        level = 0
        for start in range(index, -1, -1):
            if tokens[start].text == ")":
                level += 1
            elif tokens[start].text == "(":
                level -= 1
                if level == 0:
                    break
        for inner in range(start, index + 1):
            depths[inner] += 1
    return depths


def replace(line, token, text):
    return line[:token.start] + text + line[token.end:]


def constant_swap(text):
    if text == "'0":
        return "'1"
    if text == "'1":
        return "'0"
    if text in ("0", "1"):
        return "1" if text == "0" else "0"
    match = re.fullmatch(r"(\d*)'([bBdDhHoO])([0-9a-fA-F_]+)", text)
    if match:
        digits = match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(2).lower()])
        if value in (0, 1):
            return f"{match.group(1)}'{match.group(2)}{1 - value}"
    return None


def mutate(line, info):
    """Return (operator, new line) for the first operator that applies, or None.

    info holds: 'expr' (index of the first token of the expression part),
    'continued' (the line continues a statement and starts with a binary
    operator when it starts with one), 'reset' (the line assigns a reset
    value), 'enum_members' (the members of the target's enum, if any).
    """
    tokens = tokenize(line)
    if not tokens:
        return None
    depths = bracket_depths(tokens)
    first = info["expr"]

    def previous(index):
        if index == 0:
            return Token("id", "", 0, 0) if info["continued"] else None
        return tokens[index - 1]

    def expression_tokens():
        for index in range(first, len(tokens)):
            if depths[index] == 0:
                yield index, tokens[index]

    # equality
    for index, token in expression_tokens():
        swap = {"==": "!=", "!=": "==", "===": "!==", "!==": "==="}.get(token.text)
        if swap:
            return "equality", replace(line, token, swap)

    # relation
    for index, token in expression_tokens():
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}.get(token.text)
        if swap and is_operand_end(previous(index)):
            return "relation", replace(line, token, swap)

    # logic
    for index, token in expression_tokens():
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}.get(token.text)
        if swap and is_operand_end(previous(index)):
            return "logic", replace(line, token, swap)

    # arithmetic
    for index, token in expression_tokens():
        swap = {"+": "-", "-": "+"}.get(token.text)
        if swap and is_operand_end(previous(index)):
            return "arithmetic", replace(line, token, swap)

    # reset value
    if info["reset"] and first < len(tokens) and tokens[-1].text == ";":
        value = line[tokens[first].start:tokens[-1].start].strip()
        members = info["enum_members"]
        if constant_swap(value):
            new_value = constant_swap(value)
        elif members and value in members:
            new_value = members[(members.index(value) + 1) % len(members)]
        elif members is not None:
            new_value = None
        else:
            new_value = f"~({value})"
        if new_value:
            return "reset", line[:tokens[first].start] + new_value + line[tokens[-1].start:]

    # constant 0/1, never a cast width or a replication count
    for index, token in expression_tokens():
        if token.kind != "num":
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        if following in ("'", "{"):
            continue
        swap = constant_swap(token.text)
        if swap:
            return "constant", replace(line, token, swap)

    # negation: an if condition, then a logical not, then a ternary select
    for index, token in expression_tokens():
        if token.text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            depth = 0
            for close in range(index + 1, len(tokens)):
                if tokens[close].text == "(":
                    depth += 1
                elif tokens[close].text == ")":
                    depth -= 1
                    if depth == 0:
                        inner = line[tokens[index + 1].end:tokens[close].start]
                        if re.fullmatch(r"!\s*[\w.\[\]]+", inner.strip()):
                            new_inner = inner.strip()[1:].strip()
                        else:
                            new_inner = "!(" + inner + ")"
                        return "negation", (line[:tokens[index + 1].end] + new_inner
                                            + line[tokens[close].start:])
            break
    for index, token in expression_tokens():
        if token.text == "!":
            return "negation", line[:token.start] + line[token.end:]
    if first < len(tokens) and not info["continued"]:
        depth = 0
        for index in range(first, len(tokens)):
            text = tokens[index].text
            if text in "([{":
                depth += 1
            elif text in ")]}":
                depth -= 1
                if depth < 0:
                    break
            elif text == "?" and depth == 0:
                condition = line[tokens[first].start:tokens[index - 1].end]
                return "negation", (line[:tokens[first].start] + "!(" + condition + ") "
                                    + line[tokens[index].start:])

    # index off by one, on a single-index select
    for index, token in enumerate(tokens):
        if token.text != "[" or index == 0 or not is_operand_end(tokens[index - 1]):
            continue
        depth = 0
        single = True
        for close in range(index, len(tokens)):
            text = tokens[close].text
            if text == "[":
                depth += 1
            elif text == "]":
                depth -= 1
                if depth == 0:
                    break
            elif text in (":", "+:", "-:") and depth == 1:
                single = False
        else:
            continue
        if not single:
            continue
        inner = line[token.end:tokens[close].start].strip()
        if re.fullmatch(r"\d+", inner):
            new_inner = str(int(inner) - 1) if int(inner) > 0 else "1"
        else:
            new_inner = f"{inner} - 1"
        return "index", line[:token.end] + new_inner + line[tokens[close].start:]
    return None


# statements of one file
def unit_of(path):
    name = os.path.basename(path)
    for pattern, unit in UNIT_OF_FILE:
        if re.fullmatch(pattern, name):
            return unit
    return "other"


BOOLEAN_OPS = {"==", "!=", "===", "!==", "<", "<=", ">", ">=", "&&", "||", "!"}


def is_boolean(tokens):
    depth = 0
    for index, token in enumerate(tokens):
        if token.text in "([{":
            depth += 1
        elif token.text in ")]}":
            depth -= 1
        elif token.text == "?" and depth == 0:
            return False
    for index, token in enumerate(tokens):
        if token.text in BOOLEAN_OPS:
            if token.text in ("<", "<=", ">", ">=") and not is_operand_end(
                    tokens[index - 1] if index else None):
                continue
            return True
    return False


def is_counter(target_tokens, rhs_tokens):
    """target <= target +/- a literal constant"""
    target = "".join(t.text for t in target_tokens)
    rhs = [t.text for t in rhs_tokens]
    for split in range(1, len(rhs)):
        if rhs[split] in ("+", "-") and "".join(rhs[:split]) == target:
            rest = rhs[split + 1:]
            return len(rest) == 1 and rhs_tokens[split + 1].kind == "num"
    return False


def parse_file(path, types):
    """Group one RTL file into statements and record its declarations."""
    with open(os.path.join(ROOT, path)) as handle:
        raw = handle.read().splitlines()
    lines = strip_comments(raw)
    variables = {}
    local_types = dict(types)
    parse_typedefs("\n".join(raw), local_types)

    # lines inside preprocessor conditionals are left out
    excluded = [False] * len(lines)
    depth = 0
    for number, line in enumerate(lines):
        stripped = line.strip()
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            depth += 1
            excluded[number] = True
        elif re.match(r"`endif\b", stripped):
            depth -= 1
            excluded[number] = True
        elif depth or stripped.startswith("`"):
            excluded[number] = True

    # group lines into statements
    # an instance takes its parameter and port lists one connection a line
    statements = []
    current = None
    instance = None
    module = None
    for number, line in enumerate(lines):
        if excluded[number]:
            continue
        tokens = tokenize(line)
        if not tokens:
            continue
        texts = [t.text for t in tokens]
        if current is None and instance and texts[0] in (".", ")"):
            hint = "structure"
            if texts[0] == "." and instance == "ports":
                hint = "connection"
            elif texts[0] == ")":
                instance = "ports" if "(" in texts else None
            statements.append({"lines": [(number, line, tokens)], "tokens": tokens, "hint": hint,
                               "module": module})
            continue
        if current is None:
            current = {"lines": [], "tokens": []}
            if (tokens[0].kind == "id" and texts[0] not in KEYWORDS and len(texts) > 1
                    and (texts[1] == "#" or (len(texts) > 2 and tokens[1].kind == "id"
                                             and texts[2] == "("))):
                instance = "params" if texts[1] == "#" else "ports"
                module = texts[0]
                current["hint"] = "structure"
                current["lines"].append((number, line, tokens))
                current["tokens"].extend(tokens)
                statements.append(current)
                current = None
                continue
        current["lines"].append((number, line, tokens))
        current["tokens"].extend(tokens)
        if statement_complete(current):
            statements.append(current)
            current = None
    if current:
        statements.append(current)

    # declarations first, so that targets resolve whatever their order
    ports = {}
    name = None
    for statement in statements:
        kind = statement.get("hint") or statement_kind(statement["tokens"], local_types)
        statement["kind"] = kind
        if kind in ("declaration", "header"):
            body = statement["tokens"]
            if kind == "header":
                if body[0].text == "module":
                    name = body[1].text
                for port in header_ports(body):
                    parse_declaration(port, local_types, ports)
                continue
            parse_declaration([t for t in body if t.text != ";"], local_types, variables)
        elif kind == "function":
            parse_function(statement, local_types, variables)
    variables.update(ports)

    # counters: anything stepped by a literal from its own value
    counters = set()
    for statement in statements:
        target, rhs = split_statement(statement["tokens"], statement["kind"])
        if target and is_counter(target, rhs):
            counters.add(target_name(target))
    return {"path": path, "statements": statements, "variables": variables, "types": local_types,
            "module": name, "ports": ports, "counters": counters}


def target_name(target):
    """The signal a target writes, without its selects."""
    text = "".join(t.text for t in target)
    return re.sub(r"\[[^\]]*\]", "", text)


def file_candidates(context, modules):
    """Yield candidate dicts for every mutable statement line of one RTL file."""
    path = context["path"]
    statements = context["statements"]

    # walk the statements with the reset branch tracked by begin/end depth
    begin_depth = 0
    reset_depth = None
    function_kind = None
    for statement in statements:
        kind = statement["kind"]
        tokens = statement["tokens"]
        if kind == "function":
            function_kind = statement.get("return_kind")
        elif kind == "endfunction":
            function_kind = None
        reset_here = reset_depth is not None and begin_depth > reset_depth
        if kind == "reset_if":
            reset_depth = begin_depth
        for token in tokens:
            if token.text == "begin":
                begin_depth += 1
            elif token.text == "end":
                begin_depth -= 1
                if reset_depth is not None and begin_depth <= reset_depth:
                    reset_depth = None
        if kind not in ("assign", "procedural", "condition", "label", "connection", "return"):
            continue
        yield from statement_candidates(context, statement, kind, reset_here, modules,
                                        function_kind)


def statement_complete(statement):
    tokens = statement["tokens"]
    first = tokens[0].text
    depth = sum(1 if t.text in "([{" else -1 if t.text in ")]}" else 0 for t in tokens)
    last = tokens[-1].text
    if first == "module":
        return last == ";" and depth == 0
    if depth > 0:
        return False
    if first in ("if", "else", "end", "begin", "for", "always_ff", "always_comb", "always",
                 "initial", "unique", "unique0", "priority", "case", "endcase", "endmodule",
                 "endfunction", "default"):
        return True
    if first == "function":
        return last == ";"
    if first.startswith(".") or first == ".":
        return True
    if last in (";", "begin", "end", "(", ","):
        return last != "(" or depth == 0
    if re.fullmatch(r"\)\s*\w+\s*\(", " ".join(t.text for t in tokens[-3:])):
        return True
    return False


def statement_kind(tokens, types):
    texts = [t.text for t in tokens]
    first = texts[0]
    if first in ("module", "#"):
        return "header"
    if first == "function":
        return "function"
    if first == "endfunction":
        return "endfunction"
    if first in ("always_ff", "always_comb", "always", "initial", "for", "begin", "endmodule",
                 "endcase", "typedef"):
        return "structure"
    if first == "end" and len(texts) > 1 and texts[1] == "else":
        texts = texts[1:]
        first = "else"
    if first == "end":
        return "structure"
    if first == "else":
        if len(texts) > 1 and texts[1] == "if":
            return "condition"
        return "structure"
    if first == "if":
        if re.fullmatch(r"if\(!\w*rst\w*\)(begin)?", "".join(texts)):
            return "reset_if"
        return "condition"
    if first in ("unique", "unique0", "priority", "case"):
        return "condition"
    if first == "assign":
        return "assign"
    if first == "return":
        return "return"
    if first == ".":
        return "connection"
    if first in DECL_WORDS:
        return "declaration"
    if first == "default" or (len(texts) > 1 and texts[1] in (":", ",") and "?" not in texts
                              and tokens[0].kind in ("id", "num")):
        return "label"
    if first == ")" or first == "#":
        return "structure"
    if tokens[0].kind == "id":
        # type name then a declared name, or a module then an instance or parameters
        index = 1
        while index < len(tokens) and texts[index] in ("signed", "unsigned"):
            index += 1
        dims, index = count_dims(tokens, index)
        if index < len(tokens) and tokens[index].kind == "id" and texts[index] not in KEYWORDS:
            if index + 1 < len(tokens) and texts[index + 1] == "(":
                return "structure"
            return "declaration"
        if len(texts) > 1 and texts[1] == "#":
            return "structure"
        if first in KEYWORDS:
            return "structure"
        return "procedural"
    if first == "{":
        return "procedural"
    return "structure"


def header_ports(tokens):
    """Split a module header into port declarations."""
    texts = [t.text for t in tokens]
    ports = []
    depth = 0
    start = None
    for index, text in enumerate(texts):
        if text == "(":
            depth += 1
            if depth == 1 and (index == 0 or texts[index - 1] != "#"):
                start = index + 1
            continue
        if text == ")":
            depth -= 1
            if depth == 0 and start is not None:
                ports.append(tokens[start:index])
                start = None
            continue
        if text == "," and depth == 1 and start is not None:
            ports.append(tokens[start:index])
            start = index + 1
    return [p for p in ports if p]


def parse_function(statement, types, variables):
    tokens = statement["tokens"]
    texts = [t.text for t in tokens]
    index = 1
    while index < len(texts) and texts[index] in ("automatic", "static"):
        index += 1
    open_paren = texts.index("(")
    return_tokens = tokens[index:open_paren - 1]
    kind = None
    if return_tokens:
        word = return_tokens[0].text
        has_dims = any(t.text == "[" for t in return_tokens)
        if word in ("logic", "bit") and not has_dims:
            kind = "bit"
        elif word in types and types[word]["kind"] == "enum":
            kind = "enum"
        else:
            kind = "multi"
    statement["return_kind"] = kind
    for port in header_ports(tokens[open_paren - 1:]):
        parse_declaration(port, types, variables)


def split_statement(tokens, kind):
    """Return (target tokens, right-hand side tokens) of a statement."""
    texts = [t.text for t in tokens]
    target, rhs = [], tokens
    if kind == "assign":
        equal = texts.index("=")
        target, rhs = tokens[1:equal], tokens[equal + 1:]
    elif kind == "procedural" or (kind == "label" and ":" in texts):
        body = tokens
        if kind == "label":
            colon = texts.index(":")
            body = tokens[colon + 1:]
        depth = 0
        for index, token in enumerate(body):
            if token.text in "([{":
                depth += 1
            elif token.text in ")]}":
                depth -= 1
            elif token.text in ("<=", "=") and depth == 0:
                target, rhs = body[:index], body[index + 1:]
                break
    elif kind == "connection":
        rhs = tokens[3:]
        while rhs and rhs[-1].text in (",", ")"):
            rhs = rhs[:-1]
    elif kind == "return":
        rhs = tokens[1:]
    else:
        return [], []
    return target, [t for t in rhs if t.text != ";"]


def statement_candidates(context, statement, kind, reset_here, modules, function_kind):
    path = context["path"]
    types = context["types"]
    variables = context["variables"]
    tokens = statement["tokens"]
    target, rhs = split_statement(tokens, kind)

    if kind in ("condition",) or (kind == "label" and not target):
        class_ = "control"
    else:
        if kind == "return":
            resolved = function_kind
        elif kind == "connection":
            port = modules.get(statement.get("module"), {}).get(tokens[1].text)
            resolved = target_kind([tokens[1]], types, {tokens[1].text: port}) if port else None
        else:
            resolved = target_kind(target, types, variables)
        if resolved in ("bit", "enum"):
            class_ = "control"
        elif target and target_name(target) in context["counters"]:
            class_ = "control"
        elif resolved is None and is_boolean(rhs):
            class_ = "control"
        else:
            class_ = "data"

    enum_members = None
    if target and target_kind(target, types, variables) == "enum":
        base = variables[target[0].text].base
        if target[0].text in variables and len(target) == 1:
            enum_members = types[base]["members"]
        else:
            enum_members = []

    previous_last = None
    for position, (number, line, line_tokens) in enumerate(statement["lines"]):
        if position == 0:
            if kind == "assign" or (kind in ("procedural", "label") and target):
                expr = next((i for i, t in enumerate(line_tokens) if rhs and t is rhs[0]),
                            len(line_tokens))
            elif kind == "connection":
                expr = 2
            elif kind == "return":
                expr = 1
            else:
                expr = 0
            continued = False
        else:
            expr = 0
            continued = is_operand_end(previous_last)
        previous_last = line_tokens[-1]
        info = {
            "expr": expr,
            "continued": continued,
            "reset": reset_here and position == 0 and kind == "procedural" and len(statement["lines"]) == 1,
            "enum_members": enum_members,
        }
        try:
            result = mutate(line, info)
        except ValueError:
            result = None
        if result is None:
            continue
        operator, new_line = result
        yield {
            "unit": unit_of(path),
            "file": path,
            "line": number + 1,
            "class": class_,
            "operator": operator,
            "old": line.strip(),
            "new": new_line.strip(),
        }


def raw_line(path, number):
    with open(os.path.join(ROOT, path)) as handle:
        return handle.read().splitlines()[number - 1]


def candidates():
    types = {}
    with open(os.path.join(ROOT, "rtl", "bmcr_pkg.sv")) as handle:
        parse_typedefs(handle.read(), types)
    contexts = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if re.fullmatch(r"bmcr_\w+\.sv", name) and name != "bmcr_pkg.sv":
            contexts.append(parse_file(f"rtl/{name}", types))
    modules = {c["module"]: c["ports"] for c in contexts}
    result = []
    for context in contexts:
        path = context["path"]
        found = list(file_candidates(context, modules))
        # old text must find its line alone, so repeated lines are left out
        with open(os.path.join(ROOT, path)) as handle:
            keys = [re.sub(r"\s+", "", l) for l in handle.read().splitlines()]
        for item in found:
            # the table keeps the line as written, comments included
            item["old"] = raw_line(path, item["line"]).strip()
            comment = item["old"].find("//")
            if comment >= 0:
                item["new"] = item["new"] + " " + item["old"][comment:]
            if keys.count(re.sub(r"\s+", "", item["old"])) == 1:
                result.append(item)
    return result


def random_source(seed, size=1 << 20):
    """Bytes for shuf's --random-source, expanded from the seed."""
    return hashlib.shake_256(f"bmcr-mutants-{seed}".encode()).digest(size)


def shuffle(keys, seed, tag):
    with tempfile.NamedTemporaryFile(delete=False) as source:
        source.write(random_source(f"{seed}-{tag}"))
        source_name = source.name
    try:
        output = subprocess.run(["shuf", f"--random-source={source_name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source_name)
    return [line for line in output.splitlines() if line]


def read_table(path):
    header, rows = [], []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                header.append(line)
            elif line and line.split("\t")[0] != "id":
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    seed = parser.add_mutually_exclusive_group(required=True)
    seed.add_argument("--seed", help="seed of the draw")
    seed.add_argument("--seed-file", help="file whose first line is the seed of the draw")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="data lines to draw")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--list", action="store_true", help="print every candidate and stop")
    parser.add_argument("--table", default=os.path.join(ROOT, TABLE))
    args = parser.parse_args()

    if args.seed_file:
        with open(args.seed_file) as handle:
            args.seed = handle.readline().strip()
        seed_text = f"--seed-file {os.path.relpath(os.path.abspath(args.seed_file), ROOT)}"
    else:
        seed_text = f"--seed {args.seed}"
    pool = candidates()
    if args.list:
        for item in pool:
            print("\t".join(str(item[c]) for c in ("unit", "file", "line", "class", "operator", "old", "new")))
        return 0

    header, rows = [], []
    if os.path.exists(args.table):
        if not args.append:
            print(f"{args.table} exists: a later draw only adds rows (--append)", file=sys.stderr)
            return 1
        header, rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    by_key = {f"{item['file']}:{item['line']}": item for item in pool}

    drawn = []
    for class_, count in (("control", args.control), ("data", args.data)):
        keys = [f"{i['file']}:{i['line']}" for i in pool if i["class"] == class_]
        picked = [k for k in shuffle(keys, args.seed, class_)
                  if (by_key[k]["file"], by_key[k]["old"]) not in taken][:count]
        if len(picked) < count:
            print(f"only {len(picked)} {class_} lines left to draw", file=sys.stderr)
            return 1
        drawn.extend(by_key[k] for k in picked)

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for item in drawn:
        rows.append({
            "id": f"m{next_id:02d}",
            "unit": item["unit"],
            "file": item["file"],
            "line": str(item["line"]),
            "class": item["class"],
            "operator": item["operator"],
            "old": item["old"],
            "new": item["new"],
            "test": UNIT_TEST.get(item["unit"], "bringup"),
            "ci": "no",
            "status": "drawn",
            "note": "-",
        })
        next_id += 1

    header.append(f"# drawn by dv/mutants/draw.py {seed_text} --control {args.control}"
                  f" --data {args.data}; test, ci, status and note are kept by hand")
    with open(args.table, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            if any("\t" in row[c] for c in COLUMNS):
                raise ValueError(f"tab in row {row['id']}")
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"{len(drawn)} rows added to {os.path.relpath(args.table, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
