#!/usr/bin/env python3
"""Write the synthesis report of one synthesis run, or of the whole block from its unit runs."""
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
UNKNOWN_AREA_LINE = re.compile(r"^Area for cell type \\?(\S+) is unknown!$")
SEQ_LINE = re.compile(rf"^of which used for sequential elements: ({NUMBER}) \((-?nan|{NUMBER})%\)$")

PATH_LINE = re.compile(r"^(setup|hold) (\S+) (-?[0-9.]+) (\S+) (\S+)$")
CROSSING_LINE = re.compile(r"^crossing (setup|hold) (-?[0-9.]+) (\S+) (\S+)$")
UNIT_LINE = re.compile(r"^unit (\S+) (\S+)$")
RESET_LINE = re.compile(r"^reset (\S+)$")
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
    return {"cells": 0, "area": None, "seq_area": None, "types": {}, "children": [], "unknown": set()}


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
        target = totals if section == "design hierarchy" else modules[section]
        if match := UNKNOWN_AREA_LINE.match(line):
            if section == "design hierarchy":
                raise ReportError(f"{where}: cell without area in the design totals: {raw}")
            target["unknown"].add(match[1])
        elif line.startswith("Area for cell type"):
            raise ReportError(f"{where}: unparsed line: {raw}")
        elif match := AREA_LINE.match(line):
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
    timing = {"setup": [], "hold": [], "groups": set(), "slack": {}, "units": {},
              "crossing": {"setup": [], "hold": []}, "reset": []}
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
        elif match := CROSSING_LINE.match(line):
            kind, slack, start, end = match.groups()
            timing["crossing"][kind].append((float(slack), start, end))
        elif match := UNIT_LINE.match(line):
            if match[1] in timing["units"]:
                raise ReportError(f"{path}:{number}: instance {match[1]} given twice")
            timing["units"][match[1]] = match[2]
        elif match := RESET_LINE.match(line):
            timing["reset"].append(match[1])
        elif match := NONE_LINE.match(line):
            if match[2] != "crossing":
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


TEXT_COLUMNS = {"unit", "module", "macro", "group", "from", "to", "startpoint", "endpoint"}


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


def read_run(folder, top):
    """Read the cell statistics, the clock gate count and the Yosys logs of one run."""
    base = Path(folder)
    sub = Path("asap7") / top / "base"
    modules, hierarchy, totals = parse_stat(base / "reports" / sub / "synth_stat.txt")
    if top not in modules:
        raise ReportError(f"{folder}: no statistics for the top module {top}")
    canon_time, canon_memory = parse_yosys_log(base / "logs" / sub / "1_1_yosys_canonicalize.log")
    synth_time, synth_memory = parse_yosys_log(base / "logs" / sub / "1_2_yosys.log")
    return {"folder": folder, "top": top, "modules": modules, "hierarchy": hierarchy,
            "totals": totals, "gates": parse_gates(base / "sta" / "clock_gates.txt"),
            "time": canon_time + synth_time, "memory": max(canon_memory, synth_memory)}


def kept_modules(run):
    """Return the kept modules below the top of a run, checked against the totals."""
    modules, hierarchy, top = run["modules"], run["hierarchy"], run["top"]
    children = modules[top]["children"]
    for name in children:
        if name not in modules:
            raise ReportError(f"{run['folder']}: submodule {name} of {top} has no statistics")
        # the hierarchy list rounds large areas to three digits, the module's own line does not
        if name in hierarchy and hierarchy[name][0] != modules[name]["cells"]:
            raise ReportError(f"{run['folder']}: {name} has {modules[name]['cells']} cells "
                              f"but {hierarchy[name][0]} in the hierarchy")
        if modules[name]["children"]:
            raise ReportError(f"{run['folder']}: unit {name} holds further modules")
    total_cells = run["totals"].get("cells", modules[top]["cells"])
    if sum(modules[name]["cells"] for name in children + [top]) != total_cells:
        raise ReportError(f"{run['folder']}: unit cell counts do not add up to {total_cells}")
    return children


def add_types(total, types):
    for cell, (count, area) in types.items():
        old = total.get(cell, (0, 0.0))
        total[cell] = (old[0] + count, old[1] + area)


def merge_types(modules, names):
    merged = {}
    for name in names:
        add_types(merged, modules[name]["types"])
    return merged


def require_mapped(run):
    for name, module in run["modules"].items():
        if module["unknown"]:
            raise ReportError(f"{run['folder']}: cell without area in {name}, the netlist is not "
                              f"fully mapped: {' '.join(sorted(module['unknown']))}")


def macro_lines(entries):
    rows = [[cell, unit, count, f"{area:,.1f}"] for unit, types in entries
            for cell, (count, area) in sorted(types.items()) if cell.startswith(MACRO_PREFIXES)]
    return table(["macro", "unit", "count", "area_um2"], rows) if rows else ["none"]


def path_lines(timing):
    paths = sorted(timing["setup"])[:WORST_PATHS]
    return table(["group", "slack", "startpoint", "endpoint"],
                 [[group, f"{slack:.1f}", start, end] for slack, group, start, end in paths])


def build_report(folder, top):
    run = read_run(folder, top)
    require_mapped(run)
    modules, totals = run["modules"], run["totals"]
    timing = parse_paths(Path(folder) / "sta" / "paths.txt", top)
    icg_rtl, icg_netlist = run["gates"]

    problems = []
    rows = []
    units = kept_modules(run)
    for name in units:
        instance = instance_name(name, top)
        if instance is None:
            raise ReportError(f"{folder}: cannot tell the instance of submodule {name}")
        rows.append(unit_row(instance, name.split("$", 1)[0], modules[name]["cells"],
                             modules[name]["area"], modules[name]["seq_area"],
                             modules[name]["types"], timing, instance))
    own = modules[top]
    rows.append(unit_row("top level", top, own["cells"], own["area"], own["seq_area"], own["types"],
                         timing, top))
    total_row = unit_row("total", "", totals.get("cells", own["cells"]),
                         totals.get("area", own["area"]), totals.get("seq_area", own["seq_area"]),
                         merge_types(modules, units + [top]), timing, None)
    total_row[6] = slack_text(timing["slack"]["wns setup"])
    total_row[7] = slack_text(timing["slack"]["wns hold"])
    rows.append(total_row)

    lines = [f"{top} after synthesis, ASAP7 slow corner, ideal clock, no wires", ""]
    lines.append("Cells and area per unit (setup and hold slack in ps of the unit's own flops)")
    lines += table(["unit", "module", "cells", "area_um2", "flops", "macro_um2", "setup", "hold"], rows)
    lines.append(f"outputs: setup {slack_text(worst(timing['setup'], 'outputs'))} ps, "
                 f"hold {slack_text(worst(timing['hold'], 'outputs'))} ps")
    lines.append(f"clock gates: {icg_rtl} in RTL, {icg_netlist} in the netlist")
    lines.append(f"yosys: {run['time']:,.0f} s, peak {run['memory']:,.0f} MB")
    lines.append("")

    lines.append("RAM macros")
    lines += macro_lines([(instance_name(name, top) or name, modules[name]["types"])
                          for name in units + [top]])
    lines.append("")

    lines.append("Worst setup paths (ps)")
    lines += path_lines(timing)

    if icg_rtl != icg_netlist:
        problems.append(f"{icg_rtl} clock gates in RTL but {icg_netlist} in the netlist")
    if timing["slack"]["wns setup"] < 0:
        problems.append(f"negative setup slack, total {timing['slack']['tns setup']:.1f} ps")
    return lines, problems


def pin_unit(name, instances):
    """The first-level instance a start or end point belongs to."""
    if "/" not in name:
        return "port"
    first = name.split("/", 1)[0]
    return first if first in instances else "top level"


def build_block_report(folder, top, unit_folders):
    """The whole block from the top run with black-box units, the unit runs and one timing run."""
    glue = read_run(folder, top)
    timing = parse_paths(Path(folder) / "sta" / "paths.txt", top)
    own = glue["modules"][top]
    if own["children"] or len(glue["modules"]) != 1:
        raise ReportError(f"{folder}: the top run kept modules of its own")

    units = [read_run(unit_folder, Path(unit_folder).name) for unit_folder in unit_folders]
    unit_modules = {run["top"] for run in units}
    if len(unit_modules) != len(units):
        raise ReportError("a unit run is given twice")
    if own["unknown"] != unit_modules:
        raise ReportError(f"{folder}: black boxes {' '.join(sorted(own['unknown']))} differ from "
                          f"the unit runs {' '.join(sorted(unit_modules))}")
    instances = {module: instance for instance, module in timing["units"].items()}
    if set(instances) != unit_modules or len(instances) != len(timing["units"]):
        raise ReportError(f"{folder}: timed instances {' '.join(sorted(timing['units'].values()))} "
                          f"differ from the unit runs")

    problems = []
    rows = []
    macros = []
    total_cells = 0
    total_area = 0.0
    total_seq = 0.0
    all_types = {}
    gates = [0, 0]
    run_time = glue["time"]
    peak = glue["memory"]
    for run in units:
        require_mapped(run)
        module = run["top"]
        names = kept_modules(run) + [module]
        modules = run["modules"]
        types = merge_types(modules, names)
        cells = sum(modules[name]["cells"] for name in names)
        area = sum(modules[name]["area"] for name in names)
        seq_area = sum(modules[name]["seq_area"] for name in names)
        instance = instances[module]
        rows.append(unit_row(instance, module, cells, area, seq_area, types, timing, instance))
        macros.append((instance, types))
        total_cells += cells
        total_area += area
        total_seq += seq_area
        add_types(all_types, types)
        gates[0] += run["gates"][0]
        gates[1] += run["gates"][1]
        run_time += run["time"]
        peak = max(peak, run["memory"])
        if run["gates"][0] != run["gates"][1]:
            problems.append(f"{module}: {run['gates'][0]} clock gates in RTL but {run['gates'][1]} "
                            f"in the netlist")

    for module in unit_modules:
        count, _ = own["types"].get(module, (0, 0.0))
        if count != 1:
            raise ReportError(f"{folder}: {top} holds {count} instances of {module}")
    glue_types = {cell: value for cell, value in own["types"].items() if cell not in unit_modules}
    glue_cells = own["cells"] - len(unit_modules)
    rows.append(unit_row("top level", top, glue_cells, own["area"], own["seq_area"], glue_types,
                         timing, top))
    macros.append(("top level", glue_types))
    total_cells += glue_cells
    total_area += own["area"]
    total_seq += own["seq_area"]
    add_types(all_types, glue_types)
    gates[0] += glue["gates"][0]
    gates[1] += glue["gates"][1]
    if glue["gates"][0] != glue["gates"][1]:
        problems.append(f"{top}: {glue['gates'][0]} clock gates in RTL but {glue['gates'][1]} "
                        f"in the netlist")
    total_row = unit_row("total", "", total_cells, total_area, total_seq, all_types, timing, None)
    total_row[6] = slack_text(timing["slack"]["wns setup"])
    total_row[7] = slack_text(timing["slack"]["wns hold"])
    rows.append(total_row)

    lines = [f"{top} from {len(units)} unit runs and the top level with black boxes, "
             f"ASAP7 slow corner, ideal clock, no wires", ""]
    lines.append("Cells and area per unit (setup and hold slack in ps of the unit's own flops)")
    lines += table(["unit", "module", "cells", "area_um2", "flops", "macro_um2", "setup", "hold"], rows)
    lines.append(f"outputs: setup {slack_text(worst(timing['setup'], 'outputs'))} ps, "
                 f"hold {slack_text(worst(timing['hold'], 'outputs'))} ps")
    lines.append(f"clock gates: {gates[0]} in RTL, {gates[1]} in the netlist")
    lines.append(f"reset net drivers timed without delay: {' '.join(timing['reset']) or 'none'}")
    lines.append(f"yosys: {run_time:,.0f} s in all runs together, peak {peak:,.0f} MB in one run")
    lines.append("")

    lines.append("RAM macros")
    lines += macro_lines(macros)
    lines.append("")

    lines.append("Worst setup paths (ps)")
    lines += path_lines(timing)
    lines.append("")

    # crossing paths, tagged with the units at either end
    instance_names = set(instances.values())
    for kind, count in (("setup", WORST_PATHS), ("hold", 1)):
        paths = sorted(timing["crossing"][kind])
        if not paths:
            raise ReportError(f"{folder}: no {kind} path through a unit port")
        lines.append(f"Worst {kind} paths through unit ports (ps)")
        lines += table(["from", "to", "slack", "startpoint", "endpoint"],
                       [[pin_unit(start, instance_names), pin_unit(end, instance_names),
                         f"{slack:.1f}", start, end] for slack, start, end in paths[:count]])
        between = [(slack, start, end) for slack, start, end in paths
                   if pin_unit(start, instance_names) in instance_names
                   and pin_unit(end, instance_names) in instance_names
                   and pin_unit(start, instance_names) != pin_unit(end, instance_names)]
        if between:
            slack, start, end = between[0]
            lines.append(f"worst {kind} path between two units: {slack:.1f} ps, "
                         f"{pin_unit(start, instance_names)} to {pin_unit(end, instance_names)}")
        else:
            lines.append(f"worst {kind} path between two units: none among those listed by the timing run")
        lines.append("")
    lines.pop()

    if gates[0] != gates[1]:
        problems.append(f"{gates[0]} clock gates in RTL but {gates[1]} in the netlists")
    if timing["slack"]["wns setup"] < 0:
        problems.append(f"negative setup slack, total {timing['slack']['tns setup']:.1f} ps")
    return lines, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="report file to write")
    parser.add_argument("--top", required=True, help="top module of the run")
    parser.add_argument("--unit", action="append", default=[],
                        help="work folder of a unit run, for the whole block from black boxes")
    parser.add_argument("folder", help="work folder of the synthesis run")
    args = parser.parse_args()

    try:
        if args.unit:
            lines, problems = build_block_report(args.folder, args.top, args.unit)
        else:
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
