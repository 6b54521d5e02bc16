import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# arms of a decision, as Verilator names them on line and branch points
DECISION_ARMS = {"if", "else", "elsif", "case"}

# unreachable and elaboration code must show no hit, verification code may run
EXCLUSION_KINDS = {"unreachable", "elaboration", "verification"}
NEVER_HIT = {"unreachable", "elaboration"}

# the cover statements of dv/coverage_points.sv behind each row of the test plan
PLAN_COVERS = {
    "every numerology tracked and reported, with two antennas": [
        "c_track_15k_rx2", "c_track_30k_rx2", "c_track_120k_rx2", "c_track_240k_rx2"],
    "offsets of +0.25, −0.25, +1.25 and −1.25 subcarriers": [
        "c_cfo_plus_quarter", "c_cfo_minus_quarter", "c_cfo_plus_five_quarters",
        "c_cfo_minus_five_quarters"],
    "SSB end in the first, middle and last quarter of a block": [
        "c_ssb_end_first_quarter", "c_ssb_end_middle_quarter", "c_ssb_end_last_quarter"],
    "four candidates queued": ["c_four_queued"],
    "a tracked entry that ends in a failure": ["c_tracked_failure"],
    "job ring wrap, empty and refilled; result ring full and drained": [
        "c_job_ring_wrap", "c_job_ring_refilled", "c_result_ring_full", "c_result_ring_drained"],
    "each malformed and each unsupported reason of the interface specification": [
        "c_malformed_job_type", "c_malformed_reserved", "c_malformed_scs", "c_malformed_dec_stages",
        "c_malformed_lmax", "c_malformed_period", "c_malformed_num_periods", "c_malformed_no_cells",
        "c_malformed_too_many_cells", "c_malformed_raster_count", "c_malformed_ssb_index",
        "c_malformed_window_length", "c_unsupported_tracking", "c_unsupported_fr2"],
    "backpressure on AW, W, AR, B and R; SLVERR and DECERR on reads and writes": [
        "c_aw_stall", "c_w_stall", "c_ar_stall", "c_b_withheld", "c_r_withheld", "c_r_slverr",
        "c_r_decerr", "c_b_slverr", "c_b_decerr"],
    "a stream burst of 8 beats, and one of 64": ["c_stream_burst_8", "c_stream_burst_64"],
    "abort in flight and with no job; ENABLE cleared with a prefetched job": [
        "c_abort_in_flight", "c_abort_no_job", "c_enable_clear_prefetched"],
    "hard reset with a job active and one prefetched, access in the first cycle after it": [
        "c_reset_busy", "c_access_after_reset"],
    "each of the ten interrupt causes": [
        "c_irq_job_done", "c_irq_cell", "c_irq_result_full", "c_irq_job_empty", "c_irq_beat_drop",
        "c_irq_overrun", "c_irq_bus_error", "c_irq_fatal", "c_irq_saturation", "c_irq_job_rejected"],
}


class ReportError(Exception):
    pass


# a point stands for the lines of its span and for its own line, which holds the condition of an arm
def parse_lines(spec, default):
    lines = [default]
    for part in filter(None, spec.split(",")):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.extend(range(int(first), int(last) + 1))
        else:
            lines.append(int(part))
    return lines


def read_data(path):
    points = defaultdict(int)
    text = Path(path).read_text(encoding="utf-8", errors="strict")
    rows = text.splitlines()
    if not rows or not rows[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a Verilator coverage file")
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, row in enumerate(rows[1:], start=2):
        match = pattern.match(row)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {row[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            if "\x02" not in item:
                raise ReportError(f"{path}:{number}: unparsed field {item!r}")
            key, value = item.split("\x02", 1)
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: point without {key!r}")
        point = (fields["f"], int(fields["l"]), int(fields.get("n", "0")), fields["t"],
                 fields.get("o", ""), fields.get("S", ""))
        points[point] += int(match.group(2))
    return points


def read_exclusions(path):
    exclusions = []
    pattern = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S+)\s+(\S.*)$")
    for number, row in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), start=1):
        if not row.strip() or row.lstrip().startswith("#"):
            continue
        match = pattern.match(row.strip())
        if not match:
            raise ReportError(f"{path}:{number}: expected FILE:FIRST[-LAST] KIND REASON")
        kind = match.group(4)
        if kind not in EXCLUSION_KINDS:
            raise ReportError(f"{path}:{number}: kind {kind!r} is not one of "
                              f"{', '.join(sorted(EXCLUSION_KINDS))}")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        if last < first:
            raise ReportError(f"{path}:{number}: range ends before it starts")
        exclusions.append({"file": match.group(1), "first": first, "last": last, "kind": kind,
                           "reason": match.group(5), "where": f"{path}:{number}"})
    return exclusions


def read_plan(path):
    text = Path(path).read_text(encoding="utf-8").splitlines()
    try:
        start = text.index("Cover points")
    except ValueError as error:
        raise ReportError(f"{path}: no section 'Cover points'") from error
    rows = []
    in_table = False
    cells = []
    for row in text[start + 2:]:
        if row and not row.startswith(" ") and not row.startswith("."):
            break
        stripped = row.strip()
        if stripped.startswith(".. list-table::"):
            in_table = True
            continue
        if not in_table or not stripped or stripped.startswith(":"):
            continue
        if stripped.startswith("* - "):
            cells = [stripped[4:]]
            rows.append(cells)
        elif stripped.startswith("- "):
            cells.append(stripped[2:])
        else:
            cells[-1] += " " + stripped
    if len(rows) < 2:
        raise ReportError(f"{path}: the cover point table has no rows")
    return [cells[0] for cells in rows[1:]]


def read_filelist(path, root):
    files = []
    for row in Path(path).read_text(encoding="utf-8").splitlines():
        row = row.strip()
        if not row or row.startswith("+") or row.startswith("-") or row.startswith("//"):
            continue
        if row.startswith("rtl/macros/"):
            continue
        files.append(row)
    for name in files:
        if not (root / name).is_file():
            raise ReportError(f"{path}: {name} does not exist")
    return files


def check_tests(results, data_dir, expected):
    status = {}
    if not Path(results).is_file():
        raise ReportError(f"{results}: no test results")
    for row in Path(results).read_text(encoding="utf-8").splitlines():
        parts = row.split()
        if len(parts) >= 2:
            status[parts[1]] = parts[0]
    problems = []
    known = []
    for name in expected:
        verdict = status.get(name, "not run")
        data = Path(data_dir) / f"{name}.dat"
        if verdict == "XFAIL":
            known.append(name)
        elif verdict not in ("PASS", "XPASS"):
            problems.append(f"{name}: {verdict}")
        elif not data.is_file() or data.stat().st_size == 0:
            problems.append(f"{name}: passed but wrote no coverage data")
    return problems, known


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--test-data", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--lowest", type=int, default=8)
    args = parser.parse_args()

    root = Path.cwd()
    failures = []
    try:
        expected = args.tests.split()
        if not expected:
            raise ReportError("no tests were named")
        problems, known = check_tests(args.results, args.test_data, expected)
        files = read_filelist(args.filelist, root)
        exclusions = read_exclusions(args.exclusions)
        plan = read_plan(args.plan)
        points = read_data(args.data)
    except (ReportError, OSError, ValueError, UnicodeDecodeError) as error:
        print(f"coverage: FAIL, {error}")
        return 1

    print("Tests")
    print(f"  {len(expected) - len(problems) - len(known)} of {len(expected)} tests passed with coverage data")
    for problem in problems:
        print(f"  {problem}")
    # a listed known failure does not fail the target, and its data is not merged
    for name in known:
        print(f"  {name}: known failure, not counted")
    failures.extend(f"test {problem}" for problem in problems)

    # per-file lines and branch arms, summed over instances and builds
    line_counts = defaultdict(lambda: defaultdict(int))
    branch_counts = defaultdict(dict)
    branch_spans = {}
    line_spans = defaultdict(list)
    covers = defaultdict(int)
    for (name, line, column, kind, comment, spec), count in points.items():
        if kind == "user":
            if name == args.points:
                covers[comment] += count
            continue
        if not name.startswith("rtl/") or name.startswith("rtl/macros/"):
            continue
        if kind not in ("line", "branch"):
            continue
        span = parse_lines(spec, line)
        for number in span:
            line_counts[name][number] = max(line_counts[name][number], count)
            line_spans[(name, number)].append(span)
        if kind == "branch" or comment in DECISION_ARMS:
            key = (line, column, comment)
            branch_counts[name][key] = branch_counts[name].get(key, 0) + count
            branch_spans[(name, key)] = parse_lines(spec, line)

    for name in list(line_counts) + list(branch_counts):
        if name not in files:
            failures.append(f"{name} has coverage points but is not in {args.filelist}")

    # exclusions
    excluded_lines = defaultdict(set)
    excluded_branches = defaultdict(set)
    print()
    print("Exclusions")
    if not exclusions:
        print("  none")
    for entry in exclusions:
        name = entry["file"]
        span = range(entry["first"], entry["last"] + 1)
        lines = {n for n in span if n in line_counts.get(name, {})}
        arms = {k for k in branch_counts.get(name, {}) if k[0] in span}
        label = f"{name}:{entry['first']}" + (f"-{entry['last']}" if entry["last"] != entry["first"] else "")
        print(f"  {label} ({entry['kind']}) {entry['reason']}")
        if name not in files:
            failures.append(f"exclusion {entry['where']}: {name} is not an RTL file of the build")
            continue
        if not lines and not arms:
            failures.append(f"exclusion {entry['where']}: no coverage point in {label}")
            continue
        hit = sorted(n for n in lines if line_counts[name][n] > 0)
        if entry["kind"] in NEVER_HIT and hit:
            failures.append(f"exclusion {entry['where']}: {label} is marked {entry['kind']} but "
                            f"lines {ranges(hit)} were hit")
        excluded_lines[name] |= lines
        excluded_branches[name] |= arms

    # figures
    rows = []
    uncovered = {}
    for name in files:
        lines = {n: c for n, c in line_counts.get(name, {}).items() if n not in excluded_lines[name]}
        arms = {k: c for k, c in branch_counts.get(name, {}).items() if k not in excluded_branches[name]}
        rows.append((name, sum(1 for c in lines.values() if c), len(lines),
                     sum(1 for c in arms.values() if c), len(arms)))
        missed = {n for n, c in lines.items() if c == 0}
        missed_arms = sorted(k for k, c in arms.items() if c == 0)
        if missed or missed_arms:
            uncovered[name] = (missed, missed_arms)

    print()
    print("Line and branch coverage by file")
    width = max(len(name) for name in files)
    print(f"  {'file':<{width}}  {'lines':>11} {'':>7}  {'branches':>11} {'':>7}")
    for name, line_hit, line_total, arm_hit, arm_total in rows:
        if line_total == 0 and arm_total == 0 and not excluded_lines[name]:
            # packages and modules of wires and instances carry no point, procedural code must
            source = (root / name).read_text(encoding="utf-8")
            if re.search(r"^\s*module\b", source, re.M) and re.search(r"\b(always\w*|function)\b", source):
                print(f"  {name:<{width}}  NOT MEASURED")
                failures.append(f"{name} has procedural code but no coverage point, so no build or test "
                                f"of the run instantiates it")
            else:
                print(f"  {name:<{width}}  no coverage points")
            continue
        print(f"  {name:<{width}}  {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):6.1f}%"
              f"  {arm_hit:>5}/{arm_total:<5} {percent(arm_hit, arm_total):6.1f}%")
    line_hit = sum(r[1] for r in rows)
    line_total = sum(r[2] for r in rows)
    arm_hit = sum(r[3] for r in rows)
    arm_total = sum(r[4] for r in rows)
    line_percent = percent(line_hit, line_total)
    arm_percent = percent(arm_hit, arm_total)
    print(f"  {'total':<{width}}  {line_hit:>5}/{line_total:<5} {line_percent:6.1f}%"
          f"  {arm_hit:>5}/{arm_total:<5} {arm_percent:6.1f}%")
    if line_total == 0 or arm_total == 0:
        failures.append("no RTL line or branch points in the coverage data")

    print()
    print("Lowest files by line coverage")
    measured = [r for r in rows if r[2]]
    for name, l_hit, l_total, a_hit, a_total in sorted(
            measured, key=lambda r: (percent(r[1], r[2]), percent(r[3], r[4])))[:args.lowest]:
        print(f"  {name:<{width}}  lines {percent(l_hit, l_total):5.1f}%  "
              f"branches {percent(a_hit, a_total):5.1f}%  ({l_total - l_hit} lines missed)")

    # Verilator 5.052 loses the count of an arm that ends in a return, so such misses are
    # listed apart and need the counts around them to be judged
    return_lines = 0
    return_arms = 0
    with open(args.uncovered, "w", encoding="utf-8") as out:
        for name, (missed, missed_arms) in uncovered.items():
            source = (root / name).read_text(encoding="utf-8").splitlines()

            def returns(numbers):
                return any(re.search(r"\breturn\b", source[n - 1]) for n in numbers if n <= len(source))

            plain = {n for n in missed if not any(returns(s) for s in line_spans[(name, n)])}
            out.write(f"{name}\n")
            if plain:
                out.write(f"  lines {ranges(plain)}\n")
            if missed - plain:
                out.write(f"  lines {ranges(missed - plain)} (return)\n")
            return_lines += len(missed - plain)
            for key in missed_arms:
                line, column, comment = key
                tag = ""
                if returns(branch_spans[(name, key)]):
                    tag = " (return)"
                    return_arms += 1
                out.write(f"  branch {line}:{column} {comment}{tag}\n")
    print(f"  {return_lines} of the missed lines and {return_arms} of the missed branch arms belong to")
    print("  arms that end in a return, whose count Verilator 5.052 loses, so they may have run")
    print(f"  uncovered lines and branch arms of every file are in {args.uncovered}")

    if line_percent < LINE_TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below the target of {LINE_TARGET:.0f}%")
    if arm_percent < BRANCH_TARGET:
        failures.append(f"branch coverage {arm_percent:.1f}% is below the target of {BRANCH_TARGET:.0f}%")

    # cover points of the test plan
    print()
    print("Cover points")
    mapped = set()
    for row in plan:
        names = PLAN_COVERS.get(row)
        if names is None:
            print(f"  NOT MAPPED  {row}")
            failures.append(f"cover point '{row}' has no cover statement")
            continue
        mapped.update(names)
        missing = [n for n in names if n not in covers]
        unhit = [n for n in names if n in covers and covers[n] == 0]
        verdict = "hit" if not missing and not unhit else "NOT HIT"
        print(f"  {verdict:<10}  {row}")
        for name in names:
            count = covers.get(name)
            shown = "absent from the data" if count is None else f"{count}"
            print(f"      {name:<28} {shown}")
        if missing:
            failures.append(f"cover point '{row}': {', '.join(missing)} not in the coverage data")
        if unhit:
            failures.append(f"cover point '{row}': {', '.join(unhit)} not hit")
    for row in PLAN_COVERS:
        if row not in plan:
            failures.append(f"cover point '{row}' is no longer in the test plan")
    for name in sorted(set(covers) - mapped):
        failures.append(f"cover statement {name} belongs to no cover point of the test plan")

    print()
    if failures:
        print(f"coverage: FAIL, lines {line_percent:.1f}%, branches {arm_percent:.1f}%")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print(f"coverage: PASS, lines {line_percent:.1f}%, branches {arm_percent:.1f}%, "
          f"every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
