"""Search jobs: raster points, periods, search intervals, dispatches, candidates and outcomes.

The PSS search, the candidate manager and the candidate path are bit-accurate.
Where an outcome depends on cycle timing (which block is the first or last of
an interval, when a candidate ends relative to a block), the job is simulated
under the earliest, a middle and the latest timing the specification allows,
and the model stops with an error when the results differ. An abort is taken
at both ends of its own bracket under the earliest and the latest timing. A
failed soft-bit or record write is placed at the DMRS end of its candidate and
at the time its record would have become visible, under the same timings.
"""

import heapq
from dataclasses import dataclass, replace

import numpy as np

from . import cand, ingress, pss
from .chain import END_DMRS_FAIL, END_FREQ_FAIL, END_IDENTITY_FAIL, END_REPORTED, Candidate, process
from .tracking import INDEX_MASK, signed32

CP = 18
SSB_LAST = 1077
SYMBOL = 274
SLOTS = 8
BLOCK = 256
SEARCH_BLOCK = 128
INGRESS_TAIL = 1024
WARM_SPAN = 8192
SETUP_MARGIN = 256
SEARCH_BATCH = 64
DOMINANCE_LIMIT = 51
CYCLES_PER_SAMPLE = {0: 96, 1: 48, 3: 12, 4: 6}
SETUP_CYCLES = (8, 16)
# the run level follows the timebase compare by a few cycles, and a burst of
# beats can carry several samples in those cycles
EDGE_SAMPLES = 12
# search samples leave the ingress a few tens of cycles after their input sample
PRESENT_CYCLES = 64
# the kill mask covers every slot two cycles after the abort
KILL_CYCLES = 2

END_CODE = {END_REPORTED: cand.END_REPORTED, END_FREQ_FAIL: cand.END_FREQ,
            END_IDENTITY_FAIL: cand.END_IDENTITY, END_DMRS_FAIL: cand.END_DMRS}


class SearchError(Exception):
    pass


@dataclass(frozen=True)
class Timing:
    """Cycle counts of one timing bound."""
    name: str
    block_latency: int
    fine_sync: int
    demod: int
    sss: int
    dmrs: int
    record: int
    drain: int
    edge: bool
    second_metric: int = 0
    cell_timing: int = 0


# a passing search candidate waits up to 80 cycles for m_2 and up to the 1,500-cycle budget of the
# SSS detector's timing stage, which both start at the decision
FAST = Timing("earliest", block_latency=700, fine_sync=900, demod=600, sss=1400, dmrs=900, record=300,
              drain=0, edge=False, second_metric=0, cell_timing=900)
SLOW = Timing("latest", block_latency=2600, fine_sync=1500, demod=1500, sss=1500, dmrs=1500, record=3000,
              drain=3000, edge=True, second_metric=80, cell_timing=1500)
MIDDLE = Timing("middle", block_latency=1300, fine_sync=1200, demod=1000, sss=1450, dmrs=1200, record=1000,
                drain=1000, edge=False, second_metric=40, cell_timing=1150)


def dominance_ratio(dominance):
    """R(d) = round(2^16 x 10^(-d/10)) for d up to 51, else 0."""
    if dominance > DOMINANCE_LIMIT:
        return 0
    return int(np.floor(65536.0 * 10.0 ** (-dominance / 10.0) + 0.5))


def signed20(value):
    value &= (1 << 20) - 1
    return value - (1 << 20) if value >> 19 else value


@dataclass
class Point:
    number: int
    nco_step: int
    symbol_phase: int
    first_period: int = 0


class SearchJob:
    """Everything of one search job that does not depend on cycle timing."""

    def __init__(self, block_model, job, settings, headroom):
        self.model = block_model
        self.job = job
        self.settings = settings
        self.headroom = headroom
        self.stages = job.dec_stages
        self.scale = 1 << self.stages
        self.delay = ingress.group_delay(self.stages)
        self.warmup = ingress.warmup_samples(self.stages)
        self.period = job.period_input_samples()
        self.period_ssb = self.period >> self.stages
        self.lead = 512 * self.scale + self.warmup + 32
        self.tail = 768 * self.scale + self.delay
        self.cycles_per_sample = CYCLES_PER_SAMPLE[job.scs]
        self.regions = {}
        self.clip_loss = {}
        regs = block_model.registers
        self.cfar = regs.get("SEARCH_CFAR") & 0xFFFF
        self.dispatch = regs.get("SEARCH_DISPATCH") & 0xFFFF
        self.dominance = regs.get("SEARCH_DOMINANCE") & 0xFF
        self.merge = regs.get("SEARCH_MERGE") & 0xFF
        self.ratio = dominance_ratio(self.dominance)
        self.chains = {}

    def samples(self, cycles):
        """Input samples in a number of cycles at the job's rate, rounded up."""
        return -(-cycles * self.scale // self.cycles_per_sample)

    def point(self, number):
        nco = (self.job.nco_step + number * self.job.raster_nco_step) & INDEX_MASK
        phase = (self.job.symbol_phase + number * self.job.raster_phase_step) & 0xFFFF
        return Point(number, nco - (1 << 32) if nco >> 31 else nco, phase)

    def first_period(self, setup):
        """S_0 for a point set up at timebase setup."""
        bound = setup + self.lead + SETUP_MARGIN
        start = self.job.start
        if bound <= start:
            return start
        m = -(-(bound - start) // self.period)
        return start + m * self.period

    def intervals(self, first):
        """Search runs of a point as (on, off) in input samples, merged where they meet."""
        runs = []
        for k in range(self.job.num_periods):
            start = first + k * self.period
            if self.job.job_type == 1:
                window, length = start, self.period
            else:
                window, length = start + self.scale * self.job.window_offset, self.scale * self.job.window_length
            on, off = window - self.lead, window + length + self.tail
            if runs and on <= runs[-1][1]:
                runs[-1] = (runs[-1][0], off)
                continue
            runs.append((on, off))
        return runs

    def point_job(self, point):
        return self.point_job_of(self.job, point)

    @staticmethod
    def point_job_of(job, point):
        return replace(job, nco_step=point.nco_step, symbol_phase=point.symbol_phase)

    def block_regions(self, point, block, run_start=None):
        """PSS search output of block b (SSB-rate block number, unwrapped).

        None when a dropped beat leaves a gap in the frame of the block, so the
        PSS search does not process it. With a dropped beat near the block the
        ingress is run from run_start, because a gap in its warm-up moves its
        first presented block.
        """
        begin = self._batch_begin(block)
        origin = None
        if run_start is not None and self.model.stream.drops_between(min(begin, run_start), self._batch_end(block)):
            origin = run_start
        key = (point.number, origin, block)
        if key not in self.regions:
            self._compute(point, block, origin)
        return self.regions[key]

    def block_clip_loss(self, point, block, run_start=None):
        """Per-lag clip loss of the windows of a block that block_regions gave."""
        begin = self._batch_begin(block)
        origin = None
        if run_start is not None and self.model.stream.drops_between(min(begin, run_start), self._batch_end(block)):
            origin = run_start
        return self.clip_loss[(point.number, origin, block)]

    def _batch_begin(self, block):
        begin = (block - 1) * BLOCK * self.scale - self.warmup - 2 * BLOCK * self.scale
        return max(begin - begin % 2, 0)

    def _batch_end(self, block):
        return (block + SEARCH_BATCH + 1) * BLOCK * self.scale + 2

    def _compute(self, point, block, origin):
        # a batch of blocks from one ingress run that starts well before them
        stream = self.model.stream
        begin = self._batch_begin(block) if origin is None else origin - origin % 2
        end = self._batch_end(block)
        if begin < 0:
            raise SearchError(f"job {self.job.job_id}: block {block} is too close to the stream start")
        if (block + 1) * BLOCK * self.scale > stream.length:
            raise SearchError(f"job {self.job.job_id}: the search runs past the stream ({stream.length} input "
                              f"samples) at block {block}")
        end = min(end, stream.length - stream.length % 2)
        out = ingress.run(stream.samples[:, begin:end], begin, self.stages, point.nco_step, self.job.exp_floor,
                          self.headroom, stream.antennas, received=stream.received(begin, end))
        index = out["search_index"]
        if index.size == 0:
            raise SearchError(f"job {self.job.job_id}: no search samples around block {block}")
        lowest = block if origin is None else begin // (BLOCK * self.scale)
        numbers, positions, missing = [], [], []
        for number in range(lowest, block + SEARCH_BATCH + 1):
            low = (number - 1) * SEARCH_BLOCK
            high = low + 2 * SEARCH_BLOCK - 1
            if high > int(index[-1]):
                break
            position = int(np.searchsorted(index, low))
            # the frame is processed only when both of its blocks arrive without a gap
            if (position + 2 * SEARCH_BLOCK <= index.size and index[position] == low
                    and index[position + 2 * SEARCH_BLOCK - 1] == high):
                numbers.append(number)
                positions.append(position)
            else:
                missing.append(number)
        if block not in numbers and block not in missing:
            raise SearchError(f"job {self.job.job_id}: block {block} lies past the end of the stream")
        if origin is None and block in missing:
            raise SearchError(f"job {self.job.job_id}: the ingress did not present block {block} whole")
        for number in missing:
            self.regions[(point.number, origin, number)] = None
        if not numbers:
            return
        exps = out["search_exp"]
        mant = out["search_mantissa"]
        clips = out["search_clip"]
        prev_exp, prev_mant, cur_exp, cur_mant = [], [], [], []
        for low in positions:
            prev_exp.append(int(exps[low]))
            cur_exp.append(int(exps[low + SEARCH_BLOCK]))
            prev_mant.append(mant[:, :, low:low + SEARCH_BLOCK])
            cur_mant.append(mant[:, :, low + SEARCH_BLOCK:low + 2 * SEARCH_BLOCK])
        power, hyp, exp = pss.process_blocks(np.array(prev_exp), np.stack(prev_mant), np.array(cur_exp),
                                             np.stack(cur_mant))
        for row, number in enumerate(numbers):
            self.regions[(point.number, origin, number)] = [(int(exp[row, n]), power[row, n], hyp[row, n])
                                                             for n in range(pss.NUM_NID2)]
            low = positions[row]
            self.clip_loss[(point.number, origin, number)] = pss.lag_clip_loss(clips[low:low + 2 * SEARCH_BLOCK])

    def run(self, start_low, start_high, abort=None, error=None):
        """Records, soft bits and counts, checked for agreement over the timing bounds.

        abort is None or the (earliest, latest) timebase at which the block
        takes an ABORT request. error is None or (kind, number): the job's
        cell record of that number, counted from 0, fails on its soft bits
        (kind soft) or on its own write (kind record).
        """
        if abort is not None:
            low, high = abort
            places = [None] * 5 if error is None else ["early", "late", "middle", "early", "late"]
            corners = [(FAST, low, places[0]), (FAST, high, places[1]), (MIDDLE, (low + high) // 2, places[2]),
                       (SLOW, low, places[3]), (SLOW, high, places[4])]
        elif error is not None:
            corners = [(FAST, None, "early"), (FAST, None, "late"), (MIDDLE, None, "middle"),
                       (SLOW, None, "early"), (SLOW, None, "late")]
        else:
            corners = [(FAST, None, None), (MIDDLE, None, None), (SLOW, None, None)]
        results = [Simulation(self, timing, start_low, start_high, abort_time,
                              None if place is None else (*error, place)).run()
                   for timing, abort_time, place in corners]
        first = results[0]
        if error is not None and any(result.abort == "taken" for result in results):
            raise SearchError(f"job {self.job.job_id}: the model does not combine an abort and a bus error "
                              f"in one job")
        for (timing, abort_time, place), other in zip(corners[1:], results[1:]):
            difference = first.compare(other)
            if difference:
                at = "" if abort_time is None else f", abort at {abort_time}"
                at += "" if place is None else f", bus error {place}"
                raise SearchError(f"job {self.job.job_id}: the outcome depends on cycle timing "
                                  f"({difference} under the {timing.name} timing{at})")
        first.merge_slots(results[1:])
        first.merge_measured(results[1:])
        first.end = min(result.end for result in results)
        first.end_high = max(result.end for result in results)
        return first

    def chain(self, candidate, run_start):
        """Ring window and candidate path of one candidate, computed once per job."""
        point = candidate.extra["point"]
        key = (point.number, candidate.window_first, candidate.window_last, candidate.coarse_timing,
               candidate.coarse_cfo, candidate.nid2, candidate.exclude_nid1, run_start)
        if key not in self.chains:
            job = self.point_job(point)
            settings = replace(self.settings, symbol_phase=job.symbol_phase)
            held = self.model.stream.window(job, self.headroom, candidate.window_first, candidate.window_last,
                                            run_start=run_start)
            out = None
            if held["status"] != "dropped":
                out = process(held["re"], held["im"], held["exp"], held["first"], candidate, settings)
            self.chains[key] = (held["status"], held["saturated"], out)
        return self.chains[key]


class Result:
    def __init__(self):
        self.counts = {"created": 0, "reported": 0, "failed": 0, "duplicate": 0, "dropped": 0,
                       "aborted": 0, "retired": 0, "skipped": 0}
        self.reports = []
        # candidates that reached the measurement engine: reported, or killed after it had taken them
        self.measured = []
        # every candidate created, with the times of its take and its end
        self.created = []
        self.notes = []
        self.end = 0
        self.saturated = 0
        self.overrun = 0
        # the abort request against this job: none, before its start, taken, or after its decision
        self.abort = "none"
        # the failed write of a cell record: none or taken
        self.error = "none"

    def key(self):
        return [(r["nid"], r["timing"], r["cfo"], r["issb"], r["tag"]) for r in self.reports]

    def compare(self, other):
        if self.abort != other.abort:
            return f"the abort falls {self.abort} against {other.abort}"
        if self.error != other.error:
            return f"the bus error is {self.error} against {other.error}"
        if self.counts != other.counts:
            return f"counts {self.counts} against {other.counts}"
        if self.key() != other.key():
            return "the reported candidates differ"
        return ""

    @staticmethod
    def candidate_key(candidate):
        return (candidate.extra["point"].number, candidate.extra["coarse"], candidate.extra["tag"])

    def merge_slots(self, others):
        """Mask a SLOT that the runs give differently or that a timing between the runs could change.

        The slot of a take depends on which candidates have ended by then. The
        runs place every take and end at fixed corners, so a take and another
        candidate's end whose ranges over the runs overlap can fall either way,
        and so can a take while a candidate of uncertain slot is live.
        """
        runs = [self] + others
        spans = {}
        for result in runs:
            for candidate in result.created:
                span = spans.setdefault(self.candidate_key(candidate),
                                        {"slots": set(), "taken": [], "ended": []})
                span["slots"].add(candidate.extra["slot"])
                span["taken"].append(candidate.extra["taken_at"])
                span["ended"].append(candidate.extra.get("ended_at", float("inf")))
        order = sorted(spans, key=lambda key: min(spans[key]["taken"]))
        uncertain = set()
        for key in order:
            span = spans[key]
            low, high = min(span["taken"]), max(span["taken"])
            if len(span["slots"]) > 1:
                uncertain.add(key)
                continue
            for other, other_span in spans.items():
                if other == key:
                    continue
                end_low, end_high = min(other_span["ended"]), max(other_span["ended"])
                if end_low <= high and low <= end_high:
                    uncertain.add(key)
                    break
                if other in uncertain and min(other_span["taken"]) <= high and low <= end_high:
                    uncertain.add(key)
                    break
        for number, report in enumerate(self.reports):
            if (any(o.reports[number]["slot"] != report["slot"] for o in others)
                    or self.candidate_key(report["cand"]) in uncertain):
                report["slot"] = None

    def merge_measured(self, others):
        """A killed candidate that took its measurement under every bound commits it, else it may have."""
        states = {}
        order = []
        for result in [self] + others:
            for event in result.measured:
                if event["key"] not in states:
                    states[event["key"]] = []
                    order.append(event)
                states[event["key"]].append(event["state"])
        merged = []
        for event in sorted(order, key=lambda e: e["seq"]):
            seen = states[event["key"]]
            state = event["state"]
            if state != "report":
                state = "commit" if len(seen) == 1 + len(others) and set(seen) == {"commit"} else "maybe"
            merged.append(dict(event, state=state))
        self.measured = merged


class Simulation:
    """One pass over the job under one timing bound. Times are timebase values (input samples)."""

    def __init__(self, search, timing, start_low, start_high, abort_time=None, error=None):
        self.search = search
        self.job = search.job
        self.timing = timing
        self.start = start_high if timing.edge else start_low
        self.abort_time = abort_time
        # (kind, record number, place of the failure between the DMRS end and the record)
        self.error = error
        self.records_started = 0
        self.aborted = False
        self.result = Result()
        self.manager = cand.CandModel(search.cfar, search.dispatch, search.dominance, search.merge,
                                      search.period_ssb, self.job.retry, self.job.cells_wanted)
        self.slots = [None] * SLOTS
        self.events = []
        self.sequence = 0
        self.stage_free = {"fine": 0, "demod": 0, "sss": 0, "sss_time": 0, "sss_out": 0, "dmrs": 0, "record": 0}
        self.table = []
        self.claims = {}
        # later candidates whose duplicate decision waits for the end of an earlier one
        self.waiters = {}
        self.reported = 0
        self.early = False
        self.point = None
        self.intervals = []
        self.runs = []
        self.current_run = None
        self.previous_run = None
        self.cut = None

    # time
    def cycles(self, count):
        return self.search.samples(count)

    def ssb_now(self, time):
        return time // self.search.scale

    def push(self, time, kind, item):
        self.sequence += 1
        heapq.heappush(self.events, (time, self.sequence, kind, item))

    @property
    def present(self):
        """Delay of a search sample after its input sample, 0 under the latest timing."""
        return 0 if self.timing.edge else self.cycles(PRESENT_CYCLES)

    @property
    def edge(self):
        return EDGE_SAMPLES if self.timing.edge else 0

    # job
    def run(self):
        if self.abort_time is not None and self.abort_time < self.start:
            # no job is active, so the request is discarded
            self.result.abort = "before"
            self.abort_time = None
        setup = self.start + self.cycles(SETUP_CYCLES[1] if self.timing.edge else SETUP_CYCLES[0])
        self.grid_origin = None
        for number in range(self.job.raster_count):
            if self.early or self.aborted:
                break
            point = self.search.point(number)
            self.point = point
            if number:
                self.manager.clear()
            first = self.search.first_period(setup)
            if self.grid_origin is None:
                self.grid_origin = first
            point.first_period = first
            setup = self.run_point(point, first)
        if self.abort_time is not None and not self.aborted:
            self.result.abort = "after"
        self.result.counts["retired"] = self.manager.retired_count
        self.result.end = setup
        return self.result

    def run_point(self, point, first):
        self.intervals = self.search.intervals(first)
        self.runs = []
        self.current_run = None
        self.previous_run = None
        self.push(self.intervals[0][0] + self.edge, "interval", 0)
        while True:
            last_time = self.drain()
            if self.aborted:
                tail = INGRESS_TAIL * self.search.scale if self.timing.edge else 0
                return max(last_time, self.cut + tail) + self.cycles(self.timing.drain)
            end = max(last_time, self.runs[-1]["stop"]) + self.cycles(self.timing.drain)
            if self.abort_time is None or self.abort_time >= end:
                return end
            # the abort comes while the point drains, before the job decides
            self.abort(self.abort_time)

    def open_interval(self, now, number):
        """The PSS search starts the interval; the ingress starts with it or is still running."""
        search = self.search
        on, off = self.intervals[number]
        stop = off + self.edge
        run = self.current_run
        # the earliest timing lets the ingress stop sooner, the latest keeps it running longer
        slack = {FAST.name: -EDGE_SAMPLES, SLOW.name: EDGE_SAMPLES}.get(self.timing.name, 0)
        if run is not None and now <= run["stop"] + slack:
            run["stop"] = max(run["stop"], stop + INGRESS_TAIL * search.scale)
            first_block = -(-(now - self.present) // (BLOCK * search.scale))
            self.result.notes.append(f"the ingress runs on into the interval at {on}")
        else:
            run = {"start": now, "stop": stop + INGRESS_TAIL * search.scale}
            self.runs.append(run)
            self.previous_run = self.current_run
            self.current_run = run
            first_block = -(-(now + search.warmup) // (BLOCK * search.scale))
        last_block = ((stop - self.present - 1) // search.scale - (BLOCK - 2)) // BLOCK
        # the first block after the run rises has no history and is not processed
        for block in range(first_block + 1, last_block + 1):
            time = (BLOCK * block + BLOCK - 2) * search.scale + self.cycles(self.timing.block_latency)
            self.push(time, "block", (block, run["start"]))
        flush = (BLOCK * last_block + BLOCK - 2) * search.scale + self.cycles(self.timing.block_latency + 8)
        self.push(max(flush, stop), "stop", None)
        if number + 1 < len(self.intervals):
            self.push(self.intervals[number + 1][0] + self.edge, "interval", number + 1)

    def drain(self):
        """Process events until none is left; returns the time of the last."""
        now = 0
        while self.events:
            time = self.events[0][0]
            if self.abort_time is not None and not self.aborted and self.abort_time <= time:
                self.abort(self.abort_time)
                continue
            time, _, kind, item = heapq.heappop(self.events)
            now = max(now, time)
            if kind == "interval":
                if not self.aborted:
                    self.open_interval(now, item)
            elif kind == "block":
                self.block(item)
            elif kind == "stop":
                self.manager.stop()
            elif kind == "issue":
                self.issue(now, item)
            elif kind == "sss":
                self.sss_exit(now, item)
            elif kind == "end":
                self.end(now, *item)
            elif kind == "kill":
                self.kill(now)
            elif kind == "bus_error":
                self.bus_error(now, item)
            self.take(now)
        return now

    def block(self, item):
        block, run_start = item
        if self.early:
            return
        if self.cut is not None and (BLOCK * block + BLOCK - 2) * self.search.scale + self.present >= self.cut:
            # the abort cut the block short, so the PSS search abandons it
            return
        regions = self.search.block_regions(self.point, block, run_start)
        if regions is None:
            self.result.notes.append(f"block {block} not processed after a dropped beat")
            return
        loss = self.search.block_clip_loss(self.point, block, run_start)
        self.manager.block((SEARCH_BLOCK * (block - 1)) & INDEX_MASK, regions, clip_loss=loss)

    # abort and bus error
    def abort(self, now, reason="abort"):
        """ABORT taken: every dispatch is refused, the interval is cut and the live slots are killed."""
        self.aborted = True
        self.cut = now
        if reason == "abort":
            self.result.abort = "taken"
        self.result.notes.append(f"{reason} taken at {now}")
        self.push(now + self.cycles(KILL_CYCLES), "kill", None)
        self.push(now + self.cycles(self.timing.block_latency + 8), "stop", None)

    def kill(self, now):
        for candidate in self.slots:
            if candidate is not None:
                self.end(now, candidate, cand.END_ABORTED)

    def bus_error(self, now, candidate):
        """A write of the candidate's soft bits or record failed: it ends as aborted and the job stops."""
        if candidate.extra.get("ended"):
            return
        # the record's fields come from the measurement, so a failed record write has taken it
        candidate.extra["measured"] = "commit" if self.error[0] == "record" else "maybe"
        self.end(now, candidate, cand.END_ABORTED)
        self.result.error = "taken"
        if not self.aborted:
            self.abort(now, reason="bus error")

    # dispatch
    def take(self, now):
        while not self.early:
            dispatch = self.manager.offer()
            if dispatch is None:
                return
            free = [slot for slot in range(SLOTS) if self.slots[slot] is None]
            if not free:
                return
            self.manager.take_one()
            self.evaluate(now, dispatch, free[0])

    def grid(self, time):
        """SSB-rate index g' of the latest period start at or before time."""
        search = self.search
        m = (time - self.grid_origin) // search.period
        return (self.grid_origin + m * search.period + search.delay) >> search.stages

    def phase(self, ssb_index):
        search = self.search
        return (ssb_index - ((self.grid_origin + search.delay) >> search.stages)) % search.period_ssb

    def covering_run(self, now, first, last):
        """The ingress run that presents the window whole after its warm-up, or None."""
        search = self.search
        block_start = (first >> 8) << 8
        for run, current in ((self.current_run, True), (self.previous_run, False)):
            if run is None:
                continue
            warm = (run["start"] + search.warmup + search.scale - 1 + 32) >> search.stages
            if current and run["start"] <= now < run["stop"]:
                if block_start >= warm or now - run["start"] >= WARM_SPAN * search.scale:
                    return run
            elif (block_start >= warm and last * search.scale < run["stop"]
                  and now - run["stop"] < WARM_SPAN * search.scale):
                return run
        return None

    def evaluate(self, now, dispatch, slot):
        search = self.search
        now_ssb = self.ssb_now(now)
        coarse = now_ssb + signed32(dispatch["coarse_timing"] - now_ssb)
        half = search.settings.half_range
        first = coarse - CP - half
        last = coarse + SSB_LAST + half
        offset = coarse - self.grid(now)
        reason = None
        run = None
        if self.early or self.aborted:
            reason = cand.END_ABORTED
        elif offset < -search.period_ssb or offset >= 2 * search.period_ssb:
            reason = cand.END_DROPPED
        elif search.job.job_type == 2 and not (
                search.job.window_offset <= self.phase(coarse) < search.job.window_offset + search.job.window_length):
            reason = cand.END_DROPPED
        else:
            run = self.covering_run(now, first, last)
            if run is None:
                reason = cand.END_DROPPED
        if reason is not None:
            self.result.notes.append(f"dispatch of tag {dispatch['tag']} at {coarse} refused")
            self.manager.outcome(dispatch["tag"], 0, reason)
            return
        # the ring keeps 16 blocks and answers stale when the first one is gone
        if (first >> 8) + 16 <= (now_ssb >> 8):
            self.result.notes.append(f"window of tag {dispatch['tag']} at {coarse} stale")
            self.manager.outcome(dispatch["tag"], 0, cand.END_DROPPED)
            return
        if run is self.current_run and now < run["stop"]:
            run["stop"] = max(run["stop"], last * search.scale + 2)
        self.result.counts["created"] += 1
        candidate = Candidate(
            coarse_timing=coarse & INDEX_MASK,
            coarse_cfo=signed20(dispatch["coarse_cfo"]),
            nid2=dispatch["nid2"],
            exclude_nid1=dispatch["exclude_nid1"] if dispatch["exclude_valid"] else -1,
            window_first=first,
            window_last=last,
            extra={"slot": slot, "tag": dispatch["tag"], "coarse": coarse, "run_start": run["start"],
                   "expected": coarse * search.scale - search.delay, "point": self.point})
        self.slots[slot] = candidate
        candidate.extra["taken_at"] = now
        self.result.created.append(candidate)
        ready = max(now, last * search.scale + self.cycles(8))
        self.push(ready, "issue", candidate)

    # candidate path
    def issue(self, now, candidate):
        if candidate.extra.get("ended"):
            return
        status, saturated, out = self.search.chain(candidate, candidate.extra["run_start"])
        self.result.saturated += saturated
        if status == "dropped":
            # the ring drops a window over a bad block when the window completes
            self.end(now, candidate, cand.END_DROPPED)
            return
        candidate.extra["out"] = out
        free = self.stage_free
        fine_end = max(now, free["fine"]) + self.cycles(self.timing.fine_sync)
        free["fine"] = fine_end
        if out["end"] == END_FREQ_FAIL:
            self.push(fine_end, "end", (candidate, cand.END_FREQ))
            return
        demod_end = max(fine_end, free["demod"]) + self.cycles(self.timing.demod)
        free["demod"] = demod_end
        sss_end = max(demod_end, free["sss"]) + self.cycles(self.timing.sss)
        free["sss"] = sss_end
        if out["end"] == END_IDENTITY_FAIL:
            self.push(sss_end, "end", (candidate, cand.END_IDENTITY))
            return

        # the timing stage starts at the decision while m_2 is formed, and results leave in acceptance order
        decision = sss_end
        if candidate.exclude_nid1 < 0:
            sss_end += self.cycles(self.timing.second_metric)
        if out.get("measured"):
            timing_end = max(decision, free["sss_time"]) + self.cycles(self.timing.cell_timing)
            free["sss_time"] = timing_end
            sss_end = max(sss_end, timing_end)
        sss_end = max(sss_end, free["sss_out"])
        free["sss_out"] = sss_end
        self.push(sss_end, "sss", candidate)

    def sss_exit(self, now, candidate):
        if candidate.extra.get("ended"):
            return
        search = self.search
        out = candidate.extra["out"]
        nid = out["sss"]["nid"]
        fine = candidate.extra["coarse"] + signed32(out["sync"]["fine_timing"] - candidate.extra["coarse"])
        phase = self.phase(fine)

        def same_cell(other):
            distance = abs(phase - other[1])
            return other[0] == nid and min(distance, search.period_ssb - distance) <= SYMBOL

        if any(same_cell(cell) for cell in self.table):
            self.push(now + 1, "end", (candidate, cand.END_DUPLICATE))
            return
        # a match with earlier candidates in flight is decided by their ends
        waits = {key for key, claim in self.claims.items() if same_cell(claim)}
        candidate.extra["waits"] = waits
        for key in waits:
            self.waiters.setdefault(key, []).append(candidate)
        self.claims[id(candidate)] = (nid, phase)
        free = self.stage_free
        dmrs_end = max(now, free["dmrs"]) + self.cycles(self.timing.dmrs)
        free["dmrs"] = dmrs_end
        if out["end"] == END_DMRS_FAIL:
            self.push(dmrs_end, "end", (candidate, cand.END_DMRS))
            return
        record_end = max(dmrs_end, free["record"]) + self.cycles(self.timing.record)
        free["record"] = record_end
        candidate.extra["record_seq"] = self.records_started
        candidate.extra["dmrs_end"] = dmrs_end
        self.records_started += 1
        if self.error is not None and candidate.extra["record_seq"] == self.error[1]:
            place = self.error[2]
            at = {"early": dmrs_end, "middle": (dmrs_end + record_end) // 2, "late": record_end}[place]
            self.push(at, "bus_error", candidate)
            return
        self.push(record_end, "end", (candidate, cand.END_REPORTED))

    def end(self, now, candidate, code):
        if candidate.extra.get("ended"):
            return
        candidate.extra["ended"] = True
        if now is not None:
            candidate.extra["ended_at"] = now
        out = candidate.extra.get("out", {})
        counts = self.result.counts
        claim = self.claims.pop(id(candidate), None)
        for later in self.waiters.pop(id(candidate), []):
            if later.extra.get("ended"):
                continue
            if code == cand.END_REPORTED:
                later.extra["waits"] = set()
                self.push(now + 1, "end", (later, cand.END_DUPLICATE))
            else:
                later.extra["waits"].discard(id(candidate))
        if code == cand.END_REPORTED:
            if candidate.extra.get("waits"):
                raise SearchError(f"job {self.job.job_id}: tag {candidate.extra['tag']} reported before the "
                                  f"earlier candidates it matched ended")
            counts["reported"] += 1
            self.reported += 1
            # the duplicate table holds every reported cell, at most CELLS_WANTED + 7 of them
            self.table.append(claim)
            if len(self.table) > self.job.cells_wanted + SLOTS - 1:
                raise SearchError(f"{len(self.table)} cells reported with CELLS_WANTED {self.job.cells_wanted}")
            self.result.reports.append({
                "cand": candidate, "out": out, "nid": out["sss"]["nid"], "issb": out["dmrs"]["issb"],
                "timing": out["sync"]["fine_timing"], "cfo": out["sync"]["cfo"] + out["dmrs"]["residual_cfo"],
                "tag": candidate.extra["tag"], "slot": candidate.extra["slot"]})
            self.measured(candidate, out, "report")
        elif code == cand.END_DUPLICATE:
            # the measurement engine holds a deferred candidate until its decision, so no duplicate is measured
            counts["duplicate"] += 1
        elif code == cand.END_DROPPED:
            counts["dropped"] += 1
            self.result.overrun += 1
        elif code == cand.END_ABORTED:
            counts["aborted"] += 1
            # a kill after the DMRS end may find the measurement already taken, unless the
            # candidate was still held for its duplicate decision
            state = candidate.extra.get("measured")
            if (state is None and now is not None and not candidate.extra.get("waits")
                    and now >= candidate.extra.get("dmrs_end", now + 1)):
                state = "maybe"
            if state is not None:
                self.measured(candidate, out, state)
        else:
            counts["failed"] += 1
        self.slots[candidate.extra["slot"]] = None
        identity = out.get("sss")
        fields = {"nid1": 0, "second_valid": 0, "second_nid1": 0, "second_dominant": 0}
        if identity is not None:
            metric = int(identity["sss_metric"])
            second = int(identity["second_metric"])
            fields = {"nid1": int(identity["nid"]) // 3, "second_valid": int(identity["second_valid"]),
                      "second_nid1": int(identity["second_nid1"]),
                      "second_dominant": int(bool(identity["second_valid"])
                                             and (second << 16) >= metric * self.search.ratio)}
        self.manager.outcome(candidate.extra["tag"], 1, code, **fields)
        wanted = self.job.cells_wanted
        if wanted and self.reported >= wanted:
            self.early = True

    def measured(self, candidate, out, state):
        key = (candidate.extra["point"].number, candidate.extra["coarse"], candidate.extra["tag"])
        self.result.measured.append({"key": key, "seq": candidate.extra["record_seq"], "cand": candidate,
                                     "out": out, "state": state, "slot": candidate.extra["slot"]})
