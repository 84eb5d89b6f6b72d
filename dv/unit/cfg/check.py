#!/usr/bin/env python3
"""Register document and C header against the design's register map"""

import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
DOC = os.path.join(ROOT, "doc", "registers.rst")
HEADER = os.path.join(ROOT, "sw", "mgo_ofdmrx_regs.h")
PAGE_BYTES = 0x100

# Header prefixes of fields that several registers or table entries share
HEADER_FIELD_PREFIX = {
    "IRQ_STATUS": "IRQ",
    "IRQ_MASK": "IRQ",
    "SP_TAPS": "TAP",
    "LTS_TAPS": "TAP",
    "PILOTS": "PILOT",
    "TONES": "TONE",
}

errors = []


def error(text):
    errors.append(text)
    print("  error: " + text)


def number(text):
    text = text.replace(",", "").replace("_", "").strip()
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def bit_range(text):
    if ":" in text:
        msb, lsb = text.split(":")
        return int(msb), int(lsb)
    return int(text), int(text)


def mask_of(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def list_tables(text):
    """Return (title, rows) for every list-table, each row a list of cells."""
    tables = []
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        match = re.match(r"\.\. list-table::\s*(.*)$", lines[i])
        if not match:
            i += 1
            continue
        title = match.group(1).strip()
        rows = []
        i += 1
        while i < len(lines) and (lines[i].startswith("   ") or not lines[i].strip()):
            line = lines[i]
            if line.startswith("   * -"):
                rows.append([line[6:].strip()])
            elif line.startswith("     -"):
                rows[-1].append(line[6:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
            elif line.strip() and not line.strip().startswith(":"):
                break
            i += 1
        tables.append((title, rows))
    return tables


def parse_doc():
    """Registers of the document as name -> {offset, count, type, fields}."""
    with open(DOC, encoding="utf-8") as source:
        tables = list_tables(source.read())
    registers = {}

    # Register map
    map_rows = next(rows for title, rows in tables if rows and rows[0][:3] == ["Offset", "Name", "Type"])
    for offset, name, kind, content in map_rows[1:]:
        match = re.match(r"(0x[0-9A-Fa-f]+)(?: \+ 4([a-z]))?$", offset)
        entry = re.match(r"(\w+)(?:\[[a-z]\])?$", name)
        if not match or not entry:
            error(f"register map row not understood: {offset} {name}")
            continue
        count = 1
        if match.group(2):
            last = re.search(r"= 0 to ([\d,]+)", content)
            if not last:
                error(f"table {name} gives no entry range")
                continue
            count = number(last.group(1)) + 1
        registers[entry.group(1)] = {
            "offset": number(match.group(1)),
            "count": count,
            "type": kind,
            "fields": [],
        }

    # Field tables
    for title, rows in tables:
        if not rows:
            continue
        head = rows[0]
        if head[:2] in (["Bits", "Field"], ["Bit", "Field"]):
            names = re.findall(r"([A-Z][A-Z0-9_]+)(?:\[[a-z]\])?(?: \(0x[0-9A-F]+(?: \+ 4[a-z])?\))?", title)
            names = [n for n in names if n in registers]
            if not names:
                error(f"field table '{title}' names no register of the map")
                continue
            for row in rows[1:]:
                cells = dict(zip(head, row))
                msb, lsb = bit_range(cells.get("Bits", cells.get("Bit")))
                for name in names:
                    field = {"name": cells["Field"], "msb": msb, "lsb": lsb, "type": cells.get("Type")}
                    if "Reset" in cells:
                        field["reset"] = number(cells["Reset"].split()[0])
                    registers[name]["fields"].append(field)
        elif head[:3] == ["Offset", "Register", "Bits"]:
            current = None
            for row in rows[1:]:
                offset, name, bits, content = row
                if name:
                    current = name
                msb, lsb = bit_range(bits)
                field = content.split(",")[0] if "," in content else name
                registers[current]["fields"].append({"name": field, "msb": msb, "lsb": lsb, "type": None})
        elif head[:2] == ["Offset", "Register"]:
            # Counters are whole 32-bit words
            for row in rows[1:]:
                registers[row[1]]["fields"].append({"name": row[1], "msb": 31, "lsb": 0, "type": None})
    return registers


def parse_header():
    defines = {}
    offsets = []
    in_offsets = False
    with open(HEADER, encoding="utf-8") as source:
        for line in source:
            if line.startswith("/* Register offsets"):
                in_offsets = True
            elif not line.strip():
                in_offsets = False
            match = re.match(r"#define (MGO_\w+) (0x[0-9A-Fa-f]+|\d+)u\s*$", line)
            if match:
                defines[match.group(1)] = number(match.group(2))
                if in_offsets:
                    offsets.append(match.group(1)[4:])
    return defines, offsets


def parse_probe(path):
    probe = {}
    with open(path) as source:
        for line in source:
            if line.startswith("#") or not line.strip():
                continue
            parts = line.split()
            if len(parts) != 7:
                error(f"probe line not understood: {line.strip()}")
                continue
            offset = number(parts[0])
            probe[offset] = {
                "read_error": parts[1] == "1",
                "write_error": parts[2] == "1",
                "reset": number(parts[3]),
                "before": number(parts[4]),
                "ones": number(parts[5]),
                "zeros": number(parts[6]),
            }
    return probe


def field_type(register, field):
    kind = field["type"] or register["type"]
    if "/" in kind:
        error(f"{field['name']} has no single access type")
    return kind


def check_register(name, register, defines, probe):
    fields = register["fields"]
    if not fields:
        error(f"{name} has no field table")
        return
    prefix = HEADER_FIELD_PREFIX.get(name, name)

    # Offset in the header and entry count
    header_offset = defines.get("MGO_" + name)
    if header_offset != register["offset"]:
        error(f"{name} offset 0x{register['offset']:03X} in the document, {header_offset} in the header")
    if register["count"] > 1 and defines.get(f"MGO_{name}_COUNT") != register["count"]:
        error(f"{name} has {register['count']} entries in the document, header says {defines.get(f'MGO_{name}_COUNT')}")

    # Fields in the header, without overlap
    used = 0
    for field in fields:
        mask = mask_of(field["msb"], field["lsb"])
        if used & mask:
            error(f"{name}.{field['name']} overlaps another field")
        used |= mask
        if len(fields) > 1 or field["msb"] - field["lsb"] != 31:
            header_mask = defines.get(f"MGO_{prefix}_{field['name']}_MASK")
            header_shift = defines.get(f"MGO_{prefix}_{field['name']}_SHIFT")
            if header_mask != mask or header_shift != field["lsb"]:
                error(f"{name}.{field['name']} bits {field['msb']}:{field['lsb']} in the document, header mask "
                      f"{header_mask if header_mask is None else hex(header_mask)} shift {header_shift}")

    # Reset value from the fields, in the header and in the design
    doc_reset = 0
    reset_known = name != "TONES"
    for field in fields:
        doc_reset |= field.get("reset", 0) << field["lsb"]
    header_reset = defines.get(f"MGO_{name}_RESET")
    if header_reset is not None and header_reset != doc_reset:
        error(f"{name} reset 0x{doc_reset:08X} in the document, 0x{header_reset:08X} in the header")

    # Design answers on every entry
    for entry in range(register["count"]):
        offset = register["offset"] + 4 * entry
        word = probe.get(offset)
        if word is None:
            error(f"{name} at 0x{offset:03X} was not probed")
            return
        if word["read_error"] or word["write_error"]:
            error(f"{name} at 0x{offset:03X} answers with PSLVERR")
            continue
        if reset_known and word["reset"] != doc_reset:
            error(f"{name} at 0x{offset:03X} resets to 0x{word['reset']:08X}, document 0x{doc_reset:08X}")
        reads = (word["before"], word["ones"], word["zeros"])
        if any(value & ~used & 0xFFFFFFFF for value in reads + (word["reset"],)):
            error(f"{name} at 0x{offset:03X} sets bits outside its fields: " + " ".join(hex(v) for v in reads))
        for field in fields:
            mask = mask_of(field["msb"], field["lsb"])
            kind = field_type(register, field)
            label = f"{name}.{field['name']} at 0x{offset:03X}"
            if kind in ("RW", "TBL"):
                if word["ones"] & mask != mask or word["zeros"] & mask:
                    error(f"{label} is {kind} in the document but reads 0x{word['ones']:08X} after ones and "
                          f"0x{word['zeros']:08X} after zeros")
            elif kind == "RO":
                if word["ones"] & mask != word["before"] & mask or word["zeros"] & mask != word["before"] & mask:
                    error(f"{label} is RO in the document but a write changed it")
            elif kind == "W1S":
                if any(value & mask for value in reads):
                    error(f"{label} is W1S in the document but reads nonzero")
            elif kind == "W1C":
                if word["ones"] & mask or word["zeros"] & mask != word["ones"] & mask:
                    error(f"{label} is W1C in the document but writing ones left 0x{word['ones']:08X}")
            else:
                error(f"{label} has the unknown access type {kind}")


def main():
    if len(sys.argv) != 2:
        print("usage: check.py <run folder>")
        return 2
    probe_path = os.path.join(sys.argv[1], "register_map.txt")
    if not os.path.exists(probe_path):
        print(f"FAIL cfg register map: {probe_path} is missing")
        return 1

    print("checking the register document and the C header against the design's map")
    registers = parse_doc()
    defines, header_offsets = parse_header()
    probe = parse_probe(probe_path)
    if not probe:
        error("the probe recorded no words")

    for name, register in registers.items():
        check_register(name, register, defines, probe)
    print(f"  {len(registers)} registers and tables of the document checked")

    # Every offset of the header is in the document
    for name in header_offsets:
        if name not in registers and not (name.endswith("_COUNT") and name[:-6] in registers):
            error(f"header offset MGO_{name} is not in the document")

    # Every word the design answers is in the document
    documented = set()
    for register in registers.values():
        documented.update(register["offset"] + 4 * i for i in range(register["count"]))
    answered = {offset for offset, word in probe.items() if not word["read_error"]}
    for offset in sorted(answered - documented):
        error(f"the design answers at 0x{offset:04X}, which the document does not list")
    for offset in sorted(documented - set(probe)):
        error(f"document offset 0x{offset:04X} lies outside the probed window")
    page = [o for o in answered if o < PAGE_BYTES]
    print(f"  {len(answered)} words answer in the design, {len(page)} of them registers on the first page")

    if errors:
        print(f"FAIL cfg register map: {len(errors)} differences")
        return 1
    print("PASS cfg register map")
    return 0


if __name__ == "__main__":
    sys.exit(main())
