"""Bit-accurate model of the candidate manager, from its specification."""

MASK32 = (1 << 32) - 1
SAT32 = MASK32
LAGS = 128
BIN_LAGS = 32
BINS = LAGS // BIN_LAGS
NUM_NID2 = 3
LIST_LEN = 16
HISTORY_BINS = 28
WINDOW_BEFORE = 17
WINDOW_AFTER = 4
DB_LOG2_Q8 = 85
RETRY_LEAD = 512
QUEUE_DEPTH = 48

END_REPORTED = 0
END_FREQ = 1
END_IDENTITY = 2
END_DMRS = 3
END_DUPLICATE = 4
END_DROPPED = 5
END_ABORTED = 6

EMPTY, WAITING, BUSY, RETRY, CONFIRMED, RETIRED = range(6)
STATE_NAMES = ["empty", "waiting", "busy", "retry", "confirmed", "retired"]
REPLACEABLE = (EMPTY, WAITING, CONFIRMED, RETIRED)


def level(p, e):
    if p == 0:
        return 0
    n = p.bit_length() - 1
    frac = ((p << (31 - n)) >> 23) & 0xFF
    return 256 * (2 * e + n) + frac


def align(v, d):
    if d == 0:
        return v
    return ((v >> (2 * d - 1)) + 1) >> 1


def shift(v, s):
    """v * 2^s rounded toward zero, saturated to 32 bits."""
    if s >= 0:
        return min(v << s, SAT32)
    return min(v >> (-s), SAT32)


def value_key(p, e):
    """exact order of p * 4^e"""
    if p == 0:
        return 0
    n = p.bit_length()
    return ((2 * e + n) << 32) | (p << (32 - n))


def signed32(v):
    v &= MASK32
    return v - (1 << 32) if v >> 31 else v


def peak_metric(lam_p, lam_f):
    mu = lam_p - lam_f + 2048
    if mu < 0:
        return 0
    if mu >= 4096:
        return 65535
    return ((256 + (mu & 0xFF)) << (mu >> 8)) >> 8


class Floor:
    def __init__(self):
        self.valid = False
        self.f = 0
        self.e = 0

    def thresholds(self, e, cfar):
        if not self.valid:
            return None, SAT32
        t = shift(self.f * cfar, 2 * (self.e - e) - 8)
        c = shift(self.f, 2 * (self.e - e) + 1)
        return t, c

    def set(self, n, x):
        if n == 0:
            self.valid = False
            return
        z = 32 - n.bit_length()
        j = min(x, z >> 1)
        self.f = n << (2 * j)
        self.e = x - j
        self.valid = True

    def update(self, mean, e):
        if not self.valid:
            if mean != 0:
                self.set(mean, e)
            return
        x = max(self.e, e)
        f1 = align(self.f, x - self.e)
        m1 = align(mean, x - e)
        self.set(f1 - (f1 >> 4) + (m1 >> 4), x)


class Entry:
    def __init__(self, ident):
        self.state = EMPTY
        self.ident = ident
        self.metric = 0
        self.phase = 0
        self.timing = 0
        self.hyp = 0
        self.retries = 0
        self.exclude = 0
        self.exclude_nid1 = 0

    def __repr__(self):
        return "%s id%d m%d ph%d t%d" % (STATE_NAMES[self.state], self.ident, self.metric,
                                          self.phase, self.timing)


class CandModel:
    def __init__(self, cfar, dispatch, dominance, merge, period, budget, cells_wanted):
        self.cfar = cfar
        self.dispatch_thr = dispatch
        self.dominance = dominance
        self.merge = merge
        self.period = period
        self.budget = budget
        self.cells_wanted = cells_wanted
        self.dispatched = []
        self.last_peaks = []
        self.start()

    # job and raster point
    def start(self):
        if getattr(self, "outstanding", 0):
            raise AssertionError("start with a dispatch outstanding")
        self.cells = 0
        self.retired = 0
        self.pending = 0
        self.outstanding = 0
        self._clear_lists()

    def clear(self):
        if self.outstanding:
            raise AssertionError("clear with a dispatch outstanding")
        self.retired = min(65535, self.retired + self.pending)
        self.pending = 0
        self._clear_lists()

    def _clear_lists(self):
        self.lists = [[Entry(i) for i in range(LIST_LEN)] for _ in range(NUM_NID2)]
        self.queue = []
        self.floors = [Floor() for _ in range(NUM_NID2)]
        self.have_phase = False
        self.phase = 0
        self.last_index = None
        self._reset_stream()

    def _reset_stream(self):
        self.contiguous_ok = False
        self.history = [0] * HISTORY_BINS
        self.tail = [None] * NUM_NID2
        self.open_bin = [None] * NUM_NID2
        self.pending_block = None

    @property
    def done(self):
        return self.cells_wanted != 0 and self.cells >= self.cells_wanted

    @property
    def retired_count(self):
        return min(65535, self.retired + self.pending)

    # stream
    def stop(self):
        if self.pending_block is not None:
            self._flush()

    def block(self, index, regions, run=True):
        if not run:
            self.stop()
            return
        contiguous = (self.contiguous_ok and self.last_index is not None and
                      index == (self.last_index + 128) & MASK32)
        if not contiguous and self.pending_block is not None:
            self._flush()
        if not self.have_phase:
            self.phase = 0
            self.have_phase = True
        else:
            step = ((index - self.last_index) & MASK32) >> 7
            self.phase = (self.phase + 256 * step) % self.period
        self.last_index = index
        self.contiguous_ok = True

        buf = {"index": index, "phase": self.phase, "peaks": [[None] * BINS for _ in range(NUM_NID2)],
               "floor_level": [0] * NUM_NID2}
        bin_max = [0] * BINS
        prev_buf = self.pending_block
        for n in range(NUM_NID2):
            e, power, hyp = regions[n]
            fl = self.floors[n]
            t, c = fl.thresholds(e, self.cfar)
            buf["floor_level"][n] = level(fl.f, fl.e) if fl.valid else 0
            total = 0
            for l in range(LAGS):
                p = power[l]
                passed = t is not None and p > t
                total += min(p, c)
                bin_max[l // BIN_LAGS] = max(bin_max[l // BIN_LAGS], level(p, e))
                key = value_key(p, e)
                tail = self.tail[n]
                if tail is not None:
                    # decide the previous lag now that its successor is known
                    if tail["cand"] and tail["key"] >= key:
                        self._bin_offer(n, tail)
                    if tail["lag"] % BIN_LAGS == BIN_LAGS - 1:
                        self._bin_close(n, tail["buf"], tail["lag"] // BIN_LAGS)
                    greater = key > tail["key"]
                else:
                    greater = True
                if l % BIN_LAGS == 0:
                    self._open(n, buf, l // BIN_LAGS)
                self.tail[n] = {"key": key, "cand": passed and greater, "lag": l, "p": p,
                                "e": e, "hyp": hyp[l], "buf": buf}
            fl.update(total >> 7, e)
        self._shift_history(bin_max)
        if prev_buf is not None:
            self._evaluate(prev_buf)
        self.pending_block = buf
        self._scan((2 * (index + 128)) & MASK32)

    def _bin_offer(self, n, lag):
        ob = self.open_bin[n]
        if ob is None or ob["buf"] is not lag["buf"] or ob["bin"] != lag["lag"] // BIN_LAGS:
            raise AssertionError("bin bookkeeping")
        if ob["best"] is None or lag["p"] > ob["best"]["p"]:
            ob["best"] = lag

    def _bin_close(self, n, buf, j):
        ob = self.open_bin[n]
        best = ob["best"] if ob is not None else None
        if best is not None:
            buf["peaks"][n][j] = {"lag": best["lag"], "hyp": best["hyp"],
                                  "level": level(best["p"], best["e"])}
        self.open_bin[n] = None

    def _open(self, n, buf, j):
        self.open_bin[n] = {"buf": buf, "bin": j, "best": None}

    def _shift_history(self, bins):
        # newest bin first
        self.history = [bins[3], bins[2], bins[1], bins[0]] + self.history[:HISTORY_BINS - 4]

    def _flush(self):
        for n in range(NUM_NID2):
            tail = self.tail[n]
            if tail is not None:
                if tail["cand"]:
                    self._bin_offer(n, tail)
                self._bin_close(n, tail["buf"], BINS - 1)
        self._shift_history([0] * BINS)
        self._evaluate(self.pending_block)
        self._reset_stream()

    def _evaluate(self, buf):
        # the evaluated block sits one block deep, bin j at history position 7 - j
        self.last_peaks = []
        for n in range(NUM_NID2):
            for j in range(BINS):
                pk = buf["peaks"][n][j]
                if pk is None:
                    continue
                m = 7 - j
                w = max(self.history[m - WINDOW_AFTER:m + WINDOW_BEFORE + 1])
                keep = pk["level"] + DB_LOG2_Q8 * self.dominance >= w
                lag = pk["lag"]
                r = peak_metric(pk["level"], buf["floor_level"][n])
                x = (buf["phase"] + 2 * lag - 27) % self.period
                n0 = (2 * (buf["index"] + lag) - 27) & MASK32
                self.last_peaks.append((n, lag, pk["level"], w, keep, r))
                if keep:
                    self._peak(n, x, r, n0, pk["hyp"])

    # lists
    def _peak(self, n, x, r, n0, hyp):
        lst = self.lists[n]
        target = None
        for pos, ent in enumerate(lst):
            if ent.state == EMPTY:
                continue
            d = abs(x - ent.phase)
            if d <= self.merge or self.period - d <= self.merge:
                target = pos
                break
        if target is not None:
            lst[target].metric = min(65535, lst[target].metric + r)
        else:
            cands = [pos for pos, ent in enumerate(lst) if ent.state in REPLACEABLE]
            if not cands:
                return
            w = cands[-1]
            ent = lst[w]
            if not (ent.state == EMPTY or r > ent.metric):
                return
            ent.state = WAITING
            ent.metric = r
            ent.phase = x
            ent.retries = 0
            ent.exclude = 0
            ent.exclude_nid1 = 0
            target = w
        ent = lst.pop(target)
        new = target
        while new > 0 and (lst[new - 1].state == EMPTY or lst[new - 1].metric < ent.metric):
            new -= 1
        lst.insert(new, ent)
        if ent.state == WAITING and ent.metric > self.dispatch_thr and not self.done:
            ent.state = BUSY
            ent.timing = n0
            ent.hyp = hyp
            self._request(n, ent, 0)

    def _request(self, n, ent, retry):
        if len(self.queue) >= QUEUE_DEPTH:
            raise AssertionError("request queue overflow")
        self.queue.append({"tag": 16 * n + ent.ident, "metric": ent.metric, "retry": retry})

    def _scan(self, q):
        if self.done:
            return
        for n in range(NUM_NID2):
            for ent in self.lists[n]:
                if ent.state == RETRY and signed32(q + RETRY_LEAD - ent.timing) >= 0:
                    ent.state = BUSY
                    self._request(n, ent, 1)

    def find(self, tag):
        n = tag >> 4
        for ent in self.lists[n]:
            if ent.ident == tag & 15:
                return n, ent
        raise AssertionError("tag not found")

    def take(self, slots):
        while self.queue and self.outstanding < slots and not self.done:
            req = self.queue.pop(0)
            n, ent = self.find(req["tag"])
            cfo = (ent.hyp - 2) * 2048
            self.dispatched.append({
                "tag": req["tag"], "nid2": n, "coarse_timing": ent.timing,
                "coarse_cfo": cfo & ((1 << 20) - 1), "metric": req["metric"],
                "retry": req["retry"], "exclude_valid": ent.exclude,
                "exclude_nid1": ent.exclude_nid1})
            if req["retry"]:
                self.pending -= 1
            self.outstanding += 1

    def outcome(self, tag, created, code, nid1=0, second_valid=0, second_nid1=0,
                second_dominant=0):
        n, ent = self.find(tag)
        if ent.state != BUSY:
            raise AssertionError("outcome for an entry that is not busy")
        self.outstanding -= 1
        reported = created and code == END_REPORTED
        if ent.exclude:
            ent.state = CONFIRMED
            ent.exclude = 0
            if reported:
                self.cells = min(255, self.cells + 1)
        elif not created:
            ent.state = WAITING
        elif code == END_REPORTED:
            self.cells = min(255, self.cells + 1)
            if second_valid and second_dominant:
                ent.state = RETRY
                ent.timing = (ent.timing + self.period) & MASK32
                ent.exclude = 1
                ent.exclude_nid1 = nid1
                self.pending += 1
            else:
                ent.state = CONFIRMED
        elif code in (END_IDENTITY, END_DMRS):
            if ent.retries < self.budget:
                ent.retries += 1
                ent.timing = (ent.timing + self.period) & MASK32
                ent.state = RETRY
                self.pending += 1
            else:
                ent.state = RETIRED
                self.retired = min(65535, self.retired + 1)
        else:
            ent.state = WAITING
