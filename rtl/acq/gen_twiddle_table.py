#!/usr/bin/env python3
"""Write the twiddle table of hm_acq_twiddle.sv in place."""

import math
import re
import sys
from pathlib import Path

ENTRIES = 1024
SCALE = 1 << 14
TARGET = Path(__file__).with_name("hm_acq_twiddle.sv")


def round_half_up(value):
    return math.floor(value + 0.5)


def entry(index):
    angle = -2.0 * math.pi * index / 2048
    real = round_half_up(math.cos(angle) * SCALE) & 0xFFFF
    imag = round_half_up(math.sin(angle) * SCALE) & 0xFFFF
    return f"      32'h{real:04x}{imag:04x}"


def main():
    text = TARGET.read_text()
    table = ",\n".join(entry(i) for i in range(ENTRIES))
    new = re.sub(r"(Table\[Entries\] = '\{\n).*?(\n  \};)", lambda m: m.group(1) + table + m.group(2),
                 text, count=1, flags=re.S)
    if "--check" in sys.argv:
        print("twiddle table up to date" if new == text else "twiddle table differs")
        return 0 if new == text else 1
    TARGET.write_text(new)
    print(f"wrote {ENTRIES} entries to {TARGET.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
