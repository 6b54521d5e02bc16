"""Tracking jobs: the window of every cell and period, issue order and the timing rule."""

from dataclasses import dataclass

from . import ingress, jobs
from .cand import END_ABORTED, END_DROPPED, END_FREQ, END_IDENTITY, END_REPORTED
from .chain import Candidate

CP = 18
SYMBOL = 274
SSB_LAST = 1077
DRIFT_LIMIT = 63
FIRST_PERIOD_MARGIN = 96
OPEN_LEAD = 32
LATE_LIMIT = 32
INDEX_MASK = 0xFFFF_FFFF
TIME_MASK = (1 << 48) - 1
HALF_RANGE_48 = 1 << 47
CLOCK_KHZ = 368_640
SETUP_START_CYCLES = 8
SETUP_CELL_CYCLES = 100
BURST_SAMPLES = 16
# a candidate ends within the latency target after its window, and the
# sequencer's next turn for the cell follows its end
TURN_CYCLES = 24576


class ScheduleError(Exception):
    pass


def signed32(value):
    value &= INDEX_MASK
    return value - (1 << 32) if value >> 31 else value


def signed48(value):
    value &= TIME_MASK
    return value - (1 << 48) if value >> 47 else value


def input_samples(job, cycles):
    """Input samples that the stream of a job carries in a number of cycles, rounded up.

    The stream carries 256 x SCS x 2^D samples per second. A source that has
    been idle may run ahead of that by one burst of 8 beats (BURST_SAMPLES).
    """
    rate = jobs.SCS_KHZ[job.scs] * 256 << job.dec_stages
    return -(-cycles * rate // CLOCK_KHZ)


@dataclass
class CellState:
    index: int
    nid: int
    ssb_index: int
    cfo: int
    expected: int
    periods_done: int = 0
    drift: int = 0
    reported_last: bool = False
    turn: int = None


class Schedule:
    """Candidates of a tracking job in issue order, fed back with each outcome.

    start_low and start_high bound the timebase at the job start. Cell c is set
    up within 8 + 100 (c + 1) cycles after that, and its first period must be
    the same for every timebase in the range.
    """

    def __init__(self, job, ssb_table, half_range, start_low, start_high):
        self.job = job
        self.half_range = half_range
        self.stages = job.dec_stages
        self.delay = ingress.group_delay(self.stages)
        self.warmup = ingress.warmup_samples(self.stages)
        self.period = 19200 << (job.period_code + job.mu + self.stages)
        self.turn_samples = input_samples(job, TURN_CYCLES) + BURST_SAMPLES
        self.skipped = 0
        self.last_sample = 0
        self.cells = []
        for number, cell in enumerate(job.cells):
            base = (cell.half_frame + (ssb_table[cell.ssb_index] << self.stages)) & TIME_MASK
            setup_low = start_low
            setup_high = start_high + input_samples(job, SETUP_START_CYCLES + SETUP_CELL_CYCLES * (number + 1))
            for t0 in (setup_low, setup_high):
                if abs(cell.half_frame - t0) >= HALF_RANGE_48:
                    raise ScheduleError(f"job {job.job_id} cell {number}: HALF_FRAME {cell.half_frame} is not "
                                        f"within 2^47 input samples of the timebase {t0}")
            first_low = self.first_period(base, setup_low)
            first_high = self.first_period(base, setup_high)
            if first_low != first_high:
                raise ScheduleError(
                    f"job {job.job_id} cell {number}: the first period is {first_low} or {first_high} "
                    f"depending on when the cell is set up (timebase {setup_low} to {setup_high})")
            self.cells.append(CellState(number, cell.nid, cell.ssb_index, cell.cfo,
                                        expected=(base + first_low * self.period) & TIME_MASK))

    def first_period(self, base, start):
        bound = start + ((SYMBOL + self.half_range) << self.stages) + self.warmup - self.delay + FIRST_PERIOD_MARGIN
        distance = signed48(base - bound)
        if distance >= 0:
            return 0
        return -(distance // self.period)

    def window(self, expected):
        coarse = ((expected + self.delay) >> self.stages) & INDEX_MASK
        return coarse, coarse - CP - self.half_range, coarse + SSB_LAST + self.half_range

    def open_time(self, window_first):
        return ((window_first >> 8 << 8) << self.stages) - self.warmup - OPEN_LEAD

    def candidates(self):
        """Every candidate in the order in which its window completes."""
        while True:
            pending = []
            for cell in self.cells:
                while cell.periods_done < self.job.num_periods and self.late(cell):
                    self.skipped += 1
                    self.advance(cell, cell.expected, None)
                if cell.periods_done >= self.job.num_periods:
                    continue
                coarse, first, last = self.window(cell.expected)
                cand = Candidate(
                    coarse_timing=coarse,
                    coarse_cfo=cell.cfo,
                    nid2=cell.nid % 3,
                    nid_known=True,
                    nid=cell.nid,
                    ssb_index_known=True,
                    ssb_index=cell.ssb_index,
                    window_first=first,
                    window_last=last,
                    extra={"cell": cell.index, "slot": cell.index, "period": cell.periods_done,
                           "expected": cell.expected, "open_time": self.open_time(first)})
                pending.append(cand)
            if not pending:
                return
            # windows complete by ring word, lowest slot first within a word
            cand = min(pending, key=lambda c: (c.window_last >> 3, c.extra["slot"]))
            yield cand

    def late(self, cell):
        """Whether the next window of a cell has been open for too long when its turn comes."""
        if cell.turn is None:
            return False
        _, first, _ = self.window(cell.expected)
        opened = self.open_time(first)
        if cell.turn + self.turn_samples <= opened + LATE_LIMIT:
            return False
        if cell.turn > opened + LATE_LIMIT:
            return True
        raise ScheduleError(f"job {self.job.job_id} cell {cell.index}: the window of period {cell.periods_done} "
                            f"opens at {opened}, which may have passed when the previous period ends")

    def outcome(self, cand, fine_timing):
        """Advance the cell after its candidate ends; fine_timing is None unless reported."""
        cell = self.cells[cand.extra["cell"]]
        self.advance(cell, cand.extra["expected"], fine_timing)
        # the next turn comes after the completion of this window, by up to turn_samples
        cell.turn = cand.window_last << self.stages
        self.last_sample = max(self.last_sample, cell.turn)

    def advance(self, cell, expected, fine_timing):
        if fine_timing is None:
            cell.expected = expected + self.period + cell.drift
            cell.reported_last = False
        else:
            measured = (fine_timing << self.stages) - self.delay
            error = signed32(measured - expected)
            if cell.reported_last:
                cell.drift = max(-DRIFT_LIMIT, min(DRIFT_LIMIT, cell.drift + (error >> 2)))
            cell.expected = expected + self.period + cell.drift + error
            cell.reported_last = True
        cell.expected &= TIME_MASK
        cell.periods_done += 1


@dataclass
class Entry:
    """One candidate of a tracking job with the end the chain gives it when nothing stops the job."""
    cand: Candidate
    code: int
    out: dict


class Timeline:
    """Ends of a tracking job's candidates under one timing bound, and what an abort or a failed write leaves.

    timing holds the cycle counts of the search model's bounds (fine_sync,
    demod, sss, dmrs, record), and samples converts cycles to input samples.
    The units take the candidates one at a time in issue order, which is the
    order of the entries.
    """

    def __init__(self, entries, stages, timing, samples, more=False):
        self.entries = entries
        self.more = more
        self.scale = 1 << stages
        self.timing = timing
        self.samples = samples
        self.times = self._times()

    def _times(self):
        free = {"fine": 0, "demod": 0, "sss": 0, "dmrs": 0, "record": 0}
        previous = {}
        times = []
        for entry in self.entries:
            cand = entry.cand
            cell = cand.extra["cell"]
            requested = max(cand.extra["open_time"], previous.get(cell, cand.extra["open_time"]))
            complete = max(cand.window_last * self.scale, requested) + self.samples(8)
            time = {"requested": requested, "complete": complete}
            end = complete
            if entry.code != END_DROPPED:
                end = free["fine"] = max(complete, free["fine"]) + self.samples(self.timing.fine_sync)
                if entry.code != END_FREQ:
                    free["demod"] = max(end, free["demod"]) + self.samples(self.timing.demod)
                    end = free["sss"] = max(free["demod"], free["sss"]) + self.samples(self.timing.sss)
                    if entry.code != END_IDENTITY:
                        end = free["dmrs"] = max(end, free["dmrs"]) + self.samples(self.timing.dmrs)
                        time["dmrs_end"] = end
                        if entry.code == END_REPORTED:
                            end = free["record"] = max(end, free["record"]) + self.samples(self.timing.record)
                            time["record_end"] = end
            time["end"] = end
            previous[cell] = end
            times.append(time)
        return times

    @property
    def decision(self):
        """When the job decides its completion with nothing stopping it."""
        if self.more:
            return float("inf")
        return max((time["end"] for time in self.times), default=0)

    def stop(self, start, abort_time=None, error=None):
        """Ends after an abort at abort_time or the failure error = (kind, report number, place).

        Returns a dict with the abort state (none, before, taken or after),
        the error state (none or taken), the end code of every entry (None
        when its window was never requested), the measurement state of each
        killed entry that may have taken its measurement, and the stop time.
        """
        codes = [entry.code for entry in self.entries]
        result = {"abort": "none", "error": "none", "codes": codes, "measured": {}, "stop": None}
        stop = None
        target = None
        if error is not None:
            kind, number, place = error
            reported = [n for n, entry in enumerate(self.entries) if entry.code == END_REPORTED]
            if number < len(reported):
                target = reported[number]
                time = self.times[target]
                at = {"early": time["dmrs_end"], "middle": (time["dmrs_end"] + time["record_end"]) // 2,
                      "late": time["record_end"]}[place]
                stop = at
                result["error"] = "taken"
        if abort_time is not None:
            if abort_time < start:
                result["abort"] = "before"
            elif abort_time >= self.decision or (stop is not None and abort_time >= stop):
                result["abort"] = "after"
            else:
                result["abort"] = "taken"
                result["error"] = "none"
                target = None
                stop = abort_time
        if stop is None:
            return result
        result["stop"] = stop
        # no window is requested after the cycle that follows the stop, and the kill comes two cycles after it
        kill = stop + self.samples(2)
        for number, time in enumerate(self.times):
            if time["requested"] > stop + self.samples(1):
                codes[number] = None
            elif number == target:
                codes[number] = END_ABORTED
                result["measured"][number] = "commit" if error[0] == "record" else "maybe"
            elif time["end"] >= kill:
                codes[number] = END_ABORTED
                if "dmrs_end" in time and kill >= time["dmrs_end"]:
                    result["measured"][number] = "maybe"
        return result
