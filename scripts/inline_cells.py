#!/usr/bin/env python3
"""Write a netlist with the body of every standard-cell instance in place of the instance."""
import argparse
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

CELL_LINE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN_LINE = re.compile(r"^\s+\.(\w+)\((.*?)\),?$")
CELL_END = re.compile(r"^\s+\);$")
ATTRIBUTE_LINE = re.compile(r"^\s*\(\*.*\*\)\s*$")


class InlineError(Exception):
    pass


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_models(paths, cut):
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
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("netlist", nargs="+")
    args = parser.parse_args()

    try:
        models = read_models(args.model, args.cut)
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
