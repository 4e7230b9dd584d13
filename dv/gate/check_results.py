#!/usr/bin/env python3
# Verdict of a gate-level run outside the top-level suites

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main():
    run_dir = Path(sys.argv[1])
    settings = dict(line.partition("=")[::2] for line in (run_dir / "run.txt").read_text().splitlines())
    results = run_dir / "results.xml"
    if not results.is_file() or results.stat().st_size == 0:
        print(f"gate check: {run_dir.name}: no results, simulator exit {settings.get('exit_code')}")
        return 1
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases
              if any(case.find(kind) is not None for kind in ("failure", "error", "skipped"))]
    for case in cases:
        print(f"  {'FAIL' if case.get('name') in failed else 'PASS'}  {case.get('name')}")
    if settings.get("exit_code") != "0":
        print(f"gate check: {run_dir.name}: simulator exit {settings.get('exit_code')}")
        return 1
    if not cases or failed:
        print(f"gate check: {run_dir.name}: {len(failed)} of {len(cases)} tests failed")
        return 1
    print(f"gate check: {run_dir.name}: {len(cases)} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
