#!/usr/bin/env python3
"""Write Verilator models of the standard cells from the functions of their Liberty files."""
import argparse
import gzip
import re
import sys
from pathlib import Path

LIB_COMMENT = re.compile(r"/\*.*?\*/", re.S)
LIB_TOKEN = re.compile(r'(\w+)\s*\(([^)]*)\)\s*\{|(\})|(\w+)\s*:\s*"([^"]*)"\s*;|(\w+)\s*:\s*([^;"{}\n]*?)\s*;')
IDENTIFIER = re.compile(r"[A-Za-z_]\w*")
FUNCTION_CHARS = re.compile(r"^[A-Za-z0-9_ ()!*+^&|']*$")


class ModelError(Exception):
    pass


def read_cells(path):
    """Pins, functions and state groups of every cell of one Liberty file."""
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = LIB_COMMENT.sub("", handle.read().replace("\\\n", " "))
    cells = []
    stack = []
    for match in LIB_TOKEN.finditer(text):
        group, argument, close, quoted_name, quoted, name, value = match.groups()
        if group:
            stack.append({"group": group, "argument": argument.strip().strip('"'), "attributes": {},
                          "children": []})
        elif close:
            node = stack.pop()
            if stack:
                stack[-1]["children"].append(node)
            if node["group"] == "cell":
                cells.append(node)
        elif stack:
            key, text_value = (quoted_name, quoted) if quoted_name else (name, value)
            stack[-1]["attributes"][key] = text_value.strip()
    return cells


def verilog_function(function, cell):
    """Liberty boolean expression as a Verilog expression."""
    if not FUNCTION_CHARS.match(function):
        raise ModelError(f"{cell}: function {function!r} has an operator this script does not know")
    if "'" in function:
        raise ModelError(f"{cell}: postfix negation in {function!r}")
    expression = function.replace("!", "~").replace("*", "&").replace("+", "|")
    # adjacent operands are an AND in Liberty
    expression = re.sub(r"([A-Za-z0-9_)])\s+(?=[A-Za-z0-9_(~])", r"\1 & ", expression)
    return expression


def cell_model(cell):
    name = cell["argument"]
    pins = [child for child in cell["children"] if child["group"] == "pin"]
    if any(child["group"] == "bus" for child in cell["children"]):
        raise ModelError(f"{name}: bus pins are not modelled here")
    inputs = [pin["argument"] for pin in pins if pin["attributes"].get("direction") == "input"]
    outputs = [pin for pin in pins if pin["attributes"].get("direction") == "output"]
    lines = [f"module {name} ({', '.join(inputs + [pin['argument'] for pin in outputs])});"]
    lines += [f"  input {pin};" for pin in inputs]
    lines += [f"  output {pin['argument']};" for pin in outputs]
    states = [child for child in cell["children"] if child["group"] in ("ff", "latch")]
    gating = cell["attributes"].get("clock_gating_integrated_cell")

    if gating:
        if gating != "latch_posedge_precontrol":
            raise ModelError(f"{name}: clock gate style {gating}")
        gate_pins = {pin["argument"]: pin["attributes"] for pin in pins}
        enable = [pin for pin, attributes in gate_pins.items() if attributes.get("clock_gate_enable_pin") == "true"]
        test = [pin for pin, attributes in gate_pins.items() if attributes.get("clock_gate_test_pin") == "true"]
        clock = [pin for pin, attributes in gate_pins.items() if attributes.get("clock_gate_clock_pin") == "true"]
        if len(enable) != 1 or len(clock) != 1 or len(outputs) != 1 or len(test) > 1:
            raise ModelError(f"{name}: clock gate pins not understood")
        latched_from = " | ".join(enable + test)
        lines.append("  reg enable_latched;")
        lines.append("  always @(*) begin")
        lines.append(f"    if (!{clock[0]}) enable_latched = {latched_from};")
        lines.append("  end")
        lines.append(f"  assign {outputs[0]['argument']} = {clock[0]} & enable_latched;")
        lines.append("endmodule")
        return lines

    for state in states:
        first, second = [part.strip() for part in state["argument"].split(",")]
        attributes = state["attributes"]
        lines.append(f"  reg {first};")
        lines.append(f"  wire {second} = ~{first};")
        clear = attributes.get("clear")
        preset = attributes.get("preset")
        if clear:
            lines.append(f"  wire {first}_clear = {verilog_function(clear, name)};")
        if preset:
            lines.append(f"  wire {first}_preset = {verilog_function(preset, name)};")
        if state["group"] == "ff":
            lines.append(f"  wire {first}_clock = {verilog_function(attributes['clocked_on'], name)};")
            events = [f"posedge {first}_clock"]
            events += [f"posedge {first}_clear"] if clear else []
            events += [f"posedge {first}_preset"] if preset else []
            lines.append(f"  always @({' or '.join(events)}) begin")
            branch = "if"
            if clear:
                lines.append(f"    {branch} ({first}_clear) {first} <= 1'b0;")
                branch = "else if"
            if preset:
                lines.append(f"    {branch} ({first}_preset) {first} <= 1'b1;")
                branch = "else"
            prefix = "    else " if branch != "if" else "    "
            lines.append(f"{prefix}{first} <= {verilog_function(attributes['next_state'], name)};")
            lines.append("  end")
        else:
            lines.append("  always @(*) begin")
            branch = "if"
            if clear:
                lines.append(f"    {branch} ({first}_clear) {first} = 1'b0;")
                branch = "else if"
            if preset:
                lines.append(f"    {branch} ({first}_preset) {first} = 1'b1;")
                branch = "else if"
            lines.append(f"    {branch} ({verilog_function(attributes['enable'], name)}) "
                         f"{first} = {verilog_function(attributes['data_in'], name)};")
            lines.append("  end")
    if len(states) > 1:
        raise ModelError(f"{name}: more than one state group")

    for pin in outputs:
        function = pin["attributes"].get("function")
        if function is None:
            raise ModelError(f"{name}: output {pin['argument']} has no function")
        lines.append(f"  assign {pin['argument']} = {verilog_function(function, name)};")
    lines.append("endmodule")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    lines = [f"// generated by scripts/gen_cell_models.py from {', '.join(Path(path).name for path in args.liberty)}",
             "// verilator lint_off LATCH", ""]
    count = 0
    try:
        for path in args.liberty:
            for cell in read_cells(path):
                lines += cell_model(cell)
                lines.append("")
                count += 1
    except (ModelError, KeyError, ValueError) as err:
        print(f"gen_cell_models: {err}", file=sys.stderr)
        return 1
    Path(args.out).write_text("\n".join(lines))
    print(f"gen_cell_models: {count} cells")
    return 0


if __name__ == "__main__":
    sys.exit(main())
