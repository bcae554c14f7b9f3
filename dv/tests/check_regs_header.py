#!/usr/bin/env python3
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILDS = ("payload", "data handling")
ACCESS_TYPES = ("RO", "RW", "W1C", "WO")

SUMMARY_HEAD = ["Offset", "Register", "Access", "Reset", "Description"]
FIELD_HEAD = ["Bits", "Field", "Access", "Reset", "Description"]
RESERVED_HEAD = ["Range", "Reserved for"]

BORDER = re.compile(r"^=+( +=+)*\s*$")
UNDERLINE = re.compile(r"^([=\-~^\"'`#*+])\1+\s*$")
NUMBER = r"(?:0x[0-9A-Fa-f]+|\d+)"


class ParseError(Exception):
    pass


def number(text):
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def reset_values(text, where):
    """A reset cell holds one value, or one value for each build."""
    m = re.fullmatch(rf"({NUMBER})", text)
    if m:
        return {b: number(m.group(1)) for b in BUILDS}
    m = re.fullmatch(rf"({NUMBER}) \(payload\), ({NUMBER}) \(data handling\)", text)
    if m:
        return {"payload": number(m.group(1)), "data handling": number(m.group(2))}
    raise ParseError(f"{where}: cannot parse reset value '{text}'")


# RST TABLES
def split_row(line, columns, where):
    cells = []
    for i, (start, end) in enumerate(columns):
        if i + 1 < len(columns):
            gap = line[end:columns[i + 1][0]]
            if gap.strip():
                raise ParseError(f"{where}: text in a column margin: {line.rstrip()}")
            cells.append(line[start:end].strip())
        else:
            cells.append(line[start:].strip())
    if len(line) > 0 and line[:columns[0][0]].strip():
        raise ParseError(f"{where}: text left of the table: {line.rstrip()}")
    return cells


def read_tables(path):
    lines = path.read_text().splitlines()
    tables = []
    title = None
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and line.strip() and UNDERLINE.match(lines[i + 1]) \
                and not BORDER.match(line) and len(lines[i + 1].rstrip()) >= len(line.rstrip()):
            title = line.strip()
            i += 2
            continue
        if not BORDER.match(line):
            i += 1
            continue
        columns = [(m.start(), m.end()) for m in re.finditer(r"=+", line)]
        start = i
        i += 1
        head = []
        while i < len(lines) and not BORDER.match(lines[i]):
            head.append(split_row(lines[i], columns, f"{path.name}:{i + 1}"))
            i += 1
        if i >= len(lines) or len(head) != 1:
            raise ParseError(f"{path.name}:{start + 1}: table without a single header row")
        i += 1
        rows = []
        while i < len(lines) and not BORDER.match(lines[i]):
            if not lines[i].strip():
                raise ParseError(f"{path.name}:{i + 1}: blank line inside a table")
            rows.append((i + 1, split_row(lines[i], columns, f"{path.name}:{i + 1}")))
            i += 1
        if i >= len(lines):
            raise ParseError(f"{path.name}:{start + 1}: table is not closed")
        i += 1
        tables.append((title, head[0], rows))
    return tables


def parse_doc(path):
    registers = {}
    order = []
    fields = {}
    reserved = []
    for title, head, rows in read_tables(path):
        if head == SUMMARY_HEAD:
            for lineno, (offset, name, access, reset, _) in rows:
                where = f"{path.name}:{lineno}"
                if not re.fullmatch(r"0x[0-9A-Fa-f]{3}", offset):
                    raise ParseError(f"{where}: cannot parse offset '{offset}'")
                if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
                    raise ParseError(f"{where}: cannot parse register name '{name}'")
                if access not in ACCESS_TYPES:
                    raise ParseError(f"{where}: unknown access type '{access}'")
                if name in registers:
                    raise ParseError(f"{where}: register {name} listed twice")
                registers[name] = {"offset": number(offset), "access": access,
                                   "reset": reset_values(reset, where)}
                order.append(name)
        elif head == FIELD_HEAD:
            m = re.fullmatch(r"([A-Z][A-Z0-9_]*) \((0x[0-9A-Fa-f]{3})\)", title or "")
            if not m:
                raise ParseError(f"{path.name}: field table under a title that names no register: '{title}'")
            name = m.group(1)
            if name in fields:
                raise ParseError(f"{path.name}: two field tables for {name}")
            fields[name] = {"offset": number(m.group(2)), "fields": []}
            for lineno, (bits, field, access, reset, _) in rows:
                where = f"{path.name}:{lineno}"
                b = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
                if not b:
                    raise ParseError(f"{where}: cannot parse bits '{bits}'")
                msb = int(b.group(1))
                lsb = int(b.group(2)) if b.group(2) is not None else msb
                if not re.fullmatch(r"[A-Z][A-Z0-9_]*", field):
                    raise ParseError(f"{where}: cannot parse field name '{field}'")
                if access not in ACCESS_TYPES:
                    raise ParseError(f"{where}: unknown access type '{access}'")
                if lsb > msb or msb > 31:
                    raise ParseError(f"{where}: bits {bits} out of order or range")
                fields[name]["fields"].append({"name": field, "msb": msb, "lsb": lsb, "access": access,
                                               "reset": reset_values(reset, where), "where": where})
        elif head == RESERVED_HEAD:
            for lineno, (span, _) in rows:
                m = re.fullmatch(r"(0x[0-9A-Fa-f]{3})-(0x[0-9A-Fa-f]{3})", span)
                if not m:
                    raise ParseError(f"{path.name}:{lineno}: cannot parse range '{span}'")
                reserved.append((number(m.group(1)), number(m.group(2))))
    if not registers:
        raise ParseError(f"{path.name}: no register summary table")
    return registers, order, fields, reserved


# C HEADER
def parse_header(path):
    """Returns the macros seen in each build, and the register list macro."""
    lines = path.read_text().splitlines()
    configs = {"payload": {}, "data handling": {}}
    stack = []
    reg_list = None
    i = 0
    while i < len(lines):
        line = lines[i].rstrip()
        where = f"{path.name}:{i + 1}"
        active = [b for b in BUILDS if all(cond(b) for cond in stack)]
        i += 1
        if not line.strip() or re.fullmatch(r"\s*/\*.*\*/", line):
            continue
        if line == "#ifndef EH_REGS_H":
            stack.append(lambda b: True)
            continue
        if line == "#ifdef EH_DATAHANDLING_BUILD":
            stack.append(lambda b: b == "data handling")
            continue
        if line == "#else" and stack:
            previous = stack.pop()
            stack.append(lambda b, previous=previous: not previous(b))
            continue
        if line == "#endif" and stack:
            stack.pop()
            continue
        if line == "#define EH_REGS_H":
            continue
        if line == "#define EH_REG_LIST(X) \\":
            reg_list = []
            while i < len(lines):
                m = re.fullmatch(r"\s+X\(([A-Z][A-Z0-9_]*)\)( \\)?", lines[i].rstrip())
                if not m:
                    raise ParseError(f"{path.name}:{i + 1}: cannot parse register list line")
                reg_list.append(m.group(1))
                i += 1
                if not m.group(2):
                    break
            continue
        m = re.fullmatch(r"#define (EH_[A-Z0-9_]+) +(?:(0x[0-9A-Fa-f]+|\d+)u|(EH_[A-Z0-9_]+))", line)
        if not m:
            raise ParseError(f"{where}: cannot parse line: {line}")
        for b in active:
            if m.group(1) in configs[b]:
                raise ParseError(f"{where}: {m.group(1)} defined twice")
            configs[b][m.group(1)] = number(m.group(2)) if m.group(2) else m.group(3)
    if stack:
        raise ParseError(f"{path.name}: conditional not closed")
    if reg_list is None:
        raise ParseError(f"{path.name}: no EH_REG_LIST")
    return configs, reg_list


def resolve(macros, name):
    seen = set()
    value = macros.get(name)
    while isinstance(value, str):
        if value in seen:
            return None
        seen.add(value)
        value = macros.get(value)
    return value


# COMPARISON
def compare(doc_path, header_path):
    registers, order, fields, reserved = parse_doc(doc_path)
    configs, reg_list = parse_header(header_path)
    errors = []
    expected = {"EH_ACCESS_" + a: n for n, a in enumerate(ACCESS_TYPES)}

    if reg_list != order:
        errors.append(f"EH_REG_LIST {reg_list} differs from the register summary {order}")

    offsets = {}
    for name in order:
        reg = registers[name]
        offset = reg["offset"]
        if offset % 4:
            errors.append(f"{name}: offset 0x{offset:03X} is not word aligned")
        if offset in offsets:
            errors.append(f"{name}: offset 0x{offset:03X} also used by {offsets[offset]}")
        offsets[offset] = name
        for low, high in reserved:
            if low <= offset <= high:
                errors.append(f"{name}: offset 0x{offset:03X} lies in reserved range 0x{low:03X}-0x{high:03X}")

        if name not in fields:
            errors.append(f"{name}: no field table")
            continue
        if fields[name]["offset"] != offset:
            errors.append(f"{name}: field table title gives offset 0x{fields[name]['offset']:03X}")

        prefix = "EH_" + name
        expected[prefix + "_OFFSET"] = offset
        expected[prefix + "_ACCESS"] = "EH_ACCESS_" + reg["access"]
        per_build = reg["reset"]["payload"] != reg["reset"]["data handling"]
        if per_build:
            expected[prefix + "_RESET_PAYLOAD"] = reg["reset"]["payload"]
            expected[prefix + "_RESET_DATAHANDLING"] = reg["reset"]["data handling"]
        expected[prefix + "_RESET"] = reg["reset"]

        used = 0
        composed = {b: 0 for b in BUILDS}
        for field in fields[name]["fields"]:
            width = field["msb"] - field["lsb"] + 1
            mask = ((1 << width) - 1) << field["lsb"]
            if used & mask:
                errors.append(f"{field['where']}: {name}.{field['name']} overlaps another field")
            used |= mask
            if field["access"] != reg["access"]:
                errors.append(f"{field['where']}: {name}.{field['name']} access {field['access']} differs "
                              f"from the register's {reg['access']}")
            for b in BUILDS:
                if field["reset"][b] >> width:
                    errors.append(f"{field['where']}: {name}.{field['name']} reset does not fit {width} bits")
                composed[b] |= (field["reset"][b] << field["lsb"]) & mask
            expected[f"{prefix}_{field['name']}_SHIFT"] = field["lsb"]
            expected[f"{prefix}_{field['name']}_MASK"] = mask
        expected[prefix + "_MASK"] = used
        for b in BUILDS:
            if composed[b] != reg["reset"][b]:
                errors.append(f"{name}: field resets give 0x{composed[b]:08X} in the {b} build, "
                              f"the summary 0x{reg['reset'][b]:08X}")

    for name in fields:
        if name not in registers:
            errors.append(f"{name}: field table for a register missing from the summary")

    for build in BUILDS:
        macros = configs[build]
        for macro, want in expected.items():
            if isinstance(want, dict):
                want = want[build]
            if macro not in macros:
                errors.append(f"{macro}: missing from the header ({build} build)")
                continue
            have = macros[macro] if isinstance(want, str) else resolve(macros, macro)
            if have != want:
                show = (lambda v: v if isinstance(v, str) or v is None else f"0x{v:X}")
                errors.append(f"{macro}: header has {show(have)}, register map {show(want)} ({build} build)")
        for macro in macros:
            if macro not in expected:
                errors.append(f"{macro}: in the header but not in the register map ({build} build)")

    field_count = sum(len(f["fields"]) for f in fields.values())
    return errors, len(order), field_count


def main(argv):
    doc = Path(argv[1]) if len(argv) > 1 else ROOT / "doc" / "registers.rst"
    header = Path(argv[2]) if len(argv) > 2 else ROOT / "sw" / "eh_regs.h"
    try:
        errors, registers, field_count = compare(doc, header)
    except (OSError, ParseError) as err:
        print(f"FAIL: {err}")
        return 2
    for error in errors:
        print(f"mismatch: {error}")
    if errors:
        print(f"FAIL: {len(errors)} mismatches between {doc.name} and {header.name}")
        return 1
    print(f"PASS: {doc.name} and {header.name} agree on {registers} registers and {field_count} fields")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
