"""Tracking jobs: the window of every cell and period, issue order and the timing rule."""

from dataclasses import dataclass

from . import ingress
from .chain import Candidate

CP = 18
SYMBOL = 274
SSB_LAST = 1077
DRIFT_LIMIT = 63
FIRST_PERIOD_MARGIN = 96
OPEN_LEAD = 32
INDEX_MASK = 0xFFFF_FFFF


class ScheduleError(Exception):
    pass


def signed32(value):
    value &= INDEX_MASK
    return value - (1 << 32) if value >> 31 else value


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


class Schedule:
    """Candidates of a tracking job in issue order, fed back with each outcome.

    start_low and start_high bound the timebase at which the cells' schedules
    are set up; the first period of a cell must be the same for both.
    """

    def __init__(self, job, ssb_table, half_range, start_low, start_high):
        self.job = job
        self.half_range = half_range
        self.stages = job.dec_stages
        self.delay = ingress.group_delay(self.stages)
        self.warmup = ingress.warmup_samples(self.stages)
        self.period = 19200 << (job.period_code + job.mu + self.stages)
        self.skipped = 0
        self.cells = []
        for number, cell in enumerate(job.cells):
            base = cell.half_frame + (ssb_table[cell.ssb_index] << self.stages)
            first_low = self.first_period(base, start_low)
            first_high = self.first_period(base, start_high)
            if first_low != first_high:
                raise ScheduleError(
                    f"job {job.job_id} cell {number}: the first period is {first_low} or {first_high} "
                    f"depending on when the job starts (timebase {start_low} to {start_high})")
            self.cells.append(CellState(number, cell.nid, cell.ssb_index, cell.cfo,
                                        expected=(base + first_low * self.period) & ((1 << 48) - 1)))

    def first_period(self, base, start):
        bound = start + ((SYMBOL + self.half_range) << self.stages) + self.warmup - self.delay + FIRST_PERIOD_MARGIN
        if base >= bound:
            return 0
        return -((base - bound) // self.period)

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

    def outcome(self, cand, fine_timing):
        """Advance the cell after its candidate ends; fine_timing is None unless reported."""
        cell = self.cells[cand.extra["cell"]]
        expected = cand.extra["expected"]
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
        cell.expected &= (1 << 48) - 1
        cell.periods_done += 1
