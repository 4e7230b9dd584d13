#!/usr/bin/env python3
"""Print the cell count, area and slack from a synthesis log."""

import re
import sys


def main():
    path = sys.argv[1]
    text = open(path, encoding="utf-8", errors="replace").read()
    found = re.search(
        r"(\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of (\d+) ps is "
        r"(met|missed) (?:with|by) (\d+) ps",
        text,
    )
    if not found:
        print(f"synth summary: no timing summary line in {path}")
        return 1
    cells, regs, area, period, verdict, margin = found.groups()
    slack = int(margin) if verdict == "met" else -int(margin)
    print(f"synth summary: cells {cells}, registers {regs}, area {area} um2, "
          f"period {period} ps, estimated slack {slack} ps ({verdict})")
    if "FLOW-042" in text:
        print("synth summary: the clock was relaxed on a failing path (FLOW-042)")
        return 1
    return 0 if verdict == "met" else 1


if __name__ == "__main__":
    sys.exit(main())
