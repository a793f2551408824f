"""Packed structs of bk_pkg, read from the package source, with nested fields."""

import re
from pathlib import Path

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "bk_pkg.sv"
CORR_PACKAGE = PACKAGE.parent / "bk_corr_pkg.sv"


class Field:
    def __init__(self, name, width, signed=False, struct=None, count=1):
        self.name = name
        self.width = width
        self.signed = signed
        self.struct = struct
        self.count = count

    @property
    def total(self):
        return self.width * self.count


class Struct:
    """Layout of one packed struct, its first field in the most significant bits."""

    def __init__(self, name, members):
        self.name = name
        self.members = members
        self.width = sum(member.total for member in members)
        self.offsets = {}
        position = self.width
        for member in members:
            position -= member.total
            self.offsets[member.name] = (position, member)

    def pack(self, values):
        unknown = set(values) - set(self.offsets)
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for name, value in values.items():
            position, member = self.offsets[name]
            word |= self._pack_member(member, value) << position
        return word

    def _pack_member(self, member, value):
        if member.count > 1:
            # Packed array [count-1:0]: element 0 in the lowest bits
            word = 0
            for element, item in enumerate(value):
                word |= self._pack_element(member, item) << (element * member.width)
            return word
        return self._pack_element(member, value)

    @staticmethod
    def _pack_element(member, value):
        if member.struct is not None and isinstance(value, dict):
            return member.struct.pack(value)
        return int(value) & ((1 << member.width) - 1)

    def unpack(self, word):
        word = int(word)
        result = {}
        for name, (position, member) in self.offsets.items():
            raw = (word >> position) & ((1 << member.total) - 1)
            if member.count > 1:
                mask = (1 << member.width) - 1
                result[name] = [self._unpack_element(member, (raw >> (n * member.width)) & mask)
                                for n in range(member.count)]
            else:
                result[name] = self._unpack_element(member, raw)
        return result

    @staticmethod
    def _unpack_element(member, raw):
        if member.struct is not None:
            return member.struct.unpack(raw)
        if member.signed and raw >> (member.width - 1):
            return raw - (1 << member.width)
        return raw


class Package:
    def __init__(self, path=PACKAGE, *more):
        text = "\n".join(Path(name).read_text() for name in (path,) + more)
        text = re.sub(r"//[^\n]*", "", text)
        self.params = {}
        for name, expr in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
            self.params[name] = self._eval(expr)
        self.types = {}
        for width, name in re.findall(r"typedef\s+enum\s+logic\s*(\[[^\]]+\])?\s*\{[^}]*\}\s*(\w+)\s*;", text):
            self.types[name] = (self._range(width) if width else 1, False, None)
        for body, name in re.findall(r"typedef\s+logic\s+signed\s*(\[[^\]]+\])\s*(\w+)\s*;", text):
            self.types[name] = (self._range(body), True, None)
        self.structs = {}
        for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            members = [self._member(line) for line in body.split(";") if line.strip()]
            self.structs[name] = Struct(name, members)
            self.types[name] = (self.structs[name].width, False, self.structs[name])

    def _eval(self, expr):
        expr = expr.strip()
        for name in sorted(self.params, key=len, reverse=True):
            expr = re.sub(rf"\b{name}\b", str(self.params[name]), expr)
        if not re.fullmatch(r"[0-9\s+\-*/()<>]+", expr):
            raise ValueError(f"cannot evaluate {expr!r}")
        return int(eval(expr.replace("/", "//")))

    def _range(self, text):
        high, low = text.strip()[1:-1].split(":")
        return self._eval(high) - self._eval(low) + 1

    def _member(self, line):
        line = " ".join(line.split())
        if line.startswith("int unsigned "):
            return Field(line.split()[-1], 32)
        match = re.fullmatch(r"logic( signed)?((?: ?\[[^\]]+\])*) (\w+)", line)
        if match:
            width = 1
            for bound in re.findall(r"\[[^\]]+\]", match.group(2)):
                width *= self._range(bound)
            return Field(match.group(3), width, bool(match.group(1)))
        match = re.fullmatch(r"(\w+)((?: ?\[[^\]]+\])*) (\w+)", line)
        if not match or match.group(1) not in self.types:
            raise ValueError(f"cannot parse field {line!r}")
        width, signed, struct = self.types[match.group(1)]
        count = 1
        for bound in re.findall(r"\[[^\]]+\]", match.group(2)):
            count *= self._range(bound)
        return Field(match.group(3), width, signed, struct, count)

    def __getitem__(self, name):
        return self.structs[name]

    def width(self, name):
        return self.types[name][0]


def state_generation_bits(word_width):
    """Bits of a stored slot state word that hold part of its generation, wherever its parity bit sits.

    The tracking specification leaves the word's layout open, so the field is taken from the lane's
    state type. The word is that type and one parity bit, at one end or the other, so we return only
    the bits that stay inside the field either way.
    """
    state = Package(PACKAGE, CORR_PACKAGE)["slot_state_t"]
    if word_width != state.width + 1:
        raise ValueError(f"state word of {word_width} bits, not the {state.width} bits of slot_state_t and parity")
    low, member = state.offsets["generation"]
    return list(range(low + 1, low + member.width))
