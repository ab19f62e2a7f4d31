#!/usr/bin/env python3
import fnmatch
import re
import sys
from pathlib import Path


def fail(message):
    print(f"synthesis report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path.read_text().splitlines()


def main():
    if len(sys.argv) < 2:
        fail("usage: synth_report.py OUTDIR [MACRO_PATTERN ..]")
    out_dir = Path(sys.argv[1])
    macro_patterns = sys.argv[2:]

    results = {}
    for line in read(out_dir / "results.rpt"):
        match = re.fullmatch(r"(cells|registers|area|worst slack)\s+(-?[0-9.]+)", line.strip())
        if match:
            results[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in results:
            fail(f"results.rpt has no figure for {key}")

    paths = []
    for line in read(out_dir / "endpoints.rpt"):
        match = re.fullmatch(r"Endpoint (\S+), slack (-?[0-9.]+), from (\S+)", line.strip())
        if match:
            paths.append(match.groups())
        elif line.strip():
            fail(f"endpoints.rpt has an unread line: {line}")
    if not paths:
        fail("endpoints.rpt lists no path")

    estimate = None
    for line in read(out_dir / "synth.log"):
        match = re.match(r"Note: \[FLOW-040\] [^;]*; (.*?)(, by an estimate.*)?$", line)
        if match:
            estimate = match.group(1)
    if estimate is None:
        fail("synth.log has no FLOW-040 note on the clock")

    macros = {}
    cell_line = re.compile(r"\s*(\d+)\s+([0-9.]+)\s+(\S+)")
    for line in read(out_dir / "cells.rpt"):
        match = cell_line.fullmatch(line)
        if match and any(fnmatch.fnmatch(match.group(3), p) for p in macro_patterns):
            macros[match.group(3)] = (int(match.group(1)), float(match.group(2)))

    print(f"worst setup slack  {float(results['worst slack']):.1f} ps")
    print(f"layout estimate    {estimate}")
    print(f"cells              {results['cells']} ({results['registers']} registers)")
    print(f"area               {float(results['area']):.1f} um2")
    for name, (count, area) in sorted(macros.items()):
        print(f"macro              {count} x {name} ({area:.1f} um2)")
    print("worst paths:")
    for endpoint, slack, start in paths[:10]:
        print(f"  {float(slack):9.1f} ps  {start} -> {endpoint}")


if __name__ == "__main__":
    main()
