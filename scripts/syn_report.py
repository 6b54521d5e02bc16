#!/usr/bin/env python3
"""Write the synthesis report of one synthesis run and its timing."""
import argparse
import re
import sys
from pathlib import Path

WORST_PATHS = 10
MACRO_PREFIXES = ("fakeram", "fakeregfile")

IGNORED = [
    re.compile(r"^$"),
    re.compile(r"^Found gzip magic in file `[^']+', decompressing using zlib\.$"),
    re.compile(r"^\d+\. Printing statistics\.$"),
    re.compile(r"^\+-+(Local )?Count(, excluding| including) submodules\.$"),
    re.compile(r"^\|\s+\+-(Local )?Area(, excluding| including) submodules\.$"),
    re.compile(r"^\|\s+\|$"),
    re.compile(r"^(\d+|-)\s+-\s+(wires|wire bits|public wires|public wire bits|ports|port bits"
               r"|memories|memory bits|processes)$"),
]
SECTION = re.compile(r"^=== (.+) ===$")
NUMBER = r"[0-9.]+(?:[Ee][+-]?[0-9]+)?"
COUNT_LINE = re.compile(rf"^(\d+)\s+(-|{NUMBER})\s+(\S+)$")
AREA_LINE = re.compile(rf"^Chip area for (?:top )?module '\\?([^']+)': ({NUMBER})$")
SEQ_LINE = re.compile(rf"^of which used for sequential elements: ({NUMBER}) \((-?nan|{NUMBER})%\)$")

PATH_LINE = re.compile(r"^(setup|hold) (\S+) (-?[0-9.]+) (\S+) (\S+)$")
NONE_LINE = re.compile(r"^none (setup|hold) (\S+)$")
SLACK_LINE = re.compile(r"^(wns|tns) (setup|hold) (-?[0-9.]+)$")
TOP_LINE = re.compile(r"^top (\S+)$")
GATES_LINE = re.compile(r"^clock gates: (\d+) in RTL, (\d+) ICGx1_ASAP7_75t_R in the netlist$")
YOSYS_END = re.compile(r"^End of script\. .*time: ([0-9.]+)s, .*MEM: ([0-9.]+) MB peak$", re.M)


class ReportError(Exception):
    pass


def read_text(path):
    try:
        return Path(path).read_text()
    except OSError as err:
        raise ReportError(f"cannot read {path}: {err.strerror}") from err


def new_module():
    return {"cells": 0, "area": None, "seq_area": None, "types": {}, "children": []}


def parse_stat(path):
    """Return the modules of the statistics and the totals of the design."""
    modules = {}
    hierarchy = {}
    totals = {}
    section = None
    block = None
    for number, raw in enumerate(read_text(path).splitlines(), 1):
        line = raw.strip()
        where = f"{path}:{number}"
        if match := SECTION.match(line):
            section = match[1].lstrip("\\")
            block = "hierarchy" if section == "design hierarchy" else None
            if section != "design hierarchy":
                modules[section] = new_module()
            continue
        if line.startswith("+-") and section == "design hierarchy":
            block = "totals" if hierarchy else "hierarchy"
        if any(pattern.match(line) for pattern in IGNORED):
            continue
        if section is None:
            raise ReportError(f"{where}: text before the first module: {raw}")
        if line.startswith("Area for cell type"):
            raise ReportError(f"{where}: cell without area, the netlist is not fully mapped: {raw}")
        target = totals if section == "design hierarchy" else modules[section]
        if match := AREA_LINE.match(line):
            target["area"] = float(match[2])
        elif match := SEQ_LINE.match(line):
            target["seq_area"] = float(match[1])
        elif match := COUNT_LINE.match(line):
            count, area, name = int(match[1]), match[2], match[3]
            if block == "hierarchy":
                hierarchy[name.lstrip("\\")] = (count, float(area))
            elif name in ("cells", "submodules"):
                block = name
                if name == "cells":
                    target["cells"] = count
            elif block == "cells":
                target.setdefault("types", {})[name] = (count, 0.0 if area == "-" else float(area))
            elif block == "submodules":
                target.setdefault("children", []).append(name.lstrip("\\"))
            else:
                raise ReportError(f"{where}: count outside a cell or submodule list: {raw}")
        else:
            raise ReportError(f"{where}: unparsed line: {raw}")
    if not modules:
        raise ReportError(f"{path}: no module statistics")
    for name, module in modules.items():
        if module["area"] is None or module["seq_area"] is None:
            raise ReportError(f"{path}: no chip area for {name}")
        if sum(count for count, _ in module["types"].values()) != module["cells"]:
            raise ReportError(f"{path}: cell types of {name} do not add up to {module['cells']}")
    if len(modules) > 1 and ("area" not in totals or "cells" not in totals):
        raise ReportError(f"{path}: several modules but no design hierarchy totals")
    return modules, hierarchy, totals


def parse_paths(path, top):
    timing = {"setup": [], "hold": [], "groups": set(), "slack": {}}
    ended = False
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if ended:
            raise ReportError(f"{path}:{number}: text after the end record")
        if line == "end":
            ended = True
        elif match := TOP_LINE.match(line):
            if match[1] != top:
                raise ReportError(f"{path}:{number}: timing of {match[1]}, expected {top}")
        elif match := SLACK_LINE.match(line):
            timing["slack"][f"{match[1]} {match[2]}"] = float(match[3])
        elif match := PATH_LINE.match(line):
            kind, group, slack, start, end = match.groups()
            timing[kind].append((float(slack), group, start, end))
            timing["groups"].add(group)
        elif match := NONE_LINE.match(line):
            timing["groups"].add(match[2])
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if not ended:
        raise ReportError(f"{path}: no end record, the timing run stopped early")
    for key in ("wns setup", "wns hold", "tns setup"):
        if key not in timing["slack"]:
            raise ReportError(f"{path}: no {key} record")
    if not timing["setup"]:
        raise ReportError(f"{path}: no setup path")
    return timing


def parse_gates(path):
    text = read_text(path).strip()
    match = GATES_LINE.match(text)
    if not match:
        raise ReportError(f"{path}: unparsed line: {text}")
    return int(match[1]), int(match[2])


def parse_yosys_log(path):
    runs = YOSYS_END.findall(read_text(path))
    if not runs:
        raise ReportError(f"{path}: no end-of-script line with time and peak memory")
    return float(runs[-1][0]), float(runs[-1][1])


def instance_name(module, top):
    """Slang names a kept module after its instance path, e.g. ff_fft$ff_cell_search.u_fft."""
    prefix = f"${top}."
    if prefix in module:
        return module.split(prefix, 1)[1]
    return None


def worst(paths, group):
    slacks = [slack for slack, path_group, _, _ in paths if path_group == group]
    return min(slacks) if slacks else None


def slack_text(value):
    return "-" if value is None else f"{value:.1f}"


TEXT_COLUMNS = {"unit", "module", "macro", "group", "startpoint", "endpoint"}


def table(header, rows):
    widths = [max(len(str(row[col])) for row in [header] + rows) for col in range(len(header))]
    lines = []
    for row in [header] + rows:
        cells = [str(value).ljust(widths[col]) if header[col] in TEXT_COLUMNS
                 else str(value).rjust(widths[col]) for col, value in enumerate(row)]
        lines.append("  ".join(cells).rstrip())
    return lines


def unit_row(name, module_name, cells, area, seq_area, types, timing, group):
    macro_area = sum(area for cell, (_, area) in types.items() if cell.startswith(MACRO_PREFIXES))
    share = f"{seq_area / area:.0%}" if area else "-"
    return [name, module_name, f"{cells:,}", f"{area:,.1f}", share, f"{macro_area:,.1f}",
            slack_text(worst(timing["setup"], group)), slack_text(worst(timing["hold"], group))]


def build_report(folder, top):
    base = Path(folder)
    sub = Path("asap7") / top / "base"
    modules, hierarchy, totals = parse_stat(base / "reports" / sub / "synth_stat.txt")
    timing = parse_paths(base / "sta" / "paths.txt", top)
    icg_rtl, icg_netlist = parse_gates(base / "sta" / "clock_gates.txt")
    canon_time, canon_memory = parse_yosys_log(base / "logs" / sub / "1_1_yosys_canonicalize.log")
    synth_time, synth_memory = parse_yosys_log(base / "logs" / sub / "1_2_yosys.log")
    if top not in modules:
        raise ReportError(f"{folder}: no statistics for the top module {top}")

    problems = []
    rows = []
    units = []
    for name in modules[top]["children"]:
        if name not in modules:
            raise ReportError(f"{folder}: submodule {name} of {top} has no statistics")
        instance = instance_name(name, top)
        if instance is None:
            raise ReportError(f"{folder}: cannot tell the instance of submodule {name}")
        # the hierarchy list rounds large areas to three digits, the module's own line does not
        cells, area = modules[name]["cells"], modules[name]["area"]
        if name in hierarchy and hierarchy[name][0] != cells:
            raise ReportError(f"{folder}: {name} has {cells} cells but {hierarchy[name][0]} in the hierarchy")
        if modules[name]["children"]:
            raise ReportError(f"{folder}: unit {name} holds further modules")
        units.append(name)
        rows.append(unit_row(instance, name.split("$", 1)[0], cells, area, modules[name]["seq_area"],
                             modules[name]["types"], timing, instance))
    own = modules[top]
    rows.append(unit_row("top level", top, own["cells"], own["area"], own["seq_area"], own["types"],
                         timing, top))
    total_cells = totals.get("cells", own["cells"])
    total_area = totals.get("area", own["area"])
    total_seq = totals.get("seq_area", own["seq_area"])
    all_types = {}
    for name in units + [top]:
        for cell, (count, area) in modules[name]["types"].items():
            old = all_types.get(cell, (0, 0.0))
            all_types[cell] = (old[0] + count, old[1] + area)
    total_row = unit_row("total", "", total_cells, total_area, total_seq, all_types, timing, None)
    total_row[6] = slack_text(timing["slack"]["wns setup"])
    total_row[7] = slack_text(timing["slack"]["wns hold"])
    rows.append(total_row)
    if sum(modules[name]["cells"] for name in units + [top]) != total_cells:
        raise ReportError(f"{folder}: unit cell counts do not add up to {total_cells}")

    lines = [f"{top} after synthesis, ASAP7 slow corner, ideal clock, no wires", ""]
    lines.append("Cells and area per unit (setup and hold slack in ps of the unit's own flops)")
    lines += table(["unit", "module", "cells", "area_um2", "flops", "macro_um2", "setup", "hold"], rows)
    lines.append(f"outputs: setup {slack_text(worst(timing['setup'], 'outputs'))} ps, "
                 f"hold {slack_text(worst(timing['hold'], 'outputs'))} ps")
    lines.append(f"clock gates: {icg_rtl} in RTL, {icg_netlist} in the netlist")
    lines.append(f"yosys: {canon_time + synth_time:,.0f} s, peak {max(canon_memory, synth_memory):,.0f} MB")
    lines.append("")

    lines.append("RAM macros")
    macro_rows = []
    for name in units + [top]:
        for cell, (count, area) in sorted(modules[name]["types"].items()):
            if cell.startswith(MACRO_PREFIXES):
                unit = instance_name(name, top) or name
                macro_rows.append([cell, unit, count, f"{area:,.1f}"])
    lines += table(["macro", "unit", "count", "area_um2"], macro_rows) if macro_rows else ["none"]
    lines.append("")

    lines.append("Worst setup paths (ps)")
    paths = sorted(timing["setup"])[:WORST_PATHS]
    lines += table(["group", "slack", "startpoint", "endpoint"],
                   [[group, f"{slack:.1f}", start, end] for slack, group, start, end in paths])

    if icg_rtl != icg_netlist:
        problems.append(f"{icg_rtl} clock gates in RTL but {icg_netlist} in the netlist")
    if timing["slack"]["wns setup"] < 0:
        problems.append(f"negative setup slack, total {timing['slack']['tns setup']:.1f} ps")
    return lines, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="report file to write")
    parser.add_argument("--top", required=True, help="top module of the run")
    parser.add_argument("folder", help="work folder of the synthesis run")
    args = parser.parse_args()

    try:
        lines, problems = build_report(args.folder, args.top)
    except ReportError as err:
        print(f"syn_report: {err}", file=sys.stderr)
        return 1

    text = "\n".join(lines) + "\n"
    Path(args.out).write_text(text)
    print(text, end="")
    for problem in problems:
        print(f"syn_report: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
