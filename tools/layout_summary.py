#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

TOKEN = re.compile(r"\\\S+|\[[^\]]*\]|[A-Za-z_][\w$]*|[(),;]")
REGISTER_CELL = re.compile(r"(ASYNC_)?DFF|SDF")


def statements(text, start):
    position = start
    while True:
        end = text.find(";", position)
        if end < 0:
            return
        statement = text[position:end]
        position = end + 1
        yield statement
        if "endmodule" in statement:
            return


def plain(name):
    return name[1:] if name.startswith("\\") else name


def module_ports(text, module):
    found = re.search(r"^\s*module\s+" + re.escape(module) + r"\s*\(", text, re.MULTILINE)
    if not found:
        return None
    body = statements(text, found.start())
    header = TOKEN.findall(next(body))
    order = [plain(token) for token in header[3:] if token not in "(),"]
    kinds = {}
    for statement in body:
        words = TOKEN.findall(statement)
        if not words:
            continue
        if words[0] in ("input", "output", "inout"):
            width = next((word for word in words[1:] if word.startswith("[")), "")
            for word in words[1:]:
                if word not in ",;" and not word.startswith("[") and word not in ("wire", "reg"):
                    kinds[plain(word)] = (words[0], width.replace(" ", ""))
        elif words[0] not in ("wire", "reg", "supply0", "supply1", "tri"):
            break
    return order, kinds


def unused_outputs(text, module, ports):
    found = re.search(r"^\s*module\s+" + re.escape(module) + r"\s*\(", text, re.MULTILINE)
    end = text.find("endmodule", found.end())
    body = re.sub(r"^\s*(input|output|inout|wire)\b[^;]*;", "", text[found.end():end],
                  flags=re.MULTILINE)
    body = body[body.find(";") + 1:]
    used = {plain(name) + index for name, index in
            re.findall(r"(\\\S+|\b[A-Za-z_][\w$]*)\s*(\[\d+\])?", body)}
    unused = 0
    for name, (direction, width) in ports[1].items():
        if direction == "output":
            unused += sum(1 for bit in bits(name, width) if bit not in used)
    return unused


def registers_by_module(text):
    counts = {}
    module = None
    for line in text.splitlines():
        words = line.split(None, 2)
        if not words:
            continue
        if words[0] == "module" and len(words) > 1:
            module = words[1].split("(")[0]
            counts[module] = 0
        elif module and REGISTER_CELL.match(words[0]):
            counts[module] += 1
    return counts


def bits(name, width):
    if not width:
        return [name]
    high, low = (int(value) for value in width.strip("[]").split(":"))
    step = 1 if high >= low else -1
    return [f"{name}[{index}]" for index in range(low, high + step, step)]


def port_delays(sdc_text):
    clocks = set()
    sides = {}
    for line in sdc_text.splitlines():
        words = line.split()
        if not words:
            continue
        ports = re.findall(r"get_ports\s+(?:\{([^}]*)\}|([^\s\]]+))", line)
        names = [plain(name) for group in ports for name in " ".join(group).split()]
        if words[0] == "create_clock":
            clocks.update(names)
        elif words[0] in ("set_input_delay", "set_output_delay"):
            given = {side for side in ("min", "max") if f"-{side}" in words} or {"min", "max"}
            for name in names:
                sides.setdefault((words[0], name), set()).update(given)
    return clocks, sides


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) >= 2:
            figures[" ".join(words[:-1])] = words[-1]
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="WORK_HOME of the flow")
    parser.add_argument("--top", required=True)
    parser.add_argument("--source", required=True, help="synthesized netlist that was laid out")
    parser.add_argument("--units", default="", help="modules that must keep their ports")
    parser.add_argument("--platform", default="asap7")
    options = parser.parse_args()

    results = options.work / "results" / options.platform / options.top / "base"
    reports = options.work / "reports" / options.platform / options.top / "base"
    synthesized = results / "1_2_yosys.v"
    rows = []
    failed = False

    def row(name, value, good):
        nonlocal failed
        if value is None:
            value, good = "missing", False
        failed |= good is False
        state = {True: "pass", False: "FAIL", None: ""}[good]
        rows.append(f"{name:<26}{state:<6}{value}")

    def number(text):
        try:
            return float(text)
        except (TypeError, ValueError):
            return None

    # timing and routing figures of the final extraction
    figures_path = reports / "6_figures.txt"
    figures = read_figures(figures_path) if figures_path.exists() else {}
    for corner in ("WC", "BC"):
        for check in ("setup", "hold", "rst_n_setup", "rst_n_hold"):
            slack = number(figures.get(f"{check} {corner}"))
            label = f"{check.replace('_s', ' s').replace('_h', ' h')} slack {corner}"
            row(label, None if slack is None else f"{slack:.1f} ps", slack is not None and slack >= 0)

    drc_path = reports / "5_route_drc.rpt"
    drc = None
    if drc_path.exists():
        drc = sum(1 for line in drc_path.read_text().splitlines()
                  if line.startswith("violation type"))
    row("router DRC violations", None if drc is None else str(drc), drc == 0)

    antennas = number(figures.get("antennas"))
    row("antenna violations", None if antennas is None else f"{antennas:.0f}", None)

    unrouted = number(figures.get("unrouted"))
    routed = figures.get("routed")
    row("unrouted nets", None if unrouted is None or routed is None else
        f"{unrouted:.0f}" + ("" if routed == "1" else ", not all joined"),
        unrouted == 0 and routed == "1")

    width = number(figures.get("die width"))
    height = number(figures.get("die height"))
    row("die", None if width is None or height is None else
        f"{width:.2f} x {height:.2f} um, {width * height:.0f} um2", None)
    utilization = number(figures.get("utilization"))
    row("utilization", None if utilization is None else f"{utilization:.1f} %", None)

    # ports of the routed top with both delays
    final_netlist = results / "6_final.v"
    final_text = final_netlist.read_text() if final_netlist.exists() else ""
    synth_text = synthesized.read_text() if synthesized.exists() else ""
    sdc_path = results / "6_final.sdc"
    top = module_ports(final_text, options.top) if final_text else None
    if top is None or not sdc_path.exists():
        row("ports with min and max", None, False)
    else:
        clocks, sides = port_delays(sdc_path.read_text())
        missing = []
        for name in top[0]:
            direction, width = top[1].get(name, ("", ""))
            command = "set_input_delay" if direction == "input" else "set_output_delay"
            for bit in bits(name, width):
                if name in clocks or bit in clocks:
                    continue
                if sides.get((command, bit), set()) | sides.get((command, name), set()) \
                        != {"min", "max"}:
                    missing.append(bit)
        checked = sum(len(bits(name, top[1].get(name, ("", ""))[1])) for name in top[0]
                      if name not in clocks)
        row("ports with min and max", f"{checked - len(missing)} of {checked}"
            + (f", not {', '.join(missing[:4])}" if missing else ""), not missing)

    # units kept with the ports of the synthesized netlist
    units = options.units.split()
    if units:
        kept = []
        for unit in units:
            before = module_ports(synth_text, unit) if synth_text else None
            after = module_ports(final_text, unit) if final_text else None
            if before is not None and after is not None and \
                    set(before[0]) == set(after[0]) and before[1] == after[1]:
                kept.append(unit)
        lost = [unit for unit in units if unit not in kept]
        row("units with their ports", f"{len(kept)} of {len(units)}"
            + (f", not {' '.join(lost)}" if lost else ""), not lost)

        # output bits that lost their driver, which a proof of the unit would find
        cut = []
        for unit in kept:
            ports = module_ports(final_text, unit)
            lost_bits = unused_outputs(final_text, unit, ports) \
                - unused_outputs(synth_text, unit, ports)
            if lost_bits > 0:
                cut.append(f"{unit} {lost_bits}")
        row("unit outputs driven", "all" if not cut else f"not all, {', '.join(cut)}", not cut)

    # registers, which the equivalence check pairs one to one
    if synth_text and final_text:
        before = registers_by_module(synth_text)
        after = registers_by_module(final_text)
        total_before = sum(before.values())
        total_after = sum(after.values())
        changed = [unit for unit in units if before.get(unit) != after.get(unit)]
        row("registers", f"{total_after} of {total_before}"
            + (f", differ in {' '.join(changed)}" if changed else ""),
            total_after == total_before and not changed)
    else:
        row("registers", None, False)

    print(f"layout of {options.top} from {options.source}")
    print("\n".join(rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
