#!/usr/bin/env python3
"""Compare the register tables of doc/registers.rst with sw/cll_regs.h."""

import re
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
header = (root / "sw" / "cll_regs.h").read_text()
doc = (root / "doc" / "registers.rst").read_text()

defines = {}
for name, value in re.findall(r"^#define (CLL_\w+) (0x[0-9A-Fa-f]+|\d+)u$", header, re.M):
    defines[name] = int(value, 0)


def tables(text):
    """Yield the rows of every list-table as lists of cell strings."""
    for block in re.split(r"\.\. list-table::", text)[1:]:
        rows = []
        for line in block.splitlines()[1:]:
            if line and not line.startswith(" "):
                break
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - ") and rows:
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
        yield rows


def mask(bits):
    high, _, low = bits.partition(":")
    low = low or high
    return ((1 << (int(high) - int(low) + 1)) - 1) << int(low), int(low)


field_prefix = {
    "PARAM": "CLL_PARAM_",
    "DEPTH": "CLL_DEPTH_",
    "CONTROL": "CLL_CONTROL_",
    "STATUS": "CLL_STATUS_",
    "SEQ_STATUS": "CLL_SEQ_",
    "LOG_STATUS": "CLL_LOG_STATUS_",
}

errors = []
checked = 0


def expect(name, value):
    global checked
    checked += 1
    if defines.get(name) != value:
        errors.append(f"{name}: header {defines.get(name)}, document {value}")


for rows in tables(doc):
    head = rows[0] if rows else []
    for row in rows[1:]:
        if head[:2] == ["Offset", "Name"] and row[1] != "counters":
            expect(f"CLL_REG_{row[1]}", int(row[0], 16))
        elif head[:3] == ["Register", "Bits", "Name"]:
            field_mask, shift = mask(row[1])
            prefix = field_prefix[row[0]]
            expect(f"{prefix}{row[2]}_MASK", field_mask)
            expect(f"{prefix}{row[2]}_SHIFT", shift)
        elif head[:2] == ["Bit", "Name"]:
            expect(f"CLL_IRQ_{row[1]}", 1 << int(row[0]))
        elif head[:2] == ["Bits", "Name"]:
            field_mask, shift = mask(row[0])
            expect(f"CLL_LOG_{row[1]}_MASK", field_mask)
            expect(f"CLL_LOG_{row[1]}_SHIFT", shift)
        elif head[:3] == ["Index", "Offset", "Name"]:
            expect(f"CLL_CNT_{row[2]}", int(row[0]))
            checked += 1
            if 0x100 + 4 * int(row[0]) != int(row[1], 16):
                errors.append(f"counter {row[2]}: offset {row[1]} is not 0x100 + 4 * {row[0]}")

counters = len(re.findall(r"^#define CLL_CNT_", header, re.M))
expect("CLL_COUNTERS", counters)

for error in errors:
    print("MISMATCH", error)
print(f"header check: {checked} values compared, {len(errors)} mismatches")
sys.exit(1 if errors or checked < 100 else 0)
