#!/usr/bin/env python3
"""Writes an eqcheck job that proves a netlist module against its gatesyn reference."""

import argparse
import re
import sys
from pathlib import Path

# findings under which an x of the reference has to be taken as a don't-care
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def sdc_clocks(path):
    clocks = []
    for line in Path(path).read_text().splitlines():
        line = re.sub(r"#.*$", "", line)
        if "create_clock" not in line:
            continue
        ports = re.search(r"get_ports\s+\{?\s*([^\]\}]+)", line)
        if ports:
            clocks.extend(ports.group(1).split())
    return sorted(set(clocks))


def finding_kinds(path):
    kinds = set()
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words and not line.startswith(("#", "/*")):
            kinds.add(words[0])
    return kinds


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reference", required=True)
    parser.add_argument("--netlist-reference", action="store_true",
                        help="the reference is a netlist of gatesyn, with no x and no findings")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--hints", action="append", default=[], help="a folder of stages")
    parser.add_argument("--reset", required=True, help="reset input and its active level, NAME=0|1")
    parser.add_argument("--libs", required=True, help="libraries, separated by spaces")
    parser.add_argument("--budget", type=int, required=True, help="wall seconds")
    parser.add_argument("--threads", type=int, default=8)
    parser.add_argument("--name", required=True, help="stem of the report and log")
    args = parser.parse_args()

    clocks = sdc_clocks(args.sdc)
    if not clocks:
        sys.exit(f"{args.sdc}: no clock found")
    if args.netlist_reference:
        golden_x = "free"
        golden = [args.reference]
        candidate = [args.netlist]
    else:
        kinds = finding_kinds(args.reference + ".findings")
        if "stop" in kinds:
            sys.exit(f"{args.reference}.findings: the reference was not written")
        golden_x = "dont_care" if kinds & DONT_CARE_KINDS else "free"
        boxes = args.reference + ".boxes"
        golden = [args.reference, boxes]
        candidate = [args.netlist, boxes]
    reset_name, reset_level = args.reset.split("=")

    lines = [
        "input_paths:",
        f"  - {quoted(golden)}",
        f"  - {quoted(candidate)}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.libs.split())}",
        "mode: replace",
        f"reset: {{{reset_name}: {reset_level}}}",
        "reset_cycles: 2",
        f"golden_x: {golden_x}",
        f"clock: {quoted(clocks)}",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        f"report_json: {args.name}.json",
        f"log_file: {args.name}.log",
    ]
    if not args.netlist_reference:
        lines.append("coarse_cells: true")
    if args.hints:
        lines.append(f"hints: {quoted(args.hints)}")
    if len(clocks) > 1:
        lines.append("control_rule: off")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
