"""One candidate through fine sync, the demodulator and the SSS and DMRS detectors."""

from dataclasses import dataclass, field

import numpy as np

from . import demod, dmrs, fine_sync, meas, sss

END_REPORTED = "reported"
END_FREQ_FAIL = "frequency failure"
END_IDENTITY_FAIL = "identity failure"
END_DMRS_FAIL = "DMRS failure"


@dataclass
class Settings:
    """Register and job settings that the candidate path reads."""
    pss_quality_min: int = 0x800
    sss_metric_min: int = 0x800
    dmrs_metric_min: int = 0x700
    peak_fraction: int = 0x80
    half_range: int = 16
    advance: int = 4
    symbol_phase: int = 0
    lmax: int = 8
    antennas: int = 1

    @classmethod
    def from_registers(cls, fine_sync_reg=0x0004_1080, **fields):
        return cls(peak_fraction=fine_sync_reg & 0xFF,
                   half_range=(fine_sync_reg >> 8) & 0x3F,
                   advance=(fine_sync_reg >> 16) & 0x1F,
                   **fields)


@dataclass
class Candidate:
    coarse_timing: int
    coarse_cfo: int = 0
    nid2: int = 0
    nid_known: bool = False
    nid: int = -1
    ssb_index_known: bool = False
    ssb_index: int = -1
    exclude_nid1: int = -1
    window_first: int = 0
    window_last: int = 0
    extra: dict = field(default_factory=dict)


def process(x_re, x_im, exps, first, cand, settings):
    """Bit-accurate candidate path. Returns a dict with the end and every unit's result."""
    out = {"end": None}
    sync = fine_sync.fine_sync(
        x_re, x_im, exps, first,
        {"coarse_timing": cand.coarse_timing, "coarse_cfo": cand.coarse_cfo, "nid2": cand.nid2},
        {"half_range": settings.half_range, "peak_fraction": settings.peak_fraction,
         "quality_min": settings.pss_quality_min})
    out["sync"] = sync
    out["fine_sync"] = sync
    if sync["freq_fail"]:
        out["end"] = END_FREQ_FAIL
        return out

    dem = demod.demod(x_re, x_im, exps, first,
                      {"fine_timing": sync["fine_timing"], "cfo": sync["cfo"], "nid2": cand.nid2},
                      settings.advance, settings.symbol_phase, settings.antennas)
    out["demod"] = dem

    ident = sss.sss_detect(dem["rebuf_re"], dem["rebuf_im"], cand.nid2,
                           cand.exclude_nid1,
                           cand.nid if cand.nid_known else -1,
                           settings.sss_metric_min, settings.antennas)
    out["sss"] = ident
    if ident["fail"]:
        out["end"] = END_IDENTITY_FAIL
        return out

    # cell timing from the reported cell's own SSS
    own_sss = not cand.nid_known and cand.exclude_nid1 >= 0
    measured = sss.sss_measured(cand.exclude_nid1, cand.nid if cand.nid_known else -1, ident["second_valid"],
                                sss.fine_lag(sync["fine_timing"], cand.coarse_timing), settings.half_range)
    out["measured"] = measured
    if measured:
        timing = sss.sss_timing(dem["rebuf_re"], dem["rebuf_im"], ident["nid"], settings.peak_fraction,
                                settings.antennas)
        out["cell_timing"] = timing
        out["sync"] = dict(sync, fine_timing=(sync["fine_timing"] + timing["lag"]) & 0xFFFF_FFFF)

    det = dmrs.dmrs_detect(dem["rebuf_re"], dem["rebuf_im"], ident["nid"], settings.lmax,
                           cand.ssb_index if cand.ssb_index_known else -1,
                           settings.dmrs_metric_min, settings.antennas,
                           cand.exclude_nid1 if own_sss else -1)
    out["dmrs"] = det
    out["end"] = END_DMRS_FAIL if det["fail"] else END_REPORTED
    return out


def process_float(x, first, cand, settings):
    """Floating-point candidate path on complex ingress-scale samples [antenna][n].

    Metrics are in the units of the bit-accurate fields (Q8.8 and 2^-12
    subcarrier) but unrounded; thresholds are applied the same way.
    """
    out = {"end": None}
    sync = fine_sync.fine_sync_float(
        x, first,
        {"coarse_timing": cand.coarse_timing, "coarse_cfo": cand.coarse_cfo, "nid2": cand.nid2},
        {"half_range": settings.half_range, "peak_fraction": settings.peak_fraction,
         "quality_min": settings.pss_quality_min})
    out["sync"] = sync
    out["fine_sync"] = sync
    if sync["freq_fail"]:
        out["end"] = END_FREQ_FAIL
        return out
    dem = demod.demod_float(x, first, {"fine_timing": sync["fine_timing"], "cfo": sync["cfo"],
                                       "nid2": cand.nid2},
                            settings.advance, settings.symbol_phase, settings.antennas)
    out["demod"] = dem
    res = dem["res"].transpose(1, 0, 2)
    ident = sss.sss_detect_float(res[:, 2, 56:183], dem["pss_estimate"], cand.nid2,
                                 cand.exclude_nid1, cand.nid if cand.nid_known else -1)
    out["sss"] = ident
    if ident["sss_metric"] < settings.sss_metric_min:
        out["end"] = END_IDENTITY_FAIL
        return out
    own_sss = not cand.nid_known and cand.exclude_nid1 >= 0
    second_valid = "second_metric" in ident and ident["second_metric"] >= settings.sss_metric_min
    measured = sss.sss_measured(cand.exclude_nid1, cand.nid if cand.nid_known else -1, second_valid,
                                sync["fine_timing"] - cand.coarse_timing, settings.half_range)
    out["measured"] = measured
    if measured:
        timing = sss.sss_timing_float(res[:, 2, 56:183], ident["nid"], settings.peak_fraction)
        out["cell_timing"] = timing
        out["sync"] = dict(sync, fine_timing=sync["fine_timing"] + timing["lag"])
    det = dmrs.dmrs_detect_float(res, dem["pss_estimate"], ident["nid"], settings.lmax,
                                 cand.ssb_index if cand.ssb_index_known else -1,
                                 cand.exclude_nid1 if own_sss else -1)
    out["dmrs"] = det
    out["end"] = END_DMRS_FAIL if det["dmrs_metric"] < settings.dmrs_metric_min else END_REPORTED
    # an RE is 16 times the 256-point DFT, and 0 dB is a sample power of 2^30
    rsrp = det["signal_re_power"] / 256.0 / 65536.0 / 2.0**30
    rssi = dem["rssi_energy"] / (1024.0 * settings.antennas) / 2.0**30
    out["meas"] = dict(zip(("rsrp", "rssi", "sinr"), meas.instant_float(rsrp, rssi, det["sinr"])))
    return out

