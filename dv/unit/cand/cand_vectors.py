#!/usr/bin/env python3
"""Candidate manager test cases with the dispatches expected by the reference model.

usage: cand_vectors.py OUT full|short
"""

import copy
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))

from ffmodel import cand as cm  # noqa: E402
from ffmodel import pss  # noqa: E402

MASK32 = (1 << 32) - 1
NOISE = float(1 << 22)
SYMBOL = 274
LAGS = 128

DEFAULT = {"cfar": 0x0C00, "dispatch": 0x1000, "dominance": 10, "merge": 15,
           "period": 19200, "budget": 2, "wanted": 0, "slots": 8, "gaps": 0}


class Recorder(cm.CandModel):
    """the reference model, keeping the list before and after every peak update"""

    def __init__(self, *args):
        self.updates = []
        super().__init__(*args)

    def _update(self, block, peak, peak_level):
        entries = self.lists[peak.nid2]
        before = {e.id: copy.copy(e) for e in entries}
        super()._update(block, peak, peak_level)
        self.updates.append({
            "nid2": peak.nid2, "hyp": peak.hyp,
            "occurrence": (2 * (block["index"] + peak.lag) - cm.SEARCH_DELAY) & MASK32,
            "metric": self.metric_of(peak_level, peak.floor_level),
            "before": before, "after": {e.id: copy.copy(e) for e in entries},
            "order": [e.id for e in entries]})


class Cell:
    def __init__(self, nid2, position, power, hyp=2, sidelobes=0.0, leakage=0.0, data=0.0):
        self.nid2 = nid2
        self.position = position
        self.power = power
        self.hyp = hyp
        self.sidelobes = sidelobes
        self.leakage = leakage
        self.data = data


class Case:
    def __init__(self, name, rng, **cfg):
        self.name = name
        self.rng = rng
        self.cfg = dict(DEFAULT)
        self.cfg.update(cfg)
        c = self.cfg
        self.model = Recorder(c["cfar"], c["dispatch"], c["dominance"], c["merge"],
                              c["period"], c["budget"], c["wanted"])
        self.slots = c["slots"]
        self.lines = []
        self.answered = set()
        self.taken_at = {}
        self.taken_late = {}
        self.last_block = 0
        self.blocks_sent = 0
        self.checks = 0
        # clip depth of every search-rate sample of a block, and a last change to its lag powers
        self.clipping = lambda block: np.zeros(LAGS, dtype=np.int64)
        self.edit = None
        self.sent = {}
        self.losses = {}
        self.floors = {}
        # models of other rules fed the same blocks and taking every request, for the purpose
        # checks only
        self.others = []

    # stimulus
    def block_powers(self, index, cells, exp_floor):
        """true lag powers [3][128] and hypotheses for the block at search index, before the wrap"""
        value = self.rng.exponential(NOISE, size=(3, LAGS))
        hyp = self.rng.integers(0, 5, size=(3, LAGS))
        lag_index = index + np.arange(LAGS)
        for cell in cells:
            s = (cell.position + 27) // 2
            for n in range(3):
                gain = 1.0 if n == cell.nid2 else cell.leakage
                if gain == 0.0:
                    continue
                shape = {0: 1.0, 1: 0.25, -1: 0.25, 2: 0.06, -2: 0.06}
                for off, g in shape.items():
                    hit = lag_index == s + off
                    if hit.any():
                        value[n][hit] += cell.power * NOISE * gain * g
                        if n == cell.nid2:
                            hyp[n][hit] = cell.hyp
                if cell.sidelobes and n == cell.nid2:
                    rng = np.random.default_rng(cell.position)
                    for off in rng.choice(np.arange(5, 64), 12, replace=False):
                        for sign in (1, -1):
                            hit = lag_index == s + sign * off
                            value[n][hit] += cell.power * NOISE * cell.sidelobes
                if cell.data:
                    span = (lag_index > s + 70) & (lag_index < s + 2 * SYMBOL)
                    count = int(span.sum())
                    if count:
                        value[n][span] += self.rng.exponential(cell.power * NOISE * cell.data,
                                                               size=count)
        regions = []
        for n in range(3):
            top = float(value[n].max())
            e = exp_floor
            while top / (4.0 ** e) >= 2.0 ** 31:
                e += 1
            p = np.floor(value[n] / (4.0 ** e)).astype(np.int64)
            p = np.clip(p, 0, MASK32)
            regions.append((e, [int(x) for x in p], [int(h) for h in hyp[n]]))
        return regions

    def window_clips(self, block):
        """clip depths of the samples in the windows of a block's lags, which reach into the next block"""
        return np.concatenate((self.clipping(block), self.clipping(block + 1)))

    def send_block(self, block, cells, run=True):
        regions = self.block_powers(block * 128, cells, int(self.rng.integers(0, 3)))
        losses = pss.lag_clip_loss(self.window_clips(block))
        if self.edit is not None:
            self.edit(block, regions, losses)
        self.sent[block] = regions
        self.losses[block] = losses
        index = (block * 128) & MASK32
        self.lines.append("block %x" % index)
        for n in range(3):
            e, power, hyp = regions[n]
            for g in range(16):
                self.lines.append("%d %s %s %s" % (e, " ".join("%x" % x for x in power[8 * g:8 * g + 8]),
                                                   " ".join(str(x) for x in hyp[8 * g:8 * g + 8]),
                                                   " ".join(str(x) for x in losses[8 * g:8 * g + 8])))
        self.model.block(index, regions, run, clip_loss=losses)
        self.floors[block] = [(f.value, f.exp, f.valid) for f in self.model.floor]
        for other in self.others:
            other.block(index, regions, run, clip_loss=losses)
            other.take(cm.QUEUE_DEPTH)
        self.blocks_sent += 1
        self.take(False)

    def take(self, late):
        before = len(self.model.dispatched)
        self.model.take(self.slots)
        for k in range(before, len(self.model.dispatched)):
            self.taken_late[k] = late
            self.taken_at[k] = self.position

    def level_of(self, cell):
        """level of the lag at a cell's peak, as sent"""
        lag = (cell.position + 27) // 2
        exp, power, _ = self.sent[lag // LAGS][cell.nid2]
        return cm.level(power[lag % LAGS], exp)

    def raise_of(self, cell):
        """raise of the lag at a cell's peak, as sent"""
        lag = (cell.position + 27) // 2
        return cm.clip_raise(int(self.losses[lag // LAGS][lag % LAGS]))

    @property
    def position(self):
        return 256 * self.last_block

    def burst(self, k, cells, before=4, length=14, run=True, after_block=None):
        """stream the blocks around burst k of the given cells"""
        period = self.cfg["period"]
        first = min(c.position for c in cells) if cells else 0
        start = (first + k * period) // 256 - before
        shifted = [Cell(c.nid2, c.position + k * period, c.power, c.hyp, c.sidelobes,
                        c.leakage, c.data) for c in cells]
        self.settle()
        for b in range(start, start + length):
            self.last_block = b
            self.send_block(b, shifted, run)
            if after_block is not None:
                after_block()

    def noise_blocks(self, start, count):
        self.settle()
        for b in range(start, start + count):
            self.send_block(b, [])

    def stop(self):
        self.lines.append("run 0")
        self.model.stop()
        for other in self.others:
            other.stop()
            other.take(cm.QUEUE_DEPTH)
        self.take(False)
        self.settle()

    def run(self):
        self.lines.append("run 1")

    def settle(self):
        self.lines.append("settle")
        self.take(True)

    def clear(self):
        self.settle()
        self.lines.append("clear")
        self.model.clear()

    def start(self):
        self.settle()
        self.lines.append("start")
        self.model.start()

    def outcome(self, k, created=1, code=cm.END_REPORTED, nid1=0, second_valid=0,
                second_nid1=0, second_dominant=0):
        d = self.model.dispatched[k]
        self.lines.append("outcome %d %d %d %d %d %d %d" % (d["tag"], created, code, nid1,
                                                         second_valid, second_nid1,
                                                         second_dominant))
        self.model.outcome(d["tag"], created, code, nid1, second_valid, second_nid1,
                           second_dominant)

    def open_dispatches(self):
        return [k for k in range(len(self.model.dispatched)) if k not in self.answered]

    def answer(self, rule):
        """answer the open dispatches for which rule(k, dispatch) gives an outcome"""
        self.settle()
        given = 0
        for k in self.open_dispatches():
            args = rule(k, self.model.dispatched[k])
            if args is not None:
                self.answered.add(k)
                self.outcome(k, **args)
                given += 1
        return given

    def answer_all(self, rule):
        while True:
            self.settle()
            if not self.open_dispatches():
                break
            if self.answer(rule) == 0:
                raise SystemExit("vector check failed: a dispatch is never answered")

    def check(self):
        self.settle()
        self.lines.append("check %d %d %d" % (self.model.retired_count, int(self.model.done),
                                              len(self.model.dispatched)))
        self.checks += 1

    def finish(self):
        """the job ends: every candidate still in flight is aborted"""
        self.answer_all(lambda k, d: {"code": cm.END_ABORTED})
        self.check()

    def budget(self, limit):
        self.lines.append("budget %d" % limit)

    def reset(self, restart=True):
        """reset in the middle of a block, then a fresh model"""
        self.lines.append("reset %d" % int(restart))
        c = self.cfg
        dispatched = self.model.dispatched
        self.model = Recorder(c["cfar"], c["dispatch"], c["dominance"], c["merge"],
                              c["period"], c["budget"], c["wanted"])
        self.model.dispatched = dispatched
        self.answered = set(range(len(dispatched)))

    def text(self):
        c = self.cfg
        out = ["case %s %d %d %d %d %d %d %d %d %d %d" % (
            self.name, c["cfar"], c["dispatch"], c["dominance"], c["merge"], c["period"],
            c["budget"], c["wanted"], c["slots"], c["gaps"], len(self.model.dispatched))]
        for d in self.model.dispatched:
            out.append("d %d %d %x %x %d %d %d %d" % (
                d["tag"], d["nid2"], d["coarse_timing"], d["coarse_cfo"], d["metric"], d["retry"],
                d["exclude_valid"], d["exclude_nid1"]))
        out.extend(self.lines)
        out.append("end")
        return "\n".join(out) + "\n"


def require(condition, message):
    if not condition:
        raise SystemExit("vector check failed: " + message)


def reported(k, d):
    return {}


def tags_of(case, nid2=None):
    return [d["tag"] for d in case.model.dispatched if nid2 is None or d["nid2"] == nid2]


# directed cases

def case_two_cells(rng):
    case = Case("two_cells", rng)
    case.run()
    close = [Cell(1, 2001, 40.0), Cell(1, 2007, 20.0)]
    apart = [Cell(2, 4001, 40.0), Cell(2, 4041, 20.0)]
    cells = close + apart
    case.burst(0, cells)
    # the second N_ID2 2 cell is armed in the last lags of the burst's last block but one,
    # so it is requested at the flush
    case.stop()
    case.run()
    first = len(case.model.dispatched)
    require(len(tags_of(case, 1)) == 1, "two close cells must form one entry")
    require(len(tags_of(case, 2)) == 2, "two cells 40 samples apart must form two entries")

    def second(k, d):
        if d["nid2"] == 1 and not d["retry"]:
            return {"nid1": 100, "second_valid": 1, "second_nid1": 200, "second_dominant": 1}
        return {"nid1": 7}
    case.answer_all(second)
    case.check()
    case.burst(1, cells)
    case.answer_all(lambda k, d: {"nid1": 200})
    retry = [d for d in case.model.dispatched[first:] if d["nid2"] == 1]
    require(len(retry) == 1 and retry[0]["retry"] == 1 and retry[0]["exclude_valid"] == 1 and
            retry[0]["exclude_nid1"] == 100, "the second N_ID1 is retried once with exclusion")
    case.burst(2, cells)
    require(len(case.model.dispatched) == first + 1, "confirmed entries absorb later peaks")
    case.stop()
    case.check()
    return case


def case_dominance(rng):
    case = Case("dominance", rng)
    case.run()
    strong = Cell(0, 3001, 30000.0)
    inside = Cell(2, 3001 + 2 * SYMBOL, 30.0)
    outside = Cell(2, 3001 + 8 * SYMBOL, 30.0)
    before = Cell(1, 3001 - SYMBOL // 2, 30.0)
    cells = [strong, inside, outside, before]
    case.burst(0, cells, before=6, length=20)
    case.stop()
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(strong.position in timings, "the strong cell is dispatched")
    require(outside.position in timings, "a weak cell outside the span is dispatched")
    require(inside.position not in timings, "a weak cell inside the span is masked")
    require(before.position not in timings, "a weak cell half a symbol before is masked")
    case.answer_all(reported)
    case.check()
    return case


def case_sidelobes(rng):
    case = Case("sidelobes", rng)
    case.run()
    cell = Cell(1, 5001, 10000.0, hyp=3, sidelobes=1 / 16, leakage=1 / 16, data=1 / 100)
    case.burst(0, [cell], before=6, length=16)
    require(len(case.model.dispatched) == 1, "only the strong cell is dispatched")
    d = case.model.dispatched[0]
    require(d["coarse_timing"] == cell.position and d["nid2"] == 1, "strong cell timing")
    require(d["coarse_cfo"] == 2048, "coarse CFO of hypothesis 3")
    case.answer_all(reported)
    case.burst(1, [cell], before=6, length=16)
    require(len(case.model.dispatched) == 1, "the confirmed cell is not dispatched again")
    case.stop()
    case.check()
    return case


def case_slots(rng):
    case = Case("slots", rng, slots=2, dominance=60)
    case.run()
    cells = [Cell(i % 3, 1001 + 700 * i, 40.0 + 5 * i) for i in range(6)]
    reported_tags = set()
    hold_blocks = 10
    ring_blocks = 8

    # a candidate holds its slot for ten blocks, and a window older than eight
    # blocks when the dispatch is taken is answered stale at once
    def ring(k, d):
        if cm.signed32(case.taken_at[k] - d["coarse_timing"]) > 256 * ring_blocks:
            return {"created": 0}
        if case.position - case.taken_at[k] >= 256 * hold_blocks:
            reported_tags.add(d["tag"])
            return {}
        return None

    def after_block():
        case.answer(ring)
    for k in range(5):
        case.burst(k, cells, length=30, after_block=after_block)
        case.answer_all(lambda j, d: {"created": 0})
    case.stop()
    case.check()
    require(len(reported_tags) == 6, "every cell above the threshold is reported (%d)" %
            len(reported_tags))
    tags = [d["tag"] for d in case.model.dispatched]
    require(any(tags.count(t) > 1 for t in tags), "entries are dispatched again after a stale window")
    return case


def case_r4(rng):
    case = Case("r4", rng, slots=16, dominance=60)
    case.run()
    cells = []
    for i in range(16):
        block = 10 + i // 2
        lag = 40 if i % 2 == 0 else 100
        cells.append(Cell(0, 2 * (block * 128 + lag) - 27, 200.0 - 10 * i))
    case.burst(0, cells, before=3, length=14)
    require(len(case.model.dispatched) == 16, "16 entries dispatched")
    weakest = min(range(16), key=lambda k: (case.model.dispatched[k]["metric"], -k))
    held = case.model.dispatched[weakest]["tag"]
    case.settle()
    for k in range(16):
        if k != weakest:
            case.answered.add(k)
            case.outcome(k)
    newcomer = Cell(0, 2 * (9 * 128 + 70) - 27, 150.0)
    case.burst(1, cells + [newcomer], before=3, length=14)
    n, ent = case.model.find(held)
    require(ent.state == cm.BUSY, "the entry in flight is kept")
    new = case.model.dispatched[16:]
    require(any(d["coarse_timing"] == newcomer.position + case.cfg["period"] for d in new),
            "the stronger newcomer is listed and dispatched")
    require(all(d["tag"] != held for d in new), "the tag in flight is not reused")
    require(case.model.retired == 0, "the confirmed entry replaced by the newcomer is not counted as retired")
    case.settle()
    case.answered.add(weakest)
    case.outcome(weakest)
    n, ent = case.model.find(held)
    require(ent.state == cm.CONFIRMED, "the outcome returns to the entry in flight")
    case.answered.update(range(16))
    case.answer_all(reported)
    case.stop()
    case.check()
    return case


def case_stale(rng):
    case = Case("stale", rng)
    case.run()
    cells = [Cell(0, 6001, 40.0)]
    case.burst(0, cells)
    case.answer_all(lambda k, d: {"created": 0})
    case.burst(1, cells)
    require(len(case.model.dispatched) == 2, "a stale entry is dispatched on its next peak")
    case.answer_all(reported)
    case.burst(2, cells)
    require(len(case.model.dispatched) == 2, "then confirmed")
    case.stop()
    case.check()
    return case


def case_retries(rng):
    case = Case("retries", rng, budget=2, dominance=60)
    case.run()
    a = Cell(0, 3001, 40.0)
    b = Cell(1, 4201, 40.0)
    c = Cell(2, 5001, 40.0)
    plan = {a.position: [cm.END_IDENTITY, cm.END_DMRS, cm.END_IDENTITY],
            b.position: [cm.END_IDENTITY],
            c.position: [cm.END_IDENTITY, cm.END_FREQ, cm.END_REPORTED]}
    step = {}
    period = case.cfg["period"]

    def rule(k, d):
        for base, codes in plan.items():
            if (d["coarse_timing"] - base) % period == 0:
                i = step.get(base, 0)
                step[base] = i + 1
                return {"code": codes[i] if i < len(codes) else cm.END_REPORTED}
        raise SystemExit("vector check failed: unknown dispatch timing")
    schedule = [([a, c], 14), ([a, c], 14), ([a, b, c], 14), ([a, c], 8)]
    for k, (cells, length) in enumerate(schedule):
        case.burst(k, cells, before=5, length=length)
        case.answer_all(rule)
        case.check()
    retries = [d for d in case.model.dispatched if d["retry"]]
    require(len(retries) == 3, "three retries dispatched (%d)" % len(retries))
    require(all(any((d["coarse_timing"] - x.position) % period == 0 for x in (a, c))
                for d in retries), "retries keep the timing of their entry")
    n, ent = case.model.find(case.model.dispatched[0]["tag"])
    require(ent.state == cm.RETIRED, "an entry that spends its budget is retired")
    case.stop()
    case.check()
    require(case.model.retired_count == 2, "one retired and one pending (%d)" %
            case.model.retired_count)
    case.clear()
    case.check()
    require(case.model.retired_count == 2, "pending retries count as retired at a clear")
    case.start()
    case.check()
    require(case.model.retired_count == 0, "a new job starts from zero")
    return case


def case_wrap(rng, name, base):
    """Cells on both sides of an index wrap, and a retry whose occurrence wraps."""
    case = Case(name, rng, budget=1, dominance=60)
    case.run()
    before = Cell(0, base - 701, 40.0)
    after = Cell(1, base + 1001, 40.0)
    cells = [before, after]
    period = case.cfg["period"]
    case.burst(0, cells, before=6, length=16)
    timings = sorted(d["coarse_timing"] for d in case.model.dispatched)
    require(timings == sorted(c.position & MASK32 for c in cells),
            "both cells dispatched at their wrapped timing")

    def first(k, d):
        if d["nid2"] == 0:
            return {"code": cm.END_IDENTITY}
        return {}
    case.answer_all(first)
    case.check()
    case.burst(1, cells, before=6, length=16)
    retries = [d for d in case.model.dispatched if d["retry"]]
    require(len(retries) == 1 and retries[0]["coarse_timing"] == (before.position + period) & MASK32,
            "the retry keeps its timing across the wrap")
    case.answer_all(reported)
    case.stop()
    case.check()
    return case


def case_clear_waiting(rng):
    """A clear while the block holding a peak still waits for its dominance test."""
    case = Case("clear_waiting", rng)
    case.run()
    cell = Cell(1, 4001, 40.0)
    start = cell.position // 256 - 4
    last = ((cell.position + 27) // 2) >> 7
    case.burst(0, [cell], before=4, length=last - start + 1)
    require(len(case.model.dispatched) == 0, "the peak is not judged before its next block")
    case.clear()
    case.noise_blocks(last + 1, 4)
    require(len(case.model.dispatched) == 0, "a clear discards the waiting block")
    case.burst(1, [cell], before=4, length=14)
    require(len(case.model.dispatched) == 1, "the cell is found again after the clear")
    case.answer_all(reported)
    case.stop()
    case.check()
    return case


def case_retry_after_jump(rng):
    """A retry due in the first block after a jump, with a new peak in the same block."""
    case = Case("retry_after_jump", rng, budget=1, dominance=60)
    case.run()
    period = case.cfg["period"]
    a = Cell(0, 6001 + 300, 40.0)
    c = Cell(2, 6001 + 100, 40.0)
    case.burst(0, [a], before=4, length=14)
    require(len(case.model.dispatched) == 1, "first dispatch")
    case.answer_all(lambda k, d: {"code": cm.END_IDENTITY})
    case.check()
    case.stop()
    case.run()
    first = (c.position + period) // 256
    require(((c.position + period + 27) // 2) >> 7 == first, "the new peak lies in the first block")
    case.burst(1, [a, c], before=0, length=12)
    tail = case.model.dispatched[1:]
    require([d["retry"] for d in tail] == [1, 0] and tail[1]["nid2"] == 2,
            "the retry scanned at the first block end leaves ahead of the new peak")
    case.answer_all(reported)
    case.stop()
    case.check()
    return case


def case_early(rng):
    case = Case("early", rng, wanted=2, slots=1, dominance=60)
    case.run()
    cells = [Cell(i % 3, 2001 + 900 * i, 50.0) for i in range(4)]
    case.burst(0, cells)
    case.answer_all(reported)
    require(case.model.done and len(case.model.dispatched) == 2, "done after two cells")
    case.check()
    case.burst(1, cells)
    require(len(case.model.dispatched) == 2, "no dispatch after done")
    case.stop()
    case.check()
    return case


def case_budget(rng):
    case = Case("budget", rng)
    case.run()
    case.noise_blocks(100, 24)
    case.budget(460)
    case.stop()
    case.check()
    return case


def case_reset(rng):
    case = Case("reset", rng, gaps=1)
    case.run()
    cells = [Cell(0, 3001, 40.0), Cell(1, 4001, 40.0)]
    case.burst(0, cells)
    case.answer_all(reported)
    case.check()
    case.reset()
    case.run()
    case.start()
    case.burst(0, cells)
    case.answer_all(reported)
    case.stop()
    case.check()
    return case


def case_power_up(rng):
    """a reset with no start after it leaves the unit as a start would"""
    case = Case("power_up", rng)
    case.run()
    cells = [Cell(0, 3001, 40.0), Cell(1, 4001, 40.0)]
    case.burst(0, cells)
    case.answer_all(reported)
    case.check()
    case.reset(restart=False)
    case.run()
    first = len(case.model.dispatched)
    case.burst(1, cells, before=2, length=12)
    early = [d for d in case.model.dispatched[first:]
             if d["coarse_timing"] == cells[0].position + case.cfg["period"]]
    require(len(early) == 1, "the cell in the third block after the reset is dispatched")
    case.answer_all(reported)
    case.stop()
    case.check()
    return case


def case_ssb_span(rng):
    """a weak cell just past the SSB of a cell 30 dB stronger, whose own symbols peak too"""
    case = Case("ssb_span", rng, dominance=8)
    case.run()
    # the strong PSS lies in bin 0, so its sidelobes in bins 1 and 2 are masked
    # only by the survivor maximum of an earlier bin of the same block
    strong = Cell(0, 3055, 30000.0, sidelobes=1 / 16)
    weak = Cell(2, strong.position + 1500, 30.0)
    own = [Cell(n, strong.position + k * SYMBOL, strong.power * 10.0 ** (-(9.0 + 0.5 * n) / 10))
           for k in (1, 2, 3) for n in range(3)]
    case.burst(0, [strong, weak] + own, before=6, length=20)
    case.stop()
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(strong.position in timings, "the strong cell is dispatched")
    require(weak.position in timings, "the weak cell after the strong cell's SSB is dispatched")
    require(len(timings) == 2,
            "the strong cell's own symbols and sidelobes are masked (%d dispatches)" % len(timings))
    case.answer_all(reported)
    case.check()
    return case


def own_symbols(cell, first_db):
    """a cell's own SSS and PBCH peaks in every list, first_db to first_db + 1 dB under its PSS"""
    return [Cell(n, cell.position + k * SYMBOL, cell.power * 10.0 ** (-(first_db + 0.5 * n) / 10))
            for k in (1, 2, 3) for n in range(3)]


def cells_reported(cells):
    """the given cells end reported, every other dispatch fails its identity"""
    timings = [c.position for c in cells]

    def rule(k, d):
        if d["coarse_timing"] in timings:
            return {}
        return {"code": cm.END_IDENTITY}
    return rule


def case_own_survivors(rng):
    """own symbols 7 to 8 dB under the PSS survive an 8 dB mask and leave its shadow alone"""
    case = Case("own_survivors", rng, dominance=8)
    case.run()
    strong = Cell(0, 3055, 30000.0, sidelobes=1 / 16)
    weak = Cell(2, strong.position + 1500, 30.0)
    own = own_symbols(strong, 7.0)
    case.burst(0, [strong, weak] + own, before=6, length=20)
    case.stop()
    case.answer_all(cells_reported([strong, weak]))
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(strong.position in timings, "the strong cell is dispatched")
    require(weak.position in timings, "the weak cell after the strong cell's SSB is dispatched")
    require(any(c.position in timings for c in own), "some own-symbol peaks survive")
    case.check()
    return case


def case_second_strong(rng):
    """a second cell within 3 dB inside the first one's span extends the shadow"""
    case = Case("second_strong", rng, dominance=8)
    case.run()
    first = Cell(0, 3055, 30000.0)
    second = Cell(1, first.position + 600, 30000.0 * 10.0 ** (-2.0 / 10))
    masked = Cell(2, second.position + 960, first.power / 1000.0)
    after = Cell(2, second.position + 1500, first.power / 1000.0)
    cells = [first, second, masked, after] + own_symbols(first, 7.0) + own_symbols(second, 7.0)
    case.burst(0, cells, before=6, length=22)
    case.stop()

    # the own-symbol candidates fill the dispatch slots, so the last ones leave
    # only as the first outcomes come back
    case.answer_all(cells_reported([first, second, after]))
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(first.position in timings and second.position in timings,
            "both strong cells are dispatched")
    require(masked.position not in timings,
            "a weak cell within 17 bins after the second cell is masked")
    require(masked.position - first.position > 2 * 32 * 18,
            "the masked cell lies past the first cell's own shadow")
    require(after.position in timings, "a weak cell after the second cell's SSB is dispatched")
    case.check()
    return case


def lag_of(cell):
    return (cell.position + 27) // 2


def bin_of(cell):
    return lag_of(cell) // 32


def at_lag(block, lag):
    """SSB-rate position of a PSS whose peak lies at a lag of a block"""
    return 2 * (block * LAGS + lag) - 27


def clipped_block(block, first, depth=1):
    """samples first to 127 of one block clipped, as by a strong PSS arriving after noise;
    depth is one clip depth or one per sample"""
    def clips(number):
        out = np.zeros(LAGS, dtype=np.int64)
        if number == block:
            out[first:] = depth
        return out
    return clips


def place_level(regions, nid2, lag, target):
    """set one lag power to an exact level in the exponent of its region"""
    exp, power, _ = regions[nid2]
    top = target // 256 - 2 * exp
    require(8 <= top < 32, "a placed level needs 8 fraction bits in 32 bits")
    power[lag] = (256 + target % 256) << (top - 8)
    require(cm.level(power[lag], exp) == target, "exact level of a placed lag")


def set_exponent(regions, nid2, exp):
    """a region in a far higher exponent, where every lag of the noise reads 0"""
    regions[nid2] = (exp, [0] * LAGS, regions[nid2][2])


STRONG_BLOCK = 12
# a count of clipped samples raised by 4 levels each, at most 6 dB, for the cases that
# show where the clip loss decides otherwise
COUNT_STEP = 4
COUNT_MAX = 6 * cm.LEVEL_PER_DB


def case_clipped(rng, name, clipped, dominance, dispatches):
    """a strong PSS whose window may be clipped, its own symbols 2.5 to 6 dB under it one to
    three symbols later, and a weak cell 20 bins after it, which the first own symbol masks
    when it adds to the survivor maxima"""
    case = Case(name, rng, dominance=dominance)
    case.run()
    strong = Cell(0, at_lag(STRONG_BLOCK, 24), 30000.0)
    own = [Cell(k % 3, strong.position + k * SYMBOL, strong.power * 10.0 ** (-db / 10))
           for k, db in ((1, 2.5), (2, 4.5), (3, 6.0))]
    weak = Cell(2, strong.position + 1280, 30.0)
    if clipped:
        case.clipping = clipped_block(STRONG_BLOCK, lag_of(strong) % LAGS)
    case.burst(0, [strong, weak] + own, before=6, length=20)
    case.stop()
    case.answer_all(cells_reported([strong, weak]))
    case.check()

    require(bin_of(weak) - bin_of(strong) > cm.WINDOW_BEFORE >= bin_of(weak) - bin_of(own[0]),
            "the weak cell lies past the strong cell's shadow and inside the first own symbol's")
    require(all(case.raise_of(c) == 0 for c in own),
            "the own symbols lie outside the clipped block and are not raised")
    shadow = case.level_of(strong) + case.raise_of(strong)
    margins = [case.level_of(c) + cm.LEVEL_PER_DB * dominance - shadow for c in own]
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(len(timings) == dispatches, "%d dispatches, expected %d" % (len(timings), dispatches))
    require(strong.position in timings, "the strong cell is dispatched")
    require([c.position in timings for c in own] == [m >= 0 for m in margins],
            "an own symbol survives when it lies within SEARCH_DOMINANCE of the raised strong level")
    shadowed = case.level_of(own[0]) + 3 * cm.LEVEL_PER_DB >= shadow
    require((weak.position in timings) != shadowed,
            "the weak cell is masked exactly when the first own symbol adds to the survivor maxima")
    return case


def case_clipped_deep(rng):
    """a PSS clipped 5 to 7 deep over most of its window, whose own symbols lie 7 to 8 dB under
    its level before the clip and so above its peak: the raise masks them, where a count of
    clipped samples would leave them passing and the first would mask a weak cell"""
    dominance = 6
    case = Case("clipped_deep", rng, dominance=dominance)
    case.run()
    first = 24
    depths = 5 + np.arange(LAGS - first) % 3
    fall = cm.clip_raise(int(pss.clip_loss(depths).sum())) / cm.LEVEL_PER_DB
    unclipped = Cell(0, at_lag(STRONG_BLOCK, first), 30000.0)
    strong = Cell(0, unclipped.position, unclipped.power * 10.0 ** (-fall / 10))
    own = own_symbols(unclipped, 7.0)
    weak = Cell(2, strong.position + 1280, 30.0)
    case.clipping = clipped_block(STRONG_BLOCK, first, depths)
    case.burst(0, [strong, weak] + own, before=6, length=20)
    case.stop()
    case.answer_all(cells_reported([strong, weak]))
    case.check()

    lag = lag_of(strong) % LAGS
    count = int((case.window_clips(STRONG_BLOCK)[lag:lag + LAGS] > 0).sum())
    require(count == LAGS - first and case.raise_of(strong) > COUNT_MAX,
            "the strong window is clipped over %d samples and raised by more than 6 dB" % count)
    require(all(case.raise_of(c) == 0 for c in own), "the own symbols are not raised")
    level = case.level_of(strong)
    by_count = level + min(COUNT_STEP * count, COUNT_MAX)
    by_loss = level + case.raise_of(strong)
    margin = cm.LEVEL_PER_DB * dominance
    require(all(case.level_of(c) + margin >= by_count for c in own) and
            case.level_of(own[0]) + cm.LEVEL_PER_DB * cm.SHADOW_DB >= by_count,
            "raised by the count, every own symbol would survive and the first would add to S")
    require(bin_of(weak) - bin_of(strong) > cm.WINDOW_BEFORE >= bin_of(weak) - bin_of(own[0]),
            "the weak cell lies past the strong cell's shadow and inside the first own symbol's")
    require(all(case.level_of(c) + margin < by_loss for c in own),
            "raised by the clip loss, every own symbol is masked")
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(sorted(timings) == sorted([strong.position, weak.position]),
            "the strong cell and the weak cell after its SSB are dispatched (%d)" % len(timings))
    return case


def case_clipped_pair(rng):
    """a second cell of equal power whose PSS is clipped in the same block survives and casts
    its shadow by its own raise, while the strong cell's own symbols are not raised"""
    dominance = 4
    case = Case("clipped_pair", rng, dominance=dominance)
    case.run()
    # about 22 dB over the floor, so that the metric of the two strong cells is held exactly
    strong = Cell(0, at_lag(STRONG_BLOCK, 24), 150.0, sidelobes=1 / 16)
    second = Cell(1, at_lag(STRONG_BLOCK, 40), 150.0)
    own = own_symbols(strong, 2.5)
    shaded = Cell(2, strong.position + 18 * 64, 25.0)
    weak = Cell(2, strong.position + 21 * 64, 25.0)
    case.clipping = clipped_block(STRONG_BLOCK, lag_of(strong) % LAGS)
    case.burst(0, [strong, second, shaded, weak] + own, before=6, length=20)
    case.stop()
    case.answer_all(cells_reported([strong, second, weak]))
    case.check()

    strong_raised = case.level_of(strong) + case.raise_of(strong)
    second_level = case.level_of(second)
    second_raised = second_level + case.raise_of(second)
    require(0 < case.raise_of(second) < case.raise_of(strong),
            "the second cell's window lost less of its amplitude")
    require(second_level + cm.LEVEL_PER_DB * dominance < strong_raised <=
            second_raised + cm.LEVEL_PER_DB * cm.SHADOW_DB,
            "the second cell survives and adds to the survivor maxima only with its own raise")
    require(bin_of(shaded) - bin_of(strong) > cm.WINDOW_BEFORE >= bin_of(shaded) - bin_of(second),
            "the shaded cell lies in the second cell's shadow only")
    require(bin_of(weak) - bin_of(second) > cm.WINDOW_BEFORE, "the weak cell lies past both shadows")
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(all(d["metric"] >> 16 == 0 for d in case.model.dispatched),
            "every metric lies in the exact range of the metric format")
    require(sorted(timings) == sorted([strong.position, second.position, weak.position]),
            "the two strong cells and the weak cell past their shadows are dispatched (%d)" %
            len(timings))
    return case


def case_clipped_bin(rng):
    """a weak cell masked through the bin maximum of a raised lag that is no peak: the
    rising edge of a strong PSS whose window holds the clipped samples"""
    dominance = 8
    case = Case("clipped_bin", rng, dominance=dominance)
    case.run()
    strong = Cell(0, at_lag(STRONG_BLOCK, 32), 30000.0)
    weak = Cell(1, at_lag(STRONG_BLOCK - 1, 16), 2000.0)
    edge_lag = lag_of(strong) % LAGS - 1
    placed = {}

    # the edge lag is set to lie half its raise over the weak cell's dominance margin
    def edit(block, regions, losses):
        if block == STRONG_BLOCK - 1:
            exp, power, _ = regions[weak.nid2]
            placed["weak"] = cm.level(power[lag_of(weak) % LAGS], exp)
        if block != STRONG_BLOCK:
            return
        lifted = cm.clip_raise(int(losses[edge_lag]))
        target = placed["weak"] + cm.LEVEL_PER_DB * dominance - lifted // 2
        place_level(regions, strong.nid2, edge_lag, target)
        power = regions[strong.nid2][1]
        require(power[edge_lag] < power[edge_lag + 1], "the edge lag rises to the peak")
        placed["edge"] = target
        placed["lifted"] = lifted
    case.edit = edit
    case.clipping = clipped_block(STRONG_BLOCK, lag_of(strong) % LAGS)
    case.burst(0, [strong, weak], before=6, length=16)
    case.stop()
    case.answer_all(cells_reported([strong]))
    case.check()

    # every other lag of the weak cell's window stays under its margin, raised or not
    margin = placed["weak"] + cm.LEVEL_PER_DB * dominance
    for lag in range(lag_of(weak) // 32 * 32, (lag_of(weak) // 32 + 5) * 32):
        block, offset = divmod(lag, LAGS)
        for n in range(3):
            exp, power, _ = case.sent[block][n]
            if (n, lag) in ((strong.nid2, lag_of(strong) - 1), (weak.nid2, lag_of(weak))):
                continue
            level = cm.level(power[offset], exp) + cm.clip_raise(int(case.losses[block][offset]))
            require(level < margin, "lag %d of N_ID2 %d stays under the weak cell's margin" % (lag, n))
    require(bin_of(strong) - bin_of(weak) == cm.WINDOW_AFTER + 1,
            "the strong peak lies just past the weak cell's window, its rising edge inside it")
    require(placed["lifted"] > 0 and placed["edge"] < margin <= placed["edge"] + placed["lifted"],
            "the edge lag masks the weak cell with its raise only")
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(timings == [strong.position], "only the strong cell is dispatched (%d)" % len(timings))
    return case


def case_clipped_edge(rng, name, depths, dominance, top):
    """two peaks placed exactly at and one level under the edge of the shadow of a PSS whose
    window is clipped 6 or 7 deep in every sample; with top set, the PSS has the largest level
    of a beat, so its raised level is the largest the unit can see"""
    case = Case(name, rng, dominance=dominance)
    case.run()
    strong = Cell(0, at_lag(STRONG_BLOCK, 0), 30000.0)
    edge = Cell(1, strong.position + SYMBOL, strong.power)
    under = Cell(2, strong.position + 2 * SYMBOL, strong.power)
    margin = cm.LEVEL_PER_DB * dominance
    placed = {}

    # the two weaker peaks are set to an exact level under the raised strong one
    def edit(block, regions, losses):
        for cell, step in ((strong, None), (edge, 0), (under, 1)):
            lag = lag_of(cell)
            if lag // LAGS != block:
                continue
            if step is None:
                if top:
                    set_exponent(regions, cell.nid2, (1 << 6) - 1)
                    regions[cell.nid2][1][lag % LAGS] = cm.POWER_MAX
                exp, power, _ = regions[cell.nid2]
                placed["strong"] = cm.level(power[lag % LAGS], exp) + cm.clip_raise(int(losses[lag % LAGS]))
                continue
            require(losses[lag % LAGS] == 0, "a placed peak is not raised")
            target = placed["strong"] - margin - step
            if top:
                set_exponent(regions, cell.nid2, target // 512 - 15)
            place_level(regions, cell.nid2, lag % LAGS, target)
    case.edit = edit
    case.clipping = clipped_block(STRONG_BLOCK, 0, depths)
    case.burst(0, [strong, edge, under], before=6, length=16)
    case.stop()
    case.answer_all(cells_reported([strong]))
    case.check()

    loss = int(case.losses[STRONG_BLOCK][0])
    require(loss == pss.clip_loss(depths).sum() and case.raise_of(strong) >= cm.CLIP_FULL_LEVEL - 4,
            "the strong window lost %d, raised by %d" % (loss, case.raise_of(strong)))
    if top:
        require(placed["strong"] + margin > cm.LEVEL_MAX,
                "the raised level with the dominance margin passes 65,535")
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(strong.position in timings and edge.position in timings,
            "the strong cell and the peak at the edge are dispatched")
    require(under.position not in timings, "the peak one level under the edge is masked")
    return case


class InvalidFloor(cm.Floor):
    """a floor that becomes invalid where its update gives 0"""

    def update(self, mean, exp):
        if not self.valid:
            super().update(mean, exp)
            return
        top = max(self.exp, exp)
        old = int(cm.align(self.value, top - self.exp))
        value = old - (old >> 4) + (int(cm.align(mean, top - exp)) >> 4)
        if value == 0:
            self.valid = False
            return
        self._set(value, top)


class InvalidFloorModel(cm.CandModel):
    floor_type = InvalidFloor


def case_floor_far(rng):
    """a cell about 2^36 over the noise: the floor aligns to 0 in the exponent of its regions
    and is kept, so a weak cell after its SSB is dispatched"""
    case = Case("floor_far", rng)
    c = case.cfg
    case.others.append(InvalidFloorModel(c["cfar"], c["dispatch"], c["dominance"], c["merge"],
                                         c["period"], c["budget"], c["wanted"]))
    case.run()
    far = Cell(0, at_lag(STRONG_BLOCK, 24), float(1 << 36))
    own = own_symbols(far, 7.0)
    weak = Cell(0, far.position + 1500, 30.0)
    case.burst(0, [far, weak] + own, before=6, length=20)
    case.stop()
    alternative = [d["coarse_timing"] for d in case.others[0].dispatched]
    case.answer_all(cells_reported([far, weak]))
    case.check()

    block = lag_of(far) // LAGS
    value, exp, valid = case.floors[block - 1][far.nid2]
    region_exp = case.sent[block][far.nid2][0]
    require(valid and cm.align(value, region_exp - exp) == 0,
            "the floor aligns to 0 in the exponent of the far cell's region (%d over %d)" %
            (region_exp, exp))
    require(case.floors[block][far.nid2] == (value, exp, valid), "the far region leaves the floor")
    timings = [d["coarse_timing"] for d in case.model.dispatched]
    require(far.position in timings and weak.position in timings,
            "the far cell and the weak cell after its SSB are dispatched")
    require(far.position in alternative and weak.position not in alternative,
            "a floor made invalid by the far region loses the weak cell")
    return case


def random_clipping(seed):
    """a run of clipped samples in about 30% of the blocks, from a generator of its own"""
    def clips(block):
        draw = np.random.default_rng([seed, block & MASK32])
        out = np.zeros(LAGS, dtype=np.int64)
        if draw.random() >= 0.3:
            return out
        first = 0 if draw.random() < 0.3 else int(draw.integers(0, LAGS))
        last = LAGS - 1 if draw.random() < 0.5 else int(draw.integers(first, LAGS))
        deepest = int(draw.integers(1, pss.CLIP_MAX + 1))
        out[first:last + 1] = draw.integers(1, deepest + 1, size=last + 1 - first)
        return out
    return clips


def case_random(rng, name, bursts, seed=None):
    period = int(rng.integers(16384, 40000))
    case = Case(name, rng, cfar=int(rng.integers(0x0800, 0x1000)),
                dispatch=int(rng.integers(0x0C00, 0x3000)), dominance=int(rng.integers(6, 16)),
                merge=int(rng.integers(6, 24)), period=period, budget=int(rng.integers(0, 4)),
                wanted=int(rng.choice([0, 0, 3])), slots=int(rng.integers(1, 9)),
                gaps=int(rng.integers(0, 2)))
    case.run()
    if seed is not None:
        case.clipping = random_clipping(seed)
    count = int(rng.integers(3, 9))
    cells = []
    for i in range(count):
        power = float(10.0 ** rng.uniform(2.0 if i == 0 else 0.8, 3.0))
        cells.append(Cell(int(rng.integers(0, 3)), int(1001 + 2 * rng.integers(0, 2400)), power,
                          hyp=int(rng.integers(0, 5)), sidelobes=float(rng.choice([0, 1 / 16])),
                          leakage=float(rng.choice([0, 1 / 16])), data=float(rng.choice([0, 1 / 100]))))
    codes = [cm.END_REPORTED, cm.END_FREQ, cm.END_IDENTITY, cm.END_DMRS, cm.END_DUPLICATE,
             cm.END_DROPPED, cm.END_ABORTED]

    def rule(k, d):
        args = {"created": int(rng.random() > 0.1), "code": int(rng.choice(codes)),
                "nid1": int(rng.integers(0, 336))}
        if args["code"] == cm.END_REPORTED and rng.random() < 0.3:
            args.update(second_valid=1, second_nid1=int(rng.integers(0, 336)),
                        second_dominant=int(rng.integers(0, 2)))
        return args
    for k in range(bursts):
        case.burst(k, cells, before=int(rng.integers(4, 7)), length=int(rng.integers(12, 18)))
        if rng.random() < 0.3:
            case.stop()
            case.run()
        case.answer_all(rule)
        case.check()
        if k == bursts // 2:
            case.clear()
            case.check()
    case.stop()
    case.check()
    return case


# metric format and armed entries

def updates_of(case, nid2, ident):
    """the list updates that changed one entry, with the entry before and after"""
    return [(u, u["before"][ident], u["after"][ident]) for u in case.model.updates
            if u["nid2"] == nid2 and u["before"][ident] != u["after"][ident]]


def entry_of(case, tag):
    return case.model.find(tag)[1]


def dispatches_at(case, position):
    return [k for k, d in enumerate(case.model.dispatched) if d["coarse_timing"] == position & MASK32]


def exponent_of(metric):
    return metric >> 16


def db(value):
    return 10.0 ** (value / 10.0)


# the floor of exponential noise settles near 0.8 of its mean
FLOOR_SHARE = 0.8


def case_ceiling(rng):
    """a list ranked, merged and replaced by metrics 24 to 60 dB over the floor"""
    case = Case("ceiling", rng, cfar=0x1400, dominance=60, budget=1, slots=16)
    case.run()
    period = case.cfg["period"]

    # list 0: a cell 24.2 dB over the floor, then 15 cells from 30 to 60 dB, two per block with
    # the later one stronger
    held = Cell(0, at_lag(10, 40), FLOOR_SHARE * db(24.2))
    newcomer = Cell(0, at_lag(19, 114), FLOOR_SHARE * db(36.0), hyp=3)
    over = {lag_of(held): 2058, lag_of(newcomer) + period // 2: 3060}

    # the held cell and the newcomer are placed at an exact level over the floor of their region
    def edit(block, regions, losses):
        for lag, rise in over.items():
            if lag // LAGS == block:
                place_level(regions, 0, lag % LAGS, case.model.floor[0].level() + rise)
    case.edit = edit
    fillers = []
    for i in range(15):
        slot = i + 1
        fillers.append(Cell(0, at_lag(10 + slot // 2, (40, 100)[slot % 2]),
                            FLOOR_SHARE * db(30.0 + 30.0 * i / 14)))
    # list 1: a cell 40 dB over the floor in bin 0 and one 50 dB over it in bin 1, 20 samples apart
    low = Cell(1, at_lag(18, 26), FLOOR_SHARE * db(40.0))
    high = Cell(1, at_lag(18, 36), FLOOR_SHARE * db(50.0))
    case.burst(0, [held] + fillers + [low, high], before=3, length=14)
    require(len(case.model.dispatched) == 16, "the 16 cells of list 0 are dispatched")
    order = [d["coarse_timing"] for d in case.model.dispatched]
    for block in range(10, 18):
        first, second = at_lag(block, 40), at_lag(block, 100)
        require(order.index(second) < order.index(first),
                "the later and stronger cell of block %d is requested first" % block)
    require(all(cm.metric_value(d["metric"]) > 0xFFFF for d in case.model.dispatched),
            "every metric of list 0 lies above 65,535")
    held_tag = case.model.dispatched[order.index(held.position)]["tag"]

    # the held cell waits, the fillers are left in flight or wait for their retry
    retried = {c.position for c in fillers[1::2]}

    def first_answers(k, d):
        if d["coarse_timing"] in (held.position, low.position):
            return {"code": cm.END_FREQ}
        if d["coarse_timing"] in retried:
            return {"code": cm.END_IDENTITY}
        if d["coarse_timing"] == high.position:
            return {}
        return None
    while case.answer(first_answers):
        pass
    case.check()
    list_one = [d for d in case.model.dispatched if d["nid2"] == 1]
    require([d["coarse_timing"] for d in list_one] == [high.position, low.position],
            "the stronger cell of list 1 is requested first")
    high_id, low_id = [d["tag"] % 16 for d in list_one]
    states = [(e.id, e.state) for e in case.model.lists[0]]
    require(states[-1] == (held_tag % 16, cm.WAITING) and
            all(state in (cm.BUSY, cm.RETRY) for _, state in states[:-1]),
            "the held cell's entry is the last of list 0, and every other entry is in flight or awaits its retry")
    held_metric = entry_of(case, held_tag).metric
    require(held_metric == cm.metric_of(2058, 0) and exponent_of(held_metric) == 1,
            "the held entry has the metric of a peak 24.2 dB over the floor")

    # the next burst: a peak 36 dB over the floor at a new phase, a stronger one at another phase
    # while the first one's entry is armed, and a peak of list 1 10 samples from both entries
    # of that list
    stronger = Cell(0, at_lag(20, 10), FLOOR_SHARE * db(40.0))
    between = Cell(1, at_lag(18, 31), FLOOR_SHARE * db(40.0))
    first = len(case.model.dispatched)
    mark = len(case.model.updates)
    case.burst(1, [between, newcomer, stronger], before=4, length=8)
    new = case.model.dispatched[first:]
    require(sum(d["retry"] for d in new) == len(retried), "the retries are requested")
    fresh = [d for d in new if not d["retry"]]
    require([(d["tag"], d["coarse_timing"], d["coarse_cfo"]) for d in fresh] ==
            [(held_tag, (newcomer.position + period) & MASK32, 2048)],
            "the 36 dB peak replaces the held entry and is dispatched, and nothing else is")
    require(fresh[0]["metric"] == cm.metric_of(3060, 0) and exponent_of(fresh[0]["metric"]) == 4,
            "the newcomer has the metric of a peak 36 dB over the floor")
    dropped = [u for u in case.model.updates[mark:] if u["occurrence"] == (stronger.position + period) & MASK32]
    require(len(dropped) == 1 and dropped[0]["before"] == dropped[0]["after"] and
            dropped[0]["metric"] > fresh[0]["metric"] and
            dropped[0]["before"][held_tag % 16].state == cm.ARMED and
            all(e.state == cm.BUSY for i, e in dropped[0]["before"].items() if i != held_tag % 16),
            "a stronger peak of a new phase is dropped while the newcomer's entry is armed and the "
            "retries are requested")
    merged = [u for u in case.model.updates[mark:]
              if u["occurrence"] == (between.position + period) & MASK32]
    require(len(merged) == 1 and merged[0]["before"][high_id] != merged[0]["after"][high_id] and
            merged[0]["before"][low_id] == merged[0]["after"][low_id] and
            merged[0]["after"][low_id].state == cm.WAITING,
            "the peak between the entries of list 1 merges into the stronger, confirmed one")
    case.stop()
    case.answer_all(reported)
    case.check()
    return case


def case_strongest(rng, name, layout):
    """two surviving peaks of one cell 8 samples apart in adjacent bins, one at a wrong
    hypothesis; the request carries the stronger one, or the earlier one on a tie"""
    case = Case(name, rng)
    case.run()
    strong_power, weak_power = 30000.0, 30000.0 * db(-8.5)
    if layout == "bins":
        wrong = Cell(2, at_lag(12, 61), weak_power, hyp=4)
        own = Cell(2, at_lag(12, 65), strong_power, hyp=2)
    elif layout == "blocks":
        wrong = Cell(2, at_lag(12, 126), weak_power, hyp=4)
        own = Cell(2, at_lag(13, 2), strong_power, hyp=2)
    elif layout == "first":
        own = Cell(2, at_lag(12, 61), strong_power, hyp=2)
        wrong = Cell(2, at_lag(12, 65), weak_power, hyp=4)
    else:
        wrong = Cell(2, at_lag(12, 61), strong_power, hyp=4)
        own = Cell(2, at_lag(12, 65), strong_power, hyp=2)

        # the later peak takes the exact power of the earlier one
        def edit(block, regions, losses):
            if block == 12:
                power = regions[2][1]
                power[lag_of(own) % LAGS] = power[lag_of(wrong) % LAGS]
        case.edit = edit
    case.burst(0, [wrong, own], before=6, length=12)
    case.stop()
    case.answer_all(reported)
    case.check()

    require(len(case.model.dispatched) == 1, "the cell is dispatched once (%d)" % len(case.model.dispatched))
    d = case.model.dispatched[0]
    history = updates_of(case, 2, d["tag"] % 16)
    require([u["occurrence"] for u, _, _ in history[:2]] == sorted([wrong.position, own.position]),
            "both peaks survive and update the entry, in order of their timing")
    (early, _, armed), (late, _, kept) = history[:2]
    require(armed.state == cm.ARMED and early["metric"] > case.cfg["dispatch"],
            "the earlier peak arms the entry on its own")
    require((armed.timing, armed.hyp, armed.peak) == (early["occurrence"], early["hyp"], early["metric"]),
            "the entry holds the timing, hypothesis and metric of the peak that created it")
    require(kept.state == cm.ARMED and kept.metric == cm.metric_add(early["metric"], late["metric"]),
            "the later peak merges into the armed entry")
    if layout == "tie":
        require(early["metric"] == late["metric"], "the two peaks have equal metrics")
        expected = wrong
    else:
        require((early["metric"] < late["metric"]) == (early["occurrence"] == wrong.position),
                "the cell's own peak is the stronger")
        expected = own
    require((d["coarse_timing"], d["coarse_cfo"]) == (expected.position, ((expected.hyp - 2) * 2048) & 0xFFFFF),
            "the request carries the timing and hypothesis of the %s peak" %
            ("earlier" if layout == "tie" else "stronger"))
    require(d["metric"] == kept.metric, "the request carries the metric of both peaks")
    return case


def entry_at(case, nid2, position):
    """the entry of a list whose timing is a cell's position"""
    found = [e for e in case.model.lists[nid2] if e.state != cm.EMPTY and e.timing == position & MASK32]
    require(len(found) == 1, "one entry of list %d at timing %d" % (nid2, position))
    return found[0]


def burst_to(case, k, cells, before, last, after_block=None):
    """a burst that ends with the given block of burst 0"""
    first = min(c.position for c in cells) // 256 - before
    case.burst(k, cells, before=before, length=last - first + 1, after_block=after_block)


def case_armed_late(rng, name, merge, edge, ends):
    """armed peaks at the last lag that the first block end after its block requests and one
    lag later, and an entry armed up to 2 x SEARCH_MERGE before the peak that replaces its
    armed peak"""
    case = Case(name, rng, merge=merge, dispatch=0x4000)
    case.run()
    period = case.cfg["period"]
    early = Cell(1, at_lag(12, edge), 100.0)
    late = Cell(2, at_lag(12, edge + 1), 100.0)
    marker = Cell(0, at_lag(13, 10), 100.0)

    # an entry created at phase p under the threshold, then armed at p - merge and its armed
    # peak replaced at p + merge, at the block end at which the armed peak falls due
    reach = merge // 2
    replaced = Cell(0, at_lag(20 + ends[1] - 1, 0), 200.0, hyp=1)
    created = Cell(0, replaced.position - 2 * reach, 24.0)
    armed = Cell(0, created.position - 2 * reach, 100.0, hyp=4)
    require(lag_of(armed) % LAGS > edge, "the entry is armed past the edge lag")

    case.burst(0, [created], before=4, length=8)
    require(case.model.dispatched == [], "the first peak leaves its entry under the threshold")
    case.burst(1, [early, late, marker, armed, replaced], before=4, length=18)
    case.stop()
    case.answer_all(reported)
    case.check()

    block = lag_of(early) // LAGS + period // 256
    at = {c: dispatches_at(case, c.position + period) for c in (early, late, marker, replaced)}
    require(all(len(k) == 1 for k in at.values()), "each cell is dispatched once")
    require(case.taken_at[at[early][0]] == 256 * (block + ends[0]) and
            case.taken_at[at[late][0]] == 256 * (block + ends[1]) and
            case.taken_at[at[marker][0]] == 256 * (block + ends[1]),
            "lag %d is requested %d block ends after its block and lag %d one later" %
            (edge, ends[0], edge + 1))
    require(at[early][0] < at[marker][0] < at[late][0],
            "the later lag leaves after the marker of list 0 that the same scan requests")
    d = case.model.dispatched[at[replaced][0]]
    history = updates_of(case, 0, d["tag"] % 16)
    require([u["occurrence"] for u, _, _ in history] ==
            [created.position, armed.position + period, replaced.position + period] and
            [after.state for _, _, after in history] == [cm.WAITING, cm.ARMED, cm.ARMED],
            "the entry is created, armed and its armed peak replaced")
    require([(after.timing, after.hyp) for _, _, after in history] ==
            [(created.position, 2), (armed.position + period, 4), (replaced.position + period, 1)],
            "the waiting entry holds its own peak until the next burst's peak arms it")
    require(d["coarse_cfo"] == (-2048) & 0xFFFFF, "the request carries the replacing peak's hypothesis")
    require(case.taken_at[at[replaced][0]] == 256 * (lag_of(replaced) // LAGS + period // 256 + ends[0]),
            "the entry is requested by the replacing peak's timing, %d block ends after its block" % ends[0])
    return case


def case_armed_flush(rng):
    """armed entries requested at the flush of run_i low and of a jump, and lost at a clear"""
    case = Case("armed_flush", rng)
    case.run()
    period = case.cfg["period"]
    retried = Cell(0, at_lag(10, 10), 100.0)
    stopped = Cell(1, at_lag(12, 120), 100.0)
    jumped = Cell(2, at_lag(30, 120), 100.0)
    cleared = Cell(1, at_lag(50, 120), 100.0)

    # run_i low after the block end that arms the entry
    burst_to(case, 0, [retried, stopped], 3, 13)
    case.answer(lambda k, d: {"code": cm.END_IDENTITY})
    require(entry_at(case, 1, stopped.position).state == cm.ARMED, "the entry is armed at the last block end")
    case.check()
    require(case.model.retired_count == 1, "the armed entry is not counted as pending")
    case.stop()
    require(dispatches_at(case, stopped.position) == [1], "the flush requests the armed entry")
    case.answer_all(reported)
    case.run()

    # a jump after the block end that arms the entry
    burst_to(case, 0, [jumped], 3, 31)
    require(entry_at(case, 2, jumped.position).state == cm.ARMED, "the entry is armed again")
    case.check()
    case.noise_blocks(40, 3)
    require(dispatches_at(case, jumped.position) == [2], "the flush before the jump requests it")
    case.answer_all(reported)

    # a clear after the block end that arms the entry
    burst_to(case, 0, [cleared], 3, 51)
    require(entry_at(case, 1, cleared.position).state == cm.ARMED, "a third entry is armed")
    case.check()
    case.clear()
    case.noise_blocks(60, 3)
    case.stop()
    require(dispatches_at(case, cleared.position) == [], "a clear drops the armed entry")
    case.check()
    require(case.model.retired_count == 1, "the pending retry is retired at the clear")

    # the cleared cell one burst later
    case.run()
    case.burst(1, [cleared], before=4, length=8)
    case.stop()
    require(dispatches_at(case, cleared.position + period) != [], "the cleared cell is found again")
    case.answer_all(reported)
    case.check()
    return case


def case_armed_done(rng):
    """done_o rises while an entry is armed: no request at the block ends or the flush"""
    case = Case("armed_done", rng, wanted=1)
    case.run()
    found = Cell(0, at_lag(12, 10), 100.0)
    failed = Cell(2, at_lag(12, 30), 100.0)
    waiting = Cell(1, at_lag(12, 120), 100.0)

    def answers(k, d):
        if d["coarse_timing"] == failed.position:
            return {"code": cm.END_IDENTITY}
        return {}

    def after_block():
        if case.last_block == 13:
            case.answer(answers)
            case.check()
    burst_to(case, 0, [found, failed, waiting], 3, 16, after_block)
    case.stop()
    case.check()
    require(case.model.done and len(case.model.dispatched) == 2, "done after the first cell")
    armed = entry_at(case, 1, waiting.position)
    require(armed.state == cm.ARMED, "the entry armed before done stays armed")
    require(case.model.retired_count == 1, "RETIRED counts the pending retry alone")
    case.run()
    later = Cell(2, at_lag(13, 60), 100.0)
    case.burst(1, [found, failed, waiting, later], before=4, length=10)
    case.stop()
    case.check()
    require(len(case.model.dispatched) == 2, "no request while done")
    kept = case.model.find(16 + armed.id)[1]
    require(kept.state == cm.ARMED, "the armed entry is kept")
    require(kept.timing == (waiting.position + case.cfg["period"]) & MASK32,
            "the armed entry takes the peak of the next occurrence")
    created = [u for u in case.model.updates if u["occurrence"] == later.position + case.cfg["period"]]
    require(len(created) == 1 and
            [e.state for i, e in created[0]["after"].items() if e != created[0]["before"][i]] == [cm.WAITING],
            "a new entry is not armed while done")
    return case


def case_accumulate(rng):
    """an entry whose metric grows from above 65,536 over eight bursts, two peaks a burst"""
    case = Case("accumulate", rng)
    case.run()
    levels = [26.0, 30.0, 45.0, 27.0, 52.0, 14.0, 60.0, 33.0]
    codes = [{"code": cm.END_FREQ}, {"code": cm.END_DUPLICATE}, {"code": cm.END_DROPPED}, {"created": 0}]
    for k, level in enumerate(levels):
        own = Cell(0, at_lag(12, 65), FLOOR_SHARE * db(level))
        wrong = Cell(0, at_lag(12, 61), FLOOR_SHARE * db(level - 8.0), hyp=3)
        case.burst(k, [wrong, own], before=4, length=10)
        if k == len(levels) - 1:
            case.answer_all(reported)
        else:
            case.answer_all(lambda j, d: codes[k % len(codes)])
    case.stop()
    case.check()

    tag = case.model.dispatched[0]["tag"]
    require(all(d["tag"] == tag for d in case.model.dispatched), "one entry")
    metrics = [d["metric"] for d in case.model.dispatched]
    require(len(metrics) == len(levels), "the entry is dispatched on every burst (%d)" % len(metrics))
    history = updates_of(case, 0, tag % 16)
    exact = 0
    truncated = 0
    for update, before, after in history:
        base = 0 if before.state == cm.EMPTY else cm.metric_value(before.metric)
        total = base + cm.metric_value(update["metric"])
        exponent = max(0, total.bit_length() - 16)
        require(after.metric == (exponent << 16 | total >> exponent), "a sum is the exact sum truncated")
        exact += cm.metric_value(update["metric"])
        truncated += cm.metric_value(after.metric) != total
    require(exponent_of(metrics[0]) == 1 and exponent_of(metrics[-1]) >= 10,
            "the metric grows from exponent 1 to %d" % exponent_of(metrics[-1]))
    require(truncated >= 4 and cm.metric_value(metrics[-1]) < exact,
            "sums lose bits to the format (%d)" % truncated)

    # the own peak replaces the armed peak of the wrong hypothesis even where the entry's
    # metric before the burst lies above it
    period = case.cfg["period"]
    require([(d["coarse_timing"], d["coarse_cfo"]) for d in case.model.dispatched] ==
            [((at_lag(12, 65) + k * period) & MASK32, 0) for k in range(len(levels))],
            "every request carries the own peak")
    require(any(u["hyp"] == 2 and u["metric"] < before.metric and before.state == cm.ARMED
                for u, before, _ in history),
            "an own peak under the entry's metric replaces the armed peak")
    firsts = [(u, before, after) for number, (u, before, after) in enumerate(history)
              if number == 0 or before.state == cm.WAITING]
    require(len(firsts) == len(levels) and
            all(before.peak == 0 and after.timing == u["occurrence"] for u, before, after in firsts),
            "every burst after the first finds the entry waiting with its peak cleared")
    return case


def case_align(rng):
    """sums whose smaller code is shifted by 15, by 16 to 31 and by 32 or more exponents"""
    case = Case("align", rng)
    case.run()
    period = case.cfg["period"]

    # burst 0 creates the entries, burst 1 merges a peak into each while it waits
    small = Cell(1, at_lag(10, 40), 100.0)
    large = Cell(1, small.position, float(1 << 28))
    edge_small = Cell(2, at_lag(16, 40), 200.0)
    edge_large = Cell(2, edge_small.position, float(1 << 23), hyp=4)
    giant = Cell(0, at_lag(22, 40), float(1 << 44))
    weak = Cell(0, giant.position, 100.0, hyp=3)
    rises = {lag_of(edge_small): 1950, lag_of(edge_large) + period // 2: 5632}

    # the two peaks of list 2 are placed at an exact level over the floor of their region
    def edit(block, regions, losses):
        for lag, rise in rises.items():
            if lag // LAGS == block:
                place_level(regions, 2, lag % LAGS, case.model.floor[2].level() + rise)
    case.edit = edit
    case.burst(0, [small, edge_small, giant], before=4, length=20)
    require(len(case.model.dispatched) == 3, "three entries dispatched")
    first = {d["nid2"]: d["metric"] for d in case.model.dispatched}
    case.answer_all(lambda k, d: {"code": cm.END_FREQ})
    case.burst(1, [large, edge_large, weak], before=4, length=20)
    case.stop()
    case.answer_all(reported)
    case.check()

    second = {d["nid2"]: d for d in case.model.dispatched[3:]}
    require(sorted(second) == [0, 1, 2], "each entry dispatched again")
    merged = {u["nid2"]: u["metric"] for u in case.model.updates
              if u["occurrence"] in [(c.position + period) & MASK32 for c in (large, edge_large, weak)]}
    require(exponent_of(first[0]) - exponent_of(merged[0]) >= 32 and second[0]["metric"] == first[0],
            "a peak 32 or more exponents under the entry leaves it unchanged")
    require((second[0]["coarse_timing"], second[0]["coarse_cfo"]) == ((weak.position + period) & MASK32, 2048),
            "the request carries the weak peak")
    require(16 <= exponent_of(merged[1]) - exponent_of(first[1]) < 32 and second[1]["metric"] == merged[1],
            "an entry 16 to 31 exponents under the peak adds nothing")
    require(first[2] == cm.metric_of(1950, 0) and first[2] >> 15 == 1 and merged[2] == (15 << 16 | 32768) and
            second[2]["metric"] == 15 << 16 | 32769,
            "an entry with its top bit set, 15 exponents under the peak, adds 1")
    return case


# held peaks and replaced retries

def placed_levels(case, nid2, rises):
    """set the lags of a dict to exact levels over the floor of their region"""
    def edit(block, regions, losses):
        for lag, rise in rises.items():
            if lag // LAGS == block:
                place_level(regions, nid2, lag % LAGS, case.model.floor[nid2].level() + rise)
    return edit


def over_floor(rise):
    """the power of a cell whose peak lies rise levels over the floor"""
    return FLOOR_SHARE * 2.0 ** (rise / 256)


def case_strongest_before_arming(rng):
    """the cell's own peak comes first and leaves its entry under the threshold, and a weaker
    peak at a wrong hypothesis in the next bin lifts the metric over it"""
    case = Case("strongest_before_arming", rng, dispatch=0x4000)
    case.run()
    own_rise, wrong_rise = 1400, 1200
    own = Cell(2, at_lag(12, 61), over_floor(own_rise))
    wrong = Cell(2, at_lag(12, 65), over_floor(wrong_rise), hyp=4)
    case.edit = placed_levels(case, 2, {lag_of(own): own_rise, lag_of(wrong): wrong_rise})
    case.burst(0, [own, wrong], before=6, length=12)
    case.stop()
    case.answer_all(reported)
    case.check()

    first, second = cm.metric_of(own_rise, 0), cm.metric_of(wrong_rise, 0)
    total = cm.metric_add(first, second)
    require(second < first <= case.cfg["dispatch"] < total,
            "the own peak alone lies under the threshold, and the weaker peak lifts the sum over it")
    require(len(case.model.dispatched) == 1, "the cell is dispatched once (%d)" % len(case.model.dispatched))
    d = case.model.dispatched[0]
    history = updates_of(case, 2, d["tag"] % 16)
    require([(u["occurrence"], u["metric"]) for u, _, _ in history[:2]] ==
            [(own.position, first), (wrong.position, second)], "both peaks update the entry, the own one first")
    (_, _, created), (_, _, armed) = history[:2]
    require(created.state == cm.WAITING and (created.timing, created.hyp, created.peak) == (own.position, 2, first),
            "the waiting entry holds the own peak")
    require(armed.state == cm.ARMED and (armed.timing, armed.hyp, armed.peak) == (own.position, 2, first),
            "the entry armed by the weaker peak keeps the own peak")
    require((d["coarse_timing"], d["coarse_cfo"], d["metric"]) == (own.position, 0, total),
            "the request carries the own peak and the sum of both metrics")
    return case


def case_later_occurrence(rng):
    """an entry left under the threshold by one burst is armed by a weaker peak at another
    hypothesis in the next, which belongs to a later occurrence and takes the request, and an
    even weaker peak 2 x SEARCH_MERGE after it belongs to the same occurrence; the SSB-rate
    timing wraps at 2^32 between the two bursts"""
    case = Case("later_occurrence", rng, dispatch=0x4000, merge=16)
    case.run()
    period = case.cfg["period"]
    held_rise, later_rise, last_rise = 1400, 1200, 1100
    block = (1 << 24) - 40
    held = Cell(1, at_lag(block, 36), over_floor(held_rise))
    later = Cell(1, at_lag(block, 28), over_floor(later_rise), hyp=4)
    last = Cell(1, at_lag(block, 44), over_floor(last_rise), hyp=0)
    case.edit = placed_levels(case, 1, {lag_of(held): held_rise, lag_of(later) + period // 2: later_rise,
                                        lag_of(last) + period // 2: last_rise})
    case.burst(0, [held], before=4, length=8)
    require(case.model.dispatched == [], "the first burst leaves the entry under the threshold")
    entry = entry_at(case, 1, held.position)
    first = cm.metric_of(held_rise, 0)
    require(entry.state == cm.WAITING and (entry.hyp, entry.peak) == (2, first), "the waiting entry holds its peak")
    case.burst(1, [later, last], before=4, length=8)
    case.stop()
    case.answer_all(reported)
    case.check()

    second, third = cm.metric_of(later_rise, 0), cm.metric_of(last_rise, 0)
    total = cm.metric_add(cm.metric_add(first, second), third)
    require(third < second < first <= case.cfg["dispatch"] < cm.metric_add(first, second),
            "a weaker peak lifts the sum over the threshold")
    require(last.position - later.position == 2 * case.cfg["merge"] and
            abs(lag_of(last) - lag_of(held)) * 2 <= case.cfg["merge"] and lag_of(later) // 32 != lag_of(last) // 32,
            "the last peak lies 2 x SEARCH_MERGE after the later one, both within SEARCH_MERGE of the entry")
    require(len(case.model.dispatched) == 1, "the cell is dispatched once (%d)" % len(case.model.dispatched))
    d = case.model.dispatched[0]
    history = updates_of(case, 1, d["tag"] % 16)
    require(len(history) == 3, "three updates of the entry (%d)" % len(history))
    require(history[0][0]["occurrence"] > history[1][0]["occurrence"], "the timing wraps between the bursts")
    update, before, after = history[1]
    require(before.state == cm.WAITING and before.peak == first and update["metric"] == second and
            after.state == cm.ARMED and (after.timing, after.hyp, after.peak) == (update["occurrence"], 4, second),
            "the weaker peak of the later occurrence replaces the held peak and arms the entry")
    update, before, after = history[2]
    require(update["metric"] == third and (after.timing, after.hyp, after.peak) == (before.timing, 4, second),
            "the last peak belongs to the same occurrence and leaves the held peak")
    require((d["coarse_timing"], d["coarse_cfo"], d["metric"]) == ((later.position + period) & MASK32, 4096, total),
            "the request carries the later occurrence")
    return case


def case_retry_replaced(rng):
    """list 2 full with entries in flight, queued and awaiting a retry, 23 to 26 dB over the
    floor, and a peak 37 dB over it at a new phase that takes the weakest retry entry"""
    case = Case("retry_replaced", rng, cfar=0x1400, dominance=60, budget=1, slots=8)
    case.run()

    # 16 cells two per block, the levels shuffled so that entries in flight lie on both sides
    # of the retries
    rises = [int(round(cm.LEVEL_PER_DB * (23.0 + 3.0 * k / 15))) for k in (7, 12, 2, 14, 9, 0, 11, 4,
                                                                         15, 1, 6, 13, 3, 10, 5, 8)]
    cells = [Cell(2, at_lag(10 + i // 2, (40, 100)[i % 2]), over_floor(rise)) for i, rise in enumerate(rises)]
    newcomer_rise = 37 * cm.LEVEL_PER_DB
    newcomer = Cell(2, at_lag(20, 60), over_floor(newcomer_rise), hyp=3)
    placed = {lag_of(c): rise for c, rise in zip(cells, rises)}
    placed[lag_of(newcomer)] = newcomer_rise
    case.edit = placed_levels(case, 2, placed)
    seen = {}

    # the first three candidates fail their identity once the 16 entries are requested
    def after_block():
        if case.last_block == 19:
            require(len(case.model.dispatched) == case.slots and len(case.model.queue) == 16 - case.slots,
                    "eight candidates in flight and eight queued")
            case.answer(lambda k, d: {"code": cm.END_IDENTITY} if k < 3 else None)
            case.check()
            seen["before"] = (case.model.retired, case.model.pending, case.model.retired_count,
                              len(case.model.queue), case.model.outstanding)
            seen["list"] = [copy.copy(e) for e in case.model.lists[2]]
        if case.last_block == 21:
            case.check()
            seen["after"] = (case.model.retired, case.model.pending, case.model.retired_count)
    burst_to(case, 0, cells + [newcomer], 3, 22, after_block)
    case.stop()
    case.answer_all(reported)
    case.check()

    listed = seen["list"]
    states = [e.state for e in listed]
    require(states.count(cm.BUSY) == 13 and states.count(cm.RETRY) == 3,
            "13 entries busy and 3 awaiting a retry")
    require(seen["before"] == (0, 3, 3, 5, 8), "RETIRED counts the three pending retries, "
            "with five requests queued and eight candidates in flight (%s)" % (seen["before"],))
    retrying = [e for e in listed if e.state == cm.RETRY]
    weakest = retrying[-1]
    require(any(e.state == cm.BUSY and e.metric < weakest.metric for e in listed) and
            any(e.state == cm.BUSY and e.metric > retrying[0].metric for e in listed),
            "entries in flight lie on both sides of the retries")
    require(all(cm.metric_of(1955, 0) <= e.metric <= cm.metric_of(2210, 0) for e in listed),
            "every entry holds a peak 23 to 26 dB over the floor")
    replaced = [u for u in case.model.updates if u["occurrence"] == newcomer.position]
    require(len(replaced) == 1, "the newcomer is applied once")
    before, after = replaced[0]["before"], replaced[0]["after"]
    require(before[weakest.id].state == cm.RETRY and after[weakest.id].state == cm.ARMED and
            after[weakest.id].timing == newcomer.position and
            all(after[e.id] == before[e.id] for e in retrying[:2]),
            "the newcomer takes the weakest retry entry, and the other retries are kept")
    require(seen["after"] == (1, 2, 3), "the abandoned retry counts as retired, so RETIRED is unchanged")
    at = dispatches_at(case, newcomer.position)
    require(len(at) == 1, "the newcomer is dispatched")
    d = case.model.dispatched[at[0]]
    require((d["tag"], d["coarse_cfo"], d["metric"], d["retry"]) ==
            (32 + weakest.id, 2048, cm.metric_of(newcomer_rise, 0), 0),
            "the newcomer leaves with the tag of the replaced entry and its own metric")
    require(not any(d["retry"] for d in case.model.dispatched), "no retry falls due in the burst")
    return case


def case_peak_reset(rng):
    """entries requested at a flush and answered stale or dropped, whose next peak of the same
    occurrence, weaker and at another hypothesis, gives the next request its timing"""
    case = Case("peak_reset", rng)
    case.run()
    stale = Cell(0, at_lag(12, 126), over_floor(2550))
    dropped = Cell(1, at_lag(12, 125), over_floor(2550))
    stale_next = Cell(0, at_lag(13, 2), over_floor(2125), hyp=3)
    dropped_next = Cell(1, at_lag(13, 1), over_floor(2125), hyp=0)
    burst_to(case, 0, [stale, dropped], 3, 12)
    case.stop()
    first = list(case.model.dispatched)
    require(sorted(d["coarse_timing"] for d in first) == sorted([stale.position, dropped.position]),
            "the flush requests both entries")
    case.answer(lambda k, d: {"created": 0} if d["nid2"] == 0 else {"code": cm.END_DROPPED})
    case.check()
    waiting = [entry_at(case, c.nid2, c.position) for c in (stale, dropped)]
    require(all(e.state == cm.WAITING and e.peak == 0 for e in waiting), "both entries wait with no peak held")

    # the blocks after the flush carry the rest of the occurrence
    case.run()
    case.settle()
    for block in range(13, 17):
        case.last_block = block
        case.send_block(block, [stale_next, dropped_next])
    case.stop()
    case.answer_all(reported)
    case.check()

    later = case.model.dispatched[2:]
    require(len(later) == 2, "each entry is dispatched again (%d)" % len(later))
    for old, new in ((stale, stale_next), (dropped, dropped_next)):
        update = [u for u in case.model.updates if u["occurrence"] == new.position]
        require(len(update) == 1, "the next peak is applied")
        ident = [i for i, e in update[0]["before"].items() if e.state == cm.WAITING][0]
        require(0 < new.position - old.position <= 2 * case.cfg["merge"] and
                update[0]["metric"] < first[0]["metric"] and update[0]["metric"] < first[1]["metric"],
                "the next peak is weaker and of the same occurrence")
        require(update[0]["after"][ident].timing == new.position, "the next peak gives the entry its timing")
        d = [d for d in later if d["nid2"] == new.nid2]
        require(len(d) == 1 and (d[0]["coarse_timing"], d[0]["coarse_cfo"]) ==
                (new.position, ((new.hyp - 2) * 2048) & 0xFFFFF),
                "the next request carries the later peak of the same occurrence")
    return case


def main():
    out = sys.argv[1]
    mode = sys.argv[2]
    rng = np.random.default_rng(20240611)
    if mode == "short":
        cases = [case_two_cells(rng), case_r4(rng), case_retries(rng),
                 case_wrap(rng, "search_index_wrap", 1 << 33), case_reset(rng), case_clipped_pair(rng),
                 case_clipped_deep(rng), case_ceiling(rng), case_strongest(rng, "strongest_bins", "bins"),
                 case_strongest_before_arming(rng), case_retry_replaced(rng)]
    else:
        cases = [case_two_cells(rng), case_dominance(rng), case_sidelobes(rng), case_slots(rng),
                 case_r4(rng), case_stale(rng), case_retries(rng),
                 case_wrap(rng, "ssb_index_wrap", 1 << 32), case_wrap(rng, "search_index_wrap", 1 << 33),
                 case_clear_waiting(rng), case_retry_after_jump(rng), case_early(rng), case_budget(rng), case_reset(rng)]
        for seed in range(6):
            cases.append(case_random(rng, "random%d" % seed, 5))
        cases.append(case_power_up(rng))
        cases.append(case_ssb_span(rng))
        cases.append(case_own_survivors(rng))
        cases.append(case_second_strong(rng))
        cases.append(case_clipped(rng, "clipped_0", False, 8, 4))
        cases.append(case_clipped(rng, "clipped_window", True, 8, 3))
        cases.append(case_clipped_deep(rng))
        cases.append(case_clipped_pair(rng))
        cases.append(case_clipped_bin(rng))
        cases.append(case_clipped_edge(rng, "clipped_16255", [7] * (LAGS - 1) + [6], 42, False))
        cases.append(case_clipped_edge(rng, "clipped_16256", [7] * LAGS, 255, True))
        cases.append(case_floor_far(rng))
        for seed in range(3):
            cases.append(case_random(rng, "random_clipped%d" % seed, 5, seed))
        cases.append(case_ceiling(rng))
        for layout in ("bins", "blocks", "first", "tie"):
            cases.append(case_strongest(rng, "strongest_" + layout, layout))
        cases.append(case_armed_late(rng, "armed_late", 15, 112, (1, 2)))
        cases.append(case_armed_late(rng, "armed_merge200", 200, 55, (2, 3)))
        cases.append(case_armed_flush(rng))
        cases.append(case_armed_done(rng))
        cases.append(case_accumulate(rng))
        cases.append(case_align(rng))
        cases.append(case_strongest_before_arming(rng))
        cases.append(case_later_occurrence(rng))
        cases.append(case_retry_replaced(rng))
        cases.append(case_peak_reset(rng))
    for case in cases:
        case.finish()
    with open(out, "w") as f:
        f.write("%d\n" % len(cases))
        for case in cases:
            f.write(case.text())
            print("%-10s %3d dispatches, %2d checks, %4d blocks" % (
                case.name, len(case.model.dispatched), case.checks, case.blocks_sent))


if __name__ == "__main__":
    main()
