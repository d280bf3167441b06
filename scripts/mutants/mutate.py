#!/usr/bin/env python3
"""Mutation operators for one-line RTL faults.

candidates FILE...        print file, line and class (control or data) of every line
                          that at least one operator can change
variants FILE LINE        print operator and new text for every change of that line
apply FILE LINE OLD NEW   replace the line, which must read OLD, by NEW
"""

import re
import sys

KEYWORDS = {
    "always_comb", "always_ff", "and", "assign", "begin", "case", "default", "else", "end",
    "endcase", "for", "genvar", "if", "int", "logic", "negedge", "or", "posedge", "unique",
    "unsigned", "signed",
}

SKIP_START = re.compile(
    r"^(`|logic\b|input\b|output\b|inout\b|wire\b|reg\b|parameter\b|localparam\b|"
    r"typedef\b|module\b|endmodule\b|import\b|genvar\b|function\b|endfunction\b|task\b|"
    r"endtask\b|package\b|endpackage\b|int\b|integer\b|bit\b|struct\b|enum\b|always|"
    r"initial\b|end\b|begin\b|case\b|endcase\b|\)|\.|#\()")
SKIP_ANY = re.compile(r"\b(assert|assume|cover|property)\b|\$error|\$fatal|\$display|\"")
CONTROL = re.compile(
    r"\bif\b|enable|valid|ready|state|full|empty|_load|fire|\?|==|!=|&&|\|\||!(?!=)")
NONBLOCKING = re.compile(r"^\s*[\w\[\]\.:+\-' ]+?\s(<=)\s")

# Fixed operator list, in the order draws pick from
OPERATORS = [
    ("eq-to-ne", re.compile(r" == "), " != "),
    ("ne-to-eq", re.compile(r" != "), " == "),
    ("lt-to-le", re.compile(r" < "), " <= "),
    ("le-to-lt", re.compile(r" <= "), " < "),
    ("gt-to-ge", re.compile(r" > "), " >= "),
    ("ge-to-gt", re.compile(r" >= "), " > "),
    ("and-to-or", re.compile(r" && "), " || "),
    ("or-to-and", re.compile(r" \|\| "), " && "),
    ("band-to-bor", re.compile(r" & "), " | "),
    ("bor-to-band", re.compile(r" \| "), " & "),
    ("plus-to-minus", re.compile(r" \+ "), " - "),
    ("minus-to-plus", re.compile(r" - "), " + "),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("fill-zero-to-one", re.compile(r"(?<![\w\]])'0\b"), "'1"),
    ("drop-not", re.compile(r"!(?!=)"), ""),
    ("drop-invert", re.compile(r"~(?![&|^])"), ""),
]
IDENTIFIER = re.compile(r"\b[A-Za-z_]\w*\b")
ONE_BIT = re.compile(r"^\s*(?:input|output)?\s*logic\s+(\w+)\s*[,;]")


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def one_bit_signals(lines):
    names = []
    for text in lines:
        match = ONE_BIT.match(code_of(text))
        if match and match.group(1) not in names:
            names.append(match.group(1))
    return names


def variants(lines, index):
    """Every (operator, new code) for line index (0-based)."""
    code = code_of(lines[index])
    stripped = code.strip()
    if not stripped or SKIP_START.match(stripped) or SKIP_ANY.search(stripped):
        return []
    result = []
    nonblocking = NONBLOCKING.match(code)
    assignment_at = nonblocking.start(1) - 1 if nonblocking else -1
    for name, pattern, replacement in OPERATORS:
        for match in pattern.finditer(code):
            if name == "le-to-lt" and match.start() == assignment_at:
                continue
            result.append((name, code[:match.start()] + replacement + code[match.end():]))
    # Swap one single-bit signal of an enable or condition for another
    if re.search(r"\bif\b|enable|\?|&&|\|\|", stripped):
        right = code.find("=") + 1 if "=" in code and not stripped.startswith("if") else 0
        target = IDENTIFIER.findall(code[:right].replace("assign", ""))
        signals = [name for name in one_bit_signals(lines)
                   if name not in ("clk", "rst_n") and name not in target]
        for match in IDENTIFIER.finditer(code, right):
            if match.group(0) not in signals or match.group(0) in KEYWORDS:
                continue
            for other in signals:
                if other != match.group(0):
                    result.append(("swap-signal", code[:match.start()] + other + code[match.end():]))
    return [(name, text.strip()) for name, text in result]


def main():
    command = sys.argv[1]
    if command == "candidates":
        for path in sys.argv[2:]:
            with open(path) as handle:
                lines = handle.read().split("\n")
            for index, text in enumerate(lines):
                if variants(lines, index):
                    kind = "control" if CONTROL.search(code_of(text)) else "data"
                    print(f"{path}\t{index + 1}\t{kind}")
    elif command == "variants":
        with open(sys.argv[2]) as handle:
            lines = handle.read().split("\n")
        for name, text in variants(lines, int(sys.argv[3]) - 1):
            print(f"{name}\t{text}")
    elif command == "apply":
        path, line, old, new = sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
        with open(path) as handle:
            lines = handle.read().split("\n")
        current = lines[line - 1]
        if code_of(current).strip() != old:
            sys.exit(f"{path}:{line} reads '{current.strip()}', not '{old}'")
        lines[line - 1] = current[:len(current) - len(current.lstrip())] + new
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
    else:
        sys.exit(f"unknown command {command}")


if __name__ == "__main__":
    main()
