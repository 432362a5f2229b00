"""The software register header against the register map chapter, without a simulator."""

import functools
import re
import shutil
import subprocess
from dataclasses import dataclass, field
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
CHAPTER = REPO / "doc" / "registers.rst"
INTERFACE = REPO / "doc" / "interface.rst"
HEADER = REPO / "sw" / "include" / "tcl_rc_regs.h"

WORD_MASK = 0xFFFF_FFFF
NAME = r"[A-Z][A-Z0-9_]*"
HEX = r"0x[0-9A-F_]+"

# Sections that hold registers: header prefix of the block's base, whether each port has one,
# and whether the header gives addresses rather than offsets from the base
BLOCKS = {
    "Global block": (None, False, True),
    "Port block": ("PORT", True, False),
    "Port error and containment block": ("ERR", True, False),
    "Peer-to-peer block": ("PEER", False, True),
}

COUNTER_PREFIXES = {"event counters": "CNT", "traffic counters": "STAT"}

# Header names that differ from register, field and value, and defines shared by registers
HEADER_NAMES = {
    "ID_RESET": "ID_VALUE",
    "PRESCALER_CYCLES_MASK": "PRESCALER_MASK",
    "CONTAIN_STATUS_STATE_MASK": "CONTAIN_STATE_MASK",
    "CONTAIN_STATUS_STATE_RUNNING": "CONTAIN_RUNNING",
    "CONTAIN_STATUS_STATE_FLUSHING": "CONTAIN_FLUSHING",
    "CONTAIN_STATUS_STATE_CONTAINED": "CONTAIN_CONTAINED",
    "DMA_BASE_LO_MASK": "WINDOW_LO_MASK",
    "DMA_LIMIT_LO_MASK": "WINDOW_LO_MASK",
    "MSI_BASE_LO_MASK": "WINDOW_LO_MASK",
    "MSI_LIMIT_LO_MASK": "WINDOW_LO_MASK",
    "WIN0_BASE_LO_MASK": "WIN_LO_MASK",
    "WIN0_LIMIT_LO_MASK": "WIN_LO_MASK",
    "WIN1_BASE_LO_MASK": "WIN_LO_MASK",
    "WIN1_LIMIT_LO_MASK": "WIN_LO_MASK",
    "WIN0_LIMIT_LO_RESET": "WIN_LIMIT_LO_RESET",
    "WIN1_LIMIT_LO_RESET": "WIN_LIMIT_LO_RESET",
}

# Interrupt record fields, named by how the chapters describe them
RECORD_FIELDS = {
    "Error kind": "KIND",
    "The kind's two ``ERR_SEVERITY`` bits": "SEVERITY",
    "1 for a containment record": "CONTAIN",
    "``STATE`` when the record left": "STATE",
}
INTX_FIELDS = {"the pin": "PIN", "its new level": "LEVEL"}

SEVERITY_CODES = {"correctable": 0, "non-fatal": 1, "fatal": 2}


class ParseError(AssertionError):
    pass


def number(text):
    return int(text.replace("_", ""), 0)


def bit_mask(low, high):
    return ((1 << (high + 1)) - 1) & ~((1 << low) - 1)


# List tables

@dataclass
class Table:
    section: str
    title: str
    line: int
    rows: list

    @property
    def header(self):
        return tuple(self.rows[0])

    @property
    def body(self):
        return self.rows[1:]

    def where(self, position):
        return f"line {self.line} row {position}"


def list_tables(path):
    """Every list-table of a chapter, with the heading it sits under."""
    lines = path.read_text().splitlines()
    tables = []
    section = ""
    index = 0
    while index < len(lines):
        line = lines[index]
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and not line.startswith(" ") and re.fullmatch(r"([=\-~^])\1+", underline):
            section = line.strip()
        if not line.startswith(".. list-table::"):
            index += 1
            continue

        start = index + 1
        title = line[len(".. list-table::"):].strip()
        options = {}
        index += 1
        while index < len(lines) and lines[index].startswith("   :"):
            match = re.fullmatch(r"   :([a-z-]+):(.*)", lines[index])
            if not match:
                raise ParseError(f"{path.name}:{index + 1}: bad table option {lines[index]!r}")
            options[match.group(1)] = match.group(2).strip()
            index += 1
        if options.get("header-rows") != "1":
            raise ParseError(f"{path.name}:{start}: table without one header row")

        # Rows, cells and continuation lines
        rows = []
        while index < len(lines):
            text = lines[index]
            if not text.strip():
                index += 1
                continue
            if not text.startswith("   "):
                break
            row = re.fullmatch(r"   \* -(?: (.*))?", text)
            cell = re.fullmatch(r"     -(?: (.*))?", text)
            more = re.fullmatch(r"       (\S.*)", text)
            if row:
                rows.append([(row.group(1) or "").strip()])
            elif cell and rows:
                rows[-1].append((cell.group(1) or "").strip())
            elif more and rows and rows[-1][-1]:
                rows[-1][-1] = f"{rows[-1][-1]} {more.group(1).strip()}"
            else:
                raise ParseError(f"{path.name}:{index + 1}: cannot parse table line {text!r}")
            index += 1

        if not rows:
            raise ParseError(f"{path.name}:{start}: empty table")
        if any(len(row) != len(rows[0]) for row in rows):
            raise ParseError(f"{path.name}:{start}: rows differ in their number of cells")
        widths = options.get("widths")
        if widths and len(widths.split()) != len(rows[0]):
            raise ParseError(f"{path.name}:{start}: widths do not match the columns")
        tables.append(Table(section, title, start, rows))
    return tables


def section_text(path, section):
    """The prose of a section up to its first table."""
    match = re.search(rf"^{re.escape(section)}\n-+\n(.*?)(?=^\.\. list-table::)",
                      path.read_text(), re.MULTILINE | re.DOTALL)
    if not match:
        raise ParseError(f"{path.name}: no prose found for section {section!r}")
    return match.group(1)


# Register chapter

@dataclass
class Field:
    name: str
    low: int
    high: int
    access: str
    reset: object
    text: str

    @property
    def mask(self):
        return bit_mask(self.low, self.high)


@dataclass
class Register:
    block: str
    name: str
    offset: int
    index: str = None
    count: int = 1
    fields: list = field(default_factory=list)
    fixed_mask: int = 0
    fixed_value: int = 0


@dataclass
class Chapter:
    registers: list
    counters: dict
    kinds: list
    records: dict
    bases: dict
    max_ports: int


def match_one(patterns, text, what, where):
    for pattern, make in patterns:
        match = re.fullmatch(pattern, text)
        if match:
            return make(match)
    raise ParseError(f"registers.rst {where}: cannot parse {what} {text!r}")


def parse_offset(text, where):
    return match_one((
        (rf"({HEX})", lambda m: ("single", number(m.group(1)))),
        (rf"({HEX}) to ({HEX})", lambda m: ("range", number(m.group(1)), number(m.group(2)))),
        (rf"({HEX}) \+ 4(?: \* )?([a-z])", lambda m: ("array", number(m.group(1)), m.group(2))),
    ), text, "offset", where)


def parse_register_name(text, where):
    return match_one((
        (rf"``({NAME})``", lambda m: ("single", m.group(1))),
        (rf"``({NAME})`` to ``({NAME})``", lambda m: ("range", m.group(1), m.group(2))),
        (rf"``({NAME})\[([a-z])\]``", lambda m: ("array", m.group(1), m.group(2))),
        (rf"``({NAME})`` of (?:source|egress) port ``([a-z])``",
         lambda m: ("array", m.group(1), m.group(2))),
        (r"(event counters|traffic counters)", lambda m: ("counters", m.group(1))),
    ), text, "register", where)


def parse_reset(text, where):
    """A constant, None where it is not one, or a rule that the header gives as a macro."""
    return match_one((
        (rf"{HEX}|\d+", lambda m: number(m.group(0))),
        (r"build|input|all cells", lambda m: None),
        (r"``p << (\d+)``", lambda m: ("port_shift", int(m.group(1)))),
        (r"1 in every field", lambda m: ("every_field", 1)),
    ), text, "reset", where)


def parse_field(bits, access, reset, text, where, name=None):
    """A field, its high bit None where the width follows the build."""
    if re.fullmatch(r"(?:4 \* )?``PORTS``-1:0", bits):
        low, high = 0, None
    else:
        high, low = match_one((
            (r"(\d+):(\d+)", lambda m: (int(m.group(1)), int(m.group(2)))),
            (r"(\d+)", lambda m: (int(m.group(1)), int(m.group(1)))),
        ), bits, "bits", where)
        if not low <= high <= 31:
            raise ParseError(f"registers.rst {where}: bits {bits!r} outside a word")
    if name is None and text.startswith("``"):
        name = re.match(rf"``({NAME})``", text)
        if not name:
            raise ParseError(f"registers.rst {where}: cannot parse field name in {text!r}")
        name = name.group(1)
    return Field(name, low, high, access, parse_reset(reset, where), text)


def apply_fixed(register, text, where):
    """Bits that the field text says read as a fixed value."""
    for match in re.finditer(r"\b[Bb]its (\d+):(\d+) read as (zero|0x[0-9A-F]+)", text):
        mask = bit_mask(int(match.group(2)), int(match.group(1)))
        value = 0 if match.group(3) == "zero" else number(match.group(3)) << int(match.group(2))
        if value & ~mask:
            raise ParseError(f"registers.rst {where}: fixed value wider than its bits")
        register.fixed_mask |= mask
        register.fixed_value = (register.fixed_value & ~mask) | value


def common_prefix(names):
    prefix = names[0]
    for name in names[1:]:
        while not name.startswith(prefix):
            prefix = prefix[:-1]
    return prefix[:prefix.rfind("_") + 1]


def numbered_array(block, first, count, names, row, where):
    """A span such as ERR_HEADER0 to ERR_HEADER3, which the header gives as one macro."""
    ends = [re.fullmatch(rf"({NAME}?)(\d+)", name) for name in names]
    if not all(ends) or ends[0].group(1) != ends[1].group(1) or int(ends[0].group(2)) != 0 \
            or int(ends[1].group(2)) != count - 1:
        return None
    _, _, bits, access, reset, text = row
    register = Register(block, ends[0].group(1), first, index="n", count=count)
    register.fields.append(parse_field(bits, access, reset, text, where))
    apply_fixed(register, text, where)
    return [register]


def laid_out_span(block, registers, first, count, names, row, where):
    """A span laid out as the registers just before it, such as window 1 after window 0."""
    _, _, bits, access, reset, text = row
    if "laid out as" not in text or bits:
        raise ParseError(f"registers.rst {where}: a span must be numbered or laid out as others")
    source = [register for register in registers if register.block == block][-count:]
    offsets = [register.offset for register in source]
    if len(source) != count or offsets != list(range(offsets[0], offsets[0] + 4 * count, 4)):
        raise ParseError(f"registers.rst {where}: no {count} registers in a row before the span")
    old = common_prefix([register.name for register in source])
    new = common_prefix(list(names))
    if not old or not new:
        raise ParseError(f"registers.rst {where}: span names share no prefix")

    copies = []
    for step, original in enumerate(source):
        copy = Register(block, new + original.name[len(old):], first + 4 * step,
                        fixed_mask=original.fixed_mask, fixed_value=original.fixed_value)
        for item in original.fields:
            copy.fields.append(Field(item.name, item.low, item.high, access,
                                     parse_reset(reset, where) if reset else item.reset,
                                     item.text))
        copies.append(copy)
    if (copies[0].name, copies[-1].name) != tuple(names):
        raise ParseError(f"registers.rst {where}: {names} do not follow the layout of {old}")

    # Fixed bits named per register in the span's own text
    for match in re.finditer(rf"``({NAME})`` (bits \d+:\d+ read as (?:zero|0x[0-9A-F]+))", text):
        target = [copy for copy in copies if copy.name == match.group(1)]
        if not target:
            raise ParseError(f"registers.rst {where}: {match.group(1)} is not in the span")
        apply_fixed(target[0], match.group(2), where)
    return copies


def parse_register_table(table, access_types, registers, counter_spans):
    block = table.section
    if block not in BLOCKS:
        raise ParseError(f"registers.rst line {table.line}: registers in section {block!r}")
    current = None
    for position, row in enumerate(table.body, 1):
        where = table.where(position)
        offset_text, name_text, bits, access, reset, text = row
        if access not in access_types:
            raise ParseError(f"registers.rst {where}: unknown access type {access!r}")

        # Further field of the register above
        if not offset_text and not name_text:
            if current is None:
                raise ParseError(f"registers.rst {where}: field row without a register")
            current.fields.append(parse_field(bits, access, reset, text, where))
            apply_fixed(current, text, where)
            continue
        if not offset_text or not name_text:
            raise ParseError(f"registers.rst {where}: offset or register left out")

        offset = parse_offset(offset_text, where)
        name = parse_register_name(name_text, where)
        current = None
        if name[0] == "counters":
            if offset[0] != "range" or (bits, access, reset) != ("31:0", "RC", "0"):
                raise ParseError(f"registers.rst {where}: counter span must be 31:0, RC, 0")
            counter_spans.append((name[1], offset[1], offset[2], where))
            continue
        if name[0] == "range":
            first, last = offset[1:] if offset[0] == "range" else (None, None)
            if first is None or (last - first) % 4 or last <= first:
                raise ParseError(f"registers.rst {where}: a span of names needs one of offsets")
            count = (last - first) // 4 + 1
            registers.extend(numbered_array(block, first, count, name[1:], row, where)
                             or laid_out_span(block, registers, first, count, name[1:], row,
                                              where))
            continue
        if offset[0] == "range" or (offset[0] == "array") != (name[0] == "array") \
                or (offset[0] == "array" and offset[2] != name[2]):
            raise ParseError(f"registers.rst {where}: {offset_text!r} does not fit {name_text!r}")

        current = Register(block, name[1], offset[1])
        if offset[0] == "array":
            current.index = offset[2]
        current.fields.append(parse_field(bits, access, reset, text, where))
        apply_fixed(current, text, where)
        registers.append(current)


def parse_counter_table(table):
    counters = []
    for position, (offset, name, counts) in enumerate(table.body, 1):
        if not re.fullmatch(HEX, offset) or not re.fullmatch(f"``{NAME}``", name) or not counts:
            raise ParseError(f"registers.rst {table.where(position)}: bad counter row")
        counters.append((number(offset), name.strip("`")))
    return counters


def parse_kind_table(table):
    kinds = []
    for position, (kind, name, severity, occurrence) in enumerate(table.body, 1):
        if kind != str(len(kinds)) or not re.fullmatch(f"``{NAME}``", name) \
                or severity not in SEVERITY_CODES or not occurrence:
            raise ParseError(f"registers.rst {table.where(position)}: bad error kind row")
        kinds.append((name.strip("`"), severity))
    return kinds


def parse_unit_table(table, kinds):
    for position, (order, unit, unit_kinds, logged) in enumerate(table.body, 1):
        numbers = r"\d+(?:, \d+)*"
        if not re.fullmatch(numbers, order) or not re.fullmatch(numbers, unit_kinds) \
                or not unit or not logged \
                or any(int(kind) >= len(kinds) for kind in unit_kinds.split(", ")):
            raise ParseError(f"registers.rst {table.where(position)}: bad unit row")


def parse_record_table(table):
    fields = []
    for position, (bits, meaning) in enumerate(table.body, 1):
        names = [name for start, name in RECORD_FIELDS.items() if meaning.startswith(start)]
        if len(names) != 1:
            raise ParseError(f"registers.rst {table.where(position)}: unknown field {meaning!r}")
        fields.append(parse_field(bits, "RO", "input", meaning, table.where(position), names[0]))
    return fields


@functools.lru_cache(maxsize=None)
def chapter():
    """Every register, field, counter, error kind and record field of the register chapter."""
    access_types = set()
    registers, counter_spans, counter_tables, kinds, unit_tables, records = [], [], [], [], [], {}
    for table in list_tables(CHAPTER):
        header = table.header
        if header == ("Type", "Meaning"):
            for access, meaning in table.body:
                if not re.fullmatch(r"[A-Z0-9]+", access) or not meaning:
                    raise ParseError(f"registers.rst line {table.line}: bad type {access!r}")
                access_types.add(access)
        elif header == ("Offset", "Register", "Bits", "Type", "Reset", "Field"):
            parse_register_table(table, access_types, registers, counter_spans)
        elif header == ("Offset", "Counter", "Counts"):
            counter_tables.append(parse_counter_table(table))
        elif header == ("Kind", "Name", "Severity at reset", "Occurrence"):
            kinds = parse_kind_table(table)
        elif header == ("Order", "Unit", "Kinds", "Header logged"):
            unit_tables.append(table)
        elif header == ("Bits", "Meaning"):
            match = re.fullmatch(rf"Data of an? ``({NAME})`` record", table.title)
            if not match:
                raise ParseError(f"registers.rst line {table.line}: table {table.title!r}")
            records[match.group(1)] = parse_record_table(table)
        else:
            raise ParseError(f"registers.rst line {table.line}: table of unknown layout {header}")
    if not access_types or not registers or not kinds or not records:
        raise ParseError("registers.rst: access types, registers, kinds or records missing")
    for table in unit_tables:
        parse_unit_table(table, kinds)

    # Counter tables fill the spans of the port block
    counters = {}
    for label, first, last, where in counter_spans:
        matches = [table for table in counter_tables if table[0][0] == first]
        if len(matches) != 1 or [offset for offset, _ in matches[0]] != \
                list(range(first, last + 4, 4)):
            raise ParseError(f"registers.rst {where}: no counter table fills {first:#x} to "
                             f"{last:#x}")
        counters[COUNTER_PREFIXES[label]] = matches[0]
        counter_tables.remove(matches[0])
    if counter_tables:
        raise ParseError("registers.rst: counter table outside every counter span")

    # Block bases
    bases = {}
    for block, (prefix, per_port, _) in BLOCKS.items():
        if prefix is None:
            continue
        pattern = rf"``({HEX}) \+ ({HEX}) \* p``" if per_port else rf"``({HEX})``"
        match = re.search(pattern, section_text(CHAPTER, block))
        if not match:
            raise ParseError(f"registers.rst: section {block!r} does not give its base")
        bases[block] = tuple(number(value) for value in match.groups())

    # Array sizes follow their index
    ports = [item.text for register in registers if register.name == "BUILD0"
             for item in register.fields if item.name == "PORTS"]
    port_range = re.search(r"\((\d+) to (\d+)\)", ports[0]) if ports else None
    if not port_range:
        raise ParseError("registers.rst: BUILD0 does not give the range of PORTS")
    max_ports = int(port_range.group(2))
    for register in registers:
        if register.index in ("s", "e"):
            register.count = max_ports
        elif register.index == "k":
            register.count = len(kinds)
        elif register.index not in (None, "n"):
            raise ParseError(f"registers.rst: {register.name} has an unknown index")

    # Offsets and fields that collide
    for block in BLOCKS:
        words = [register.offset + 4 * index for register in registers
                 if register.block == block for index in range(register.count)]
        if len(set(words)) != len(words) or any(word % 4 for word in words):
            raise ParseError(f"registers.rst: {block} has shared or unaligned offsets")
    for register in registers:
        names = [item.name for item in register.fields if item.name]
        masks = [item.mask for item in register.fields if item.high is not None]
        if len(set(names)) != len(names) or sum(masks) != functools.reduce(int.__or__, masks, 0):
            raise ParseError(f"registers.rst: {register.name} fields collide")

    return Chapter(registers, counters, kinds, records, bases, max_ports)


@functools.lru_cache(maxsize=None)
def intx_fields():
    """The pin and level of an INTx record, which the interface chapter gives."""
    tables = [table for table in list_tables(INTERFACE) if table.title == "Record fields by kind"]
    if len(tables) != 1 or tables[0].header != ("Kind", "Fields"):
        raise ParseError("interface.rst: no table 'Record fields by kind'")
    rows = [row for row in tables[0].body if row[0] == "``IRQ_INTX``"]
    found = re.findall(r"``data\[(\d+)(?::(\d+))?\]`` (the pin|its new level)",
                       rows[0][1] if len(rows) == 1 else "")
    if len(found) != len(INTX_FIELDS):
        raise ParseError("interface.rst: cannot parse the IRQ_INTX row of its record fields")
    return [Field(INTX_FIELDS[meaning], int(low or high), int(high), "RO", None, meaning)
            for high, low, meaning in found]


# Header

@dataclass
class Define:
    name: str
    params: tuple
    text: str
    value: object
    line: int


TOKEN = re.compile(r"\s*(?:(0x[0-9A-Fa-f]+|\d+)u?|(TCL_RC_\w+|[a-z]\w*)|(<<|[-+*%(),]))")


def translate(expression, params, where):
    """A constant expression of the header in Python, refusing anything else."""
    out = []
    position = 0
    while expression[position:].strip():
        match = TOKEN.match(expression, position)
        if not match:
            raise ParseError(f"{where}: cannot parse {expression[position:]!r}")
        literal, name, operator = match.groups()
        if name and not name.startswith("TCL_RC_") and name not in params:
            raise ParseError(f"{where}: unknown name {name!r}")
        out.append(str(int(literal, 0)) if literal else name or operator)
        position = match.end()
    return " ".join(out)


@functools.lru_cache(maxsize=None)
def header(path=HEADER):
    """Every define of the header, with its value or, for a macro with parameters, a function."""
    lines = path.read_text().splitlines()
    if len(lines) < 5 or not re.fullmatch(r"/\* [^*]* \*/", lines[0]) \
            or lines[1:4] != ["", "#ifndef TCL_RC_REGS_H", "#define TCL_RC_REGS_H"] \
            or lines[-1] != "#endif":
        raise ParseError(f"{path.name}: title comment, include guard or #endif missing")
    namespace = {}
    defines = {}
    for line_number, line in enumerate(lines[4:-1], 5):
        where = f"{path.name}:{line_number}"
        if not line.strip() or re.fullmatch(r"/\* [^*]* \*/", line):
            continue
        match = re.fullmatch(r"#define (TCL_RC_\w+)(?:\(([a-z]\w*(?:, [a-z]\w*)*)\))? +(\S.*)",
                             line)
        if not match:
            raise ParseError(f"{where}: cannot parse {line!r}")
        name, params, expression = match.groups()
        params = tuple(params.split(", ")) if params else None
        if name in namespace:
            raise ParseError(f"{where}: {name} defined twice")
        python = translate(expression, params or (), where)
        try:
            value = eval(f"lambda {', '.join(params)}: {python}" if params else python, namespace)
        except (NameError, SyntaxError) as error:
            raise ParseError(f"{where}: cannot evaluate {expression!r}: {error}") from error
        namespace[name] = value
        defines[name[len("TCL_RC_"):]] = Define(name, params, expression, value, line_number)
    return defines


# Comparison

class Expectations:
    """What the chapter asks of the header, and which defines that accounts for."""

    def __init__(self, path=HEADER):
        self.defines = header(path)
        self.used = set()
        self.errors = []
        self.agreed = []

    def want(self, name, value, source, args=None, required=True):
        name = HEADER_NAMES.get(name, name)
        define = self.defines.get(name)
        if define is None:
            if required:
                self.errors.append(f"TCL_RC_{name} missing ({source})")
            return
        self.used.add(name)
        if (define.params is None) != (args is None):
            kind = "a plain constant" if args is None else "a macro with parameters"
            self.errors.append(f"TCL_RC_{name} should be {kind} ({source})")
            return
        call = f"TCL_RC_{name}" + (f"({', '.join(map(str, args))})" if args is not None else "")
        got = define.value(*args) if args is not None else define.value
        if got != value:
            self.errors.append(f"{call} is {got:#x}, the chapter gives {value:#x} ({source})")
        else:
            self.agreed.append((call, value))

    def fields(self, prefix, fields, source):
        """Bit, or shift and mask, of every named field, and the mask of an unnamed one."""
        for item in fields:
            if item.high is None:
                continue
            where = f"{source}, bits {item.high}:{item.low}"
            if item.name is None:
                if item.mask != WORD_MASK:
                    self.want(f"{prefix}_MASK", item.mask, where)
                continue
            if item.low == item.high:
                self.want(f"{prefix}_{item.name}", item.mask, where)
            else:
                self.want(f"{prefix}_{item.name}_MASK", item.mask, where)
                self.want(f"{prefix}_{item.name}_SHIFT", item.low, where, required=item.low != 0)
            values = re.fullmatch(rf"``{item.name}``: (\d+ [a-z]+(?:, \d+ [a-z]+)*)", item.text)
            for code, label in re.findall(r"(\d+) ([a-z]+)", values.group(1) if values else ""):
                self.want(f"{prefix}_{item.name}_{label.upper()}", int(code), where)


def check_register(expect, chapter_, register):
    prefix, per_port, absolute = BLOCKS[register.block]
    base = chapter_.bases[register.block][0] if absolute and prefix else 0
    source = f"{register.block}, {register.name}"
    kinds = len(chapter_.kinds)

    # Offset
    if register.index is None:
        expect.want(register.name, base + register.offset, source)
    for index in range(register.count if register.index else 0):
        expect.want(register.name, base + register.offset + 4 * index, source, args=(index,))

    # Fields, with the layouts that the chapter gives in words
    plain = []
    for item in register.fields:
        severity = re.match(r"Two bits (?:per kind for kinds (\d+) to (\d+)|for kind (\d+))",
                            item.text)
        if item.text.startswith("One bit per kind"):
            expect.want("KINDS_MASK", item.mask, source)
            if item.mask != (1 << kinds) - 1:
                expect.errors.append(f"chapter: {source} does not hold {kinds} kinds")
        elif severity:
            first = int(severity.group(1) or severity.group(3))
            last = int(severity.group(2) or severity.group(3))
            name = register.name.rstrip("0123456789")
            if item.high - item.low != 2 * (last - first) + 1:
                expect.errors.append(f"chapter: {source} does not hold kinds {first} to {last}")
            for kind in range(first, last + 1):
                shift = item.low + 2 * (kind - first)
                expect.want(f"{name}_SHIFT", shift, source, args=(kind,))
                expect.want(f"{name}_MASK", 3 << shift, source, args=(kind,))
            codes = re.search(r"\((\d+) correctable, (\d+) non-fatal, (\d+) and \d+ fatal\)",
                              item.text)
            for label, code in zip(("CORRECTABLE", "NONFATAL", "FATAL"),
                                   codes.groups() if codes else ()):
                expect.want(f"{name}_{label}", int(code), source)
        elif re.match(r"Bits ``4 \* ([a-z]) \+ 3`` to ``4 \* \1``", item.text):
            for index in range(chapter_.max_ports):
                expect.want(f"{register.name}_SHIFT", 4 * index, source, args=(index,))
                expect.want(f"{register.name}_MASK", 0xF << (4 * index), source, args=(index,))
        else:
            plain.append(item)
    expect.fields(register.name, plain, source)

    # Reset value
    resets = [item.reset for item in register.fields]
    if any(isinstance(reset, tuple) for reset in resets):
        if len(resets) != 1:
            raise ParseError(f"registers.rst: {register.name} mixes a reset rule with fields")
        rule, amount = resets[0]
        if rule == "port_shift":
            for port in range(chapter_.max_ports):
                expect.want(f"{register.name}_RESET", port << amount, source, args=(port,))
        else:
            expect.want(f"{register.name}_FIELD_RESET", amount, source)
    elif None not in resets:
        word = register.fixed_value
        for item in register.fields:
            if item.high is not None:
                if item.reset >> (item.high - item.low + 1):
                    expect.errors.append(f"chapter: {source} reset is wider than its field")
                word |= (item.reset << item.low) & item.mask
        expect.want(f"{register.name}_RESET", word, source, required=word != 0)


def check_others(expect, chapter_):
    # Block bases
    for block, (prefix, per_port, _) in BLOCKS.items():
        if prefix is None:
            continue
        base = chapter_.bases[block]
        expect.want(f"{prefix}_BASE", base[0], block)
        if per_port:
            expect.want(f"{prefix}_STRIDE", base[1], block)
            for port in range(chapter_.max_ports):
                for offset in (0x00, 0x04, 0xFC):
                    expect.want(prefix, base[0] + base[1] * port + offset, block,
                                args=(port, offset))

    # Counters
    for prefix, counters in chapter_.counters.items():
        for offset, name in counters:
            expect.want(f"{prefix}_{name}", offset, f"Port block, counter {name}")

    # Error kinds, and the severity register resets against the kind table
    severity = 0
    for kind, (name, level) in enumerate(chapter_.kinds):
        expect.want(f"KIND_{name}", kind, f"error kind {name}")
        severity |= SEVERITY_CODES[level] << (2 * kind)
    expect.want("KINDS", len(chapter_.kinds), "error kinds")
    expect.want("KINDS_MASK", (1 << len(chapter_.kinds)) - 1, "error kinds")
    for register in chapter_.registers:
        match = re.fullmatch(r"ERR_SEVERITY(\d+)", register.name)
        word = (severity >> (32 * int(match.group(1)))) & WORD_MASK if match else None
        if match and register.fields[0].reset != word:
            expect.errors.append(f"chapter: {register.name} reset is not {word:#x}, which the "
                                 f"severities of the kind table give")

    # Interrupt record data
    for record, fields in chapter_.records.items():
        expect.fields(record, fields, f"{record} record data")
    expect.fields("IRQ_INTX", intx_fields(), "IRQ_INTX record data, interface chapter")


def compare(path=HEADER):
    expect = Expectations(path)
    parsed = chapter()
    for register in parsed.registers:
        check_register(expect, parsed, register)
    check_others(expect, parsed)
    return expect


def test_register_chapter_parses():
    """Every table of the chapter parses, in every block it describes."""
    parsed = chapter()
    assert {register.block for register in parsed.registers} == set(BLOCKS)
    assert set(parsed.counters) == set(COUNTER_PREFIXES.values())
    assert parsed.kinds and parsed.records and parsed.max_ports > 0


def test_register_header_matches_chapter():
    """Each register, field, counter, kind and record field has its define, of equal value."""
    errors = compare().errors
    assert not errors, "header and register chapter disagree:\n" + "\n".join(errors)


def test_register_header_defines_nothing_else():
    """Every define of the header stands for something the chapters give."""
    expect = compare()
    extra = [f"{define.name} (line {define.line})" for name, define in expect.defines.items()
             if name not in expect.used]
    assert not extra, "defines the chapters do not give:\n" + "\n".join(extra)


def test_register_header_compiles_to_chapter_values(tmp_path):
    """The C compiler, not only the parser above, reads the chapter's values from the header."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to check the header with"
    agreed = compare().agreed
    assert len(agreed) > 100
    checks = [f"_Static_assert({call} == {value:#x}u, \"{call}\");" for call, value in agreed]
    source = tmp_path / "header_values.c"
    source.write_text(f'#include "{HEADER.name}"\n' + "\n".join(checks) + "\n")
    result = subprocess.run([compiler, "-std=c11", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                             "-I", str(HEADER.parent), str(source)],
                            capture_output=True, text=True, check=False)
    assert result.returncode == 0, result.stderr


@pytest.mark.parametrize("plant", ["offset", "mask", "reset", "extra"])
def test_register_header_check_catches(plant, tmp_path):
    """A scratch header with one wrong value or one stray define fails the comparison."""
    plants = {
        "offset": (r"(TCL_RC_ERR_IRQ_ENABLE +)0x24u", r"\g<1>0x28u"),
        "mask": (r"(TCL_RC_CELLS_FREE_MASK +)0x00001FFFu", r"\g<1>0x00000FFFu"),
        "reset": (r"(TCL_RC_ERR_SEVERITY0_RESET +)0x46695555u", r"\g<1>0x46695556u"),
        "extra": (r"\n#endif", r"\n#define TCL_RC_SPARE 0x7Cu\n#endif"),
    }
    text, count = re.subn(*plants[plant], HEADER.read_text())
    assert count == 1, "the planted change no longer applies to the header"
    scratch = tmp_path / HEADER.name
    scratch.write_text(text)
    # Only what the plant adds counts, so a fault of the real header does not show here too
    before, after = compare(), compare(scratch)
    errors = [error for error in after.errors if error not in before.errors]
    extra = (set(after.defines) - after.used) - (set(before.defines) - before.used)
    if plant == "extra":
        assert (errors, extra) == ([], {"SPARE"})
    else:
        assert len(errors) == 1 and not extra, (errors, extra)
