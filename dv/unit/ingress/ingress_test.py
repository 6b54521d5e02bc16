"""Stimulus and check of the ingress unit test.

gen writes the beat schedule that tb_ff_ingress replays. check reads the testbench log
and compares every presented sample with the ingress function of ffmodel, using the beats
that the testbench saw written into the FIFO. The scale vectors drive a separate instance of
the scaling stage with chosen chain values, and are checked against the mantissa and clip
depth rules of ffmodel.
"""

import argparse
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))

from ffmodel import ingress as model  # noqa: E402

BLOCK = 256
FIRST_BLOCK = 0x1234_56
MAX_LEAD = 2 * 700
CLIP_DEPTHS = 8
CHAIN_MIN = -(1 << 17)
CHAIN_MAX = (1 << 17) - 1
MAX_EXP = 15

# highest beat rate per D in cycles per beat, and the time after the last beat of a burst
# within which every beat dropped after it arrives (interface specification, Sample stream)
READ_INTERVAL = (12, 6, 3, 3, 3, 3, 3)


def overload_cycles(dec):
    return 7 * READ_INTERVAL[dec] + 23


class Scenario:
    def __init__(self, name, dec, interval, blocks, seed, **options):
        self.name = name
        self.dec = dec
        self.interval = interval
        self.blocks = blocks
        self.seed = seed
        # the shift is given per SSB-rate sample, so the tone stays in band at every decimation
        self.nco_step = options.get("nco_step", 0x0D1B_71E5) >> dec
        self.floor = options.get("floor", 0)
        self.headroom = options.get("headroom", 1)
        self.levels = options.get("levels", (0.02, 0.05, 0.01, 0.08))
        self.run_from = options.get("run_from", 0)
        self.bursts = options.get("bursts", ())
        # the stream slows to half its rate after a burst unless it keeps the job's rate
        self.keep_rate = options.get("keep_rate", False)
        self.pause = options.get("pause")
        self.burst_pattern = options.get("burst_pattern", False)
        self.expect_drop = options.get("expect_drop", False)
        self.expect_saturation = options.get("expect_saturation", False)
        # clip depths that the compared search-rate samples must include
        self.expect_depths = options.get("expect_depths", ())
        self.expect_exp_change = options.get("expect_exp_change", blocks >= 2)


SCENARIOS = [
    Scenario("d6_15k", 6, 3, 1.25, 1),
    Scenario("d5_30k", 5, 3, 1.3, 2, nco_step=-0x0321_0FED),
    Scenario("d4_30k", 4, 6, 1.4, 3, levels=(0.3, 0.01, 0.2, 0.02)),
    Scenario("d3_120k", 3, 3, 2.2, 4, floor=3, levels=(0.02, 0.3, 0.01, 0.2)),
    Scenario("d2_240k", 2, 3, 3.2, 5, headroom=2),
    Scenario("d1_240k", 1, 6, 3.2, 6),
    Scenario("d0_240k", 0, 12, 3.3, 7),
    Scenario("d0_30k", 0, 96, 1.2, 8),
    Scenario("start_early", 2, 3, 3.0, 9, run_from=0),
    Scenario("start_late", 2, 3, 3.0, 9, run_from=700),
    Scenario("burst_of_8", 2, 3, 2.5, 10, burst_pattern=True),
    Scenario("drop_d2", 2, 3, 3.2, 11, bursts=((1500, 30),), expect_drop=True),
    Scenario("drop_d0", 0, 12, 3.3, 12, bursts=((500, 40),), expect_drop=True),
    Scenario("stop_restart", 1, 6, 5.0, 13, pause=(700, 300), expect_exp_change=False),
    # 40 beats back to back at the job's rate, and a burst of 8 after the recovery
    Scenario("overload_d1", 1, 6, 3.2, 15, bursts=((600, 40), (900, 8)), keep_rate=True,
             expect_drop=True),
    Scenario("overload_d2", 2, 3, 3.2, 16, bursts=((1200, 40), (1700, 8)), keep_rate=True,
             expect_drop=True),
    # the reader is faster than the stream
    Scenario("overload_d4", 4, 6, 3.2, 17, bursts=((3300, 40), (4500, 8)), keep_rate=True,
             expect_drop=True),
    Scenario("saturation", 2, 3, 3.2, 14, headroom=0, levels=(0.01, 0.9, 0.9, 0.05),
             expect_saturation=True),
    # pairs of quiet blocks, each pair followed by a block scaled for them and 5, 25 or 250
    # times as loud
    Scenario("clip_depths", 2, 3, 9.2, 19, headroom=0,
             levels=(0.004, 0.004, 0.02, 0.004, 0.004, 0.1, 0.004, 0.004, 1.0),
             expect_saturation=True, expect_depths=(1, 3, 6, 7)),
]


def samples_for(scenario, num_ant, beats):
    """Tones and noise with a level per SSB-rate block, the first level in the block before
    the first presented one."""
    rng = np.random.default_rng(scenario.seed)
    # the signal is a function of the absolute index, the same for every start time
    lead = 2 * scenario.run_from
    count = 2 * beats + MAX_LEAD - lead
    m = np.arange(count) + first_index(scenario) + lead - MAX_LEAD
    block = (m >> scenario.dec) // BLOCK - (FIRST_BLOCK - 1)
    level = np.array(scenario.levels)[block % len(scenario.levels)] * 32767
    out = np.zeros((num_ant, 2 * beats, 2), dtype=np.int64)
    for ant in range(num_ant):
        freq = rng.uniform(-0.2, 0.2) / (1 << scenario.dec)
        tone = np.exp(2j * np.pi * (freq * m + rng.uniform()))
        noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * 0.3
        wave = (level * (tone + noise))[MAX_LEAD - lead:]
        out[ant, :, 0] = np.clip(np.round(wave.real), -32768, 32767)
        out[ant, :, 1] = np.clip(np.round(wave.imag), -32768, 32767)
    return out


def first_index(scenario):
    """Input index of the first beat, so that the warm-up ends on a block boundary."""
    start = (FIRST_BLOCK * BLOCK << scenario.dec) - model.warmup_samples(scenario.dec)
    return start - 2 * scenario.run_from


def beat_count(scenario):
    samples = model.warmup_samples(scenario.dec) + int(scenario.blocks * (BLOCK << scenario.dec))
    return samples // 2 + scenario.run_from + 8


def schedule(scenario, beats):
    """(idle cycles before the beat, run) per beat."""
    plan = []
    burst_left = 0
    for beat in range(beats):
        idle = scenario.interval - 1
        run = beat >= scenario.run_from
        for start, length in scenario.bursts:
            if beat == start:
                burst_left = length
        if burst_left:
            idle = 0
            burst_left -= 1
        elif not scenario.keep_rate and any(start + length <= beat < start + 3 * length
                                            for start, length in scenario.bursts):
            idle = 2 * scenario.interval - 1
        if scenario.burst_pattern:
            idle = 0 if beat % 8 else 16 + 2
        if scenario.pause and scenario.pause[0] <= beat < scenario.pause[0] + scenario.pause[1]:
            run = False
        plan.append((idle, run))
    return plan


def pack(values, num_ant, beat):
    word = 0
    for ant in range(num_ant):
        for half in range(2):
            i, q = (int(v) & 0xFFFF for v in values[ant, 2 * beat + half])
            word |= (i | (q << 16)) << (64 * ant + 32 * half)
    return word


QUICK = ("d2_240k", "drop_d2", "overload_d2", "saturation", "clip_depths")


def plain(sample):
    """The sample with its mantissas as (I, Q) tuples of ints, one per antenna, and its other
    fields as ints."""
    return tuple([tuple(int(x) for x in pair) for pair in field]
                 if isinstance(field, (list, np.ndarray)) else int(field) for field in sample)


def same_sample(a, b):
    return plain(a) == plain(b)


def settings(scenario, num_ant, received, start):
    return (first_index(scenario), scenario.dec, scenario.nco_step, scenario.floor, scenario.headroom,
            num_ant, received, start)


def model_output(scenario, values, num_ant, received, start):
    want = model.ingress(values, *settings(scenario, num_ant, received, start))
    return dict(want, ssb=[plain(v) for v in want["ssb"]], search=[plain(v) for v in want["search"]])


def selected(quick):
    return [(n, s) for n, s in enumerate(SCENARIOS) if not quick or s.name in QUICK]


def scale_vectors(num_ant):
    """Chain values [ant, 2, n] and exponents [n]. One component of each vector lies on a
    boundary of the clamp, of a clip depth or of the rounding, the others are random."""
    rng = np.random.default_rng(20)
    edges = []
    for exp in range(MAX_EXP + 1):
        for width in range(9, 18):
            for rounded in ((1 << width) - 1, 1 << width, -(1 << width), -(1 << width) - 1):
                # the value itself and the two values either side of its rounding step
                for value in (rounded << exp, (rounded << exp) - (1 << exp >> 1),
                              (rounded << exp) - (1 << exp >> 1) - 1):
                    if CHAIN_MIN <= value <= CHAIN_MAX:
                        edges.append((value, exp))
        edges.extend(((CHAIN_MIN, exp), (CHAIN_MAX, exp), (0, exp), (-1, exp)))
    count = len(edges) + 200
    values = rng.integers(CHAIN_MIN, CHAIN_MAX + 1, size=(num_ant, 2, count))
    # most random components small, so that the boundary component decides the depth
    values[:, :, :len(edges)] >>= rng.integers(0, 18, size=(num_ant, 2, len(edges)))
    exps = rng.integers(0, MAX_EXP + 1, size=count)
    for number, (value, exp) in enumerate(edges):
        lane = number % (2 * num_ant)
        values[lane // 2, lane % 2, number] = value
        exps[number] = exp
    return values, exps


def generate(folder, num_ant, quick):
    stimuli = []
    for number, scenario in selected(quick):
        beats = beat_count(scenario)
        values = samples_for(scenario, num_ant, beats)
        plan = schedule(scenario, beats)
        stimuli.append((number, scenario, values, plan))
    os.makedirs(folder, exist_ok=True)
    chain, exps = scale_vectors(num_ant)
    np.savez(os.path.join(folder, "scale.npz"), values=chain, exps=exps)
    with open(os.path.join(folder, "stimulus.txt"), "w", encoding="ascii") as handle:
        for number in range(exps.size):
            parts = " ".join(f"{chain[ant, part, number]}" for ant in range(num_ant) for part in range(2))
            handle.write(f"K {number} {exps[number]} {parts}\n")
        for number, scenario, values, plan in stimuli:
            np.save(os.path.join(folder, f"{scenario.name}.npy"), values)
            handle.write(f"S {number} {scenario.dec} {scenario.nco_step & 0xFFFFFFFF:08x} "
                         f"{scenario.floor} {scenario.headroom}\n")
            base = first_index(scenario)
            for beat, (idle, run) in enumerate(plan):
                handle.write(f"B {idle} {int(run)} {base + 2 * beat:012x} "
                             f"{pack(values, num_ant, beat):032x}\n")
            # a short pause without a lost beat, then the end of the scenario
            handle.write("E\n")
        handle.write("X\n")
    return 0


def parse_log(path, num_ant):
    runs = {"delays": {}, "unparsed": [], "scale": []}
    current = None
    for number, line in enumerate(open(path, encoding="ascii"), start=1):
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        if tag in ("O", "Q", "K") and len(fields) != 4 + 2 * num_ant:
            runs["unparsed"].append(f"log line {number}: {line.strip()}")
            continue
        if tag == "G":
            runs["delays"][int(fields[1])] = (int(fields[2]), int(fields[3]))
        elif tag == "S":
            current = {"beats": {}, "ssb": [], "search": [], "saturated": 0, "drops": 0}
            runs[int(fields[1])] = current
        elif tag == "R":
            current["beats"][int(fields[1], 16)] = (int(fields[2]), int(fields[3]))
        elif tag == "O":
            values = [int(v) for v in fields[4:4 + 2 * num_ant]]
            mantissa = [tuple(values[2 * a:2 * a + 2]) for a in range(num_ant)]
            current["ssb"].append((int(fields[1], 16), int(fields[2]), bool(int(fields[3])), mantissa))
        elif tag == "Q":
            values = [int(v) for v in fields[4:4 + 2 * num_ant]]
            mantissa = [tuple(values[2 * a:2 * a + 2]) for a in range(num_ant)]
            current["search"].append((int(fields[1], 16), int(fields[2]), mantissa,
                                      int(fields[3])))
        elif tag == "K":
            values = [int(v) for v in fields[4:4 + 2 * num_ant]]
            mantissa = [tuple(values[2 * a:2 * a + 2]) for a in range(num_ant)]
            runs["scale"].append((int(fields[1]), int(fields[2]), int(fields[3]), mantissa))
        elif tag == "C":
            current["saturated"] += int(fields[1])
        elif tag == "D":
            current["drops"] += 1
    return runs


def overload_problems(scenario, run, base):
    """Drops of a stream that keeps the job's rate around its bursts: one unbroken run of
    beats from a beat of the first burst, ending within the overload time after that burst,
    and a clean whole block after it."""
    name = scenario.name
    dropped = sorted((index - base) // 2 for index, (taken, _) in run["beats"].items() if not taken)
    if not dropped:
        return [f"{name}: no beat dropped"]
    problems = []
    start, length = scenario.bursts[0]
    last = start + length - 1
    if dropped != list(range(dropped[0], dropped[-1] + 1)):
        problems.append(f"{name}: dropped beats {dropped[0]} to {dropped[-1]} are not one run "
                        f"({len(dropped)} drops)")
    if not start <= dropped[0] <= last:
        problems.append(f"{name}: first drop at beat {dropped[0]}, "
                        f"outside the burst {start} to {last}")
    late = (dropped[-1] - last) * scenario.interval
    if late >= overload_cycles(scenario.dec):
        problems.append(f"{name}: beat {dropped[-1]} dropped {late} cycles after the burst, "
                        f"limit {overload_cycles(scenario.dec)}")
    print(f"{name}: {len(dropped)} beats dropped, {max(0, dropped[-1] - last)} after the burst")
    blocks = {}
    for sample in run["ssb"]:
        blocks.setdefault(sample[0] >> 8, []).append(sample[2])
    whole = [b for b, flags in blocks.items() if len(flags) == BLOCK]
    recovered = (base + 2 * dropped[-1] + 2) >> scenario.dec
    if not whole or max(whole) << 8 <= recovered:
        problems.append(f"{name}: no whole block presented after the overload")
    elif any(blocks[max(whole)]):
        problems.append(f"{name}: bad sample in block {max(whole):x} after the overload")
    return problems


def compare(name, kind, got, want):
    if len(got) != len(want):
        return f"{name}: {len(got)} {kind} samples, expected {len(want)}"
    for a, b in zip(got, want):
        if not same_sample(a, b):
            return f"{name}: {kind} sample {a} differs from expected {b}"
    return None


def depth_counts(search):
    counts = [0] * CLIP_DEPTHS
    for sample in search:
        counts[sample[3]] += 1
    return counts


def scale_problems(folder, got):
    """Vector number, clip depth, saturated antennas and mantissas of every scale vector."""
    vectors = np.load(os.path.join(folder, "scale.npz"))
    values, exps = vectors["values"], vectors["exps"]
    mant, clamped = model.mantissa(values, exps[None, None, :])
    depth = model.clip_depth(values, exps[None, None, :]).max(axis=(0, 1))
    saturated = clamped.any(axis=1).sum(axis=0)
    want = [plain((number, depth[number], saturated[number], mant[:, :, number]))
            for number in range(exps.size)]
    problem = compare("scale", "vector", got, want)
    counts = [0] * CLIP_DEPTHS
    for sample in want:
        counts[sample[1]] += 1
    print(f"scale: {len(want)} vectors per clip depth 0 to 7: {' '.join(str(c) for c in counts)}")
    problems = [problem] if problem else []
    if 0 in counts:
        problems.append("scale: a clip depth without a vector")
    return problems


def check(folder, log, num_ant, quick):
    runs = parse_log(log, num_ant)
    failures = [f"unparsed {line}" for line in runs["unparsed"]]
    presented = {}
    compared_depths = [0] * CLIP_DEPTHS
    failures.extend(scale_problems(folder, runs["scale"]))
    for dec in range(7):
        want = (model.group_delay(dec), model.warmup_samples(dec))
        if runs["delays"].get(dec) != want:
            failures.append(f"package delays for D = {dec}: {runs['delays'].get(dec)}, expected {want}")
    for number, scenario in selected(quick):
        if number not in runs:
            failures.append(f"{scenario.name}: no log")
            continue
        run = runs[number]
        values = np.load(os.path.join(folder, f"{scenario.name}.npy"))
        base = first_index(scenario)
        beats = values.shape[1] // 2
        # a start is the first beat received after a cycle with run low
        received = []
        start = []
        previous_low = None
        for beat in range(beats):
            taken, low = run["beats"].get(base + 2 * beat, (0, None))
            received.append(bool(taken))
            start.append(bool(taken) and (previous_low is None or low > previous_low))
            if taken:
                previous_low = low
        want = model_output(scenario, values, num_ant, received, start)
        for kind in ("ssb", "search"):
            problem = compare(scenario.name, kind, run[kind], want[kind])
            if problem:
                failures.append(problem)
        if any(not 0 <= s[3] < CLIP_DEPTHS for s in run["search"]):
            failures.append(f"{scenario.name}: clip depth out of range")
            counts = [0] * CLIP_DEPTHS
        else:
            counts = depth_counts(run["search"])
        compared_depths = [a + b for a, b in zip(compared_depths, counts)]
        print(f"{scenario.name}: search-rate samples per clip depth 0 to 7: "
              f"{' '.join(str(c) for c in counts)}")
        missing = [d for d in scenario.expect_depths if counts[d] == 0]
        if missing:
            failures.append(f"{scenario.name}: no search-rate sample of clip depth "
                            f"{', '.join(str(d) for d in missing)}")
        if run["saturated"] != want["saturated"]:
            failures.append(f"{scenario.name}: {run['saturated']} saturations, expected {want['saturated']}")
        if len(want["ssb"]) < BLOCK:
            failures.append(f"{scenario.name}: fewer than one block presented")
        dropped = run["drops"] > 0
        if dropped != scenario.expect_drop:
            failures.append(f"{scenario.name}: drops {run['drops']}, expected {'some' if scenario.expect_drop else 'none'}")
        if scenario.expect_drop and not any(s[2] for s in run["ssb"]):
            failures.append(f"{scenario.name}: no bad sample after the drop")
        if not scenario.expect_drop and any(s[2] for s in run["ssb"]):
            failures.append(f"{scenario.name}: bad sample without a drop")
        if scenario.keep_rate:
            failures.extend(overload_problems(scenario, run, base))
        if scenario.expect_saturation and run["saturated"] == 0:
            failures.append(f"{scenario.name}: no saturation")
        if scenario.expect_saturation and sum(counts[1:]) == 0:
            failures.append(f"{scenario.name}: no clipped search-rate sample")
        exps = {s[1] for s in run["ssb"]}
        if len(exps) < 2 and scenario.expect_exp_change:
            failures.append(f"{scenario.name}: the exponent never changed")
        if scenario.floor and min(exps, default=scenario.floor) < scenario.floor:
            failures.append(f"{scenario.name}: exponent below the floor")
        presented[scenario.name] = {s[0]: s for s in run["ssb"]}

    # the output must not depend on when the ingress started
    if not quick:
        early, late = presented["start_early"], presented["start_late"]
        common = sorted(set(early) & set(late))
        if len(common) < BLOCK:
            failures.append("start time: fewer than one block in common")
        for n in common:
            if early[n] != late[n]:
                failures.append(f"start time: sample {n:x} differs between the two starts")
                break

    # the clip field must have been seen non-zero, or its comparison proves nothing
    if sum(compared_depths[1:]) == 0:
        failures.append("no search-rate sample with a non-zero clip depth was compared")

    for line in failures:
        print(line)
    if failures:
        print(f"TEST FAILED {len(failures)} mismatches, first: {failures[0]}")
        return 1
    total = sum(len(runs[n]["ssb"]) for n, _ in selected(quick))
    search_total = sum(compared_depths)
    print(f"checked {len(selected(quick))} scenarios, {total} SSB-rate samples, "
          f"{search_total} search-rate samples")
    print("search-rate samples per clip depth: "
          + ", ".join(f"{depth}: {count}" for depth, count in enumerate(compared_depths)))
    print("TEST PASSED")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("gen", "check"))
    parser.add_argument("folder")
    parser.add_argument("--antennas", type=int, default=2)
    parser.add_argument("--log")
    parser.add_argument("--quick", action="store_true", help="the short set run in Icarus")
    args = parser.parse_args(argv)
    if args.command == "gen":
        return generate(args.folder, args.antennas, args.quick)
    return check(args.folder, args.log, args.antennas, args.quick)


if __name__ == "__main__":
    sys.exit(main())
