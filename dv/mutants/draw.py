#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table (deliberate bugs, for copies only)."""

import argparse
import csv
import hashlib
import importlib.util
import os
import random
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "operator", "test", "status",
           "waiver"]

TABLE_HEADER = """\
# Mutant table: deliberate one-line bugs for testing the tests. Each is
# applied only to a copy of the tree and never to the RTL itself.
# Rows are added by the draw script and leave only when their line is gone or
# the mutant does not build. status holds the last recorded verdict, or
# "equivalent: <proof>" for a survivor proved equivalent; waiver holds the
# reason for one of at most two waived survivors.
"""

# A line is control if the signal it assigns, the port it drives or a name
# in the if or case condition on it has a part (split at underscores and
# digits) that starts with one of CONTROL_WORDS or equals one of
# CONTROL_EXACT. Every other line is data.
CONTROL_WORDS = ["valid", "ready", "state", "pend", "full", "empty", "ptr", "cnt", "count",
                 "flag", "busy", "done", "req", "ack", "last", "first", "sel", "rst", "reset",
                 "start", "stop", "push", "pop", "clear", "stall", "idle", "wrap", "overflow",
                 "wait", "grant", "kill", "arm"]
CONTROL_EXACT = ["en", "enable", "we", "re"]

SOURCE_EXTENSIONS = (".v", ".sv")

# Tokens

TOKEN_RE = re.compile(r"""
    (?P<space>[ \t\r\f]+)
  | (?P<newline>\n)
  | (?P<line_comment>//[^\n]*)
  | (?P<block_comment>/\*.*?\*/)
  | (?P<string>"(?:\\.|[^"\\\n])*")
  | (?P<directive>`[A-Za-z_][A-Za-z0-9_]*)
  | (?P<number>(?:[0-9][0-9_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+
      | '[01xXzZ]
      | [0-9][0-9_]*(?:\.[0-9_]+)?(?:[eE][+-]?[0-9]+)?)
  | (?P<system>\$[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<ident>[A-Za-z_][A-Za-z0-9_$]*|\\\S+)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|->|::
      |[-+*/%<>=!~&|^?:;,.#@()\[\]{}'$])
  | (?P<other>\S)
""", re.S | re.X)

DECLARATIONS = {"input", "output", "inout", "wire", "reg", "logic", "integer", "genvar",
                "localparam", "parameter", "real", "realtime", "time", "tri", "supply0",
                "supply1", "wand", "wor", "bit", "int", "byte", "shortint", "longint", "var",
                "typedef", "signed", "unsigned", "event"}
NET_DECLARATIONS = {"wire", "tri", "wand", "wor"}
PROCESSES = {"always", "always_ff", "always_comb", "always_latch", "initial", "final"}
CASES = {"case", "casez", "casex"}
KEYWORDS = DECLARATIONS | PROCESSES | CASES | {
    "module", "endmodule", "begin", "end", "if", "else", "for", "while", "repeat", "forever",
    "assign", "generate", "endgenerate", "function", "endfunction", "task", "endtask",
    "default", "endcase", "posedge", "negedge", "or", "and", "not", "bind"}


class Token:
    __slots__ = ("kind", "text", "line", "col", "end", "region", "target", "condition",
                 "assign_op", "defines", "index", "in_range")

    def __init__(self, kind, text, line, col, defines):
        self.kind = kind
        self.text = text
        self.line = line
        self.col = col
        self.end = col + len(text)
        self.region = None
        self.target = None
        self.condition = False
        self.assign_op = False
        self.defines = defines
        self.index = 0
        self.in_range = False


def tokenize(text):
    """Tokens of one file, each with the `ifdef conditions that hold around it."""
    tokens = []
    line = 1
    line_start = 0
    position = 0
    levels = []
    skip_line = None
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        kind = match.lastgroup
        value = match.group()
        col = position - line_start
        if "\n" in value:
            line += value.count("\n")
            line_start = position + value.rfind("\n") + 1
        position = match.end()
        if kind in ("space", "newline", "line_comment", "block_comment"):
            continue
        if skip_line == line:
            continue
        if kind == "directive":
            name = value[1:]
            end = text.find("\n", position)
            words = text[position:end if end >= 0 else len(text)].split("//")[0].split()
            if name in ("ifdef", "ifndef"):
                levels.append([(words[0], name == "ifdef")])
            elif name == "elsif":
                levels[-1][-1] = (levels[-1][-1][0], not levels[-1][-1][1])
                levels[-1].append((words[0], True))
            elif name == "else":
                levels[-1][-1] = (levels[-1][-1][0], not levels[-1][-1][1])
            elif name == "endif":
                levels.pop()
            elif name not in ("include", "define", "undef", "timescale", "default_nettype",
                              "resetall", "celldefine", "endcelldefine"):
                tokens.append(Token("ident", value, line, col, ()))
                continue
            skip_line = line
            continue
        tokens.append(Token(kind, value, line, col,
                            tuple(condition for level in levels for condition in level)))
    for index, token in enumerate(tokens):
        token.index = index
    return tokens


# Regions

class Scanner:
    """Marks the tokens whose logic a fault may touch, and what each drives."""

    def __init__(self, tokens):
        self.tokens = tokens
        self.count = len(tokens)

    def text(self, index):
        return self.tokens[index].text if index < self.count else ""

    def matching(self, index, opening, closing):
        depth = 0
        while index < self.count:
            text = self.tokens[index].text
            if text == opening:
                depth += 1
            elif text == closing:
                depth -= 1
                if depth == 0:
                    return index
            index += 1
        return self.count - 1

    def statement_end(self, index):
        depth = 0
        while index < self.count:
            text = self.tokens[index].text
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
            elif text == ";" and depth <= 0:
                return index
            index += 1
        return self.count - 1

    def mark(self, first, last, region, target):
        for token in self.tokens[first:last + 1]:
            token.region = region
            token.target = target

    def scan(self):
        index = 0
        while index < self.count:
            text = self.text(index)
            if text in ("module", "macromodule", "bind"):
                index = self.statement_end(index) + 1
            elif text in PROCESSES:
                index = self.process(index + 1)
            elif text in ("function", "task"):
                index = self.subroutine(index)
            elif text == "assign":
                end = self.statement_end(index)
                self.simple(index + 1, end - 1, "assign")
                index = end + 1
            elif text in DECLARATIONS:
                end = self.statement_end(index)
                if text in NET_DECLARATIONS:
                    self.net_initializers(index, end)
                index = end + 1
            elif text in ("for", "if", "while") or text in CASES:
                index = self.matching(index + 1, "(", ")") + 1
            elif text in ("begin", "end", "endcase") and self.text(index + 1) == ":":
                index += 3
            elif (self.tokens[index].kind == "ident" and text not in KEYWORDS and
                  index + 1 < self.count and
                  (self.text(index + 1) == "#" or self.tokens[index + 1].kind == "ident")):
                index = self.instance(index)
            else:
                index += 1

    def net_initializers(self, first, last):
        depth = 0
        index = first
        while index <= last:
            text = self.text(index)
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
            elif text == "=" and depth == 0:
                name = self.text(index - 1)
                end = index + 1
                inner = 0
                while end < last:
                    if self.text(end) in ("(", "[", "{"):
                        inner += 1
                    elif self.text(end) in (")", "]", "}"):
                        inner -= 1
                    elif self.text(end) == "," and inner == 0:
                        break
                    end += 1
                self.mark(index + 1, end - 1, "net", name)
                index = end
            index += 1

    def instance(self, index):
        index += 1
        if self.text(index) == "#":
            index = self.matching(index + 1, "(", ")") + 1
        while index < self.count:
            index += 1
            if self.text(index) == "[":
                index = self.matching(index, "[", "]") + 1
            if self.text(index) != "(":
                return index
            close = self.matching(index, "(", ")")
            cursor = index + 1
            while cursor < close:
                if self.text(cursor) == "." and self.text(cursor + 2) == "(":
                    port = self.text(cursor + 1)
                    end = self.matching(cursor + 2, "(", ")")
                    if end > cursor + 3:
                        self.mark(cursor + 3, end - 1, "port", port)
                    cursor = end + 1
                else:
                    cursor += 1
            index = close + 1
            if self.text(index) != ",":
                return index + 1
            index += 1
        return index

    def subroutine(self, index):
        closing = "endfunction" if self.text(index) == "function" else "endtask"
        header_end = self.statement_end(index)
        index = header_end + 1
        while index < self.count and self.text(index) != closing:
            index = self.statement(index)
        return index + 1

    def process(self, index):
        while self.text(index) in ("@", "#"):
            if self.text(index + 1) == "(":
                index = self.matching(index + 1, "(", ")") + 1
            else:
                index += 2
        return self.statement(index)

    def statement(self, index):
        text = self.text(index)
        if index >= self.count:
            return index
        if text in ("begin", "fork"):
            closing = "end" if text == "begin" else "join"
            index += 1
            if self.text(index) == ":":
                index += 2
            while index < self.count and self.text(index) not in (closing, "join_any",
                                                                  "join_none"):
                index = self.statement(index)
            index += 1
            if self.text(index) == ":":
                index += 2
            return index
        if text == "if":
            close = self.matching(index + 1, "(", ")")
            self.condition(index + 2, close - 1)
            index = self.statement(close + 1)
            if self.text(index) == "else":
                index = self.statement(index + 1)
            return index
        if text in CASES:
            close = self.matching(index + 1, "(", ")")
            self.condition(index + 2, close - 1)
            index = close + 1
            while index < self.count and self.text(index) != "endcase":
                if self.text(index) == "default":
                    index += 1
                    if self.text(index) == ":":
                        index += 1
                else:
                    depth = 0
                    while index < self.count:
                        label = self.text(index)
                        if label in ("(", "[", "{"):
                            depth += 1
                        elif label in (")", "]", "}"):
                            depth -= 1
                        elif label == ":" and depth == 0:
                            break
                        index += 1
                    index += 1
                index = self.statement(index)
            return index + 1
        if text in ("for", "while", "repeat"):
            close = self.matching(index + 1, "(", ")")
            return self.statement(close + 1)
        if text == "forever":
            return self.statement(index + 1)
        if text in ("@", "#"):
            return self.process(index)
        if text == ";":
            return index + 1
        end = self.statement_end(index)
        if text not in DECLARATIONS and self.tokens[index].kind != "system":
            self.simple(index, end - 1, "proc")
        return end + 1

    def condition(self, first, last):
        self.mark(first, last, "condition", None)
        for index in range(first, last + 1):
            self.tokens[index].condition = True

    def simple(self, first, last, region):
        depth = 0
        target = None
        for index in range(first, last + 1):
            text = self.text(index)
            if text in ("(", "[", "{"):
                depth += 1
            elif text in (")", "]", "}"):
                depth -= 1
            elif text in ("=", "<=") and depth == 0:
                target_index = first
                while self.text(target_index) == "{":
                    target_index += 1
                target = self.text(target_index)
                self.mark(first, last, region, target)
                self.tokens[index].assign_op = True
                return
        self.mark(first, last, region, target)


# Operators. Each takes the eligible tokens of one line, all tokens of the
# file and the line's text, and returns the possible edits as (first column,
# end column, replacement) on that line.

OPERAND_ENDS = ("ident", "number", "system")


def is_binary(token, everything):
    if token.index == 0:
        return False
    previous = everything[token.index - 1]
    return previous.kind in OPERAND_ENDS or previous.text in (")", "]", "}")


def swap(pairs):
    def operator(tokens, everything, line_text):
        edits = []
        for token in tokens:
            if token.text not in pairs or token.assign_op:
                continue
            if token.text in ("&", "|", "+", "-") and not is_binary(token, everything):
                continue
            if token.text in ("+", "-") and token.in_range:
                continue
            edits.append((token.col, token.end, pairs[token.text]))
        return edits
    return operator


def relational(tokens, everything, line_text):
    pairs = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return [(t.col, t.end, pairs[t.text]) for t in tokens
            if t.text in pairs and not t.assign_op]


def closing_on_line(everything, opening):
    """The bracket that closes opening on the same line, if any."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    for token in everything[opening.index:]:
        if token.line != opening.line:
            return None
        if token.text == opening.text:
            depth += 1
        elif token.text == pairs[opening.text]:
            depth -= 1
            if depth == 0:
                return token
    return None


def opening_on_line(everything, closing):
    pairs = {")": "(", "]": "[", "}": "{"}
    depth = 0
    for token in reversed(everything[:closing.index + 1]):
        if token.line != closing.line:
            return None
        if token.text == closing.text:
            depth += 1
        elif token.text == pairs[closing.text]:
            depth -= 1
            if depth == 0:
                return token
    return None


def negate_condition(tokens, everything, line_text):
    edits = []
    eligible = {token.index for token in tokens}
    for token in tokens:
        if token.index < 2:
            continue
        opening = everything[token.index - 1]
        keyword = everything[token.index - 2]
        if opening.text == "(" and keyword.text == "if" and token.condition:
            closing = closing_on_line(everything, opening)
            if closing is not None:
                inner = line_text[opening.end:closing.col]
                edits.append((opening.end, closing.col, f"!({inner})"))
    for token in tokens:
        if token.text != "?":
            continue
        previous = everything[token.index - 1]
        if previous.text == ")":
            opening = opening_on_line(everything, previous)
            if opening is not None and opening.index in eligible and \
                    everything[opening.index - 1].kind not in ("ident", "system"):
                edits.append((opening.col, opening.col, "!"))
        elif previous.kind == "ident" and previous.index in eligible:
            before = everything[previous.index - 1]
            if before.text in ("=", "<=", "(", ",", "?", ":", "&&", "||") or \
                    before.index not in eligible:
                edits.append((previous.col, previous.col, "!"))
    return list(dict.fromkeys(edits))


def constant(tokens, everything, line_text):
    flips = {"1'b0": "1'b1", "1'b1": "1'b0", "1'd0": "1'd1", "1'd1": "1'd0"}
    return [(t.col, t.end, flips[t.text]) for t in tokens if t.text in flips]


ZERO = r"[0-9]*\s*'[bBdDhH]\s*[0_]+"
ZERO_TERM = re.compile(rf"^(\{{.*\{{\s*{ZERO}\s*\}}\s*\}}|{ZERO})$")


def drop_term(tokens, everything, line_text):
    """Drop one term of a concatenation that opens and closes on the line. A
    leading zero term is kept, because dropping it leaves the value alone."""
    edits = []
    for token in tokens:
        if token.text != "{":
            continue
        terms = []
        start = token.index + 1
        depth = 0
        closed = False
        for cursor in range(token.index + 1, len(everything)):
            item = everything[cursor]
            if item.line != token.line:
                break
            if item.text in ("(", "[", "{"):
                if item.text == "{" and depth == 0 and cursor > token.index + 1:
                    break
                depth += 1
            elif item.text in (")", "]", "}"):
                if depth == 0:
                    terms.append((start, cursor - 1))
                    closed = True
                    break
                depth -= 1
            elif item.text == "," and depth == 0:
                terms.append((start, cursor - 1))
                start = cursor + 1
        if not closed or len(terms) < 2:
            continue
        for number, (first, last) in enumerate(terms):
            text = line_text[everything[first].col:everything[last].end]
            if number == 0 and ZERO_TERM.match(text):
                continue
            if number + 1 < len(terms):
                edits.append((everything[first].col, everything[terms[number + 1][0]].col, ""))
            else:
                edits.append((everything[terms[number - 1][1]].end, everything[last].end, ""))
    return edits


def index_off_by_one(tokens, everything, line_text):
    """Move a single index by one: a number by one, an expression up by one."""
    edits = []
    for token in tokens:
        if token.text != "[" or token.index == 0:
            continue
        previous = everything[token.index - 1]
        if previous.kind != "ident" and previous.text != "]":
            continue
        closing = closing_on_line(everything, token)
        if closing is None:
            continue
        inner = everything[token.index + 1:closing.index]
        depth = 0
        ranged = False
        for item in inner:
            if item.text in ("(", "[", "{"):
                depth += 1
            elif item.text in (")", "]", "}"):
                depth -= 1
            elif depth == 0 and item.text in (":", "+:", "-:"):
                ranged = True
        if ranged or not inner:
            continue
        if len(inner) == 1 and inner[0].text.isdigit():
            value = int(inner[0].text)
            edits.append((inner[0].col, inner[0].end, str(value - 1 if value else 1)))
        else:
            edits.append((inner[-1].end, inner[-1].end, " + 1"))
    return edits


def drop_not(tokens, everything, line_text):
    return [(t.col, t.end, "") for t in tokens
            if t.text in ("!", "~") and not is_binary(t, everything)]


OPERATORS = {
    "eq-ne": swap({"==": "!=", "!=": "==", "===": "!==", "!==": "==="}),
    "lt-le": relational,
    "and-or": swap({"&&": "||", "||": "&&", "&": "|", "|": "&"}),
    "add-sub": swap({"+": "-", "-": "+"}),
    "negate": negate_condition,
    "constant": constant,
    "drop-term": drop_term,
    "index": index_off_by_one,
    "drop-not": drop_not,
    "shift": swap({"<<": ">>", ">>": "<<", "<<<": ">>>", ">>>": "<<<"}),
}


def apply_edit(line_text, edit):
    first, end, replacement = edit
    return line_text[:first] + replacement + line_text[end:]


def choose_fault(seed, path, number, line_text, tokens, everything):
    """First operator, in an order seeded by the line, that changes it."""
    chooser = random.Random(f"{seed}|{path}|{number}")
    names = sorted(OPERATORS)
    chooser.shuffle(names)
    for name in names:
        edits = OPERATORS[name](tokens, everything, line_text)
        edits = [e for e in edits if apply_edit(line_text, e).strip() != line_text.strip()]
        if edits:
            return name, apply_edit(line_text, chooser.choice(edits))
    return None, None


def annotate(tokens):
    """Keep faults out of replication counts, and arithmetic out of the bounds
    of part-selects, where they mostly change widths or fail to elaborate."""
    closing = {"(": ")", "[": "]", "{": "}"}
    for token in tokens:
        if token.text not in ("{", "["):
            continue
        depth = 0
        ranged = False
        inner = []
        for item in tokens[token.index + 1:]:
            if item.text in closing:
                if depth == 0 and token.text == "{" and item.text == "{" and inner:
                    for counted in inner:
                        counted.region = None
                    break
                depth += 1
            elif item.text in (")", "]", "}"):
                if depth == 0:
                    if token.text == "[" and ranged:
                        for bound in inner:
                            bound.in_range = True
                    break
                depth -= 1
            elif depth == 0 and item.text == ",":
                break
            elif depth == 0 and item.text == ":":
                ranged = True
            inner.append(item)


def name_is_control(name):
    if not name:
        return False
    for part in re.split(r"[_0-9]+", name.lower()):
        if part in CONTROL_EXACT or any(part.startswith(w) for w in CONTROL_WORDS):
            return True
    return False


def is_generated(text):
    header = text.split("module", 1)[0]
    return re.search(r"\bGenerated by\b", header) is not None


def candidates(root, path, seed):
    """Lines of one RTL file that may carry a fault, with the fault, class and
    `ifdef conditions of each. A line qualifies if it holds logic (an
    assignment, a condition, a net initializer or a port expression, not a
    declaration, generate header or sensitivity list) and an operator changes
    it. Generated tables are left out: their faults belong in the generator."""
    with open(os.path.join(root, path)) as handle:
        text = handle.read()
    if is_generated(text):
        return []
    lines = text.split("\n")
    tokens = tokenize(text)
    Scanner(tokens).scan()
    annotate(tokens)
    by_line = {}
    for token in tokens:
        if token.region is not None:
            by_line.setdefault(token.line, []).append(token)
    module = next((tokens[i + 1].text for i, t in enumerate(tokens) if t.text == "module"), None)
    found = []
    for number in sorted(by_line):
        eligible = by_line[number]
        line_text = lines[number - 1]
        operator, new_text = choose_fault(seed, path, number, line_text, eligible, tokens)
        if operator is None:
            continue
        names = {t.target for t in eligible if t.target}
        names |= {t.text for t in eligible if t.condition and t.kind == "ident"}
        control = any(name_is_control(n) for n in names)
        found.append({
            "file": path,
            "line": number,
            "old": line_text.strip(),
            "new": new_text.strip(),
            "class": "control" if control else "data",
            "operator": operator,
            "module": module,
            "defines": eligible[0].defines,
        })
    return found


# Tests

def load_runner(root):
    spec = importlib.util.spec_from_file_location("run_tests",
                                                  os.path.join(root, "dv", "run_tests.py"))
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    return runner


def read_filelist(root, path, files, defines, seen=None):
    seen = seen if seen is not None else set()
    if path in seen:
        return
    seen.add(path)
    with open(os.path.join(root, path)) as handle:
        words = []
        for line in handle:
            words += re.split(r"\s+", re.split(r"//|#", line, maxsplit=1)[0].strip())
    words = [w for w in words if w]
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = words[index + 1]
            if word == "-F":
                nested = os.path.normpath(os.path.join(os.path.dirname(path), nested))
            read_filelist(root, nested, files, defines, seen)
            index += 2
            continue
        if word.startswith("+define+"):
            for item in word[len("+define+"):].split("+"):
                if item:
                    defines.add(item.split("=")[0])
        elif word.startswith("-D") and len(word) > 2:
            defines.add(word[2:].split("=")[0])
        elif word.endswith(SOURCE_EXTENSIONS):
            files.append(os.path.normpath(word))
        index += 1


def module_graph(root, files):
    """Modules defined in the files and the modules each one instantiates."""
    bodies = {}
    for path in files:
        full = os.path.join(root, path)
        if not os.path.exists(full):
            continue
        with open(full) as handle:
            tokens = tokenize(handle.read())
        current = None
        for index, token in enumerate(tokens):
            if token.text in ("module", "macromodule") and index + 1 < len(tokens):
                current = tokens[index + 1].text
                bodies[current] = []
            elif token.text == "endmodule":
                current = None
            elif current and token.kind == "ident":
                bodies[current].append((token.text, tokens[index + 1].text
                                        if index + 1 < len(tokens) else "",
                                        tokens[index + 1].kind if index + 1 < len(tokens) else ""))
    graph = {}
    for name, body in bodies.items():
        graph[name] = {word for word, after, kind in body
                       if word in bodies and word != name and (after == "#" or kind == "ident")}
    return graph


def reachable(graph, top):
    seen = set()
    stack = [top]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.add(name)
        stack.extend(graph.get(name, ()))
    return seen


class TestIndex:
    """Which listed tests run a given line: the file must be in the test's
    file list, its module under the test's top, and the line's `ifdef
    conditions met by the file list's defines."""

    def __init__(self, root, lists):
        runner = load_runner(root)
        self.tests = []
        graphs = {}
        for kind, path in lists:
            if not os.path.exists(os.path.join(root, path)):
                continue
            names = []
            for run in runner.parse_list(os.path.join(root, path)):
                if run["name"] in names:
                    continue
                names.append(run["name"])
                if run["filelist"] not in graphs:
                    files = []
                    defines = set()
                    read_filelist(root, run["filelist"], files, defines)
                    graphs[run["filelist"]] = (set(files), defines, module_graph(root, files))
                files, defines, graph = graphs[run["filelist"]]
                self.tests.append({
                    "name": run["name"],
                    "kind": kind,
                    "files": files,
                    "defines": defines,
                    "modules": reachable(graph, run["top"]),
                })

    def pick(self, unit, candidate):
        fitting = []
        for order, test in enumerate(self.tests):
            if candidate["file"] not in test["files"]:
                continue
            if candidate["module"] not in test["modules"]:
                continue
            if any((macro in test["defines"]) != wanted for macro, wanted in candidate["defines"]):
                continue
            rank = (0 if test["kind"] == "unit" and test["name"].startswith(unit + "_") else
                    1 if test["kind"] == "unit" else 2)
            fitting.append((rank, len(test["modules"]), order, test["name"]))
        return min(fitting)[3] if fitting else "-"


# Table

def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    reader = csv.DictReader(lines, delimiter="\t")
    for row in reader:
        rows.append({column: row.get(column) or "" for column in COLUMNS})
    return rows


def write_table(path, rows):
    folder = os.path.dirname(path)
    if folder:
        os.makedirs(folder, exist_ok=True)
    with open(path, "w", newline="") as handle:
        handle.write(TABLE_HEADER)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


# Draw

def seeded_bytes(seed, label, size=1 << 20):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed}|{label}|{counter}".encode()).digest()
        counter += 1
    return bytes(stream)


def shuffled(keys, seed, label):
    if not keys:
        return []
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        with open(source, "wb") as handle:
            handle.write(seeded_bytes(seed, label))
        result = subprocess.run(["shuf", f"--random-source={source}"],
                                input="\n".join(keys) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.split("\n")[:-1]


def shares(sizes, total):
    """Largest-remainder shares of total in proportion to sizes."""
    whole = sum(sizes.values())
    if whole == 0:
        return {unit: 0 for unit in sizes}
    exact = {unit: total * size / whole for unit, size in sizes.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    left = total - sum(share.values())
    for unit in sorted(exact, key=lambda u: (share[u] - exact[u], u))[:left]:
        share[unit] += 1
    return share


def rtl_files(root, units):
    found = {}
    base = os.path.join(root, "rtl")
    for unit in sorted(os.listdir(base)):
        folder = os.path.join(base, unit)
        if not os.path.isdir(folder) or unit in ("include", "lint"):
            continue
        if units and unit not in units:
            continue
        for current, folders, names in os.walk(folder):
            folders[:] = sorted(f for f in folders if f != "sim")
            for name in sorted(names):
                if name.endswith(".v"):
                    path = os.path.relpath(os.path.join(current, name), root)
                    found.setdefault(unit, []).append(path)
    return found


def main():
    # Each class is shared out over the units in proportion to the unit's
    # candidates in that class. Each unit's candidates are put in order by
    # shuf, fed with bytes made from the named seed, and the first ones not
    # already in the table are taken, so a later draw only adds rows.
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="kapuas", help="named seed of the draw")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--root", default=ROOT, help="repository to draw from")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    parser.add_argument("--list-candidates", action="store_true",
                        help="print the candidate lines and draw nothing")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    files = rtl_files(root, options.units)
    pool = {"control": {}, "data": {}}
    for unit, paths in files.items():
        for path in paths:
            for candidate in candidates(root, path, options.seed):
                candidate["unit"] = unit
                pool[candidate["class"]].setdefault(unit, []).append(candidate)

    if options.list_candidates:
        for kind in ("control", "data"):
            for unit in sorted(pool[kind]):
                for c in pool[kind][unit]:
                    print(f"{kind}\t{c['file']}:{c['line']}\t{c['operator']}\t{c['old']}"
                          f"\t=>\t{c['new']}")
        return 0

    rows = read_table(options.table)
    taken = {(row["file"], row["line"]) for row in rows}
    tests = TestIndex(root, [("unit", "dv/tests/cases/units.list"),
                             ("top", "dv/tests/cases/regression.list")])
    next_id = max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] + [0]) + 1

    added = []
    for kind, total in (("control", options.control), ("data", options.data)):
        sizes = {unit: len(lines) for unit, lines in pool[kind].items()}
        for unit, count in sorted(shares(sizes, total).items()):
            by_key = {f"{c['file']}:{c['line']}": c for c in pool[kind][unit]}
            order = shuffled(sorted(by_key), options.seed, f"{kind}|{unit}")
            for key in order:
                if count == 0:
                    break
                candidate = by_key[key]
                if (candidate["file"], str(candidate["line"])) in taken:
                    continue
                row = {
                    "id": f"M{next_id:03d}",
                    "unit": unit,
                    "file": candidate["file"],
                    "line": str(candidate["line"]),
                    "old": candidate["old"],
                    "new": candidate["new"],
                    "class": kind,
                    "operator": candidate["operator"],
                    "test": tests.pick(unit, candidate),
                    "status": "",
                    "waiver": "",
                }
                next_id += 1
                count -= 1
                added.append(row)

    untested = sorted({row["unit"] for row in added if row["test"] == "-"})
    if untested:
        print("no listed test runs the lines drawn in: " + " ".join(untested) +
              "; nothing written")
        return 1
    write_table(options.table, rows + added)
    for row in added:
        print(f"{row['id']}  {row['class']:7}  {row['file']}:{row['line']}  {row['operator']:9}"
              f"  {row['test']}")
    print(f"{len(added)} rows added to {options.table}, {len(rows) + len(added)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
