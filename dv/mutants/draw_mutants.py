#!/usr/bin/env python3
"""Draw the mutant table."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutant_table  # noqa: E402

PER_CLASS = 15
CLASSES = ("control", "data")

WORD = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")

DECLARATION_WORDS = {
    "logic", "bit", "byte", "int", "integer", "shortint", "longint", "reg", "wire", "var",
    "automatic", "static", "const", "real", "string", "genvar", "typedef", "localparam",
    "parameter", "import", "export", "struct", "enum", "union", "signed", "unsigned",
}

KEYWORDS = DECLARATION_WORDS | {
    "module", "endmodule", "function", "endfunction", "task", "endtask", "begin", "end",
    "if", "else", "for", "foreach", "while", "do", "repeat", "case", "casez", "casex",
    "endcase", "unique", "unique0", "priority", "default", "assign", "return", "always",
    "always_ff", "always_comb", "always_latch", "initial", "final", "generate",
    "endgenerate", "posedge", "negedge", "or", "and", "not", "input", "output", "inout",
    "package", "endpackage", "interface", "endinterface", "break", "continue",
}

# Words of a signal name that make it control
CONTROL_WORDS = {
    "valid", "ready", "req", "request", "take", "fire", "go", "done", "busy", "state",
    "count", "ptr", "full", "empty", "start", "last", "stall", "credit", "pending", "held",
    "load", "enable", "en", "marker", "seen", "push", "pop", "clear", "clr", "run", "active",
    "hit", "kill", "found", "mapped", "access", "timer", "idle", "ending", "sel", "select",
}

PROCEDURAL_BLOCKS = ("always", "always_ff", "always_comb", "always_latch")
RESET_CONDITION = re.compile(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_ni\s*\)")
SIZED = re.compile(r"(\d+)\s*'\s*([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_xXzZ?]+)")

# An index the operator changes must stay inside its range in the large build
CHECKED_OPERATORS = ("bit index i to i+1",)


class ParseError(Exception):
    pass


class Line:
    """One candidate line and what the operators need to know about it."""

    def __init__(self, number, text, code, kind):
        self.number = number
        self.text = text
        self.code = code
        self.kind = kind
        self.protect = None
        self.klass = ""


class Statement:
    def __init__(self, lines, kind, block):
        self.lines = lines
        self.kind = kind
        self.block = block
        self.target = ""
        self.rhs = ""
        self.logical = False
        self.flag = False


def mask_comments(lines):
    """Blank out comments and string contents, keeping every column in place."""
    out = []
    in_block = False
    for line in lines:
        chars = list(line)
        i = 0
        in_string = False
        while i < len(line):
            if in_block:
                if line.startswith("*/", i):
                    chars[i] = chars[i + 1] = " "
                    i += 2
                    in_block = False
                else:
                    chars[i] = " "
                    i += 1
                continue
            char = line[i]
            if in_string:
                if char == "\\" and i + 1 < len(line):
                    chars[i] = chars[i + 1] = " "
                    i += 2
                    continue
                if char == '"':
                    in_string = False
                else:
                    chars[i] = " "
            elif char == '"':
                in_string = True
            elif line.startswith("//", i):
                chars[i:] = " " * (len(line) - i)
                break
            elif line.startswith("/*", i):
                chars[i] = chars[i + 1] = " "
                i += 2
                in_block = True
                continue
            i += 1
        out.append("".join(chars))
    return out


def count_words(code, word):
    return len(re.findall(r"(?<![\w$`])" + word + r"(?![\w$])", code))


def strip_structure(text):
    """Drop leading end, else, begin and block labels; return what is left."""
    rest = text.strip()
    while True:
        before = rest
        for pattern in (r"^end\b\s*(:\s*\w+)?\s*", r"^else\b(?!\s*if\b)\s*",
                        r"^begin\b\s*(:\s*\w+)?\s*"):
            match = re.match(pattern, rest)
            if match:
                rest = rest[match.end():]
        if rest == before:
            return rest


def is_user_type_declaration(text):
    match = re.match(r"^([A-Za-z_]\w*)(\s*::\s*\w+)?(\s*\[[^\]]*\])*\s+([A-Za-z_]\w*)"
                     r"\s*(\[[^\]]*\]\s*)*(;|,|=(?!=))", text)
    return bool(match) and match.group(1) not in KEYWORDS and match.group(4) not in KEYWORDS


def is_instance(text):
    match = re.match(r"^([A-Za-z_]\w*)(\s*#\s*\(|\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*\()", text)
    if not match or match.group(1) in KEYWORDS:
        return False
    return not is_user_type_declaration(text)


def assignment_span(code, start, procedural):
    """Return the columns of a statement's assignment operator, or None."""
    depth = 0
    for i in range(start, len(code)):
        char = code[i]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            two = code[i:i + 2]
            if code[i:i + 3] in ("<<=", ">>="):
                return (i, i + 3)
            if two in ("==", "!=", ">="):
                return None
            if two == "<=":
                return (i, i + 2) if procedural else None
            if two in ("|=", "&=", "^=", "+=", "-=", "*="):
                return (i, i + 2)
            if char == "=":
                return (i, i + 1)
            if char in "?;":
                return None
    return None


def name_words(target):
    target = re.sub(r"\[[^\]]*\]", " ", target)
    return {word.lower() for part in re.split(r"[.\s{},]+", target)
            for word in part.split("_") if word}


def signal_key(target):
    return re.sub(r"\s+", "", re.sub(r"\[[^\]]*\]", "", target))


def base_name(target):
    match = WORD.match(target.strip()) if target else None
    return match.group(0) if match else ""


class Scanner:
    """Read one unit file and collect its lines of logic."""

    def __init__(self, path):
        self.path = path
        with open(path, encoding="utf-8") as handle:
            self.text = handle.read().split("\n")
        self.code = mask_comments(self.text)
        self.count = len(self.text)
        self.statements = []
        self.outputs = set()
        self.checker_lines = set()
        self.declaration_lines = set()
        self.depth = 0
        self.procedure_depths = []
        self.in_function = False
        self.case_depths = []
        self.ifdef = 0
        self.block = 0

    def error(self, index, message):
        return ParseError(f"{self.path}:{index + 1}: {message}")

    def statement_end(self, start, column):
        """Return the index after the line that holds the ';' ending a statement."""
        depth = 0
        for j in range(start, self.count):
            for char in self.code[j][column if j == start else 0:]:
                if char in "([{":
                    depth += 1
                elif char in ")]}":
                    depth -= 1
                elif char == ";" and depth == 0:
                    return j + 1
        raise self.error(start, "statement never ends")

    def parenthesis_end(self, start, column):
        """Return the index after the line that closes the first bracket from column."""
        depth = 0
        opened = False
        for j in range(start, self.count):
            for char in self.code[j][column if j == start else 0:]:
                if char in "([{":
                    depth += 1
                    opened = True
                elif char in ")]}":
                    depth -= 1
                if opened and depth == 0:
                    return j + 1
        raise self.error(start, "bracket never closes")

    def header_end(self, start):
        """Skip the module header and note its output ports."""
        depth = 0
        opened = False
        for j in range(start, self.count):
            if re.search(r"\boutput\b", self.code[j]):
                port = re.sub(r"(\s*\[[^\]]*\])*\s*,?\s*$", "", self.code[j])
                self.outputs.add(re.findall(r"[A-Za-z_]\w*", port)[-1])
            for char in self.code[j]:
                if char in "([{":
                    depth += 1
                    opened = True
                elif char in ")]}":
                    depth -= 1
                elif char == ";" and depth == 0 and opened:
                    return j + 1
        raise self.error(start, "module header never ends")

    def in_procedure(self):
        return self.in_function or bool(self.procedure_depths
                                        and self.depth > self.procedure_depths[-1])

    def add(self, first, end, kind, column, procedural):
        lines = [Line(k + 1, self.text[k], self.code[k], kind)
                 for k in range(first, end) if self.code[k].strip()]
        statement = Statement(lines, kind, self.block if self.in_procedure() else None)
        if kind in ("statement", "case item"):
            first_code = self.code[first]
            span = assignment_span(first_code, column, procedural)
            rest = [line.code for line in lines[1:]]
            if span:
                lines[0].protect = span
                statement.target = first_code[column:span[0]].strip()
                statement.rhs = " ".join([first_code[span[1]:]] + rest)
            else:
                statement.rhs = " ".join([first_code[column:]] + rest)
                step = re.match(r"\s*([A-Za-z_][\w.\[\]]*)\s*(\+\+|--)", first_code[column:])
                if step:
                    statement.target = step.group(1)
                    statement.rhs = ""
            statement.logical = bool(re.search(r"&&|\|\||!(?!=)", statement.rhs))
            statement.flag = bool(re.match(r"^\s*1'b[01]\s*;\s*$", statement.rhs))
        self.statements.append(statement)

    def close_procedure(self):
        if self.procedure_depths and self.depth <= self.procedure_depths[-1] and not self.in_function:
            self.procedure_depths.pop()

    def scan(self):
        i = 0
        while i < self.count:
            i = self.step(i)
        if self.depth or self.procedure_depths or self.case_depths or self.in_function or self.ifdef:
            raise ParseError(f"{self.path}: blocks do not balance")
        return self.classify(self.keep_live())

    def step(self, i):
        """Read the construct that starts at line i; return the next line index."""
        raw = self.code[i]
        line = raw.strip()
        if not line:
            return i + 1

        # Skip directives, checker macros and checker-only code
        if line.startswith("`"):
            directive = WORD.match(line[1:])
            name = directive.group(0) if directive else ""
            if name in ("ifdef", "ifndef"):
                self.ifdef += 1
                return i + 1
            if name == "endif":
                self.ifdef -= 1
                return i + 1
            if name in ("else", "elsif", "include", "define", "undef", "timescale",
                        "default_nettype", "resetall"):
                return i + 1
            end = self.parenthesis_end(i, raw.index("`")) if "(" in raw else i + 1
            self.checker_lines.update(range(i, end))
            return end
        if self.ifdef > 0:
            self.checker_lines.add(i)
            return i + 1

        first_word = WORD.match(line)
        first = first_word.group(0) if first_word else ""

        # Skip headers, declarations and instances
        if first == "module":
            end = self.header_end(i)
            self.declaration_lines.update(range(i, end))
            return end
        if first in ("endmodule", "endpackage", "endinterface", "endgenerate", "generate"):
            return i + 1
        if first in ("function", "task"):
            self.in_function = True
            self.block += 1
            return self.statement_end(i, 0)
        if first in ("endfunction", "endtask"):
            self.in_function = False
            return i + 1
        if first in DECLARATION_WORDS or is_user_type_declaration(line):
            end = self.statement_end(i, 0)
            self.declaration_lines.update(range(i, end))
            return end
        if first in ("initial", "final"):
            raise self.error(i, "initial block in the design")
        if first in PROCEDURAL_BLOCKS:
            if count_words(raw, "begin") == 0:
                raise self.error(i, "procedural block without begin")
            self.procedure_depths.append(self.depth)
            self.block += 1
            self.depth += count_words(raw, "begin") - count_words(raw, "end")
            return i + 1
        if not self.in_procedure() and is_instance(line):
            return self.statement_end(i, 0)

        # Strip a leading end, else or begin
        ends = len(re.findall(r"^\s*end\b", raw))
        self.depth -= ends
        rest = strip_structure(raw)
        if rest.startswith("endcase"):
            if not self.case_depths:
                raise self.error(i, "endcase without case")
            self.case_depths.pop()
            rest = strip_structure(rest[len("endcase"):])
        column = len(raw.rstrip()) - len(rest)
        procedural = self.in_procedure()
        if not rest:
            self.depth += count_words(raw, "begin") - count_words(raw, "end") + ends
            self.close_procedure()
            return i + 1

        # Collect conditions, case items and statements
        word_match = WORD.match(rest)
        word = word_match.group(0) if word_match else ""
        end = i + 1
        if word in ("if", "else") or re.match(r"^(unique0?|priority)\s+if\b", rest):
            end = self.parenthesis_end(i, column)
            if procedural and not RESET_CONDITION.match(raw.strip()):
                self.add(i, end, "condition", column, procedural)
        elif word in ("case", "casez", "casex", "unique", "unique0", "priority"):
            end = self.parenthesis_end(i, column)
            if procedural:
                self.add(i, end, "condition", column, procedural)
            self.case_depths.append(self.depth)
        elif word == "for":
            end = self.parenthesis_end(i, column)
        elif word == "assign":
            end = self.statement_end(i, column)
            self.add(i, end, "statement", column + len("assign"), False)
        elif word == "return" and procedural:
            end = self.statement_end(i, column)
            self.add(i, end, "statement", column + len("return"), False)
        elif procedural and self.case_depths and self.depth == self.case_depths[-1]:
            label = re.match(r"^((?:[^:]|::)+?):(?!:)\s*", rest)
            if not label:
                raise self.error(i, "case item without a label")
            body = rest[label.end():]
            if body and not re.match(r"^begin\b", body) and body != ";":
                end = self.statement_end(i, column)
            if body != ";":
                self.add(i, end, "case item", column + label.end(), procedural)
        elif procedural:
            end = self.statement_end(i, column)
            self.add(i, end, "statement", column, True)
        else:
            raise self.error(i, f"cannot read {rest.strip()[:60]!r}")

        for k in range(i, end):
            self.depth += count_words(self.code[k], "begin") - count_words(self.code[k], "end")
        self.depth += ends
        self.close_procedure()
        return end

    def keep_live(self):
        """Drop statements that feed only checkers or nothing, and their blocks' conditions."""
        skipped = self.checker_lines | self.declaration_lines
        dropped = set()
        changed = True
        while changed:
            changed = False
            design_text = "\n".join(line for k, line in enumerate(self.code) if k not in skipped)
            for index, statement in enumerate(self.statements):
                name = base_name(statement.target)
                if (index in dropped or statement.kind != "statement" or not name
                        or name in self.outputs):
                    continue
                word = r"(?<![\w$])" + re.escape(name) + r"(?![\w$])"
                uses = len(re.findall(word, design_text))
                for other in self.statements:
                    if base_name(other.target) == name:
                        uses -= len(re.findall(word, " ".join(line.code for line in other.lines)))
                if uses <= 0 or name.startswith("unused"):
                    dropped.add(index)
                    skipped.update(line.number - 1 for line in statement.lines)
                    changed = True
        kept = [st for index, st in enumerate(self.statements) if index not in dropped]
        live_blocks = {st.block for st in kept if st.kind != "condition"}
        return [st for st in kept if st.block is None or st.block in live_blocks]

    def classify(self, statements):
        """Mark each line control or data."""
        control = set()
        for statement in statements:
            if name_words(statement.target) & CONTROL_WORDS:
                control.add(signal_key(statement.target))
            if statement.kind == "statement" and (statement.logical or statement.flag):
                control.add(signal_key(statement.target))

        # Spread control to plain copies of control signals
        grown = True
        while grown:
            grown = False
            for statement in statements:
                key = signal_key(statement.target)
                source = re.match(r"^\s*([A-Za-z_][\w.]*)(\s*\[[^\]]*\])*\s*;\s*$", statement.rhs)
                if key and key not in control and source and source.group(1) in control:
                    control.add(key)
                    grown = True

        lines = []
        for statement in statements:
            if statement.kind in ("condition", "case item"):
                klass = "control"
            else:
                klass = "control" if signal_key(statement.target) in control else "data"
            for line in statement.lines:
                line.klass = klass
                lines.append(line)
        return lines


def find_outside(line, pattern):
    """Yield matches of a pattern that do not touch the assignment operator."""
    for match in re.finditer(pattern, line.code):
        if line.protect and match.start() < line.protect[1] and match.end() > line.protect[0]:
            continue
        yield match


def bracket_depths(code):
    depths = []
    depth = 0
    for char in code:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def replace_first(pattern, replacement):
    def operator(line):
        for match in find_outside(line, pattern):
            return match.start(), match.end(), replacement
        return None
    return operator


def binary_operator(symbol, replacement):
    """Replace the first binary use of a one-character bitwise operator."""
    escaped = re.escape(symbol)
    pattern = r"(?<![" + escaped + r"])" + escaped + r"(?![" + escaped + r"=])"

    def operator(line):
        for match in find_outside(line, pattern):
            before = line.code[:match.start()].rstrip()
            if before and re.search(r"[\w)\]}']$", before):
                return match.start(), match.end(), replacement
        return None
    return operator


def op_flip_bit(line):
    for match in find_outside(line, r"(?<![\w'])1'b([01])(?![\w])"):
        return match.start(), match.end(), "1'b" + ("0" if match.group(1) == "1" else "1")
    return None


def op_plus(line):
    for match in find_outside(line, r"(?<![+])\+(?![+:])"):
        before = line.code[:match.start()].rstrip()
        if before and before[-1] not in "([{,=?:":
            return match.start(), match.start() + 1, "-"
    return None


def op_drop_invert(line):
    for match in find_outside(line, r"~(?![&|^])"):
        return match.start(), match.end(), ""
    return None


def op_constant(line):
    depths = bracket_depths(line.code)
    sized = [(m.start(), m.end()) for m in SIZED.finditer(line.code)]

    # Try sized literals wider than one bit, then plain decimals
    for match in SIZED.finditer(line.code):
        width = int(match.group(1))
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        digits = match.group(4).replace("_", "")
        if width <= 1 or depths[match.start()] or re.search(r"[xXzZ?]", digits):
            continue
        value = (int(digits, base) + 1) % (1 << width)
        if base == 10:
            text = str(value)
        else:
            text = format(value, {2: "b", 8: "o", 16: "X"}[base]).zfill(len(digits))
            if digits.islower():
                text = text.lower()
        return match.start(), match.end(), f"{match.group(1)}'{match.group(2)}{match.group(3)}{text}"
    for match in re.finditer(r"(?<![\w'$.])\d+(?![\w'.])", line.code):
        if any(start <= match.start() < end for start, end in sized) or depths[match.start()]:
            continue
        if re.search(r"\{\s*$", line.code[:match.start()]) and re.match(r"\s*\{", line.code[match.end():]):
            continue
        return match.start(), match.end(), str(int(match.group(0)) + 1)
    return None


def op_bit_index(line):
    for match in find_outside(line, r"\[\s*(\d+)\s*\]"):
        return match.start(1), match.end(1), str(int(match.group(1)) + 1)
    return None


def arm_end(code, start):
    """Return the column that ends a ?: arm starting at start, or None."""
    depth = 0
    for k in range(start, len(code)):
        char = code[k]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return k
            depth -= 1
        elif depth == 0 and char in ";,":
            return k
    return None


def op_swap_arms(line):
    code = line.code
    for question in [m.start() for m in re.finditer(r"\?", code)]:
        depth = 0
        nested = 0
        colon = None
        for k in range(question + 1, len(code)):
            char = code[k]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    break
                depth -= 1
            elif depth == 0 and char == "?":
                nested += 1
            elif depth == 0 and char == ":":
                if not nested:
                    colon = k
                    break
                nested -= 1
        if colon is None:
            continue
        stop = arm_end(code, colon + 1)
        if stop is None:
            continue
        true_arm = code[question + 1:colon].strip()
        false_arm = code[colon + 1:stop].strip()
        if true_arm and false_arm and true_arm != false_arm:
            stop = colon + 1 + len(code[colon + 1:stop].rstrip())
            return question, stop, f"? {false_arm} : {true_arm}"
    return None


# Fault operators, tried in this order
OPERATORS = (
    ("== to !=", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", replace_first(r"!=(?!=)", "==")),
    ("< to >=", replace_first(r"(?<![<\-])<(?![<=\-])", ">=")),
    ("<= to >", replace_first(r"(?<![<>=!])<=(?!=)", ">")),
    ("> to <=", replace_first(r"(?<![\->=|])>(?![>=])", "<=")),
    (">= to <", replace_first(r"(?<![>=!<])>=", "<")),
    ("&& to ||", replace_first(r"&&", "||")),
    ("|| to &&", replace_first(r"\|\|", "&&")),
    ("drop !", replace_first(r"!(?!=)", "")),
    ("flip 1'b", op_flip_bit),
    ("+ to -", op_plus),
    ("& to |", binary_operator("&", "|")),
    ("| to &", binary_operator("|", "&")),
    ("drop ~", op_drop_invert),
    ("constant n to n+1", op_constant),
    ("bit index i to i+1", op_bit_index),
    ("swap ?: arms", op_swap_arms),
)


def elaborates(root, block, rel, number, text):
    """Tell whether the block's large build still elaborates with one line replaced."""
    with tempfile.TemporaryDirectory() as folder:
        shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
        path = os.path.join(folder, rel)
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        lines[number - 1] = text
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        result = subprocess.run(["slang", "--quiet", "-f", block["file_list"], "-f",
                                 "rtl/sim_models.f", "--top", block["top"]], cwd=folder,
                                capture_output=True, text=True)
    return result.returncode == 0


def pick_fault(line, legal=None):
    """Return (operator, new line) for the first operator that applies, or None."""
    for name, operator in OPERATORS:
        found = operator(line)
        if not found:
            continue
        start, end, new = found
        text = line.text[:start] + new + line.text[end:]
        if text.strip() == line.text.strip():
            continue
        if name in CHECKED_OPERATORS and legal and not legal(text):
            continue
        return name, text
    return None


def candidates(root, block):
    """Return (unit, file, line) for every candidate line, in unit and file order."""
    found = []
    for unit, rel in mutant_table.unit_files(root, block["units"]):
        for line in Scanner(os.path.join(root, rel)).scan():
            found.append((unit, rel, line))
    return found


def shuffled(keys, seed):
    """Return the keys in the order shuf gives them with the fixed random source."""
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(keys) + "\n")
        name = handle.name
    try:
        result = subprocess.run(["shuf", f"--random-source={seed}", name],
                                check=True, capture_output=True, text=True)
    finally:
        os.unlink(name)
    order = result.stdout.split("\n")[:-1]
    if sorted(order) != sorted(keys):
        raise SystemExit("draw: shuf did not return the candidate lines")
    return order


def next_number(rows):
    numbers = [int(r["id"][1:]) for r in rows if re.match(r"^[a-z]\d+$", r["id"])]
    return max(numbers, default=0) + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository folder")
    parser.add_argument("--block", default="sketch", choices=sorted(mutant_table.BLOCKS),
                        help="block whose units are drawn")
    parser.add_argument("--table", help="mutant table (default the block's)")
    parser.add_argument("--removed", help="removed rows (default the block's)")
    parser.add_argument("--seed", help="random source of shuf (default the block's)")
    parser.add_argument("--add", action="store_true",
                        help="move rows that did not build or whose line is gone to the removed "
                             "list, then add rows until each class has its share")
    parser.add_argument("--candidates", action="store_true",
                        help="print every candidate line with its class and first operator")
    parser.add_argument("--units", default="",
                        help="comma-separated units of a later draw, which adds --rows rows "
                             "from these units alone")
    parser.add_argument("--rows", type=int, default=0,
                        help="rows of a later draw, shared evenly by its units and by the "
                             "two classes within each unit")
    args = parser.parse_args()
    block = mutant_table.BLOCKS[args.block]
    if bool(args.rows) != bool(args.units) and not (args.units and args.candidates):
        raise SystemExit("draw: --units and --rows go together")
    args.table = args.table or block["table"]
    args.removed = args.removed or block["removed"]
    args.seed = args.seed or block["seed"]

    # Collect the candidate lines
    units = [u for u in args.units.split(",") if u]
    known = [name for name, _, _ in block["units"]]
    for unit in units:
        if unit not in known:
            raise SystemExit(f"draw: {unit} is not a unit of {args.block}: {', '.join(known)}")
    try:
        found = candidates(args.root, block)
    except ParseError as err:
        raise SystemExit(f"draw: {err}")
    if units:
        found = [item for item in found if item[0] in units]
    print(f"Found {len(found)} candidate lines in {len({rel for _, rel, _ in found})} files: "
          + ", ".join(f"{sum(1 for _, _, line in found if line.klass == klass)} {klass}"
                      for klass in CLASSES))
    if args.candidates:
        for unit, rel, line in found:
            fault = pick_fault(line)
            print(f"{unit}\t{rel}:{line.number}\t{line.klass}\t{line.kind}\t"
                  f"{fault[0] if fault else '-'}\t{line.text.strip()}")
        return 0

    # Move rows that did not build or lost their line to the removed list
    rows = mutant_table.read_table(args.table)
    removed = mutant_table.read_removed(args.removed)
    if units:
        if args.add:
            raise SystemExit("draw: --add replaces removed rows and takes no --units")
        added = draw_units(args, block, units, found, rows, removed)
        write_draw(args, rows, removed, added)
        return 0
    if rows and not args.add:
        raise SystemExit(f"draw: {args.table} already holds {len(rows)} rows; the lines are "
                         "drawn once, and --add only replaces removed rows")
    if args.add:
        for row in [r for r in rows if r["outcome"] in ("no build", "line gone")]:
            rows.remove(row)
            removed.append(row)
            print(f"Removed {row['id']} {row['file']}:{row['line']} ({row['outcome']})")

    # Walk each class in shuf order until it has its share
    taken = {(r["file"], r["old"]) for r in rows + removed}
    number = next_number(rows + removed)
    added = []
    for klass in CLASSES:
        need = PER_CLASS - sum(1 for r in rows if r["class"] == klass)
        pool = {f"{rel}:{line.number}": (unit, rel, line)
                for unit, rel, line in found if line.klass == klass}
        redrawn = 0
        for key in shuffled(sorted(pool), args.seed):
            if need <= 0:
                break
            unit, rel, line = pool[key]
            if (rel, line.text.strip()) in taken:
                continue
            fault = pick_fault(line, lambda text: elaborates(args.root, block, rel, line.number, text))
            if not fault:
                redrawn += 1
                print(f"Redrawn {klass} {key}: no operator applies to {line.text.strip()!r}")
                continue
            added.append(new_row(block, number, unit, rel, line, klass, fault))
            number += 1
            need -= 1
            taken.add((rel, line.text.strip()))
        if need > 0:
            raise SystemExit(f"draw: too few {klass} lines take an operator")
        print(f"{klass}: {redrawn} lines redrawn because no operator applies")

    write_draw(args, rows, removed, added)
    return 0


def new_row(block, number, unit, rel, line, klass, fault):
    operator, new_text = fault
    return {
        "id": f"{block['prefix']}{number:02d}",
        "unit": unit,
        "file": rel,
        "line": str(line.number),
        "class": klass,
        "operator": operator,
        "old": line.text.strip(),
        "new": new_text.strip(),
        "test": mutant_table.unit_test(unit),
        "outcome": "not run",
        "note": "",
    }


def draw_units(args, block, units, found, rows, removed):
    """Draw rows from some units alone, shared evenly by unit and class, and return them."""
    shares = len(units) * len(CLASSES)
    if args.rows % shares:
        raise SystemExit(f"draw: {args.rows} rows do not share evenly among {len(units)} units "
                         f"and {len(CLASSES)} classes")
    share = args.rows // shares
    taken = {(r["file"], r["old"]) for r in rows + removed}
    number = next_number(rows + removed)
    added = []
    orders = {}
    pools = {}
    got = {(unit, klass): 0 for unit in units for klass in CLASSES}

    def walk(klass, unit_wanted, want):
        """Take lines of a class in shuf order for the units that still want some."""
        nonlocal number
        for key in orders[klass]:
            if all(want(unit) <= 0 for unit in units):
                return
            unit, rel, line = pools[klass][key]
            if want(unit) <= 0 or (rel, line.text.strip()) in taken:
                continue
            fault = pick_fault(line, lambda text: elaborates(args.root, block, rel, line.number, text))
            if not fault:
                print(f"Redrawn {klass} {key}: no operator applies to {line.text.strip()!r}")
                taken.add((rel, line.text.strip()))
                continue
            added.append(new_row(block, number, unit, rel, line, klass, fault))
            number += 1
            got[(unit, unit_wanted(klass))] += 1
            taken.add((rel, line.text.strip()))

    # Walk each class in shuf order until every unit has its share
    for klass in CLASSES:
        pools[klass] = {f"{rel}:{line.number}": (unit, rel, line)
                        for unit, rel, line in found if line.klass == klass}
        orders[klass] = shuffled(sorted(pools[klass]), args.seed) if pools[klass] else []
    for klass in CLASSES:
        walk(klass, lambda k: k, lambda unit, k=klass: share - got[(unit, k)])

    # Make up a class that runs short from the other class of the same unit
    for klass in CLASSES:
        other = CLASSES[1 - CLASSES.index(klass)]
        for unit in units:
            short = share - got[(unit, klass)]
            if short > 0:
                print(f"{unit}: {got[(unit, klass)]} of {share} {klass} lines take an operator, "
                      f"so {short} more come from its {other} lines")
        walk(other, lambda k, short_class=klass: short_class,
             lambda unit, k=klass: share - got[(unit, k)])
    for unit in units:
        total = sum(got[(unit, klass)] for klass in CLASSES)
        if total < share * len(CLASSES):
            raise SystemExit(f"draw: too few lines of {unit} take an operator")
    return added


def write_draw(args, rows, removed, added):
    """Print the drawn rows and write the table."""
    for row in added:
        print(f"Drew {row['id']} {row['class']:7s} {row['unit']:10s} {row['file']}:{row['line']} "
              f"[{row['operator']}] {row['old']}  ->  {row['new']}")
    mutant_table.write_table(rows + added, args.table)
    if args.add:
        mutant_table.write_removed(removed, args.removed)
    print(f"Wrote {len(added)} new rows to {args.table}, {len(rows) + len(added)} in all")


if __name__ == "__main__":
    sys.exit(main())
