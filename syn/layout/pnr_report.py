#!/usr/bin/env python3
"""Layout figures of each laid-out module, read from the flow's reports."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read(path, netlist_time):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    if path.stat().st_mtime < netlist_time:
        raise ReportError(f"{path} is older than the netlist laid out")
    return path.read_text(encoding="utf-8", errors="replace")


def laid_out_netlist(folder, base):
    # Confirm that the flow laid out the netlist synthesized last, and give
    # its time, before which no report can belong to it.
    synthesized = folder / "synth" / f"{folder.name}_net.v"
    laid_out = folder / "results" / base / "1_2_yosys.v"
    for path in (synthesized, laid_out):
        if not path.is_file():
            raise ReportError(f"missing netlist {path}")
    if synthesized.read_bytes() != laid_out.read_bytes():
        raise ReportError(f"{laid_out} is not the netlist synthesized last ({synthesized})")
    return laid_out.stat().st_mtime


def corner_figures(path, netlist_time):
    figures = {}
    for line in read(path, netlist_time).splitlines():
        slack = re.fullmatch(r"slack (\S+) (setup|hold) worst (\S+) total (\S+)", line.strip())
        count = re.fullmatch(r"(cells|area|unrouted) (\S+)", line.strip())
        if slack:
            corner, check, worst, total = slack.groups()
            figures[(corner, check)] = (float(worst), float(total))
        elif count:
            figures[count.group(1)] = float(count.group(2))
        elif line.strip():
            raise ReportError(f"unparsed line in {path}: {line.strip()}")
    for key in [(c, k) for c in CORNERS for k in CHECKS] + ["cells", "area", "unrouted"]:
        if key not in figures:
            raise ReportError(f"{path} has no figure for {key}")
    return figures


def drc_count(report_path, log_path, netlist_time):
    # Count the markers of the router's final report, and check them against
    # the count the router logged after its last pass.
    markers = len(re.findall(r"^\s*violation type:", read(report_path, netlist_time), re.MULTILINE))
    logged = re.findall(r"Number of violations = (\d+)\.", read(log_path, netlist_time))
    if not logged:
        raise ReportError(f"no violation count in {log_path}")
    if int(logged[-1]) != markers:
        raise ReportError(f"{report_path} lists {markers} violations, {log_path} logs {logged[-1]}")
    return markers


def check_unit(folder):
    unit = folder.name
    base = Path("asap7") / unit / "base"
    netlist_time = laid_out_netlist(folder, base)
    figures = corner_figures(folder / "reports" / base / "6_corners.rpt", netlist_time)
    drc = drc_count(folder / "reports" / base / "5_route_drc.rpt",
                    folder / "logs" / base / "5_2_route.log", netlist_time)
    misses = []
    print(f"{unit}: {int(figures['cells'])} cells, {figures['area']:.1f} um2, "
          f"{int(figures['unrouted'])} unrouted nets, {drc} DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures[(corner, check)]
            print(f"  {corner} {check:5s}  worst slack {worst:8.1f} ps  total negative {total:10.1f} ps")
            if worst < 0 or total < 0:
                misses.append(f"negative {check} slack at {corner}")
    if figures["unrouted"] > 0:
        misses.append("unrouted nets")
    if drc > 0:
        misses.append("DRC violations")
    for miss in misses:
        print(f"  FAIL: {miss}")
    return not misses


def main():
    folders = [Path(arg) for arg in sys.argv[1:]]
    if not folders:
        print("pnr check: no layout folders given")
        return 1
    passed = 0
    for folder in folders:
        print(f"pnr check: reading {folder}")
        try:
            passed += check_unit(folder)
        except ReportError as error:
            print(f"  FAIL: {error}")
    print(f"pnr check: {passed} of {len(folders)} modules pass")
    return 0 if passed == len(folders) else 1


if __name__ == "__main__":
    sys.exit(main())
