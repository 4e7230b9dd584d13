#!/usr/bin/env python3
"""Cells of each unit, from the per-module cell report of a synthesis run."""

import argparse
import re
import sys

# Small helpers are counted in the unit that holds them
FOLDED = {"bol_ram_sp", "bol_fifo", "bol_ext_word_check"}

SECTION = re.compile(r"^=== (.+) ===$")
TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s{3}(\S+)$")


def base_name(module):
    """Strip the parameter hash and variant number that synthesis adds."""
    name = re.sub(r"\$\d+$", "", module)
    return re.sub(r"__[0-9a-f]{8}$", "", name)


def read_report(path):
    modules = {}
    hierarchy_total = None
    current = None
    with open(path, encoding="utf-8", errors="replace") as report:
        for line in report:
            line = line.rstrip("\n")
            header = SECTION.match(line)
            if header:
                name = header.group(1)
                if name == "design hierarchy":
                    current = "design hierarchy"
                else:
                    current = modules.setdefault(
                        name, {"cells": {}, "children": {}, "total": None})
                continue
            if current is None:
                continue
            total = TOTAL.match(line)
            if total:
                if current == "design hierarchy":
                    hierarchy_total = int(total.group(1))
                else:
                    current["total"] = int(total.group(1))
                continue
            if current == "design hierarchy":
                continue
            child = SUBMODULE.match(line)
            if child:
                current["children"][child.group(2)] = int(child.group(1))
                continue
            cell = CELL.match(line)
            if cell:
                current["cells"][cell.group(3)] = int(cell.group(1))
    return modules, hierarchy_total


def flat_counts(modules, name, memo):
    """Library cells, flip-flops and macros of one module with all below it."""
    if name in memo:
        return memo[name]
    module = modules[name]
    cells = sum(module["cells"].values())
    flops = sum(n for cell, n in module["cells"].items() if cell.startswith("DFF"))
    macros = sum(n for cell, n in module["cells"].items() if cell.startswith("fakeram"))
    for child, count in module["children"].items():
        if child not in modules:
            raise ValueError(f"module {child} has no section in the report")
        below = flat_counts(modules, child, memo)
        cells += count * below[0]
        flops += count * below[1]
        macros += count * below[2]
    memo[name] = (cells, flops, macros)
    return memo[name]


def unit_counts(modules, name, copies, units):
    """Add one module's own cells to its unit, folding helpers into the parent."""
    module = modules[name]
    unit = base_name(name)
    own = module["cells"]
    row = units.setdefault(unit, {"instances": 0, "cells": 0, "flops": 0, "macros": 0})
    row["instances"] += copies
    row["cells"] += copies * sum(own.values())
    row["flops"] += copies * sum(n for cell, n in own.items() if cell.startswith("DFF"))
    row["macros"] += copies * sum(n for cell, n in own.items() if cell.startswith("fakeram"))
    for child, count in module["children"].items():
        if base_name(child) in FOLDED:
            memo = {}
            cells, flops, macros = flat_counts(modules, child, memo)
            row["cells"] += copies * count * cells
            row["flops"] += copies * count * flops
            row["macros"] += copies * count * macros
        else:
            unit_counts(modules, child, copies * count, units)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", help="per-module cell report of the run")
    parser.add_argument("--top", default="bol_top")
    parser.add_argument("--rst", action="store_true", help="print a reStructuredText table")
    args = parser.parse_args()

    try:
        modules, hierarchy_total = read_report(args.report)
    except OSError as error:
        print(f"cell table: cannot read {args.report}: {error}")
        return 1
    if args.top not in modules:
        print(f"cell table: no section for {args.top} in {args.report}")
        return 1
    if hierarchy_total is None and not modules[args.top]["children"]:
        hierarchy_total = modules[args.top]["total"]
    if hierarchy_total is None:
        print(f"cell table: no design hierarchy total in {args.report}")
        return 1
    for name, module in modules.items():
        if module["total"] is None:
            print(f"cell table: no cell total for {name}")
            return 1
        own = sum(module["cells"].values())
        if own != module["total"]:
            print(f"cell table: {name} lists {own} cells, its total says {module['total']}")
            return 1

    units = {}
    try:
        unit_counts(modules, args.top, 1, units)
        total = flat_counts(modules, args.top, {})[0]
    except ValueError as error:
        print(f"cell table: {error}")
        return 1
    if total != hierarchy_total:
        print(f"cell table: units add up to {total} cells, the report's total is {hierarchy_total}")
        return 1

    # Print the largest units first
    rows = sorted(units.items(), key=lambda item: -item[1]["cells"])
    header = ("Unit (module)", "Instances", "Cells", "Flip-flops", "RAM macros", "Share")
    lines = []
    for unit, row in rows:
        share = f"{100.0 * row['cells'] / total:.1f} %"
        lines.append((unit, str(row["instances"]), f"{row['cells']:,}", f"{row['flops']:,}",
                      str(row["macros"]), share))
    lines.append(("Total", "", f"{total:,}", f"{sum(r['flops'] for r in units.values()):,}",
                  str(sum(r["macros"] for r in units.values())), "100.0 %"))
    widths = [max(len(line[i]) for line in lines + [header]) for i in range(len(header))]
    if args.rst:
        rule = "  ".join("=" * width for width in widths)
        print(rule)
        print("  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
        print(rule)
        for line in lines:
            if line[0] == "Total":
                print(rule)
            print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
        print(rule)
    else:
        for line in [header] + lines:
            print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    return 0


if __name__ == "__main__":
    sys.exit(main())
