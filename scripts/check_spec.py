#!/usr/bin/env python3
# ============================================================================
# check_spec.py : RTL, headers and model against the interface specification
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import spec_regs  # noqa: E402
from spec_regs import SpecError  # noqa: E402

TOP_RTL = Path("rtl/top/brn_top.v")
DEFS = Path("rtl/include/brn_defs.vh")
SYS_RTL = Path("rtl/sys")
C_HEADER = Path("sw/include/brn_regs.h")
TB_HEADER = Path("dv/common/brn_tb_regs.h")
MODEL = Path("dv/unit/sys/sys_model.h")

CHECKS = ("spec_tables", "ports", "rtl_addresses", "rtl_decode", "rtl_fields", "c_header", "tb_header", "model")


class Report:
    def __init__(self):
        self.problems = {name: [] for name in CHECKS}
        self.counts = {name: 0 for name in CHECKS}

    def expect(self, check, where, spec, other, what=""):
        self.counts[check] += 1
        if spec != other:
            self.problems[check].append(f"{where}: spec says {show(spec)}, {what or 'other'} says {show(other)}")

    def fail(self, check, text):
        self.counts[check] += 1
        self.problems[check].append(text)

    def ok(self, check):
        self.counts[check] += 1


def show(value):
    if value is None:
        return "nothing"
    if isinstance(value, int) and value > 9:
        return f"0x{value:X}"
    return str(value)


# ---- Verilog values ------------------------------------------------------------------

def verilog_number(text):
    match = re.fullmatch(r"(\d+)?'([hdbHDB])([0-9A-Fa-f_]+)", text.strip())
    if match:
        return int(match.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(2).lower()])
    return int(text.strip())


def read_defines(path):
    defines = {}
    for line in path.read_text().splitlines():
        match = re.match(r"\s*`define\s+(\w+)\s+(.+?)\s*(//.*)?$", line)
        if match and "(" not in match.group(1):
            defines[match.group(1)] = match.group(2)
    return defines


def verilog_eval(text, defines, names=None):
    """Value of a constant expression with `defines, sized literals and the names given."""
    expression = text
    for _ in range(10):
        expanded = re.sub(r"`(\w+)", lambda m: f"({defines[m.group(1)]})", expression)
        if expanded == expression:
            break
        expression = expanded
    expression = re.sub(r"(\d+)?'([hdbHDB])([0-9A-Fa-f_]+)", lambda m: str(verilog_number(m.group(0))), expression)
    for name, value in (names or {}).items():
        expression = re.sub(rf"\b{name}\b", str(value), expression)
    expression = expression.replace("&&", " and ").replace("||", " or ").replace("!", " not ")
    expression = expression.replace(" not =", "!=")
    return eval(f"({' '.join(expression.split())})", {"__builtins__": {}}, {})


def width_of(range_text, defines, names=None):
    high, low = range_text.split(":")
    return verilog_eval(high, defines, names) - verilog_eval(low, defines, names) + 1


# ---- Ports ------------------------------------------------------------------------

def check_ports(report, spec, defines):
    text = TOP_RTL.read_text()
    header = re.search(r"module brn_top\s*\((.*?)\);", text, re.S)
    if not header:
        report.fail("ports", f"{TOP_RTL}: no port list")
        return
    rtl = {}
    for line in header.group(1).splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        match = re.fullmatch(r"(input|output)\s+wire\s*(?:\[([^\]]+)\])?\s*(\w+)\s*,?", line)
        if not match:
            report.fail("ports", f"{TOP_RTL}: port line does not parse: {line}")
            continue
        width = width_of(match.group(2), defines) if match.group(2) else 1
        rtl[match.group(3)] = ("in" if match.group(1) == "input" else "out", width)
    for name, (direction, width) in spec["ports"].items():
        if name not in rtl:
            report.fail("ports", f"port {name}: spec lists it, brn_top has none")
            continue
        report.expect("ports", f"port {name} direction", direction, rtl[name][0], "brn_top")
        report.expect("ports", f"port {name} width", width, rtl[name][1], "brn_top")
    for name in rtl:
        if name not in spec["ports"]:
            report.fail("ports", f"port {name}: brn_top has it, spec lists none")


# ---- RTL of the system unit --------------------------------------------------------------

# Address constants of a span that the specification does not name as one array
RTL_SPANS = {
    "ACT": ("ACT_FEAT", "SEL_COUNTERS"),  # the gate and select counters after ACT_TICKS
    "PAGE": ("PAGE_BUFFER[0]", "PAGE_BUFFER[63]"),
    "MEM_ERR": ("MEM_ERR0", "MEM_ERR9"),
    "CHAN_STEP": ("CHAN_STEP0", "CHAN_STEP7"),
}


def rtl_sources():
    return {path: path.read_text() for path in sorted(SYS_RTL.glob("*.v"))}


def address_constants(report, sources, by_name):
    """ADDR_* constants of every system unit file, checked, then returned by name."""
    constants = {}
    for path, text in sources.items():
        for match in re.finditer(r"localparam\s+\[ADDR_W-1:0\]\s+ADDR_(\w+)\s*=\s*([^;]+);", text):
            name, value = match.group(1), verilog_number(match.group(2))
            where = f"{path}: ADDR_{name}"
            span = re.fullmatch(r"(\w+?)_(FIRST|LAST)", name)
            if name in by_name:
                want = by_name[name].offset
            elif f"{name}0" in by_name:
                want = by_name[f"{name}0"].offset
            elif span and span.group(1) in RTL_SPANS:
                first, last = RTL_SPANS[span.group(1)]
                want = by_name[first if span.group(2) == "FIRST" else last].offset
            else:
                report.fail("rtl_addresses", f"{where} names no register of the spec")
                continue
            report.expect("rtl_addresses", where, want, value, "RTL")
            if name in constants and constants[name] != value:
                report.fail("rtl_addresses", f"{where} differs between files")
            constants[name] = value
    if not constants:
        report.fail("rtl_addresses", f"no ADDR_ constants in {SYS_RTL}")
    return constants


def module_widths(text, defines, params):
    """Widths of the ports, wires and registers declared in one module."""
    widths = {}
    for match in re.finditer(r"(?:input|output|wire|reg)\s+(?:wire\s+|reg\s+)?(?:\[([^\]]+)\])?\s*(\w+)\s*[,;=)\n]",
                             text):
        try:
            widths[match.group(2)] = width_of(match.group(1), defines, params) if match.group(1) else 1
        except Exception:
            continue
    return widths


def split_top(text, separator=","):
    parts, depth, current = [], 0, ""
    for char in text:
        depth += char in "({["
        depth -= char in ")}]"
        if char == separator and depth == 0:
            parts.append(current.strip())
            current = ""
        else:
            current += char
    parts.append(current.strip())
    return parts


def value_mask(expression, widths, constants):
    """Bits an rd_data expression can set, or None when it does not parse."""
    expression = expression.strip()
    if expression in constants:
        return 0xFFFFFFFF
    items = split_top(expression[1:-1]) if expression.startswith("{") else [expression]
    mask = 0
    for item in items:
        zero = re.fullmatch(r"(\d+)'[bdh]0+", item)
        plain = re.fullmatch(r"(\w+)", item)
        part = re.fullmatch(r"(\w+)\[(\d+):(\d+)\]", item)
        bit = re.fullmatch(r"(\w+)\[(\d+)\]", item)
        indexed = re.fullmatch(r"(\w+)\[[^\]]+\+:(\d+)\]", item)
        masked = re.fullmatch(r"(\w+)\s*&\s*(\d+)'h([0-9A-Fa-f]+)", item)
        boolean = re.search(r"&&|==", item)
        if zero:
            width, bits = int(zero.group(1)), 0
        elif masked:
            width, bits = int(masked.group(2)), int(masked.group(3), 16)
        elif part:
            width = int(part.group(2)) - int(part.group(3)) + 1
            bits = (1 << width) - 1
        elif bit or boolean:
            width, bits = 1, 1
        elif indexed:
            width = int(indexed.group(2))
            bits = (1 << width) - 1
        elif plain and plain.group(1) in widths:
            width = widths[plain.group(1)]
            bits = (1 << width) - 1
        else:
            return None
        mask = (mask << width) | bits
    return mask


def check_read_mux(report, sources, by_name, constants, words, defines):
    path = SYS_RTL / "brn_sys_read.v"
    text = sources.get(path, "")
    case = re.search(r"case \(rd_addr\)(.*?)endcase", text, re.S)
    if not case:
        report.fail("rtl_fields", f"{path}: no read multiplexer")
        return
    widths = module_widths(text, defines, {"INDEX_W": 10})
    values = {name: verilog_number(v) for name, v in
              re.findall(r"localparam \[31:0\] (\w+_VALUE) = ([^;]+);", text)}
    body = case.group(1)
    default = body[body.index("default:"):]
    items = dict(re.findall(r"^\s*ADDR_(\w+):\s*rd_data = (.+?);", body[:body.index("default:")], re.M))
    branches = re.findall(r"if \((.+?)\) begin\s*rd_data = (.+?);", default, re.S)
    page = re.search(r"wire rd_page = (.+?);", text)
    if not items or not branches or not page:
        report.fail("rtl_fields", f"{path}: read multiplexer does not parse")
        return
    names = {f"ADDR_{k}": v for k, v in constants.items()}

    def condition(text_condition, address):
        text_condition = text_condition.replace("rd_page", f"({page.group(1)})")
        return verilog_eval(text_condition, defines, dict(names, rd_addr=address))

    item_offsets = {}
    for name in items:
        if f"ADDR_{name}" not in names:
            report.fail("rtl_fields", f"{path}: case item ADDR_{name} is no known constant")
        else:
            item_offsets[names[f"ADDR_{name}"]] = items[name]
    for register in words:
        expression = item_offsets.get(register.offset)
        if expression is None:
            for branch_condition, branch_value in branches:
                if condition(branch_condition, register.offset):
                    expression = branch_value
                    break
        where = f"{path}: read of {register.name}"
        if expression is None:
            report.expect("rtl_fields", where + " bits", register.mask, 0, "RTL")
            continue
        mask = value_mask(expression, widths, values)
        if mask is None:
            report.fail("rtl_fields", f"{where}: value '{expression}' does not parse")
            continue
        # A word passed whole from another unit is checked at the top level, bit by bit.
        whole = re.fullmatch(r"\w+", expression) and widths.get(expression) == 32 and register.access == "RO"
        if whole and register.mask & ~mask == 0:
            report.ok("rtl_fields")
        else:
            report.expect("rtl_fields", where + " bits", register.mask, mask, "RTL")
        if expression in values:
            report.expect("rtl_fields", where + " value", register.reset, values[expression], "RTL")


def check_decode(report, sources, constants, words, defines):
    path = SYS_RTL / "brn_sys_regs.v"
    text = sources.get(path, "")
    names = {f"ADDR_{k}": v for k, v in constants.items()}
    mapped = re.search(r"function mapped;.*?mapped = (.+?);\s*end", text, re.S)
    read_only = re.search(r"wr_read_only = 1'b0;\s*case \(wr_addr\)(.*?):\s*wr_read_only = 1'b1;\s*default:\s*"
                          r"wr_read_only = (.+?);\s*endcase", text, re.S)
    ranges = dict(re.findall(r"ADDR_(\w+):\s*wr_out_of_range = !in_range\(wr_data, ([^)]+)\);", text))
    scrub = {k: verilog_eval(v, read_defines(DEFS)) for k, v in
             re.findall(r"localparam \[31:0\] (SCRUB_\w+) = ([^;]+);", text)}
    if not mapped or not read_only or not ranges:
        report.fail("rtl_decode", f"{path}: address decode does not parse")
        return
    by_offset = {r.offset: r for r in words}
    for address in range(0, 0x1000, 4):
        is_mapped = bool(verilog_eval(mapped.group(1), defines, dict(names, addr=address)))
        report.expect("rtl_decode", f"{path}: offset 0x{address:03X} mapped", address in by_offset, is_mapped, "RTL")
    listed = {names.get(name.strip()) for name in read_only.group(1).split(",")}
    if None in listed:
        report.fail("rtl_decode", f"{path}: read-only list names an unknown constant")
    for register in words:
        rtl_read_only = register.offset in listed or bool(
            verilog_eval(read_only.group(2), defines, dict(names, wr_addr=register.offset)))
        report.expect("rtl_decode", f"{path}: {register.name} read-only", register.access == "RO", rtl_read_only,
                      "RTL")
    by_name = {r.name: r for r in words}
    for name, arguments in ranges.items():
        register = by_name.get(name)
        if register is None:
            report.fail("rtl_decode", f"{path}: range check of ADDR_{name}, no such register")
            continue
        low, high = [scrub[a.strip()] if a.strip() in scrub else verilog_number(a) for a in arguments.split(",")]
        report.expect("rtl_decode", f"{path}: range of {name}", (register.low, register.high), (low, high), "RTL")
    for register in words:
        if register.high is not None and register.name not in ranges:
            report.fail("rtl_decode", f"{path}: {register.name} has the range {register.low} to {register.high} "
                                      f"in the spec, RTL checks none")


def code_words(text):
    """Codes written in a table cell as '0 none, 1 ERASE, 2 PROGRAM'."""
    return {field_key: int(code) for code, field_key in
            ((c, spec_regs.field_key(n)) for c, n in re.findall(r"\b(\d) ([A-Za-z][A-Za-z_ -]*?)(?=,|\)|$)", text))}


def check_rtl_fields(report, spec, sources, by_name, defines):
    status = {f.name: f for f in spec["status"]}
    irq = {f.name: f for f in spec["irq"]}

    # Interrupt bits
    sys_text = sources.get(SYS_RTL / "brn_sys.v", "")
    found = re.findall(r"localparam IRQ_(\w+) = (\d+);", sys_text)
    if not found:
        report.fail("rtl_fields", "brn_sys.v: no IRQ_ bit constants")
    for name, bit in found:
        if name not in irq:
            report.fail("rtl_fields", f"brn_sys.v: IRQ_{name} is no IRQ_STATUS field of the spec")
        else:
            report.expect("rtl_fields", f"brn_sys.v: IRQ_{name} bit", (irq[name].low, irq[name].width), (int(bit), 1),
                          "RTL")
    for name in irq:
        if name not in dict(found):
            report.fail("rtl_fields", f"IRQ_STATUS.{name}: no IRQ_{name} constant in brn_sys.v")

    # STATUS word, most significant item first
    read_text = sources.get(SYS_RTL / "brn_sys_read.v", "")
    word = re.search(r"wire \[31:0\] status_word = \{(.*?)\};", read_text, re.S)
    widths = module_widths(read_text, defines, {"INDEX_W": 10})
    signals = {
        "init_seen": "INIT_DONE", "processing_en": "ACTIVE", "cfg_busy": "CFG_BUSY", "cur_source": "SOURCE",
        "classifier_paused": "PAUSED", "cur_parity": "PARITY", "cur_bank": "BANK", "swap_pending": "SWAP_PENDING",
        "deferred": "DEFERRED", "upload_busy": "UPLOAD_BUSY",
    }
    if not word:
        report.fail("rtl_fields", "brn_sys_read.v: no status_word")
    else:
        items = split_top(word.group(1))
        position = 32
        seen = set()
        for item in items:
            width = value_mask(item, widths, {})
            if width is None:
                report.fail("rtl_fields", f"brn_sys_read.v: status item '{item}' does not parse")
                return
            size = width.bit_length() if width else int(item.split("'")[0])
            position -= size
            if re.fullmatch(r"\d+'d0", item):
                continue
            if item in signals:
                name = signals[item]
            elif item == f"irq_status[{irq['SCRUB_SLOW'].low}]":
                name = "SCRUB_SLOW"
            elif "SAFE" in item:
                name = "SAFE_MODE"
            else:
                report.fail("rtl_fields", f"brn_sys_read.v: status item '{item}' names no STATUS field")
                continue
            seen.add(name)
            report.expect("rtl_fields", f"brn_sys_read.v: STATUS.{name} position",
                          (status[name].low, status[name].width), (position, size), "RTL")
        if position != 0:
            report.fail("rtl_fields", f"brn_sys_read.v: status_word is {32 - position} bits wide")
        for name in status:
            if name not in seen:
                report.fail("rtl_fields", f"STATUS.{name}: not in the RTL status word")

    # Opcodes of the command decode and of the shared definitions
    command_text = sources.get(SYS_RTL / "brn_sys_command.v", "")
    opcodes = spec["opcodes"]
    uploads = [opcodes[name] for name in ("ERASE", "PROGRAM", "STAGE", "FLASH_CRC")]
    found = dict(re.findall(r"localparam \[7:0\] OP_(\w+) = ([^;]+);", command_text))
    for name, value in found.items():
        value = verilog_number(value)
        if name == "UPLOAD_FIRST":
            report.expect("rtl_fields", "brn_sys_command.v: OP_UPLOAD_FIRST", min(uploads), value, "RTL")
        elif name == "UPLOAD_LAST":
            report.expect("rtl_fields", "brn_sys_command.v: OP_UPLOAD_LAST", max(uploads), value, "RTL")
        elif name in opcodes:
            report.expect("rtl_fields", f"brn_sys_command.v: OP_{name}", opcodes[name], value, "RTL")
        else:
            report.fail("rtl_fields", f"brn_sys_command.v: OP_{name} is no opcode of the spec")
    if sorted(uploads) != list(range(min(uploads), max(uploads) + 1)):
        report.fail("rtl_fields", "upload opcodes are not one span, so OP_UPLOAD_FIRST to _LAST cannot hold them")
    for name in ("REBOOT", "RAIL_CLEAR", "RAIL_NOTICE"):
        if name not in found:
            report.fail("rtl_fields", f"opcode {name}: no OP_{name} in brn_sys_command.v")
    dead = re.search(r"localparam \[2:0\] RAIL_STATE_DEAD = ([^;]+);", command_text)
    if dead:
        report.expect("rtl_fields", "brn_sys_command.v: RAIL_STATE_DEAD", spec["rail_states"]["DEAD"],
                      verilog_number(dead.group(1)), "RTL")

    for name in ("ERASE", "PROGRAM", "STAGE", "FLASH_CRC"):
        define = f"BRN_OP_{name}"
        if define not in defines:
            report.fail("rtl_fields", f"brn_defs.vh: no {define}")
        else:
            report.expect("rtl_fields", f"brn_defs.vh: {define}", opcodes[name], verilog_eval(defines[define], defines),
                          "RTL")

    # UPLOAD_STATUS fields and codes
    upload = {f.name: f for f in spec["upload"]}
    for name, field in upload.items():
        define = f"BRN_UPL_ST_{name}"
        if define not in defines:
            report.fail("rtl_fields", f"UPLOAD_STATUS.{name}: no {define} in brn_defs.vh")
            continue
        bits = [int(v) for v in defines[define].split(":")]
        report.expect("rtl_fields", f"brn_defs.vh: {define}", (field.low + field.width - 1, field.low),
                      (bits[0], bits[-1]), "RTL")
    commands = code_words(upload["COMMAND"].text)
    results = code_words(upload["RESULT"].text)
    aliases = {"CRC": "FLASH_CRC", "PB_UE": "PAGE_BUFFER_UNCORRECTABLE", "TIMEOUT": "FLASH_TIME_OUT"}
    for define, value in defines.items():
        match = re.fullmatch(r"BRN_UPL_(CMD|RESULT)_(\w+)", define)
        if not match:
            continue
        codes = commands if match.group(1) == "CMD" else results
        name = aliases.get(match.group(2), match.group(2))
        if name not in codes:
            report.fail("rtl_fields", f"brn_defs.vh: {define} names no code of UPLOAD_STATUS")
        else:
            report.expect("rtl_fields", f"brn_defs.vh: {define}", codes[name], verilog_eval(value, defines), "RTL")

    # Source codes, log codes and memory kinds
    sources_codes = {k.split("_")[0]: v for k, v in code_words(status["SOURCE"].text).items()}
    for name in ("NONE", "A", "B", "SAFE"):
        define = f"BRN_SOURCE_{name}"
        report.expect("rtl_fields", f"brn_defs.vh: {define}", sources_codes.get(name),
                      verilog_eval(defines[define], defines) if define in defines else None, "RTL")
    for name, code in spec["log_codes"].items():
        define = f"BRN_EV_{name}"
        report.expect("rtl_fields", f"brn_defs.vh: {define}", code,
                      verilog_eval(defines[define], defines) if define in defines else None, "RTL")
    kinds = spec_regs.code_table(spec["tables"], "Memory kinds", r"\d+")
    for name, kind in kinds.items():
        report.expect("rtl_fields", f"brn_defs.vh: {name}", kind,
                      verilog_eval(defines[name], defines) if name in defines else None, "RTL")
    for define in defines:
        if re.fullmatch(r"BRN_MEM_\w+", define) and define != "BRN_MEM_KIND_W" and define not in kinds:
            report.fail("rtl_fields", f"brn_defs.vh: {define} is no include name of the Memory kinds table")
    report.expect("rtl_fields", "brn_defs.vh: BRN_NUM_MEM_KINDS", len(kinds),
                  verilog_eval(defines["BRN_NUM_MEM_KINDS"], defines), "RTL")
    report.expect("rtl_fields", "brn_defs.vh: BRN_PB_WORDS", len(spec["groups"]["PAGE_BUFFER"]),
                  verilog_eval(defines["BRN_PB_WORDS"], defines), "RTL")
    scrub_period = by_name["SCRUB_PERIOD"]
    for suffix, want in (("MIN", scrub_period.low), ("MAX", scrub_period.high), ("RESET", scrub_period.reset)):
        report.expect("rtl_fields", f"brn_defs.vh: BRN_SCRUB_PERIOD_{suffix}", want,
                      verilog_eval(defines[f"BRN_SCRUB_PERIOD_{suffix}"], defines), "RTL")
    for name in ("RAW_RATE", "RAW_BURST", "SPI_DIV", "FLASH_TIMEOUT"):
        report.expect("rtl_fields", f"brn_defs.vh: BRN_{name}_RESET", by_name[name].reset,
                      verilog_eval(defines[f"BRN_{name}_RESET"], defines), "RTL")


# ---- C header ------------------------------------------------------------------------

def c_defines(path):
    """Object-like and function-like #defines of a C header, continuation lines joined."""
    text = path.read_text().replace("\\\n", " ")
    objects, functions = {}, {}
    for line in text.splitlines():
        match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", line)
        if not match or match.group(1).endswith("_H"):
            continue
        body = re.sub(r"/\*.*?\*/", "", match.group(4)).strip()
        if match.group(2):
            functions[match.group(1)] = ([a.strip() for a in match.group(3).split(",")], body)
        else:
            objects[match.group(1)] = body
    return objects, functions


def c_eval(text, objects, functions, arguments=None):
    expression = text
    for name, value in (arguments or {}).items():
        expression = re.sub(rf"\b{name}\b", str(value), expression)
    def call(match):
        parameters, body = functions[match.group(1)]
        values = [v.strip() for v in match.group(2).split(",")]
        for parameter, value in zip(parameters, values):
            body = re.sub(rf"\b{parameter}\b", value if re.fullmatch(r"\w+", value) else f"({value})", body)
        return f"({body})"

    for _ in range(10):
        expanded = re.sub(r"\b(BRN_\w+)\(([^()]*)\)", lambda m: call(m) if m.group(1) in functions else m.group(0),
                          expression)
        expanded = re.sub(r"\b(BRN_\w+)\b(?!\()", lambda m: f"({objects[m.group(1)]})" if m.group(1) in objects
                          else m.group(1), expanded)
        if expanded == expression:
            break
        expression = expanded
    expression = re.sub(r"\((?:unsigned(?: long)?)\)", "", expression)
    expression = expression.replace("&", " & ").replace("|", " | ")
    expression = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", expression)
    if re.search(r"[A-Za-z_]\w*", re.sub(r"0[xX][0-9A-Fa-f]+", "", expression)):
        raise ValueError(expression)
    return eval(expression, {"__builtins__": {}}, {})


# Header prefixes that stand for a register or a table
PREFIXES = {
    "IRQ": "IRQ_STATUS", "BANK": "BANK0_RECORD", "BOOT": "BOOT_STATUS", "UPLOAD": "UPLOAD_STATUS",
    "SCRUB": "SCRUB_STATUS", "COMMAND": "COMMAND",
}

# Field names that the header shortens, by register
FIELD_ALIASES = {
    "PPS_STATUS": {"JUMPS": "PPS_JUMPS", "SEEN": "A_PPS_EDGE_WAS_SEEN"},
    "BOOT_STATUS": {"DONE": "BOOT_DONE"},
    "SCRUB_STATUS": {"CORRECTED": "SINGLE_BIT_UPSETS"},
    "HIGH_WATER": {"QUEUE": "EVENT_QUEUE_HIGH_WATER_MARK", "SLOT": "ASSEMBLY_SLOT_HIGH_WATER_MARK"},
    "CHAN_STEP0": {"EVEN": "EXPECTED_STEP_OF_CHANNEL_2I", "ODD": "OF_CHANNEL_2I_1"},
    "COMMAND": {"ARG": "ARGUMENT"},
}

# Registers that one header mask stands for
SHARED_MASKS = {"BRN_RAIL_VALUE_MASK": ["RAIL_DELTA0", "RAIL_ON_STEP0", "RAIL_TOL", "RAIL_SETTLE", "RAIL_MASK_TIME"]}

# Definitions outside the register tables, each with the reason it is not compared
NOT_COMPARED = {
    "BRN_RESP_OKAY": "AXI4-Lite response code",
    "BRN_RESP_SLVERR": "AXI4-Lite response code",
    "BRN_FLASH_CRC_RANGE": "helper that builds a command value",
    "BRN_SCRUB_SLOW_TICKS": "50 ms in ticks, given in the scrub unit section",
    "BRN_LOG_CODE_SHIFT": "log entry layout of the event-log packet",
    "BRN_LOG_ARG_MASK": "log entry layout of the event-log packet",
    "BRN_SCRUB_LOG_KIND_MASK": "argument layout of SCRUB_CE and SCRUB_UE",
    "BRN_SCRUB_LOG_WORD_SHIFT": "argument layout of SCRUB_CE and SCRUB_UE",
    "BRN_BOOT_NOT_TRIED": "boot result 0, which no table names",
}


class HeaderCheck:
    """Each definition of the C header as (label, C expression, spec value)."""

    def __init__(self, spec):
        self.spec = spec
        self.by_name = {r.name: r for r in spec["registers"]}
        self.rows = []
        self.problems = []

    def field(self, register, name):
        aliases = FIELD_ALIASES.get(register, {})
        found = self.by_name[register].field(aliases.get(name, name))
        if found is None:
            matches = [f for f in self.by_name[register].fields if f.name.endswith("_" + name)]
            found = matches[0] if len(matches) == 1 else None
        return found

    def register_of(self, words):
        """Longest register (or prefix) that begins the words, and the rest."""
        for cut in range(len(words), 0, -1):
            head = "_".join(words[:cut])
            rest = "_".join(words[cut:])
            if head in self.by_name:
                return head, rest
            if f"{head}0" in self.by_name:
                return f"{head}0", rest
            if head in PREFIXES:
                return PREFIXES[head], rest
        return None, None

    def classify(self, name, objects, functions):
        spec = self.spec
        groups = spec["groups"]
        if name in NOT_COMPARED:
            return
        words = name[4:].split("_")
        if name.startswith("BRN_REG_"):
            register = name[8:]
            if name in functions:
                if register not in groups:
                    self.problems.append(f"{name}: no register array {register} in the spec")
                for element in groups.get(register, []):
                    self.rows.append((f"{name}({element.index})", f"{name}({element.index})", element.offset))
            elif register in self.by_name:
                self.rows.append((name, name, self.by_name[register].offset))
            elif f"{register}[0]" in self.by_name:
                self.rows.append((name, name, self.by_name[f"{register}[0]"].offset))
            else:
                self.problems.append(f"{name}: no register {register} in the spec")
            return
        if name == "BRN_PAGE_BUFFER_BYTES":
            self.rows.append((name, name, 4 * len(groups["PAGE_BUFFER"])))
            return
        if name == "BRN_NUM_MEM_KINDS":
            # MEM_ERR10 follows the array of kinds 0 to 9 at an offset of its own
            kinds = [register for register in self.by_name if re.fullmatch(r"MEM_ERR\d+", register)]
            self.rows.append((name, name, len(kinds)))
            return
        if name in ("BRN_NUM_RAILS", "BRN_NUM_CHAN_STEP_REGS"):
            group = {"BRN_NUM_RAILS": "RAIL_DELTA", "BRN_NUM_CHAN_STEP_REGS": "CHAN_STEP"}[name]
            self.rows.append((name, name, len(groups[group])))
            return
        if name in ("BRN_ID_VALUE", "BRN_VERSION_VALUE"):
            self.rows.append((name, name, self.by_name[words[0]].reset))
            return
        if name.startswith("BRN_CMD_"):
            opcode = name[8:]
            if opcode in spec["opcodes"]:
                self.rows.append((name, name, spec["opcodes"][opcode]))
            else:
                self.problems.append(f"{name}: no opcode {opcode} in the spec")
            return
        if name.startswith("BRN_EV_"):
            code = name[7:]
            if code in spec["log_codes"]:
                self.rows.append((name, name, spec["log_codes"][code]))
            else:
                self.problems.append(f"{name}: no event-log code {code} in the spec")
            return
        if name.startswith("BRN_RAIL_STATE_"):
            state = name[15:]
            if state in spec["rail_states"]:
                self.rows.append((name, name, spec["rail_states"][state]))
            else:
                self.problems.append(f"{name}: no rail state {state} in the spec")
            return
        if name.startswith("BRN_MEM_"):
            kinds = spec_regs.code_table(spec["tables"], "Memory kinds", r"\d+")
            if name in kinds:
                self.rows.append((name, name, kinds[name]))
            else:
                self.problems.append(f"{name}: no memory kind of that include name in the spec")
            return
        if name.startswith("BRN_SOURCE_"):
            codes = {k.split("_")[0]: v for k, v in code_words(self.field("STATUS", "SOURCE").text).items()}
            if name[11:] in codes:
                self.rows.append((name, name, codes[name[11:]]))
            else:
                self.problems.append(f"{name}: no source code {name[11:]} in STATUS.SOURCE")
            return
        # Boot results share the codes of the UPLOAD_STATUS results (configuration engine section).
        boot = re.fullmatch(r"BRN_BOOT_(GOOD|BAD_HEADER|BAD_LENGTH|BAD_CRC|FLASH_TIMEOUT)", name)
        if boot or name.startswith("BRN_UPLOAD_CMD_") or name.startswith("BRN_UPLOAD_RESULT_") and \
                not name.endswith(("_SHIFT", "_MASK")):
            kind = "COMMAND" if name.startswith("BRN_UPLOAD_CMD_") else "RESULT"
            codes = code_words({f.name: f for f in spec["upload"]}[kind].text)
            key = boot.group(1) if boot else name.split(f"_{'CMD' if kind == 'COMMAND' else 'RESULT'}_", 1)[1]
            key = {"HEADER": "BAD_HEADER", "LENGTH": "BAD_LENGTH", "CRC": "BAD_CRC", "FLASH_TIMEOUT": "FLASH_TIME_OUT",
                   "PAGE_UE": "PAGE_BUFFER_UNCORRECTABLE", "TIMEOUT": "FLASH_TIME_OUT"}.get(key, key)
            if key in codes:
                self.rows.append((name, name, codes[key]))
            else:
                self.problems.append(f"{name}: no UPLOAD_STATUS {kind} code {key}")
            return
        if name in SHARED_MASKS:
            for register in SHARED_MASKS[name]:
                self.rows.append((f"{name} ({register})", name, self.by_name[register].mask))
            return
        if name == "BRN_COMMAND":
            # One example word, built from the COMMAND fields of the spec
            fields = {f.name: f for f in self.by_name["COMMAND"].fields}
            opcode = spec["opcodes"]["RAIL_NOTICE"]
            want = opcode << fields["OPCODE"].low | 2 << fields["ARGUMENT"].low | 0x123 << fields["VALUE"].low
            self.rows.append((f"{name}(RAIL_NOTICE, 2, 0x123)", f"{name}(BRN_CMD_RAIL_NOTICE, 2, 0x123)", want))
            return
        if name == "BRN_IRQ_ALL":
            self.rows.append((name, name, self.by_name["IRQ_STATUS"].mask))
            return
        if name.startswith("BRN_RAIL_STATUS_"):
            rails = self.spec["rails"]
            register = self.by_name["RAIL_STATUS"]
            for rail in range(rails):
                state = [f for f in register.fields if f.name == f"STATE_OF_RAIL_R{rail}"]
                dead = [f for f in register.fields if f.name == f"RAIL_R_OFF_FOR_GOOD{rail}"]
                if not state or not dead:
                    self.problems.append("RAIL_STATUS fields of the spec do not parse per rail")
                    return
                want = {"BRN_RAIL_STATUS_STATE_SHIFT": state[0].low, "BRN_RAIL_STATUS_STATE_MASK": state[0].mask,
                        "BRN_RAIL_STATUS_DEAD_BIT": dead[0].mask}.get(name)
                if want is None:
                    self.problems.append(f"{name}: not a RAIL_STATUS field")
                    return
                self.rows.append((f"{name}({rail})", f"{name}({rail})", want))
            return

        # Register fields, resets, ranges and masks
        register, rest = self.register_of(words)
        if register is None:
            self.problems.append(f"{name}: names no register, field or code of the spec")
            return
        entry = self.by_name[register]
        if rest == "RESET":
            self.rows.append((name, name, entry.reset))
            return
        if rest in ("MIN", "MAX"):
            if entry.high is None:
                self.problems.append(f"{name}: {register} has no range in the spec")
            else:
                self.rows.append((name, name, entry.low if rest == "MIN" else entry.high))
            return
        if rest == "MASK":
            if len(entry.fields) != 1:
                self.problems.append(f"{name}: {register} has {len(entry.fields)} fields")
            else:
                self.rows.append((name, name, entry.mask))
            return
        kind = "flag"
        for suffix in ("SHIFT", "MASK"):
            if rest.endswith("_" + suffix):
                rest, kind = rest[:-len(suffix) - 1], suffix
        field = self.field(register, rest) if rest else None
        if field is None:
            self.problems.append(f"{name}: no field {rest} of {register} in the spec")
            return
        if kind == "flag" and field.width != 1:
            # A multi-bit field named without a suffix is its mask.
            kind = "MASK"
        self.rows.append((name, name, field.low if kind == "SHIFT" else field.mask))

    def run(self):
        objects, functions = c_defines(C_HEADER)
        for name in list(objects) + list(functions):
            self.classify(name, objects, functions)
        # Every register, opcode and named field of the spec must have a definition.
        labels = {label.split(" ")[0].split("(")[0] for label, _, _ in self.rows} | set(NOT_COMPARED)
        for group, elements in self.spec["groups"].items():
            base = group.split("[")[0]
            if f"BRN_REG_{base}" not in labels:
                self.problems.append(f"register {base}: no BRN_REG_{base} in the header")
            if elements[0].access == "RW" and base != "PAGE_BUFFER" and not any(
                    label.startswith(f"BRN_{base}") and "RESET" in label for label in labels):
                self.problems.append(f"register {base}: read-write, no reset value in the header")
        for opcode in self.spec["opcodes"]:
            if f"BRN_CMD_{opcode}" not in labels:
                self.problems.append(f"opcode {opcode}: no BRN_CMD_{opcode} in the header")
        ctrl = [f for f in self.by_name["CTRL"].fields]
        for table, prefix in (("status", "BRN_STATUS_"), ("irq", "BRN_IRQ_"), ("ctrl", "BRN_CTRL_")):
            for field in self.spec[table] if table != "ctrl" else ctrl:
                if not any(label.startswith(prefix + field.name) for label in labels):
                    self.problems.append(f"{table.upper()} field {field.name}: no {prefix}{field.name} in the header")
        for code in self.spec["log_codes"]:
            if f"BRN_EV_{code}" not in labels:
                self.problems.append(f"event-log code {code}: no BRN_EV_{code} in the header")
        return objects, functions


def check_c_header(report, spec):
    header = HeaderCheck(spec)
    objects, functions = header.run()
    for problem in header.problems:
        report.fail("c_header", f"{C_HEADER}: {problem}")
    for label, expression, want in header.rows:
        try:
            value = c_eval(expression, objects, functions)
        except Exception:
            report.fail("c_header", f"{C_HEADER}: {label} does not evaluate")
            continue
        report.expect("c_header", f"{C_HEADER}: {label}", want, value, "header")
    return header


# ---- Testbench header -------------------------------------------------------------------

def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


TB_PREFIXES = {"IRQ": "IRQ_STATUS", "BOOT": "BOOT_STATUS"}
TB_FIELDS = {"BOOT_STATUS": {"SAFE": "SAFE_MODE", "DONE": "BOOT_DONE"}}


def check_tb_header(report, spec):
    by_name = {r.name: r for r in spec["registers"]}
    text = TB_HEADER.read_text()
    found = re.findall(r"constexpr\s+(?:u?int\d+_t|int)\s+k(\w+)\s*=\s*([^;]+);", text)
    if not found:
        report.fail("tb_header", f"{TB_HEADER}: no constants")
    for name, value_text in found:
        where = f"{TB_HEADER}: k{name}"
        value = eval(re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", value_text), {"__builtins__": {}}, {})
        key = snake(name)
        words = key.split("_")
        if key in by_name:
            report.expect("tb_header", where, by_name[key].offset, value, "testbench header")
            continue
        if words[0] == "LOG":
            code = "_".join(words[1:])
            want = spec["log_codes"].get(code)
            if want is None:
                report.fail("tb_header", f"{where}: no event-log code {code} in the spec")
            else:
                report.expect("tb_header", where, want, value, "testbench header")
            continue
        if words[0] == "CMD":
            report.expect("tb_header", where, spec["opcodes"].get("_".join(words[1:])), value, "testbench header")
            continue
        if key in by_name:
            report.expect("tb_header", where, by_name[key].offset, value, "testbench header")
            continue
        if words[-1] == "VALUE" and "_".join(words[:-1]) in by_name:
            report.expect("tb_header", where, by_name["_".join(words[:-1])].reset, value, "testbench header")
            continue
        register = rest = None
        for cut in range(len(words) - 1, 0, -1):
            head = "_".join(words[:cut])
            head = TB_PREFIXES.get(head, head)
            if head in by_name:
                register, rest = head, "_".join(words[cut:])
                break
        if register is None:
            report.fail("tb_header", f"{where}: names no register or field of the spec")
            continue
        shift = rest.endswith("_SHIFT")
        rest = rest[:-6] if shift else rest
        rest = TB_FIELDS.get(register, {}).get(rest, rest)
        field = by_name[register].field(rest)
        if field is None:
            report.fail("tb_header", f"{where}: no field {rest} of {register} in the spec")
            continue
        report.expect("tb_header", where, field.low if shift else field.mask, value, "testbench header")


# ---- Reference model -------------------------------------------------------------------

def check_model(report, spec):
    text = MODEL.read_text()
    rows = re.findall(r"\{\s*(0x[0-9A-Fa-f]+),\s*\"(\w+)\",\s*Access::(\w+),\s*(\w+),\s*(\w+),\s*(\w+),\s*(\w+)\s*\}",
                      text)
    if not rows:
        report.fail("model", f"{MODEL}: no register_map() rows")
        return

    def value(token):
        return int(token.rstrip("uU"), 0)

    model = {}
    for row in rows:
        offset, name, access = int(row[0], 16), row[1], row[2]
        reset, mask, low, high = (value(token) for token in row[3:])
        model[name] = (offset, access, reset, mask, low, high)
    for register in spec["registers"]:
        if register.group == "PAGE_BUFFER":
            continue
        where = f"{MODEL}: {register.name}"
        if register.name not in model:
            report.fail("model", f"{where}: in the spec, not in register_map()")
            continue
        offset, access, reset, mask, low, high = model[register.name]
        report.expect("model", where + " offset", register.offset, offset, "model")
        want_access = "CLR" if register.clears_on_write else register.access
        report.expect("model", where + " access", want_access, access, "model")
        if register.reset is not None and register.access != "WO":
            report.expect("model", where + " reset", register.reset, reset, "model")
        report.expect("model", where + " bits", register.mask, mask, "model")
        want_range = (register.low, register.high) if register.high is not None else (0, 0)
        report.expect("model", where + " range", want_range, (low, high), "model")
    names = {r.name for r in spec["registers"]}
    for name in model:
        if name not in names:
            report.fail("model", f"{MODEL}: {name} is in register_map(), not in the spec")
    pages = spec["groups"]["PAGE_BUFFER"]
    for constant, want in (("kPageFirst", pages[0].offset), ("kPageLast", pages[-1].offset)):
        found = re.search(rf"constexpr uint32_t {constant} = (0x[0-9A-Fa-f]+);", text)
        report.expect("model", f"{MODEL}: {constant}", want, int(found.group(1), 16) if found else None, "model")


# ---- Main ------------------------------------------------------------------------

def main():
    argparse.ArgumentParser(description="Compare the RTL, headers and model with the specification.").parse_args()

    report = Report()
    try:
        spec = spec_regs.load()
        report.ok("spec_tables")
    except SpecError as error:
        print(f"FAIL spec_tables: {error}")
        for check in CHECKS[1:]:
            print(f"FAIL {check}: the specification does not parse")
        return 1
    by_name = {r.name: r for r in spec["registers"]}
    defines = read_defines(DEFS)
    sources = rtl_sources()

    # A step that stops on an exception fails its group, so nothing is skipped silently.
    constants = {}

    def addresses():
        constants.update(address_constants(report, sources, by_name))

    steps = [
        ("ports", lambda: check_ports(report, spec, defines)),
        ("rtl_addresses", addresses),
        ("rtl_decode", lambda: check_decode(report, sources, constants, spec["registers"], defines)),
        ("rtl_fields", lambda: check_read_mux(report, sources, by_name, constants, spec["registers"], defines)),
        ("rtl_fields", lambda: check_rtl_fields(report, spec, sources, by_name, defines)),
        ("c_header", lambda: check_c_header(report, spec)),
        ("tb_header", lambda: check_tb_header(report, spec)),
        ("model", lambda: check_model(report, spec)),
    ]
    for check, step in steps:
        try:
            step()
        except Exception as error:
            report.fail(check, f"check stopped: {type(error).__name__}: {error}")

    status = 0
    for check in CHECKS:
        problems = report.problems[check]
        if report.counts[check] == 0:
            print(f"FAIL {check}: nothing was compared")
            status = 1
        elif problems:
            print(f"FAIL {check}: {len(problems)} of {report.counts[check]} comparisons disagree")
            for problem in problems:
                print(f"  {problem}")
            status = 1
        else:
            print(f"PASS {check}")
            print(f"  {report.counts[check]} comparisons")
    return status


if __name__ == "__main__":
    sys.exit(main())
