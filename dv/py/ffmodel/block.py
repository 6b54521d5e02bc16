"""Transaction-level model of the whole block: jobs in, records and registers out."""

import json
import os
from dataclasses import dataclass, field

from . import beats, ingress, jobs, meas, ring, tracking
from .chain import END_REPORTED, Settings, process
from .records import cell_record, completion_record, soft_bytes, status_name
from .registers import REGISTERS, RegisterFile

FULL = 0xFFFF_FFFF
STATUS_IDLE = 0x10

# how many cycles after the earliest time it can start a job may start: after
# ENABLE, after a rejected job, and after a tracking job, whose completion
# follows its last window by up to the latency target
FIRST_JOB_CYCLES = 1536
REJECTED_JOB_CYCLES = 1536
TRACKING_JOB_CYCLES = tracking.TURN_CYCLES


@dataclass
class Expected:
    records: list = field(default_factory=list)
    soft: list = field(default_factory=list)
    registers: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    candidates: list = field(default_factory=list)


class Stream:
    """The input beats and the ingress output around the windows that need it."""

    def __init__(self, path, antennas):
        self.path = path
        self.antennas = antennas
        self._samples = None

    @property
    def samples(self):
        if self._samples is None:
            self._samples = beats.read(self.path, self.antennas)
        return self._samples

    @property
    def length(self):
        return self.samples.shape[1]

    def window(self, job, headroom, window_first, window_last):
        """Ring contents of a window, with the ingress started just early enough for it."""
        scale = 1 << job.dec_stages
        first_block = window_first >> 8
        start = 256 * first_block * scale - ingress.warmup_samples(job.dec_stages)
        if start < 0:
            raise ModelError(f"window at SSB-rate index {window_first} is too close to the stream start "
                             f"for the ingress warm-up")
        start -= start % 2
        end = window_last * scale + 2 - (window_last * scale) % 2
        if end > self.length:
            raise ModelError(f"window ending at SSB-rate index {window_last} runs past the stream "
                             f"({self.length} input samples)")
        out = ingress.run(self.samples[:, start:end], start, job.dec_stages, job.nco_step,
                          job.exp_floor, headroom, self.antennas)
        held = ring.window(out["ssb_index"], out["ssb_exp"], out["ssb_bad"], out["ssb_mantissa"],
                           window_first, window_last)
        if held["status"] == "incomplete":
            raise ModelError(f"the ingress did not present the window {window_first} to {window_last}")
        held["saturated"] = int(out["saturated"])
        return held


class ModelError(Exception):
    pass


class BlockModel:
    def __init__(self, program, base_dir="."):
        self.program = program
        self.build = {key: bool(program["build"][key]) for key in ("rx2", "fr2", "track")}
        self.antennas = int(program.get("antennas", 2 if self.build["rx2"] else 1))
        self.registers = RegisterFile(self.build)
        for offset, value in program.get("registers", []):
            self.registers.write(int(offset), int(value))
        self.stream = Stream(os.path.join(base_dir, program["beats"]), self.antennas)
        self.expected = Expected()
        self.res_index = self.registers.get("RES_PI")
        self.counters = {"CNT_OVERRUN": 0}
        self.saturation_seen = 0
        self.rejected = 0
        self.start_low = 0
        self.start_cycles = FIRST_JOB_CYCLES
        self.meas_table = meas.MeasTable(self.antennas)

    def settings(self, job):
        regs = self.registers
        return Settings.from_registers(
            regs.fine_sync,
            pss_quality_min=regs.get("THR_PSS_QUALITY"),
            sss_metric_min=regs.get("THR_SSS"),
            dmrs_metric_min=regs.get("THR_DMRS"),
            symbol_phase=job.symbol_phase,
            lmax=job.lmax,
            antennas=self.antennas)

    def run(self):
        job_size = self.registers.get("JOB_SIZE")
        job_ci = self.registers.get("JOB_CI")
        for number, entry in enumerate(self.program.get("jobs", [])):
            ring_index = int(entry["ring_index"])
            if ring_index != (job_ci + number) % job_size:
                raise ModelError(f"job {number} sits at ring index {ring_index}, not where JOB_CI leads")
            job = jobs.decode(entry["words"], ring_index, self.build)
            self.run_job(job)
        self.finish(job_size, job_ci)
        return self.expected

    def run_job(self, job):
        counts = {"created": 0, "reported": 0, "failed": 0, "duplicate": 0, "dropped": 0,
                  "aborted": 0, "retired": 0, "skipped": 0}
        if job.status != jobs.STATUS_DONE:
            self.rejected += 1
            self.expected.notes.append(f"job {job.job_id} at ring index {job.ring_index}: "
                                       f"{status_name(job.status)} ({job.reason})")
            self.start_cycles += REJECTED_JOB_CYCLES
        else:
            self.run_tracking(job, counts)
        values, masks = completion_record(job, counts)
        self.expected.records.append((values, masks))
        self.res_index = (self.res_index + 1) % self.registers.get("RES_SIZE")

    def run_tracking(self, job, counts):
        settings = self.settings(job)
        headroom = self.registers.get("INGRESS") & 0x7
        try:
            start_high = self.start_low + tracking.input_samples(job, self.start_cycles) + tracking.BURST_SAMPLES
            schedule = tracking.Schedule(job, self.registers.ssb_table, settings.half_range,
                                         self.start_low, start_high)
            self.run_schedule(job, schedule, settings, headroom, counts)
        except tracking.ScheduleError as error:
            raise ModelError(str(error)) from error
        counts["skipped"] += schedule.skipped
        self.start_low = max(self.start_low, schedule.last_sample)
        self.start_cycles = TRACKING_JOB_CYCLES

    def run_schedule(self, job, schedule, settings, headroom, counts):
        for cand in schedule.candidates():
            counts["created"] += 1
            held = self.stream.window(job, headroom, cand.window_first, cand.window_last)
            self.saturation_seen += held["saturated"]
            if held["status"] == "dropped":
                counts["dropped"] += 1
                self.counters["CNT_OVERRUN"] += 1
                schedule.outcome(cand, None)
                continue
            out = process(held["re"], held["im"], held["exp"], held["first"], cand, settings)
            self.expected.candidates.append((job.job_id, cand, out))
            if out["end"] != END_REPORTED:
                counts["failed"] += 1
                schedule.outcome(cand, None)
                continue
            counts["reported"] += 1
            fine = out["sync"]["fine_timing"]
            schedule.outcome(cand, fine)
            timing = record_timing(fine, cand.extra["expected"], job.dec_stages)
            rsrp, rssi, sinr, count = self.meas_table.update(measurement_input(cand, out),
                                                              measurement_job(job))
            fields = {"rsrp": rsrp, "rssi": rssi, "sinr": sinr, "count": count}
            values, masks = cell_record(job, cand, out, timing, fields, self.res_index)
            self.expected.records.append((values, masks))
            self.expected.soft.append(soft_bytes(out["dmrs"]["soft"]))
            self.res_index = (self.res_index + 1) % self.registers.get("RES_SIZE")

    def finish(self, job_size, job_ci):
        posted = len(self.program.get("jobs", []))
        final = []
        final.append(("JOB_CI", (job_ci + posted) % job_size, FULL))
        final.append(("RES_PI", self.res_index, FULL))
        final.append(("CNT_BEAT_DROP", 0, FULL))
        final.append(("CNT_OVERRUN", self.counters["CNT_OVERRUN"], FULL))
        final.append(("CNT_BUS_ERROR", 0, FULL))
        # no job held, nothing prefetched or in flight once every posted job has completed
        final.append(("STATUS", STATUS_IDLE, FULL))
        # the ingress runs longer than the windows by a cycle-dependent margin
        final.append(("CNT_SATURATION", self.saturation_seen, 0))
        self.expected.registers = final


def record_timing(fine, expected, stages):
    """TIMING from the 32-bit fine timing, extended around the SSB-rate time of the window."""
    delay = ingress.group_delay(stages)
    around = (expected + delay) >> stages
    extended = around + tracking.signed32(fine - around)
    return ((extended << stages) - delay) & tracking.TIME_MASK


def measurement_input(cand, out):
    det = out["dmrs"]
    return {
        "nid": out["sss"]["nid"],
        "issb": det["issb"],
        "fine_timing": out["sync"]["fine_timing"],
        "index_known": cand.ssb_index_known,
        "ssb_index": cand.ssb_index,
        "signal_power": det["signal_power"],
        "noise_power": det["noise_power"],
        "power_exp": det["power_exp"],
        "re_exp": out["demod"]["re_exp"],
        "rssi_energy": out["demod"]["rssi_energy"],
        "rssi_exp": out["demod"]["rssi_exp"],
    }


def measurement_job(job):
    return {"lmax": job.lmax, "scs_code": job.scs, "period_code": job.period_code}


def write_expected(expected, out_dir):
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "records.hex"), "w", encoding="ascii") as handle:
        for values, masks in expected.records:
            for value, mask in zip(values, masks):
                handle.write(f"{value & FULL:08x} {mask & FULL:08x}\n")
    with open(os.path.join(out_dir, "soft.hex"), "w", encoding="ascii") as handle:
        for record in expected.soft:
            handle.writelines(f"{byte:02x}\n" for byte in record)
    with open(os.path.join(out_dir, "registers.hex"), "w", encoding="ascii") as handle:
        for name, value, mask in expected.registers:
            handle.write(f"{REGISTERS[name]:03x} {value & FULL:08x} {mask & FULL:08x}\n")
    with open(os.path.join(out_dir, "notes.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{note}\n" for note in expected.notes)


def run_file(program_path, out_dir):
    with open(program_path, encoding="utf-8") as handle:
        program = json.load(handle)
    model = BlockModel(program, os.path.dirname(os.path.abspath(program_path)))
    expected = model.run()
    write_expected(expected, out_dir)
    return expected
