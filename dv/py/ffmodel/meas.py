"""Measurement engine: SSB-RSRP, RSSI and SINR in 1/256 dB, averaged per cell and SSB."""

import math

DB_MIN = -32768
DB_MAX = 32767
LOG2_STEP = 197283
ENTRIES = 64
COUNT_MAX = 255
PHASE_TOLERANCE = 64
SCS_MU = {0: 0, 1: 1, 3: 3, 4: 4}
RSRP_OFFSET = {1: 6864, 2: 7635}
RSSI_OFFSET = {1: 0, 2: 771}
EPOCH_SHIFT = 28
EPOCH_MASK = (1 << 20) - 1

LOG_TABLE = [round(2560.0 * math.log10(1.0 + (i + 0.5) / 256.0)) for i in range(256)]


def sat16(value):
    return max(DB_MIN, min(DB_MAX, value))


def db(x, e):
    """256 x 10 log10(x x 2^e) with the logarithm unit's arithmetic, for x > 0."""
    x = int(x)
    if x <= 0:
        raise ValueError("dB of a value that is not positive")
    b = x.bit_length() - 1
    if b >= 8:
        i = (x >> (b - 8)) & 0xFF
    else:
        i = (x << (8 - b)) & 0xFF
    return (((b + e) * LOG2_STEP + 128) >> 8) + LOG_TABLE[i]


def instant(ssb, antennas):
    """RSRP, RSSI and SINR of one SSB."""
    signal = int(ssb["signal_power"])
    noise = int(ssb["noise_power"])
    if signal == 0:
        rsrp = DB_MIN
    else:
        rsrp = sat16(db(signal, int(ssb["power_exp"]) + 2 * int(ssb["re_exp"]) - 85) - RSRP_OFFSET[antennas])
    energy = int(ssb["rssi_energy"])
    if energy == 0:
        rssi = DB_MIN
    else:
        rssi = sat16(db(energy, 2 * int(ssb["rssi_exp"]) - 40) - RSSI_OFFSET[antennas])
    if signal == 0:
        sinr = DB_MIN
    elif noise == 0:
        sinr = DB_MAX
    else:
        sinr = sat16(db(signal, 0) - db(noise, 0))
    return rsrp, rssi, sinr


def timing_phase(timing, scs_code, period_code):
    """(period P, phase of the fine timing within it), both in SSB-rate samples."""
    shift = 8 + SCS_MU[scs_code] + period_code
    t = int(timing) & 0xFFFF_FFFF
    return 75 << shift, ((t >> shift) % 75 << shift) + (t & ((1 << shift) - 1))


def wrap_step(scs_code, period_code):
    """W = 2^32 mod P, the jump of the phase where the 32-bit index wraps."""
    shift = 8 + SCS_MU[scs_code] + period_code
    return (1 << shift) * ((1 << (32 - shift)) % 75)


class MeasTable:
    """The 64-entry table of averages, kept across jobs."""

    def __init__(self, antennas):
        self.antennas = antennas
        self.entries = [None] * ENTRIES
        self.pointer = 0

    def key(self, ssb, job):
        numerology = (int(job["scs_code"]), int(job["dec_stages"]))
        if ssb["index_known"]:
            return ("full", int(ssb["ssb_index"]), numerology, None, None, None)
        if job["lmax"] == 4:
            return ("full", int(ssb["issb"]) % 4, numerology, None, None, None)
        if job["lmax"] == 8:
            return ("full", int(ssb["issb"]), numerology, None, None, None)
        period, phase = timing_phase(ssb["fine_timing"], job["scs_code"], job["period_code"])
        return ("phase", int(ssb["issb"]) & 7, numerology, phase, period,
                wrap_step(job["scs_code"], job["period_code"]))

    @staticmethod
    def epoch(ssb):
        """Epoch of the extended timing N, whose low 32 bits are the fine timing."""
        extended = int(ssb["extended_timing"])
        if extended & 0xFFFF_FFFF != int(ssb["fine_timing"]) & 0xFFFF_FFFF:
            raise ValueError("extended timing does not end in the fine timing")
        return (extended >> EPOCH_SHIFT) & EPOCH_MASK

    def _matches(self, entry, nid, key, epoch):
        if entry is None or entry["nid"] != nid or entry["key"][:3] != key[:3]:
            return False
        if (epoch - entry["epoch"]) & EPOCH_MASK not in (0, 1, EPOCH_MASK):
            return False
        if key[0] == "full":
            return True
        _, _, _, phase, period, step = key
        # move the phase to the entry's side of the index wrap, by the timing MSBs in epoch bits 3 and 2
        entry_msbs = (entry["epoch"] >> 2) & 3
        msbs = (epoch >> 2) & 3
        if entry_msbs == 3 and msbs == 0:
            phase = (phase + step) % period
        elif entry_msbs == 0 and msbs == 3:
            phase = (phase - step) % period
        distance = abs(phase - entry["key"][3])
        return min(distance, period - distance) <= PHASE_TOLERANCE

    def update(self, ssb, job, commit=True):
        """Averages and count after this SSB; the table changes only when commit is set."""
        nid = int(ssb["nid"])
        key = self.key(ssb, job)
        epoch = self.epoch(ssb)
        values = instant(ssb, self.antennas)
        match = next((n for n, entry in enumerate(self.entries) if self._matches(entry, nid, key, epoch)), None)
        if match is None:
            averages, count = list(values), 1
            if commit:
                self.entries[self.pointer] = {"nid": nid, "key": key, "epoch": epoch, "avg": averages,
                                              "count": count}
                self.pointer = (self.pointer + 1) % ENTRIES
            return (*averages, count)
        entry = self.entries[match]
        c = entry["count"]
        k = 1 if c == 1 else 2 if c <= 3 else 3
        averages = [a + ((x - a) >> k) for a, x in zip(entry["avg"], values)]
        count = min(c + 1, COUNT_MAX)
        if commit:
            # the phase and the epoch follow the entry's last SSB
            entry["key"] = key
            entry["epoch"] = epoch
            entry["avg"] = averages
            entry["count"] = count
        return (*averages, count)


def instant_float(signal_re_power, rssi_sample_power, sinr_linear):
    """Exact dB values (1/256 dB) from linear powers relative to a full-scale sample."""
    def to_db(value):
        return DB_MIN if value <= 0 else 2560.0 * math.log10(value)
    return to_db(signal_re_power), to_db(rssi_sample_power), to_db(sinr_linear)
