#!/usr/bin/env python3
"""Compare the pin activity carried over from the RTL with a gate-level simulation of the same netlist."""
import argparse
import re
import sys
from collections import Counter
from pathlib import Path

from power_saif import (CELL_END, CELL_LINE, MODULE_LINE, PIN_LINE, SAIF_CLOSE, SAIF_DURATION, SAIF_INSTANCE,
                        SAIF_NET, MapError, open_text, plain, read_liberty, read_netlists, read_window, write_saif)


def read_drivers(path, cells):
    """Output pins of the leaf cells and the nets they drive, and the child instances, per module."""
    drivers = {}
    children = {}
    module = None
    instance = None
    with open_text(path) as handle:
        for line in handle:
            match = MODULE_LINE.match(line)
            if match:
                module = plain(match.group(1))
                drivers[module] = []
                children[module] = []
                continue
            if instance is not None:
                match = PIN_LINE.match(line)
                if match:
                    instance[2][match.group(1)] = match.group(2).strip()
                    continue
                if CELL_END.match(line):
                    kind, name, pins = instance
                    cell = cells.get(kind)
                    if cell is None:
                        children[module].append((kind, name))
                    else:
                        for pin, width in cell["outputs"].items():
                            if pins.get(pin) and width == 1:
                                drivers[module].append((name, pin, plain(pins[pin])))
                    instance = None
                continue
            match = CELL_LINE.match(line)
            if match:
                instance = (plain(match.group(1)), plain(match.group(2)), {})
    return drivers, children


PIN_ENTRY = re.compile(r"^\s*\((\S+) \(T0 (\d+)\) \(T1 (\d+)\) \(TC (\d+)\)\)$")


def read_saif_nets(path, depth, entry=SAIF_NET):
    """T1 and TC of every net of a SAIF file, by its path below the first depth instances."""
    nets = {}
    names = []
    in_net = False
    duration = None
    with open_text(path) as handle:
        for line in handle:
            match = entry.match(line)
            if match:
                nets["/".join(names[depth:] + [match.group(1).replace("\\", "")])] = (int(match.group(3)),
                                                                                     int(match.group(4)))
                continue
            match = SAIF_INSTANCE.match(line)
            if match:
                names.append(match.group(1).replace("\\", ""))
                continue
            match = SAIF_DURATION.match(line.strip())
            if match:
                duration = int(match.group(1))
                continue
            if SAIF_CLOSE.match(line):
                if in_net:
                    in_net = False
                elif names:
                    names.pop()
                continue
            if line.strip() == "(NET":
                in_net = True
    if duration is None:
        raise MapError(f"{path}: no DURATION")
    return nets, duration


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--gate-saif", required=True, help="SAIF file of the gate-level simulation")
    parser.add_argument("--mapped-saif", required=True, help="netlist SAIF file of power_saif.py")
    parser.add_argument("--scope", required=True, help="instance of the design in both files, '/' between levels")
    parser.add_argument("--log", required=True, help="log of the gate-level simulation with the SAIF window line")
    parser.add_argument("--out", required=True, help="netlist SAIF file with the gate-level activity of every driver")
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    depth = len(args.scope.split("/"))
    try:
        cells = read_liberty(args.liberty, [])
        drivers, children = read_drivers(args.netlist, cells)
        if args.top not in drivers:
            raise MapError(f"{args.top} is in no netlist")
        _, _, _, start, stop = read_window(args.log)
        gate, end = read_saif_nets(args.gate_saif, depth)
        # Verilator counts its DURATION from time zero, whenever the dump started
        if end not in (stop, stop - start):
            raise MapError(f"SAIF duration {end} ps matches neither the window end {stop} nor its length")
        duration = stop - start
        mapped, _ = read_saif_nets(args.mapped_saif, depth, PIN_ENTRY)

        entries = []
        net_of = {}
        stack = [(args.top, [])]
        while stack:
            module, path = stack.pop()
            for kind, name in children.get(module, []):
                stack.append((kind, path + [name]))
            for name, pin, net in drivers.get(module, []):
                net_of["/".join(path + [name, pin])] = "/".join(path + [net])
                found = gate.get("/".join(path + [net]))
                if found is None:
                    raise MapError(f"net {'/'.join(path + [net])} is not in the gate-level SAIF file")
                entries.append((path, name, pin, found[0], found[1]))
        for direction, name, width, low, is_bus in read_netlists([args.netlist], cells)[args.top]["ports"]:
            if direction != "input" or name == "clk_i":
                continue
            for bit in range(low, low + width):
                pin = f"{name}[{bit}]" if is_bus else name
                if pin in gate:
                    entries.append(([], None, pin, gate[pin][0], gate[pin][1]))
                    net_of[pin] = pin
        write_saif(args.out, args.scope, duration, entries)
    except (MapError, OSError) as err:
        print(f"power_gate_saif: {err}", file=sys.stderr)
        return 1

    # every pin the mapping annotated, against the net it drives in the gate-level run
    same = 0
    toggle_steps = Counter()
    high_only = 0
    for pin, (high, toggles) in mapped.items():
        net = net_of.get(pin)
        if net is None or net not in gate:
            print(f"power_gate_saif: mapped pin {pin} drives no net of the gate-level run", file=sys.stderr)
            return 1
        gate_high, gate_toggles = gate[net]
        if gate_toggles != toggles:
            toggle_steps[gate_toggles - toggles] += 1
        elif abs(gate_high - high) > duration // 1000:
            high_only += 1
        else:
            same += 1
    lines = [f"drivers {len(entries)}", f"mapped {len(mapped)} same {same} high_time_differs {high_only}"]
    for step, count in sorted(toggle_steps.items()):
        lines.append(f"toggles_differ {step} {count}")
    lines.append("end")
    Path(args.summary).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
