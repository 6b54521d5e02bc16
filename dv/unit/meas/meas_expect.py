"""Expected results of the measurement engine, written from its section of the specification."""

import math

ENTRIES = 64
TOLERANCE = 64
MEAS_MIN = -32768
MEAS_MAX = 32767
LOG = [int(math.floor(2560 * math.log10(1 + (i + 0.5) / 256) + 0.5)) for i in range(256)]


def db(value, exponent):
    """1/256 dB of value x 2^exponent, None for zero."""
    if value == 0:
        return None
    length = value.bit_length()
    index = ((value << 8) >> (length - 1)) & 0xFF
    return (((length - 1 + exponent) * 197283 + 128) >> 8) + LOG[index]


def sat(value):
    return max(MEAS_MIN, min(MEAS_MAX, value))


def instant(ssb, antennas):
    rsrp_off = 7635 if antennas == 2 else 6864
    rssi_off = 771 if antennas == 2 else 0
    s = db(ssb["signal_power"], ssb["power_exp"] + 2 * ssb["re_exp"] - 85)
    rsrp = MEAS_MIN if s is None else sat(s - rsrp_off)
    r = db(ssb["rssi_energy"], 2 * ssb["rssi_exp"] - 40)
    rssi = MEAS_MIN if r is None else sat(r - rssi_off)
    s0 = db(ssb["signal_power"], 0)
    n0 = db(ssb["noise_power"], 0)
    if s0 is None:
        sinr = MEAS_MIN
    elif n0 is None:
        sinr = MEAS_MAX
    else:
        sinr = sat(s0 - n0)
    return rsrp, rssi, sinr


def average(previous, sample, count):
    step = 3 if count >= 4 else (2 if count >= 2 else 1)
    return previous + ((sample - previous) >> step)


class Table:
    def __init__(self, antennas):
        self.antennas = antennas
        self.entries = [None] * ENTRIES
        self.alloc = 0

    def key(self, ssb, job):
        phase_key = not ssb["index_known"] and job["lmax"] == 64
        if ssb["index_known"]:
            index = ssb["ssb_index"]
        elif job["lmax"] == 4:
            index = ssb["issb"] & 3
        else:
            index = ssb["issb"]
        shift = 8 + job["scs_code"] + job["period_code"]
        period = 75 << shift
        timing = ssb["fine_timing"] % 2**32
        phase = (((timing >> shift) % 75) << shift) | (timing & ((1 << shift) - 1))
        return phase_key, index, phase, period

    def update(self, ssb, job, commit=True):
        rsrp, rssi, sinr = instant(ssb, self.antennas)
        phase_key, index, phase, period = self.key(ssb, job)
        target = None
        for number, entry in enumerate(self.entries):
            if entry is None or entry["nid"] != ssb["nid"] or entry["phase_key"] != phase_key \
                    or entry["index"] != index:
                continue
            if phase_key:
                distance = abs(entry["phase"] - phase)
                if distance > TOLERANCE and period - distance > TOLERANCE:
                    continue
            target = number
            break
        if target is None:
            count = 0
            values = (rsrp, rssi, sinr)
            slot = self.alloc
        else:
            entry = self.entries[target]
            count = entry["count"]
            values = (average(entry["rsrp"], rsrp, count), average(entry["rssi"], rssi, count),
                      average(entry["sinr"], sinr, count))
            slot = target
        new_count = min(count + 1, 255)
        if commit:
            self.entries[slot] = {"nid": ssb["nid"], "phase_key": phase_key, "index": index,
                                  "phase": phase, "rsrp": values[0], "rssi": values[1],
                                  "sinr": values[2], "count": new_count}
            if target is None:
                self.alloc = (self.alloc + 1) % ENTRIES
        return values + (new_count,)
