#!/usr/bin/env python3
# ============================================================================
# gen_reg_table.py : register tables for the testbenches from the specification
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_spec  # noqa: E402
import spec_regs  # noqa: E402

# Registers whose first readable value follows the tick rather than the table's reset
# column, with the rule of the specification that gives it.
TICK_RULES = {
    "LOCAL_TICK": ("Ticks", "0 in the first tick after reset, +1 every tick"),
    "MTIME_LO": ("Ticks", "mission time is 0 after reset and increments every tick"),
    "MTIME_HI": ("Latched", "bits 63:32 latched by the last MTIME_LO read"),
    "ACT_TICKS": ("Ticks", "counts every tick from the tick after reset"),
}

# Reads cannot complete before initialization ends, and the boot starts there, so STATUS
# first reads its reset value with these flags set.
AFTER_INIT = {"STATUS": ("INIT_DONE", "CFG_BUSY")}

# Gate and select counters count from the tick after reset, so the first read includes the
# gate requests and memory accesses of the initialization, which the spec gives no figure
# for. They are bounded by the ticks counted since reset.
COUNTED = re.compile(r"enabled ticks of |ticks with the .* selected")

BANNER = "// Written by scripts/gen_reg_table.py from the Register map of doc/interface.rst. Do not edit.\n"


def cxx_table(spec):
    lines = [BANNER, "#ifndef BRN_SPEC_REGS_H", "#define BRN_SPEC_REGS_H", "", "#include <cstdint>", "",
             "namespace brn::spec {", "",
             "enum class ReadKind { Value, WriteOnly, Ticks, Latched, Counted };", "",
             "struct RegisterReset {",
             "  uint16_t    offset;",
             "  const char* name;",
             "  ReadKind    kind;",
             "  uint32_t    value;",
             "};", "",
             "constexpr RegisterReset kRegisterResets[] = {"]
    for register in spec["registers"]:
        if register.name in TICK_RULES:
            kind, _ = TICK_RULES[register.name]
            value = 0
        elif register.access == "WO":
            kind, value = "WriteOnly", 0
        elif COUNTED.match(register.text):
            kind, value = "Counted", 0
        elif register.name in AFTER_INIT:
            kind, value = "Value", register.reset
            for name in AFTER_INIT[register.name]:
                field = register.field(name)
                if field is None:
                    raise spec_regs.SpecError(f"{register.name} has no field {name}")
                value |= field.mask
        elif register.reset is None:
            raise spec_regs.SpecError(f"{register.name}: no reset value and no rule for its first read")
        else:
            kind, value = "Value", register.reset
        lines.append(f"    {{0x{register.offset:03X}, \"{register.name}\", ReadKind::{kind}, 0x{value:08X}u}},")
    for name in list(TICK_RULES) + list(AFTER_INIT):
        if name not in {r.name for r in spec["registers"]}:
            raise spec_regs.SpecError(f"{name} has a rule here but is not in the register map")
    lines += ["};", "", "}  // namespace brn::spec", "", "#endif  // BRN_SPEC_REGS_H", ""]
    return "\n".join(lines)


def c_table(spec):
    header = check_spec.HeaderCheck(spec)
    header.run()
    lines = [BANNER.replace("//", "/*", 1).rstrip() + " */", "",
             "struct spec_row {", "  int group;", "  const char *name;", "  unsigned long header;",
             "  unsigned long spec;", "};", "",
             "enum { SPEC_OFFSET, SPEC_RESET, SPEC_FIELD };", "",
             "static const struct spec_row spec_rows[] = {"]
    for label, expression, want in header.rows:
        if label.startswith(("BRN_REG_", "BRN_PAGE_BUFFER_BYTES")):
            group = "SPEC_OFFSET"
        elif label.endswith(("_RESET", "_VALUE")):
            group = "SPEC_RESET"
        else:
            group = "SPEC_FIELD"
        lines.append(f"    {{{group}, \"{label}\", (unsigned long)({expression}), 0x{want:X}ul}},")
    lines += ["};", "", "/* Definitions that the spec names and the header lacks, or the reverse */",
              "static const char *const spec_problems[] = {"]
    lines += [f"    \"{problem}\"," for problem in header.problems]
    lines += ["    0", "};", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cxx", type=Path, help="C++ table of reset values for the top-level testbench")
    parser.add_argument("--c", type=Path, help="C table of the register header definitions")
    args = parser.parse_args()
    try:
        spec = spec_regs.load()
        outputs = []
        if args.cxx:
            outputs.append((args.cxx, cxx_table(spec)))
        if args.c:
            outputs.append((args.c, c_table(spec)))
    except spec_regs.SpecError as error:
        sys.exit(f"error: {error}")
    for path, text in outputs:
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
        print(f"wrote {path}")


if __name__ == "__main__":
    main()
