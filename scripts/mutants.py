#!/usr/bin/env python3
"""Mutation testing of the RTL: draw one-line faults, apply one to a copy, run its test.

  draw [--seed S] [--add N] [--since REV] [--build B]
                              write dv/mutants/mutants.tsv, or add N rows to it, drawn
                              from the lines changed since REV, top-level rows on build B
  apply ID DIR                copy the sources into DIR with mutant ID applied
  run ID [--timeout S]        apply into build/mutants/ID, build and run its test, then
                              try the row's equivalence proof (dv/mutants/ID.eqy or ID.sby) if it survived
  report [--target T]         summary of the results in build/mutants
  record [ID ...]             copy those results into the table's result column
  ids [--target T] [--longest-first]
                              the ids of the table, for make
  check                       fail when a row's line is no longer in the RTL
"""

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
COPIED = ["rtl", "dv", "mk", "Makefile", "include"]
COLUMNS = ["id", "unit", "line", "class", "operator", "old", "new", "test", "result"]
NOT_RUN = "not run"

DEFAULT_SEED = "cumbrae-ddrc-mutants-1"
DRAW_SIZE = 30
UNIT_CAP = 2

# Wiring-only files and wrappers are left out, and so are the package and the checkers
EXCLUDED = {"cmb_pkg.sv", "cmb_ddrc.sv", "cmb_subchannel.sv", "cmb_ram_sp.sv", "cmb_reset_sync.sv"}

EXIT_KILLED, EXIT_SURVIVED, EXIT_NO_BUILD, EXIT_LINE_GONE, EXIT_TIMEOUT, EXIT_ERROR, EXIT_EQUIVALENT = range(7)

# A top-level row runs the build its test names (TB_BUILDS=dual). A row that names none
# runs the first of AUTO_BUILDS on which the most of its tests pass without the fault.
TOP_BUILDS = ["server", "edge", "dual"]
AUTO_BUILDS = ["server", "edge"]
# At most this many rows may be waived, each with its reason
WAIVER_CAP = 2


def build_root():
    return Path(os.environ.get("BUILD", REPO / "build")).resolve() / "mutants"


# ---------------------------------------------------------------------------
# Tokens
# ---------------------------------------------------------------------------

TOKEN_RE = re.compile(
    r"""
    (?P<ws>\s+)
  | (?P<str>"(?:\\.|[^"\\])*")
  | (?P<num>\d[\d_]*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+
          | '[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+
          | '[01xXzZ](?![\w(])
          | \d[\d_]*)
  | (?P<id>[A-Za-z_$][\w$]*|`\w+)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|<<=|>>=|<=|>=|==|!=|&&|\|\||<<|>>|->|\+:|-:|\*\*|::
          |\+\+|--|\+=|-=|\*=|/=|%=|&=|\|=|\^=|~\^|\^~|~&|~\||[-+*/%<>=!~&|^?:;,.\#@'(){}\[\]])
  | (?P<other>.)
    """,
    re.X,
)

OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}
ASSIGN_OPS = {"=", "<=", "+=", "-=", "|=", "&=", "^=", "*=", "/=", "%=", "<<=", ">>="}

# Binding strength of binary operators, tighter is higher
PRECEDENCE = {
    "**": 11, "*": 10, "/": 10, "%": 10, "+": 9, "-": 9,
    "<<": 8, ">>": 8, "<<<": 8, ">>>": 8, "<": 7, "<=": 7, ">": 7, ">=": 7,
    "==": 6, "!=": 6, "===": 6, "!==": 6, "&": 5, "^": 4, "~^": 4, "^~": 4,
    "|": 3, "&&": 2, "||": 1,
}


class Token:
    __slots__ = ("kind", "text", "start", "end", "depth", "role")

    def __init__(self, kind, text, start, end):
        self.kind, self.text, self.start, self.end = kind, text, start, end
        self.depth = 0
        self.role = ""


def tokenize(code):
    tokens = []
    for match in TOKEN_RE.finditer(code):
        kind = match.lastgroup
        if kind != "ws":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
    return tokens


def strip_comment(line, in_block):
    """Code part of a line with comments blanked out, and whether a block comment stays open."""
    out = []
    i = 0
    while i < len(line):
        if in_block:
            close = line.find("*/", i)
            if close < 0:
                out.append(" " * (len(line) - i))
                return "".join(out), True
            out.append(" " * (close + 2 - i))
            i = close + 2
            in_block = False
            continue
        ch = line[i]
        if ch == '"':
            close = i + 1
            while close < len(line) and line[close] != '"':
                close += 2 if line[close] == "\\" else 1
            out.append(line[i:close + 1])
            i = close + 1
        elif line.startswith("//", i):
            out.append(" " * (len(line) - i))
            break
        elif line.startswith("/*", i):
            in_block = True
        else:
            out.append(ch)
            i += 1
    return "".join(out), in_block


# ---------------------------------------------------------------------------
# Candidate lines
# ---------------------------------------------------------------------------

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "byte", "shortint", "longint", "genvar",
    "localparam", "parameter", "typedef", "import", "input", "output", "inout", "function",
    "endfunction", "task", "endtask", "module", "endmodule", "package", "endpackage", "generate",
    "endgenerate", "struct", "union", "enum", "var", "const", "automatic",
}
STRUCTURE_RE = re.compile(
    r"^\s*((end\s+)?else\s*)?(begin|end|endcase|else)?\s*(:\s*\w+)?\s*(begin)?\s*(:\s*\w+)?\s*$"
)
HEADER_RE = re.compile(r"^\s*(always_ff|always_comb|always_latch|always|initial|final)\b")
INSTANCE_RE = re.compile(r"^\s*(\w+\s*#\s*\(|\w+\s+u_\w+\s*\(|\)\s*u_\w+\s*\(|\.\w+\s*\()")
RESET_IF_RE = re.compile(r"if\s*\(\s*!\s*rst_n\s*\)")
CONDITION_RE = re.compile(r"^\s*(end\s+)?(else\s+)?(unique\s+|priority\s+)?(if|case|casez|while)\s*\(")
LOOP_RE = re.compile(r"\bfor\s*\(")

CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "state", "count", "cnt", "timer", "ptr", "debt", "credit",
    "age", "older", "oldest", "hazard", "dep", "deps", "pick", "grant", "eligible", "full",
    "empty", "busy", "hold", "pending", "urgent", "idle", "done", "free", "hit", "ok", "space",
    "last", "wait", "left", "stall", "block", "blocked", "placed", "release", "alloc", "batch",
    "dir", "turn", "fire", "start", "stop", "clear", "mask", "expired", "head", "tail",
    "youngest", "latest", "parity", "push", "pop", "drop", "due", "legal", "match", "link",
    "linked", "leave", "handoff", "candidate", "owed", "issued", "expiry", "fits", "onehot",
}


class Line:
    """One source line with what the draw needs to know about it."""

    def __init__(self, unit, number, text, code, tokens, statement_lhs, continuation):
        self.unit, self.number, self.text, self.code = unit, number, text, code
        self.tokens = tokens
        self.statement_lhs = statement_lhs
        self.continuation = continuation
        self.klass = ""


def mark_tokens(tokens, depth_at_start, open_assignment):
    """Set each token's bracket depth and find the nonblocking assignment and the protected spans."""
    depth = depth_at_start
    assigned = open_assignment
    protect_until = -1
    for index, tok in enumerate(tokens):
        if tok.text in CLOSERS:
            depth -= 1
        tok.depth = depth
        if tok.text in OPENERS:
            depth += 1
        # Loop headers and the reset condition are never mutated
        if tok.text == "for" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            protect_until = max(protect_until, matching_close(tokens, index + 1))
        if tok.text == "if" and RESET_IF_RE.match(" ".join(t.text for t in tokens[index:index + 5])):
            protect_until = max(protect_until, index + 4)
        if index <= protect_until:
            tok.role = "protected"
            continue
        # The first assignment at statement level; a later <= is a comparison
        if tok.depth == 0 and tok.text in ASSIGN_OPS and (not assigned or tok.text != "<="):
            tok.role = "assign"
            assigned = True
    mark_lvalue(tokens)
    return depth, assigned


def mark_lvalue(tokens):
    """Faults go into the expression and the condition, never into the assigned variable."""
    for index, tok in enumerate(tokens):
        if tok.role != "assign":
            continue
        j = index - 1
        while j >= 0:
            t = tokens[j]
            if t.depth == 0 and (t.text in KEYWORDS or t.text in (")", ":", ";")):
                break
            if t.depth > 0 or t.kind == "id" or t.text in ("[", "]", ".", "{", "}", ","):
                if t.role == "":
                    t.role = "lvalue"
                j -= 1
                continue
            break
        return


def matching_close(tokens, open_index):
    depth = 0
    for index in range(open_index, len(tokens)):
        if tokens[index].text in OPENERS:
            depth += 1
        elif tokens[index].text in CLOSERS:
            depth -= 1
            if depth == 0:
                return index
    return len(tokens) - 1


KEYWORDS = {"assign", "if", "else", "unique", "priority", "case", "default", "begin", "end", "return"}


def lhs_of(tokens):
    """Names of the assigned variable and its fields, without labels and conditions."""
    for index, tok in enumerate(tokens):
        if tok.role == "assign":
            names = [t.text for t in tokens[:index] if t.kind == "id" and t.depth == 0 and t.role != "protected"
                     and t.text not in KEYWORDS and not t.text[0].isupper()]
            return ".".join(names)
    if tokens and tokens[0].text == "return":
        return "return"
    return ""


def scan_unit(path):
    """Every line of a unit that carries logic, with its tokens."""
    unit = path.name
    lines = path.read_text().split("\n")
    result = []
    in_block = False
    in_header = False
    in_instance = False
    in_typedef = False
    depth = 0
    open_assignment = False
    statement_lhs = ""
    declaration = False
    for number, text in enumerate(lines, start=1):
        code, in_block = strip_comment(text, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        first = stripped.split()[0].rstrip("(;")

        # Module header, instances and struct bodies
        if first == "module":
            in_header = True
        if in_header:
            if stripped.endswith(");"):
                in_header = False
            continue
        if in_typedef:
            if stripped.startswith("}"):
                in_typedef = False
            continue
        if re.match(r"^typedef\s+(struct|union|enum)\b", stripped) and not stripped.endswith(";"):
            in_typedef = True
            continue
        if in_instance:
            if stripped == ");":
                in_instance = False
            continue
        if depth == 0 and INSTANCE_RE.match(code) and not re.match(r"^\s*(if|for|case|assign)\b", code):
            in_instance = not stripped.endswith(";")
            continue

        tokens = tokenize(code)
        continuation = depth > 0 or open_assignment
        depth_at_start = depth
        depth, assigned = mark_tokens(tokens, depth_at_start, open_assignment)
        open_assignment = assigned and not stripped.endswith(";")
        if stripped.endswith(";") and depth == 0:
            open_assignment = False

        # Declarations and headers, with their continuation lines
        if not continuation:
            statement_lhs = lhs_of(tokens)
            declaration = (first in DECL_WORDS or re.match(r"^\w+_[te]\b", first)
                           or re.match(r"^\w+::\w+", stripped) or HEADER_RE.match(code))
        if declaration:
            continue
        if not continuation and STRUCTURE_RE.match(code):
            continue
        mutable = [t for t in tokens if t.role != "protected"]
        if not [t for t in mutable if t.kind in ("id", "num") and t.text not in KEYWORDS]:
            continue
        if LOOP_RE.search(code) and all(t.text in ("begin", "end", ":") or t.kind == "id" and t.text.startswith("g_")
                                        for t in mutable):
            continue

        line = Line(unit, number, text, code, tokens, statement_lhs, continuation)
        line.klass = classify(line)
        result.append(line)
    return result


def classify(line):
    """control: conditions, comparisons, logical gating and control state; other: the rest."""
    if CONDITION_RE.match(line.code):
        return "control"
    for tok in line.tokens:
        if tok.role in ("protected", "lvalue"):
            continue
        if tok.text in ("==", "!=", "<", ">", ">=", "&&", "||", "!", "===", "!=="):
            return "control"
        if tok.text == "<=" and tok.role != "assign":
            return "control"
    words = set(re.split(r"[_.]", line.statement_lhs.lower()))
    if words & CONTROL_WORDS:
        return "control"
    return "other"


def candidate_units():
    return sorted(p for p in (REPO / "rtl").glob("*.sv") if p.name not in EXCLUDED)


HUNK_RE = re.compile(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@")


def changed_lines(since):
    """Per unit, the numbers of the lines that were added or changed since a commit."""
    result = subprocess.run(["git", "-C", str(REPO), "diff", "-U0", "--no-color", "--no-ext-diff", since,
                             "--", "rtl"], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"mutants: git diff against {since} failed: {result.stderr.strip()}")
    changed = {}
    unit = None
    for raw in result.stdout.split("\n"):
        if raw.startswith("+++ "):
            name = raw[4:].strip()
            unit = None if name == "/dev/null" else Path(name).name
            continue
        match = HUNK_RE.match(raw)
        if match and unit:
            start, count = int(match.group(1)), int(match.group(2) or 1)
            changed.setdefault(unit, set()).update(range(start, start + count))
    return changed


# ---------------------------------------------------------------------------
# Operators
# ---------------------------------------------------------------------------

def is_unary(tokens, index):
    if index == 0:
        return True
    prev = tokens[index - 1]
    if prev.kind in ("id", "num", "str") or prev.text in CLOSERS:
        return False
    return True


def literal_step(text, step):
    """The literal with its value moved by step, in the same base and size, or None."""
    plain = text.replace("_", "")
    sized = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)", plain)
    if sized:
        size, signed, base, digits = sized.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits, radix) + step
        if value < 0 or (size and value >= 1 << int(size)):
            return None
        if radix == 10:
            body = str(value)
        else:
            body = format(value, {2: "b", 8: "o", 16: "x"}[radix])
            if base.isupper():
                body = body.upper()
            body = body.rjust(len(digits), "0")
        return f"{size}'{signed}{base}{body}"
    if re.fullmatch(r"\d+", plain):
        value = int(plain) + step
        return str(value) if value >= 0 else None
    return None


def expression_end(tokens, start, level, stop_precedence):
    """Index after the operand that starts at start, ending before a weaker operator or a closer."""
    index = start
    while index < len(tokens):
        tok = tokens[index]
        if tok.depth < level:
            return index
        if tok.depth == level:
            if tok.text in (",", ";", "?", ":") or tok.role == "assign":
                return index
            if tok.kind == "op" and tok.text in PRECEDENCE and not is_unary(tokens, index) and index > start:
                if PRECEDENCE[tok.text] <= stop_precedence:
                    return index
        index += 1
    return None


def edits_for(line):
    """Every fault each operator can make on the line, as (operator, [(start, end, text)])."""
    tokens = line.tokens
    code = line.code
    found = []

    def add(operator, *spans):
        found.append((operator, list(spans)))

    for index, tok in enumerate(tokens):
        if tok.role in ("protected", "lvalue"):
            continue
        text = tok.text
        nxt = tokens[index + 1] if index + 1 < len(tokens) else None

        # Equality
        if text in ("==", "!="):
            add("eq_ne", (tok.start, tok.end, "!=" if text == "==" else "=="))

        # Relational, never the nonblocking assignment
        if text in ("<", ">", ">=") or (text == "<=" and tok.role != "assign"):
            add("relational", (tok.start, tok.end, {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[text]))

        # Logical and/or
        if text in ("&&", "||"):
            add("and_or", (tok.start, tok.end, "||" if text == "&&" else "&&"))

        # Constant flip
        if text in ("1'b0", "1'b1", "'0", "'1"):
            flipped = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[text]
            add("const_flip", (tok.start, tok.end, flipped))

        # Constant plus or minus one, not a cast width
        elif tok.kind == "num" and not (nxt and nxt.text == "'") and not re.search(r"[xXzZ?]", text):
            prev = tokens[index - 1] if index else None
            inside_index = prev is not None and prev.text == "[" and nxt is not None and nxt.text == "]"
            if not inside_index:
                for step in (1, -1):
                    stepped = literal_step(text, step)
                    if stepped is not None:
                        add("const_step", (tok.start, tok.end, stepped))

        # Bit select index
        if text == "[" and index + 2 < len(tokens) and tokens[index + 2].text == "]":
            inner = tokens[index + 1]
            if inner.kind == "num" and re.fullmatch(r"\d+", inner.text):
                value = int(inner.text)
                add("index", (inner.start, inner.end, str(value - 1 if value > 0 else value + 1)))
            elif inner.kind == "id" and not inner.text[0].isupper():
                add("index", (inner.start, inner.end, "0"))

        # Drop the right-hand term of a sum or an OR
        if text in ("+", "|", "||") and not is_unary(tokens, index):
            end = expression_end(tokens, index + 1, tok.depth, PRECEDENCE[text])
            if end is not None and end > index + 1:
                stop = tokens[end].start if end < len(tokens) else len(code.rstrip())
                if end < len(tokens) or code.rstrip().endswith(";"):
                    left = tokens[index - 1].end
                    add("drop_term", (left, stop, ""))

        # Swap the two results of a ternary
        if text == "?":
            level = tok.depth
            nested = 0
            colon = None
            for j in range(index + 1, len(tokens)):
                t = tokens[j]
                if t.depth < level:
                    break
                if t.depth == level and t.text == "?":
                    nested += 1
                elif t.depth == level and t.text == ":":
                    if nested == 0:
                        colon = j
                        break
                    nested -= 1
            if colon is not None and colon > index + 1:
                end = None
                for j in range(colon + 1, len(tokens)):
                    t = tokens[j]
                    if t.depth < level or (t.depth == level and t.text in (",", ";")):
                        end = j
                        break
                if end is not None and end > colon + 1:
                    first = code[tokens[index + 1].start:tokens[colon - 1].end]
                    second = code[tokens[colon + 1].start:tokens[end - 1].end]
                    if first != second:
                        add("ternary_swap",
                            (tokens[index + 1].start, tokens[colon - 1].end, second),
                            (tokens[colon + 1].start, tokens[end - 1].end, first))

    # Invert the condition of an if
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?)if\s*\(", code)
    if match and not RESET_IF_RE.match(code[len(match.group(1)):]):
        open_index = next(i for i, t in enumerate(tokens) if t.text == "(")
        close_index = matching_close(tokens, open_index)
        if close_index < len(tokens) and tokens[close_index].text == ")" and close_index > open_index + 1:
            inner = code[tokens[open_index + 1].start:tokens[close_index - 1].end]
            add("invert_condition",
                (tokens[open_index + 1].start, tokens[close_index - 1].end, f"!({inner})"))
    return found


OPERATORS = ["eq_ne", "relational", "and_or", "invert_condition", "const_step", "ternary_swap",
             "index", "const_flip", "drop_term"]


def apply_spans(text, spans):
    for start, end, new in sorted(spans, reverse=True):
        text = text[:start] + new + text[end:]
    return text


def choose_fault(line, seed):
    """The operator and fault for a line, picked by a hash of seed, unit and line; None if none applies."""
    by_operator = {}
    for operator, spans in edits_for(line):
        new_text = apply_spans(line.text, spans)
        if new_text != line.text and new_text.split() != line.text.split():
            by_operator.setdefault(operator, []).append(new_text)
    available = [op for op in OPERATORS if op in by_operator]
    if not available:
        return None
    digest = hashlib.sha256(f"{seed}:{line.unit}:{line.number}".encode()).digest()
    operator = available[digest[0] % len(available)]
    choices = by_operator[operator]
    return operator, choices[int.from_bytes(digest[1:5], "big") % len(choices)]


# ---------------------------------------------------------------------------
# Test of each row
# ---------------------------------------------------------------------------

UNIT_TARGET = {
    "cmb_ecc_enc.sv": "make test-ecc",
    "cmb_ecc_dec.sv": "make test-ecc",
    "cmb_ecc_line_enc.sv": "make test-ecc",
    "cmb_ecc_line_dec.sv": "make test-ecc",
    "cmb_txn_queue.sv": "make test-sched",
    "cmb_sched.sv": "make test-sched",
    "cmb_sched_elig.sv": "make test-sched",
    "cmb_sched_turn.sv": "make test-sched",
    "cmb_timing_spans.sv": "make test-sched",
    "cmb_timing_ready.sv": "make test-sched",
    "cmb_timing_query.sv": "make test-sched",
    "cmb_bank_timing.sv": "make test-sched",
    "cmb_slot_packer.sv": "make test-sched",
    "cmb_regs.sv": "make test-regs",
    "cmb_init_power.sv": "make test-regs",
}

# Top-level units: the test that exercises a line most directly, first match wins
TOP_RULES = [
    (None, r"out_of_range|capacity|decerr|\boor|_oor", "out_of_range"),
    (None, r"poison|uncorrectable", "poison"),
    ("cmb_datapath.sv", r"status|err|corr|syndrome", "ecc"),
    (None, r"merge|mbuf|strobe|partial|wstrb|assembl", "partial_chain"),
    ("cmb_axi_port_rd.sv", r"bypass|pick|out_|inflight|bank", "same_cycle_return"),
    ("cmb_axi_port_rd.sv", r"youngest|head|link|match|next|handoff|leave|alloc|id_q|chain", "same_id_reverse"),
    ("cmb_addr_map.sv", r"xor|hash", "random_mix"),
]
TOP_DEFAULT = {
    "cmb_addr_map.sv": "random_mix",
    "cmb_axi_port.sv": "random_mix",
    "cmb_axi_port_rd.sv": "same_id_reverse+random_mix",
    "cmb_axi_port_wr.sv": "partial_chain+random_mix",
    "cmb_burst_split.sv": "random_mix",
    "cmb_bw_cap.sv": "arb_cap",
    "cmb_datapath.sv": "smoke+partial_chain",
    "cmb_line_fifo.sv": "random_mix",
    "cmb_port_arb.sv": "random_mix",
    "cmb_refresh_rh.sv": "random_mix+reset_traffic",
    "cmb_scrub.sv": "scrub",
}


# Rows on the two-channel build try its own tests first, then the rules above
DUAL_RULES = [
    ("cmb_axi_port_rd.sv", r"youngest|head|link|match|next|handoff|leave|alloc|id_q|chain", "dual_same_id_split"),
    ("cmb_axi_port_wr.sv", r"merge|mbuf|strobe|partial|wstrb|assembl|fetch", "dual_partial_fetch"),
]
DUAL_DEFAULT = {
    "cmb_addr_map.sv": "dual_map_full",
    "cmb_axi_port.sv": "dual_map_full+random_mix",
    "cmb_axi_port_rd.sv": "dual_return_four+dual_outstanding_32",
    "cmb_axi_port_wr.sv": "dual_all_ports_write+dual_partial_fetch",
    "cmb_bw_cap.sv": "dual_cap_rotate",
    "cmb_datapath.sv": "dual_all_ports_write+dual_partial_fetch",
    "cmb_port_arb.sv": "dual_all_ports_write+random_mix",
    "cmb_sc_mask.sv": "dual_map_full",
    "cmb_scrub.sv": "scrub+dual_map_full",
}


def test_for(unit, text, build=None):
    if unit in UNIT_TARGET:
        return UNIT_TARGET[unit]
    lowered = text.lower()
    prefix = f"make test-top TB_BUILDS={build}" if build else "make test-top"
    rules = (DUAL_RULES if build == "dual" else []) + TOP_RULES
    for rule_unit, pattern, test in rules:
        if (rule_unit is None or rule_unit == unit) and re.search(pattern, lowered):
            return f"{prefix} TB_TESTS={test}"
    defaults = DUAL_DEFAULT if build == "dual" else TOP_DEFAULT
    return f"{prefix} TB_TESTS={defaults.get(unit, 'random_mix')}"


# ---------------------------------------------------------------------------
# Table
# ---------------------------------------------------------------------------

def read_table():
    header, rows = [], []
    for raw in TABLE.read_text().split("\n"):
        if not raw:
            continue
        if raw.startswith("#"):
            header.append(raw)
            continue
        fields = raw.split("\t")
        if fields == COLUMNS[:len(fields)]:
            continue
        # Tables written before the result column have eight fields
        if len(fields) == len(COLUMNS) - 1:
            fields.append(NOT_RUN)
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: malformed row in {TABLE.relative_to(REPO)}: {raw}")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
    return header, rows


def write_table(header, rows):
    out = header + ["\t".join(COLUMNS)]
    for row in rows:
        out.append("\t".join(str(row[c]) for c in COLUMNS))
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("\n".join(out) + "\n")


def row_by_id(ident):
    for row in read_table()[1]:
        if row["id"] == ident:
            return row
    sys.exit(f"mutants: no row {ident} in {TABLE.relative_to(REPO)}")


def target_of(row):
    match = re.match(r"make (test-\w+)", row["test"])
    return match.group(1)[len("test-"):] if match else ""


def build_of(row):
    """The top-level build a row names, or None."""
    match = re.search(r"TB_BUILDS=(\w+)", row["test"])
    return match.group(1) if match else None


def share_of(row):
    """The row's share of the table for make mutants-unit: its test target, except that the
    top-level rows on the two-channel build form a share of their own."""
    target = target_of(row)
    return "dual" if target == "top" and build_of(row) == "dual" else target


# ---------------------------------------------------------------------------
# draw
# ---------------------------------------------------------------------------

def random_source(seed, size=1 << 20):
    """Fixed bytes for shuf: SHA-256 of the seed and a counter, in sequence."""
    blocks = []
    for counter in range(size // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return b"".join(blocks)


def shuffled(keys, seed):
    with tempfile.NamedTemporaryFile(prefix="mutants-random-") as source:
        source.write(random_source(seed))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


SINCE_RE = re.compile(r"^# draw \d+: .*, since (\w+),.*, rows m(\d+) to m(\d+)$")


def rows_since(header, rows, since):
    """Rows of the earlier draws over the lines changed since the same commit."""
    ranges = [(int(m.group(2)), int(m.group(3))) for m in map(SINCE_RE.match, header)
              if m and m.group(1) == since]
    return [row for row in rows if any(low <= int(row["id"][1:]) <= high for low, high in ranges)]


def command_draw(args):
    adding = args.add is not None
    if TABLE.exists() and not adding:
        sys.exit(f"mutants: {TABLE.relative_to(REPO)} exists; a later draw only adds rows (draw --add N --seed S)")
    if adding and not TABLE.exists():
        sys.exit("mutants: no table to add to")
    if adding and args.seed == DEFAULT_SEED:
        sys.exit("mutants: a later draw needs a seed of its own")
    if args.build and args.build not in TOP_BUILDS:
        sys.exit(f"mutants: no build {args.build}; the builds are {', '.join(TOP_BUILDS)}")
    header, rows = read_table() if adding else ([], [])
    size = args.add if adding else DRAW_SIZE
    since = None
    if args.since:
        resolved = subprocess.run(["git", "-C", str(REPO), "rev-parse", "--short=7", "--verify",
                                   f"{args.since}^{{commit}}"], capture_output=True, text=True)
        if resolved.returncode != 0:
            sys.exit(f"mutants: no commit {args.since}")
        since = resolved.stdout.strip()
        changed = changed_lines(since)
    taken = {(row["unit"], row["old"]) for row in rows} | {(row["unit"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    lines = {}
    for path in candidate_units():
        for line in scan_unit(path):
            if since is None or line.number in changed.get(line.unit, ()):
                lines[f"{line.unit}:{line.number}"] = line
    keys = sorted(lines, key=lambda k: (k.split(":")[0], int(k.split(":")[1])))
    digest = hashlib.sha256("\n".join(keys).encode()).hexdigest()[:16]
    shuf_version = subprocess.run(["shuf", "--version"], capture_output=True, text=True).stdout.split("\n")[0]

    # Walk the shuffled lines once. A line that no operator changes is passed over
    # and the next line is drawn; so is a line whose class or unit is already full.
    # The class quota and the unit cap count the rows already in the table, so the
    # whole table stays half control logic. A draw over the lines changed since a
    # commit counts only the rows drawn since the same commit toward the cap, because
    # the earlier rows already fill most of the files that such work touches.
    control_due = max(0, min(size, (len(rows) + size) // 2 - sum(row["class"] == "control" for row in rows)))
    quota = {"control": control_due, "other": size - control_due}
    capped = rows if since is None else rows_since(header, rows, since)
    per_unit = {}
    for row in capped:
        per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
    new_rows = []
    no_operator = 0
    for key in shuffled(keys, args.seed):
        if not any(quota.values()):
            break
        line = lines[key]
        if (line.unit, line.number) in taken or (line.unit, line.text) in taken:
            continue
        if quota[line.klass] == 0 or per_unit.get(line.unit, 0) >= UNIT_CAP:
            continue
        fault = choose_fault(line, args.seed)
        if fault is None:
            no_operator += 1
            continue
        operator, new_text = fault
        if "\t" in line.text or "\t" in new_text:
            no_operator += 1
            continue
        quota[line.klass] -= 1
        per_unit[line.unit] = per_unit.get(line.unit, 0) + 1
        new_rows.append({
            "id": f"m{next_id:02d}", "unit": line.unit, "line": line.number, "class": line.klass,
            "operator": operator, "old": line.text, "new": new_text,
            "test": test_for(line.unit, line.text, args.build), "result": NOT_RUN,
        })
        next_id += 1
    if any(quota.values()):
        sys.exit(f"mutants: candidates ran out with {quota} still to draw")

    batch = sum(1 for h in header if h.startswith("# draw ")) + 1
    header = header or ["# Generated by scripts/mutants.py draw. Rows are deliberate test bugs, one-line RTL "
                        "faults that are applied only to copies of the sources."]
    scope = f", since {since}" if since else ""
    scope += f", top-level rows on the {args.build} build" if args.build else ""
    drawn = f", rows {new_rows[0]['id']} to {new_rows[-1]['id']}" if since and new_rows else ""
    header.append(f"# draw {batch}: seed {args.seed}{scope}, {shuf_version}, {len(keys)} candidate lines "
                  f"(sha256 {digest}), passed over for want of an operator: {no_operator}{drawn}")
    write_table(header, rows + new_rows)
    print(f"mutants: {len(new_rows)} rows drawn into {TABLE.relative_to(REPO)}")


# ---------------------------------------------------------------------------
# apply
# ---------------------------------------------------------------------------

def current_line(row, lines):
    """Where the row's line is now: its own number, or the one line elsewhere with its exact
    text when edits above it have moved it. Gone when the text is missing or not unique."""
    number = row["line"]
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    return matches[0] if len(matches) == 1 else None


def row_source(row):
    """The lines of the row's unit and where the row's line is now (None when gone)."""
    source = REPO / "rtl" / row["unit"]
    lines = source.read_text().split("\n") if source.exists() else []
    return lines, current_line(row, lines)


def apply_row(row, directory):
    directory = Path(directory).resolve()
    if directory == REPO or REPO.is_relative_to(directory) or any(
            directory.is_relative_to(REPO / name) for name in COPIED):
        sys.exit(f"mutants: refusing to write into {directory}")
    lines, number = row_source(row)
    if number is None:
        print(f"mutants: {row['id']} line gone ({row['unit']}:{row['line']})")
        return EXIT_LINE_GONE

    directory.mkdir(parents=True, exist_ok=True)
    for name in COPIED:
        target = directory / name
        if target.is_dir() and not target.is_symlink():
            shutil.rmtree(target)
        elif target.exists() or target.is_symlink():
            target.unlink()
        if (REPO / name).is_dir():
            shutil.copytree(REPO / name, target, symlinks=True, ignore=shutil.ignore_patterns("__pycache__"))
        elif (REPO / name).exists():
            shutil.copy2(REPO / name, target)
    lines[number - 1] = row["new"]
    (directory / "rtl" / row["unit"]).write_text("\n".join(lines))
    return 0


def command_apply(args):
    status = apply_row(row_by_id(args.id), args.dir)
    if status == 0:
        print(f"mutants: {args.id} applied in {args.dir}")
    return status


# ---------------------------------------------------------------------------
# run
# ---------------------------------------------------------------------------

# Per test target: what a good build leaves behind, and what the logs say on a verdict
BINARIES = {
    "ecc": ["build/ecc/obj/Vtb_ecc"],
    "sched": ["build/sched/server/Vcmb_sched_tb", "build/sched/edge/Vcmb_sched_tb"],
    "regs": ["build/regs/server/Vregs_tb", "build/regs/edge/Vregs_tb", "build/regs/dual/Vregs_tb"],
    "top": [f"build/tb/{build}/Vcmb_tb_top" for build in TOP_BUILDS],
}

# Shares of the table for make mutants-unit
SHARES = sorted(BINARIES) + ["dual"]

KILL_PATTERNS = {
    "ecc": r"^ecc: \d+ passed, [1-9]\d* failed|Assertion failed|watchdog expired",
    "sched": r"^RESULT: FAIL|Assertion failed|cycle watchdog expired",
    "regs": r"^FAIL|^regs: \d+ checks failed|Assertion failed|regs: watchdog",
    # Every scoreboard, APB, PHY monitor and directed check message counts toward the
    # test's failure, so the first one is a kill and the run need not go on
    "top": r"^TEST FAILED |Assertion failed|WATCHDOG:|^\[\d+\] (SB ERROR|APB ERROR|PHY MONITOR ERROR|CHECK FAILED): ",
}
# Verilator reports every $fatal as a failed assertion, so a bench that could not
# start is caught first and never counted as a kill
SETUP_PATTERNS = {
    "ecc": r"no vector was checked",
    "sched": r"unknown test|no such test",
    "regs": r"unknown operation",
    "top": r"no such test|unknown test",
}
# The first message of the check that failed, for the table
CHECK_PATTERNS = {
    "ecc": r"^.*(mismatch|MISMATCH|expected|Assertion failed|watchdog).*$",
    "sched": r"^(sched_tb: cycle \d+: .*|timing: .*|.*Assertion failed.*)$",
    "regs": r"^(FAIL .*|.*Assertion failed.*|regs: watchdog.*)$",
    "top": r"^.*(SB ERROR|PHY MONITOR ERROR|APB ERROR|WATCHDOG:|Assertion failed|dimm sc\d).*$",
}
PASS_PATTERNS = {
    "ecc": r"^ecc: [1-9]\d* passed, 0 failed$",
    "sched": r"^RESULT: PASS",
    "regs": r"^regs: \d+ passed, 0 failed",
    "top": r"^TEST PASSED ",
}


def verdict_logs(copy, target, row, builds=None, tests=None):
    build = copy / "build"
    if target == "ecc":
        return [build / "ecc" / "test.log"]
    if target == "sched":
        logs = [p for p in (build / "sched").glob("*.log") if not p.name.endswith(".build.log")]
        return sorted(logs, key=lambda p: (not p.name.startswith("server."), p.name))
    if target == "regs":
        return [build / "regs" / b / "run.log" for b in ("server", "edge", "dual")]
    return [build / "tb" / "run" / f"{b}.{t}.log" for b in (builds or TOP_BUILDS)
            for t in (tests or runnable_tests(row, b))]


def make_command(copy, target, row, jobs, build=None, tests=None, limit=None):
    """The row's test in the copy; -k so one build's verdict is not lost to the other's."""
    command = ["make", "-k", "-C", str(copy), f"BUILD={copy / 'build'}", f"JOBS={jobs}", f"test-{target}"]
    if build:
        command.append("TB_TESTS=" + " ".join(tests or runnable_tests(row, build)))
        # The two-channel list adds its own tests to TB_TESTS, so they are cleared to
        # run exactly the row's test
        command.append("TB_TESTS_DUAL_OWN=")
        command += [f"TB_BUILDS={build}", f"TB_JOBS={max(1, jobs)}"]
        # The row's own wall-clock limit governs, because a watchdog kill can take longer
        # than make test-top's limit of one run on a busy machine
        if limit:
            command.append(f"TB_LIMIT={limit}")
        # MUTANT_TB_OPT=-O0 halves a full rebuild, but the copy then misses the object cache
        # that the main build filled at its own level, and its runs are slower
        if os.environ.get("MUTANT_TB_OPT"):
            command.append(f"TB_OPT={os.environ['MUTANT_TB_OPT']}")
    # MUTANT_UNIT_OPT=-O0 does the same for the unit benches through Verilator's own make
    if target != "top" and os.environ.get("MUTANT_UNIT_OPT"):
        option = os.environ["MUTANT_UNIT_OPT"]
        # The slow flags differ from the fast ones, or ccache hands one precompiled header
        # back for both and the copies miss on every file compiled against the other
        command += [f"OPT_FAST={option}", "OPT_SLOW=-O0 -g0", f"OPT_GLOBAL={option}"]
    return command


STOPPED = -1000


def signal_session(session, number):
    """Signal every process of the run's session, since timeout(1) puts each test in a
    process group of its own."""
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
            if int(fields[3]) == session:
                os.kill(int(stat.parent.name), number)
        except (OSError, IndexError, ValueError):
            continue


def run_limited(command, log, deadline, stop=None):
    """Run under the wall-clock deadline; returns the exit status, None on a time-out, or
    STOPPED when stop() turned true first."""
    environment = {k: v for k, v in os.environ.items()
                   if k not in ("TOP", "BUILD", "JOBS", "MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    with open(log, "a") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        status = None
        while time.monotonic() < deadline:
            try:
                return process.wait(timeout=max(1.0, min(10.0, deadline - time.monotonic())))
            except subprocess.TimeoutExpired:
                if stop is not None and stop():
                    status = STOPPED
                    break
        signal_session(process.pid, signal.SIGTERM)
        try:
            process.wait(timeout=30)
        except subprocess.TimeoutExpired:
            signal_session(process.pid, signal.SIGKILL)
            process.wait()
        signal_session(process.pid, signal.SIGKILL)
        return status


def row_tests(row):
    match = re.search(r"TB_TESTS=(\S+)", row["test"])
    return match.group(1).split("+") if match else []


def known_failures():
    path = REPO / "dv" / "tests" / "known_failures.txt"
    if not path.exists():
        return set()
    return {raw.split()[0] for raw in path.read_text().split("\n") if raw.strip() and not raw.startswith("#")}


def listed_rows(name):
    """Rows named in a list beside the table, one a line with its reason."""
    path = REPO / "dv" / "mutants" / name
    if not path.exists():
        return {}
    listed = {}
    for raw in path.read_text().split("\n"):
        if raw.strip() and not raw.startswith("#"):
            ident, _, reason = raw.partition(" ")
            listed[ident] = reason.strip()
    return listed


def known_survivors():
    """Rows that survive, have no test or proof yet and are listed in the README."""
    return listed_rows("known_survivors.txt")


def waivers():
    """Surviving rows accepted for a stated reason, at most WAIVER_CAP of them."""
    return listed_rows("waivers.txt")


def runnable_tests(row, build):
    """The row's top-level tests that pass on this build without the fault."""
    listed = known_failures()
    return [t for t in row_tests(row) if t not in listed and f"{build}.{t}" not in listed]


def kill_seen(copy, target, row, builds=None, tests=None):
    """True once a log of the run shows a kill, so the remaining tests need not run."""
    kill = re.compile(KILL_PATTERNS[target], re.M)
    setup = re.compile(SETUP_PATTERNS[target], re.M)
    for log in verdict_logs(copy, target, row, builds, tests):
        text = log.read_text(errors="replace") if log.exists() else ""
        if setup.search(text):
            return False
        if kill.search(text):
            return True
    return False


def log_name(log):
    """A log's name for the table, with its build where every build has one of that name."""
    return f"{log.parent.name}/{log.name}" if log.name == "run.log" else log.name


def classify_run(copy, target, row, status, builds=None, tests=None):
    logs = verdict_logs(copy, target, row, builds, tests)
    kill = re.compile(KILL_PATTERNS[target], re.M)
    passed = re.compile(PASS_PATTERNS[target], re.M)
    setup = re.compile(SETUP_PATTERNS[target], re.M)
    for log in logs:
        text = log.read_text(errors="replace") if log.exists() else ""
        hit = setup.search(text)
        if hit:
            return "error", f"{log_name(log)}: {hit.group(0)}"
    for log in logs:
        text = log.read_text(errors="replace") if log.exists() else ""
        hit = kill.search(text)
        if hit:
            check = re.search(CHECK_PATTERNS[target], text, re.M) or hit
            return "killed", f"{log_name(log)}: {check.group(0).strip()[:160]}"
    if status is None:
        return "timeout", "wall-clock limit reached"
    missing = [log_name(log) for log in logs if not log.exists() or not passed.search(log.read_text(errors="replace"))]
    if status == 0 and logs and not missing:
        return "survived", f"{len(logs)} runs passed"
    return "error", f"no verdict in {', '.join(missing) or 'the logs'} (make exit {status})"


def command_run(args):
    row = row_by_id(args.id)
    target = target_of(row)
    if target not in BINARIES:
        sys.exit(f"mutants: {args.id} names no known test target: {row['test']}")
    copy = build_root() / args.id
    # Copies share the main build's object cache, so each recompiles only what its fault changed
    os.environ.setdefault("CCACHE_DIR", str(build_root().parent / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(REPO))
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    log = copy / "run.log"
    start = time.monotonic()
    deadline = start + args.timeout

    number = row_source(row)[1]
    moved = f"line {row['line']} now at {number}; " if number not in (None, row["line"]) else ""

    def finish(state, detail, code):
        seconds = int(time.monotonic() - start)
        detail = moved + detail
        # The generated C++ and objects of a top-level copy take about 500 MB, and the
        # cache keeps the objects anyway
        for objects in (copy / "build" / "tb").glob("*/obj"):
            shutil.rmtree(objects, ignore_errors=True)
        (copy / "result").write_text("\t".join([row["id"], state, str(seconds), detail]) + "\n")
        print(f"{row['id']} {state} ({seconds} s): {detail}")
        return code

    if apply_row(row, copy) == EXIT_LINE_GONE:
        return finish("line gone", f"{row['unit']}:{row['line']} no longer matches", EXIT_LINE_GONE)
    # A test that already fails without the fault cannot kill it, so it is left out
    # and the table says so. Only one build is run, the one the row names, or else
    # the first on which the most of the row's tests pass.
    if target == "top":
        build = build_of(row) or max(AUTO_BUILDS, key=lambda b: len(runnable_tests(row, b)))
        if build not in TOP_BUILDS:
            return finish("error", f"the row names no known build ({build})", EXIT_ERROR)
        tests = runnable_tests(row, build)
        skipped = [f"{build}.{t}" for t in row_tests(row) if t not in tests]
        if skipped:
            moved += f"known failures left out: {', '.join(skipped)}; "
        if not tests:
            return finish("error", "every test of the row already fails without the fault", EXIT_ERROR)

    # A build error is never a kill, and neither is a time-out. The tests run one at a
    # time in the table's order and stop at the first kill.
    if target == "top":
        state, detail = "error", "no test was run"
        for index, test in enumerate(tests):
            limit = max(60, int(deadline - time.monotonic()))
            status = run_limited(make_command(copy, target, row, args.jobs, build, [test], limit), log, deadline,
                                 lambda: kill_seen(copy, target, row, [build], [test]))
            if not (copy / "build" / "tb" / build / "Vcmb_tb_top").exists():
                if status is None:
                    return finish("timeout", f"wall-clock limit reached while building ({build})", EXIT_TIMEOUT)
                return finish("no build", f"the mutant copy does not compile ({build})", EXIT_NO_BUILD)
            state, detail = classify_run(copy, target, row, status, [build], tests[:index + 1])
            if state != "survived":
                break
        if state == "survived":
            detail = f"{len(tests)} run{'s' if len(tests) > 1 else ''} passed on the {build} build"
    else:
        status = run_limited(make_command(copy, target, row, args.jobs), log, deadline,
                             lambda: kill_seen(copy, target, row))
        # A run stopped at a kill may leave the other build unfinished
        built = status == STOPPED or all((copy / binary).exists() for binary in BINARIES[target])
        if not built:
            if status is None:
                return finish("timeout", "wall-clock limit reached while building", EXIT_TIMEOUT)
            return finish("no build", "the mutant copy does not compile", EXIT_NO_BUILD)
        state, detail = classify_run(copy, target, row, status)

    # A survivor with an equivalence proof is proved again on this copy, never taken on trust
    proof = proof_tool(row)
    if state == "survived" and proof:
        status = run_limited(["make", "-s", "-C", str(REPO), "mutant-proof", f"MUTANT={row['id']}",
                              f"GATE={copy / 'rtl'}", f"BUILD={copy / 'build'}"], log, deadline)
        if status == 0:
            return finish("equivalent", f"{detail}; {PROVED[proof]}", EXIT_EQUIVALENT)
        if status is None:
            detail = f"{detail}; {proof} reached the wall-clock limit"
        else:
            detail = f"{detail}; {proof} did not prove equivalence (exit {status})"
    code = {"killed": EXIT_KILLED, "survived": EXIT_SURVIVED, "timeout": EXIT_TIMEOUT}.get(state, EXIT_ERROR)
    return finish(state, detail, code)


# ---------------------------------------------------------------------------
# equivalence proof
# ---------------------------------------------------------------------------

PROOF_DIR = REPO / "dv" / "mutants"


# The proof of a row runs through make mutant-proof, which fills in the original and
# the mutant copy and refuses eqy's sat strategy
PROVED = {
    "eqy": "eqy proved the mutant equivalent",
    "sby": "sby proved the mutant equivalent by k-induction",
}


def proof_tool(row):
    """The tool of the row's equivalence proof beside the table, or None."""
    for tool in PROVED:
        if (PROOF_DIR / f"{row['id']}.{tool}").exists():
            return tool
    return None


# ---------------------------------------------------------------------------
# report and ids
# ---------------------------------------------------------------------------

def command_report(args):
    rows = [r for r in read_table()[1] if not args.target or share_of(r) == args.target]
    counts = {"killed": 0, "equivalent": 0, "survived": 0, "other": 0, "waived": 0}
    listed = known_survivors()
    waived = waivers()
    problems = []
    if len(waived) > WAIVER_CAP:
        problems.append(f"{len(waived)} rows are waived, at most {WAIVER_CAP} may be")
    for ident, reason in waived.items():
        if not reason:
            problems.append(f"the waiver of {ident} gives no reason")
    known = 0
    print(f"{'id':4} {'unit:line':28} {'class':8} {'state':10} {'time':>6}  test / detail")
    for row in rows:
        result = build_root() / row["id"] / "result"
        if result.exists():
            _, state, seconds, detail = result.read_text().rstrip("\n").split("\t", 3)
        else:
            state, seconds, detail = "not run", "-", ""
        if state == "survived" and row["id"] in waived:
            state = "waived"
            detail = f"{detail}; waived: {waived[row['id']]}"
            counts["waived"] += 1
        elif state == "survived" and row["id"] in listed:
            known += 1
            state = "known"
            detail = f"listed survivor: {listed[row['id']]}"
        else:
            counts[state if state in counts else "other"] += 1
        where = f"{row['unit']}:{row['line']}"
        print(f"{row['id']:4} {where:28} {row['class']:8} {state:10} {seconds:>6}  {row['test']}")
        if detail:
            print(f"{'':55}{detail}")
    for problem in problems:
        print(f"ERROR {problem}")
    counts["other"] += len(problems)
    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} equivalent, "
          f"{counts['survived']} survived, {counts['other']} other, {counts['waived']} waived, "
          f"{known} listed survivors")
    return 0 if counts["survived"] == 0 and counts["other"] == 0 else 1


def command_record(args):
    """Copy the results under build/mutants into the table's result column."""
    header, rows = read_table()
    recorded = 0
    for row in rows:
        if args.ids and row["id"] not in args.ids:
            continue
        result = build_root() / row["id"] / "result"
        if not result.exists():
            continue
        _, state, seconds, detail = result.read_text().rstrip("\n").split("\t", 3)
        row["result"] = f"{state} in {seconds} s" + (f": {detail}" if detail else "")
        recorded += 1
    write_table(header, rows)
    print(f"mutants: {recorded} results recorded in {TABLE.relative_to(REPO)}")
    return 0


def recorded_seconds(row):
    match = re.match(r"\w[\w ]* in (\d+) s", row["result"])
    return int(match.group(1)) if match else None


def command_ids(args):
    rows = [row for row in read_table()[1] if not args.target or share_of(row) == args.target]
    # Longest recorded run first, so a parallel run does not end on one long row; rows
    # without a recorded time count as longest
    if args.longest_first:
        rows.sort(key=lambda row: -(recorded_seconds(row) or 1 << 30))
    for row in rows:
        print(row["id"])
    return 0


def command_check(args):
    """Every row's line is still found, so a rewrite that loses one fails early."""
    rows = read_table()[1]
    gone = [row for row in rows if row_source(row)[1] is None]
    for row in gone:
        print(f"mutants: {row['id']} line gone ({row['unit']}:{row['line']}): {row['old'].strip()}")
    print(f"mutants: table check, {len(rows)} rows, {len(gone)} lines not found")
    return 1 if gone or not rows else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--seed", default=DEFAULT_SEED)
    draw.add_argument("--add", type=int)
    draw.add_argument("--since", help="draw only from lines added or changed since this commit")
    draw.add_argument("--build", help="the build that the drawn top-level rows run on")
    apply = sub.add_parser("apply")
    apply.add_argument("id")
    apply.add_argument("dir")
    run = sub.add_parser("run")
    run.add_argument("id")
    run.add_argument("--timeout", type=int, default=int(os.environ.get("MUTANT_TIMEOUT", "2400")))
    run.add_argument("--jobs", type=int, default=1)
    report = sub.add_parser("report")
    report.add_argument("--target", choices=SHARES)
    record = sub.add_parser("record")
    record.add_argument("ids", nargs="*")
    ids = sub.add_parser("ids")
    ids.add_argument("--target", choices=SHARES)
    ids.add_argument("--longest-first", action="store_true")
    sub.add_parser("check")
    args = parser.parse_args()
    handler = {"draw": command_draw, "apply": command_apply, "run": command_run,
               "report": command_report, "record": command_record, "ids": command_ids,
               "check": command_check}[args.command]
    return handler(args) or 0


if __name__ == "__main__":
    sys.exit(main())
