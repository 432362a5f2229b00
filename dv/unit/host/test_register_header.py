"""The software register header against the register map chapter, without a simulator."""

import functools
import re
from dataclasses import dataclass, field
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
CHAPTER = REPO / "doc" / "registers.rst"
INTERFACE = REPO / "doc" / "interface.rst"
HEADER = REPO / "sw" / "include" / "tcl_rc_regs.h"

WORD_MASK = 0xFFFF_FFFF

# Blocks of the map: header prefix of the base, whether each port has one, and whether the
# header gives register addresses (else offsets from the block's base)
BLOCKS = {
    "Global block": (None, False, True),
    "Port block": ("PORT", True, False),
    "Port error and containment block": ("ERR", True, False),
    "Peer-to-peer block": ("PEER", False, True),
}

COUNTER_PREFIXES = {"event counters": "CNT", "traffic counters": "STAT"}

# Header names that differ from the register, field and value names of the chapter, and masks
# and resets that one define gives for several registers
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

# Rows of the interrupt record data tables, by how their meaning starts
RECORD_FIELDS = {
    "Error kind": "KIND",
    "The kind's two ``ERR_SEVERITY`` bits": "SEVERITY",
    "1 for a containment record": "CONTAIN",
    "``STATE`` when the record left": "STATE",
}
INTX_FIELDS = {"the pin": "PIN", "its new level": "LEVEL"}

SEVERITY_CODES = {"correctable": 0, "non-fatal": 1, "fatal": 2}

NAME = r"[A-Z][A-Z0-9_]*"
HEX = r"0x[0-9A-F_]+"


class ParseError(AssertionError):
    pass


def number(text):
    return int(text.replace("_", ""), 0)


# Lists of the reStructuredText chapters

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
            elif more and rows:
                rows[-1][-1] = f"{rows[-1][-1]} {more.group(1).strip()}".strip()
            else:
                raise ParseError(f"{path.name}:{index + 1}: cannot parse table line {text!r}")
            index += 1

        if not rows:
            raise ParseError(f"{path.name}:{start}: empty table")
        for position, row in enumerate(rows):
            if len(row) != len(rows[0]):
                raise ParseError(f"{path.name}:{start}: row {position} has {len(row)} cells, "
                                 f"the header {len(rows[0])}")
        widths = options.get("widths")
        if widths and len(widths.split()) != len(rows[0]):
            raise ParseError(f"{path.name}:{start}: widths do not match the columns")
        tables.append(Table(section, title, start, rows))
    return tables


def section_text(path, section):
    """The prose of a section up to its first table."""
    text = path.read_text()
    match = re.search(rf"^{re.escape(section)}\n-+\n(.*?)(?=^\.\. list-table::)", text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise ParseError(f"{path.name}: no prose found for section {section!r}")
    return match.group(1)


# The register chapter

@dataclass
class Field:
    name: str
    low: int
    high: int
    access: str
    reset: object
    text: str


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
    reset_note: str = None


@dataclass
class Chapter:
    registers: list
    counters: dict
    kinds: list
    records: dict
    bases: dict
    max_ports: int


def parse_offset(text, where):
    patterns = (
        (rf"({HEX})", lambda m: ("single", number(m.group(1)))),
        (rf"({HEX}) to ({HEX})", lambda m: ("range", number(m.group(1)), number(m.group(2)))),
        (rf"({HEX}) \+ 4 \* ([a-z])", lambda m: ("array", number(m.group(1)), m.group(2))),
        (rf"({HEX}) \+ 4([a-z])", lambda m: ("array", number(m.group(1)), m.group(2))),
    )
    for pattern, make in patterns:
        match = re.fullmatch(pattern, text)
        if match:
            return make(match)
    raise ParseError(f"{where}: cannot parse offset {text!r}")


def parse_register_name(text, where):
    patterns = (
        (rf"``({NAME})``", lambda m: ("single", m.group(1))),
        (rf"``({NAME})`` to ``({NAME})``", lambda m: ("range", m.group(1), m.group(2))),
        (rf"``({NAME})\[([a-z])\]``", lambda m: ("array", m.group(1), m.group(2))),
        (rf"``({NAME})`` of (?:source|egress) port ``([a-z])``",
         lambda m: ("array", m.group(1), m.group(2))),
        (r"(event counters|traffic counters)", lambda m: ("counters", m.group(1))),
    )
    for pattern, make in patterns:
        match = re.fullmatch(pattern, text)
        if match:
            return make(match)
    raise ParseError(f"{where}: cannot parse register {text!r}")


def parse_bits(text, where):
    """Low and high bit, high None where the width follows the build."""
    if match := re.fullmatch(r"(\d+):(\d+)", text):
        high, low = int(match.group(1)), int(match.group(2))
    elif match := re.fullmatch(r"(\d+)", text):
        high = low = int(match.group(1))
    elif re.fullmatch(r"(?:4 \* )?``PORTS``-1:0", text):
        return 0, None
    else:
        raise ParseError(f"{where}: cannot parse bits {text!r}")
    if not low <= high <= 31:
        raise ParseError(f"{where}: bits {text!r} out of a 32-bit word")
    return low, high


def parse_reset(text, where):
    """A constant, None for a value that is not constant, or a note handled by name."""
    if re.fullmatch(HEX, text) or re.fullmatch(r"\d+", text):
        return number(text)
    if text in ("build", "input", "all cells"):
        return None
    if match := re.fullmatch(r"``p << (\d+)``", text):
        return ("port_shift", int(match.group(1)))
    if text == "1 in every field":
        return ("every_field", 1)
    raise ParseError(f"{where}: cannot parse reset {text!r}")


def apply_fixed(register, text, where):
    for match in re.finditer(r"\bBits (\d+):(\d+) read as (zero|0x[0-9A-F]+)", text):
        high, low = int(match.group(1)), int(match.group(2))
        mask = ((1 << (high + 1)) - 1) & ~((1 << low) - 1)
        value = 0 if match.group(3) == "zero" else number(match.group(3)) << low
        if value & ~mask:
            raise ParseError(f"{where}: fixed value wider than its bits")
        register.fixed_mask |= mask
        register.fixed_value = (register.fixed_value & ~mask) | value


def common_prefix(names):
    prefix = names[0]
    for name in names[1:]:
        while not name.startswith(prefix):
            prefix = prefix[:-1]
    return prefix[:prefix.rfind("_") + 1]


def expand_range(block, registers, offsets, names, row, where):
    """Registers given as a span of offsets, numbered or laid out as the ones before."""
    first, last = offsets
    count = (last - first) // 4 + 1
    if (last - first) % 4 or count < 2:
        raise ParseError(f"{where}: bad offset span")
    rowmatch = [re.fullmatch(r"(.*?)(\d+)", name) for name in names]
    _, _, bits, access, reset, text = row
    if all(rowmatch) and rowmatch[0].group(1) == rowmatch[1].group(1) \
            and int(rowmatch[1].group(2)) - int(rowmatch[0].group(2)) == count - 1 \
            and "laid out as" not in text:
        # A numbered array such as ERR_HEADER0 to ERR_HEADER3
        if int(rowmatch[0].group(2)) != 0:
            raise ParseError(f"{where}: numbered registers must start at 0")
        register = Register(block, rowmatch[0].group(1), first, index="n", count=count)
        low, high = parse_bits(bits, where)
        register.fields.append(Field(None, low, high, access, parse_reset(reset, where), text))
        apply_fixed(register, text, where)
        return [register]

    if "laid out as" not in text:
        raise ParseError(f"{where}: a span of registers must say how it is laid out")
    if bits:
        raise ParseError(f"{where}: a span laid out as others takes their bits")
    source = [register for register in registers if register.block == block][-count:]
    if len(source) != count or [r.offset for r in source] != \
            list(range(source[0].offset, source[0].offset + 4 * count, 4)):
        raise ParseError(f"{where}: no {count} registers in a row before the span")
    old = common_prefix([register.name for register in source])
    new = common_prefix(list(names))
    if not old or not new:
        raise ParseError(f"{where}: span names share no prefix")
    copies = []
    for step, original in enumerate(source):
        copy = Register(block, new + original.name[len(old):], first + 4 * step,
                        fixed_mask=original.fixed_mask, fixed_value=original.fixed_value)
        for original_field in original.fields:
            copy.fields.append(Field(original_field.name, original_field.low, original_field.high,
                                     access, parse_reset(reset, where) if reset
                                     else original_field.reset, original_field.text))
        copies.append(copy)
    if (copies[0].name, copies[-1].name) != tuple(names):
        raise ParseError(f"{where}: {names} do not follow the layout of {old}*")
    for match in re.finditer(rf"``({NAME})`` bits (\d+):(\d+) read as (zero|0x[0-9A-F]+)", text):
        target = [copy for copy in copies if copy.name == match.group(1)]
        if not target:
            raise ParseError(f"{where}: {match.group(1)} is not in the span")
        note = match.group(0)[match.group(0).index("bits"):]
        apply_fixed(target[0], "B" + note[1:], where)
    return copies


def parse_register_table(table, registers, counter_spans, access_types):
    block = table.section
    if block not in BLOCKS:
        raise ParseError(f"registers.rst:{table.line}: register table in unknown section {block!r}")
    current = None
    for position, row in enumerate(table.body, 1):
        where = f"registers.rst:{table.line} row {position}"
        offset_text, name_text, bits, access, reset, text = row
        if access not in access_types:
            raise ParseError(f"{where}: unknown access type {access!r}")

        if not offset_text and not name_text:
            if current is None:
                raise ParseError(f"{where}: field row without a register")
            low, high = parse_bits(bits, where)
            current.fields.append(Field(None, low, high, access, parse_reset(reset, where), text))
            apply_fixed(current, text, where)
            continue
        if not offset_text or not name_text:
            raise ParseError(f"{where}: offset and register must both be given or both left out")

        offset = parse_offset(offset_text, where)
        name = parse_register_name(name_text, where)
        if name[0] == "counters":
            if offset[0] != "range" or (bits, access, reset) != ("31:0", "RC", "0"):
                raise ParseError(f"{where}: counter span must be 31:0, RC and reset 0")
            counter_spans.append((name[1], offset[1], offset[2], where))
            current = None
            continue
        if name[0] == "range":
            if offset[0] != "range":
                raise ParseError(f"{where}: a span of names needs a span of offsets")
            registers.extend(expand_range(block, registers, offset[1:], name[1:], row, where))
            current = None
            continue
        if (offset[0] == "array") != (name[0] == "array") or offset[0] == "range" or \
                (offset[0] == "array" and offset[2] != name[2]):
            raise ParseError(f"{where}: offset {offset_text!r} does not fit {name_text!r}")

        current = Register(block, name[1], offset[1])
        if offset[0] == "array":
            current.index = offset[2]
        low, high = parse_bits(bits, where)
        current.fields.append(Field(None, low, high, access, parse_reset(reset, where), text))
        apply_fixed(current, text, where)
        registers.append(current)


def parse_counter_table(table):
    counters = []
    for position, (offset, name, counts) in enumerate(table.body, 1):
        where = f"registers.rst:{table.line} row {position}"
        if not re.fullmatch(HEX, offset) or not re.fullmatch(f"``{NAME}``", name) or not counts:
            raise ParseError(f"{where}: cannot parse counter row")
        counters.append((number(offset), name.strip("`")))
    return counters


def parse_kind_table(table):
    kinds = []
    for position, (kind, name, severity, occurrence) in enumerate(table.body, 1):
        where = f"registers.rst:{table.line} row {position}"
        if not re.fullmatch(r"\d+", kind) or not re.fullmatch(f"``{NAME}``", name) \
                or severity not in SEVERITY_CODES or not occurrence:
            raise ParseError(f"{where}: cannot parse error kind row")
        if int(kind) != len(kinds):
            raise ParseError(f"{where}: kinds must be numbered from 0 in order")
        kinds.append((name.strip("`"), severity))
    return kinds


def parse_record_table(table, names):
    fields = []
    for position, (bits, meaning) in enumerate(table.body, 1):
        where = f"{table.title!r} row {position}"
        low, high = parse_bits(bits, where)
        chosen = [name for start, name in names.items() if meaning.startswith(start)]
        if len(chosen) != 1:
            raise ParseError(f"{where}: no field name for {meaning!r}")
        fields.append(Field(chosen[0], low, high, "RO", None, meaning))
    return fields


@functools.lru_cache(maxsize=None)
def chapter():
    """Every register, field, counter, error kind and record field of the register chapter."""
    tables = list_tables(CHAPTER)
    registers, counter_spans, counter_tables, kinds, records, order_tables = [], [], [], [], {}, []
    access_types = set()
    for table in tables:
        header = table.header
        if header == ("Type", "Meaning"):
            for access, meaning in table.body:
                if not re.fullmatch(r"[A-Z0-9]+", access) or not meaning:
                    raise ParseError(f"registers.rst:{table.line}: bad access type {access!r}")
                access_types.add(access)
        elif header == ("Offset", "Register", "Bits", "Type", "Reset", "Field"):
            parse_register_table(table, registers, counter_spans, access_types)
        elif header == ("Offset", "Counter", "Counts"):
            counter_tables.append(parse_counter_table(table))
        elif header == ("Kind", "Name", "Severity at reset", "Occurrence"):
            kinds = parse_kind_table(table)
        elif header == ("Order", "Unit", "Kinds", "Header logged"):
            order_tables.append(table)
        elif header == ("Bits", "Meaning"):
            match = re.fullmatch(rf"Data of an? ``({NAME})`` record", table.title)
            if not match:
                raise ParseError(f"registers.rst:{table.line}: record table {table.title!r}")
            records[match.group(1)] = parse_record_table(table, RECORD_FIELDS)
        else:
            raise ParseError(f"registers.rst:{table.line}: table of unknown layout {header}")
    if not access_types or not registers or not kinds or not records:
        raise ParseError("registers.rst: access types, registers, kinds or records missing")

    # Units and the kinds they report
    for table in order_tables:
        for position, (order, unit, unit_kinds, logged) in enumerate(table.body, 1):
            listed = re.fullmatch(r"\d+(?:, \d+)*", unit_kinds)
            if not re.fullmatch(r"\d+(?:, \d+)*", order) or not listed or not unit or not logged \
                    or any(int(kind) >= len(kinds) for kind in unit_kinds.split(", ")):
                raise ParseError(f"registers.rst:{table.line} row {position}: bad unit row")

    # Counter tables fill the spans of the port block
    counters = {}
    for label, first, last, where in counter_spans:
        matches = [table for table in counter_tables if table[0][0] == first]
        if len(matches) != 1:
            raise ParseError(f"{where}: no counter table starts at {first:#x}")
        offsets = [offset for offset, _ in matches[0]]
        if offsets != list(range(first, last + 4, 4)):
            raise ParseError(f"{where}: counter table does not fill {first:#x} to {last:#x}")
        counters[COUNTER_PREFIXES[label]] = matches[0]
        counter_tables.remove(matches[0])
    if counter_tables:
        raise ParseError("registers.rst: counter table outside every counter span")

    # Bases of the blocks
    bases = {}
    for block, (prefix, per_port, _) in BLOCKS.items():
        if prefix is None:
            continue
        pattern = rf"``({HEX}) \+ ({HEX}) \* p``" if per_port else rf"``({HEX})``"
        match = re.search(pattern, section_text(CHAPTER, block))
        if not match:
            raise ParseError(f"registers.rst: section {block!r} does not give its base")
        bases[block] = tuple(number(value) for value in match.groups())

    ports = [f for r in registers if r.name == "BUILD0" for f in r.fields
             if f.text.startswith("``PORTS``")]
    port_range = re.search(r"\((\d+) to (\d+)\)", ports[0].text) if ports else None
    if not port_range:
        raise ParseError("registers.rst: BUILD0 does not give the range of PORTS")

    # Array sizes follow their index
    for register in registers:
        if register.index in ("s", "e"):
            register.count = int(port_range.group(2))
        elif register.index == "k":
            register.count = len(kinds)
        elif register.index not in (None, "n"):
            raise ParseError(f"registers.rst: {register.name} has an unknown index")

    for block in BLOCKS:
        own = [register for register in registers if register.block == block]
        for register in own:
            if register.offset % 4:
                raise ParseError(f"registers.rst: {register.name} is not word aligned")
            named = [f.name for f in register.fields]
            for item in register.fields:
                if item.text.startswith("``"):
                    match = re.match(rf"``({NAME})``", item.text)
                    if not match:
                        raise ParseError(f"registers.rst: {register.name} field {item.text!r}")
                    item.name = item.name or match.group(1)
            named = [f.name for f in register.fields if f.name]
            if len(set(named)) != len(named):
                raise ParseError(f"registers.rst: {register.name} repeats a field name")
            used = 0
            for item in register.fields:
                if item.high is not None:
                    mask = field_mask(item)
                    if used & mask:
                        raise ParseError(f"registers.rst: {register.name} fields overlap")
                    used |= mask
        starts = sorted(register.offset for register in own if register.index is None)
        if len(set(starts)) != len(starts):
            raise ParseError(f"registers.rst: two registers of {block!r} share an offset")

    return Chapter(registers, counters, kinds, records, bases, int(port_range.group(2)))


def field_mask(item):
    return ((1 << (item.high + 1)) - 1) & ~((1 << item.low) - 1)


@functools.lru_cache(maxsize=None)
def intx_fields():
    """The INTx pin and level of an interrupt record, from the interface chapter."""
    tables = [t for t in list_tables(INTERFACE) if t.title == "Record fields by kind"]
    if len(tables) != 1 or tables[0].header != ("Kind", "Fields"):
        raise ParseError("interface.rst: no table 'Record fields by kind'")
    rows = [row for row in tables[0].body if row[0] == "``IRQ_INTX``"]
    if len(rows) != 1:
        raise ParseError("interface.rst: no IRQ_INTX row in 'Record fields by kind'")
    found = re.findall(r"``data\[(\d+)(?::(\d+))?\]`` (the pin|its new level)", rows[0][1])
    if len(found) != len(INTX_FIELDS):
        raise ParseError(f"interface.rst: cannot parse the IRQ_INTX fields {rows[0][1]!r}")
    fields = []
    for high, low, meaning in found:
        low = int(low) if low else int(high)
        fields.append(Field(INTX_FIELDS[meaning], low, int(high), "RO", None, meaning))
    return fields


# The C header

@dataclass
class Define:
    name: str
    params: tuple
    value: object
    line: int


TOKEN = re.compile(r"\s*(?:(0x[0-9A-Fa-f]+|\d+)u?|(TCL_RC_\w+|[a-z]\w*)|(<<|[-+*%(),]))")


def translate(expression, params, where):
    """A C constant expression of the header as Python, refusing anything else."""
    out = []
    position = 0
    while position < len(expression):
        match = TOKEN.match(expression, position)
        if not match or match.end() == position:
            raise ParseError(f"{where}: cannot parse {expression[position:]!r}")
        literal, name, operator = match.groups()
        if literal:
            out.append(str(int(literal, 0)))
        elif name:
            if not name.startswith("TCL_RC_") and name not in params:
                raise ParseError(f"{where}: unknown name {name!r}")
            out.append(name)
        else:
            out.append(operator)
        position = match.end()
        if expression[position:].strip() == "":
            break
    return " ".join(out)


@functools.lru_cache(maxsize=None)
def header(path=HEADER):
    """Every define of the header with its value, or a function for a macro with parameters."""
    lines = path.read_text().splitlines()
    guard = re.fullmatch(r"#ifndef (TCL_RC_REGS_H)", lines[2] if len(lines) > 2 else "")
    if not lines or not re.fullmatch(r"/\* .* \*/", lines[0]) or not guard \
            or lines[3] != "#define TCL_RC_REGS_H" or lines[-1] != "#endif":
        raise ParseError("tcl_rc_regs.h: title comment, include guard or #endif missing")
    namespace = {}
    defines = {}
    for line_number, line in enumerate(lines[4:-1], 5):
        where = f"tcl_rc_regs.h:{line_number}"
        if not line.strip() or re.fullmatch(r"/\* [^*]* \*/", line):
            continue
        match = re.fullmatch(r"#define (TCL_RC_\w+)(?:\(([a-z]\w*(?:, [a-z]\w*)*)\))? +(\S.*?)",
                             line)
        if not match:
            raise ParseError(f"{where}: cannot parse {line!r}")
        name, params, expression = match.groups()
        params = tuple(params.split(", ")) if params else None
        if name in defines:
            raise ParseError(f"{where}: {name} defined twice")
        python = translate(expression, params or (), where)
        try:
            if params:
                value = eval(f"lambda {', '.join(params)}: {python}", namespace)
            else:
                value = eval(python, namespace)
        except (NameError, SyntaxError) as error:
            raise ParseError(f"{where}: cannot evaluate {expression!r}: {error}") from error
        namespace[name] = value
        defines[name[len("TCL_RC_"):]] = Define(name, params, value, line_number)
    return defines


# Comparison

class Expectations:
    """What the chapter asks of the header, and which defines that accounts for."""

    def __init__(self, path=HEADER):
        self.defines = header(path)
        self.used = set()
        self.errors = []

    def want(self, name, value, source, args=None, required=True):
        name = HEADER_NAMES.get(name, name)
        define = self.defines.get(name)
        if define is None:
            if required:
                self.errors.append(f"TCL_RC_{name} missing ({source})")
            return
        self.used.add(name)
        if (define.params is None) != (args is None):
            kind = "a macro with parameters" if args is not None else "a plain constant"
            self.errors.append(f"TCL_RC_{name} should be {kind} ({source})")
            return
        got = define.value(*args) if args is not None else define.value
        if got != value:
            call = f"({', '.join(map(str, args))})" if args is not None else ""
            self.errors.append(f"TCL_RC_{name}{call} is {got:#x}, the chapter gives {value:#x} "
                               f"({source})")

    def fields(self, prefix, fields, source):
        """Bit, or shift and mask, of every named field, and a mask for an unnamed one."""
        for item in fields:
            if item.high is None:
                continue
            mask = field_mask(item)
            where = f"{source}, field {item.name or 'bits'} {item.high}:{item.low}"
            if item.name is None:
                if mask != WORD_MASK:
                    self.want(f"{prefix}_MASK", mask, where)
            elif item.low == item.high:
                self.want(f"{prefix}_{item.name}", mask, where)
            else:
                self.want(f"{prefix}_{item.name}_MASK", mask, where)
                self.want(f"{prefix}_{item.name}_SHIFT", item.low, where, required=item.low != 0)
            if item.name:
                values = re.match(rf"``{item.name}``: (\d+ [a-z]+(?:, \d+ [a-z]+)*)$", item.text)
                for code, label in re.findall(r"(\d+) ([a-z]+)", values.group(1) if values else ""):
                    self.want(f"{prefix}_{item.name}_{label.upper()}", int(code), where)


def register_checks(expect, chapter_):
    kinds = len(chapter_.kinds)
    for register in chapter_.registers:
        prefix, per_port, absolute = BLOCKS[register.block]
        base = chapter_.bases.get(register.block, (0,))[0] if absolute else 0
        source = f"{register.block}, {register.name}"

        # Offset
        if register.index is None:
            expect.want(register.name, base + register.offset, source)
        else:
            for index in range(register.count):
                expect.want(register.name, base + register.offset + 4 * index, source,
                            args=(index,))

        # Fields, with the layouts that the chapter gives in words
        plain = []
        for item in register.fields:
            if item.text.startswith("One bit per kind"):
                expect.want("KINDS_MASK", field_mask(item), source)
                if item.high != kinds - 1 or item.low != 0:
                    expect.errors.append(f"chapter: {source} has bits for "
                                         f"{item.high - item.low + 1} kinds, not {kinds}")
            elif match := re.match(r"Two bits (?:per kind for kinds (\d+) to (\d+)|for kind (\d+))",
                                   item.text):
                first = int(match.group(1) or match.group(3))
                last = int(match.group(2) or match.group(3))
                name = register.name.rstrip("0123456789")
                if 2 * (last - first) + 1 != item.high - item.low:
                    expect.errors.append(f"chapter: {source} bits do not hold kinds "
                                         f"{first} to {last}")
                for kind in range(first, last + 1):
                    shift = item.low + 2 * (kind - first)
                    expect.want(f"{name}_SHIFT", shift, source, args=(kind,))
                    expect.want(f"{name}_MASK", 3 << shift, source, args=(kind,))
                codes = re.search(r"\((\d+) correctable, (\d+) non-fatal, (\d+) and \d+ fatal\)",
                                  item.text)
                if codes:
                    for label, code in zip(("CORRECTABLE", "NONFATAL", "FATAL"), codes.groups()):
                        expect.want(f"{name}_{label}", int(code), source)
            elif match := re.match(r"Bits ``4 \* ([a-z]) \+ 3`` to ``4 \* \1``", item.text):
                for index in range(chapter_.max_ports):
                    expect.want(f"{register.name}_SHIFT", 4 * index, source, args=(index,))
                    expect.want(f"{register.name}_MASK", 0xF << (4 * index), source,
                                args=(index,))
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
        elif all(reset is not None for reset in resets):
            word = register.fixed_value
            for item in register.fields:
                if item.high is not None:
                    word |= (item.reset << item.low) & field_mask(item)
                    if item.reset >> (item.high - item.low + 1):
                        expect.errors.append(f"chapter: {source} reset wider than its field")
            expect.want(f"{register.name}_RESET", word, source, required=word != 0)


def other_checks(expect, chapter_):
    # Block bases
    for block, (prefix, per_port, _) in BLOCKS.items():
        if prefix is None:
            continue
        base = chapter_.bases[block]
        expect.want(f"{prefix}_BASE", base[0], block)
        if per_port:
            stride = base[1]
            expect.want(f"{prefix}_STRIDE", stride, block)
            for port in range(chapter_.max_ports):
                for offset in (0x0, 0x4, 0xFC):
                    expect.want(prefix, base[0] + stride * port + offset, block,
                                args=(port, offset))

    # Counters
    for prefix, counters in chapter_.counters.items():
        for offset, name in counters:
            expect.want(f"{prefix}_{name}", offset, f"Port block, counter {name}")

    # Error kinds and their severity at reset
    for kind, (name, _) in enumerate(chapter_.kinds):
        expect.want(f"KIND_{name}", kind, f"error kind {name}")
    expect.want("KINDS", len(chapter_.kinds), "error kinds")
    expect.want("KINDS_MASK", (1 << len(chapter_.kinds)) - 1, "error kinds")
    severity = 0
    for kind, (_, level) in enumerate(chapter_.kinds):
        severity |= SEVERITY_CODES[level] << (2 * kind)
    for register in chapter_.registers:
        match = re.fullmatch(r"ERR_SEVERITY(\d+)", register.name)
        if match:
            word = (severity >> (32 * int(match.group(1)))) & WORD_MASK
            stated = register.fields[0].reset
            if stated != word:
                expect.errors.append(f"chapter: {register.name} reset {stated:#x} does not match "
                                     f"the severities of the kind table ({word:#x})")

    # Interrupt record data
    for record, fields in chapter_.records.items():
        expect.fields(record, fields, f"{record} record data")
    expect.fields("IRQ_INTX", intx_fields(), "IRQ_INTX record data, interface chapter")


@functools.lru_cache(maxsize=None)
def comparison():
    chapter_ = chapter()
    expect = Expectations()
    register_checks(expect, chapter_)
    other_checks(expect, chapter_)
    return expect


def test_register_chapter_parses():
    """Every table of the chapter parses, and its registers and fields are consistent."""
    parsed = chapter()
    blocks = {register.block for register in parsed.registers}
    assert blocks == set(BLOCKS), f"blocks without registers: {set(BLOCKS) - blocks}"
    assert set(parsed.counters) == set(COUNTER_PREFIXES.values())
    assert len(parsed.kinds) > 0 and parsed.max_ports > 0


def test_register_header_matches_chapter():
    """Each register, field, counter, kind and record field has its define, with equal value."""
    errors = comparison().errors
    assert not errors, "header and register chapter disagree:\n" + "\n".join(errors)


def test_register_header_defines_nothing_else():
    """The header defines nothing that the chapter does not give."""
    expect = comparison()
    extra = sorted(f"TCL_RC_{name} (line {define.line})" for name, define in expect.defines.items()
                   if name not in expect.used)
    assert not extra, "defines without a register, field or value of the chapter:\n" + \
        "\n".join(extra)


@pytest.mark.parametrize("kind", ["offset", "mask", "extra"])
def test_register_header_check_catches(kind, tmp_path):
    """A header with one wrong value or one stray define fails the comparison."""
    plants = {
        "offset": (r"(#define TCL_RC_ERR_IRQ_ENABLE +)0x24u", r"\g<1>0x28u"),
        "mask": (r"(#define TCL_RC_CELLS_FREE_MASK +)0x00001FFFu", r"\g<1>0x00000FFFu"),
        "extra": (r"\n#endif", r"\n#define TCL_RC_SPARE 0x7Cu\n\n#endif"),
    }
    text, count = re.subn(*plants[kind], HEADER.read_text())
    assert count == 1, "the planted change no longer applies to the header"
    scratch = tmp_path / "tcl_rc_regs.h"
    scratch.write_text(text)

    expect = Expectations(scratch)
    register_checks(expect, chapter())
    other_checks(expect, chapter())
    extra = set(expect.defines) - expect.used
    if kind == "extra":
        assert (expect.errors, extra) == ([], {"SPARE"})
    else:
        assert len(expect.errors) == 1 and not extra, (expect.errors, extra)
