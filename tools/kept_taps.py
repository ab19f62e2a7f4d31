#!/usr/bin/env python3
"""Adds the registers and nets that the RTL marks dont_touch or keep to a flat netlist and to its
reference as outputs, so that the proof compares each of them."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

PORT = "kept_taps"
ATTRIBUTES = ("dont_touch", "keep")
WIRE = re.compile(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|[\w$]+)\s*;", re.M)
INSTANCE = re.compile(r"^\s*([\w$]+)\s+(\\\S+|[\w$]+)\s*\(", re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()\s]+)\s*\)")


def fail(message):
    print(f"kept taps: {message}", file=sys.stderr)
    sys.exit(1)


def list_sources(path):
    sources = []
    words = iter(re.sub(r"(//|#).*", "", Path(path).read_text()).split())
    for word in words:
        if word == "-f":
            nested = next(words, None)
            if nested is None:
                fail(f"{path}: -f without a list")
            sources += list_sources(nested)
        elif word[0] in "-+":
            fail(f"{path}: option {word} is not read")
        else:
            sources.append(word)
    return sources


def skip_parentheses(text, index):
    depth = 0
    while index < len(text):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
        index += 1
    return index


def declared_names(declaration):
    declaration = declaration.split("=", 1)[0]
    parts = []
    depth = 0
    start = 0
    for index, char in enumerate(declaration):
        if char in "[{(":
            depth += 1
        elif char in "]})":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(declaration[start:index])
            start = index + 1
    parts.append(declaration[start:])
    names = []
    for part in parts:
        part = re.sub(r"(\s*\[[^\]]*\])+\s*$", "", part)
        match = re.search(r"([A-Za-z_]\w*)\s*$", part)
        if not match:
            fail(f"no name read in the declaration '{declaration.strip()}'")
        names.append(match.group(1))
    return names


def is_on(value):
    return value.strip().strip('"').lower() not in ("0", "false")


def marks(text):
    for match in re.finditer(r"\(\*([^()*;]*)\*\)\s*([^;]*);", text):
        kinds = []
        for attribute in match.group(1).split(","):
            name, _, value = attribute.partition("=")
            if name.strip() in ATTRIBUTES and is_on(value):
                kinds.append(name.strip())
        if kinds:
            yield kinds, match.group(2)


# modules of the sources, with their marked declarations, generate labels and instances
def read_sources(paths):
    bodies = {}
    for path in paths:
        text = Path(path).read_text()
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = re.sub(r"//.*", "", text)
        modules = list(re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, re.S))
        for match in modules:
            bodies[match.group(1)] = match.group(2)
        if sum(1 for _ in marks(text)) != sum(1 for match in modules for _ in marks(match.group(2))):
            fail(f"{path}: a mark outside a module is not read")

    marked = []
    labels = {}
    instances = {name: set() for name in bodies}
    for module, body in bodies.items():
        for kinds, declaration in marks(body):
            if "(" in declaration or re.match(r"\s*(always|assign|initial)\b", declaration):
                fail(f"{module}: {' '.join(kinds)} marks '{declaration.strip()[:60]}', which is not "
                     "a declaration")
            for name in declared_names(declaration):
                marked.append((module, name, "dont_touch" if "dont_touch" in kinds else "keep"))
        labels[module] = set(re.findall(r"\bbegin\s*:\s*(\w+)", body))
        for match in re.finditer(r"\b(\w+)\b\s*", body):
            if match.group(1) not in bodies:
                continue
            index = match.end()
            if body.startswith("#", index):
                index = skip_parentheses(body, body.index("(", index))
            instance = re.match(r"\s*(\w+)\s*(?:\[[^\]]*\]\s*)?\(", body[index:])
            if instance:
                instances[match.group(1)].add(instance.group(1))
    return marked, labels, instances


def components(name):
    parts = []
    depth = 0
    start = 0
    for index, char in enumerate(name):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif char == "." and depth == 0:
            parts.append(name[start:index])
            start = index + 1
    parts.append(name[start:])
    return [part.split("[", 1)[0] for part in parts]


# a flat name belongs to a declaration of the module if the scopes above it, after the generate
# blocks of the module, end at an instance of the module (or at nothing for the top)
def belongs(name, module, signal, top, labels, instances):
    parts = components(name.lstrip("\\"))
    if parts[-1] != signal:
        return False
    index = len(parts) - 2
    while index >= 0 and parts[index] in labels.get(module, ()):
        index -= 1
    if module == top:
        return index == -1
    return index >= 0 and parts[index] in instances.get(module, ())


def bit_names(name, bounds):
    if bounds is None:
        return [(name, None)]
    high, low = bounds
    step = 1 if high >= low else -1
    return [(name, bit) for bit in range(low, high + step, step)]


def module_text(text, top, path):
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\(", text, re.M)
    if not match:
        fail(f"{path} has no module {top}")
    header_end = skip_parentheses(text, match.end() - 1)
    if re.search(r"\b(input|output|inout)\b", text[match.end():header_end]):
        fail(f"{path}: ports declared in the header of {top} are not read")
    end = text.find("\nendmodule", header_end)
    if end < 0:
        fail(f"{path} ends inside module {top}")
    return header_end - 1, end + 1


def add_port(text, top, path, declarations, assignments):
    if re.search(r"(?<![\w$\\])" + PORT + r"(?![\w$])", text):
        fail(f"{path} already uses the name {PORT}")
    header_close, end = module_text(text, top, path)
    return (text[:header_close] + f", {PORT}" + text[header_close:end] + declarations
            + assignments + text[end:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sources", required=True, help="file list of the RTL")
    parser.add_argument("--top", required=True)
    parser.add_argument("--findings", required=True, type=Path,
                        help="findings of the reference, for the modules in the design")
    parser.add_argument("--netlist", required=True, type=Path, help="rewritten in place")
    parser.add_argument("--reference", required=True, type=Path, help="rewritten in place")
    parser.add_argument("--map", required=True, type=Path, help="list of the taps by bit")
    parser.add_argument("--registers-only", action="store_true",
                        help="keep bits that are no register are left out, for a routed netlist")
    options = parser.parse_args()

    marked, labels, instances = read_sources(list_sources(options.sources))
    elaborated = {line.split()[1] for line in options.findings.read_text().splitlines()
                  if line.startswith("module ")}
    reference = options.reference.read_text()
    _, reference_end = module_text(reference, options.top, options.reference)
    wires = {match.group(3): (int(match.group(1)), int(match.group(2))) if match.group(1) else None
             for match in WIRE.finditer(reference[:reference_end])}

    netlist = options.netlist.read_text()
    _, netlist_end = module_text(netlist, options.top, options.netlist)
    netlist_wires = {match.group(3) for match in WIRE.finditer(netlist[:netlist_end])}
    # flip-flops by the bit they hold; a QN output holds its complement
    registers = {}
    for match in INSTANCE.finditer(netlist[:netlist_end]):
        name = match.group(2)
        if "$" not in name:
            continue
        pins = dict((pin, net.strip()) for pin, net in
                    PIN.findall(netlist[match.end():skip_parentheses(netlist, match.end() - 1)]))
        output = "Q" if "Q" in pins else "QN" if "QN" in pins else None
        if output:
            registers.setdefault(name.split("$", 1)[0], []).append((name, output, pins[output]))

    taps = []
    counts = {"dont_touch": 0, "keep": 0, "left out": 0}
    for module, signal, kind in marked:
        if module not in elaborated:
            continue
        names = sorted(name for name in wires
                       if belongs(name, module, signal, options.top, labels, instances))
        if not names:
            fail(f"{module}.{signal} ({kind}) has no wire in {options.reference}")
        for name, bit in (pair for name in names for pair in bit_names(name, wires[name])):
            bit_name = name if bit is None else f"{name}[{bit}]"
            golden = f"{name} " if bit is None else f"{name} [{bit}]"
            cells = registers.get(bit_name) or (registers.get(f"{name}[0]", []) if bit is None else [])
            if cells:
                for cell, output, net in cells:
                    source = net if output == "Q" else f"~{net}"
                    taps.append((kind, bit_name, golden, source, f"{cell} {output}"))
            elif kind == "keep" and options.registers_only:
                counts["left out"] += 1
                continue
            elif kind == "keep" and bit_name in netlist_wires:
                taps.append((kind, bit_name, golden, f"{bit_name} ", "net"))
            else:
                what = "no register" if kind == "dont_touch" else "no register or net"
                fail(f"{bit_name} ({kind} in {module}) has {what} of that name in {options.netlist}")
            counts[kind] += 1

    if not taps:
        fail(f"no register or net of {options.top} is marked {' or '.join(ATTRIBUTES)}")
    uses = Counter(source.lstrip("~") for _, _, _, source, _ in taps)
    shared = sorted(source for source, count in uses.items() if count > 1)
    if shared:
        fail(f"marked bits share nets in {options.netlist}: {' '.join(shared[:8])}")

    width = len(taps)
    declarations = f"  output [{width - 1}:0] {PORT};\n"
    netlist_lines = "".join(f"  assign {PORT}[{index}] = {source};\n"
                            for index, (_, _, _, source, _) in enumerate(taps))
    reference_lines = "".join(f"  assign {PORT}[{index}] = {golden};\n"
                              for index, (_, _, golden, _, _) in enumerate(taps))
    options.netlist.write_text(add_port(netlist, options.top, options.netlist, declarations,
                                        netlist_lines))
    options.reference.write_text(add_port(reference, options.top, options.reference,
                                          declarations + f"  wire [{width - 1}:0] {PORT};\n",
                                          reference_lines))
    options.map.write_text("".join(f"{PORT}[{index}] {kind} {bit_name} {where}\n"
                                   for index, (kind, bit_name, _, _, where) in enumerate(taps)))
    left_out = f", {counts['left out']} keep net bits left out" if counts["left out"] else ""
    print(f"{counts['dont_touch']} dont_touch register bits and {counts['keep']} keep bits of "
          f"{options.top} compared as {PORT}[{width - 1}:0]{left_out}")


if __name__ == "__main__":
    main()
