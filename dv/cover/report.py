#!/usr/bin/env python3
"""Merge the coverage data of one test run and gate it."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL_DIR = ROOT / "rtl"
SVA_DIR = ROOT / "dv" / "sva"
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.tsv"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
KNOWN_MISSES = ROOT / "dv" / "cover" / "known_misses.tsv"
LOGIC = re.compile(r"\b(always|assign)\b")
# A tie-off to a constant has no point of its own either
CONSTANT_TIE = re.compile(r"\bassign\s+\w+\s*=\s*(\{[^;]*\}|\d*'[bdh][0-9a-fA-F_]+)\s*;")
COVER_LABEL = re.compile(r"\b(cp_\w+)\s*:\s*cover\s+property\b")


def say(message):
    print(f"coverage: {message}", flush=True)


def data_files(data_root):
    return sorted(path for path in data_root.rglob("*.dat") if path.name.startswith("coverage"))


def read_points(path):
    # Each point line is C '<key/value pairs>' count, with \x01 before a key
    # and \x02 between a key and its value
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, start=1):
            if not line.startswith("C '"):
                continue
            quoted, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for pair in quoted[3:].split("\x01"):
                if pair:
                    key, _, value = pair.partition("\x02")
                    fields[key] = value
            if not count.strip().isdigit() or "f" not in fields or "l" not in fields:
                raise SystemExit(f"coverage: {path}:{number}: cannot read this point")
            points.append((fields, int(count)))
    return points


def design_file(name):
    # Only the shipped sources count, not the macro models, checkers or benches
    path = Path(name)
    if path.suffix not in (".v", ".vh") or path.parent.name != "rtl":
        return None
    candidate = RTL_DIR / path.name
    if not candidate.exists():
        return None
    if path.is_absolute() and path.resolve() != candidate.resolve():
        return None
    return path.name


def span_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(sources):
    entries = []
    with open(EXCLUSIONS, newline="") as table:
        rows = list(csv.reader(table, delimiter="\t"))
    if not rows or rows[0] != ["file", "line text", "reason"]:
        raise SystemExit(f"coverage: {EXCLUSIONS} must start with the header file, line text, reason")
    for number, row in enumerate(rows[1:], start=2):
        if not any(field.strip() for field in row):
            continue
        if len(row) != 3 or not row[2].strip():
            raise SystemExit(f"coverage: {EXCLUSIONS}:{number}: expected file, line text and a reason")
        name = Path(row[0].strip()).name
        if name not in sources:
            raise SystemExit(f"coverage: {EXCLUSIONS}:{number}: {row[0]} is not a design file")
        text = row[1].strip()
        lines = {index for index, source in enumerate(sources[name], start=1) if source.strip() == text}
        entries.append((number, name, text, lines))
    return entries


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the test run, searched for coverage*.dat")
    parser.add_argument("--out", default=None, help="output folder, default coverage/ beside the data")
    parser.add_argument("--check-data", action="store_true",
                        help="only say whether coverage data newer than the design sources is there")
    args = parser.parse_args()

    data_root = Path(args.data).resolve()
    files = data_files(data_root) if data_root.exists() else []

    # Take only the data of a whole instrumented run of dv/run_tests.py
    if files and not (data_root / "finished.txt").exists():
        say(f"{data_root} holds no finished instrumented run of every suite")
        files = []

    # Refuse data older than the design or the checkers
    newest_source = max(path.stat().st_mtime for path in list(RTL_DIR.glob("*.v*")) + list(SVA_DIR.glob("*.sv")))
    if files and max(path.stat().st_mtime for path in files) < newest_source:
        say(f"the coverage data in {data_root} is older than the design sources")
        files = []
    if args.check_data:
        say(f"{len(files)} coverage files in {data_root}" if files else f"no usable coverage data in {data_root}")
        return 0 if files else 3
    if not files:
        say(f"no coverage data in {data_root}, run make test first")
        return 1

    # Merge every run and annotate the sources
    out_dir = Path(args.out).resolve() if args.out else data_root / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    merged = out_dir / "merged.dat"
    say(f"merging {len(files)} coverage files from {data_root}")
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        say(f"verilator_coverage --write failed: {result.stderr.strip()}")
        return 1
    annotated = out_dir / "annotated"
    subprocess.run(["rm", "-rf", str(annotated)], check=True)
    result = subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                             "--annotate-min", "1", str(merged)], capture_output=True, text=True)
    if result.returncode != 0:
        say(f"verilator_coverage --annotate failed: {result.stderr.strip()}")
        return 1

    sources = {path.name: path.read_text(errors="replace").splitlines()
               for path in sorted(list(RTL_DIR.glob("*.v")) + list(RTL_DIR.glob("*.vh")))}
    exclusions = read_exclusions(sources)
    excluded_lines = {}
    for _, name, _, lines in exclusions:
        excluded_lines.setdefault(name, set()).update(lines)
    used = set()

    # Fold instances, runs and builds: a point counts as hit when any of them hits it
    line_hits = {}
    branch_hits = {}
    cover_hits = {}
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        if kind == "user" and fields.get("o", "").startswith("cp_"):
            module = fields.get("page", "").partition("/")[2]
            key = f"{module}.{fields['o']}"
            cover_hits[key] = cover_hits.get(key, 0) + count
            continue
        name = design_file(fields["f"])
        if name is None or kind not in ("line", "branch"):
            continue
        line = int(fields["l"])
        if line in excluded_lines.get(name, ()):
            for number, entry_name, _, lines in exclusions:
                if entry_name == name and line in lines:
                    used.add(number)
            continue
        if kind == "line":
            for spanned in span_lines(fields):
                if spanned in excluded_lines.get(name, ()):
                    continue
                key = (name, spanned)
                line_hits[key] = line_hits.get(key, 0) + count
        else:
            key = (name, line, fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] = branch_hits.get(key, 0) + count

    # List what no run reached
    uncovered = out_dir / "uncovered.txt"
    with open(uncovered, "w") as listing:
        for name, line in sorted(key for key, hits in line_hits.items() if hits == 0):
            listing.write(f"line\trtl/{name}:{line}\t{sources[name][line - 1].strip()}\n")
        for name, line, column, kind in sorted(key for key, hits in branch_hits.items() if hits == 0):
            listing.write(f"branch {kind}\trtl/{name}:{line}:{column}\t{sources[name][line - 1].strip()}\n")
        for key in sorted(key for key, hits in cover_hits.items() if hits == 0):
            listing.write(f"cover\t{key}\n")

    # Per-file and total figures
    failed = []
    say("line and branch coverage of the design files over every run")
    print(f"  {'file':26s} {'lines':>19s} {'branches':>19s}")
    totals = [0, 0, 0, 0]
    for name in sorted(sources):
        lines = [hits for (file_name, _), hits in line_hits.items() if file_name == name]
        branches = [hits for (file_name, _, _, _), hits in branch_hits.items() if file_name == name]
        if not lines and not branches:
            continue
        row = [sum(1 for hits in lines if hits), len(lines), sum(1 for hits in branches if hits), len(branches)]
        totals = [total + value for total, value in zip(totals, row)]
        print(f"  {name:26s} {row[0]:6d}/{row[1]:<6d}{percent(row[0], row[1]):>6s} "
              f"{row[2]:6d}/{row[3]:<6d}{percent(row[2], row[3]):>6s}")
    print(f"  {'total':26s} {totals[0]:6d}/{totals[1]:<6d}{percent(totals[0], totals[1]):>6s} "
          f"{totals[2]:6d}/{totals[3]:<6d}{percent(totals[2], totals[3]):>6s}", flush=True)
    # A file of declarations, instances and constant tie-offs alone has no
    # point of its own
    missing = [name for name in sources if name.endswith(".v") and not any(key[0] == name for key in line_hits)]
    structural = [name for name in missing
                  if not LOGIC.search(CONSTANT_TIE.sub("", (RTL_DIR / name).read_text(errors="replace")))]
    if structural:
        say(f"no coverage point expected in {', '.join(structural)}: declarations and instances only")
    missing = [name for name in missing if name not in structural]
    if missing:
        failed.append(f"design files with no coverage point in any run: {', '.join(missing)}")
    if totals[1] == 0 or totals[3] == 0:
        failed.append("no line or branch point of the design was found")
    else:
        if 100.0 * totals[0] / totals[1] < LINE_TARGET:
            failed.append(f"line coverage {100.0 * totals[0] / totals[1]:.1f}% is below {LINE_TARGET:.0f}%")
        if 100.0 * totals[2] / totals[3] < BRANCH_TARGET:
            failed.append(f"branch coverage {100.0 * totals[2] / totals[3]:.1f}% is below {BRANCH_TARGET:.0f}%")

    # Stale exclusions
    for number, name, text, lines in exclusions:
        if not lines:
            failed.append(f"exclusion on line {number} matches no line of rtl/{name}: {text}")
        elif number not in used:
            failed.append(f"exclusion on line {number} matches no coverage point in rtl/{name}: {text}")

    # Cover points of the checkers, each hit at least once
    labels = set()
    for path in sorted(SVA_DIR.glob("*.sv")):
        labels.update(COVER_LABEL.findall(path.read_text(errors="replace")))
    hit = sorted(key for key, hits in cover_hits.items() if hits)
    say(f"cover points: {len(hit)} of {len(cover_hits)} hit, {len(labels)} cp_ labels in the checkers")
    known = read_known_misses()
    for key in sorted(key for key, hits in cover_hits.items() if not hits):
        if key in known:
            say(f"KNOWN MISS {key}: {known[key]}")
        else:
            failed.append(f"cover point {key} was never hit")
    for key in sorted(key for key in known if cover_hits.get(key)):
        say(f"listed as a known miss but hit: {key}")
    seen = {key.rpartition(".")[2] for key in cover_hits}
    for label in sorted(labels - seen):
        failed.append(f"cover point {label} is in no run, its checker was not bound")
    if not cover_hits:
        failed.append("no cp_ cover point in the coverage data")

    say(f"merged data in {merged}")
    say(f"annotated sources in {annotated}, unreached lines, branches and cover points in {uncovered}")
    for problem in failed:
        say(f"FAILED: {problem}")
    say("failed" if failed else "passed")
    return 1 if failed else 0


def read_known_misses():
    # Each line: checker.cover_point and the reason, separated by a tab. Every
    # line is also in the known-issues list of the README.
    known = {}
    if not KNOWN_MISSES.exists():
        return known
    for number, line in enumerate(KNOWN_MISSES.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#") or line.startswith("cover point\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 2 or not fields[1].strip():
            raise SystemExit(f"coverage: {KNOWN_MISSES}:{number}: expected a cover point and a reason")
        known[fields[0]] = fields[1]
    return known


def percent(covered, total):
    return f"{100.0 * covered / total:.1f}%" if total else "-"


if __name__ == "__main__":
    sys.exit(main())
