#!/usr/bin/env python3
"""Write a netlist with the body of every standard-cell instance in place of the instance."""
import argparse
import itertools
import re
import sys
from pathlib import Path

BLOCK_COMMENT = re.compile(r"/\*.*?\*/", re.S)
LINE_COMMENT = re.compile(r"//[^\n]*")
MODULE = re.compile(r"\bmodule\s+(\w+)\s*\(([^)]*)\)\s*;(.*?)\bendmodule\b", re.S)
PRIMITIVE = re.compile(r"\bprimitive\b.*?\bendprimitive\b", re.S)
DECLARATION = re.compile(r"^\s*(input|output|inout)\b(.*)$", re.S)
LOCAL = re.compile(r"^\s*(wire|reg)\b(?:\s*\[[^\]]*\])?\s*(.*)$", re.S)
TOKEN = re.compile(r"\\\S+\s|[A-Za-z_][\w$]*|'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|.", re.S)

GATE = re.compile(r"^(and|or|not|buf|nand|nor|xor|xnor)\s*\(([^()]*)\)$", re.S)

CELL_LINE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN_LINE = re.compile(r"^\s+\.(\w+)\((.*?)\),?$")
CELL_END = re.compile(r"^\s+\);$")
ATTRIBUTE_LINE = re.compile(r"^\s*\(\*.*\*\)\s*$")


class InlineError(Exception):
    pass


def plain(name):
    return name[1:] if name.startswith("\\") else name


LEVELS = "01x"


def evaluate(kind, values):
    """One gate primitive on the levels 0, 1 and x."""
    if kind in ("not", "buf"):
        value = values[0]
        return {"0": "1", "1": "0"}.get(value, "x") if kind == "not" else value
    if kind in ("and", "nand"):
        value = "0" if "0" in values else "x" if "x" in values else "1"
    elif kind in ("or", "nor"):
        value = "1" if "1" in values else "x" if "x" in values else "0"
    else:
        value = "x" if "x" in values else str(values.count("1") % 2)
    if kind in ("nand", "nor", "xnor"):
        value = {"0": "1", "1": "0"}.get(value, "x")
    return value


def table_primitives(name, ports, statements):
    """A table primitive per output of a model built of gate primitives alone, or None.

    A table primitive and a gate both read z as x, and the rows cover every
    input level, so each output takes the same value as the model's gates.
    """
    drivers = {}
    for statement in statements:
        gate = GATE.match(statement)
        if gate:
            terminals = [terminal.strip() for terminal in gate.group(2).split(",")]
            drivers[terminals[0]] = (gate.group(1), terminals[1:])
        elif not LOCAL.match(statement) or statement.split()[0] == "reg":
            return None
    inputs = [port for port, direction in ports.items() if direction == "input"]
    outputs = [port for port, direction in ports.items() if direction == "output"]
    if not inputs or any(output not in drivers for output in outputs):
        return None

    def level(net, values):
        if net.startswith("delayed_") and net[len("delayed_"):] in values:
            net = net[len("delayed_"):]
        if net in values:
            return values[net]
        if net in ("1'b0", "1'b1"):
            return net[-1]
        if net not in drivers:
            raise InlineError(f"{name}: {net} has no driver")
        kind, terms = drivers[net]
        return evaluate(kind, [level(term, values) for term in terms])

    primitives = []
    for output in outputs:
        table_name = f"{name}_{output}_table"
        lines = [f"primitive {table_name} ({output}, {', '.join(inputs)});",
                 f"  output {output};", f"  input {', '.join(inputs)};", "  table"]
        # an input combination without a row gives x
        for combination in itertools.product(LEVELS, repeat=len(inputs)):
            value = level(output, dict(zip(inputs, combination)))
            if value != "x":
                lines.append(f"    {' '.join(combination)} : {value};")
        lines += ["  endtable", "endprimitive", ""]
        primitives.append((table_name, output, inputs, lines))
    return primitives


def table_check(models):
    """A testbench that sets every table primitive against its model at every input level, z included."""
    lines = ["module tb_gate_tables;", "  int errors = 0;", ""]
    count = 0
    longest = 0
    for name, (ports, _, statements) in sorted(models.items()):
        for statement in statements:
            table_name = statement.split()[0]
            if not table_name.endswith("_table"):
                continue
            terminals = [terminal.strip() for terminal in statement[statement.index("(") + 1:-1].split(",")]
            output, inputs = terminals[0], terminals[1:]
            width = len(inputs)
            longest = max(longest, 4 ** width)
            # each input is 0 or 1 from its value bit, or x or z where its high bit is set
            lines.append(f"  logic [{width - 1}:0] value_{count}, high_{count};")
            lines.append(f"  wire [{width - 1}:0] in_{count};")
            lines.append(f"  wire model_{count}, table_{count};")
            for index in range(width):
                lines.append(f"  assign in_{count}[{index}] = high_{count}[{index}] ? "
                             f"(value_{count}[{index}] ? 1'bz : 1'bx) : value_{count}[{index}];")
            connections = ", ".join([f".{output}(model_{count})"] + [f".{pin}(in_{count}[{index}])"
                                                                    for index, pin in enumerate(inputs)]
                                    + [f".{port}()" for port, direction in ports.items()
                                       if direction == "output" and port != output])
            lines.append(f"  {name} u_model_{count} ({connections});")
            lines.append(f"  {table_name} u_table_{count} (table_{count}, "
                         f"{', '.join(f'in_{count}[{index}]' for index in range(width))});")
            lines.append("  initial begin")
            lines.append(f"    for (int code = 0; code < {4 ** width}; code++) begin")
            lines.append(f"      {{high_{count}, value_{count}}} = code[{2 * width - 1}:0];")
            lines.append("      #1;")
            lines.append(f"      if (model_{count} !== table_{count} || model_{count} === 1'bz) begin")
            lines.append(f"        if (errors < 10) $display(\"{table_name}: %b gives %b, the model %b\", "
                         f"in_{count}, table_{count}, model_{count});")
            lines.append("        errors++;")
            lines.append("      end")
            lines.append("    end")
            lines.append("  end")
            lines.append("")
            count += 1
    lines.append("  initial begin")
    lines.append(f"    #{longest + 1};")
    lines.append(f"    if (errors == 0 && {count} > 0) $display(\"TEST PASSED {count} table primitives\");")
    lines.append("    else $display(\"TEST FAILED %0d differences\", errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return lines


def read_models(paths, cut, tables=None):
    """Ports and body statements of every module of the model files."""
    models = {}
    for path in paths:
        text = Path(path).read_text()
        if cut:
            # the timing section of each model only feeds its specify block
            text = re.sub(re.escape(cut) + r".*?(?=\bendmodule\b)", "", text, flags=re.S)
        text = LINE_COMMENT.sub("", BLOCK_COMMENT.sub("", text))
        text = PRIMITIVE.sub("", text)
        for match in MODULE.finditer(text):
            name, _, body = match.groups()
            ports = {}
            locals_ = set()
            statements = []
            for statement in body.split(";"):
                if not statement.strip():
                    continue
                declaration = DECLARATION.match(statement)
                if declaration:
                    for port in declaration.group(2).split(","):
                        ports[port.strip()] = declaration.group(1)
                    continue
                local = LOCAL.match(statement)
                if local:
                    for item in local.group(2).split(","):
                        locals_.add(item.split("=")[0].strip())
                statements.append(statement.strip())
            if "specify" in " ".join(statements):
                raise InlineError(f"{name}: a specify block is left in the model")
            primitives = table_primitives(name, ports, statements) if tables is not None else None
            if primitives:
                statements = []
                for table_name, output, inputs, lines in primitives:
                    tables.extend(lines)
                    statements.append(f"{table_name} ({', '.join([output] + inputs)})")
                locals_ = set()
            models[name] = (ports, locals_, statements)
    return models


def rename(local, instance):
    return f"{instance}_{local}"


def inline(model, instance, pins):
    """The statements of one cell instance, with its pins and local names substituted."""
    ports, locals_, statements = model
    substitute = {}
    extra = []
    for port, direction in ports.items():
        connection = pins.get(port)
        if connection is None or connection == "":
            connection = rename(port, instance)
            extra.append(f"wire {connection};")
        substitute[port] = connection if connection.endswith(" ") or not connection.startswith("\\") \
            else connection + " "
    # The platform models take their data and clock through the delayed nets
    # of their timing checks, which stand for the pins themselves here.
    for local in locals_:
        if local.startswith("delayed_") and local[len("delayed_"):] in ports:
            substitute[local] = substitute[local[len("delayed_"):]]
        else:
            substitute[local] = rename(local, instance)
    lines = list(extra)
    for statement in statements:
        local = LOCAL.match(statement)
        if local:
            items = [item for item in local.group(2).split(",") if item.split("=")[0].strip() not in substitute
                     or substitute[item.split("=")[0].strip()].startswith(f"{instance}_")]
            if not items:
                continue
            statement = f"{local.group(1)} {','.join(items)}"
        tokens = TOKEN.findall(statement)
        text = "".join(substitute.get(token, token) for token in tokens)
        lines.append(text + ";")
    return lines


def convert(path, out, models):
    """Copy one netlist, writing each instance of a model cell as its inlined body."""
    count = 0
    with open(path) as source, open(out, "w") as target:
        instance = None
        for line in source:
            if instance is not None:
                match = PIN_LINE.match(line)
                if match:
                    instance[2][match.group(1)] = match.group(2).strip()
                    continue
                if CELL_END.match(line):
                    kind, name, pins = instance
                    # short local names keep the compiler's name tables small
                    prefix = f"ic{count}"
                    target.write("\n".join("  " + statement for statement in inline(models[kind], prefix, pins)))
                    target.write("\n")
                    count += 1
                    instance = None
                    continue
                raise InlineError(f"{path}: unexpected line in an instance: {line.strip()[:80]}")
            # the attributes of synthesis only cost the simulator memory
            if ATTRIBUTE_LINE.match(line):
                continue
            match = CELL_LINE.match(line)
            if match and plain(match.group(1)) in models:
                instance = (plain(match.group(1)), plain(match.group(2)), {})
                continue
            target.write(line)
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", action="append", required=True, help="cell model file")
    parser.add_argument("--cut", default="", help="text that starts the part of each model to leave out")
    parser.add_argument("--tables", help="file for table primitives of the combinational models, used in their place")
    parser.add_argument("--tables-check", help="file for a testbench of the table primitives against their models")
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("netlist", nargs="+")
    args = parser.parse_args()

    try:
        tables = [] if args.tables else None
        models = read_models(args.model, args.cut, tables)
        if args.tables:
            Path(args.tables).parent.mkdir(parents=True, exist_ok=True)
            Path(args.tables).write_text("\n".join(tables))
        if args.tables and args.tables_check:
            Path(args.tables_check).write_text("\n".join(table_check(models)) + "\n")
        out_dir = Path(args.out_dir)
        out_dir.mkdir(parents=True, exist_ok=True)
        for index, path in enumerate(args.netlist):
            out = out_dir / f"{index:02d}_{Path(path).parent.parent.name}.v"
            count = convert(path, out, models)
            print(f"inline_cells: {count} cells of {path} in {out}")
    except (InlineError, OSError, KeyError) as err:
        print(f"inline_cells: {err}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
