import itertools
import re
import shutil
import subprocess
import sys
import tempfile
import traceback
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "include" / "il_l1calo_regs.h"
if str(ROOT / "dv" / "model") not in sys.path:
    sys.path.insert(0, str(ROOT / "dv" / "model"))

REGISTER_TABLES = {
    "Control registers": "control",
    "Shadow registers (access SH)": "shadow",
    "Readout registers": "readout",
    "Monitoring registers": "monitoring",
}
REGISTER_COLUMNS = {
    "control": ["Address", "Name", "Bits", "Access", "Reset", "Description"],
    "shadow": ["Address", "Name", "Bits", "Reset", "Description"],
    "readout": ["Address", "Name", "Access", "Reset", "Description"],
    "monitoring": ["Address", "Name", "Access", "Reset", "Description"],
}

# the specification names a few fields and values by a symbol or in words only, and the header
# gives them a name of its own
FIELD_ALIASES = {
    ("LINK_STATUS", "CODE"): "status of the last crossing",
    ("RO_WATERMARK", "HIGH"): "H",
    ("RO_WATERMARK", "LOW"): "Lw",
}
VALUE_ALIASES = {
    "BCID_ERROR": "crossing mismatch",
    "OUTPUT": "object links",
}

# header constants that enumerate the values of a field, by name prefix
ENUM_PREFIXES = {
    "SPY_TRIGGER_": ("SPY_CTRL", "TRIGGER"),
    "SPY_SOURCE_": ("SPY_CTRL", "SOURCE"),
    "INJECT_MODE_": ("INJECT_CTRL", "MODE"),
    "LINK_": ("LINK_STATUS", "CODE"),
}

# header sizes and the spec register whose index count they give
COUNTS = {
    "CLASS_CODES": "CLASS_CFG",
    "BAND_EDGES": "BAND_EDGE",
    "BANDS": "RATIO_CUT",
    "LINK_MASK_WORDS": "LINK_MASK",
    "GEOM_MASK_WORDS": "GEOM_MASK",
    "ROWS": "ROW_FACTOR",
    "CORE_COLUMNS": "COL_FACTOR",
}

# index symbols the specification uses without a range in the register row
SYMBOL_RANGES = {
    "L": lambda sizes: range(sizes["LINKS"]),
    "p": lambda sizes: range(1, sizes["PLANES"] + 1),
}
BITMAP_ITEMS = {"L": "LINKS", "g": "GROUPS"}

MINUS = "\u2212"


class Unreadable(Exception):
    pass


def words(text):
    return [word for word in re.split(r"[^A-Za-z0-9]+", text.lower()) if word]


def number(text):
    text = text.replace("_", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"[0-9]+", text):
        return int(text)
    raise Unreadable(f"not a number: '{text}'")


def split_top(text, separator=","):
    """Split at separators outside parentheses."""
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += char == "("
        depth -= char == ")"
        if char == separator and depth == 0:
            parts.append(text[start:index].strip())
            start = index + 1
    parts.append(text[start:].strip())
    return parts


def spec_expression(text, variables):
    """A linear expression of the specification, such as 0x0100 + 4(c − 1), as a function."""
    source = re.sub(r"0x[0-9A-Fa-f_]+", lambda match: match.group().replace("_", ""),
                    text.replace(MINUS, "-"))
    source = re.sub(r"(?<!\w)(\d+)\s*(?=[A-Za-wyz\u03b7(])", r"\1*", source)
    source = re.sub(r"([A-Za-z\u03b7)])\s*\(", r"\1*(", source)
    names = set(re.findall(r"[A-Za-z\u03b7]\w*", re.sub(r"0x[0-9A-Fa-f]+", "", source)))
    if not names <= set(variables) or not re.fullmatch(r"[\w\s+\-*()\u03b7]+", source):
        raise Unreadable(f"cannot read expression '{text}'")
    code = compile(source, "<spec>", "eval")
    return lambda *values: eval(code, {"__builtins__": {}}, dict(zip(variables, values)))


# specification

def rst_tables(text):
    """Every list-table as (caption, header cells, rows of cells, line number)."""
    lines = text.splitlines()
    tables = []
    index = 0
    while index < len(lines):
        match = re.match(r"^\.\. list-table::\s*(.*)$", lines[index])
        if not match:
            index += 1
            continue
        caption, start = match.group(1).strip(), index + 1
        index += 1
        rows, row, cell = [], None, None
        while index < len(lines):
            line = lines[index]
            if line.strip() and not line.startswith("   "):
                break
            stripped = line.strip()
            if stripped.startswith(":") and row is None:
                pass
            elif re.match(r"^   \* - ", line):
                row = [line[7:].strip()]
                rows.append(row)
            elif re.match(r"^     - ", line) and row is not None:
                row.append(line[7:].strip())
            elif stripped and row is not None and line.startswith("       "):
                row[-1] += " " + stripped
            elif stripped:
                raise Unreadable(f"interface.rst:{index + 1}: unparsed table line '{line}'")
            index += 1
        if not rows:
            raise Unreadable(f"interface.rst:{start}: empty list-table")
        tables.append((caption, rows[0], rows[1:], start))
    return tables


def find_table(tables, header):
    hits = [table for table in tables if table[1][:len(header)] == header]
    if len(hits) != 1:
        raise Unreadable(f"expected one table with columns {header}, found {len(hits)}")
    return hits[0]


@dataclass
class Field:
    name: str
    low: int
    width: int
    text: str = ""
    named: bool = True
    reset: object = None
    values: dict = field(default_factory=dict)

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low


@dataclass
class Register:
    name: str
    table: str
    access: str
    variables: tuple
    ranges: dict
    address: object
    reset: object
    fields: list
    bitmap: str = ""
    description: str = ""
    line: int = 0

    def indices(self):
        return list(itertools.product(*(self.ranges[name] for name in self.variables)))

    def addresses(self):
        return [self.address(*index) for index in self.indices()]

    def field(self, name):
        hits = [item for item in self.fields if item.name == name]
        return hits[0] if hits else None

    def reset_at(self, index):
        return self.reset(*index) if callable(self.reset) else self.reset

    def mask(self, sizes, word=0):
        if self.bitmap:
            items = sizes[BITMAP_ITEMS[self.bitmap]]
            bits = range(32 * word, min(items, 32 * word + 32))
            return sum(1 << (bit % 32) for bit in bits)
        return sum(item.mask for item in self.fields) if self.fields else None


def read_bits(text, context):
    """Fields of a bits cell or of a description that lists positions."""
    fields = []
    for item in split_top(text):
        match = re.fullmatch(r"(\d+)(?::(\d+))?\s+(.+)", item)
        if not match:
            raise Unreadable(f"{context}: cannot read bit item '{item}'")
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        rest = match.group(3)
        named = re.match(r"``([A-Z0-9_]+)``\s*(.*)$", rest)
        if named:
            fields.append(Field(named.group(1), low, high - low + 1, named.group(2)))
        else:
            fields.append(Field("", low, high - low + 1, rest, named=False))
        values = re.search(r"\((\d+ [^()]+(?:, \d+ [^()]+)+)\)", rest)
        if values:
            for value in values.group(1).split(", "):
                code, _, meaning = value.partition(" ")
                fields[-1].values[int(code)] = meaning
    return fields


def read_reset(register, text, sizes):
    text = text.strip()
    if text == "undefined":
        register.reset = None
        return
    variables = register.variables
    items = split_top(text)
    watermark = [re.fullmatch(r"(\w+) (.+) \(bits (\d+):(\d+)\)", item) for item in items]
    if all(watermark) and not register.fields:
        for match in watermark:
            high, low = int(match.group(3)), int(match.group(4))
            value = spec_expression(match.group(2).replace("``", ""), list(sizes))(*sizes.values())
            register.fields.append(Field(match.group(1), low, high - low + 1, named=False,
                                         reset=value))
    elif len(items) == 1:
        try:
            register.reset = number(text)
        except Unreadable:
            register.reset = spec_expression(text, variables)
        return
    elif len(items) == len(register.fields):
        for item, bits in zip(items, register.fields):
            item = re.sub(r"^\w+ = ", "", item)
            choice = re.search(rf"\b{re.escape(item)}\b[^()]*\((\d)\)", bits.text)
            if re.fullmatch(r"[A-Za-z ]+", item):
                if not choice:
                    raise Unreadable(f"{register.name}: reset '{item}' is not a value of its field")
                bits.reset = int(choice.group(1))
            else:
                try:
                    bits.reset = number(item)
                except Unreadable:
                    bits.reset = spec_expression(item, variables)
    else:
        raise Unreadable(f"{register.name}: cannot read reset '{text}'")

    def compose(*index):
        value = 0
        for item in register.fields:
            reset = item.reset(*index) if callable(item.reset) else item.reset
            value |= reset << item.low
        return value
    register.reset = compose


def read_register(cells, table, sizes, line):
    context = f"interface.rst:{line}: {table} row '{cells[1] if len(cells) > 1 else cells}'"
    if table in ("control", "shadow"):
        if table == "control" and len(cells) == 6:
            address_text, name_text, bits_text, access, reset_text, description = cells
        elif table == "shadow" and len(cells) == 5:
            address_text, name_text, bits_text, reset_text, description = cells
            access = "SH"
        else:
            raise Unreadable(f"{context}: expected {6 if table == 'control' else 5} cells")
    else:
        if len(cells) != 5:
            raise Unreadable(f"{context}: expected 5 cells")
        address_text, name_text, access, reset_text, description = cells
        bits_text = ""
    if access not in ("RW", "RO", "W1C", "W1S", "RC", "SH"):
        raise Unreadable(f"{context}: unknown access '{access}'")

    match = re.fullmatch(r"``([A-Z0-9_]+)((?:\[[^\]]+\])*)``", name_text)
    if not match:
        raise Unreadable(f"{context}: cannot read name '{name_text}'")
    name, brackets = match.group(1), re.findall(r"\[([^\]]+)\]", match.group(2))

    # address, index variables and their ranges
    ranges = {}
    listed = re.fullmatch(r"0x[0-9A-F]{4}(, 0x[0-9A-F]{4})+", address_text)
    if listed:
        addresses = [number(text) for text in address_text.split(", ")]
        if brackets != [f"0..{len(addresses) - 1}"]:
            raise Unreadable(f"{context}: listed addresses without a [0..n] name")
        variables = ("i",)
        ranges["i"] = range(len(addresses))
        address = lambda index: addresses[index]
    else:
        expression, _, range_text = address_text.partition(", ")
        variables = tuple(dict.fromkeys(re.findall(r"[A-Za-z\u03b7]",
                                                   re.sub(r"0x[0-9A-F]+", "", expression))))
        if brackets:
            if set(brackets) != set(variables):
                raise Unreadable(f"{context}: indices {brackets} differ from those of the address")
            variables = tuple(brackets)
        address = spec_expression(expression, variables)
        for text in [range_text, description]:
            for symbol, first, last in re.findall(
                    r"(?:^|[\s(,])([A-Za-z\u03b7]) (?:= |\()?(\d+) to (\d+)", text):
                if symbol in variables:
                    ranges.setdefault(symbol, range(int(first), int(last) + 1))
        if range_text and not re.fullmatch(r"[A-Za-z\u03b7] = \d+ to \d+", range_text):
            raise Unreadable(f"{context}: cannot read address range '{range_text}'")
        for symbol in variables:
            if symbol not in ranges:
                if symbol not in SYMBOL_RANGES:
                    raise Unreadable(f"{context}: no range for index {symbol}")
                ranges[symbol] = SYMBOL_RANGES[symbol](sizes)

    register = Register(name, table, access, variables, ranges, address, None, [],
                        description=description, line=line)

    # fields, from the bits cell or from a description that gives bit positions
    bitmap = re.compile(r"[a-z]+ (\w) in bit \(\1 mod 32\) of word floor\(\1 / 32\)")
    source = bits_text or description
    if bitmap.fullmatch(source):
        register.bitmap = bitmap.fullmatch(source).group(1)
    elif re.fullmatch(r"\d+(:\d+)?", bits_text):
        high, _, low = bits_text.partition(":")
        register.fields = [Field("", int(low or high), int(high) - int(low or high) + 1,
                                 named=False)]
    elif bits_text or re.match(r"\d+(:\d+)? ", description):
        register.fields = read_bits(source, context)
    elif "(bits " in description:
        for text, high, low in re.findall(r"(\w[\w ]*?) \(bits (\d+):(\d+)\)", description):
            register.fields.append(Field(text, int(low), int(high) - int(low) + 1, text,
                                         named=False))
    elif re.search(r"\bbits?\b", description) and not re.match(r"bit p \u2212 1 set when plane p",
                                                                description):
        raise Unreadable(f"{context}: cannot read the bits in '{description}'")
    read_reset(register, reset_text, sizes)
    return register


def read_spec(build):
    text = SPEC.read_text()
    tables = rst_tables(text)
    flat = re.sub(r"\s+", " ", text)

    _, _, rows, line = find_table(tables, ["Parameter", "Meaning", "Full build", "Reduced build"])
    column = 2 if build == "full" else 3
    sizes = {}
    for cells in rows:
        match = re.fullmatch(r"``([A-Z_]+)``", cells[0])
        if not match or len(cells) != 4:
            raise Unreadable(f"interface.rst:{line}: cannot read parameter row {cells}")
        sizes[match.group(1)] = number(cells[column])
    sizes["LINKS"] = 3 * sizes["ROWS"] // 2
    sizes["CORE"] = sizes["ROWS"] - 2 * sizes["HALO"]
    sizes["GROUPS"] = (sizes["ROWS"] // 2) * (sizes["COLS"] // 2)
    derived = re.search(r"``LINKS = 3 \* ROWS / 2`` \((\d+)\), the core is ``CORE = ROWS - 2 \* "
                        r"HALO`` towers square \((\d+)\),.*?``\(ROWS/2\) \* \(COLS/2\)`` "
                        r"geometry-mask groups \((\d+)\)", flat)
    if not derived:
        raise Unreadable("interface.rst: cannot read the derived sizes")
    if build == "full" and tuple(map(int, derived.groups())) != (
            sizes["LINKS"], sizes["CORE"], sizes["GROUPS"]):
        raise Unreadable(f"interface.rst: derived sizes {derived.groups()} do not follow "
                         f"from the parameters")

    # a register table in another form or under another caption would go unread
    for position, source in enumerate(text.splitlines(), 1):
        if re.match(r"\.\. (csv-)?table::", source) or \
                re.fullmatch(r"\+[-=+]+\+|=+( +=+)+", source.strip()):
            raise Unreadable(f"interface.rst:{position}: a table that is no list-table")

    registers = {}
    seen = set()
    for caption, header, rows, line in tables:
        if caption not in REGISTER_TABLES:
            if "Address" in header:
                raise Unreadable(f"interface.rst:{line}: register table '{caption}' is not one "
                                 f"of {sorted(REGISTER_TABLES)}")
            continue
        seen.add(caption)
        table = REGISTER_TABLES[caption]
        if header != REGISTER_COLUMNS[table]:
            raise Unreadable(f"interface.rst:{line}: {caption} has columns {header}, expected "
                             f"{REGISTER_COLUMNS[table]}")
        for cells in rows:
            register = read_register(cells, table, sizes, line)
            if register.name in registers:
                raise Unreadable(f"interface.rst:{line}: {register.name} listed twice")
            registers[register.name] = register
    if seen != set(REGISTER_TABLES):
        raise Unreadable(f"interface.rst: register tables missing: {set(REGISTER_TABLES) - seen}")

    owners = {}
    bounds = {"control": (0, 0xFFF), "shadow": (0, 0xFFF)}
    for register in registers.values():
        for address in register.addresses():
            if address in owners or address % 4:
                raise Unreadable(f"interface.rst: {register.name} at {address:#06x} overlaps "
                                 f"{owners.get(address)} or is no word address")
            owners[address] = register.name

    facts = {"sizes": sizes, "text": flat}
    _, _, rows, line = find_table(tables, ["Code", "Status", "Condition"])
    facts["status"] = {}
    for cells in rows:
        facts["status"][number(cells[0])] = cells[1]
    registers["LINK_STATUS"].field("status of the last crossing").values = facts["status"]

    _, _, rows, line = find_table(tables, ["Item", "Towers", "Index"])
    group = [cells for cells in rows if cells[0] == "geometry-mask group"]
    match = re.fullmatch(r"g = (.+), 0 to (\d+)", group[0][2]) if group else None
    if not match:
        raise Unreadable(f"interface.rst:{line}: cannot read the geometry-mask group index")
    facts["group"] = spec_expression(match.group(1), ("i", "j"))

    for key, pattern in (
            ("mon", r"monitoring registers \((0x[0-9A-F]+) to (0x[0-9A-F]+)\)"),
            ("readout", r"Readout registers \((0x[0-9A-F]+) to (0x[0-9A-F]+)\)"),
            ("counter_max", r"Counters are 32 bits and stop at (0x[0-9A-F]+)\."),
            ("skew_none", r"The skew reads (0x[0-9A-F]+) when")):
        match = re.search(pattern, flat)
        if not match:
            raise Unreadable(f"interface.rst: cannot find '{pattern}'")
        facts[key] = tuple(number(value) for value in match.groups())
    bounds.update(monitoring=facts["mon"], readout=facts["readout"])
    for register in registers.values():
        first, last = bounds[register.table]
        if not all(first <= address <= last for address in register.addresses()):
            raise Unreadable(f"interface.rst: {register.name} lies outside the {register.table} "
                             f"range {first:#06x} to {last:#06x}")
    return registers, facts


# header

@dataclass
class Define:
    name: str
    parameters: tuple
    body: str
    line: int
    ranges: dict
    section: str
    group: str
    others: dict = field(default_factory=dict, repr=False)
    evaluated: dict = field(default_factory=dict, repr=False)

    def value(self, *arguments):
        source = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", self.body)
        source = source.replace("(unsigned int)", "").replace("/", "//").strip()
        if not re.fullmatch(r"[\w\s()+\-*/%<>|&]*", source):
            raise Unreadable(f"il_l1calo_regs.h:{self.line}: cannot evaluate '{self.body}'")
        code = compile(source, "<header>", "eval")
        names = {"__builtins__": {}}
        for name in set(re.findall(r"\bIL_\w+", source)):
            other = self.others.get(name[3:])
            if other is None:
                raise Unreadable(f"il_l1calo_regs.h:{self.line}: {name} is not defined")
            names[name] = other.value if other.parameters else other.value()
        names.update(zip(self.parameters, arguments))
        value = eval(code, names) & 0xFFFFFFFF
        self.evaluated[(self.name, arguments)] = value
        return value


HEADER_SECTIONS = {
    "control registers": "control",
    "shadow registers, taken into effect by a commit": "shadow",
    "monitoring registers, 0x1000 to 0x7FFF": "monitoring",
    "readout registers, 0x8000 to 0x80FF": "readout",
}
COUNTER_GROUP = "counters: 32 bits, saturating, cleared by any write"


def read_header():
    text = HEADER.read_text()
    lines = text.splitlines()
    defines = []
    section = group = ""
    pending_ranges = {}
    index = 0
    guard = None
    while index < len(lines):
        first_line = index + 1
        line = lines[index]
        while line.endswith("\\"):
            index += 1
            line = line[:-1] + " " + lines[index].strip()
        index += 1
        comment = ""
        if "/*" in line:
            start = line.index("/*")
            end_line = index - 1
            while "*/" not in line[start:]:
                if index >= len(lines):
                    raise Unreadable(f"il_l1calo_regs.h:{first_line}: comment not closed")
                line += " " + lines[index].strip()
                index += 1
            end = line.index("*/", start)
            comment = re.sub(r"\s*\*\s*", " ", line[start + 2:end]).strip()
            line = (line[:start] + line[end + 2:]).rstrip()
            if end_line != index - 1:
                comment = ""
        stripped = line.strip()
        ranges = {symbol: range(int(first), int(last) + 1)
                  for symbol, first, last in re.findall(r"\b(\w+) = (\d+) to (\d+)", comment)}
        if not stripped:
            if comment in HEADER_SECTIONS:
                section, group = HEADER_SECTIONS[comment], ""
            elif comment == COUNTER_GROUP:
                group = "counters"
            elif ranges:
                pending_ranges = ranges
            if not comment:
                group = "" if group == "counters" else group
            continue
        if guard is None:
            match = re.fullmatch(r"#ifndef (\w+)", stripped)
            if not match:
                raise Unreadable(f"il_l1calo_regs.h:{first_line}: expected the include guard")
            guard = match.group(1)
            continue
        if stripped == f"#define {guard}" or (stripped == "#endif" and index == len(lines)):
            continue
        match = re.fullmatch(r"#define (IL_\w+)(?:\(([\w, ]*)\))? (.+)", stripped)
        if not match:
            raise Unreadable(f"il_l1calo_regs.h:{first_line}: unparsed line '{stripped}'")
        parameters = tuple(name.strip() for name in match.group(2).split(",")) \
            if match.group(2) else ()
        ranges = ranges or pending_ranges
        pending_ranges = {}
        if set(ranges) - set(parameters):
            raise Unreadable(f"il_l1calo_regs.h:{first_line}: range of "
                             f"{sorted(set(ranges) - set(parameters))} names no parameter")
        defines.append(Define(match.group(1)[3:], parameters, match.group(3), first_line, ranges,
                              section, group))
    others = {define.name: define for define in defines}
    evaluated = {}
    for define in defines:
        define.others = others
        define.evaluated = evaluated
    return defines


# comparison

def compare_header(registers, facts):
    sizes = facts["sizes"]
    errors = []
    defines = read_header()
    by_name = {define.name: define for define in defines}
    if len(by_name) != len(defines):
        errors.append("header defines a name twice")
    header_fields = {}
    tokens = {}
    addressed = {}
    resets = {}

    def check_ranges(define, register):
        if len(define.parameters) != len(register.variables):
            errors.append(f"{define.name}: {len(define.parameters)} parameters, the specification "
                          f"indexes {register.name} by {len(register.variables)}")
            return False
        for parameter, variable in zip(define.parameters, register.variables):
            if parameter in define.ranges and define.ranges[parameter] != register.ranges[variable]:
                errors.append(f"{define.name}: {parameter} = {define.ranges[parameter]}, the "
                              f"specification has {register.ranges[variable]}")
        return True

    names = sorted(registers, key=len, reverse=True)
    for define in defines:
        name = define.name
        owner = next((register for register in names
                      if name == register or name.startswith(register + "_")), None)
        if owner is None and name.startswith("IRQ_") and name != "IRQ_MASK":
            owner, name = "IRQ_STATUS", "IRQ_STATUS" + name[3:]
        suffix = name[len(owner) + 1:] if owner else ""
        if owner and suffix in ("", "SHIFT", "MASK", "RESET") or \
                owner and re.fullmatch(r"\w+_(SHIFT|MASK)", suffix) or \
                owner == "ID" and suffix == "VALUE":
            register = registers[owner]
            if suffix == "":
                if check_ranges(define, register):
                    addressed[owner] = define
                    for index in register.indices():
                        if define.value(*index) != register.address(*index):
                            errors.append(f"{owner}{list(index) if index else ''}: header address "
                                          f"{define.value(*index):#06x}, spec "
                                          f"{register.address(*index):#06x}")
                            break
                    if define.section != register.table:
                        errors.append(f"{owner}: in the header's {define.section or 'no'} "
                                      f"section, a {register.table} register in the spec")
                    if define.group == "counters" and register.access != "RC":
                        errors.append(f"{owner}: a counter in the header, access "
                                      f"{register.access} in the spec")
                    if define.section == "control" and define.group != "counters" and \
                            register.access == "RC":
                        errors.append(f"{owner}: access RC in the spec, not in the header's "
                                      f"counter group")
            elif suffix in ("RESET", "VALUE"):
                resets[owner] = define
                if define.parameters and not check_ranges(define, register):
                    continue
                for index in register.indices():
                    value = define.value(*(index if define.parameters else ()))
                    if register.reset_at(index) != value:
                        expected = register.reset_at(index)
                        errors.append(f"{owner}{list(index) if index else ''}: header reset "
                                      f"{value:#x}, spec "
                                      f"{'undefined' if expected is None else hex(expected)}")
            else:
                field_name = suffix.rpartition("_")[0]
                kind = suffix.rpartition("_")[2]
                header_fields.setdefault((owner, field_name), {})[kind] = define.value()
                tokens[(owner, field_name)] = define.name[:-len(kind) - 1]
            continue
        if name in COUNTS:
            expected = len(registers[COUNTS[name]].indices())
            if define.value() != expected:
                errors.append(f"{name}: header {define.value()}, spec {expected}")
            continue
        if compare_extra(name, define, registers, facts, errors):
            continue
        enum = next((prefix for prefix in ENUM_PREFIXES if name.startswith(prefix)), None)
        if enum:
            header_fields.setdefault(("enum", enum), {})[name[len(enum):]] = define.value()
            continue
        errors.append(f"il_l1calo_regs.h:{define.line}: cannot tell what {define.name} states")

    # registers in one and not the other
    for name in registers:
        if name not in addressed:
            errors.append(f"{name}: in the specification, not in the header")
    for register in registers.values():
        expected = register.reset_at(register.indices()[0])
        if register.name not in resets and callable(register.reset) or \
                register.name not in resets and expected not in (0, None):
            errors.append(f"{register.name}: nonzero reset {expected:#x} not in the header")

    # fields
    matched_fields = {}
    for key, kinds in header_fields.items():
        if key[0] == "enum":
            errors += compare_enum(key[1], kinds, registers, facts)
            continue
        owner, name = key
        register = registers[owner]
        if set(kinds) != {"SHIFT", "MASK"}:
            errors.append(f"{owner}_{name}: header gives {sorted(kinds)}, not SHIFT and MASK")
            continue
        shift, mask = kinds["SHIFT"], kinds["MASK"]
        width = mask.bit_length() - shift
        if width <= 0 or mask != ((1 << width) - 1) << shift:
            errors.append(f"{owner}_{name}: mask {mask:#x} is not a field at bit {shift}")
            continue
        spec_field = match_field(register, name)
        twin = next((other for other, item in matched_fields.items()
                     if item is spec_field and other[0] == owner), None)
        if spec_field is not None and twin is not None:
            errors.append(f"{owner}_{name} and {owner}_{twin[1]}: two header fields for one "
                          f"field of the specification")
        matched_fields[key] = spec_field
        if spec_field is None:
            errors.append(f"{owner}.{name or '(value)'}: in the header, not in the specification")
        elif (spec_field.low, spec_field.width) != (shift, width):
            errors.append(f"{owner}.{name or '(value)'}: header bits {shift + width - 1}:{shift}, "
                          f"spec {spec_field.low + spec_field.width - 1}:{spec_field.low}")
    for register in registers.values():
        for item in register.fields:
            if item.width == 32:
                continue
            if register.name == "IRQ_ENABLE":
                continue
            if not any(key[0] == register.name and match_field(register, key[1]) is item
                       for key in header_fields):
                errors.append(f"{register.name}.{item.name or item.text or '(value)'}: in the "
                              f"specification, not in the header")
    if "reduced" in HEADER.read_text().lower():
        errors.append("the header mentions the reduced build, which this check does not read")
    fields = {tokens[key]: item for key, item in matched_fields.items() if item is not None}
    errors += compare_compiled(defines[0].evaluated if defines else {}, fields)
    return errors, len(defines)


def compare_compiled(evaluated, fields):
    """Compile the header with the C compiler and compare every value the check read from
    it, and the field helpers on every field, with what the compiled program prints."""
    compiler = shutil.which("cc")
    if compiler is None:
        raise Unreadable("no C compiler (cc) to compile il_l1calo_regs.h")
    checks = []
    for (name, arguments), value in sorted(evaluated.items()):
        call = f"IL_{name}" + (f"({', '.join(map(str, arguments))})" if arguments else "")
        checks.append((call, value, "the check's reading"))
    for token, item in sorted(fields.items()):
        for value in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 1):
            checks.append((f"IL_FIELD_GET({value:#x}u, IL_{token})",
                           value >> item.low & (1 << item.width) - 1, "the spec field"))
            checks.append((f"IL_FIELD_PUT(IL_{token}, {value:#x}u)",
                           value << item.low & item.mask, "the spec field"))
    program = ["#include <stdio.h>", '#include "il_l1calo_regs.h"', "", "int main(void)", "{"]
    program += [f'    printf("%lu\\n", (unsigned long)({call}));' for call, _, _ in checks]
    program += ["    return 0;", "}", ""]
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "regs.c"
        source.write_text("\n".join(program))
        binary = Path(folder) / "regs"
        build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                                "-I", str(HEADER.parent), "-o", str(binary), str(source)],
                               capture_output=True, text=True, timeout=120)
        if build.returncode:
            raise Unreadable(f"il_l1calo_regs.h does not compile: {build.stderr.strip()}")
        run = subprocess.run([str(binary)], capture_output=True, text=True, timeout=60)
    lines = run.stdout.split()
    if run.returncode or len(lines) != len(checks):
        raise Unreadable(f"the compiled header check printed {len(lines)} of {len(checks)} "
                         f"values, exit code {run.returncode}")
    errors = []
    for (call, wanted, source_name), text in zip(checks, lines):
        if int(text) != wanted:
            errors.append(f"{call}: compiled {int(text):#x}, {source_name} {wanted:#x}")
    return errors


def match_field(register, name):
    for item in register.fields:
        if item.named and item.name == name:
            return item
        if not item.named and name == "" and len(register.fields) == 1 and not item.text:
            return item
        if not item.named and name:
            alias = FIELD_ALIASES.get((register.name, name))
            if alias is not None:
                if alias == item.name or alias == item.text:
                    return item
                continue
            # words in parentheses qualify a field and never name it
            spec_words = words(re.sub(r"\([^()]*\)", "", item.text or item.name))
            header_words = words(name)
            if any(spec_words[start:start + len(header_words)] == header_words
                   for start in range(len(spec_words))):
                return item
    return None


def compare_enum(prefix, constants, registers, facts):
    errors = []
    owner, name = ENUM_PREFIXES[prefix]
    item = match_field(registers[owner], name)
    if item is None or not item.values:
        return [f"{prefix}*: the specification lists no values of {owner}.{name}"]
    matched = {}
    for constant, value in constants.items():
        spec_text = VALUE_ALIASES.get(constant)
        hits = [code for code, meaning in item.values.items()
                if (meaning == spec_text if spec_text else
                    set(words(constant)) <= set(words(meaning)))]
        if len(hits) != 1:
            errors.append(f"{prefix}{constant}: no single value of {owner}.{name} in the spec "
                          f"({item.values})")
        elif hits[0] != value:
            errors.append(f"{prefix}{constant}: header {value}, spec {hits[0]}")
        else:
            matched[hits[0]] = constant
    for code, meaning in item.values.items():
        if code not in matched:
            errors.append(f"{owner}.{name} value {code} ({meaning}): not in the header")
    return errors


def compare_extra(name, define, registers, facts, errors):
    """Header constants that are no register, field or reset: sizes, helpers and bounds."""
    sizes = facts["sizes"]

    def expect(label, got, wanted):
        if got != wanted:
            errors.append(f"{label}: header {got}, spec {wanted}")
        return True

    # the range comment of a helper is read only for the plane bits
    planes = range(1, sizes["PLANES"] + 1)
    plane_bits = ("PLANE_CTRL_ENABLE_PLANE", "SELFCHECK_STATUS_PLANE")
    if name in plane_bits and define.ranges:
        expect(f"{name} range in its comment", define.ranges.get(define.parameters[0]), planes)
    elif define.ranges:
        errors.append(f"{name}: the range in its comment is not compared")

    # the field helpers are compiled and compared in compare_compiled
    if name in ("FIELD_GET", "FIELD_PUT"):
        return define.parameters == {"FIELD_GET": ("value", "field"),
                                     "FIELD_PUT": ("field", "x")}[name]
    if name == "LINKS":
        return expect(name, define.value(), sizes["LINKS"])
    if name == "GEOM_GROUPS":
        return expect(name, define.value(), sizes["GROUPS"])
    if name in ("MON_BASE", "MON_LIMIT"):
        return expect(name, define.value(), facts["mon"][name.endswith("LIMIT")])
    if name in ("RO_BASE", "RO_LIMIT"):
        return expect(name, define.value(), facts["readout"][name.endswith("LIMIT")])
    if name == "COUNTER_MAX":
        return expect(name, define.value(), facts["counter_max"][0])
    if name == "LINK_STATUS_SKEW_NONE":
        return expect(name, define.value(), facts["skew_none"][0])
    if name == "IRQ_MASK":
        status = registers["IRQ_STATUS"].mask(sizes)
        expect("IRQ_MASK against IRQ_STATUS", define.value(), status)
        return expect("IRQ_MASK against IRQ_ENABLE", define.value(),
                      registers["IRQ_ENABLE"].mask(sizes))
    if name in plane_bits:
        if name == "PLANE_CTRL_ENABLE_PLANE":
            text = registers["PLANE_CTRL"].field("ENABLE").text
            expect(f"{name} field width", registers["PLANE_CTRL"].field("ENABLE").width,
                   sizes["PLANES"])
        else:
            text = registers["SELFCHECK_STATUS"].description
        if not re.search(r"\bbit p \u2212 1 (for|set when) plane p\b", text):
            errors.append(f"{name}: the specification does not give bit p \u2212 1 for plane p")
        for plane in planes:
            expect(f"{name}({plane})", define.value(plane), 1 << (plane - 1))
        return True
    bitmaps = {"LINK_MASK": ("LINKS", registers["LINK_MASK"]),
               "GEOM_MASK": ("GROUPS", registers["GEOM_MASK"])}
    for prefix, (size, register) in bitmaps.items():
        if name in (f"{prefix}_OF", f"{prefix}_BIT"):
            if not register.bitmap:
                errors.append(f"{name}: the specification gives {prefix} no bit rule")
                return True
            address = registers[prefix].address
            for item in range(sizes[size]):
                wanted = address(item // 32) if name.endswith("_OF") else 1 << (item % 32)
                expect(f"{name}({item})", define.value(item), wanted)
            return True
    if name == "GEOM_GROUP":
        for row, column in itertools.product(range(sizes["ROWS"] // 2), repeat=2):
            expect(f"{name}({row}, {column})", define.value(row, column),
                   facts["group"](row, column))
        return True
    return False


def compare_model(registers, facts, build):
    from ilmodel import geometry as geo
    from ilmodel import regs

    sizes = facts["sizes"]
    errors = []
    notes = []
    geo.use(build)
    try:
        control = {register.name: register for register in registers.values()
                   if register.table == "control"}
        shadow = {register.name: register for register in registers.values()
                  if register.table == "shadow"}

        # constants of the module
        for name, value in sorted(vars(regs).items()):
            if not name.isupper() or not isinstance(value, int) or isinstance(value, bool):
                continue
            if name in control:
                expect_model(errors, name, value, control[name].address())
            elif name in shadow:
                expect_model(errors, name, value, shadow[name].addresses()[0])
            elif name == "CHIP_ID":
                expect_model(errors, name, value, control["ID"].reset)
            elif name in ("MON_FIRST", "MON_LAST"):
                expect_model(errors, name, value, facts["mon"][name.endswith("LAST")])
            elif name in ("READOUT_FIRST", "READOUT_LAST"):
                expect_model(errors, name, value, facts["readout"][name.endswith("LAST")])
            else:
                owner = next((register for register in sorted(control, key=len, reverse=True)
                              if name.startswith(register + "_")), None)
                if owner is None and name.startswith("IRQ_"):
                    owner, name = "IRQ_STATUS", "IRQ_STATUS" + name[3:]
                item = match_field(control[owner], name[len(owner) + 1:]) if owner else None
                if item is None:
                    errors.append(f"regs.{name}: not a register or field of the specification")
                else:
                    expect_model(errors, name, value, item.mask)
        for register in control.values():
            for item in register.fields:
                if item.width == 32 or register.name == "IRQ_ENABLE" or len(register.fields) == 1:
                    continue
                label = (item.name or "_".join(words(item.text)[:2])).upper()
                prefix = "IRQ_" if register.name == "IRQ_STATUS" else register.name + "_"
                if not any(match_field(register, name[len(prefix):]) is item
                           for name in vars(regs) if name.isupper() and name.startswith(prefix)):
                    errors.append(f"{register.name}.{label}: in the specification, no constant "
                                  f"in regs.py")

        # control registers
        addresses = {register.address(): register for register in control.values()}
        if set(regs.CONTROL_MASK) != set(addresses):
            errors.append(f"CONTROL_MASK addresses {sorted(map(hex, regs.CONTROL_MASK))} differ "
                          f"from the specification's {sorted(map(hex, addresses))}")
        if set(regs.CONTROL) != set(addresses) or set(regs.CONTROL_RESET) != set(addresses):
            errors.append("CONTROL or CONTROL_RESET does not list the control registers")
        for address, register in addresses.items():
            expect_model(errors, f"CONTROL_MASK[{register.name}]", regs.CONTROL_MASK.get(address),
                         register.mask(sizes))
            expect_model(errors, f"CONTROL_RESET[{register.name}]",
                         regs.CONTROL_RESET.get(address), register.reset)
            expect_model(errors, f"NAMES[{address:#06x}]", regs.name(address), register.name)
            expect_model(errors, f"{register.name} in READ_ONLY", address in regs.READ_ONLY,
                         register.access == "RO")
            expect_model(errors, f"{register.name} in COUNTERS", address in regs.COUNTERS,
                         register.access == "RC")

        # shadow registers, those of the full build in every build
        table = regs.SHADOW
        if build != "full":
            full_registers, full_facts = read_spec("full")
            shadow = {register.name: register for register in full_registers.values()
                      if register.table == "shadow"}
            sizes = full_facts["sizes"]
        spec_shadow = {}
        for register in shadow.values():
            function = getattr(regs, register.name.lower(), None)
            for word, index in enumerate(register.indices()):
                address = register.address(*index)
                spec_shadow[address] = (register, index, word)
                if function is not None:
                    expect_model(errors, f"regs.{register.name.lower()}{index}", function(*index),
                                 address)
                elif register.variables:
                    errors.append(f"regs.{register.name.lower()}: missing")
                label = register.name + "".join(f"[{value}]" for value in index)
                expect_model(errors, f"NAMES[{address:#06x}]", regs.name(address), label)
        missing = set(spec_shadow) ^ set(table)
        for address in sorted(missing):
            where = "specification" if address in spec_shadow else "model"
            errors.append(f"shadow {address:#06x}: only in the {where}")
        for address, (mask, reset) in sorted(table.items()):
            if address not in spec_shadow:
                continue
            register, index, word = spec_shadow[address]
            label = regs.name(address)
            expect_model(errors, f"{label} implemented bits", mask, register.mask(sizes, word))
            expect_model(errors, f"{label} reset", reset, register.reset_at(index))

        # the part of the map of every word address
        kinds = {address: "control" for address in addresses}
        kinds.update((address, "shadow") for address in spec_shadow)
        wrong = []
        for address in range(0, 0x10000, 4):
            wanted = kinds.get(address, "unmapped")
            for part, (first, last) in (("mon", facts["mon"]), ("readout", facts["readout"])):
                if first <= address <= last:
                    wanted = part
            if regs.region_of(address) != wanted:
                wrong.append(f"{address:#06x} (model {regs.region_of(address)}, spec {wanted})")
        if wrong:
            errors.append(f"regs.region_of differs at {len(wrong)} addresses: "
                          f"{', '.join(wrong[:4])}")
    finally:
        geo.use("full")
    return errors, notes


# monitor.py constants of a field, as register, field and value (None for the field mask)
MONITOR_FIELDS = {
    "SPY_ARMED": ("SPY_STATUS", "ARMED", None),
    "SPY_DONE": ("SPY_STATUS", "DONE", None),
    "INJECT_ENABLE": ("INJECT_CTRL", "ENABLE", None),
    "INJECT_EVERY": ("INJECT_CTRL", "MODE", "every crossing"),
}

# sizes of monitor.py, as the register and index symbol they count (None for every index)
MONITOR_COUNTS = {
    "SPY_SLOTS": ("SPY_DATA", "q"),
    "SPY_LINKS": ("SPY_DATA", "n"),
    "SPY_WORDS": ("SPY_DATA", None),
    "PATTERN_WORDS": ("PATTERN", None),
}

# readout.py steps this counter on its own path, apart from COUNTERS
READOUT_COUNTERS_APART = {"RO_THROTTLE_COUNT"}


def spec_sentence(facts, pattern):
    match = re.search(pattern, facts["text"])
    if not match:
        raise Unreadable(f"interface.rst: cannot find '{pattern}'")
    return match


def monitoring_map(registers, facts, full_registers, full_facts, build):
    """address: (register, index, word, implemented bits or None, reset) of the readout and
    monitoring registers of a build."""
    sizes = facts["sizes"]
    last_link = spec_sentence(
        facts, r"In the reduced build the link registers, ``INJECT_SELECT`` bits and "
               r"``PATTERN`` words exist for links 0 to ``LINKS`` \u2212 1 \((\d+)\) only, and "
               r"the addresses of the others are unmapped\.")
    if build == "reduced" and int(last_link.group(1)) != sizes["LINKS"] - 1:
        raise Unreadable(f"interface.rst: the reduced build's last link {last_link.group(1)} "
                         f"is not LINKS - 1")
    spec_sentence(facts, r"``INJECT_SELECT\[1\]`` stays mapped and\s+reads 0 there, and so do "
                         r"the ``HOT_MAP`` words past the core towers\.")
    spec_sentence(facts, r"Planes that the build does not have read 0\.")
    compared = spec_sentence(facts, r"the region flag word of every plane p from (\d+) to "
                                    r"``PLANES`` is compared with that of plane 1\.")
    if len(full_registers["HOT_MAP"].indices()) != -(-full_facts["sizes"]["CORE"] ** 2 // 32):
        raise Unreadable("interface.rst: the HOT_MAP words do not cover the core towers")

    table = {}
    for register in registers.values():
        if register.table not in ("readout", "monitoring"):
            continue
        indices = register.indices()
        if register.name == "EG_RATE":
            # planes that the build does not have stay mapped and read 0
            indices = full_registers["EG_RATE"].indices()
        for word, index in enumerate(indices):
            if register.name == "SELFCHECK_STATUS":
                first = int(compared.group(1))
                mask = sum(1 << (plane - 1) for plane in range(first, sizes["PLANES"] + 1))
            elif register.fields or register.bitmap:
                mask = register.mask(sizes, word)
            elif register.access == "RC":
                mask = facts["counter_max"][0]
            else:
                mask = None
            table[register.address(*index)] = (register, index, word, mask,
                                               register.reset_at(index))
    return table


def compare_monitor(registers, facts, build):
    """The readout and monitoring registers of monitor.py and readout.py."""
    from ilmodel import geometry as geo
    from ilmodel import monitor as mon
    from ilmodel import readout

    errors = []
    notes = []
    full_registers, full_facts = read_spec("full") if build != "full" else (registers, facts)
    geo.use(build)
    try:
        table = monitoring_map(registers, facts, full_registers, full_facts, build)
        monitoring = {address: item for address, item in table.items()
                      if item[0].table == "monitoring"}
        unstated = sorted({item[0].name for item in monitoring.values() if item[3] is None})
        notes.append(f"the specification gives no bits of {', '.join(unstated)}, whose "
                     f"implemented bits are not compared")

        # monitor.py register table
        for address in sorted(set(monitoring) ^ set(mon.REGISTERS)):
            where = "specification" if address in monitoring else "model"
            errors.append(f"monitoring {address:#06x} ({mon.name(address)}): only in the {where}")
        for address, (register, index, word, mask, reset) in sorted(monitoring.items()):
            label = register.name + "".join(f"[{value}]" for value in index)
            expect_model(errors, f"monitor.name({address:#06x})", mon.name(address), label)
            entry = mon.REGISTERS.get(address)
            if entry is None:
                continue
            access, model_mask, model_reset = entry
            expect_model(errors, f"{label} access", access, register.access)
            if mask is not None:
                expect_model(errors, f"{label} implemented bits", model_mask, mask)
            expect_model(errors, f"{label} reset", model_reset, reset)

        # monitor.py constants, functions and sizes
        for register in registers.values():
            if register.table != "monitoring":
                continue
            addresses = {index: address for address, (item, index, _, _, _) in monitoring.items()
                         if item is register}
            first = addresses[min(addresses)]
            constant = getattr(mon, register.name, None)
            function = getattr(mon, register.name.lower(), None)
            if register.name == "LINK_CRC_COUNT":
                expect_model(errors, "monitor.LINK_BASE", mon.LINK_BASE, first)
            if constant is not None:
                expect_model(errors, f"monitor.{register.name}", constant, first)
            if function is not None:
                for index, address in sorted(addresses.items()):
                    expect_model(errors, f"monitor.{register.name.lower()}{index}",
                                 function(*index), address)
            if function is None and (register.variables or constant is None):
                kind = "function" if register.variables else "constant"
                errors.append(f"{register.name}: no {kind} in monitor.py")
            mask = register.mask(facts["sizes"])
            for suffix, wanted in (("RESET", register.reset), ("MASK", mask)):
                value = getattr(mon, f"{register.name}_{suffix}", None)
                if value is not None:
                    expect_model(errors, f"monitor.{register.name}_{suffix}", value, wanted)
        for name, (owner, field_name, meaning) in MONITOR_FIELDS.items():
            item = match_field(registers[owner], field_name)
            if item is None:
                errors.append(f"monitor.{name}: no field {owner}.{field_name} in the spec")
                continue
            wanted = item.mask
            if meaning is not None:
                codes = [code for code, text in item.values.items() if text == meaning]
                if len(codes) != 1:
                    errors.append(f"monitor.{name}: {owner}.{field_name} has no value "
                                  f"'{meaning}' in the spec")
                    continue
                wanted = codes[0] << item.low
            expect_model(errors, f"monitor.{name}", getattr(mon, name, None), wanted)
        for name, (owner, symbol) in MONITOR_COUNTS.items():
            indices = [item[1] for item in monitoring.values() if item[0].name == owner]
            if symbol is None:
                wanted = len(indices)
            else:
                wanted = len(registers[owner].ranges[symbol])
            expect_model(errors, f"monitor.{name}", getattr(mon, name, None), wanted)
        # the words that hold core towers, the others read 0
        expect_model(errors, "monitor.MAP_WORDS", mon.MAP_WORDS, -(-facts["sizes"]["CORE"] ** 2 // 32))
        pattern = registers["PATTERN"].address
        expect_model(errors, "monitor.LINK_STRIDE", mon.LINK_STRIDE,
                     (pattern(1, 0) - pattern(0, 0)) // 4)

        # readout.py
        spec_readout = {register.address(): register for register in registers.values()
                        if register.table == "readout"}
        expect_model(errors, "readout.NAMES addresses", [hex(key) for key in sorted(readout.NAMES)],
                     [hex(key) for key in sorted(spec_readout)])
        for address, register in sorted(spec_readout.items()):
            expect_model(errors, f"readout.NAMES[{address:#06x}]", readout.NAMES.get(address),
                         register.name)
            expect_model(errors, f"readout.{register.name}", getattr(readout, register.name, None),
                         address)
        counters = {register.name for register in spec_readout.values()
                    if register.access == "RC"}
        model_counters = {readout.NAMES.get(address, hex(address))
                          for address in readout.COUNTERS}
        expect_model(errors, "readout.COUNTERS", sorted(model_counters),
                     sorted(counters - READOUT_COUNTERS_APART))
        watermark = registers["RO_WATERMARK"]
        expect_model(errors, "readout.WATERMARK_MASK", readout.WATERMARK_MASK,
                     watermark.mask(facts["sizes"]))
        expect_model(errors, "readout.watermark_reset()", readout.watermark_reset(),
                     watermark.reset_at(()))
        expect_model(errors, "readout.COUNTER_MAX", readout.COUNTER_MAX, facts["counter_max"][0])
    finally:
        geo.use("full")
    return errors, notes


def expect_model(errors, label, got, wanted):
    if got != wanted:
        show = lambda value: hex(value) if isinstance(value, int) and not isinstance(value, bool) \
            else value
        errors.append(f"{label}: model {show(got)}, spec {show(wanted)}")


def check_header():
    registers, facts = read_spec("full")
    errors, _ = compare_header(registers, facts)
    assert not errors, "; ".join(errors)


def check_model_full():
    registers, facts = read_spec("full")
    errors, _ = compare_model(registers, facts, "full")
    assert not errors, "; ".join(errors)


def check_model_reduced():
    registers, facts = read_spec("reduced")
    errors, _ = compare_model(registers, facts, "reduced")
    assert not errors, "; ".join(errors)


def check_monitor_full():
    registers, facts = read_spec("full")
    errors, _ = compare_monitor(registers, facts, "full")
    assert not errors, "; ".join(errors)


def check_monitor_reduced():
    registers, facts = read_spec("reduced")
    errors, _ = compare_monitor(registers, facts, "reduced")
    assert not errors, "; ".join(errors)


def attempt(action):
    """The result of action, or None once the reason it could not run is printed."""
    try:
        return action()
    except Unreadable as error:
        print(f"error: {error}")
    except Exception:
        traceback.print_exc(file=sys.stdout)
    return None


def main():
    failed = False
    for build in ("full", "reduced"):
        spec = attempt(lambda: read_spec(build))
        if spec is None:
            failed = True
            break
        registers, facts = spec
        fields = sum(len(register.fields) for register in registers.values())
        print(f"spec, {build} build: {len(registers)} registers, {fields} fields")
        parts = [("model", lambda: compare_model(registers, facts, build)),
                 ("monitoring model", lambda: compare_monitor(registers, facts, build))]
        if build == "full":
            parts.insert(0, ("header", lambda: compare_header(registers, facts)))
        for label, compare in parts:
            result = attempt(compare)
            if result is None:
                failed = True
                continue
            errors, extra = result
            if label == "header":
                print(f"header: {extra} defines read")
            else:
                for note in extra:
                    print(f"note: {note}")
            for error in errors:
                print(f"mismatch {label} ({build}): {error}")
            print(f"{label} ({build}): {len(errors)} differences")
            failed |= bool(errors)
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
