#!/usr/bin/env python3
import argparse
import re
import sys

PART = re.compile(r"^(\d+)(?::(\d+))?(?:\s+(.*))?$")
RESET = re.compile(r"reset (0x[0-9A-Fa-f]+|\d+)")
RANGE = re.compile(r"^([A-Z_]+?)(\d+) to (\d+)$")


class Register:
    def __init__(self, offset, name, access, text):
        self.offset = offset
        self.name = name
        self.access = access
        self.text = text
        self.fields = {}
        self.reset = None
        self.mask = 0


def read_map(path):
    lines = open(path).read().splitlines()
    start = lines.index("Register map")
    rows = []
    cells = None
    for line in lines[start:]:
        if line.startswith("CIR readout window"):
            break
        stripped = line.strip()
        if stripped.startswith("* - "):
            cells = [stripped[4:]]
            rows.append(cells)
        elif stripped.startswith("- ") and cells is not None:
            cells.append(stripped[2:])
        elif stripped and cells is not None and not stripped.startswith(":"):
            cells[-1] += " " + stripped
    return rows[1:]


def split_top(text):
    parts = []
    depth = 0
    current = ""
    for char in text:
        depth += char == "("
        depth -= char == ")"
        if char in ",;" and depth == 0:
            parts.append(current.strip())
            current = ""
        else:
            current += char
    parts.append(current.strip())
    return parts


# Fields are "high:low NAME text (reset value)". A field named in words
# gets its low bit as the name, and a part without bits carries on the
# field before it.
def parse_fields(register):
    text = register.text.replace("``", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]{8}", text):
        register.reset = int(text, 16)
        return
    if "2j+1:2j" in text:
        register.mask = 0xFFFFFFFF
        return
    resets = {}
    last = None
    for part in split_top(text):
        match = PART.match(part)
        words = (match.group(3) or "").split() if match else []
        named = bool(words) and re.fullmatch(r"[A-Z][A-Z0-9_]+", words[0]) is not None
        if match and (match.group(2) or named):
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            name = words[0] if named else f"BITS{low}"
            register.fields[name] = (low, high - low + 1)
            register.mask |= ((1 << (high - low + 1)) - 1) << low
            last = name
        reset = RESET.search(part)
        if reset and last:
            resets[last] = int(reset.group(1), 0)
    if not register.fields:
        span = re.search(r"bits (\d+):(\d+)", text)
        if span:
            high, low = int(span.group(1)), int(span.group(2))
            register.mask = ((1 << (high - low + 1)) - 1) << low
    if register.fields and len(resets) == len(register.fields):
        register.reset = sum(resets[name] << low for name, (low, _) in register.fields.items())


def spec_registers(path):
    registers = []
    for offset, name, access, text in read_map(path):
        offsets = [int(part, 16) for part in re.findall(r"0x[0-9A-Fa-f]+", offset)]
        names = [name]
        span = RANGE.match(name)
        if span:
            stem, first, last = span.group(1), int(span.group(2)), int(span.group(3))
            names = [f"{stem}{index}" for index in range(first, last + 1)]
        if name == "CIR_WIN":
            names = ["CIR_WIN"]
        for index, single in enumerate(names):
            register = Register(offsets[0] + 4 * index, single, access, text)
            parse_fields(register)
            registers.append(register)

    # The map gives no field reset for these; the Reset section and the
    # counter and result rules do.
    for register in registers:
        if register.name == "STATUS":
            register.reset = 1 << register.fields["FLUSH_REQ"][0]
        if register.name in ("CTRL", "EVENTS", "SYSTIME_HI", "CNT_FALSE_DET", "CNT_SFD_TO") or register.name.startswith("RES_"):
            register.reset = 0
        if register.name == "CIR_SEL":
            register.reset = 0
    return registers


def header_defines(path):
    defines = {}
    for line in open(path):
        match = re.match(r"#define\s+CUWB_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$", line.strip())
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


def header_name(name):
    return re.sub(r"\d+$", "", name)


class Checker:
    def __init__(self):
        self.checks = 0
        self.errors = 0
        self.notes = []

    def check(self, what, expected, got):
        self.checks += 1
        if expected != got:
            self.errors += 1
            show = lambda value: f"0x{value:08x}" if isinstance(value, int) else str(value)
            print(f"MISMATCH regs_check {what}: expected {show(expected)}, got {show(got)}")


def header_fields(name, defines):
    fields = set()
    for key, mask in defines.items():
        if key.startswith(name + "_") and key.endswith("_MASK") and key != name + "_MASK":
            shift = defines.get(key[:-5] + "_SHIFT")
            if shift is not None and mask:
                width = (mask >> shift).bit_length()
                fields.add((shift, width))
    return fields


def header_mask(name, defines):
    group = header_name(name)
    if name.startswith(("PRE_CODE", "SFD_PAT")):
        return (1 << (2 * defines.get("TERN_ELEMS_PER_WORD", 0))) - 1
    if f"{name}_MASK" in defines:
        return defines[f"{name}_MASK"]
    fields = header_fields(name, defines)
    if fields:
        return sum(((1 << width) - 1) << shift for shift, width in fields)
    return defines.get(f"{group}_MASK")


def check_header(checker, registers, defines):
    for register in registers:
        name = register.name
        checker.check(f"{name} offset in the header", register.offset, defines.get(f"{name}_OFFSET"))
        group = header_name(name)

        reset = defines.get(f"{name}_RESET", defines.get(f"{group}_RESET"))
        if register.reset is None:
            if register.access != "RO":
                checker.notes.append(f"{name}: the register map gives no reset value, the header gives {reset}")
        else:
            checker.check(f"{name} reset in the header", register.reset, reset)

        # field layout where the header names fields, else the whole mask
        fields = header_fields(name, defines)
        if fields and len(register.fields) > 1:
            spec = set(register.fields.values())
            checker.check(f"{name} fields in the header", sorted(spec), sorted(fields))
        elif register.mask and register.access != "RO":
            checker.check(f"{name} mask in the header", register.mask, header_mask(name, defines))


def check_design(checker, registers, defines, dump_path):
    seen = {}
    for line in open(dump_path):
        parts = line.split()
        if len(parts) != 4:
            continue
        seen[parts[1]] = (int(parts[0], 16), int(parts[2], 16), None if parts[3] == "-" else int(parts[3], 16))
    for register in registers:
        name = register.name
        if name in ("CIR_WIN", "SYSTIME_LO"):
            continue
        if name not in seen:
            checker.check(f"{name} read back through APB", "present", "missing")
            continue
        offset, reset, mask = seen[name]
        checker.check(f"{name} offset read back", register.offset, offset)
        group = header_name(name)
        header_reset = defines.get(f"{name}_RESET", defines.get(f"{group}_RESET"))
        checker.check(f"{name} header reset against the design", header_reset, reset)
        if register.access != "RW" or mask is None:
            continue
        if name.startswith("CNT_"):
            checker.check(f"{name} cleared by a write of all ones", 0, mask)
            continue
        expected = header_mask(name, defines)
        checker.check(f"{name} header mask against the design", expected, mask)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Register header against the map and the design")
    parser.add_argument("--spec", default="doc/interface.rst")
    parser.add_argument("--header", default="sw/cuwb_regs.h")
    parser.add_argument("--dump", help="reset values and write masks read back by the testbench")
    args = parser.parse_args(argv)

    checker = Checker()
    registers = spec_registers(args.spec)
    defines = header_defines(args.header)
    checker.check("registers in the map", True, len(registers) > 40)
    check_header(checker, registers, defines)
    if args.dump:
        try:
            check_design(checker, registers, defines, args.dump)
        except OSError as error:
            checker.check("register dump", "readable", str(error))
    for note in checker.notes:
        print(f"NOTE regs_check {note}")
    verdict = "PASS" if checker.errors == 0 else "FAIL"
    print(f"RESULT {verdict} regs_check checks {checker.checks} errors {checker.errors}")
    return 0 if checker.errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
