#!/usr/bin/env python3
"""Write the C register header from the localparams of rtl/include/*.vh.

usage: gen_regs_h.py INCLUDE_DIR OUTPUT
"""

import re
import sys
from pathlib import Path

FIRST_FILES = ["npl_defs.vh", "npl_regs.vh", "npl_rec.vh"]

TOKEN = re.compile(
    r"\s*(?:"
    r"(?P<literal>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+)"
    r"|(?P<number>\d[\d_]*)"
    r"|(?P<name>\$?[A-Za-z_][A-Za-z0-9_$]*)"
    r"|(?P<op><<<|>>>|<<|>>|<=|>=|==|!=|&&|\|\||[-+*/%&|^~!<>?:(){}\[\],])"
    r")"
)

BINARY = [
    ["||"],
    ["&&"],
    ["|"],
    ["^"],
    ["&"],
    ["==", "!="],
    ["<", ">", "<=", ">="],
    ["<<", ">>", "<<<", ">>>"],
    ["+", "-"],
    ["*", "/", "%"],
]

BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


class Value:
    def __init__(self, value, width=None, radix=10):
        self.value = value
        self.width = width
        self.radix = radix


def tokenize(text):
    tokens = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match or match.end() == position:
            raise ValueError(f"cannot read '{text[position:]}'")
        position = match.end()
        kind = match.lastgroup
        tokens.append((kind, match.group(kind).replace(" ", "")))
    return tokens


class Parser:
    def __init__(self, text, known):
        self.tokens = tokenize(text)
        self.index = 0
        self.known = known

    def peek(self):
        return self.tokens[self.index][1] if self.index < len(self.tokens) else None

    def take(self, expected=None):
        kind, text = self.tokens[self.index]
        if expected is not None and text != expected:
            raise ValueError(f"expected '{expected}', found '{text}'")
        self.index += 1
        return kind, text

    def parse(self):
        value = self.expression()
        if self.index != len(self.tokens):
            raise ValueError(f"unexpected '{self.peek()}'")
        return value

    def expression(self):
        condition = self.binary(0)
        if self.peek() != "?":
            return condition
        self.take("?")
        first = self.expression()
        self.take(":")
        second = self.expression()
        return first if condition.value else second

    def binary(self, level):
        if level == len(BINARY):
            return self.unary()
        left = self.binary(level + 1)
        while self.peek() in BINARY[level]:
            _, op = self.take()
            right = self.binary(level + 1)
            left = Value(apply(op, left.value, right.value), None, max(left.radix, right.radix))
        return left

    def unary(self):
        if self.peek() in ("-", "+", "~", "!"):
            _, op = self.take()
            operand = self.unary()
            if op == "-":
                return Value(-operand.value, operand.width, operand.radix)
            if op == "~":
                if operand.width is None:
                    raise ValueError("~ of an unsized value")
                return Value(~operand.value & ((1 << operand.width) - 1), operand.width, operand.radix)
            if op == "!":
                return Value(int(not operand.value))
            return operand
        return self.primary()

    def primary(self):
        kind, text = self.take()
        if kind == "literal":
            return literal(text)
        if kind == "number":
            return Value(int(text.replace("_", "")))
        if kind == "name":
            if text == "$clog2":
                self.take("(")
                argument = self.expression()
                self.take(")")
                return Value(max(argument.value - 1, 0).bit_length())
            if text not in self.known:
                raise ValueError(f"unknown name {text}")
            return self.known[text]
        if text == "(":
            value = self.expression()
            self.take(")")
            return value
        if text == "{":
            return self.concatenation()
        raise ValueError(f"unexpected '{text}'")

    def concatenation(self):
        first = self.expression()
        if self.peek() == "{":
            self.take("{")
            item = self.concatenation()
            self.take("}")
            if item.width is None:
                raise ValueError("replication of an unsized value")
            value = 0
            for _ in range(first.value):
                value = (value << item.width) | item.value
            return Value(value, first.value * item.width, 16)
        items = [first]
        while self.peek() == ",":
            self.take(",")
            items.append(self.expression())
        self.take("}")
        value = 0
        width = 0
        for item in items:
            if item.width is None:
                raise ValueError("unsized value in a concatenation")
            value = (value << item.width) | (item.value & ((1 << item.width) - 1))
            width += item.width
        return Value(value, width, 16)


def apply(op, left, right):
    operations = {
        "||": lambda: int(bool(left) or bool(right)),
        "&&": lambda: int(bool(left) and bool(right)),
        "|": lambda: left | right,
        "^": lambda: left ^ right,
        "&": lambda: left & right,
        "==": lambda: int(left == right),
        "!=": lambda: int(left != right),
        "<": lambda: int(left < right),
        ">": lambda: int(left > right),
        "<=": lambda: int(left <= right),
        ">=": lambda: int(left >= right),
        "<<": lambda: left << right,
        "<<<": lambda: left << right,
        ">>": lambda: left >> right,
        ">>>": lambda: left >> right,
        "+": lambda: left + right,
        "-": lambda: left - right,
        "*": lambda: left * right,
        "/": lambda: int(left / right),
        "%": lambda: left % right,
    }
    return operations[op]()


def literal(text):
    size, rest = text.split("'")
    rest = rest.lstrip("sS")
    base = BASES[rest[0].lower()]
    digits = rest[1:].replace("_", "")
    if re.search(r"[xXzZ?]", digits):
        raise ValueError(f"literal {text} holds x or z")
    return Value(int(digits, base), int(size) if size else None, base)


def statements(text):
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    for statement in text.split(";"):
        statement = " ".join(statement.split())
        if statement.startswith("localparam"):
            yield statement[len("localparam"):].strip()


def split_declarations(body):
    parts = []
    depth = 0
    current = ""
    for char in body:
        if char in "({[":
            depth += 1
        elif char in ")}]":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return parts


def read_file(path, known):
    entries = []
    for body in statements(path.read_text()):
        body = re.sub(r"^(integer|signed|unsigned)\s+", "", body)
        width = None
        signed = False
        match = re.match(r"^(signed\s+)?\[([^\]]+):([^\]]+)\]\s*(.*)$", body)
        if match:
            signed = bool(match.group(1))
            msb = Parser(match.group(2), known).parse().value
            lsb = Parser(match.group(3), known).parse().value
            width = abs(msb - lsb) + 1
            body = match.group(4)
        for declaration in split_declarations(body):
            name, expression = (part.strip() for part in declaration.split("=", 1))
            try:
                value = Parser(expression, known).parse()
            except (ValueError, IndexError) as error:
                raise SystemExit(f"{path.name}: {name}: {error}")
            if width is not None:
                value = Value(value.value & ((1 << width) - 1), width, value.radix)
                if signed and value.value >> (width - 1):
                    value.value -= 1 << width
            known[name] = value
            entries.append((name, value))
    return entries


def c_value(value):
    number = value.value
    if number < 0:
        return f"({number})"
    suffix = "ull" if number >= 1 << 32 else "u"
    if value.radix == 10:
        return f"{number}{suffix}"
    digits = max(1, ((value.width or number.bit_length()) + 3) // 4)
    return f"0x{number:0{digits}X}{suffix}"


def render(include_dir):
    folder = Path(include_dir)
    names = FIRST_FILES + sorted(p.name for p in folder.glob("*.vh") if p.name not in FIRST_FILES)
    known = {}
    lines = [
        "/* Generated by scripts/gen_regs_h.py from the files of rtl/include; do not edit. */",
        "#ifndef NPL_REGS_H",
        "#define NPL_REGS_H",
    ]
    for file_name in names:
        path = folder / file_name
        if not path.exists():
            continue
        lines += ["", f"/* {file_name} */"]
        for name, value in read_file(path, known):
            if value.value >= 0 and (value.width or value.value.bit_length()) > 64:
                words = (max(value.width or 0, value.value.bit_length()) + 31) // 32
                for word in range(words):
                    part = Value((value.value >> (32 * word)) & 0xFFFFFFFF, 32, 16)
                    lines.append(f"#define {name}_W{word} {c_value(part)}")
            else:
                lines.append(f"#define {name} {c_value(value)}")

    lines += [
        "",
        "/* addresses */",
        "#define NPL_UNIT_CFG_ADDR(unit, word) "
        "(NPL_UNIT_BASE + (unit) * NPL_UNIT_STRIDE + 4u * (word))",
        "#define NPL_UNIT_STAT_ADDR(unit, word) "
        "(NPL_UNIT_BASE + (unit) * NPL_UNIT_STRIDE + NPL_UNIT_STS_OFS + 4u * (word))",
        "#define NPL_SESS_ADDR(session, word) (NPL_SESS_BASE + (session) * NPL_SESS_STRIDE + 4u * (word))",
        "#define NPL_ROOT_KEY_ADDR(word) (NPL_ROOT_KEY_BASE + 4u * (word))",
        "#define NPL_TXBUF_ADDR(word) (NPL_TXBUF_BASE + 4u * (word))",
        "#define NPL_CODE_TBL_ADDR(word) (NPL_CODE_TBL_BASE + 4u * (word))",
        "#define NPL_STS_MAP_ADDR(word) (NPL_STS_MAP_BASE + 4u * (word))",
        "#define NPL_CIR_PRE_ADDR(tap) (NPL_CIR_PRE_BASE + 4u * (tap))",
        "#define NPL_CIR_STS_ADDR(tap) (NPL_CIR_STS_BASE + 4u * (tap))",
        "",
        "#endif",
        "",
    ]
    return "\n".join(lines)


def main(argv):
    if len(argv) != 3:
        print(__doc__, file=sys.stderr)
        return 2
    Path(argv[2]).write_text(render(argv[1]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
