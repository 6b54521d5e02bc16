"""Input streams of one SSB burst and their run through the search and candidate path."""

import multiprocessing
import os
import pathlib
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "py"))

from ffmodel import cand, chain, ingress, pss, ring  # noqa: E402
from ffwave.frame import Numerology  # noqa: E402
from ffwave.ssb import PBCH_BITS, ssb_grid  # noqa: E402
from ffwave.waveform import FULL_SCALE, PATH_DELAYS, SSB_RE_POWER, modulate_ssb  # noqa: E402

SCS_KHZ = 30
DEC_STAGES = 2
BLOCK = 256
SYMBOL = 274
CP = 18
SSB_LAST = 1077
LMAX = 8
LEVEL = 0.25
MAX_CFO_SC = 1.25
F0_LOW_HZ = 3_300_000_000
F0_HIGH_HZ = 4_200_000_000
MAX_RASTER_HZ = 10_000_000

# register values of the runs (reset values except where noted)
FINE_SYNC = 0x0004_1080
HEADROOM = 1
EXP_FLOOR = 0
SEARCH_CFAR = 0x0C00
SEARCH_DISPATCH = 0x1000
RESET_SEARCH = (SEARCH_CFAR, SEARCH_DISPATCH)
# SEARCH_CFAR and SEARCH_DISPATCH of the quantization-loss runs, low enough that noise alone dispatches
QUANT_SEARCH = (0x0380, 0x0380)
SEARCH_DOMINANCE = 8
SEARCH_MERGE = 15
PERIOD_CODE = 2
RETRY_BUDGET = 1
# every search job asks for at least one cell, and no trial holds more than 32
CELLS_WANTED = 32
SLOTS = 8

NUM = Numerology(SCS_KHZ, DEC_STAGES)
OVERSAMPLE = NUM.oversample
GROUP_DELAY = ingress.group_delay(DEC_STAGES)
PERIOD = 19_200 << (PERIOD_CODE + 1)

# Stream of 12 SSB-rate blocks. Blocks 0 and 1 warm up the ingress, block 3 is
# the first search block and sets the floors, and the PSS falls into the lags
# of block 5, so the CFAR test has run on two blocks before it. The search
# stops after block 7, so the window of every dispatch lies within the stream.
STREAM_BLOCKS = 12
INPUT_SAMPLES = STREAM_BLOCKS * BLOCK * OVERSAMPLE
PSS_BLOCK = 5
LAST_SEARCH_BLOCK = 7
SEARCH_END = pss.BLOCK * (LAST_SEARCH_BLOCK + 1)
PSS_FIRST = BLOCK * (PSS_BLOCK - 1) - pss.SEARCH_DELAY

# quantization set, per-RE SNR in dB of the chain vectors
QUANT_SNR_DB = (-3.0, -2.25, -1.5, -0.75, 0.0)
# per-RE SNR in dB of the quantization-loss points, around 90% detection at 1% false alarm
LOSS_SNR_DB = (-6.0, -5.25, -4.5, -3.75, -3.0)
QUANT_TRIALS = 2000
NOISE_WINDOWS = 10000
FALSE_ALARM = 0.01

# seed families
SET_QUANT = 1
SET_NOISE = 2
SET_DETECT = 3
SET_CFO = 4
SET_EARLIEST = 5
SET_CLEAN = 6
BASE_SEED = 20_251


@dataclass
class Trial:
    key: tuple
    snr_db: float
    antennas: int
    signal: bool
    nid: int
    ibar: int
    cfo_sc: float
    pss_start: int
    nco_step: int
    symbol_phase: int
    x: np.ndarray
    samples: np.ndarray

    @property
    def seed(self):
        return "-".join(str(part) for part in self.key)


def symbol_phase_register(f_ssb_hz):
    """SYMBOL_PHASE of the interface specification for an absolute SSB frequency."""
    rate = NUM.ssb_rate
    return int(round(65536.0 * ((f_ssb_hz * SYMBOL) % rate) / rate)) % 65536


def nco_step_for(offset_hz):
    """NCO_STEP that moves an SSB at offset_hz from the input DC to DC, as an unsigned word."""
    return int(round(-offset_hz / NUM.sample_rate * 2.0**32)) & 0xFFFF_FFFF


def nco_residual_sc(offset_hz, step):
    """Offset left after the NCO, in subcarriers."""
    signed_step = step - (1 << 32) if step >> 31 else step
    return (offset_hz + signed_step * NUM.sample_rate / 2.0**32) / NUM.scs_hz


def make_trial(family, antennas, number, snr_db, signal=True, paths=PATH_DELAYS):
    """One burst at the input rate. The draws depend on the key only, so the SNR scales the same noise.

    An SNR of infinity gives a stream without noise.
    """
    key = (BASE_SEED, family, antennas, number)
    draw_rng, noise_rng = (np.random.default_rng(s) for s in np.random.SeedSequence(list(key)).spawn(2))
    nid = int(draw_rng.integers(0, 1008))
    ibar = int(draw_rng.integers(0, LMAX))
    bits = draw_rng.integers(0, 2, PBCH_BITS)
    cfo_sc = float(draw_rng.uniform(-MAX_CFO_SC, MAX_CFO_SC))
    pss_start = PSS_FIRST + int(draw_rng.integers(0, BLOCK))
    f_ssb_hz = int(draw_rng.integers(F0_LOW_HZ, F0_HIGH_HZ))
    offset_hz = float(draw_rng.uniform(-MAX_RASTER_HZ, MAX_RASTER_HZ))
    path_phases = draw_rng.uniform(0.0, 2.0 * np.pi, (antennas, len(paths)))
    noise = noise_rng.standard_normal((2, antennas, INPUT_SAMPLES))
    step = nco_step_for(offset_hz)

    # SSB-rate sample n stands for input sample n 2^D - G(D)
    m = np.arange(INPUT_SAMPLES)
    x = np.zeros((antennas, INPUT_SAMPLES), dtype=complex)
    if signal:
        useful = OVERSAMPLE * pss_start - GROUP_DELAY
        starts = [useful + OVERSAMPLE * SYMBOL * s for s in range(4)]
        phases = [-((f_ssb_hz * s) % NUM.sample_rate) / NUM.sample_rate for s in starts]
        tx = modulate_ssb(NUM, ssb_grid(nid, ibar, bits), phases)
        base = np.zeros(INPUT_SAMPLES, dtype=complex)
        base[useful - NUM.cp:useful - NUM.cp + tx.size] = tx
        for antenna in range(antennas):
            for theta, delay in zip(path_phases[antenna], paths):
                shift = delay * OVERSAMPLE
                x[antenna, shift:] += np.exp(1j * theta) / np.sqrt(len(paths)) * base[:INPUT_SAMPLES - shift]
        x *= np.exp(2j * np.pi * (cfo_sc * NUM.scs_hz + offset_hz) * m / NUM.sample_rate)
    noise_var = 10.0 ** (-snr_db / 10.0) if snr_db is not None else 1.0
    x += np.sqrt(noise_var / 2.0) * (noise[0] + 1j * noise[1])

    signal_power = SSB_RE_POWER / NUM.nfft if signal else 0.0
    x *= LEVEL * FULL_SCALE / np.sqrt(signal_power + noise_var)
    parts = np.stack((np.round(x.real), np.round(x.imag)), axis=-1)
    samples = np.clip(parts, -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    return Trial(key, snr_db, antennas, signal, nid, ibar, cfo_sc + nco_residual_sc(offset_hz, step),
                 pss_start, step, symbol_phase_register(f_ssb_hz), x, samples)


def settings(trial, thresholds=(0, 0, 0)):
    return chain.Settings.from_registers(
        FINE_SYNC, pss_quality_min=int(thresholds[0]), sss_metric_min=int(thresholds[1]),
        dmrs_metric_min=int(thresholds[2]), symbol_phase=trial.symbol_phase, lmax=LMAX,
        antennas=trial.antennas)


def candidate_manager(search=RESET_SEARCH):
    cfar, dispatch = search
    return cand.CandModel(cfar, dispatch, SEARCH_DOMINANCE, SEARCH_MERGE, PERIOD, RETRY_BUDGET, CELLS_WANTED)


def signed_cfo(value):
    value &= cand.CFO_MASK
    return value - (1 << 20) if value >> 19 else value


def window_of(coarse, half_range):
    return coarse - CP - half_range, coarse + SSB_LAST + half_range


def dispatches(blocks, search=RESET_SEARCH):
    """Run the candidate manager over (index, regions) and take every dispatch.

    One burst gives every cell one occurrence, so outcomes cannot change what is
    dispatched; each dispatch is answered at once to keep the slots free.
    """
    manager = candidate_manager(search)
    taken = []
    for index, regions, loss in blocks:
        manager.block(index, regions, clip_loss=loss)
        manager.take(SLOTS)
        for request in manager.dispatched[len(taken):]:
            taken.append(request)
            manager.outcome(request["tag"], 1, cand.END_REPORTED)
    manager.stop()
    manager.take(SLOTS)
    taken.extend(manager.dispatched[len(taken):])
    return taken


def candidate_of(request, half_range):
    first, last = window_of(request["coarse_timing"], half_range)
    return chain.Candidate(coarse_timing=request["coarse_timing"],
                           coarse_cfo=signed_cfo(request["coarse_cfo"]), nid2=request["nid2"],
                           window_first=first, window_last=last)


def presented(trial):
    """Bit-accurate ingress output of the whole stream."""
    return ingress.run(trial.samples, 0, DEC_STAGES, trial.nco_step, EXP_FLOOR, HEADROOM, trial.antennas)


def search_blocks(out, antennas):
    """Bit-accurate PSS search over the search-rate output of the ingress."""
    run = [(int(k), int(e), out["search_mantissa"][:, :, i], int(out["search_clip"][i]))
           for i, (k, e) in enumerate(zip(out["search_index"], out["search_exp"])) if k < SEARCH_END]
    return pss.block_regions([run], antennas)


def float_ingress(trial):
    values = np.stack((trial.x.real, trial.x.imag), axis=-1)
    return ingress.ingress_float(values, 0, DEC_STAGES, trial.nco_step, trial.antennas)


def float_blocks(ssb_index, z, first_index):
    """Floating-point PSS search, its powers put into the (P, E) form of the candidate manager.

    Only the blocks from first_index on are kept, which are the blocks that the
    bit-accurate search processes.
    """
    search_index, values = ingress.search_float(ssb_index, z)
    values = values[:, search_index < SEARCH_END]
    blocks = []
    for index, regions in pss.pss_search_float(int(search_index[0]), values):
        if index < first_index:
            continue
        normalized = []
        for power, hyp in regions:
            top = float(np.max(power))
            exp = 0
            while top / 4.0**exp >= 2.0**32 - 1:
                exp += 1
            scaled = np.minimum(np.floor(power / 4.0**exp + 0.5), 2.0**32 - 1).astype(np.int64)
            normalized.append((exp, scaled, hyp))
        blocks.append((index, normalized, 0))
    return blocks


def _summary(request, out):
    sync = out["sync"]
    ident = out.get("sss")
    det = out.get("dmrs")
    if ident is None or det is None:
        raise RuntimeError(f"candidate ended early with zero thresholds: {out['end']}")
    return {
        "coarse_timing": int(request["coarse_timing"]),
        "coarse_cfo": signed_cfo(request["coarse_cfo"]),
        "nid2": int(request["nid2"]),
        "fine_timing": int(sync["fine_timing"]),
        "quality": float(sync["pss_quality"]),
        "sss": float(ident["sss_metric"]),
        "dmrs": float(det["dmrs_metric"]),
        "nid": int(ident["nid"]),
        "cfo": float(sync["cfo"]) + float(det["residual_cfo"]),
    }


def run_fixed(trial, search=RESET_SEARCH):
    """Bit-accurate run with zero candidate thresholds: one summary per dispatch."""
    return run_fixed_each(trial, (search,))[0]


def run_fixed_each(trial, searches):
    """Bit-accurate runs of one stream, one list of summaries per setting of the search registers."""
    out = presented(trial)
    blocks = search_blocks(out, trial.antennas)
    config = settings(trial)
    runs = []
    for search in searches:
        found = []
        for request in dispatches(blocks, search):
            cand_in = candidate_of(request, config.half_range)
            held = ring.window(out["ssb_index"], out["ssb_exp"], out["ssb_bad"], out["ssb_mantissa"],
                               cand_in.window_first, cand_in.window_last)
            if held["status"] != "complete":
                raise RuntimeError(f"trial {trial.seed}: window {held['status']}")
            result = chain.process(held["re"], held["im"], held["exp"], held["first"], cand_in, config)
            found.append(_summary(request, result))
        runs.append(found)
    return runs


def run_float(trial, search=RESET_SEARCH):
    """Floating-point run of the same stream with zero candidate thresholds."""
    return run_float_each(trial, (search,))[0]


def run_float_each(trial, searches):
    """Floating-point runs of one stream, one list of summaries per setting of the search registers."""
    ssb_index, z = float_ingress(trial)
    fixed_first = pss.BLOCK * (first_search_block() - 1)
    blocks = float_blocks(ssb_index, z, fixed_first)
    config = settings(trial)
    runs = []
    for search in searches:
        found = []
        for request in dispatches(blocks, search):
            cand_in = candidate_of(request, config.half_range)
            result = chain.process_float(z, int(ssb_index[0]), cand_in, config)
            found.append(_summary(request, result))
        runs.append(found)
    return runs


def first_search_block():
    """The first block that the bit-accurate search processes."""
    warm = -(-ingress.warmup_samples(DEC_STAGES) // (BLOCK * OVERSAMPLE))
    return warm + 1


def passes(entry, thresholds):
    return (entry["quality"] >= thresholds[0] and entry["sss"] >= thresholds[1]
            and entry["dmrs"] >= thresholds[2])


def reported(found, thresholds):
    """Candidates that end as reported, after the duplicate rule of search jobs."""
    kept = []
    for entry in found:
        if not passes(entry, thresholds):
            continue
        if any(other["nid"] == entry["nid"] and abs(other["fine_timing"] - entry["fine_timing"]) <= SYMBOL
               for other in kept):
            continue
        kept.append(entry)
    return kept


def failing_step(found, thresholds):
    """Why a burst gave no report of its cell, for the list of misses."""
    if not found:
        return "no dispatch"
    names = ("PSS quality", "SSS", "DMRS")
    steps = []
    for entry in found:
        values = (entry["quality"], entry["sss"], entry["dmrs"])
        for name, value, limit in zip(names, values, thresholds):
            if value < limit:
                steps.append(name)
                break
        else:
            steps.append(f"N_ID {entry['nid']}")
    return ", ".join(steps)


def workers():
    if "PERF_JOBS" in os.environ:
        return max(1, int(os.environ["PERF_JOBS"]))
    return len(os.sched_getaffinity(0))


def pool_map(function, tasks):
    """Map over tasks on every worker, in task order."""
    with multiprocessing.Pool(workers()) as pool:
        return pool.map(function, tasks, chunksize=max(1, len(tasks) // (16 * workers())))
