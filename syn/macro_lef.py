#!/usr/bin/env python3
"""Copy of the 128x64 register file's LEF with its M4 supply straps cut back from the pins.

The platform's fakeregfile_128x64 draws its M4 straps from x = 0.048 um, 0.024 um from the
pin column, where the end-of-line rule wants 0.04 um. Its 64x64 and 32x46 siblings start
their straps at 0.096 um, so the copy takes their extent.
"""
import re
import sys
from pathlib import Path

source, out_dir = Path(sys.argv[1]), Path(sys.argv[2])
text = source.read_text()
width = float(re.search(r"SIZE ([\d.]+) BY", text).group(1))
left, right = 0.096, round(width - 0.096, 3)


def trim(pin):
    def clip(match):
        x1, y1, x2, y2 = (float(value) for value in match.groups())
        return f"RECT {max(x1, left):.3f} {y1:.3f} {min(x2, right):.3f} {y2:.3f} ;"
    return re.sub(r"RECT ([\d.]+) ([\d.]+) ([\d.]+) ([\d.]+) ;", clip, pin.group(0))


text, count = re.subn(r"PIN (VDD|VSS)\b.*?END \1", trim, text, flags=re.S)
if count != 2:
    sys.exit(f"{source}: expected VDD and VSS pins, found {count}")
out_dir.mkdir(parents=True, exist_ok=True)
(out_dir / source.name).write_text(text)
