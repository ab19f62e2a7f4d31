#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

PATH_GROUPS = 10


def fail(message):
    print(f"synthesis report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path, allow_empty=False):
    if not path.is_file():
        fail(f"{path} is missing")
    if path.stat().st_size == 0 and not allow_empty:
        fail(f"{path} is empty")
    return path.read_text().splitlines()


def read_results(out_dir):
    results = {}
    for line in read(out_dir / "results.rpt"):
        match = re.fullmatch(r"(cells|registers|area|worst slack|cpu)\s+(-?[0-9.]+)( s)?", line.strip())
        if match:
            results[match.group(1)] = float(match.group(2))
    for key in ("cells", "registers", "area", "worst slack", "cpu"):
        if key not in results:
            fail(f"{out_dir / 'results.rpt'} has no figure for {key}")
    return results


def read_endpoints(path, allow_empty=False):
    paths = []
    for line in read(path, allow_empty):
        match = re.fullmatch(r"Endpoint (\S+), slack (-?[0-9.]+), from (\S+)", line.strip())
        if match:
            paths.append((match.group(1), float(match.group(2)), match.group(3)))
        elif allow_empty and line.strip().lower() == "no path is found" and not paths:
            continue
        elif line.strip():
            fail(f"{path} has an unread line: {line}")
    return paths


# a register or macro pin without its bit, instance indexes and the cell suffix of the netlist
def register_group(name):
    name = re.sub(r"\$_\w+_(/\w+)?$", "", name)
    name = re.sub(r"/\w+(\[\d+\])?$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def group_paths(paths):
    groups = defaultdict(lambda: [0, 0.0])
    for endpoint, slack, start in paths:
        group = groups[(register_group(start), register_group(endpoint))]
        group[0] += 1
        group[1] = min(group[1], slack)
    return sorted(groups.items(), key=lambda item: item[1][1])


def read_cells(path, macro_patterns):
    modules = {}
    module = None
    cell_line = re.compile(r"\s*(\d+)\s+([0-9.]+)\s+(\S+)")
    for line in read(path):
        heading = re.fullmatch(r"=== (.+) ===", line.strip())
        if heading:
            module = {"cells": None, "area": None, "macros": {}}
            modules[heading.group(1)] = module
            continue
        match = cell_line.fullmatch(line)
        if not match or module is None:
            continue
        count, area, name = int(match.group(1)), float(match.group(2)), match.group(3)
        if name == "cells":
            module["cells"], module["area"] = count, area
        elif any(fnmatch.fnmatch(name, pattern) for pattern in macro_patterns):
            module["macros"][name] = (count, area)
    for name, module in modules.items():
        if module["cells"] is None:
            fail(f"{path} gives no cell count for {name}")
    return modules


# kept modules may be written in variants (name__hash, name$1)
def base_module(name):
    return re.split(r"__|\$", name.lstrip("\\"))[0]


def read_wall(path):
    lines = read(path)
    if not re.fullmatch(r"\d+", lines[0].strip()):
        fail(f"{path} has an unread line: {lines[0]}")
    return int(lines[0])


def read_run(out_dir, macro_patterns):
    results = read_results(out_dir)
    worst = read_endpoints(out_dir / "endpoints.rpt")
    if not worst:
        fail(f"{out_dir / 'endpoints.rpt'} lists no path")
    failing = read_endpoints(out_dir / "failing.rpt", allow_empty=results["worst slack"] >= 0)
    if results["worst slack"] < 0 and not failing:
        fail(f"{out_dir / 'failing.rpt'} lists no path, but the worst slack is negative")

    estimate = None
    latest = None
    for line in read(out_dir / "synth.log"):
        match = re.match(r"Note: \[FLOW-040\] [^;]*; (.*?)(, by an estimate.*)?$", line)
        if match:
            estimate = match.group(1)
        match = re.match(r"Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]", line)
        if match:
            latest = match.groups()
    if estimate is None:
        fail(f"{out_dir / 'synth.log'} has no FLOW-040 note on the clock")
    if "missed" in estimate and latest is None:
        fail(f"{out_dir / 'synth.log'} has no FLOW-046 note on the latest path")

    estimated_paths = []
    module = None
    for line in read(out_dir / "estimate.rpt"):
        heading = re.match(r"Module (\S+): period", line)
        if heading:
            module = heading.group(1)
        match = re.match(r"Path from (\S+) to (\S+): .*, slack (-?[0-9.]+)$", line)
        if match:
            if module is None:
                fail(f"{out_dir / 'estimate.rpt'} has a path outside a module: {line}")
            estimated_paths.append((float(match.group(3)), module, match.group(1), match.group(2)))
    if not estimated_paths:
        fail(f"{out_dir / 'estimate.rpt'} lists no path")

    modules = read_cells(out_dir / "cells.rpt", macro_patterns)
    whole = modules.get("design hierarchy")
    if whole is None:
        if len(modules) != 1:
            fail(f"{out_dir / 'cells.rpt'} holds several modules and no design hierarchy")
        whole = next(iter(modules.values()))
    return {
        "results": results,
        "worst": worst,
        "failing": failing,
        "estimate": estimate,
        "latest": latest,
        "estimated_paths": estimated_paths,
        "modules": modules,
        "macros": whole["macros"],
        "wall": read_wall(out_dir / "wall_seconds"),
    }


def print_run(run):
    results = run["results"]
    macros = run["macros"]
    macro_count = sum(count for count, _ in macros.values())
    macro_area = sum(area for _, area in macros.values())
    print(f"worst setup slack  {results['worst slack']:.1f} ps (ideal clock, wires before repair)")
    print(f"failing endpoints  {len(run['failing'])}")
    print(f"layout estimate    {run['estimate']}")
    if run["latest"]:
        print(f"latest path        {run['latest'][0]} -> {run['latest'][1]}")
    print(f"cells              {int(results['cells'])} ({int(results['registers'])} registers)")
    print(f"area               {results['area']:.1f} um2, "
          f"{results['area'] - macro_area:.1f} um2 without the macros")
    print(f"macros             {macro_count}, {macro_area:.1f} um2")
    for name, (count, area) in sorted(macros.items()):
        print(f"  {count:5d} x {name:20s} {area:10.1f} um2")
    print(f"run time           {run['wall']} s wall, {results['cpu']:.0f} s cpu")


def print_paths(run):
    print("worst paths:")
    for endpoint, slack, start in run["worst"][:10]:
        print(f"  {slack:9.1f} ps  {start} -> {endpoint}")
    if run["failing"]:
        groups = group_paths(run["failing"])
        print(f"worst path groups ({len(groups)} in all, endpoints and worst slack):")
        for (start, endpoint), (count, slack) in groups[:PATH_GROUPS]:
            print(f"  {slack:9.1f} ps {count:6d}  {start} -> {endpoint}")
    print("latest paths by the layout estimate, in the module named:")
    for slack, module, start, endpoint in sorted(run["estimated_paths"])[:4]:
        print(f"  {slack:9.1f} ps  {module}: {start} -> {endpoint}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--macros", default="", help="patterns of macro cells")
    parser.add_argument("--units", default="", help="modules kept in place in the second run")
    options = parser.parse_args()
    out_dir = options.out_dir
    macro_patterns = options.macros.split()
    units = options.units.split()

    runs = [("flat", out_dir)]
    if units:
        runs.append(("units in place", out_dir / "units"))
    for _, run_dir in runs:
        if not (run_dir / f"{options.top}.v").is_file():
            fail(f"{run_dir / options.top}.v is missing")

    flat = read_run(out_dir, macro_patterns)
    if len(flat["modules"]) != 1:
        fail(f"{out_dir / 'cells.rpt'} of the flat run holds more than one module")
    print(f"flat, netlist {out_dir / options.top}.v")
    print_run(flat)
    print_paths(flat)

    if units:
        kept = read_run(out_dir / "units", macro_patterns)
        totals = defaultdict(lambda: [0, 0.0, 0])
        for name, module in kept["modules"].items():
            if name == "design hierarchy":
                continue
            total = totals[base_module(name)]
            total[0] += module["cells"]
            total[1] += module["area"]
            total[2] += sum(count for count, _ in module["macros"].values())
        missing = [unit for unit in units + [options.top] if unit not in totals]
        if missing:
            fail(f"units/cells.rpt has no module {', '.join(missing)}")
        print()
        print(f"units in place, netlist {out_dir / 'units' / options.top}.v")
        print_run(kept)
        print(f"  {'module':14s} {'cells':>8s} {'area um2':>10s} {'macros':>6s}")
        for name, (cells, area, count) in sorted(totals.items(), key=lambda item: -item[1][1]):
            print(f"  {name:14s} {cells:8d} {area:10.1f} {count:6d}")
        print_paths(kept)


if __name__ == "__main__":
    main()
