#!/usr/bin/env python3
# =============================================================================
# macro_lefs.py : macro abstracts with the M4 pin strip closed
# =============================================================================
"""Copy macro LEF files, closing the M4 gap between pin edge and obstruction.

The fakeregfile abstracts of ASAP7 stop their M4 obstruction 0.1 um inside
the pin edge, while their pins end at 0.024 um. The router then lands pin
wires in that strip and breaks the M4 spacing rules at the obstruction. The
fakeram7 abstracts run the obstruction over the pins, and these copies do
the same, so every pin is reached from outside the macro. Nothing else of
the abstract changes.
"""

import re
import sys
from pathlib import Path

GAP_LIMIT = 0.2


def close_gap(text):
    pin_edges = [float(m.group(1)) for m in re.finditer(
        r"LAYER M4 ;\s*RECT\s+0(?:\.0+)?\s+\S+\s+(\S+)\s+\S+\s*;", text.split("OBS")[0])]
    if not pin_edges:
        return text
    pin_edge = max(pin_edges)
    head, obstruction = text.split("  OBS", 1)

    def widen(match):
        low = float(match.group(2))
        if pin_edge <= low <= GAP_LIMIT:
            return f"{match.group(1)}0 {match.group(3)}"
        return match.group(0)

    obstruction = re.sub(r"(LAYER M4 ;\s*RECT\s+)(\S+) (\S+)", widen, obstruction)
    return head + "  OBS" + obstruction


def main():
    out_dir = Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    for source in map(Path, sys.argv[2:]):
        target = out_dir / source.name
        text = close_gap(source.read_text())
        if not target.exists() or target.read_text() != text:
            target.write_text(text)


if __name__ == "__main__":
    main()
