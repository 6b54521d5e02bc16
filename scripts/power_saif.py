#!/usr/bin/env python3
"""Carry the register activity of an RTL SAIF file over to the cells of the linked netlists."""
import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

LIB_GROUP = re.compile(r'(\w+)\s*\(([^)]*)\)\s*\{|(\})|(\w+)\s*:\s*"?([^;"{}\n]*)"?\s*;?')
LIB_COMMENT = re.compile(r"/\*.*?\*/", re.S)
LIB_KEEP = re.compile(r"[{}]|\b(direction|bus_type|bit_width|clock_gating_integrated_cell)\b")

MODULE_LINE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
CELL_LINE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN_LINE = re.compile(r"^\s+\.(\w+)\((.*?)\),?$")
CELL_END = re.compile(r"^\s+\);$")

# yosys names a register cell after the register and its type
REGISTER_SUFFIX = re.compile(r"\$_(S?DFF[A-Z]*|DLATCH[A-Z]*|ALDFF[A-Z]*)_([A-Z0-9]*)_$")
WINDOW_LINE = re.compile(r"^SAIF window (\w+) cycles (\d+) to (\d+), time (\d+) to (\d+) ps$")
SAIF_DURATION = re.compile(r"^\(DURATION (\d+)\)$")
SAIF_INSTANCE = re.compile(r"^\s*\(INSTANCE (\S+)$")
SAIF_NET = re.compile(r"^\s*\((\S+) \(T0 (\d+)\) \(T1 (\d+)\) \(TZ \d+\) \(TX \d+\) \(TB \d+\) \(TC (\d+)\)\)$")
SAIF_CLOSE = re.compile(r"^\s*\)$")
SAIF_NAME = re.compile(r"^([^\[\\]+)((?:\[\d+\])*)(?:\\\[(\d+)\\\])?$")
SAIF_HEADER = re.compile(r"^(//.*|\(SAIFILE|\((SAIFVERSION|DIRECTION|PROGRAM_NAME|DIVIDER|TIMESCALE) .*\))$")
NAME_UNSAFE = re.compile(r"[\s()/\\\"]")


class MapError(Exception):
    pass


def plain(name):
    """Verilog name without the escape of an escaped identifier."""
    return name[1:] if name.startswith("\\") else name


def open_text(path):
    path = Path(path)
    if path.suffix == ".gz":
        return gzip.open(path, "rt")
    return path.open()


def read_liberty(paths, macro_paths):
    """Output pins (with bus widths) and the kind of every cell of the Liberty files."""
    cells = {}
    for path in list(paths) + list(macro_paths):
        is_macro = path in macro_paths
        with open_text(path) as handle:
            text = LIB_COMMENT.sub("", handle.read().replace("\\\n", " "))
        # only group edges and the few attributes read below
        text = "\n".join(line for line in text.splitlines() if LIB_KEEP.search(line))
        widths = {}
        stack = []
        cell = None
        for match in LIB_GROUP.finditer(text):
            group, argument, close, attribute, value = match.groups()
            if group:
                argument = argument.strip().strip('"')
                stack.append([group, argument, {}])
                if group == "cell" and len(stack) == 2:
                    cell = {"outputs": {}, "kind": "macro" if is_macro else "logic"}
                    cells[argument] = cell
                elif cell is not None and group in ("ff", "ff_bank"):
                    cell["kind"] = "flop"
                elif cell is not None and group in ("latch", "latch_bank") and cell["kind"] != "gate":
                    cell["kind"] = "latch"
            elif close:
                if not stack:
                    raise MapError(f"{path}: unbalanced braces")
                group, argument, attributes = stack.pop()
                if group == "type":
                    widths[argument] = int(attributes.get("bit_width", "1"))
                elif group in ("pin", "bus") and cell is not None and len(stack) == 2:
                    if attributes.get("direction") == "output":
                        width = widths.get(attributes.get("bus_type"), 1) if group == "bus" else 1
                        for name in argument.split(","):
                            cell["outputs"][name.strip()] = width
                elif group == "cell":
                    cell = None
            elif stack:
                stack[-1][2][attribute] = value.strip()
                if attribute == "clock_gating_integrated_cell" and cell is not None:
                    cell["kind"] = "gate"
        if stack:
            raise MapError(f"{path}: unbalanced braces")
    return cells


def read_netlists(paths, cells):
    """Per module: ports, child instances, and the leaf cells the mapping needs."""
    modules = {}
    for path in paths:
        module = None
        instance = None
        with open_text(path) as handle:
            for line in handle:
                if module is None:
                    match = MODULE_LINE.match(line)
                    if match:
                        module = {"ports": [], "children": [], "registers": [], "gates": [], "macros": [],
                                  "outputs": 0, "leaves": 0, "unknown": set()}
                        modules[plain(match.group(1))] = module
                    continue
                if line.startswith("endmodule"):
                    module = None
                    continue
                if instance is not None:
                    match = PIN_LINE.match(line)
                    if match:
                        instance[2][match.group(1)] = match.group(2).strip()
                        continue
                    if CELL_END.match(line):
                        add_instance(module, instance, cells)
                        instance = None
                        continue
                    raise MapError(f"{path}: unexpected line in an instance: {line.strip()[:80]}")
                match = CELL_LINE.match(line)
                if match:
                    instance = (plain(match.group(1)), plain(match.group(2)), {})
                    continue
                match = PORT_LINE.match(line)
                if match:
                    width = 1 if match.group(2) is None else abs(int(match.group(2)) - int(match.group(3))) + 1
                    low = 0 if match.group(3) is None else min(int(match.group(2)), int(match.group(3)))
                    module["ports"].append((match.group(1), plain(match.group(4)), width, low,
                                            match.group(2) is not None))
    return modules


def add_instance(module, instance, cells):
    kind_name, name, pins = instance
    cell = cells.get(kind_name)
    if cell is None:
        module["children"].append((kind_name, name))
        return
    module["leaves"] += 1
    outputs = [pin for pin in pins if pin in cell["outputs"]]
    module["outputs"] += sum(cell["outputs"][pin] for pin in outputs)
    if cell["kind"] in ("flop", "latch"):
        module["registers"].append((name, kind_name, outputs, pins.get("RESETN", ""), pins.get("SETN", "")))
    elif cell["kind"] == "gate":
        module["gates"].append((name, outputs))
    elif cell["kind"] == "macro":
        module["macros"].append((name, kind_name, [(pin, cell["outputs"][pin]) for pin in outputs]))


INDEX = re.compile(r"\[(\d+)\]")


def split_name(name):
    """Scope names, variable and trailing indices of a flattened register name."""
    parts = name.split(".")
    variable = parts[-1]
    bracket = variable.find("[")
    indices = ()
    if bracket >= 0:
        indices = tuple(int(index) for index in INDEX.findall(variable[bracket:]))
        variable = variable[:bracket]
    return parts[:-1], variable, indices


def register_source(name, reset_pin, set_pin):
    """Scope, variable and indices of a register cell, and whether the cell holds the inverse."""
    match = REGISTER_SUFFIX.search(name)
    if not match:
        return None, False
    scopes, variable, indices = split_name(name[:match.start()])
    # A register reset to one is held inverted when the reset reaches the
    # RESETN pin, and a register reset to zero when it reaches SETN.
    flags = match.group(2)
    inverted = False
    if len(flags) >= 3 and flags[1] == "N" and flags[2] in "01":
        reset_on_set = "rst" in set_pin and "rst" not in reset_pin
        reset_on_reset = "rst" in reset_pin and "rst" not in set_pin
        inverted = (flags[2] == "1" and reset_on_reset) or (flags[2] == "0" and reset_on_set)
    return (scopes, variable, indices), inverted


def read_rtlil(paths):
    """Offset and direction of every wire of the elaborated designs, per run top and path below it."""
    wires = defaultdict(dict)
    for path in paths:
        run_top = None
        module_path = None
        with open_text(path) as handle:
            for line in handle:
                if line.startswith("module "):
                    name = plain(line.split()[1])
                    dollar = name.find("$")
                    if dollar < 0:
                        run_top, module_path = name, []
                        wires.setdefault(run_top, {})
                        continue
                    run_top, _, below = name[dollar + 1:].partition(".")
                    module_path = below.split(".") if below else None
                    continue
                if module_path is None or not line.startswith("  wire "):
                    continue
                words = line.split()
                offset = int(words[words.index("offset") + 1]) if "offset" in words else 0
                if offset or "upto" in words:
                    wires[run_top]["/".join(module_path + [plain(words[-1])])] = (offset, "upto" in words)
    return wires


def walk(modules, top, run_wires):
    """Every leaf the mapping annotates, with the RTL name it takes its activity from."""
    targets = []
    counts = defaultdict(lambda: defaultdict(int))
    unmatched = defaultdict(list)
    unsafe = []
    stack = [(top, [], top, [], top)]
    while stack:
        module_name, path, unit, run_path, run_top = stack.pop()
        module = modules.get(module_name)
        if module is None:
            raise MapError(f"module {module_name} is in no netlist")
        wires = run_wires.get(run_top, {})
        counts[unit]["nets"] += module["outputs"]
        counts[unit]["cells"] += module["leaves"]
        for kind_name, name in module["children"]:
            child_unit = name if not path else unit
            if kind_name in run_wires:
                stack.append((kind_name, path + [name], child_unit, [], kind_name))
            else:
                stack.append((kind_name, path + [name], child_unit, run_path + [name], run_top))
        for name, kind_name, outputs, reset_pin, set_pin in module["registers"]:
            counts[unit]["registers"] += 1
            source, inverted = register_source(name, reset_pin, set_pin)
            if NAME_UNSAFE.search(name) or not outputs:
                unsafe.append("/".join(path + [name]))
                continue
            if source is None:
                unmatched[unit].append("/".join(path + [name]))
                continue
            scopes, variable, indices = source
            offset = wires.get("/".join(run_path + scopes + [variable]), (0, False))
            base = "/".join(path + scopes + [variable])
            for pin in outputs:
                negative = pin.endswith("N") ^ inverted
                targets.append((unit, "register", path, name, pin, (base, indices, offset), negative))
        for name, outputs in module["gates"]:
            counts[unit]["gates"] += 1
            scope = name[:-len(".u_icg")] if name.endswith(".u_icg") else name
            base = "/".join(path + scope.split(".") + ["clk_o"])
            for pin in outputs:
                targets.append((unit, "gate", path, name, pin, (base, (), None), False))
        for name, kind_name, outputs in module["macros"]:
            counts[unit]["macros"] += 1
            for pin, width in outputs:
                base = "/".join(path + name.split(".") + [pin])
                for bit in range(width):
                    pin_name = f"{pin}[{bit}]" if width > 1 else pin
                    targets.append((unit, "macro", path, name, pin_name, (base, (bit,) if width > 1 else (), None),
                                    False))
    top_module = modules[top]
    for direction, name, width, low, is_bus in top_module["ports"]:
        counts[top]["nets"] += width if direction == "input" else 0
        if direction != "input" or name == "clk_i":
            continue
        for bit in range(low, low + width):
            pin_name = f"{name}[{bit}]" if is_bus else name
            targets.append((top, "input", [], None, pin_name, (name, (bit,) if is_bus else (), None), False))
    return targets, counts, unmatched, unsafe


def resolve(source, shapes):
    """The RTL SAIF entry of a netlist source, or None.

    A vector is numbered from zero in the SAIF file and from its declared low
    bit in the netlist. An unpacked array reaches the netlist either word by
    word (memory mapping, name[word][bit]) or as one vector with the first
    element in the high bits (name[bit]).
    """
    base, indices, offset = source
    entries = shapes.get(base)
    if not entries:
        return None
    elements = sorted({element for element, _ in entries})
    widths = {element: 1 + max((bit for other, bit in entries if other == element and bit is not None), default=-1)
              for element in elements}
    if offset is None:
        # exact name: gate output, macro pin or port
        if elements == [()]:
            bit = indices[0] if indices else None
            return entries.get(((), bit))
        return None
    low, upto = offset
    if elements == [()]:
        width = widths[()]
        if width == 0:
            return entries.get(((), None)) if not indices else None
        if len(indices) != 1:
            return None
        bit = indices[0] - low
        if upto:
            bit = width - 1 - bit
        return entries.get(((), bit))
    element_width = max(widths.values())
    depth = len(elements[0])
    if len(indices) == depth + (1 if element_width else 0):
        element = tuple(indices[:depth])
        return entries.get((element, indices[depth] if element_width else None))
    if not indices or len(indices) > depth:
        return None
    # the leading indices name words, and the last one counts bits across the
    # remaining dimensions, the first element in the high bits
    lead = tuple(indices[:-1])
    group = [element for element in elements if element[:len(lead)] == lead]
    position = indices[-1] - (low if not lead else 0)
    word_width = max(element_width, 1)
    ordinal = len(group) - 1 - position // word_width
    if not 0 <= ordinal < len(group):
        return None
    return entries.get((group[ordinal], position % word_width if element_width else None))


def read_window(log_path):
    windows = []
    with open(log_path) as handle:
        for line in handle:
            match = WINDOW_LINE.match(line.strip())
            if match:
                windows.append(match.groups())
    if len(windows) != 1:
        raise MapError(f"{log_path}: {len(windows)} SAIF window lines, expected one")
    kind, first, last, start, stop = windows[0]
    if int(stop) <= int(start):
        raise MapError(f"{log_path}: empty SAIF window")
    return kind, int(first), int(last), int(start), int(stop)


def read_rtl_saif(path, scope, wanted):
    """T1 and TC of every bit of the wanted RTL variables below scope, and the file's duration."""
    shapes = defaultdict(dict)
    duration = None
    names = []
    in_net = False
    prefix = scope.split("/")
    with open_text(path) as handle:
        for line in handle:
            match = SAIF_NET.match(line)
            if match:
                if names[:len(prefix)] == prefix:
                    net = SAIF_NAME.match(match.group(1))
                    if not net:
                        raise MapError(f"{path}: net name not understood: {match.group(1)}")
                    base = "/".join(names[len(prefix):] + [net.group(1)])
                    if base in wanted:
                        element = tuple(int(index) for index in INDEX.findall(net.group(2)))
                        bit = None if net.group(3) is None else int(net.group(3))
                        shapes[base][(element, bit)] = (int(match.group(3)), int(match.group(4)))
                continue
            match = SAIF_INSTANCE.match(line)
            if match:
                names.append(match.group(1).replace("\\", ""))
                continue
            if SAIF_CLOSE.match(line):
                if in_net:
                    in_net = False
                elif names:
                    names.pop()
                continue
            if line.strip() == "(NET":
                in_net = True
                continue
            match = SAIF_DURATION.match(line.strip())
            if match:
                duration = int(match.group(1))
                continue
            if line.startswith("(TIMESCALE") and line.strip() != "(TIMESCALE 1ps)":
                raise MapError(f"{path}: {line.strip()}, the window times are in ps")
            if SAIF_HEADER.match(line.rstrip("\n")):
                continue
            raise MapError(f"{path}: unparsed line: {line.strip()[:80]}")
    if duration is None:
        raise MapError(f"{path}: no DURATION")
    return shapes, duration


def write_saif(path, scope, window, entries):
    """The netlist SAIF, one INSTANCE per leaf cell below the design scope."""
    tree = {"nets": [], "children": {}}
    for path_names, leaf, pin, high, toggles in entries:
        node = tree
        for name in path_names + ([leaf] if leaf else []):
            node = node["children"].setdefault(name, {"nets": [], "children": {}})
        node["nets"].append((pin, high, toggles))
    with open(path, "w") as handle:
        handle.write("(SAIFILE\n(SAIFVERSION \"2.0\")\n(DIRECTION \"backward\")\n(DIVIDER / )\n")
        handle.write(f"(TIMESCALE 1 ps)\n(DURATION {window})\n")
        names = scope.split("/")
        for depth, name in enumerate(names):
            handle.write(" " * depth + f"(INSTANCE {name}\n")
        write_node(handle, tree, len(names), window)
        for depth in reversed(range(len(names))):
            handle.write(" " * depth + ")\n")
        handle.write(")\n")


def write_node(handle, node, depth, window):
    pad = " " * depth
    if node["nets"]:
        handle.write(f"{pad}(NET\n")
        for pin, high, toggles in node["nets"]:
            handle.write(f"{pad} ({pin} (T0 {window - high}) (T1 {high}) (TC {toggles}))\n")
        handle.write(f"{pad})\n")
    for name, child in node["children"].items():
        handle.write(f"{pad}(INSTANCE {name}\n")
        write_node(handle, child, depth + 1, window)
        handle.write(f"{pad})\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", action="append", required=True)
    parser.add_argument("--rtlil", action="append", default=[], help="elaborated design of a synthesis run")
    parser.add_argument("--liberty", action="append", required=True)
    parser.add_argument("--macro-liberty", action="append", default=[])
    parser.add_argument("--rtl-saif", required=True)
    parser.add_argument("--rtl-scope", required=True, help="instance of the design in the RTL SAIF, '/' between levels")
    parser.add_argument("--log", required=True, help="simulation log with the SAIF window line")
    parser.add_argument("--out", required=True)
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    try:
        kind, first_cycle, last_cycle, start, stop = read_window(args.log)
        window = stop - start
        cells = read_liberty(args.liberty, args.macro_liberty)
        modules = read_netlists(args.netlist, cells)
        if args.top not in modules:
            raise MapError(f"{args.top} is in no netlist")
        targets, counts, unmatched, unsafe = walk(modules, args.top, read_rtlil(args.rtlil))
        wanted = {target[5][0] for target in targets}
        shapes, duration = read_rtl_saif(args.rtl_saif, args.rtl_scope, wanted)
        # Verilator counts its DURATION from time zero, whenever the dump started
        if duration not in (stop, window):
            raise MapError(f"SAIF duration {duration} ps matches neither the window end {stop} nor its length {window}")

        entries = []
        matched = defaultdict(lambda: defaultdict(int))
        missing = defaultdict(list)
        for unit, kind_name, path, leaf, pin, source, negative in targets:
            found = resolve(source, shapes)
            if found is None:
                base, indices, _ = source
                missing[unit].append(base + "".join(f"[{index}]" for index in indices))
                continue
            high, toggles = found
            if high > window:
                raise MapError(f"{source[0]} is high for {high} ps, longer than the {window} ps window")
            entries.append((path, leaf, pin, window - high if negative else high, toggles))
            matched[unit][kind_name] += 1
        write_saif(args.out, args.rtl_scope, window, entries)
    except (MapError, OSError) as err:
        print(f"power_saif: {err}", file=sys.stderr)
        return 1

    lines = [f"window {kind} {first_cycle} {last_cycle} {start} {stop}"]
    units = sorted(counts, key=lambda unit: (unit == args.top, unit))
    for unit in units:
        count = counts[unit]
        lines.append(f"unit {unit} cells {count['cells']} nets {count['nets']} registers {count['registers']} "
                     f"matched {matched[unit]['register']} gates {count['gates']} matched {matched[unit]['gate']} "
                     f"macros {count['macros']} pins {matched[unit]['macro']} "
                     f"inputs {matched[unit]['input']}")
    lines.append(f"annotated {len(entries)}")
    lines.append(f"unnamed {len(unsafe)}")
    for unit in units:
        for name in unmatched[unit][:5]:
            lines.append(f"unmatched {unit} {name}")
        for name in missing[unit][:5]:
            lines.append(f"missing {unit} {name}")
        lines.append(f"missed {unit} {len(unmatched[unit])} {len(missing[unit])}")
    lines.append("end")
    Path(args.summary).write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
