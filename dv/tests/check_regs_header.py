#!/usr/bin/env python3
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILDS = {"payload": [], "data handling": ["-DEH_DATAHANDLING_BUILD"]}
ACCESS_TYPES = ("RO", "RW", "W1C", "WO", "W1S")
NUMBER = r"(0x[0-9A-Fa-f]+|\d+)"


class ParseError(Exception):
    pass


# RST TABLES
def tables(path):
    """Yields (title, header cells, rows) of every simple table; a row with an empty first cell continues
    the row above."""
    lines = path.read_text().splitlines()
    border = re.compile(r"^=+( +=+)*\s*$")
    title, i = None, 0
    while i < len(lines):
        if i + 1 < len(lines) and lines[i].strip() and not border.match(lines[i]) \
                and re.fullmatch(r"([=\-~^])\1+", lines[i + 1].strip()):
            title = lines[i].strip()
        if not border.match(lines[i]):
            i += 1
            continue
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[i])]
        parts, rows = [], []
        for i in range(i + 1, len(lines)):
            line = lines[i]
            if border.match(line):
                parts.append(rows)
                rows = []
                if len(parts) == 2:
                    break
                continue
            if not line.strip() or any(line[end:start].strip() for (_, end), (start, _) in zip(spans, spans[1:])):
                raise ParseError(f"{path.name}:{i + 1}: blank line or text in a column margin")
            cells = [line[a:b].strip() for a, b in spans[:-1]] + [line[spans[-1][0]:].strip()]
            if rows and not cells[0]:
                rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], cells)]
            else:
                rows.append(cells)
        if len(parts) != 2 or len(parts[0]) != 1:
            raise ParseError(f"{path.name}:{i + 1}: table without a single header row or not closed")
        i += 1
        yield title, parts[0][0], parts[1]


def value(text, where):
    """A reset cell holds one value, or one for each build."""
    m = re.fullmatch(rf"{NUMBER} \(payload\), {NUMBER} \(data handling\)", text)
    if m:
        return {"payload": int(m.group(1), 0), "data handling": int(m.group(2), 0)}
    if re.fullmatch(NUMBER, text):
        return dict.fromkeys(BUILDS, int(text, 0))
    raise ParseError(f"{where}: cannot parse reset value '{text}'")


def parse_doc(path):
    registers, fields, reserved, events = {}, {}, [], {}
    for title, head, rows in tables(path):
        where = f"{path.name}, table '{title}'"
        if head == ["Offset", "Register", "Access", "Reset", "Description"]:
            for offset, name, access, reset, _ in rows:
                if access not in ACCESS_TYPES or name in registers:
                    raise ParseError(f"{where}: {name} listed twice or with access '{access}'")
                registers[name] = {"offset": int(offset, 16), "access": access, "reset": value(reset, where)}
        elif head == ["Bits", "Field", "Access", "Reset", "Description"]:
            # one register, NAME (0x040), or an array, CNTn_SEL (0x220 + 4n)
            m = re.fullmatch(r"([A-Z0-9_]+?)(n?)([A-Z0-9_]*) \((0x[0-9A-F]{3})(?: \+ (\d+)n)?\)", title or "")
            if not m:
                raise ParseError(f"{where}: field table under a title that names no register")
            parsed = []
            for bits, name, access, reset, _ in rows:
                msb, _, lsb = bits.partition(":")
                parsed.append({"name": name, "msb": int(msb), "lsb": int(lsb or msb), "access": access,
                               "reset": value(reset, where)})
            base, stride = int(m.group(4), 16), int(m.group(5) or 0)
            for n in range(32 if m.group(2) else 1):
                name = f"{m.group(1)}{n}{m.group(3)}" if m.group(2) else m.group(1) + m.group(3)
                if m.group(2) and name not in registers:
                    break
                if name in fields:
                    raise ParseError(f"{where}: two field tables for {name}")
                fields[name] = {"offset": base + stride * n, "fields": parsed}
        elif head == ["Range", "Reserved for"]:
            reserved += [tuple(int(x, 16) for x in span.split("-")) for span, _ in rows]
        elif head[:2] == ["Code", "Event"]:
            events = {f"EH_EVENT_{row[1]}": int(row[0]) for row in rows}
    if not registers:
        raise ParseError(f"{path.name}: no register summary table")
    return registers, fields, reserved, events


# C HEADER, read through the preprocessor of each build
def parse_header(path):
    configs, lists = {}, {}
    for build, flags in BUILDS.items():
        result = subprocess.run(["cc", "-E", "-dM", "-x", "c", *flags, str(path)], capture_output=True, text=True)
        if result.returncode:
            raise ParseError(f"{path.name}: preprocessor failed: {result.stderr.strip()}")
        macros = dict(re.findall(r"^#define (EH_\w+(?:\(X\))?) (.*)$", result.stdout, re.M))
        lists[build] = re.findall(r"X\((\w+)\)", macros.pop("EH_REG_LIST(X)", ""))
        for name in ["EH_REGS_H"] + [flag[2:] for flag in flags]:
            macros.pop(name, None)
        numbers = {name: int(text[:-1], 0) for name, text in macros.items() if re.fullmatch(rf"{NUMBER}u", text)}
        for name, text in macros.items():
            # a register's RESET may name the build's own macro, ACCESS names an access type
            macros[name] = numbers.get(name, numbers.get(text, text) if name.endswith("_RESET") else text)
        configs[build] = macros
    return configs, lists


# COMPARISON
def compare(doc, header):
    registers, fields, reserved, events = parse_doc(doc)
    configs, lists = parse_header(header)
    errors = []
    order = list(registers)
    expected = {f"EH_ACCESS_{a}": n for n, a in enumerate(ACCESS_TYPES)} | events
    stride = re.search(r"slice s's register block at byte address s x (0x[0-9A-Fa-f]+)", open(doc).read())
    if stride:
        expected["EH_SLICE_STRIDE"] = int(stride.group(1), 16)
    else:
        errors.append("the register map gives no slice block stride")
    if order != sorted(order, key=lambda name: registers[name]["offset"]):
        errors.append("the register summary is not in address order")
    for build in BUILDS:
        if lists[build] != order:
            errors.append(f"EH_REG_LIST differs from the register summary in address order ({build} build)")
    if sorted(events.values()) != list(range(len(events))):
        errors.append("event codes are not 0 to n-1, each once")

    offsets = {}
    for name in order:
        reg, prefix = registers[name], "EH_" + name
        offset = reg["offset"]
        if offset % 4 or offset in offsets:
            errors.append(f"{name}: offset 0x{offset:03X} not word aligned or also used by {offsets.get(offset)}")
        offsets[offset] = name
        errors += [f"{name}: offset in reserved range 0x{a:03X}-0x{b:03X}" for a, b in reserved if a <= offset <= b]
        if name not in fields or fields[name]["offset"] != offset:
            errors.append(f"{name}: no field table at 0x{offset:03X}")
            continue
        expected |= {prefix + "_OFFSET": offset, prefix + "_ACCESS": "EH_ACCESS_" + reg["access"],
                     prefix + "_RESET": reg["reset"]}
        if reg["reset"]["payload"] != reg["reset"]["data handling"]:
            expected[prefix + "_RESET_PAYLOAD"] = reg["reset"]["payload"]
            expected[prefix + "_RESET_DATAHANDLING"] = reg["reset"]["data handling"]
        used, composed = 0, dict.fromkeys(BUILDS, 0)
        for field in fields[name]["fields"]:
            width = field["msb"] - field["lsb"] + 1
            mask = ((1 << width) - 1) << field["lsb"]
            if used & mask or field["lsb"] > field["msb"] or field["msb"] > 31:
                errors.append(f"{name}.{field['name']}: bits overlap another field or out of range")
            if field["access"] != reg["access"]:
                errors.append(f"{name}.{field['name']}: access {field['access']}, register {reg['access']}")
            for b in BUILDS:
                if field["reset"][b] >> width:
                    errors.append(f"{name}.{field['name']}: reset does not fit {width} bits")
                composed[b] |= (field["reset"][b] << field["lsb"]) & mask
            used |= mask
            expected[f"{prefix}_{field['name']}_SHIFT"] = field["lsb"]
            expected[f"{prefix}_{field['name']}_MASK"] = mask
        expected[prefix + "_MASK"] = used
        errors += [f"{name}: field resets give 0x{composed[b]:08X}, the summary 0x{reg['reset'][b]:08X} ({b})"
                   for b in BUILDS if composed[b] != reg["reset"][b]]
    errors += [f"{name}: field table for a register missing from the summary" for name in fields if name not in registers]

    for build, macros in configs.items():
        for macro, want in expected.items():
            want = want[build] if isinstance(want, dict) else want
            if macros.get(macro) != want:
                errors.append(f"{macro}: header has {macros.get(macro)}, register map {want} ({build} build)")
        errors += [f"{macro}: in the header but not in the register map ({build} build)"
                   for macro in macros if macro not in expected]
    return errors, len(order), sum(len(fields[name]["fields"]) for name in order if name in fields)


def main(argv):
    doc = Path(argv[1]) if len(argv) > 1 else ROOT / "doc" / "registers.rst"
    header = Path(argv[2]) if len(argv) > 2 else ROOT / "sw" / "eh_regs.h"
    try:
        errors, registers, field_count = compare(doc, header)
    except (OSError, ValueError, ParseError) as err:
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
