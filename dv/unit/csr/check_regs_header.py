#!/usr/bin/env python3
"""Compare include/ff_cell_search_regs.h with rtl/ff_regs_pkg.sv name by name.

A package name maps to FF_CS_ and its words in capitals (JobSizeOffset is
FF_CS_JOB_SIZE_OFFSET). The header adds X_MASK for every X_SHIFT and X_WIDTH.
"""

import argparse
import pathlib
import re
import subprocess
import sys

TIMEOUT = 60

PKG_LINE = re.compile(
    r"^\s*localparam\s+(?:int unsigned|ff_reg_addr_t|ff_reg_data_t)\s+([A-Z]\w*)\s*=\s*[^;]+;\s*$")
PKG_SKIP = re.compile(
    r"^\s*(|//.*|package ff_regs_pkg;|endpackage|typedef logic \[\w+-1:0\] \w+;)\s*$")
DEFINE = re.compile(r"^#define\s+(FF_CS_\w+)(\(?)")


def fail(reason):
    print(f"TEST FAILED {reason}")
    sys.exit(1)


def run(command, what):
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT)
    except (OSError, subprocess.TimeoutExpired) as error:
        fail(f"{what} did not run: {error}")
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        fail(f"{what} failed with exit code {result.returncode}")
    return result.stdout


def c_name(sv_name):
    return "FF_CS_" + re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", sv_name).upper()


def parse_values(text, what):
    values = {}
    for line in text.splitlines():
        if line.startswith("END"):
            return values
        fields = line.split()
        if len(fields) != 2 or not fields[1].isdigit():
            fail(f"unparsed line from {what}: {line!r}")
        if fields[0] in values:
            fail(f"{what} prints {fields[0]} twice")
        values[fields[0]] = int(fields[1])
    fail(f"{what} output has no END line")
    return values


def package_names(path):
    names = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = PKG_LINE.match(line)
        if match:
            names.append(match.group(1))
        elif not PKG_SKIP.match(line):
            fail(f"unparsed line {number} of {path}: {line.strip()!r}")
    if not names:
        fail(f"no constants found in {path}")
    return names


def header_names(args):
    text = run([args.cc, "-dM", "-E", "-x", "c", args.header], "preprocessor")
    names = []
    for line in text.splitlines():
        match = DEFINE.match(line)
        if match:
            if match.group(2):
                fail(f"function-like macro {match.group(1)} cannot be checked")
            names.append(match.group(1))
    if not names:
        fail("no FF_CS_ macros in the header")
    return sorted(names)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pkg", required=True)
    parser.add_argument("--base-pkg", required=True)
    parser.add_argument("--header", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--iverilog", default="iverilog")
    parser.add_argument("--cc", default="gcc")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    # package side
    sv_names = package_names(pathlib.Path(args.pkg))
    program = ["module print_regs;", "  import ff_regs_pkg::*;", "  initial begin"]
    program += [f'    $display("{name} %0d", {name});' for name in sv_names]
    program += ['    $display("END");', "    $finish;", "  end", "endmodule", ""]
    (build / "print_regs.sv").write_text("\n".join(program))
    run([args.iverilog, "-g2012", "-o", str(build / "print_regs.vvp"), args.base_pkg, args.pkg,
         str(build / "print_regs.sv")], "Icarus build of the package printer")
    sv_values = parse_values(run(["vvp", "-n", str(build / "print_regs.vvp")], "package printer"),
                             "package printer")

    # header side, compiled into the printer with every warning an error
    flags = ["-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic"]
    c_names = header_names(args)
    source = ["#include <stdio.h>", f'#include "{pathlib.Path(args.header).resolve()}"', "",
              "int main(void) {"]
    source += [f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));'
               for name in c_names]
    source += ['  printf("END\\n");', "  return 0;", "}", ""]
    (build / "print_header.c").write_text("\n".join(source))
    run([args.cc, *flags, "-o", str(build / "print_header"), str(build / "print_header.c")],
        "header printer compile")
    c_values = parse_values(run([str(build / "print_header")], "header printer"),
                            "header printer")

    # compare
    problems = []
    expected = {}
    for name in sv_names:
        expected[c_name(name)] = sv_values[name]
    for name in sv_names:
        if name.endswith("Shift") and name[:-5] + "Width" in sv_values:
            stem = name[:-5]
            mask = ((1 << sv_values[stem + "Width"]) - 1) << sv_values[name]
            mask_name = c_name(stem) + "_MASK"
            if mask_name in expected:
                problems.append(f"{mask_name} is both a package constant and a field mask")
            expected[mask_name] = mask
    for name, value in sorted(expected.items()):
        if name not in c_values:
            problems.append(f"{name} missing from the header")
        elif c_values[name] != value:
            problems.append(f"{name} is {c_values[name]:#x} in the header, {value:#x} in RTL")
    for name in sorted(c_values):
        if name not in expected:
            problems.append(f"{name} in the header has no package constant")

    for problem in problems:
        print(problem)
    print(f"{len(sv_names)} package constants, {len(c_values)} header macros compared")
    if problems:
        fail(f"{len(problems)} differences, first: {problems[0]}")
    print("TEST PASSED")


if __name__ == "__main__":
    main()
