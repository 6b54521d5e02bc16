#!/usr/bin/env python3
"""Write the power report of the whole block from the activity mapping and the OpenSTA records."""
import argparse
import json
import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2712.674
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
FIELDS = ("internal", "switching", "leakage", "total")
SUM_TOLERANCE = 0.01

NUMBER = r"-?[0-9.]+(?:[Ee][+-]?[0-9]+)?"
WINDOW_LINE = re.compile(r"^window (\w+) (\d+) (\d+) (\d+) (\d+)$")
UNIT_LINE = re.compile(r"^unit (\S+) cells (\d+) nets (\d+) registers (\d+) matched (\d+) gates (\d+) matched (\d+) "
                       r"macros (\d+) pins (\d+) inputs (\d+)$")
ANNOTATED_LINE = re.compile(r"^annotated (\d+)$")
UNNAMED_LINE = re.compile(r"^unnamed (\d+)$")
EXAMPLE_LINE = re.compile(r"^(unmatched|missing) (\S+) (\S+)$")
MISSED_LINE = re.compile(r"^missed (\S+) (\d+) (\d+)$")
SIM_WINDOW = re.compile(r"^SAIF window (\w+) cycles (\d+) to (\d+), time (\d+) to (\d+) ps$")
SIM_ACTIVE = re.compile(r"^SAIF datapath active (\d+) cycles, first (\d+) last (\d+), cell records (\d+)$")
TOP_LINE = re.compile(r"^top (\S+)$")
SAIF_LINE = re.compile(r"^saif Annotated (\d+) pin activities\.$")
ANNOTATION_LINE = re.compile(r"^annotation (saif|vcd|input|unannotated)\s+(\d+)$")
GATE_LINE = re.compile(rf"^gate (\S+) ({NUMBER}) ({NUMBER}) (\w+) ({NUMBER}) ({NUMBER}) (\w+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        return Path(path).read_text().splitlines()
    except OSError as err:
        raise ReportError(f"cannot read {path}: {err.strerror}") from err


def parse_summary(path):
    summary = {"units": {}, "examples": [], "missed": {}}
    lines = read_lines(path)
    if not lines or lines[-1] != "end":
        raise ReportError(f"{path}: no end line")
    for line in lines[:-1]:
        if match := WINDOW_LINE.match(line):
            summary["window"] = match.groups()
        elif match := UNIT_LINE.match(line):
            values = [int(value) for value in match.groups()[1:]]
            summary["units"][match.group(1)] = dict(zip(
                ("cells", "nets", "registers", "registers_matched", "gates", "gates_matched", "macros",
                 "macro_pins", "inputs"), values))
        elif match := ANNOTATED_LINE.match(line):
            summary["annotated"] = int(match.group(1))
        elif match := UNNAMED_LINE.match(line):
            summary["unnamed"] = int(match.group(1))
        elif match := EXAMPLE_LINE.match(line):
            summary["examples"].append(match.groups())
        elif match := MISSED_LINE.match(line):
            summary["missed"][match.group(1)] = (int(match.group(2)), int(match.group(3)))
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    for key in ("window", "annotated", "unnamed"):
        if key not in summary:
            raise ReportError(f"{path}: no {key} line")
    if not summary["units"]:
        raise ReportError(f"{path}: no unit lines")
    return summary


def parse_log(path):
    window = active = None
    for line in read_lines(path):
        if match := SIM_WINDOW.match(line):
            if window:
                raise ReportError(f"{path}: two SAIF window lines")
            window = [int(value) if value.isdigit() else value for value in match.groups()]
        elif match := SIM_ACTIVE.match(line):
            active = [int(value) for value in match.groups()]
        elif line.startswith("SAIF "):
            raise ReportError(f"{path}: unparsed line: {line}")
    if window is None or active is None:
        raise ReportError(f"{path}: the SAIF window was not reported")
    return window, active


def parse_records(path):
    lines = read_lines(path)
    records = {"gates": [], "annotation": {}}
    index = 0
    while index < len(lines) and lines[index] != "design":
        line = lines[index]
        if match := TOP_LINE.match(line):
            records["top"] = match.group(1)
        elif match := SAIF_LINE.match(line):
            records["saif_pins"] = int(match.group(1))
        elif match := ANNOTATION_LINE.match(line):
            records["annotation"][match.group(1)] = int(match.group(2))
        elif match := GATE_LINE.match(line):
            records["gates"].append((match.group(1), float(match.group(2)), float(match.group(3)), match.group(4),
                                     float(match.group(5)), match.group(7)))
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
        index += 1
    try:
        design_end = lines.index("instances", index)
        end = lines.index("end", design_end)
    except ValueError as err:
        raise ReportError(f"{path}: missing design, instances or end section") from err
    if end != len(lines) - 1:
        raise ReportError(f"{path}: lines after the end line")
    try:
        # OpenSTA escapes the brackets of names, which JSON does not allow
        records["design"] = json.loads("\n".join(lines[index + 1:design_end]))
        records["instances"] = json.loads("\n".join(lines[design_end + 1:end]).replace("\\[", "[").replace("\\]", "]"))
    except json.JSONDecodeError as err:
        raise ReportError(f"{path}: power section is not JSON: {err}") from err
    for key in ("top", "saif_pins"):
        if key not in records:
            raise ReportError(f"{path}: no {key} line")
    if "saif" not in records["annotation"] or "unannotated" not in records["annotation"]:
        raise ReportError(f"{path}: incomplete activity annotation")
    for group in GROUPS:
        if group not in records["design"] or set(records["design"][group]) != set(FIELDS):
            raise ReportError(f"{path}: power group {group} missing")
    return records


def unit_powers(records, units):
    """Power of every first-level unit, with the top's own cells gathered in one row."""
    rows = {}
    top_row = dict.fromkeys(FIELDS, 0.0)
    for entry in records["instances"]:
        if set(entry) != {"name", *FIELDS}:
            raise ReportError(f"instance entry {entry} has other fields")
        if entry["name"] in units:
            rows[entry["name"]] = {field: entry[field] for field in FIELDS}
        else:
            for field in FIELDS:
                top_row[field] += entry[field]
    missing = [unit for unit in units if unit not in rows]
    if missing:
        raise ReportError(f"no power for {' '.join(missing)}")
    # OpenSTA adds cell powers in single precision, so its design total over
    # two million cells lies a few tenths of a percent off the sum of the units.
    design = records["design"]["Total"]
    total = {field: sum(row[field] for row in rows.values()) + top_row[field] for field in FIELDS}
    for field in FIELDS:
        if abs(total[field] - design[field]) > SUM_TOLERANCE * max(abs(design[field]), 1e-12):
            raise ReportError(f"{field} power of the units ({total[field]:.6e} W) differs from the design "
                              f"({design[field]:.6e} W)")
    return rows, top_row, total


def milliwatts(value):
    return f"{value * 1e3:10.4f}"


def scenario_section(name, title, summary, records, log):
    window, active = log
    kind, first_cycle, last_cycle, start_ps, stop_ps = window
    cycles = last_cycle - first_cycle
    units = sorted(unit for unit in summary["units"] if unit != records["top"])
    registers = sum(unit["registers"] for unit in summary["units"].values())
    matched = sum(unit["registers_matched"] for unit in summary["units"].values())
    nets = sum(unit["nets"] for unit in summary["units"].values())
    if records["saif_pins"] != summary["annotated"]:
        raise ReportError(f"{name}: OpenSTA found {records['saif_pins']} of the {summary['annotated']} pins "
                          "the mapping wrote")
    gates = sum(unit["gates"] for unit in summary["units"].values())
    gates_matched = sum(unit["gates_matched"] for unit in summary["units"].values())
    if gates_matched != gates or len(records["gates"]) != gates:
        raise ReportError(f"{name}: {gates_matched} of {gates} clock gates annotated, {len(records['gates'])} reported")
    rows, top_row, total = unit_powers(records, units)
    design = records["design"]["Total"]

    lines = [f"== {title}", ""]
    lines.append(f"window: {kind}, cycles {first_cycle} to {last_cycle} ({cycles} cycles, {(stop_ps - start_ps) / 1e9:.4f} ms)")
    lines.append(f"datapath enables active: {active[0]} cycles ({100.0 * active[0] / max(cycles, 1):.2f}%), "
                 f"first {active[1]}, last {active[2]}")
    lines.append(f"cell records written in the window: {active[3]}")
    lines.append(f"registers matched by name: {matched} of {registers} ({100.0 * matched / registers:.2f}%)")
    lines.append(f"nets with simulated activity: {summary['annotated']} of {nets} ({100.0 * summary['annotated'] / nets:.2f}%), "
                 f"the other {nets - summary['annotated']} propagated by OpenSTA")
    lines.append(f"pins annotated by read_saif: {records['saif_pins']}, pins left to propagation "
                 f"{records['annotation']['unannotated']}")
    unnamed = sum(missed[0] for missed in summary["missed"].values())
    unfound = sum(missed[1] for missed in summary["missed"].values())
    lines.append(f"register cells without a register name: {unnamed}, with a name not in the RTL trace: {unfound}, "
                 f"with a name the SAIF reader cannot take: {summary['unnamed']}")
    lines.append("")
    lines.append(f"{'unit':<16}{'registers':>10}{'matched':>10}{'internal mW':>12}{'switch mW':>11}{'leak mW':>11}"
                 f"{'total mW':>11}")
    for unit in units + [records["top"]]:
        counts = summary["units"][unit]
        row = rows.get(unit, top_row)
        label = "top level" if unit == records["top"] else unit
        lines.append(f"{label:<16}{counts['registers']:>10}{counts['registers_matched']:>10}"
                     f"{milliwatts(row['internal']):>12}{milliwatts(row['switching']):>11}"
                     f"{milliwatts(row['leakage']):>11}{milliwatts(row['total']):>11}")
    lines.append(f"{'total':<16}{registers:>10}{matched:>10}{milliwatts(total['internal']):>12}"
                 f"{milliwatts(total['switching']):>11}{milliwatts(total['leakage']):>11}{milliwatts(total['total']):>11}")
    lines.append(f"OpenSTA's design total: {design['total'] * 1e3:.4f} mW, "
                 f"{100.0 * (design['total'] / total['total'] - 1.0):+.3f}% from the sum of the rows")
    lines.append("")
    lines.append(f"{'group':<16}{'internal mW':>12}{'switch mW':>11}{'leak mW':>11}{'total mW':>11}")
    for group in GROUPS:
        row = records["design"][group]
        lines.append(f"{group.lower():<16}{milliwatts(row['internal']):>12}{milliwatts(row['switching']):>11}"
                     f"{milliwatts(row['leakage']):>11}{milliwatts(row['total']):>11}")
    lines.append("")
    lines.append("clock gate outputs: transitions per clock cycle, duty and origin, then the same for one clock pin "
                 "they drive")
    for pin, density, duty, origin, load_density, load_origin in sorted(records["gates"]):
        lines.append(f"  {pin:<48}{density * CLOCK_PERIOD_PS * 1e-12:>9.5f}{duty:>8.4f}  {origin:<11}"
                     f"{load_density * CLOCK_PERIOD_PS * 1e-12:>9.5f}  {load_origin}")
    examples = [example for example in summary["examples"]]
    if examples:
        lines.append("")
        lines.append("registers without activity (first five per unit):")
        for kind_name, unit, example in examples:
            lines.append(f"  {kind_name} {unit} {example}")
    lines.append("")
    return lines, total


COMPARE_DRIVERS = re.compile(r"^drivers (\d+)$")
COMPARE_MAPPED = re.compile(r"^mapped (\d+) same (\d+) high_time_differs (\d+)$")
COMPARE_STEP = re.compile(r"^toggles_differ (-?\d+) (\d+)$")


def check_section(compare_path, mapped_path, gate_path):
    """The check of one unit: mapped pins against the gate-level run, and power with either activity."""
    lines = read_lines(compare_path)
    if not lines or lines[-1] != "end":
        raise ReportError(f"{compare_path}: no end line")
    drivers = mapped = None
    steps = []
    for line in lines[:-1]:
        if match := COMPARE_DRIVERS.match(line):
            drivers = int(match.group(1))
        elif match := COMPARE_MAPPED.match(line):
            mapped = [int(value) for value in match.groups()]
        elif match := COMPARE_STEP.match(line):
            steps.append((int(match.group(1)), int(match.group(2))))
        else:
            raise ReportError(f"{compare_path}: unparsed line: {line}")
    if drivers is None or mapped is None:
        raise ReportError(f"{compare_path}: incomplete comparison")
    records = {"mapped": parse_records(mapped_path), "gate": parse_records(gate_path)}
    if records["gate"]["saif_pins"] != drivers:
        raise ReportError(f"OpenSTA found {records['gate']['saif_pins']} of the {drivers} driver pins of the gate-level run")
    if records["mapped"]["saif_pins"] != mapped[0]:
        raise ReportError(f"OpenSTA found {records['mapped']['saif_pins']} of the {mapped[0]} mapped pins")

    out = [f"== {records['gate']['top']}: RTL activity carried over against a gate-level run", ""]
    out.append(f"pins with activity from the RTL: {mapped[0]}, equal to the gate-level run in toggles and high time: "
               f"{mapped[1]}, in toggles only: {mapped[2]}")
    for step, count in steps:
        out.append(f"  {count} pins toggle {step:+d} times in the gate-level run")
    out.append(f"driver pins annotated from the gate-level run: {drivers}")
    out.append("")
    out.append(f"{'group':<16}{'RTL mW':>10}{'gate mW':>10}{'ratio':>8}")
    for group in GROUPS:
        first = records["mapped"]["design"][group]["total"]
        second = records["gate"]["design"][group]["total"]
        ratio = f"{first / second:8.2f}" if second else f"{'-':>8}"
        out.append(f"{group.lower():<16}{milliwatts(first)}{milliwatts(second)}{ratio}")
    out.append("")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--corner", help="the Liberty corner read, as text for the report")
    parser.add_argument("--scenario", nargs=5, action="append", default=[],
                        metavar=("NAME", "TITLE", "SUMMARY", "RECORDS", "LOG"))
    parser.add_argument("--check", nargs=3, metavar=("COMPARE", "MAPPED_RECORDS", "GATE_RECORDS"))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    if args.check:
        try:
            lines = check_section(*args.check)
        except ReportError as err:
            print(f"power_report: {err}", file=sys.stderr)
            return 1
        Path(args.out).write_text("\n".join(lines) + "\n")
        print("\n".join(lines))
        return 0
    if not args.scenario or not args.corner:
        parser.error("--scenario and --corner are needed without --check")

    lines = [f"Liberty: {args.corner}", ""]
    totals = []
    try:
        for name, title, summary_path, records_path, log_path in args.scenario:
            summary = parse_summary(summary_path)
            records = parse_records(records_path)
            log = parse_log(log_path)
            section, total = scenario_section(name, title, summary, records, log)
            lines += section
            totals.append((name, total))
    except ReportError as err:
        print(f"power_report: {err}", file=sys.stderr)
        return 1
    lines.append("== totals")
    lines.append("")
    lines.append(f"{'scenario':<16}{'internal mW':>12}{'switch mW':>11}{'leak mW':>11}{'total mW':>11}")
    for name, total in totals:
        lines.append(f"{name:<16}{milliwatts(total['internal']):>12}{milliwatts(total['switching']):>11}"
                     f"{milliwatts(total['leakage']):>11}{milliwatts(total['total']):>11}")
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
