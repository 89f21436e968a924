#!/usr/bin/env python3
# ============================================================================
# macro_abstract.py : register-file abstract with supply rails off the pins
# ============================================================================

import os
import re
import sys

SUPPLY_NETS   = ("VDD", "VSS")
SUPPLY_INSET  = 0.096
RECT_PATTERN  = re.compile(
    r"^(\s*RECT\s+)([\d.]+)(\s+)([\d.]+)(\s+)([\d.]+)(\s+)([\d.]+)(\s*;.*)$")
SIZE_PATTERN  = re.compile(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;")
PIN_PATTERN   = re.compile(r"^\s*PIN\s+(\S+)")
END_PATTERN   = re.compile(r"^\s*END\s+(\S+)")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: macro_abstract.py SOURCE_LEF OUTPUT_LEF")
    source, output = sys.argv[1:3]

    width = None
    pin = None
    moved = 0
    lines = []
    with open(source) as handle:
        for line in handle:
            size = SIZE_PATTERN.match(line)
            if size:
                width = float(size.group(1))
            start = PIN_PATTERN.match(line)
            if start:
                pin = start.group(1)
            elif pin and END_PATTERN.match(line) and line.split()[1] == pin:
                pin = None

            # supply rails only, both ends pulled in
            rect = RECT_PATTERN.match(line)
            if rect and pin in SUPPLY_NETS:
                if width is None:
                    sys.exit(f"macro_abstract: no SIZE before the rails in {source}")
                left = max(float(rect.group(2)), SUPPLY_INSET)
                right = min(float(rect.group(6)), width - SUPPLY_INSET)
                line = (f"{rect.group(1)}{left:.3f}{rect.group(3)}{rect.group(4)}"
                        f"{rect.group(5)}{right:.3f}{rect.group(7)}{rect.group(8)}"
                        f"{rect.group(9)}\n")
                moved += 1
            lines.append(line)

    if moved == 0:
        sys.exit(f"macro_abstract: no supply rails found in {source}")
    # Runs can share the output folder, so the file is replaced whole.
    partial = f"{output}.{os.getpid()}"
    with open(partial, "w") as handle:
        handle.writelines(lines)
    os.replace(partial, output)


if __name__ == "__main__":
    main()
