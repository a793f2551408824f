"""Register map read from include/bk_regs.h, with access types and resets from doc/interface.rst."""

import re
from dataclasses import dataclass
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "include" / "bk_regs.h"
SPEC = REPO / "doc" / "interface.rst"

NUM_RINGS = 3
RING_NAMES = ("MEAS", "NAV", "ACQ")


# Header

class Header:
    """Macros of the register header, object-like and function-like, evaluated on demand."""

    def __init__(self, path=HEADER):
        self.objects = {}
        self.functions = {}
        for line in Path(path).read_text().splitlines():
            match = re.match(r"#define\s+(BK_\w+)(\(([^)]*)\))?\s+(.+?)\s*(/\*.*)?$", line)
            if not match or match.group(1) == "BK_REGS_H":
                continue
            name, params, body = match.group(1), match.group(3), match.group(4)
            if params is not None:
                self.functions[name] = ([p.strip() for p in params.split(",")], body)
            else:
                self.objects[name] = body

    @staticmethod
    def _clean(text):
        text = re.sub(r"\(unsigned\)", "", text)
        return re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)

    def _expand(self, text, depth=0):
        if depth > 8:
            raise ValueError(f"macro expansion too deep: {text}")
        text = self._clean(text)
        changed = True
        while changed:
            changed = False
            for name, (params, body) in self.functions.items():
                match = re.search(rf"\b{name}\(((?:[^()]|\([^()]*\))*)\)", text)
                if not match:
                    continue
                args = [a.strip() for a in match.group(1).split(",")]
                expanded = self._clean(body)
                for param, arg in zip(params, args):
                    expanded = re.sub(rf"\b{param}\b", f"({arg})", expanded)
                text = text[:match.start()] + f"({expanded})" + text[match.end():]
                changed = True
        for name, body in self.objects.items():
            if re.search(rf"\b{name}\b", text):
                text = re.sub(rf"\b{name}\b", f"({self._expand(body, depth + 1)})", text)
        return text

    def value(self, name, *args):
        if args:
            text = f"{name}({', '.join(str(a) for a in args)})"
        else:
            text = name
        expression = self._expand(text)
        if re.search(r"[A-Za-z_]", re.sub(r"0x[0-9A-Fa-f]+", "", expression)):
            raise KeyError(f"cannot evaluate {text}: {expression}")
        return eval(expression, {"__builtins__": {}})  # noqa: S307, only numbers and operators remain

    def has(self, name):
        return name in self.objects or name in self.functions


# Specification tables

@dataclass
class Register:
    name: str
    address: int
    access: str
    reset: int
    fields: str
    writable: int = 0
    w1c: int = 0


def bit_mask(fields):
    """Bits named in a fields text, skipping fields that are said to read 0."""
    mask = 0
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]([^,\[;]*)", fields):
        if "read 0" in match.group(3) or "reads 0" in match.group(3):
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) is not None else high
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


def typed_mask(fields, access):
    mask = 0
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\][^\[]*?\((\w+)\)", fields):
        if match.group(3) != access:
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) is not None else high
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


def spec_tables(path=SPEC):
    """Rows of every simple table whose header has an Offset or Address column and a Name column."""
    lines = Path(path).read_text().splitlines()
    rows = []
    n = 0
    while n < len(lines) - 2:
        border = lines[n]
        if re.fullmatch(r"=+( +=+)+", border) and re.fullmatch(r"=+( +=+)+", lines[n + 2]):
            spans = [m.span() for m in re.finditer(r"=+", border)]
            header = [lines[n + 1][a:b if k < len(spans) - 1 else None].strip()
                      for k, (a, b) in enumerate(spans)]
            n += 3
            body = []
            while n < len(lines) and not re.fullmatch(r"=+( +=+)+", lines[n]):
                cells = [lines[n][a:(spans[k + 1][0] if k < len(spans) - 1 else None)].strip()
                         for k, (a, _) in enumerate(spans)]
                if any(cells):
                    if cells[0] or not body:
                        body.append(cells)
                    else:
                        body[-1] = [f"{old} {new}".strip() for old, new in zip(body[-1], cells)]
                n += 1
            if ("Offset" in header or "Address" in header) and "Name" in header:
                for cells in body:
                    rows.append(dict(zip(header, cells)))
        n += 1
    return rows


def parse_number(text):
    text = text.replace(",", "").strip()
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def test_build_config(path=SPEC):
    match = re.search(r"and (0x[0-9A-Fa-f]+) in the test build", Path(path).read_text())
    if not match:
        raise ValueError("BUILD_CONFIG test-build value not found in the specification")
    return int(match.group(1), 16)


def register_map(header=None, spec=SPEC):
    """Every register of the test build with its address, access type and reset value."""
    header = header or Header()
    registers = []

    for row in spec_tables(spec):
        name_match = re.match(r"``(\w+)``", row["Name"])
        if not name_match:
            continue
        name = name_match.group(1)
        offset = row.get("Offset", "")
        fields = row.get("Fields", row.get("Counts", ""))

        if offset.startswith("+") and name.startswith("RING_"):
            for ring in range(NUM_RINGS):
                address = header.value(f"BK_{name}", ring)
                if address != 0x400 + 0x20 * ring + parse_number(offset[1:]):
                    raise ValueError(f"{name}: header and specification disagree")
                registers.append(_register(f"{RING_NAMES[ring]}_{name}", address, row, fields))
            continue
        if offset.startswith("+") or not re.fullmatch(r"0x[0-9A-Fa-f]+", offset):
            continue

        address = parse_number(offset)
        if header.has(f"BK_{name}") and header.value(f"BK_{name}") != address:
            raise ValueError(f"{name}: header 0x{header.value(f'BK_{name}'):x}, "
                             f"specification 0x{address:x}")
        if "Type" not in row:
            registers.append(Register(name, address, "RO", 0, fields))
            continue
        registers.append(_register(name, address, row, fields))

    for register in registers:
        if register.name == "BUILD_CONFIG":
            register.reset = test_build_config(spec)
        elif register.name == "IRQ_STATUS":
            register.w1c = header.value("BK_IRQ_STICKY_MASK")
        elif register.name == "IRQ_ENABLE":
            register.writable = header.value("BK_IRQ_ALL_MASK")

    histogram = [r for r in registers if r.name == "HISTOGRAM"]
    for register in histogram:
        registers.remove(register)
        for stream in range(header.value("BK_NUM_STREAMS")):
            for component, part in enumerate("IQ"):
                for bin_index in range(header.value("BK_HIST_BINS")):
                    registers.append(Register(f"HIST_{stream}_{part}_{bin_index}",
                                              header.value("BK_HIST_BIN", stream, component, bin_index),
                                              "RO", 0, "[23:0] count"))

    for word in range(7):
        for prefix, macro in (("CFG_FIRST", "BK_CFG_FIRST"), ("CFG_SECOND", "BK_CFG_SECOND")):
            registers.append(Register(f"{prefix}{word}", header.value(macro, word), "RW", 0, "",
                                      _staging_mask(header, word)))

    table_rows = {re.match(r"``(\w+)``", r["Name"]).group(1): r["Fields"]
                  for r in spec_tables(spec) if "Address" in r and re.match(r"``(\w+)``", r["Name"])}
    for entry in range(header.value("BK_NUM_TAP_ENTRIES")):
        for name in ("TAP_TAPS1", "TAP_TAPS2", "TAP_LENGTH", "TAP_RESET_COUNT"):
            registers.append(Register(f"{name}_{entry}", header.value(f"BK_{name}", entry), "RW",
                                      0, table_rows[name], bit_mask(table_rows[name])))
    for entry in range(header.value("BK_NUM_SEC_ENTRIES")):
        for word in range(4):
            registers.append(Register(f"SEC_CHIPS_{entry}_{word}",
                                      header.value("BK_SEC_CHIPS", entry, word), "RW", 0, "",
                                      0xFFFFFFFF))
        registers.append(Register(f"SEC_LENGTH_{entry}", header.value("BK_SEC_LENGTH", entry), "RW",
                                  0, table_rows["SEC_LENGTH"], bit_mask(table_rows["SEC_LENGTH"])))
    for coef_set in range(header.value("BK_NUM_COEF_SETS")):
        for word in range(header.value("BK_COEF_WORDS")):
            registers.append(Register(f"COEF_{coef_set}_{word}",
                                      header.value("BK_COEF", coef_set, word), "RW", 0, "",
                                      0xFFFFFFFF))
    for index in range(header.value("BK_NUM_THRESHOLDS")):
        registers.append(Register(f"THRESHOLD_{index}", header.value("BK_THRESHOLD", index), "RW",
                                  0, "", 0xFFFFFFFF))
    registers.append(Register("BAND_RATIO", header.value("BK_BAND_RATIO"), "RW", 0, "", 0xFFFFFFFF))
    for pair in range(header.value("BK_NUM_PARTNERS")):
        registers.append(Register(f"PARTNER_{pair}", header.value("BK_PARTNER", pair), "RW", 0,
                                  table_rows["PARTNER"], bit_mask(table_rows["PARTNER"])))

    for bin_index in range(header.value("BK_RESULT_BINS")):
        for name in ("RESULT_BEST", "RESULT_BEST_POWER", "RESULT_SECOND", "RESULT_SECOND_POWER"):
            registers.append(Register(f"{name}_{bin_index}",
                                      header.value(f"BK_{name}", bin_index), "RO", 0, ""))

    addresses = [r.address for r in registers]
    if len(addresses) != len(set(addresses)):
        raise ValueError("two registers share an address")
    return registers


def _register(name, address, row, fields):
    access = row["Type"]
    reset_text = row["Reset"]
    reset = parse_number(reset_text) if re.fullmatch(r"(0x[0-9A-Fa-f]+|[\d,]+)", reset_text) else 0
    register = Register(name, address, access, reset, fields)
    if access == "RW":
        register.writable = bit_mask(fields)
    elif access == "mix":
        register.w1c = typed_mask(fields, "W1C")
    elif access == "W1C":
        register.w1c = bit_mask(fields)
    return register


def _staging_mask(header, word):
    names = {
        0: ("BK_MODE_ROLE_MASK", "BK_MODE_ANTENNA", "BK_MODE_BAND", "BK_MODE_CODE_SRC_GOLD",
            "BK_MODE_CODE_INDEX_MASK", "BK_MODE_CODE_LENGTH_MASK"),
        1: ("BK_LFSR_INIT1_MASK", "BK_LFSR_INIT2_MASK"),
        2: ("BK_TRACK_BOC", "BK_TRACK_SEC_ENABLE", "BK_TRACK_SEC_INDEX_MASK",
            "BK_TRACK_PERIODS_MASK", "BK_TRACK_SPACING_MASK"),
        3: ("BK_LOOP_PULL_IN_MASK", "BK_LOOP_TRACK_MASK"),
    }
    mask = 0
    for name in names.get(word, ()):
        mask |= header.value(name)
    return mask if word in names else 0xFFFFFFFF


def by_name(registers=None):
    return {r.name: r for r in (registers or register_map())}


# Writes that a register refuses by its own rule

EPOCH_PERIOD_MIN = 1024
ROLE_SINGLE, ROLE_MASTER, ROLE_SLAVE = 1, 2, 3


@dataclass
class WriteOutcome:
    accepted: bool
    stored: int | None
    reason: int = 0


def ring_read_index_write(value, ring_size):
    """RING_READ_INDEX keeps [15:0]; a field at or above RING_SIZE is refused."""
    field = value & 0xFFFF
    return WriteOutcome(True, field) if field < ring_size else WriteOutcome(False, None)


def slot_status_index_write(value, slots):
    """SLOT_STATUS_INDEX keeps [6:0]; a slot of SLOTS or more is refused."""
    field = value & 0x7F
    return WriteOutcome(True, field) if field < slots else WriteOutcome(False, None)


def epoch_period_write(value):
    field = value & 0xFFFFFFFF
    return WriteOutcome(True, field) if field >= EPOCH_PERIOD_MIN else WriteOutcome(False, None)


def commit_write(value, slots, first_role, second_role=0, first_in_range=True):
    """A COMMIT word against the staged roles: the lowest refusal reason, or an accepted commit.
    COMMIT is write-only, so nothing is stored."""
    slot = value & 0x7F
    pair = bool(value >> 8 & 1)
    reasons = []
    if slot >= slots or (pair and slot + 1 >= slots):
        reasons.append(1)
    if pair and slot & 1:
        reasons.append(2)
    if pair and (first_role != ROLE_MASTER or second_role != ROLE_SLAVE):
        reasons.append(3)
    if not pair and first_role in (ROLE_MASTER, ROLE_SLAVE):
        reasons.append(4)
    if first_role in (ROLE_SINGLE, ROLE_MASTER) and not first_in_range:
        reasons.append(5)
    return WriteOutcome(not reasons, None, min(reasons) if reasons else 0)
