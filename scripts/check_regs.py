#!/usr/bin/env python3
"""Check the C register header against the register table of the specification.

Usage: check_regs.py [doc/interface.rst] [sw/ldg_regs.h]
"""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Field macros of IRQ_STATUS and IRQ_ENABLE share one prefix
FIELD_ALIASES = {"IRQ": "IRQ_STATUS"}

# Code groups and the register or sentence that defines them
CODE_GROUPS = {
    "COMMIT_STATUS": "COMMIT_STATUS",
    "LANE": "LANE_STATE",
    "ROLE": "Roles",
    "DIRECTION": "Directions",
}


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL: {message}")


def parse_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)", text)
    if not match:
        return None
    return int(match.group(1), 0)


def read_list_tables(section_text):
    """Return the rows of every list-table in the text as lists of cells."""
    rows = []
    row = None
    for line in section_text.splitlines():
        start = re.match(r"^\s*\* - (.*)$", line)
        cell = re.match(r"^\s{5,}- (.*)$", line)
        if start:
            row = [start.group(1).strip()]
            rows.append(row)
        elif cell and row is not None:
            row.append(cell.group(1).strip())
        elif row is not None and line.strip() and line.startswith("       "):
            row[-1] = (row[-1] + " " + line.strip()).strip()
        elif row is not None and line.strip() == "-":
            row.append("")
    return rows


def read_registers(doc_text):
    match = re.search(r"\nRegisters\n-+\n(.*?)\n[A-Z][^\n]*\n-+\n", doc_text, re.S)
    if not match:
        raise ValueError("no Registers section")
    section = match.group(1)
    # Empty cells are written as a dash with nothing after it
    section = re.sub(r"^(\s+)- $", r"\1- ", section, flags=re.M)
    registers = []
    for row in read_list_tables(section):
        if row[0] == "Address":
            continue
        if len(row) != 5:
            raise ValueError(f"register row with {len(row)} cells: {row}")
        address, name, access, reset, fields = row
        array = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d+)([a-z])", address)
        entry = {
            "name": re.sub(r"\[[a-z]\]$", "", name),
            "access": access,
            "reset": reset,
            "fields": fields,
        }
        if array:
            entry["base"] = int(array.group(1), 16)
            entry["stride"] = int(array.group(2))
        else:
            value = parse_number(address)
            if value is None:
                raise ValueError(f"unparsed address {address!r}")
            entry["address"] = value
        registers.append(entry)
    return registers


def read_header(header_text):
    macros = {}
    functions = set()
    for line in header_text.splitlines():
        function = re.match(r"#define\s+(LDG_\w+)\(", line)
        if function:
            functions.add(function.group(1))
            continue
        match = re.match(r"#define\s+(LDG_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line)
        if match:
            macros[match.group(1)] = int(match.group(2), 0)
        elif line.startswith("#define") and not line.startswith("#define LDG_REGS_H"):
            raise ValueError(f"unparsed header line: {line}")
    return macros, functions


def field_ranges(fields):
    ranges = set()
    for hi, lo in re.findall(r"\[(\d+)(?::(\d+))?\]", fields):
        high = int(hi)
        low = int(lo) if lo else high
        ranges.add((high, low))
    return ranges


def code_labels(text):
    """Map 'N label' pairs in a field or sentence to label words."""
    labels = {}
    for number, label in re.findall(r"\b(\d) ([A-Za-z][A-Za-z0-9 ]*?)(?=,|\.|$| and )", text):
        labels[int(number)] = label.strip().lower()
    return labels


def main():
    doc_path = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "doc" / "interface.rst"
    header_path = Path(sys.argv[2]) if len(sys.argv) > 2 else ROOT / "sw" / "ldg_regs.h"
    checker = Checker()

    print(f"check_regs: reading {doc_path.name} and {header_path.name}")
    doc_text = doc_path.read_text()
    try:
        registers = read_registers(doc_text)
        macros, functions = read_header(header_path.read_text())
    except ValueError as error:
        print(f"FAIL: {error}")
        print("0 passed, 1 failed")
        return 1
    print(f"check_regs: {len(registers)} registers in the table, {len(macros)} header macros")
    if not registers:
        print("FAIL: register table is empty")
        print("0 passed, 1 failed")
        return 1

    used = set()
    by_name = {}

    # Addresses and names
    for register in registers:
        name = register["name"]
        by_name[name] = register
        if "address" in register:
            macro = f"LDG_{name}"
            used.add(macro)
            checker.check(macro in macros, f"{macro} missing")
            if macro in macros:
                checker.check(macros[macro] == register["address"],
                              f"{macro} is 0x{macros[macro]:03X}, "
                              f"table says 0x{register['address']:03X}")
        else:
            for suffix, key in (("_BASE", "base"), ("_STRIDE", "stride")):
                macro = f"LDG_{name}{suffix}"
                used.add(macro)
                checker.check(macro in macros, f"{macro} missing")
                if macro in macros:
                    checker.check(macros[macro] == register[key],
                                  f"{macro} is 0x{macros[macro]:X}, "
                                  f"table says 0x{register[key]:X}")
            checker.check(f"LDG_{name}" in functions, f"LDG_{name}(index) missing")

    # Reset values
    for register in registers:
        name = register["name"]
        reset = register["reset"]
        macro = f"LDG_{name}_RESET"
        split = re.fullmatch(r"(\S+) for [a-z] < \w+, (\S+) otherwise", reset)
        if split:
            used.update({macro, f"{macro}_ABSENT"})
            for reset_macro, text in ((macro, split.group(1)), (f"{macro}_ABSENT", split.group(2))):
                checker.check(macros.get(reset_macro) == parse_number(text),
                              f"{reset_macro} does not match {text}")
        elif parse_number(reset) is not None:
            used.add(macro)
            checker.check(macros.get(macro) == parse_number(reset),
                          f"{macro} does not match {reset}")
        else:
            print(f"check_regs: {name} has no fixed reset value ({reset or 'none'})")
            checker.check(macro not in macros, f"{macro} defined for a register without one")
            used.add(macro)

    # Field shifts and masks lie on documented ranges
    field_count = 0
    for macro, mask in macros.items():
        if not macro.endswith("_MASK"):
            continue
        stem = macro[len("LDG_"):-len("_MASK")]
        shift_macro = f"LDG_{stem}_SHIFT"
        used.update({macro, shift_macro})
        owner = None
        for name in sorted(list(by_name) + list(FIELD_ALIASES), key=len, reverse=True):
            if stem.startswith(name + "_"):
                owner = FIELD_ALIASES.get(name, name)
                break
        checker.check(owner is not None, f"{macro} names no register")
        if owner is None:
            continue
        checker.check(shift_macro in macros, f"{shift_macro} missing")
        low = (mask & -mask).bit_length() - 1
        high = mask.bit_length() - 1
        checker.check(mask == ((1 << (high + 1)) - (1 << low)), f"{macro} is not contiguous")
        checker.check(macros.get(shift_macro) == low, f"{shift_macro} is not the low bit of {macro}")
        fields = by_name[owner]["fields"]
        ranges = field_ranges(fields)
        checker.check((high, low) in ranges,
                      f"{macro} covers [{high}:{low}], not a field of {owner} ({fields})")
        field_count += 1
    print(f"check_regs: {field_count} field masks checked")

    # Field minimums against the value the register clamps to
    for macro, value in macros.items():
        if not macro.endswith("_MIN"):
            continue
        stem = macro[len("LDG_"):-len("_MIN")]
        used.add(macro)
        owner = next((n for n in sorted(by_name, key=len, reverse=True)
                      if stem.startswith(n + "_")), None)
        checker.check(owner is not None, f"{macro} names no register")
        if owner is None:
            continue
        field = stem[len(owner) + 1:]
        fields = by_name[owner]["fields"]
        clamp = re.search(rf"{field} \([^)]*\)\. A value below (\d+) is stored", fields)
        checker.check(clamp is not None and int(clamp.group(1)) == value,
                      f"{macro} = {value}, {owner} gives {fields!r}")

    # Codes against their definitions
    sentences = {
        "Roles": re.search(r"Roles are ([^.]*)\.", doc_text),
        "Directions": re.search(r"Directions are ([^.]*)\.", doc_text),
    }
    for macro, value in macros.items():
        if macro in used:
            continue
        group = next((g for g in sorted(CODE_GROUPS, key=len, reverse=True)
                      if macro.startswith(f"LDG_{g}_")), None)
        checker.check(group is not None, f"{macro} is neither a register nor a known code")
        if group is None:
            continue
        source = CODE_GROUPS[group]
        if source in by_name:
            text = by_name[source]["fields"]
        else:
            found = sentences[source]
            checker.check(found is not None, f"no sentence defines {source}")
            if found is None:
                continue
            text = found.group(1)
        labels = code_labels(text)
        label = macro[len(f"LDG_{group}_"):].lower().replace("_", " ")
        checker.check(value in labels and labels[value].startswith(label),
                      f"{macro} = {value}, the specification gives {labels.get(value)!r}")
        used.add(macro)

    print(f"{checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
