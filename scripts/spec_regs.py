# ============================================================================
# spec_regs.py : ports and register tables of the interface specification
# ============================================================================

import re
from pathlib import Path

SPEC = Path("doc/interface.rst")
SPEC_INCLUDES = Path("doc/spec")


class SpecError(Exception):
    pass


# ---- Simple tables -------------------------------------------------------------

class Table:
    def __init__(self, title, path, line, header, rows, end=0):
        self.title = title
        self.end = end
        self.path = path
        self.line = line
        self.header = header
        self.rows = rows  # (line number, [cells])

    def where(self, line):
        return f"{self.path}:{line} ({self.title})"


def _columns(border):
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", border)]
    if not spans or set(border) - {"=", " "}:
        return None
    return spans


def _split(text, spans):
    # Every character between two columns must be blank; the last column may overflow.
    cells = []
    for index, (start, end) in enumerate(spans):
        last = index == len(spans) - 1
        if not last and text[end:spans[index + 1][0]].strip():
            return None
        cells.append((text[start:] if last else text[start:spans[index + 1][0]]).strip())
    if text[:spans[0][0]].strip():
        return None
    return cells


def read_tables(path):
    """Every simple table of a document with a title, by title."""
    lines = Path(path).read_text().splitlines()
    tables = {}
    index = 0
    while index < len(lines):
        match = re.match(r"\s*\.\. table:: (.+?)\s*$", lines[index])
        index += 1
        if not match:
            continue
        title = match.group(1)
        while index < len(lines) and not lines[index].strip():
            index += 1
        first = index
        indent = len(lines[index]) - len(lines[index].lstrip())
        spans = _columns(lines[index][indent:].rstrip())
        if spans is None:
            raise SpecError(f"{path}:{index + 1}: table '{title}' does not start with a border")
        borders = 0
        header = None
        rows = []
        while index < len(lines):
            text = lines[index][indent:].rstrip()
            number = index + 1
            index += 1
            if not text.strip():
                if borders == 3:
                    break
                continue
            if _columns(text) is not None:
                borders += 1
                if borders == 3:
                    break
                continue
            cells = _split(text, spans)
            if cells is None:
                raise SpecError(f"{path}:{number}: line of table '{title}' crosses a column border")
            if borders == 1:
                header = cells
            elif not cells[0] and rows:
                previous = rows[-1][1]
                for column, cell in enumerate(cells):
                    if cell:
                        previous[column] = f"{previous[column]} {cell}".strip()
            else:
                rows.append((number, cells))
        if borders != 3:
            raise SpecError(f"{path}:{first + 1}: table '{title}' is not closed")
        if title in tables:
            raise SpecError(f"{path}:{first + 1}: two tables named '{title}'")
        tables[title] = Table(title, path, first + 1, header, rows, index)
    return tables


def spec_tables():
    # Unit sections reuse titles such as Latencies, so a title found twice is kept as None.
    tables = {}
    for path in [SPEC] + sorted(SPEC_INCLUDES.glob("*.rst")):
        for title, table in read_tables(path).items():
            tables[title] = None if title in tables else table
    return tables


def need(tables, title):
    if title not in tables:
        raise SpecError(f"no table '{title}' in the specification")
    if tables[title] is None:
        raise SpecError(f"two tables named '{title}' in the specification")
    return tables[title]


def number(text):
    text = text.replace(",", "")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


# ---- Ports ------------------------------------------------------------------------

def ports(tables):
    table = need(tables, "Top-level ports")
    result = {}
    for line, cells in table.rows:
        name, direction, width = cells[0], cells[1], cells[2]
        if not re.fullmatch(r"[a-z][a-z0-9_]*", name) or direction not in ("in", "out") or \
                not re.fullmatch(r"\d+", width):
            raise SpecError(f"{table.where(line)}: row does not parse: {cells}")
        if name in result:
            raise SpecError(f"{table.where(line)}: port {name} listed twice")
        result[name] = (direction, int(width))
    return result


# ---- Fields ---------------------------------------------------------------------

class Field:
    def __init__(self, low, width, name, text):
        self.low = low
        self.width = width
        self.name = name  # upper-case key
        self.text = text

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low


def field_key(text):
    words = re.split(r"[^A-Za-z0-9]+", text.strip())
    return "_".join(word.upper() for word in words if word)


def _position(text, variables):
    # A position such as 4r+2 or 16+r; r takes the value given.
    expression = re.sub(r"(\d)([a-z])", r"\1*\2", text)
    if not re.fullmatch(r"[0-9a-z+*]+", expression):
        return None
    try:
        return int(eval(expression, {"__builtins__": {}}, variables))
    except Exception:
        return None


FIELD_TOKEN = re.compile(r"\[([^\]]+)\]\s*([^,;\[]*)")


def parse_fields(text, variables=None):
    """Bit fields written as [hi:lo] NAME or [n] description, in a table cell."""
    fields = []
    for match in FIELD_TOKEN.finditer(text):
        bits, rest = match.group(1), match.group(2).strip()
        parts = bits.split(":")
        if len(parts) > 2:
            return None
        values = [_position(part.strip(), variables or {}) for part in parts]
        if None in values:
            return None
        high, low = values[0], values[-1]
        if high < low or high > 31:
            return None
        # An upper-case word names the field, apart from an abbreviation that starts a description.
        named = re.match(r"([A-Z][A-Z0-9_]*)\b", rest)
        if named and named.group(1) not in ("PPS",):
            name = named.group(1)
        else:
            name = field_key(re.split(r",|\bat\b", rest)[0]) if rest else ""
        fields.append(Field(low, high - low + 1, name, rest))
    return fields


def field_table(tables, title):
    table = need(tables, title)
    fields = []
    for line, cells in table.rows:
        bits, name = cells[0], cells[1]
        match = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
        if not match or not re.fullmatch(r"[A-Z][A-Z0-9_]*|--", name):
            raise SpecError(f"{table.where(line)}: row does not parse: {cells}")
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        if name == "--":
            continue
        fields.append(Field(low, high - low + 1, name, cells[2]))
    _no_overlap(fields, table.title)
    return fields


def _no_overlap(fields, where):
    seen = 0
    for field in fields:
        if field.mask & seen:
            raise SpecError(f"{where}: field {field.name} overlaps another field")
        seen |= field.mask


# ---- Register map ------------------------------------------------------------------

ACCESS = ("RO", "RW", "W1C", "WO")


class Register:
    def __init__(self, name, offset, access, reset, fields, line, text):
        self.name = name
        self.offset = offset
        self.access = access
        self.reset = reset  # None when the table gives none (--)
        self.fields = fields
        self.line = line
        self.text = text
        self.low = None
        self.high = None
        self.clears_on_write = "any write clears" in text and access == "RW"
        self.group = name
        self.index = None

    @property
    def mask(self):
        if self.access == "WO":
            return 0
        mask = 0
        for field in self.fields:
            mask |= field.mask
        return mask

    def field(self, name):
        found = [f for f in self.fields if f.name == name]
        return found[0] if len(found) == 1 else None


def _reset_sentences(text):
    """Reset values given after the table, as in ``X`` resets to ``a``, ``b`` ... for rails 0 to 3."""
    found = {}
    flat = " ".join(text.split())
    for match in re.finditer(r"``([A-Z_]+)`` resets to ((?:``0x[0-9A-Fa-f]+``(?:, | and )?)+) for \w+ 0 to (\d+)\.",
                             flat):
        values = [int(v, 16) for v in re.findall(r"``(0x[0-9A-Fa-f]+)``", match.group(2))]
        if len(values) != int(match.group(3)) + 1:
            raise SpecError(f"reset sentence of {match.group(1)} gives {len(values)} values")
        found[match.group(1)] = values
    return found


def _unmapped_sentence(text):
    flat = " ".join(text.split())
    match = re.search(r"Offsets ((?:0x[0-9A-F]+(?: to 0x[0-9A-F]+)?(?:, | and )?)+) are\s+unmapped", flat)
    if not match:
        raise SpecError("no sentence that lists the unmapped offsets after the register map")
    words = set()
    for item in re.findall(r"0x[0-9A-F]+(?: to 0x[0-9A-F]+)?", match.group(1)):
        ends = [int(v, 16) for v in item.split(" to ")]
        words.update(range(ends[0], ends[-1] + 1, 4))
    return words


RANGE = re.compile(r",\s*(\d[\d,]*)(?:\s*\([a-z ]+\))?\s+to\s+(\d[\d,]*)\s*$")


def registers(tables, rails):
    """Every word of the register map, with arrays expanded, in offset order."""
    table = need(tables, "Register map")
    # The paragraph after the table gives the resets it leaves out and the unmapped words.
    after = "\n".join(Path(table.path).read_text().splitlines()[table.end:table.end + 12])
    resets_after = _reset_sentences(after)
    status = field_table(tables, "STATUS fields")
    irq = field_table(tables, "IRQ_STATUS fields")
    named = {"STATUS": status, "IRQ_STATUS": irq}

    words = []
    by_group = {}
    for line, cells in table.rows:
        offset_text, name, access, reset_text, fields_text = cells
        where = table.where(line)
        if not re.fullmatch(r"0x[0-9A-F]{3}", offset_text) or access not in ACCESS:
            raise SpecError(f"{where}: row does not parse: {cells}")
        offset = int(offset_text, 16)
        array = re.fullmatch(r"([A-Z][A-Z0-9_]*?)(\d+)\.\.(\d+)", name)
        if array:
            group, first, last = array.group(1), int(array.group(2)), int(array.group(3))
            at = re.search(r"at (0x[0-9A-F]+) \+ 4([a-z])\b", fields_text)
            if first != 0 or not at or int(at.group(1), 16) != offset:
                raise SpecError(f"{where}: array {name} without 'at {offset_text} + 4x'")
            names = [f"{group}{index}" for index in range(last + 1)]
        elif re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
            group = name
            count = re.match(r"(\d+) words at (0x[0-9A-F]+) \+ 4([a-z])\b", fields_text)
            if count:
                if int(count.group(2), 16) != offset:
                    raise SpecError(f"{where}: {name} placed at {count.group(2)}")
                names = [f"{name}[{index}]" for index in range(int(count.group(1)))]
            else:
                names = [name]
        else:
            raise SpecError(f"{where}: register name '{name}' does not parse")

        if fields_text == "see below":
            if name not in named:
                raise SpecError(f"{where}: fields of {name} 'see below' but no '{name} fields' table")
            fields = named[name]
        elif re.fullmatch(r"same bits as [A-Z_]+", fields_text):
            source = fields_text.split()[-1]
            if source not in named:
                raise SpecError(f"{where}: no field table for {source}")
            fields = named[source]
        elif re.fullmatch(r"as [A-Z0-9_]+", fields_text):
            source = fields_text.split()[-1]
            if source not in by_group:
                raise SpecError(f"{where}: {source} is not listed above {name}")
            fields = by_group[source][0].fields
        elif "[" in fields_text:
            fields = parse_fields(fields_text, {"r": 0})
            # Positions that name the rail r are expanded over every rail.
            if fields is not None and re.search(r"\[[^\]]*\dr|\[[^\]]*\+r", fields_text):
                fields = []
                for rail in range(rails):
                    part = parse_fields(fields_text, {"r": rail})
                    if part is None:
                        break
                    for field in part:
                        field.name = f"{field.name}{rail}" if re.search(r"\br\b", field.text) else field.name
                    fields += part
            if not fields:
                raise SpecError(f"{where}: fields '{fields_text}' do not parse")
        else:
            fields = [Field(0, 32, field_key(fields_text.split(",")[0].split(";")[0]), fields_text)]
        _no_overlap(fields, where)

        if reset_text == "see below":
            if group not in resets_after or len(resets_after[group]) != len(names):
                raise SpecError(f"{where}: reset of {name} is 'see below' but no sentence gives it")
            resets = resets_after[group]
        elif reset_text == "--":
            resets = [None] * len(names)
        elif re.fullmatch(r"0x[0-9A-F]+|\d[\d,]*", reset_text):
            resets = [number(reset_text)] * len(names)
        else:
            raise SpecError(f"{where}: reset '{reset_text}' does not parse")

        low = high = None
        found = RANGE.search(fields_text)
        if found and access == "RW":
            low, high = number(found.group(1)), number(found.group(2))

        group_words = []
        for index, word_name in enumerate(names):
            register = Register(word_name, offset + 4 * index, access, resets[index], fields, line, fields_text)
            register.low, register.high = low, high
            register.group = group
            register.index = index if len(names) > 1 else None
            if register.reset is not None and register.reset & ~register.mask & 0xFFFFFFFF and access != "WO":
                raise SpecError(f"{where}: reset 0x{register.reset:X} of {word_name} outside its fields")
            group_words.append(register)
        by_group[group] = group_words
        words += group_words

    offsets = {}
    for register in words:
        if register.offset in offsets:
            raise SpecError(f"register map: {register.name} and {offsets[register.offset].name} "
                            f"share offset 0x{register.offset:03X}")
        if register.offset > 0xFFC:
            raise SpecError(f"register map: {register.name} beyond the 12-bit space")
        offsets[register.offset] = register
    ordered = sorted(words, key=lambda r: r.offset)

    # The offsets named unmapped must be exactly the words the table leaves out.
    unmapped = _unmapped_sentence(after)
    gaps = set(range(0, 0x1000, 4)) - set(offsets)
    if unmapped != gaps:
        missing = sorted(gaps - unmapped)[:4]
        extra = sorted(unmapped - gaps)[:4]
        raise SpecError(f"register map: unmapped offsets in the text differ from the table gaps "
                        f"(gaps not named: {[hex(v) for v in missing]}, named but mapped: {[hex(v) for v in extra]})")
    return ordered, by_group


def opcodes(tables):
    table = need(tables, "COMMAND opcodes")
    result = {}
    for line, cells in table.rows:
        if not re.fullmatch(r"0x[0-9A-F]{2}", cells[0]) or not re.fullmatch(r"[A-Z][A-Z0-9_]*", cells[1]):
            raise SpecError(f"{table.where(line)}: row does not parse: {cells}")
        result[cells[1]] = int(cells[0], 16)
    return result


def code_table(tables, title, code_pattern=r"0x[0-9A-F]{2}|\d+"):
    """Tables of a code and a name in their first two columns."""
    table = need(tables, title)
    result = {}
    for line, cells in table.rows:
        if not re.fullmatch(code_pattern, cells[0]) or not re.fullmatch(r"[A-Z][A-Z0-9_]*", cells[1]):
            raise SpecError(f"{table.where(line)}: row does not parse: {cells}")
        if cells[1] in result:
            raise SpecError(f"{table.where(line)}: {cells[1]} listed twice")
        result[cells[1]] = number(cells[0])
    return result


def upload_fields(tables):
    return field_table(tables, "UPLOAD_STATUS fields")


def load():
    """The parsed specification: ports, registers, field tables and codes."""
    tables = spec_tables()
    port_map = ports(tables)
    rails = port_map["rail_en"][1] if "rail_en" in port_map else 0
    if not rails:
        raise SpecError("no rail_en port, so the rail count is unknown")
    words, groups = registers(tables, rails)
    return {
        "tables": tables,
        "ports": port_map,
        "registers": words,
        "groups": groups,
        "opcodes": opcodes(tables),
        "status": field_table(tables, "STATUS fields"),
        "irq": field_table(tables, "IRQ_STATUS fields"),
        "upload": upload_fields(tables),
        "log_codes": code_table(tables, "Event-log codes"),
        "rail_states": code_table(tables, "Rail states"),
        "rails": rails,
    }
