#!/usr/bin/env python3
"""Fail on any elaboration problem in a Yosys check report."""
import re
import sys

# the clock-gate wrapper holds the only intended latch in the design
LATCH_ALLOWED = ("ff_clock_gate.sv",)
LATCH_NET = ".enable_latched"


def main(path):
    try:
        text = open(path).read()
    except OSError as err:
        print(f"elab: cannot read report {path}: {err}")
        return 1
    if "Checking module" not in text:
        print(f"elab: report {path} has no check section")
        return 1
    problems = []
    for line in text.splitlines():
        if line.startswith("Warning:") or "problem" in line and not line.startswith("Found and reported 0"):
            if line.startswith("Found and reported"):
                problems.append(line.strip())
            elif line.startswith("Warning:"):
                problems.append(line.strip())
    latch_cells = re.findall(r"cell \$(?:dlatch|adlatch|dlatchsr|sr) (\S+)(.*?)\n  end", text, re.S)
    for name, body in latch_cells:
        src = re.search(r'attribute \\src "([^"]*)"', body)
        output = re.search(r"connect \\Q (\S+)", body)
        where = src.group(1) if src else "unknown source"
        net = output.group(1) if output else ""
        allowed = any(file in where for file in LATCH_ALLOWED) or net.endswith(LATCH_NET)
        if not allowed:
            problems.append(f"unintended latch {name} at {where} driving {net}")
    count = re.search(r"(\d+) objects", text)
    if count is None:
        problems.append("no cell count in report")
    if problems:
        for problem in problems:
            print(f"elab: {problem}")
        return 1
    print(f"elab: {path} clean, {len(latch_cells)} clock-gate latches")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
