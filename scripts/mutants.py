#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

SEED = 7319
TABLE_HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that make mutants applies",
    "# to a copy of rtl/ to check that the named test catches it. They are never",
    "# applied to the tree. Rows are drawn by scripts/mutants.py and only added.",
    "# result is the verdict of the last recorded run of make mutants.",
]
COLUMNS = ["id", "group", "kind", "file", "line", "operator", "test", "old", "new", "result",
           "disposition"]

# group, kind, files in rtl/, share, catching test
GROUPS = [
    ("fifo-skid", "control", ["ff_fifo.sv", "ff_skid.sv"], 2, "test-common-fifo"),
    ("clock-gate", "control", ["ff_clock_gate.sv"], 2, "test-common-gate"),
    ("fft-control", "control", ["ff_fft.sv", "ff_fft_in.sv", "ff_fft_out.sv", "ff_fft_stage.sv",
                                "ff_fft_reorder.sv"], 2, "test-fft"),
    ("csr", "control", ["ff_csr.sv"], 1, "test-csr"),
    ("dma", "control", ["ff_dma.sv", "ff_dma_build.sv", "ff_dma_fetch.sv", "ff_dma_results.sv",
                        "ff_dma_soft.sv"], 1, "test-dma"),
    ("axi-mgr", "control", ["ff_axi_mgr.sv"], 1, "test-dma"),
    ("seq", "control", ["ff_seq.sv", "ff_seq_dispatch.sv", "ff_seq_dup.sv", "ff_seq_gate.sv",
                        "ff_seq_grid.sv", "ff_seq_job.sv", "ff_seq_search.sv",
                        "ff_seq_slots.sv", "ff_seq_track.sv"], 2, "test-seq"),
    ("ring", "control", ["ff_ring.sv", "ff_ring_read.sv", "ff_ring_windows.sv"], 1, "test-ring"),
    ("pss-control", "control", ["ff_pss_search.sv", "ff_pss_issue.sv"], 1, "test-pss"),
    ("cand-control", "control", ["ff_cand_mgr.sv", "ff_cand_list.sv"], 2, "test-cand"),
    ("fft-datapath", "datapath", ["ff_fft_butterfly.sv", "ff_fft_commutator.sv",
                                  "ff_fft_twiddle.sv", "ff_fft_pkg.sv"], 2, "test-fft"),
    ("cordic", "datapath", ["ff_cordic.sv"], 2, "test-cordic"),
    ("ingress", "datapath", ["ff_ingress.sv", "ff_ingress_bfp.sv", "ff_ingress_nco.sv",
                             "ff_ingress_scale.sv", "ff_halfband.sv"], 2, "test-ingress"),
    ("fine-sync", "datapath", ["ff_fine_sync.sv", "ff_fine_sync_corr.sv", "ff_fine_sync_cp.sv",
                               "ff_fine_sync_divider.sv", "ff_fine_sync_power.sv",
                               "ff_fine_sync_rotator.sv", "ff_fine_sync_read.sv",
                               "ff_fine_sync_freq.sv", "ff_phasor_pkg.sv", "ff_exponent_probe.sv",
                               "ff_exponent_align.sv"], 2, "test-fine-sync"),
    ("demod", "datapath", ["ff_demod.sv", "ff_demod_extract.sv", "ff_demod_metric.sv",
                           "ff_demod_read.sv", "ff_demod_align.sv", "ff_demod_feed.sv"], 1,
     "test-demod"),
    ("sss", "datapath", ["ff_sss.sv", "ff_sss_corr.sv", "ff_sss_prod.sv", "ff_sss_ratio.sv",
                         "ff_sss_seq.sv"], 1, "test-sss"),
    ("dmrs", "datapath", ["ff_dmrs.sv", "ff_dmrs_chan.sv", "ff_dmrs_eq.sv", "ff_dmrs_gold.sv",
                          "ff_dmrs_jump.sv", "ff_dmrs_pack.sv", "ff_dmrs_pilot.sv",
                          "ff_dmrs_read.sv", "ff_dmrs_smooth.sv", "ff_dmrs_sss.sv",
                          "ff_dmrs_ctrl.sv", "ff_dmrs_sequences.sv", "ff_dmrs_detect.sv",
                          "ff_dmrs_drift.sv"], 1, "test-dmrs"),
    ("meas", "datapath", ["ff_meas.sv", "ff_meas_log.sv"], 1, "test-meas"),
    ("pss-datapath", "datapath", ["ff_pss_collect.sv", "ff_pss_lag.sv", "ff_pss_result.sv"], 2,
     "test-pss"),
    ("cand-datapath", "datapath", ["ff_cand_lag.sv", "ff_cand_floor.sv", "ff_cand_mask.sv"], 1,
     "test-cand"),
]

OPERATORS = ["invert-condition", "swap-equality", "swap-relational", "swap-plus-minus",
             "drop-term", "constant-by-one", "swap-ternary", "reset-value"]

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|"
    r"import|module|endmodule|package|endpackage|function|endfunction|genvar|struct|enum)\b"
    r"|^\s*`")
USER_DECLARATION = re.compile(r"^\s*(\w+::)?\w+_t\b(\s*\[[^\]]*\])*\s+\w+")
IDENT_END = re.compile(r"[\w\]\)']$")


def code_part(line):
    index = line.find("//")
    return line if index < 0 else line[:index]


def assertion_lines(lines):
    marked = set()
    in_assert = False
    for number, line in enumerate(lines, start=1):
        stripped = code_part(line).strip()
        if in_assert:
            marked.add(number)
            in_assert = not stripped.endswith(";")
        elif re.match(r"^\w+\s*:\s*$", stripped) or "assert property" in stripped \
                or re.match(r"^(else\s+)?\$(error|fatal|info|warning)\b", stripped):
            marked.add(number)
            in_assert = not stripped.endswith(";")
    for number, line in enumerate(lines, start=1):
        if not re.search(r"\bbegin\s*:\s*\w+\s*$", code_part(line)):
            continue
        indent = len(line) - len(line.lstrip())
        body = []
        for inner, text in enumerate(lines[number:], start=number + 1):
            stripped = code_part(text).strip()
            if stripped and len(text) - len(text.lstrip()) <= indent:
                break
            if stripped:
                body.append(inner)
        if body and all(inner in marked for inner in body):
            marked.add(number)
    return marked


def eligible_lines(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    if lines and lines[0].startswith("// generated"):
        return []
    checks = assertion_lines(lines)
    result = []
    in_reset = None
    for number, line in enumerate(lines, start=1):
        code = code_part(line).rstrip()
        stripped = code.strip()
        indent = len(code) - len(code.lstrip())
        if number in checks:
            continue
        if in_reset is not None and stripped and indent <= in_reset:
            in_reset = None
        if re.search(r"\bif\s*\(\s*!\s*rst_n\w*\s*\)", stripped):
            in_reset = indent
            continue
        if not stripped or DECLARATION.match(stripped) or USER_DECLARATION.match(stripped):
            continue
        result.append((number, line, in_reset is not None))
    return result


def matching(text, start, opening, closing):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == opening:
            depth += 1
        elif text[index] == closing:
            depth -= 1
            if depth == 0:
                return index
    return -1


def operand_end(text, start):
    index = start
    while index < len(text) and text[index] == " ":
        index += 1
    while index < len(text) and text[index] in "!~-":
        index += 1
    if index >= len(text):
        return -1
    if text[index] == "(":
        end = matching(text, index, "(", ")")
        if end < 0:
            return -1
        index = end + 1
    elif text[index] == "{":
        end = matching(text, index, "{", "}")
        if end < 0:
            return -1
        index = end + 1
    else:
        token = re.match(r"[\w$']+(::\w+)*", text[index:])
        if not token:
            return -1
        index += token.end()
    while index < len(text):
        if text[index] == "[":
            end = matching(text, index, "[", "]")
            if end < 0:
                return -1
            index = end + 1
        elif text[index] == "(":
            end = matching(text, index, "(", ")")
            if end < 0:
                return -1
            index = end + 1
        elif text[index] == "." and re.match(r"\.\w", text[index:]):
            index += re.match(r"\.\w+", text[index:]).end()
        else:
            break
    return index


# a <= before this index is an assignment, not a comparison
def expression_start(code):
    match = re.match(r"^\s*(assign\s+)?[\w\.\[\]:+\-\s']+?\s*(<=|=)(?!=)", code)
    if match and not re.match(r"^\s*(if|for|while|case)\b", code):
        return match.end()
    return 0


def sites(code, operator, in_reset):
    results = []
    start = expression_start(code)
    if operator == "invert-condition":
        for match in re.finditer(r"\bif\s*\(", code):
            opening = match.end() - 1
            closing = matching(code, opening, "(", ")")
            if closing > 0:
                inner = code[opening + 1:closing]
                results.append(code[:opening + 1] + "!(" + inner + ")" + code[closing:])
    elif operator == "swap-equality":
        for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
            swapped = "!=" if match.group(1) == "==" else "=="
            results.append(code[:match.start()] + swapped + code[match.end():])
    elif operator == "swap-relational":
        for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code):
            if match.start() < start or code[match.start() - 1:match.start()] in ("-", "="):
                continue
            swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
            results.append(code[:match.start()] + swapped + code[match.end():])
    elif operator == "swap-plus-minus":
        for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:=>])", code):
            before = code[:match.start()].rstrip()
            if match.start() < start or not before or not IDENT_END.search(before):
                continue
            swapped = "-" if match.group(1) == "+" else "+"
            results.append(code[:match.start()] + swapped + code[match.end():])
    elif operator == "drop-term":
        for match in re.finditer(r"(\|\||&&|(?<![|&])[|&](?![|&=]))", code):
            before = code[:match.start()].rstrip()
            if match.start() < start or not before or not IDENT_END.search(before):
                continue
            end = operand_end(code, match.end())
            if end > 0:
                results.append(code[:match.start()].rstrip() + code[end:])
    elif operator == "constant-by-one" and not in_reset:
        for match in re.finditer(r"(?<![\w$'])(\d+)?'([sS]?)([bdh])([0-9a-fA-F_]+)|(?<![\w$'])'([01])"
                                 r"|(?<![\w$'.])(\d+)(?![\w'.])", code):
            if match.start() < start:
                continue
            if match.group(5) is not None:
                new = "'1" if match.group(5) == "0" else "'0"
            elif match.group(6) is not None:
                new = str(int(match.group(6)) + 1)
            else:
                width, signed, base, digits = match.group(1, 2, 3, 4)
                radix = {"b": 2, "d": 10, "h": 16}[base]
                value = int(digits.replace("_", ""), radix)
                limit = 2 ** int(width) - 1 if width else None
                value = value - 1 if limit is not None and value >= limit else value + 1
                text = {2: "{:b}", 10: "{:d}", 16: "{:x}"}[radix].format(value)
                new = (width or "") + "'" + signed + base + text
            results.append(code[:match.start()] + new + code[match.end():])
    elif operator == "swap-ternary":
        for match in re.finditer(r"\?", code):
            depth = 0
            colon = -1
            for index in range(match.end(), len(code)):
                char = code[index]
                if char in "([{":
                    depth += 1
                elif char in ")]}":
                    depth -= 1
                    if depth < 0:
                        break
                elif char == "?" and depth == 0:
                    break
                elif char == ":" and depth == 0 and "::" not in code[index - 1:index + 2]:
                    colon = index
                    break
            if colon < 0:
                continue
            depth = 0
            end = len(code)
            for index in range(colon + 1, len(code)):
                char = code[index]
                if char in "([{":
                    depth += 1
                elif char in ")]}":
                    depth -= 1
                    if depth < 0:
                        end = index
                        break
                elif char in ";," and depth == 0:
                    end = index
                    break
                elif char == "?" and depth == 0:
                    end = -1
                    break
            if end < 0:
                continue
            true_arm = code[match.end():colon].strip()
            false_arm = code[colon + 1:end].strip()
            if true_arm and false_arm:
                results.append(code[:match.end()] + " " + false_arm + " : " + true_arm
                               + code[end:])
    elif operator == "reset-value" and in_reset:
        match = re.search(r"<=\s*('0|'1|\d+'[bdh][0-9a-fA-F_]+|\d+)\s*;", code)
        if match:
            value = match.group(1)
            if value in ("'0", "'1"):
                new = "'1" if value == "'0" else "'0"
            elif "'" in value:
                width, rest = value.split("'")
                radix = {"b": 2, "d": 10, "h": 16}[rest[0]]
                number = int(rest[1:].replace("_", ""), radix)
                number = 0 if number else 1
                new = width + "'" + rest[0] + {2: "{:b}", 10: "{:d}", 16: "{:x}"}[radix].format(number)
            else:
                new = "0" if int(value) else "1"
            results.append(code[:match.start(1)] + new + code[match.end(1):])
    return [result for result in results if result != code]


def digest(*parts):
    return int(hashlib.sha256(":".join(str(part) for part in parts).encode()).hexdigest(), 16)


# shuf reads its randomness from this file, so a draw repeats exactly
def random_source(group, path):
    with open(path, "wb") as handle:
        for counter in range(4096):
            handle.write(hashlib.sha256(f"{SEED}:{group}:{counter}".encode()).digest())


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle.read().split("\n"):
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: unparsed table line: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write("\n".join(TABLE_HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def draw(args):
    groups = {group[0]: group for group in GROUPS}
    names = [group[0] for group in GROUPS] if args.group == "all" else [args.group]
    for name in names:
        if name not in groups:
            sys.exit(f"mutants: unknown group {name}")
        draw_group(groups[name], args.table, args.rtl)


def draw_group(group, table, rtl):
    name, kind, files, share, test = group
    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    have = sum(1 for row in rows if row["group"] == name)
    if have >= share:
        print(f"mutants: {name} already has {have} of {share} rows")
        return

    candidates = {}
    for file in files:
        path = os.path.join(rtl, file)
        if not os.path.exists(path):
            sys.exit(f"mutants: {path} is missing")
        for number, line, in_reset in eligible_lines(path):
            candidates[f"rtl/{file}:{number}"] = (line, in_reset)

    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        random_source(name, source)
        result = subprocess.run(["shuf", f"--random-source={source}"],
                                input="\n".join(candidates) + "\n", capture_output=True,
                                text=True, check=True)
    order = [key for key in result.stdout.split("\n") if key]

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in order:
        if have >= share:
            break
        file, number = key.rsplit(":", 1)
        line, in_reset = candidates[key]
        code = code_part(line).rstrip()
        old = line.strip()
        if (file, old) in taken:
            continue
        choices = [(operator, site) for operator in OPERATORS
                   for site in sites(code, operator, in_reset)]
        if not choices:
            continue
        operator, new_code = choices[digest(SEED, name, key) % len(choices)]
        new = (new_code + line[len(code):]).strip()
        rows.append({"id": f"m{next_id:02d}", "group": name, "kind": kind, "file": file,
                     "line": number, "operator": operator, "test": test, "old": old, "new": new,
                     "result": "-", "disposition": "-"})
        taken.add((file, old))
        next_id += 1
        have += 1
    write_table(table, rows)
    print(f"mutants: {name} has {have} of {share} rows")


def apply(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    if args.id not in rows:
        sys.exit(f"mutants: no row {args.id}")
    row = rows[args.id]
    if os.path.exists(args.dest):
        shutil.rmtree(args.dest)
    relative = os.path.relpath(row["file"], "rtl")
    with open(os.path.join(args.rtl, relative)) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    # a line that moved is found again as the nearest line with the same text
    hits = sorted((abs(index + 1 - number), index) for index, line in enumerate(lines)
                  if line.strip() == row["old"])
    if not hits or (len(hits) > 1 and hits[0][0] == hits[1][0]):
        sys.exit(f"mutants: {args.id} line is gone from {row['file']}")
    index = hits[0][1]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    shutil.copytree(args.rtl, args.dest)
    with open(os.path.join(args.dest, relative), "w") as handle:
        handle.write("\n".join(lines))

    # file lists name their sources from the repository root, so a top-level build would
    # otherwise read the tree instead of the copy
    destination = os.path.abspath(args.dest)
    for name in os.listdir(args.dest):
        if not name.endswith(".f"):
            continue
        path = os.path.join(args.dest, name)
        with open(path) as handle:
            text = handle.read()
        with open(path, "w") as handle:
            handle.write(re.sub(r"^rtl/", destination + "/", text, flags=re.M))


def judge(args):
    os.makedirs(os.path.dirname(args.log) or ".", exist_ok=True)
    with open(args.log, "w") as log:
        try:
            status = subprocess.run(args.argv, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            status = None
    with open(args.log, errors="replace") as log:
        text = log.read()
    if status is None:
        verdict = "timeout"
    elif re.search(r"^TEST FAILED.*watchdog", text, re.M):
        verdict = "killed watchdog"
    elif re.search(r"^TEST FAILED", text, re.M):
        verdict = "killed check"
    elif re.search(r"Assertion failed|assertion.*failed", text, re.I):
        verdict = "killed assertion"
    elif status == 0 and re.search(r"^TEST PASSED", text, re.M):
        verdict = "survived"
    else:
        verdict = f"error exit {status}"
    with open(args.out, "w") as handle:
        handle.write(f"{args.name} {verdict}\n")
    return 0


def verdict_of(build, row):
    path = os.path.join(build, row["id"], "verdict")
    if os.path.exists(path):
        with open(path) as handle:
            fields = handle.read().split(None, 1)
        return fields[1].strip() if len(fields) == 2 else "unparsed verdict"
    if os.path.isdir(os.path.join(build, row["id"], "work", "rtl")):
        return "build error"
    if os.path.exists(os.path.join(build, row["id"], "apply.log")):
        return "line is gone"
    return "not run"


def baseline_of(path):
    passed = set()
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 2 and fields[0] == "PASS":
                    passed.add(fields[1])
    return passed


def summary(args):
    rows = read_table(args.table)
    if not rows:
        print("mutants: the table has no rows")
        return 1
    passed = baseline_of(args.baseline)
    killed = survived = waived = equivalent = broken = 0
    for row in rows:
        verdict = verdict_of(args.build, row)
        if row["test"] not in passed:
            verdict = "no verdict, the test fails without the mutant"
        disposition = row["disposition"]
        if verdict.startswith("killed"):
            killed += 1
        elif verdict == "survived" and disposition.startswith("waived"):
            waived += 1
        elif verdict == "survived" and disposition.startswith("equivalent"):
            equivalent += 1
        elif verdict == "survived":
            survived += 1
        else:
            broken += 1
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']} {row['group']:<13} {place:<30} {row['operator']:<17}"
              f" {row['test']:<18} {verdict}"
              + ("" if disposition == "-" else f" ({disposition.split(':')[0]})"))
    print(f"mutants: {killed} killed, {survived} survived, {waived} waived"
          + (f", {equivalent} equivalent" if equivalent else "")
          + (f", {broken} without a verdict" if broken else ""))
    waivers = sum(1 for row in rows if row["disposition"].startswith("waived"))
    if waivers > 2:
        print(f"mutants: {waivers} waivers, at most 2 are allowed")
        return 1
    return 1 if survived or broken else 0


# rows that were not run keep the result they had
def record(args):
    rows = read_table(args.table)
    passed = baseline_of(args.baseline)
    for row in rows:
        verdict = verdict_of(args.build, row)
        if verdict != "not run" and row["test"] not in passed:
            verdict = "no verdict, the test fails without the mutant"
        if verdict != "not run":
            row["result"] = verdict
    write_table(args.table, rows)
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("draw")
    command.add_argument("group")
    command.add_argument("--table", default="dv/mutants.tsv")
    command.add_argument("--rtl", default="rtl")

    command = commands.add_parser("apply")
    command.add_argument("id")
    command.add_argument("dest")
    command.add_argument("--table", default="dv/mutants.tsv")
    command.add_argument("--rtl", default="rtl")

    command = commands.add_parser("judge")
    command.add_argument("--out", required=True)
    command.add_argument("--timeout", type=int, default=900)
    command.add_argument("name")
    command.add_argument("log")
    command.add_argument("argv", nargs=argparse.REMAINDER)

    command = commands.add_parser("summary")
    command.add_argument("--table", default="dv/mutants.tsv")
    command.add_argument("--build", required=True)
    command.add_argument("--baseline", required=True)

    command = commands.add_parser("record")
    command.add_argument("--table", default="dv/mutants.tsv")
    command.add_argument("--build", required=True)
    command.add_argument("--baseline", required=True)

    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    elif args.command == "apply":
        apply(args)
    elif args.command == "judge":
        return judge(args)
    elif args.command == "summary":
        return summary(args)
    elif args.command == "record":
        return record(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
