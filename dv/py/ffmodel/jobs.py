"""Job descriptors: fields, the malformed and unsupported checks."""

from dataclasses import dataclass, field

from .common import signed

INITIAL, NEIGHBOUR, TRACKING = 1, 2, 3
STATUS_DONE, STATUS_ABORTED, STATUS_MALFORMED, STATUS_UNSUPPORTED, STATUS_BUS_ERROR = range(5)

SCS_KHZ = {0: 15, 1: 30, 3: 120, 4: 240}
SCS_MU = {0: 0, 1: 1, 3: 3, 4: 4}
LMAX = {0: 4, 1: 8, 2: 64}
PERIOD_MS = {0: 5, 1: 10, 2: 20, 3: 40, 4: 80, 5: 160}
# the duplicate check of a search job holds this many reported cells
CELLS_WANTED_MAX = 32

# bits that carry a field, per word; every other bit is reserved
COMMON_FIELDS = {
    0: 0xFFFF_000F,
    1: 0xFF0F_1F77,
    2: 0xFFFF_FFFF,
    3: 0xFF0F_FFFF,
    4: 0xFFFF_FFFF,
    5: 0x0000_FFFF,
}
TRACKING_FIELDS = {6: 0x0000_000F}
for _cell in range(8):
    TRACKING_FIELDS[8 + 3 * _cell] = 0x003F_03FF
    TRACKING_FIELDS[9 + 3 * _cell] = 0xFFFF_FFFF
    TRACKING_FIELDS[10 + 3 * _cell] = 0xFFFF_FFFF
INITIAL_FIELDS = {6: 0x0000_FFFF, 7: 0xFFFF_FFFF, 8: 0x0000_FFFF}
NEIGHBOUR_FIELDS = {6: 0x00FF_FFFF, 7: 0x00FF_FFFF}
TYPE_FIELDS = {TRACKING: TRACKING_FIELDS, INITIAL: INITIAL_FIELDS, NEIGHBOUR: NEIGHBOUR_FIELDS}


@dataclass
class TrackedCell:
    nid: int
    ssb_index: int
    half_frame: int
    cfo: int


@dataclass
class Job:
    words: list
    ring_index: int
    job_type: int = 0
    job_id: int = 0
    scs: int = 0
    dec_stages: int = 0
    lmax_code: int = 0
    period_code: int = 0
    retry: int = 0
    num_periods: int = 0
    nco_step: int = 0
    symbol_phase: int = 0
    exp_floor: int = 0
    cells_wanted: int = 0
    start: int = 0
    cells: list = field(default_factory=list)
    raster_count: int = 0
    raster_nco_step: int = 0
    raster_phase_step: int = 0
    window_offset: int = 0
    window_length: int = 0
    status: int = STATUS_DONE
    reason: str = ""

    @property
    def mu(self):
        return SCS_MU[self.scs]

    @property
    def lmax(self):
        return LMAX[self.lmax_code]

    @property
    def period_ms(self):
        return PERIOD_MS[self.period_code]

    def period_input_samples(self):
        """P = period in ms x 3,840 x 2^mu x 2^D."""
        return self.period_ms * 3840 * (1 << self.mu) * (1 << self.dec_stages)

    @property
    def search(self):
        return self.job_type in (INITIAL, NEIGHBOUR)


def decode(words, ring_index, build):
    """Fields of a descriptor and the status it completes with if it cannot run."""
    words = [int(w) & 0xFFFF_FFFF for w in words] + [0] * (32 - len(words))
    job = Job(words=words, ring_index=ring_index)
    w0, w1, w3 = words[0], words[1], words[3]
    job.job_type = w0 & 0xF
    job.job_id = w0 >> 16
    job.scs = w1 & 0x7
    job.dec_stages = (w1 >> 4) & 0x7
    job.lmax_code = (w1 >> 8) & 0x3
    job.period_code = (w1 >> 10) & 0x7
    job.retry = (w1 >> 16) & 0xF
    job.num_periods = w1 >> 24
    job.nco_step = signed(words[2], 32)
    job.symbol_phase = w3 & 0xFFFF
    job.exp_floor = (w3 >> 16) & 0xF
    job.cells_wanted = w3 >> 24
    job.start = words[4] | (words[5] & 0xFFFF) << 32

    table_length = 64 if build["fr2"] else 8
    reasons = []
    if job.job_type not in TYPE_FIELDS:
        reasons.append("job type")
        fields_of_type = {}
    else:
        fields_of_type = TYPE_FIELDS[job.job_type]
    ignored = set()
    if job.job_type == TRACKING and 1 <= words[6] & 0xF <= 8:
        # words of the cells at and above NUM_CELLS are ignored entirely
        ignored = set(range(8 + 3 * (words[6] & 0xF), 32))
    for index in range(32):
        if index in ignored:
            continue
        allowed = COMMON_FIELDS.get(index, 0) | fields_of_type.get(index, 0)
        if words[index] & ~allowed & 0xFFFF_FFFF:
            reasons.append(f"reserved bit in word {index}")
    if job.scs not in SCS_KHZ:
        reasons.append("SCS")
    if job.dec_stages == 7:
        reasons.append("DEC_STAGES")
    if job.lmax_code == 3:
        reasons.append("LMAX")
    if job.period_code > 5:
        reasons.append("PERIOD")
    if job.num_periods == 0:
        reasons.append("NUM_PERIODS")
    if job.job_type in (INITIAL, NEIGHBOUR) and not 1 <= job.cells_wanted <= CELLS_WANTED_MAX:
        reasons.append("CELLS_WANTED")
    if job.job_type == TRACKING:
        count = words[6] & 0xF
        if not 1 <= count <= 8:
            reasons.append("NUM_CELLS")
        for cell in range(min(count, 8)):
            base = 8 + 3 * cell
            tracked = TrackedCell(
                nid=words[base] & 0x3FF,
                ssb_index=(words[base] >> 16) & 0x3F,
                half_frame=words[base + 1] | (words[base + 2] & 0xFFFF) << 32,
                cfo=signed(words[base + 2] >> 16, 16))
            if tracked.ssb_index >= table_length:
                reasons.append(f"SSB_INDEX of cell {cell}")
            job.cells.append(tracked)
    if job.job_type == INITIAL:
        job.raster_count = words[6] & 0xFFFF
        job.raster_nco_step = signed(words[7], 32)
        job.raster_phase_step = words[8] & 0xFFFF
        if job.raster_count == 0:
            reasons.append("RASTER_COUNT")
    if job.job_type == NEIGHBOUR:
        job.raster_count = 1
        job.window_offset = words[6] & 0xFF_FFFF
        job.window_length = words[7] & 0xFF_FFFF
        # the window is checked against the period of the SCS and PERIOD codes as written
        if job.window_length == 0:
            reasons.append("WINDOW_LENGTH")
        elif job.window_offset + job.window_length > 19200 << ((w1 >> 10 & 0x7) + (w1 & 0x7)):
            reasons.append("WINDOW_OFFSET + WINDOW_LENGTH")

    if reasons:
        job.status = STATUS_MALFORMED
        job.reason = ", ".join(reasons)
    elif job.job_type == TRACKING and not build["track"]:
        job.status = STATUS_UNSUPPORTED
        job.reason = "tracking without TRACK"
    elif job.scs in (3, 4) and not build["fr2"]:
        job.status = STATUS_UNSUPPORTED
        job.reason = "FR2 numerology without FR2"
    return job
