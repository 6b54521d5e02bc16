"""Peak and candidate manager: noise floor, CFAR, dominance mask, sorted lists and outcomes."""

from collections import deque
from dataclasses import dataclass

import numpy as np

from .pss import align

LAGS = 128
BINS = 4
BIN_LAGS = 32
NUM_NID2 = 3
ENTRIES = 16
QUEUE_DEPTH = 48
MASK32 = 0xFFFF_FFFF
POWER_MAX = MASK32
# metric code {exponent[7:0], mantissa[15:0]} standing for mantissa x 2^exponent
METRIC_MANTISSA_BITS = 16
METRIC_EXP_MAX = 255
METRIC_CODE_MAX = (METRIC_EXP_MAX << METRIC_MANTISSA_BITS) | ((1 << METRIC_MANTISSA_BITS) - 1)
CELLS_MAX = 255
RETIRED_MAX = 65535
LEVEL_PER_DB = 85
LEVEL_MAX = 65535
WINDOW_BEFORE = 17
WINDOW_AFTER = 4
SHADOW_DB = 3
# kept amplitude of an unclipped window in 1/128 sample, and its level
CLIP_FULL = 128 * 128
CLIP_FULL_LEVEL = 256 * 14
RETRY_LEAD = 512
SEARCH_DELAY = 27
CFO_STEP = 2048
CFO_MASK = (1 << 20) - 1
METRIC_OFFSET = 2048
# an armed entry waits for the peaks within 2 x MERGE after its armed peak; at a
# scan the peaks of the block just completed start at Q - 283
ARMED_LEAD = 284

# ff_end_e
END_REPORTED, END_FREQ, END_IDENTITY, END_DMRS, END_DUPLICATE, END_DROPPED, END_ABORTED = range(7)

EMPTY, WAITING, ARMED, BUSY, RETRY, CONFIRMED, RETIRED = (
    "empty", "waiting", "armed", "busy", "retry", "confirmed", "retired")
REPLACEABLE = (EMPTY, WAITING, RETRY, CONFIRMED, RETIRED)


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def level(power, exp):
    """lambda(P, E): base-2 logarithm in Q8 with a linear fraction."""
    power = int(power)
    if power <= 0:
        return 0
    top = power.bit_length() - 1
    fraction = ((power << (31 - top)) >> 23) % 256
    return 256 * (2 * int(exp) + top) + fraction


def clip_raise(loss):
    """R(D): the fall of a correlation peak whose window kept 16,384 - D of 16,384, in levels."""
    if not 0 <= loss < CLIP_FULL:
        raise ValueError(f"clip loss {loss} out of range")
    return 2 * (CLIP_FULL_LEVEL - level(CLIP_FULL - loss, 0))


def metric_code(value):
    """The metric code of a Q8.8 value: exact below 2^16, else its 16 leading bits."""
    value = int(value)
    if value < 0:
        raise ValueError("negative metric")
    exponent = max(0, value.bit_length() - METRIC_MANTISSA_BITS)
    if exponent > METRIC_EXP_MAX:
        return METRIC_CODE_MAX
    return (exponent << METRIC_MANTISSA_BITS) | (value >> exponent)


def metric_value(code):
    """The Q8.8 value that a metric code stands for."""
    return (int(code) & ((1 << METRIC_MANTISSA_BITS) - 1)) << (int(code) >> METRIC_MANTISSA_BITS)


def metric_add(a, b):
    """a (+) b: the exact sum of two metric codes, truncated to the format."""
    return metric_code(metric_value(a) + metric_value(b))


def metric_of(peak_level, floor_level):
    """Power over the floor in Q8.8 from two levels, as a metric code."""
    mu = peak_level - floor_level + METRIC_OFFSET
    if mu < 0:
        return 0
    return metric_code(((256 + mu % 256) << (mu >> 8)) >> 8)


def scaled(value, shift):
    """value x 2^shift rounded toward zero, for value >= 0, saturated to 32 bits."""
    value = value << shift if shift >= 0 else value >> -shift
    return min(value, POWER_MAX)


def greater(a, b):
    """a > b for (P, E) pairs, exactly."""
    return a[0] << (2 * a[1]) > b[0] << (2 * b[1])


@dataclass
class Entry:
    id: int
    state: str = EMPTY
    metric: int = 0
    peak: int = 0
    phase: int = 0
    timing: int = 0
    hyp: int = 0
    retries: int = 0
    exclude: int = 0
    exclude_nid1: int = 0


@dataclass
class Peak:
    nid2: int
    lag: int
    power: int
    exp: int
    hyp: int
    floor_level: int


class Floor:
    def __init__(self):
        self.value = 0
        self.exp = 0
        self.valid = False

    def thresholds(self, exp, cfar):
        """(T, C) in units of 4^exp."""
        if not self.valid:
            return None, POWER_MAX
        shift = 2 * (self.exp - exp)
        return scaled(self.value * cfar, shift - 8), scaled(self.value, shift + 1)

    def level(self):
        return level(self.value, self.exp)

    def update(self, mean, exp):
        if not self.valid:
            if mean == 0:
                return
            self._set(mean, exp)
            return
        top = max(self.exp, exp)
        old = int(align(self.value, top - self.exp))
        if old == 0:
            # the floor lies under the resolution of the region, which leaves it as it is
            return
        new = int(align(mean, top - exp))
        self._set(old - (old >> 4) + (new >> 4), top)

    def _set(self, value, top):
        zeros = 32 - value.bit_length()
        steps = min(top, zeros >> 1)
        self.value = value << (2 * steps)
        self.exp = top - steps
        self.valid = True


class CandModel:
    """Bit-accurate candidate manager at the level of blocks, takes and outcomes."""

    floor_type = Floor
    level = staticmethod(level)
    metric_of = staticmethod(metric_of)
    metric_add = staticmethod(metric_add)
    greater = staticmethod(greater)
    level_per_db = LEVEL_PER_DB
    power_type = int
    array_type = np.int64

    @staticmethod
    def mean(total):
        return total >> 7

    def __init__(self, cfar, dispatch, dominance, merge, period, budget, cells_wanted):
        self.cfar = int(cfar)
        self.dispatch_threshold = int(dispatch)
        self.dominance = int(dominance)
        self.merge = int(merge)
        self.period = int(period)
        self.budget = int(budget)
        self.cells_wanted = int(cells_wanted)
        self.dispatched = []
        self.outstanding = 0
        self.cells = 0
        self.retired = 0
        self.queue = deque()
        self.lists = []
        self.floor = []
        self.peaks = []
        self.start()

    # job and raster point
    def start(self):
        self.cells = 0
        self.retired = 0
        self._reset_search()

    def clear(self):
        self.retired = min(RETIRED_MAX, self.retired + self.pending)
        self._reset_search()

    def _reset_search(self):
        self.lists = [[Entry(i) for i in range(ENTRIES)] for _ in range(NUM_NID2)]
        self.floor = [self.floor_type() for _ in range(NUM_NID2)]
        self.queue.clear()
        self.last_index = None
        self.phase = 0
        self._clear_sequence()

    def _clear_sequence(self):
        self.waiting = None
        self.tails = [None] * NUM_NID2
        self.history = []
        self.survivors = []
        self.broken = True

    # counts
    @property
    def done(self):
        return self.cells_wanted != 0 and self.cells >= self.cells_wanted

    @property
    def pending(self):
        retrying = sum(entry.state == RETRY for entries in self.lists for entry in entries)
        queued = sum(request["retry"] for request in self.queue)
        return retrying + queued

    @property
    def retired_count(self):
        return min(RETIRED_MAX, self.retired + self.pending)

    # blocks
    def stop(self):
        """run_i low between blocks."""
        self.flush()

    def block(self, index, regions, run=True, clip_loss=0):
        """One block of three regions (exp, power[128], hyp[128]) in N_ID2 order.

        clip_loss holds, per lag or for every lag at once, the clip loss of the lag's window.
        """
        index = int(index) & MASK32
        if not run:
            self.flush()
            return
        contiguous = (not self.broken and self.last_index is not None
                      and index == (self.last_index + LAGS) & MASK32)
        if not contiguous:
            self.flush()
        if self.last_index is None:
            self.phase = 0
        else:
            self.phase = (self.phase + 2 * ((index - self.last_index) & MASK32)) % self.period
        self.last_index = index

        loss = np.zeros(LAGS, dtype=np.int64) + np.asarray(clip_loss, dtype=np.int64)
        raised = np.array([clip_raise(int(value)) for value in loss], dtype=np.int64)
        current = {"index": index, "phase": self.phase, "position": len(self.history),
                   "raise": raised,
                   "bins": [[None] * BINS for _ in range(NUM_NID2)]}
        maxima = [0] * BINS
        for nid2, (exp, power, hyp) in enumerate(regions):
            power = np.asarray(power, dtype=self.array_type)
            hyp = np.asarray(hyp, dtype=np.int64)
            self._region(current, nid2, int(exp), power, hyp)
            # every lag enters its bin maximum at its raised level
            for lag in range(LAGS):
                number = lag // BIN_LAGS
                maxima[number] = max(maxima[number],
                                     self.raised_level(self.level(self.power_type(power[lag]), exp), int(raised[lag])))
        self.history.extend(maxima)
        self.survivors.extend([0] * BINS)

        if self.waiting is not None:
            self._judge(self.waiting, len(self.history))
        self._scan(((index + LAGS) * 2) & MASK32)
        self.waiting = current
        self.broken = False

    def _region(self, current, nid2, exp, power, hyp):
        floor = self.floor[nid2]
        threshold, clip = floor.thresholds(exp, self.cfar)
        floor_level = floor.level() if floor.valid else 0
        if threshold is None:
            passes = np.zeros(LAGS, dtype=bool)
        else:
            passes = power > threshold

        # the last lag of the previous region of this N_ID2
        tail = self.tails[nid2]
        first = (self.power_type(power[0]), exp)
        if tail is not None:
            if tail["candidate"] and not self.greater(first, (tail["power"], tail["exp"])):
                self._keep(tail["block"], tail["peak"])

        # lags 0 to 126 with both neighbours known
        rising = np.ones(LAGS, dtype=bool)
        rising[1:] = power[1:] > power[:-1]
        if tail is not None:
            rising[0] = self.greater(first, (tail["power"], tail["exp"]))
        holding = np.zeros(LAGS, dtype=bool)
        holding[:-1] = power[:-1] >= power[1:]
        for lag in np.flatnonzero(passes & rising & holding):
            self._keep(current, Peak(nid2, int(lag), self.power_type(power[lag]), exp, int(hyp[lag]), floor_level))
        last = LAGS - 1
        self.tails[nid2] = {
            "power": self.power_type(power[last]), "exp": exp, "block": current,
            "candidate": bool(passes[last] and rising[last]),
            "peak": Peak(nid2, last, self.power_type(power[last]), exp, int(hyp[last]), floor_level)}

        total = self.power_type(np.minimum(power, clip).sum())
        floor.update(self.mean(total), exp)

    @staticmethod
    def _keep(block, peak):
        bins = block["bins"][peak.nid2]
        number = peak.lag // BIN_LAGS
        held = bins[number]
        if held is None or peak.power > held.power or (peak.power == held.power and peak.lag < held.lag):
            bins[number] = peak

    def flush(self):
        if self.waiting is not None:
            for nid2 in range(NUM_NID2):
                tail = self.tails[nid2]
                if tail is not None and tail["candidate"]:
                    self._keep(tail["block"], tail["peak"])
            self._judge(self.waiting, len(self.history))
            self._scan_flush()
        self._clear_sequence()

    def _judge(self, block, known):
        """Dominance test of a block's peaks and the list updates of the survivors."""
        position = block["position"]
        passed = [[None] * BINS for _ in range(NUM_NID2)]

        # bins in order, so the survivor maxima before bin q are known when it is judged
        for number in range(BINS):
            q = position + number
            low = max(0, q - WINDOW_BEFORE)
            high = min(known, q + WINDOW_AFTER + 1)
            behind = max(self.survivors[low:q], default=0)
            window = max(self.history[q:high] + [behind])
            for nid2 in range(NUM_NID2):
                peak = block["bins"][nid2][number]
                if peak is None:
                    continue
                peak_level = self.level(peak.power, peak.exp)
                raised_level = self.raised_level(peak_level, int(block["raise"][peak.lag]))
                if raised_level + self.level_per_db * self.dominance >= window:
                    passed[nid2][number] = (peak, peak_level)

                    # a survivor far under an earlier one (a cell's own SSS or PBCH) casts no shadow
                    if raised_level + self.level_per_db * SHADOW_DB >= behind:
                        self.survivors[q] = max(self.survivors[q], raised_level)

        survivors = [kept for row in passed for kept in row if kept is not None]
        self.peaks = survivors
        for peak, peak_level in survivors:
            self._update(block, peak, peak_level)

    @staticmethod
    def raised_level(peak_level, raised):
        return min(peak_level + raised, LEVEL_MAX)

    # lists
    def _update(self, block, peak, peak_level):
        entries = self.lists[peak.nid2]
        phase = (block["phase"] + 2 * peak.lag - SEARCH_DELAY) % self.period
        occurrence = (2 * (block["index"] + peak.lag) - SEARCH_DELAY) & MASK32
        metric = self.metric_of(peak_level, peak.floor_level)
        chosen = None
        for position, entry in enumerate(entries):
            if entry.state == EMPTY:
                continue
            distance = abs(phase - entry.phase)
            if distance <= self.merge or self.period - distance <= self.merge:
                chosen = position
                entry.metric = self.metric_add(entry.metric, metric)
                later = ((occurrence - entry.timing) & MASK32) > 2 * self.merge
                if entry.state in (WAITING, ARMED) and (metric > entry.peak or later):
                    entry.timing = occurrence
                    entry.hyp = peak.hyp
                    entry.peak = metric
                break
        if chosen is None:
            candidates = [position for position, entry in enumerate(entries) if entry.state in REPLACEABLE]
            if not candidates:
                return
            position = candidates[-1]
            entry = entries[position]
            if entry.state != EMPTY and metric <= entry.metric:
                return
            if entry.state == RETRY:
                # the abandoned retry counts as retired, as at a clear
                self.retired = min(RETIRED_MAX, self.retired + 1)
            entry.state = WAITING
            entry.metric = metric
            entry.phase = phase
            entry.timing = occurrence
            entry.hyp = peak.hyp
            entry.peak = metric
            entry.retries = 0
            entry.exclude = 0
            chosen = position
        entry = entries.pop(chosen)
        target = chosen
        while target > 0 and (entries[target - 1].state == EMPTY or entries[target - 1].metric < entry.metric):
            target -= 1
        entries.insert(target, entry)
        if entry.state == WAITING and entry.metric > self.dispatch_threshold and not self.done:
            entry.state = ARMED

    def _request(self, nid2, entry, retry):
        if len(self.queue) >= QUEUE_DEPTH:
            raise AssertionError("request queue overflow")
        self.queue.append({"nid2": nid2, "id": entry.id, "metric": entry.metric, "retry": retry})

    def _scan(self, q):
        if self.done:
            return
        armed_q = q - 2 * self.merge - ARMED_LEAD
        for nid2, entries in enumerate(self.lists):
            for entry in entries:
                if entry.state == ARMED and signed32(armed_q - entry.timing) >= 0:
                    entry.state = BUSY
                    self._request(nid2, entry, 0)
                elif entry.state == RETRY and signed32(q + RETRY_LEAD - entry.timing) >= 0:
                    entry.state = BUSY
                    self._request(nid2, entry, 1)

    def _scan_flush(self):
        """The scan that ends a flush: every armed entry is requested, no retry."""
        if self.done:
            return
        for nid2, entries in enumerate(self.lists):
            for entry in entries:
                if entry.state == ARMED:
                    entry.state = BUSY
                    self._request(nid2, entry, 0)

    def find(self, tag):
        nid2, ident = divmod(int(tag), ENTRIES)
        for entry in self.lists[nid2]:
            if entry.id == ident:
                return nid2, entry
        raise KeyError(tag)

    # sequencer side
    def offer(self):
        """The dispatch offered now as a dict of the fields of ff_dispatch_t, or None."""
        if not self.queue or self.done:
            return None
        request = self.queue[0]
        nid2, entry = self.find(ENTRIES * request["nid2"] + request["id"])
        return {
            "tag": ENTRIES * nid2 + entry.id,
            "nid2": nid2,
            "coarse_timing": entry.timing,
            "coarse_cfo": ((entry.hyp - 2) * CFO_STEP) & CFO_MASK,
            "metric": request["metric"],
            "retry": request["retry"],
            "exclude_valid": entry.exclude,
            "exclude_nid1": entry.exclude_nid1,
        }

    def take_one(self):
        """The sequencer takes the offered dispatch."""
        dispatch = self.offer()
        if dispatch is None:
            raise AssertionError("no dispatch offered")
        self.queue.popleft()
        self.dispatched.append(dispatch)
        self.outstanding += 1
        return dispatch

    def take(self, slots):
        """Dispatches that a sequencer with this many free slots takes now."""
        while self.outstanding < slots and self.offer() is not None:
            self.take_one()

    def outcome(self, tag, created, code, nid1=0, second_valid=0, second_nid1=0, second_dominant=0):
        nid2, entry = self.find(tag)
        if entry.state != BUSY:
            raise AssertionError(f"outcome for tag {tag} in state {entry.state}")
        self.outstanding -= 1
        reported = bool(created) and code == END_REPORTED
        if reported:
            self.cells = min(CELLS_MAX, self.cells + 1)
        if entry.exclude:
            entry.state = CONFIRMED
            entry.exclude = 0
        elif not created:
            entry.state = WAITING
            entry.peak = 0
        elif code == END_REPORTED:
            if second_valid and second_dominant:
                entry.state = RETRY
                entry.timing = (entry.timing + self.period) & MASK32
                entry.exclude = 1
                entry.exclude_nid1 = int(nid1)
            else:
                entry.state = CONFIRMED
        elif code in (END_IDENTITY, END_DMRS):
            if entry.retries < self.budget:
                entry.state = RETRY
                entry.timing = (entry.timing + self.period) & MASK32
                entry.retries += 1
            else:
                entry.state = RETIRED
                self.retired = min(RETIRED_MAX, self.retired + 1)
        else:
            entry.state = WAITING
            entry.peak = 0


class FloorFloat(Floor):
    """Noise floor without rounding, as an absolute power."""

    def thresholds(self, exp, cfar):
        if not self.valid:
            return None, float("inf")
        unit = 4.0 ** (self.exp - exp)
        return self.value * unit * cfar / 256.0, 2.0 * self.value * unit

    def level(self):
        return level_float(self.value, self.exp)

    def update(self, mean, exp):
        mean = mean * 4.0 ** exp
        if not self.valid:
            if mean > 0:
                self.value, self.exp, self.valid = mean, 0, True
            return
        value = self.value * 4.0 ** self.exp
        self.value, self.exp = value - value / 16.0 + mean / 16.0, 0
        self.valid = self.value > 0


def level_float(power, exp):
    """256 log2 of the power, unrounded."""
    return 256.0 * (np.log2(power) + 2 * exp) if power > 0 else 0.0


def metric_float(peak_level, floor_level):
    """Power over the floor in Q8.8 units, unrounded, with the lower clamp of the bit-accurate metric."""
    mu = peak_level - floor_level + METRIC_OFFSET
    if mu < 0:
        return 0.0
    return 2.0 ** (mu / 256.0)


class CandFloat(CandModel):
    """The same manager on exact powers: no levels, no rounded floor, exact decibels.

    Regions carry float powers with exponent 0. Metrics accumulate exactly.
    """

    floor_type = FloorFloat
    level = staticmethod(level_float)
    metric_of = staticmethod(metric_float)
    level_per_db = 256.0 * np.log2(10.0) / 10.0
    power_type = float
    array_type = float

    @staticmethod
    def metric_add(a, b):
        return a + b

    @staticmethod
    def greater(a, b):
        return a[0] * 4.0 ** a[1] > b[0] * 4.0 ** b[1]

    @classmethod
    def raised_level(cls, peak_level, raised):
        return peak_level + raised * cls.level_per_db / LEVEL_PER_DB

    @staticmethod
    def mean(total):
        return total / 128.0
