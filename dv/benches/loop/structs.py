"""Packed structs of bk_pkg, read from the package source."""

import re
from pathlib import Path

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "bk_pkg.sv"


class Struct:
    """Field layout of one packed struct, first field in the most significant bits."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width, _ in fields)
        self.offsets = {}
        position = self.width
        for field, width, signed in fields:
            position -= width
            self.offsets[field] = (position, width, signed)

    def pack(self, **values):
        unknown = set(values) - set(self.offsets)
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for field, value in values.items():
            position, width, _ = self.offsets[field]
            word |= (int(value) & ((1 << width) - 1)) << position
        return word

    def unpack(self, word):
        word = int(word)
        result = {}
        for field, (position, width, signed) in self.offsets.items():
            value = (word >> position) & ((1 << width) - 1)
            if signed and value >> (width - 1):
                value -= 1 << width
            result[field] = value
        return result


class Package:
    def __init__(self, path=PACKAGE):
        text = re.sub(r"//[^\n]*", "", Path(path).read_text())
        self.params = {}
        for name, expr in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
            self.params[name] = self._eval(expr)
        self.types = {}
        enums = r"typedef\s+enum\s+logic\s*(\[[^\]]+\])?\s*\{[^}]*\}\s*(\w+)\s*;"
        for width, name in re.findall(enums, text):
            self.types[name] = (self._range(width) if width else 1, False)
        for body, name in re.findall(r"typedef\s+logic\s+signed\s*(\[[^\]]+\])\s*(\w+)\s*;", text):
            self.types[name] = (self._range(body), True)
        self.structs = {}
        for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            fields = [self._field(line) for line in body.split(";") if line.strip()]
            self.structs[name] = Struct(name, fields)
            self.types[name] = (self.structs[name].width, False)

    def _eval(self, expr):
        expr = expr.strip()
        for name in sorted(self.params, key=len, reverse=True):
            expr = re.sub(rf"\b{name}\b", str(self.params[name]), expr)
        if not re.fullmatch(r"[0-9\s+\-*/()]+", expr):
            raise ValueError(f"cannot evaluate {expr!r}")
        return int(eval(expr.replace("/", "//")))

    def _range(self, text):
        high, low = text.strip()[1:-1].split(":")
        return self._eval(high) - self._eval(low) + 1

    def _field(self, line):
        line = " ".join(line.split())
        if line.startswith("int unsigned "):
            return line.split()[-1], 32, False
        match = re.fullmatch(r"logic( signed)?((?: ?\[[^\]]+\])*) (\w+)", line)
        if match:
            width = 1
            for bound in re.findall(r"\[[^\]]+\]", match.group(2)):
                width *= self._range(bound)
            return match.group(3), width, bool(match.group(1))
        match = re.fullmatch(r"(\w+)((?: ?\[[^\]]+\])*) (\w+)", line)
        if not match or match.group(1) not in self.types:
            raise ValueError(f"cannot parse field {line!r}")
        width, signed = self.types[match.group(1)]
        for bound in re.findall(r"\[[^\]]+\]", match.group(2)):
            width *= self._range(bound)
            signed = False
        return match.group(3), width, signed

    def __getitem__(self, name):
        return self.structs[name]
