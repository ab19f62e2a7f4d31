#!/usr/bin/env python3
"""Splits a netlist that keeps its units into one file for each unit and one for the rest."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"module\s+(\\\S+|[\w$]+)\s*\(")
PORT = re.compile(r"\s*(input|output|inout)\s+(?:wire\s+)?(\[\d+:\d+\]\s*)?(\\\S+|[\w$]+)\s*[;,]")


def fail(message):
    print(f"split netlist: {message}", file=sys.stderr)
    sys.exit(1)


def read_modules(path):
    modules = {}
    name = None
    lines = []
    for line in path.read_text().splitlines(keepends=True):
        if name is None:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                lines = [line]
            continue
        lines.append(line)
        if line.startswith("endmodule"):
            if name in modules:
                fail(f"{path} defines {name} twice")
            modules[name] = "".join(lines)
            name = None
    if name is not None:
        fail(f"{path} ends inside module {name}")
    return modules


def ports(text):
    found = {}
    for line in text.splitlines():
        match = PORT.match(line)
        if match:
            found[match.group(3)] = (match.group(1), (match.group(2) or "").strip())
    return found


def name_pattern(name):
    if name.startswith("\\"):
        return re.compile(re.escape(name) + r"(?=\s)")
    return re.compile(r"(?<![\w$\\.])" + re.escape(name) + r"(?![\w$])")


# inputs that no cell or assignment of the module reads
def unread_inputs(text, module_ports):
    body = text.split(");", 1)[1]
    body = "\n".join(line for line in body.splitlines() if not PORT.match(line))
    return sorted(port for port, (direction, _) in module_ports.items()
                  if direction == "input" and not name_pattern(port).search(body))


def width(bits):
    match = re.fullmatch(r"\[(\d+):(\d+)\]", bits)
    return abs(int(match.group(1)) - int(match.group(2))) + 1 if match else 1


def closing(text, start):
    depth = 0
    index = start
    while index < len(text):
        char = text[index]
        if char == "\\":
            while index < len(text) and not text[index].isspace():
                index += 1
            continue
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                return index
        index += 1
    fail("unbalanced parentheses in an instance")


# Each named input of an instance of the unit is tied to zero, in the netlist and the reference
# alike.
def tie_pins(text, unit, pins):
    instance = re.compile(r"(?<![\w$])" + re.escape(unit) + r"\s+(\\\S+\s|[\w$]+)\s*\(")
    output = []
    position = 0
    tied = 0
    for match in instance.finditer(text):
        if match.start() < position:
            continue
        end = closing(text, match.end() - 1)
        connections = text[match.end():end]
        for pin, bits in pins.items():
            pin_match = re.search(r"\." + re.escape(pin) + r"\s*\(", connections)
            if not pin_match:
                fail(f"{unit}: instance {match.group(1).strip()} has no pin {pin}")
            pin_end = closing(connections, pin_match.end() - 1)
            zero = "1'b0" if bits == 1 else f"{{{bits}{{1'b0}}}}"
            connections = connections[:pin_match.end()] + zero + connections[pin_end:]
            tied += 1
        output.append(text[position:match.end()] + connections)
        position = end
    output.append(text[position:])
    return "".join(output), tied


def compare(unit, netlist_ports, expected, source):
    if netlist_ports == expected:
        return []
    problems = []
    for port in sorted(set(netlist_ports) | set(expected)):
        have = netlist_ports.get(port)
        want = expected.get(port)
        if have != want:
            problems.append(f"{unit}: port {port} is {have or 'missing'} in the netlist and "
                            f"{want or 'missing'} in {source}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="unit modules, separated by spaces")
    parser.add_argument("--references", required=True, type=Path,
                        help="folder of UNIT.v and TOP.v.boxes")
    parser.add_argument("--out", required=True, type=Path)
    options = parser.parse_args()
    units = options.units.split()

    if not options.netlist.is_file():
        fail(f"{options.netlist} is missing")
    modules = read_modules(options.netlist)
    if options.top not in modules:
        fail(f"{options.netlist} has no module {options.top}")

    boxes = read_modules(options.references / f"{options.top}.v.boxes")
    problems = []
    for unit in units:
        variants = [name for name in modules
                    if name != unit and re.split(r"__|\$", name.lstrip("\\"))[0] == unit]
        if variants:
            problems.append(f"{unit}: written in variants ({', '.join(variants)}), "
                            "which the unit proofs do not cover")
        if unit not in modules:
            problems.append(f"{unit}: no module of that name in the netlist")
            continue
        netlist_ports = ports(modules[unit])
        if not netlist_ports:
            problems.append(f"{unit}: no port declaration read")
            continue
        reference = read_modules(options.references / f"{unit}.v").get(unit)
        if reference is None:
            problems.append(f"{unit}: no reference")
        else:
            problems += compare(unit, netlist_ports, ports(reference), "its reference")
        if unit not in boxes:
            problems.append(f"{unit}: not a black box of the reference of {options.top}")
        else:
            problems += compare(unit, netlist_ports, ports(boxes[unit]),
                                f"the black box of {options.top}")
    if problems:
        fail("\n  ".join(["the units do not stand alone:"] + problems))

    # The layout leaves an input that a unit never reads on a net of its own, with no driver once
    # the net it came from is buffered. Such pins are tied to zero at the top, in the netlist and
    # in the reference, because the proof of the unit shows that its outputs do not depend on them.
    top_text = "".join(text for name, text in modules.items() if name not in units)
    reference_path = options.references / f"{options.top}.v"
    reference_text = reference_path.read_text()
    for unit in units:
        unit_ports = ports(modules[unit])
        pins = {pin: width(unit_ports[pin][1]) for pin in unread_inputs(modules[unit], unit_ports)}
        if not pins:
            continue
        top_text, tied = tie_pins(top_text, unit, pins)
        reference_text, tied_reference = tie_pins(reference_text, unit, pins)
        if tied != tied_reference or tied == 0:
            fail(f"{unit}: {tied} pins tied in the netlist and {tied_reference} in the reference")
        print(f"{unit}: unread inputs tied at the top: {' '.join(pin.strip() for pin in pins)}")

    options.out.mkdir(parents=True, exist_ok=True)
    for unit in units:
        (options.out / f"{unit}.v").write_text(modules[unit])
    (options.out / f"{options.top}.v").write_text(top_text)
    tied_reference = options.out / f"{options.top}.reference.v"
    tied_reference.write_text(reference_text)
    for suffix in (".boxes", ".findings"):
        source = Path(f"{reference_path}{suffix}")
        Path(f"{tied_reference}{suffix}").write_text(source.read_text())
    print(f"{len(units)} units and {len(modules) - len(units)} other modules of {options.netlist}")


if __name__ == "__main__":
    main()
