#!/usr/bin/env python3
"""Register header check

Compares the register offsets, reset values and field positions in the
register tables of doc/interface.rst with the definitions in sw/tlr_regs.h.
Exits non-zero on any mismatch or when either file is missing.
"""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "tlr_regs.h"

# Name tokens that carry no meaning beyond the register or field name
PREFIX_TOKENS = {"TLR", "REG", "REGS", "CSR"}
OFFSET_TOKENS = {"OFFSET", "OFF", "ADDR", "ADDRESS", "OFS"}
RESET_TOKENS = {"RESET", "RST", "DEFAULT", "VALUE", "VAL", "RESETVAL"}
SHIFT_TOKENS = {"SHIFT", "POS", "LSB", "BIT", "OFFSET", "IDX", "INDEX"}
MASK_TOKENS = {"MASK", "MSK", "BITS"}
WIDTH_TOKENS = {"WIDTH", "W", "LEN", "SIZE"}


def parse_list_tables(text):
    """Return (caption, rows) for every list-table, rows as lists of cells."""
    tables = []
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        match = re.match(r"\s*\.\. list-table::\s*(.*)$", lines[i])
        if not match:
            i += 1
            continue
        caption = match.group(1).strip()
        i += 1
        rows = []
        cell_indent = None
        while i < len(lines):
            line = lines[i]
            if line.strip() == "" or line.strip().startswith(":"):
                i += 1
                continue
            if not line.startswith(" "):
                break
            row = re.match(r"(\s*)\* - ?(.*)$", line)
            cell = re.match(r"(\s*)- ?(.*)$", line)
            if row:
                rows.append([row.group(2).strip()])
                cell_indent = len(row.group(1)) + 2
            elif cell and rows and len(cell.group(1)) == cell_indent:
                rows[-1].append(cell.group(2).strip())
            elif rows:
                rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
            else:
                break
            i += 1
        tables.append((caption, rows))
    return tables


def literal(cell):
    return cell.replace("``", "").strip()


def parse_number(cell):
    cell = literal(cell).split()[0]
    return int(cell, 0)


def parse_bits(cell):
    cell = literal(cell)
    if ":" in cell:
        msb, lsb = (int(x) for x in cell.split(":"))
    else:
        msb = lsb = int(cell)
    return lsb, msb - lsb + 1


def parse_spec(text):
    registers = {}
    fields = {}
    states = {}
    for caption, rows in parse_list_tables(text):
        if not rows:
            continue
        head = [literal(c).lower() for c in rows[0]]
        if caption == "" and head[:4] == ["offset", "name", "access", "reset"]:
            for row in rows[1:]:
                name = literal(row[1])
                registers[name] = {
                    "offset": parse_number(row[0]),
                    "access": literal(row[2]),
                    "reset": parse_number(row[3]),
                }
        if head[:2] == ["code", "state"]:
            for row in rows[1:]:
                states[literal(row[1]).upper()] = parse_number(row[0])
        match = re.match(r"(\w+) fields$", caption)
        if match and head[:2] in (["bit", "field"], ["bits", "field"]):
            fields[match.group(1)] = [(literal(row[1]), *parse_bits(row[0])) for row in rows[1:]]
    severities = {}
    sentence = re.search(r"bit 0\s+low, bit 1\s+medium, bit 2\s+high", text)
    if sentence:
        severities = {"LOW": 0, "MEDIUM": 1, "HIGH": 2}
    return registers, fields, states, severities


def evaluate(expr, known):
    expr = re.sub(r"/\*.*?\*/", "", expr)
    expr = re.sub(r"//.*$", "", expr).strip()
    expr = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b", r"\1", expr)
    expr = re.sub(r"\(\s*u?int\d*_t\s*\)", "", expr)
    expr = re.sub(r"\(\s*unsigned(\s+int|\s+long)?\s*\)", "", expr)
    if not expr or not re.fullmatch(r"[\w\s()<>|&~+\-*^]+", expr):
        return None
    for name in re.findall(r"\b[A-Za-z_]\w*\b", expr):
        if name not in known:
            return None
        expr = re.sub(r"\b%s\b" % name, "(%d)" % known[name], expr)
    try:
        return eval(expr, {"__builtins__": {}}) & 0xFFFFFFFF
    except Exception:
        return None


def parse_header(text):
    text = re.sub(r"\\\n", " ", text)
    defines = {}
    for line in text.splitlines():
        match = re.match(r"\s*#\s*define\s+([A-Za-z_]\w*)\s+(.+)$", line)
        if not match:
            continue
        value = evaluate(match.group(2), defines)
        if value is not None:
            defines[match.group(1)] = value
    return defines


def find(defines, words, extra_sets):
    """Macros whose name is the words plus prefix tokens and one token from extra_sets."""
    word_tokens = words.upper().split("_")
    hits = []
    for name, value in defines.items():
        tokens = name.upper().split("_")
        for start in range(len(tokens) - len(word_tokens) + 1):
            if tokens[start:start + len(word_tokens)] != word_tokens:
                continue
            rest = set(tokens[:start] + tokens[start + len(word_tokens):]) - PREFIX_TOKENS
            for extra in extra_sets:
                if (extra is None and not rest) or (extra is not None and rest and rest <= extra):
                    hits.append((name, value))
            break
    return hits


class Checker:
    def __init__(self):
        self.errors = 0
        self.checks = 0

    def check(self, ok, message):
        self.checks += 1
        if ok:
            print("  ok    %s" % message)
        else:
            self.errors += 1
            print("  FAIL  %s" % message)


def main():
    for path in (SPEC, HEADER):
        if not path.is_file():
            print("FAIL: %s is missing" % path.relative_to(ROOT))
            return 1

    registers, fields, states, severities = parse_spec(SPEC.read_text())
    defines = parse_header(HEADER.read_text())
    print("Read %d registers and %d field tables from %s" %
          (len(registers), len(fields), SPEC.relative_to(ROOT)))
    print("Read %d numeric macros from %s" % (len(defines), HEADER.relative_to(ROOT)))
    if len(registers) < 16 or not fields or not states or not severities:
        print("FAIL: register tables not found in the specification")
        return 1

    result = Checker()

    # Check offsets and reset values
    print("Registers")
    for name, reg in registers.items():
        offsets = [h for h in find(defines, name, [None, OFFSET_TOKENS])
                   if h[1] == reg["offset"] or h[0].upper().split("_")[-1] in OFFSET_TOKENS]
        if not offsets:
            offsets = find(defines, name, [None, OFFSET_TOKENS])
        result.check(any(v == reg["offset"] for _, v in offsets) and
                     all(v == reg["offset"] for _, v in offsets),
                     "%-15s offset 0x%03X: %s" % (name, reg["offset"],
                                                  ", ".join("%s=0x%X" % h for h in offsets) or "no macro"))
        resets = find(defines, name, [RESET_TOKENS])
        if not resets and "_" in name:
            # Fall back to a reset value shared by a group (TLR_CNT_RESET)
            resets = find(defines, name.split("_")[0], [RESET_TOKENS])
        result.check(bool(resets) and all(v == reg["reset"] for _, v in resets),
                     "%-15s reset 0x%08X: %s" % (name, reg["reset"],
                                                 ", ".join("%s=0x%X" % h for h in resets) or "no macro"))

    # Check field positions and masks
    print("Fields")
    for reg_name, table in fields.items():
        for field, lsb, width in table:
            words = "%s_%s" % (reg_name, field)
            mask = ((1 << width) - 1) << lsb
            shifts = find(defines, words, [SHIFT_TOKENS])
            masks = find(defines, words, [MASK_TOKENS])
            widths = find(defines, words, [WIDTH_TOKENS])
            plain = find(defines, words, [None])
            found = shifts + masks + widths + plain
            good = bool(found)
            for _, value in shifts:
                good &= value == lsb
            for _, value in masks:
                good &= value in (mask, (1 << width) - 1) if shifts else value == mask
            for _, value in widths:
                good &= value == width
            for _, value in plain:
                good &= value == mask or (width == 1 and value == lsb and not masks and lsb != 0)
            result.check(good, "%-26s bits %d+:%d: %s" % (words, lsb, width,
                                                         ", ".join("%s=0x%X" % h for h in found) or "no macro"))

    # Check link state codes
    print("Link states")
    for name, code in states.items():
        hits = find(defines, "LINK_" + name, [None])
        result.check(bool(hits) and all(v == code for _, v in hits),
                     "%-26s code %d: %s" % ("LINK_" + name, code,
                                            ", ".join("%s=0x%X" % h for h in hits) or "no macro"))

    # Check severity bits of INT_STATUS, INT_ENABLE and INT_MASK
    print("Severities")
    for name, bit in severities.items():
        shifts = find(defines, "SEV_" + name, [SHIFT_TOKENS])
        masks = find(defines, "SEV_" + name, [MASK_TOKENS, None])
        good = bool(shifts + masks)
        good &= all(v == bit for _, v in shifts) and all(v == 1 << bit for _, v in masks)
        result.check(good, "%-26s bit %d: %s" % ("SEV_" + name, bit,
                                                 ", ".join("%s=0x%X" % h for h in shifts + masks) or "no macro"))

    print("%d checks, %d mismatches" % (result.checks, result.errors))
    return 1 if result.errors else 0


if __name__ == "__main__":
    sys.exit(main())
