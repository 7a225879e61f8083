#!/usr/bin/env python3
"""Register header generator."""

import argparse
import csv
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
REG_WIDTH = 32
WORD_BYTES = REG_WIDTH // 8
ACCESS_KINDS = ("RW", "RO", "W1", "W1C", "WO")
ACCESS_WORDS = {
    "RW": "read-write",
    "RO": "read-only",
    "W1": "write 1 to act",
    "W1C": "write 1 to clear",
    "WO": "write-only",
}

# Enumerations of the buck controller's header, with their C prefix
ENUMS = (
    ("rail_state_e", "MRT_RAIL_STATE_"),
    ("response_e", "MRT_RESPONSE_"),
    ("cause_e", "MRT_CAUSE_"),
    ("source_e", "MRT_SOURCE_"),
    ("action_e", "MRT_ACTION_"),
)


class MapError(Exception):
    pass


def parse_int(text, where):
    try:
        return int(text, 0)
    except ValueError as exc:
        raise MapError(f"{where}: '{text}' is not a number") from exc


def read_table(path):
    """Return the registers of the field table in file order."""
    registers = {}
    order = []
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    if not rows:
        raise MapError(f"{path}: no rows")
    for line, row in enumerate(rows, start=2):
        where = f"{path.name}:{line}"
        name = row["register"].strip()
        offset = parse_int(row["offset"], where)
        count = parse_int(row["count"], where)
        field = row["field"].strip()
        msb = parse_int(row["msb"], where)
        lsb = parse_int(row["lsb"], where)
        access = row["access"].strip()
        reset = parse_int(row["reset"], where)
        signed = row["signed"].strip() == "s"
        stride = parse_int(row.get("stride") or str(WORD_BYTES), where)
        if access not in ACCESS_KINDS:
            raise MapError(f"{where}: unknown access '{access}'")
        if not 0 <= lsb <= msb < REG_WIDTH:
            raise MapError(f"{where}: bits {msb}:{lsb} outside the word")
        width = msb - lsb + 1
        low = -(1 << (width - 1)) if signed else 0
        high = (1 << (width - 1)) - 1 if signed else (1 << width) - 1
        if not low <= reset <= high:
            raise MapError(f"{where}: reset {reset} does not fit {width} bits")
        if name not in registers:
            if offset % WORD_BYTES or count < 1 or stride < WORD_BYTES or stride % WORD_BYTES:
                raise MapError(f"{where}: bad offset, count or stride")
            registers[name] = {"name": name, "offset": offset, "count": count, "stride": stride,
                               "fields": []}
            order.append(name)
        register = registers[name]
        if (register["offset"], register["count"], register["stride"]) != (offset, count, stride):
            raise MapError(f"{where}: offset, count or stride differs from the first row of {name}")
        mask = ((1 << width) - 1) << lsb
        for other in register["fields"]:
            if other["mask"] & mask:
                raise MapError(f"{where}: {field} overlaps {other['name']}")
            if other["name"] == field:
                raise MapError(f"{where}: {field} appears twice")
        register["fields"].append({
            "name": field,
            "msb": msb,
            "lsb": lsb,
            "width": width,
            "mask": mask,
            "access": access,
            "reset": (reset & ((1 << width) - 1)) << lsb,
            "signed": signed,
        })
    return [registers[name] for name in order]


def check_layout(registers):
    """Refuse registers whose words overlap."""
    words = {}
    for register in registers:
        for index in range(register["count"]):
            address = register["offset"] + register["stride"] * index
            if address in words:
                raise MapError(f"{register['name']} overlaps {words[address]} at {address:#05x}")
            words[address] = register["name"]


def camel(name):
    return "".join(part.capitalize() for part in name.split("_"))


def read_addresses(path):
    text = path.read_text()
    pattern = re.compile(r"localparam\s+logic\s*\[RegAddrW-1:0\]\s*Addr(\w+)\s*=\s*12'h([0-9A-Fa-f_]+)\s*;")
    addresses = {name: int(value.replace("_", ""), 16) for name, value in pattern.findall(text)}
    if not addresses:
        raise MapError(f"{path}: no address constants found")
    match = re.search(r"localparam\s+logic\s*\[31:0\]\s*IdValue\s*=\s*32'h([0-9A-Fa-f_]+)\s*;", text)
    if not match:
        raise MapError(f"{path}: IdValue not found")
    return addresses, int(match.group(1).replace("_", ""), 16)


def check_addresses(registers, addresses, id_value, array_suffix):
    """Every register must match its constant, and every constant must be used."""
    used = set()
    for register in registers:
        key = camel(register["name"]) + (array_suffix if register["count"] > 1 else "")
        if key not in addresses:
            raise MapError(f"{register['name']}: no constant Addr{key} in the register package")
        if addresses[key] != register["offset"]:
            raise MapError(f"{register['name']}: table says {register['offset']:#05x}, "
                           f"package says {addresses[key]:#05x}")
        used.add(key)
    unused = sorted(set(addresses) - used)
    if unused:
        raise MapError("package addresses missing from the table: " + ", ".join(unused))
    id_reset = reset_value(next(r for r in registers if r["name"] == "ID"))
    if id_reset != id_value:
        raise MapError(f"ID reset {id_reset:#010x} differs from IdValue {id_value:#010x}")


def read_resets(path):
    text = path.read_text()
    pattern = re.compile(r"localparam\s+logic\s*\[RegW-1:0\]\s*Reset(\w+)\s*=\s*32'h([0-9A-Fa-f_]+)\s*;")
    resets = {name: int(value.replace("_", ""), 16) for name, value in pattern.findall(text)}
    if not resets:
        raise MapError(f"{path}: no reset constants found")
    return resets


def check_resets(registers, resets):
    """Every writable register must have a reset constant equal to the table's."""
    used = set()
    for register in registers:
        if not any(field["access"] == "RW" for field in register["fields"]):
            continue
        key = camel(register["name"])
        if key not in resets:
            raise MapError(f"{register['name']}: no constant Reset{key} in the register package")
        if resets[key] != reset_value(register):
            raise MapError(f"{register['name']}: table resets to {reset_value(register):#010x}, "
                           f"package to {resets[key]:#010x}")
        used.add(key)
    unused = sorted(set(resets) - used)
    if unused:
        raise MapError("package reset constants missing from the table: " + ", ".join(unused))


def read_field_masks(path):
    """Writable bits per register from the case items of reg_fields()."""
    text = path.read_text()
    match = re.search(r"function\s+automatic\s+logic\s*\[RegW-1:0\]\s*reg_fields\b(.*?)endfunction", text, re.S)
    if not match:
        raise MapError(f"{path}: function reg_fields not found")
    masks = {}
    for names, value in re.findall(r"((?:REG_\w+\s*,\s*)*REG_\w+)\s*:\s*return\s+32'h([0-9A-Fa-f_]+)\s*;",
                                   match.group(1)):
        for name in re.findall(r"REG_(\w+)", names):
            masks[name] = int(value.replace("_", ""), 16)
    if not masks:
        raise MapError(f"{path}: reg_fields has no case items")
    return masks


def check_field_masks(registers, masks):
    """The writable bits of the RTL must be the table's RW, W1 and W1C fields."""
    names = {register["name"] for register in registers}
    unknown = sorted(set(masks) - names)
    if unknown:
        raise MapError("reg_fields names registers missing from the table: " + ", ".join(unknown))
    for register in registers:
        table = sum(field["mask"] for field in register["fields"] if field["access"] != "RO")
        package = masks.get(register["name"], 0)
        if table != package:
            raise MapError(f"{register['name']}: table has writable bits {table:#010x}, "
                           f"reg_fields {package:#010x}")


def read_enums(path):
    text = path.read_text()
    enums = {}
    bases = {"d": 10, "h": 16, "b": 2}
    pattern = re.compile(r"typedef\s+enum\s+logic\s*(?:\[[^\]]*\])?\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
    for body, name in pattern.findall(text):
        items = []
        for item, base, value in re.findall(r"(\w+)\s*=\s*\d+'([dDhHbB])([0-9A-Fa-f_]+)", body):
            items.append((item, int(value.replace("_", ""), bases[base.lower()])))
        enums[name] = items
    return enums


def reset_value(register):
    return sum(field["reset"] for field in register["fields"])


def rw_mask(register):
    return sum(field["mask"] for field in register["fields"] if field["access"] == "RW")


def register_access(register):
    kinds = {field["access"] for field in register["fields"]}
    return kinds.pop() if len(kinds) == 1 else "mixed"


def define(name, value):
    return f"#define {name:<40} {value}"


def render(registers, enums, sources, options):
    guard = f"{options.prefix}_REGS_H"
    lines = [
        f"/* Generated by sw/gen_regs_header.py from {', '.join(sources)}. Do not edit. */",
        f"/* {options.title}, byte offsets from the block base */",
        "",
        f"#ifndef {guard}",
        f"#define {guard}",
        "",
    ]
    for register in registers:
        prefix = f"{options.prefix}_{register['name']}"
        access = register_access(register)
        title = register["name"] + ("[n]" if register["count"] > 1 else "")
        lines.append(f"/* {title}, {ACCESS_WORDS.get(access, 'mixed access')} */")
        if register["count"] > 1:
            stride = register["stride"]
            step = f"{stride}u" if stride == WORD_BYTES else f"0x{stride:03X}u"
            lines.append(define(f"{prefix}_OFFSET(n)", f"(0x{register['offset']:03X}u + {step} * (n))"))
            lines.append(define(f"{prefix}_COUNT", f"{register['count']}u"))
        else:
            lines.append(define(f"{prefix}_OFFSET", f"0x{register['offset']:03X}u"))
        lines.append(define(f"{prefix}_RESET", f"0x{reset_value(register):08X}u"))
        lines.append(define(f"{prefix}_RW_MASK", f"0x{rw_mask(register):08X}u"))
        for field in sorted(register["fields"], key=lambda item: item["lsb"]):
            field_prefix = f"{prefix}_{field['name']}"
            notes = [field["access"]] if access == "mixed" else []
            if field["signed"]:
                notes.append("signed")
            if notes:
                lines.append(f"/* {field['name']}: {', '.join(notes)} */")
            lines.append(define(f"{field_prefix}_SHIFT", f"{field['lsb']}u"))
            lines.append(define(f"{field_prefix}_WIDTH", f"{field['width']}u"))
            lines.append(define(f"{field_prefix}_MASK", f"0x{field['mask']:08X}u"))
        lines.append("")
    for enum, prefix in options.enums:
        if enum not in enums or not enums[enum]:
            raise MapError(f"enumeration {enum} not found in the shared package")
        lines.append(f"/* Codes of {enum} */")
        for item, value in enums[enum]:
            lines.append(define(prefix + item.split("_", 1)[1], f"{value}u"))
        lines.append("")
    lines.append("#endif")
    return "\n".join(lines) + "\n"


def parse_enums(text):
    """Read enum:PREFIX pairs separated by commas."""
    pairs = []
    for item in text.split(","):
        enum, _, prefix = item.partition(":")
        if not enum or not prefix:
            raise argparse.ArgumentTypeError(f"'{item}' is not enum:PREFIX")
        pairs.append((enum.strip(), prefix.strip()))
    return tuple(pairs)


def source_name(path):
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def main():
    parser = argparse.ArgumentParser(
        description="Write a register header from a field table and the RTL packages. "
        "The defaults give sw/mrt_regs.h.")
    parser.add_argument("--table", type=Path, default=ROOT / "sw" / "mrt_regs.csv")
    parser.add_argument("--reg-pkg", type=Path, default=ROOT / "rtl" / "pkg" / "mrt_reg_pkg.sv")
    parser.add_argument("--pkg", type=Path, default=ROOT / "rtl" / "pkg" / "mrt_pkg.sv")
    parser.add_argument("--out", type=Path, default=ROOT / "sw" / "mrt_regs.h")
    parser.add_argument("--prefix", default="MRT", help="prefix of every C name")
    parser.add_argument("--title", default="Murter-COT register map")
    parser.add_argument("--enums", type=parse_enums, default=ENUMS,
                        help="enumerations to copy, as enum:PREFIX,enum:PREFIX")
    parser.add_argument("--array-suffix", default="0",
                        help="suffix of the address constant of an array's first word")
    parser.add_argument("--check-resets", action="store_true",
                        help="also compare the package's Reset constants and reg_fields() "
                        "with the table")
    parser.add_argument("--check", action="store_true", help="compare with the header on disk")
    args = parser.parse_args()

    try:
        print(f"reading {args.table}")
        registers = read_table(args.table)
        check_layout(registers)
        print(f"  {len(registers)} registers, "
              f"{sum(len(r['fields']) for r in registers)} fields")
        print(f"checking offsets against {args.reg_pkg}")
        addresses, id_value = read_addresses(args.reg_pkg)
        check_addresses(registers, addresses, id_value, args.array_suffix)
        print(f"  {len(addresses)} address constants agree")
        if args.check_resets:
            resets = read_resets(args.reg_pkg)
            check_resets(registers, resets)
            print(f"  {len(resets)} reset constants agree")
            masks = read_field_masks(args.reg_pkg)
            check_field_masks(registers, masks)
            print(f"  writable bits of {len(masks)} registers agree")
        print(f"reading enumerations from {args.pkg}")
        enums = read_enums(args.pkg)
        sources = [source_name(path) for path in (args.table, args.reg_pkg, args.pkg)]
        text = render(registers, enums, sources, args)
    except (MapError, OSError, KeyError) as exc:
        print(f"error: {exc}", file=sys.stderr)
        return 1

    if args.check:
        if not args.out.exists() or args.out.read_text() != text:
            print(f"error: {args.out} is not up to date, run sw/gen_regs_header.py "
                  "with the same options", file=sys.stderr)
            return 1
        print(f"{args.out} is up to date")
        return 0
    args.out.write_text(text)
    print(f"wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
