#!/usr/bin/env python3
"""Group the failing endpoints of a synthesis run by unit and register."""

import argparse
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
BIT = re.compile(r"\[\d+\]")


def register(pin):
    """The register or port of a pin, without its bit, cell suffix and pin."""
    name = re.sub(r"/[A-Z_]+N?$", "", pin)
    name = re.sub(r"\$_\w+$", "", name)
    return BIT.sub("", name)


def unit(name):
    """The instance path down to the unit, such as u_x_lane.u_collector.

    Flat netlists join levels with a dot and kept ones with a slash. A lane
    counts as a level above its units."""
    parts = re.split(r"[./]", BIT.sub("", name))
    path = []
    for part in parts[:-1]:
        path.append(part)
        if part.startswith("u_") and not part.endswith("_lane"):
            return ".".join(path)
    return ".".join(path) if path else "(top ports)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ends", help="endpoint report, one line for each endpoint")
    parser.add_argument("--limit", type=int, default=0,
                        help="the number of endpoints that the report was asked for")
    parser.add_argument("--fail", action="store_true",
                        help="exit 2 if any endpoint has negative slack")
    args = parser.parse_args()

    groups = {}
    count = 0
    try:
        lines = open(args.ends, encoding="utf-8", errors="replace").read().splitlines()
    except OSError as error:
        print(f"failing paths: cannot read {args.ends}: {error}")
        return 1
    for line in lines:
        if not line.strip() or line.startswith("#") or line.lower() == "no path is found":
            continue
        found = ENDPOINT.match(line)
        if not found:
            print(f"failing paths: unparsed line: {line}")
            return 1
        end, slack, start = found.group(1), float(found.group(2)), found.group(3)
        key = (unit(end), register(start), register(end))
        group = groups.setdefault(key, {"ends": 0, "worst": 0.0})
        group["ends"] += 1
        group["worst"] = min(group["worst"], slack)
        count += 1

    worst = min((group["worst"] for group in groups.values()), default=0.0)
    print(f"failing paths: {count} endpoints with negative slack in {len(groups)} groups")
    if args.limit and count >= args.limit:
        print(f"failing paths: the report stopped at {args.limit} endpoints, so more may fail")
    for (where, start, end), group in sorted(groups.items(), key=lambda item: item[1]["worst"]):
        print(f"{group['worst']:9.1f} ps  {group['ends']:6d} ends  {where}: {start} -> {end}")
    if args.fail and count:
        print(f"failing paths: FAILED, {count} endpoints with negative slack, worst {worst:.1f} ps")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
