"""Transaction-level model of the whole block: jobs in, records and registers out."""

import copy
import json
import os
from dataclasses import dataclass, field

import numpy as np

from . import beats, cand, ingress, jobs, meas, ring, search, tracking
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
# an abort is taken within this many cycles of the sample at which the
# testbench acts (a register read and the write of CTRL)
ABORT_CYCLES = 64
# firmware sets ENABLE again within this many cycles of the completion of the
# job in which it cleared it (a poll every 2,000 cycles and a wait of 3,100)
RESUME_CYCLES = 8192
ACTIONS = ("abort", "enable_clear")
# a failed write of a record or of its soft bits at a result ring entry, or a failed descriptor read
BUS_ERROR_KINDS = ("record", "soft", "descriptor")
DESCRIPTOR_BEATS = 8
STATUS_FATAL = 0x4
# alternatives of the measurement table kept while killed candidates may have updated it
MEAS_VARIANTS = 16


@dataclass
class Expected:
    records: list = field(default_factory=list)
    soft: list = field(default_factory=list)
    registers: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    candidates: list = field(default_factory=list)


class Stream:
    """The input beats and the ingress output around the windows that need it."""

    def __init__(self, path, antennas, dropped=()):
        self.path = path
        self.antennas = antennas
        self._samples = None
        self.dropped = np.unique(np.asarray(dropped, dtype=np.int64))

    def drops_between(self, begin, end):
        """A dropped beat carries an input sample from begin to end."""
        beats = self.dropped
        if beats.size == 0:
            return False
        low = int(np.searchsorted(beats, begin // 2))
        return low < beats.size and 2 * int(beats[low]) < end

    def received(self, begin, end):
        """Received flags of the beats of input samples begin to end (begin even), or None."""
        if not self.drops_between(begin, end):
            return None
        flags = np.ones((end - begin) // 2, dtype=bool)
        inside = self.dropped[(2 * self.dropped >= begin) & (2 * self.dropped < end)]
        flags[(inside - begin // 2)] = False
        return flags

    @property
    def samples(self):
        if self._samples is None:
            self._samples = beats.read(self.path, self.antennas)
        return self._samples

    @property
    def length(self):
        return self.samples.shape[1]

    def window(self, job, headroom, window_first, window_last, run_start=None):
        """Ring contents of a window, with the ingress started just early enough for it.

        A dropped beat in the warm-up sends the ingress back to its warm-up, so
        with a drop near the window the ingress starts where the block started
        it: at run_start, or for a tracking window at its open time.
        """
        scale = 1 << job.dec_stages
        first_block = window_first >> 8
        start = 256 * first_block * scale - ingress.warmup_samples(job.dec_stages)
        end = window_last * scale + 2 - (window_last * scale) % 2
        if self.drops_between(min(start, run_start if run_start is not None else start), end):
            start = run_start if run_start is not None else start - tracking.OPEN_LEAD
        if start < 0:
            raise ModelError(f"window at SSB-rate index {window_first} is too close to the stream start "
                             f"for the ingress warm-up")
        start -= start % 2
        if end > self.length:
            raise ModelError(f"window ending at SSB-rate index {window_last} runs past the stream "
                             f"({self.length} input samples)")
        out = ingress.run(self.samples[:, start:end], start, job.dec_stages, job.nco_step,
                          job.exp_floor, headroom, self.antennas, received=self.received(start, end))
        held = ring.window(out["ssb_index"], out["ssb_exp"], out["ssb_bad"], out["ssb_mantissa"],
                           window_first, window_last)
        if held["status"] == "incomplete":
            raise ModelError(f"the ingress did not present the window {window_first} to {window_last}")
        held["saturated"] = int(out["saturated"])
        return held


class ModelError(Exception):
    pass


class MeasVariants:
    """The measurement table, forked where a killed candidate may or may not have updated it."""

    def __init__(self, antennas):
        self.tables = [meas.MeasTable(antennas)]

    def report(self, ssb, job):
        """Fields of a record: each one that differs between the alternatives is None."""
        results = [table.update(ssb, job) for table in self.tables]
        fields = {}
        for position, name in enumerate(("rsrp", "rssi", "sinr", "count")):
            values = {result[position] for result in results}
            fields[name] = values.pop() if len(values) == 1 else None
        return fields

    def commit(self, ssb, job):
        for table in self.tables:
            table.update(ssb, job)

    def maybe(self, ssb, job):
        forks = [copy.deepcopy(table) for table in self.tables]
        for table in forks:
            table.update(ssb, job)
        self.tables.extend(forks)
        if len(self.tables) > MEAS_VARIANTS:
            raise ModelError(f"more than {MEAS_VARIANTS} alternatives of the measurement table after kills "
                             f"that may follow the measurement")

    def apply(self, state, ssb, job):
        if state == "commit":
            self.commit(ssb, job)
        elif state == "maybe":
            self.maybe(ssb, job)


class BlockModel:
    def __init__(self, program, base_dir="."):
        self.program = program
        self.build = {key: bool(program["build"][key]) for key in ("rx2", "fr2", "track")}
        self.antennas = int(program.get("antennas", 2 if self.build["rx2"] else 1))
        self.registers = RegisterFile(self.build)
        for offset, value in program.get("registers", []):
            self.registers.write(int(offset), int(value))
        self.stream = Stream(os.path.join(base_dir, program["beats"]), self.antennas,
                             program.get("dropped_beats", ()))
        self.actions = actions_of(program)
        self.expected = Expected()
        self.res_index = self.registers.get("RES_PI")
        self.res_size = self.registers.get("RES_SIZE")
        self.counters = {"CNT_OVERRUN": 0, "CNT_BEAT_DROP": int(self.stream.dropped.size), "CNT_BUS_ERROR": 0}
        self.saturation_seen = 0
        self.rejected = 0
        self.start_low = 0
        self.start_cycles = FIRST_JOB_CYCLES
        self.meas = MeasVariants(self.antennas)
        # records made visible since the start, and the failed writes still ahead, each at the
        # number of the record that first writes its entry
        self.visible = 0
        self.completed = 0
        self.fatal = False
        self.bus_errors = bus_errors_of(program, self.res_index, self.res_size)
        # the block's timebase runs ahead of the stream by the jumps made before a job
        self.jumps = jumps_of(program)
        self.jump = 0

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
            if self.fatal:
                # the engine has stopped: no job starts and no record is written
                self.expected.notes.append(f"job at ring index {ring_index} not run after the fatal error")
                continue
            job = jobs.decode(entry["words"], ring_index, self.build)
            self.jump = sum(by for before, by in self.jumps if before <= number)
            self.descriptor_error(job)
            self.run_job(job)
        self.finish(job_size, job_ci)
        return self.expected

    # bus errors
    def descriptor_error(self, job):
        """A failed descriptor read completes the job with status bus error, JOB_ID 0 if word 0 failed."""
        for error in self.bus_errors:
            if error["kind"] == "descriptor" and error["index"] == job.ring_index:
                self.bus_errors.remove(error)
                beats_failed = bin(error["beats"]).count("1")
                self.counters["CNT_BUS_ERROR"] += beats_failed
                job.status = jobs.STATUS_BUS_ERROR
                job.reason = f"descriptor read, {beats_failed} beats failed"
                if error["beats"] & 1:
                    job.job_id = 0
                return

    def record_error(self):
        """The failed record or soft-bit write that the next records may meet first, or None."""
        ahead = [error for error in self.bus_errors
                 if error["kind"] in ("record", "soft") and error["position"] >= self.visible]
        return min(ahead, key=lambda error: error["position"], default=None)

    def write(self, values, masks, soft=None):
        self.expected.records.append((values, masks))
        if soft is not None:
            self.expected.soft.append(soft)
        self.res_index = (self.res_index + 1) % self.res_size
        self.visible += 1

    def run_job(self, job):
        counts = {"created": 0, "reported": 0, "failed": 0, "duplicate": 0, "dropped": 0,
                  "aborted": 0, "retired": 0, "skipped": 0}
        status = job.status
        start_low = self.start_low
        start_high = start_low + self.samples(job, self.start_cycles) + tracking.BURST_SAMPLES
        self.discard_abort(job, start_low)
        error = self.record_error()
        if job.status != jobs.STATUS_DONE:
            self.rejected += 1
            self.expected.notes.append(f"job {job.job_id} at ring index {job.ring_index}: "
                                       f"{status_name(job.status)} ({job.reason})")
            end_high = start_high + self.samples(job, REJECTED_JOB_CYCLES)
            self.refuse_abort(job, start_low, end_high)
            self.start_cycles += REJECTED_JOB_CYCLES
            end_low = start_low
        elif job.search:
            status, end_low, end_high = self.run_search(job, counts, start_high, error)
        else:
            status, end_low, end_high = self.run_tracking(job, counts, start_high, error)
        self.apply_enable_clear(job, start_high, end_low, end_high)
        values, masks = completion_record(job, counts, status)
        if error is not None and error in self.bus_errors and error["position"] == self.visible:
            if error["kind"] == "soft":
                # a completion has no soft bits, so the entry's next cell record meets the error
                error["position"] += self.res_size
            else:
                self.bus_errors.remove(error)
                self.counters["CNT_BUS_ERROR"] += 1
                self.fatal = True
                self.expected.notes.append(f"completion of job {job.job_id} at result ring entry "
                                           f"{self.res_index} failed: the engine stops")
                return
        self.write(values, masks)
        self.completed += 1

    def take_error(self, error, job, taken):
        """Consume a failed cell-record write that the job met; returns the status it gives."""
        if taken != "taken":
            return None
        self.bus_errors.remove(error)
        self.counters["CNT_BUS_ERROR"] += 1
        self.expected.notes.append(f"job {job.job_id}: {error['kind']} write at result ring entry "
                                   f"{error['index']} failed")
        return jobs.STATUS_BUS_ERROR

    def error_target(self, error):
        """(kind, number of the job's cell record) of a failed write, or None."""
        if error is None:
            return None
        return (error["kind"], error["position"] - self.visible)

    def run_tracking(self, job, counts, start_high, error):
        settings = self.settings(job)
        headroom = self.registers.get("INGRESS") & 0x7
        abort = self.pending("abort")
        bracket = None
        if abort is not None:
            bracket = (abort, abort + self.samples(job, ABORT_CYCLES) + tracking.BURST_SAMPLES)
        target = self.error_target(error)
        try:
            schedule = tracking.Schedule(job, self.registers.ssb_table, settings.half_range,
                                         self.start_low, start_high)
            entries, more = self.run_schedule(job, schedule, settings, headroom, None if target else bracket)
        except tracking.ScheduleError as failure:
            raise ModelError(str(failure)) from failure
        outcome = self.time_tracking(job, entries, more, start_high, bracket, target)
        status = jobs.STATUS_DONE
        if outcome["abort"] == "taken":
            status = jobs.STATUS_ABORTED
            self.actions.remove(("abort", abort))
            self.expected.notes.append(f"job {job.job_id} aborted at {abort}")
        elif outcome["abort"] == "before":
            self.actions.remove(("abort", abort))
            self.expected.notes.append(f"abort at {abort} discarded because no job was active")
        if outcome["error"] == "taken":
            status = self.take_error(error, job, "taken")
        if outcome["stop"] is not None and schedule.skipped:
            raise ModelError(f"job {job.job_id}: the model does not time a skipped window against an abort "
                             f"or a bus error")
        counts["skipped"] += schedule.skipped
        self.commit_tracking(job, entries, outcome, counts)
        if outcome["stop"] is None:
            end_low = schedule.last_sample
            end_high = end_low + self.samples(job, TRACKING_JOB_CYCLES)
            self.start_cycles = TRACKING_JOB_CYCLES
        else:
            # the completion follows the kill once every slot is free
            end_low = outcome["stop"][0]
            end_high = outcome["stop"][1] + self.samples(job, REJECTED_JOB_CYCLES)
            self.start_cycles = -(-(end_high - end_low) * tracking.CLOCK_KHZ
                                  // (jobs.SCS_KHZ[job.scs] * 256 << job.dec_stages))
        self.start_low = max(self.start_low, end_low)
        return status, end_low, end_high

    def time_tracking(self, job, entries, more, start_high, bracket, target):
        """Outcome of an abort or a failed record write under the timing bounds, refused where they differ.

        more is set when the schedule was cut at the abort, so the job decides later than any entry ends.
        """
        timings = (search.FAST, search.MIDDLE, search.SLOW)
        lines = {timing.name: tracking.Timeline(entries, job.dec_stages, timing,
                                                lambda cycles: self.samples(job, cycles), more)
                 for timing in timings}
        starts = {search.FAST.name: self.start_low, search.MIDDLE.name: self.start_low,
                  search.SLOW.name: start_high}
        if bracket is not None and target is not None:
            if bracket[0] < lines[search.SLOW.name].decision + self.samples(job, REJECTED_JOB_CYCLES):
                raise ModelError(f"job {job.job_id}: the model does not combine an abort and a bus error "
                                 f"in one job")
            bracket = None
        if bracket is not None:
            low, high = bracket
            corners = [(search.FAST, low, None), (search.FAST, high, None), (search.MIDDLE, (low + high) // 2, None),
                       (search.SLOW, low, None), (search.SLOW, high, None)]
        elif target is not None:
            corners = [(search.FAST, None, "early"), (search.FAST, None, "late"), (search.MIDDLE, None, "middle"),
                       (search.SLOW, None, "early"), (search.SLOW, None, "late")]
        else:
            return {"abort": "none", "error": "none", "codes": [entry.code for entry in entries], "measured": {},
                    "stop": None}
        results = []
        for timing, abort_time, place in corners:
            result = lines[timing.name].stop(starts[timing.name], abort_time,
                                             None if place is None else (*target, place))
            if results:
                first = results[0]
                for key in ("abort", "error", "codes"):
                    if result[key] != first[key]:
                        raise ModelError(f"job {job.job_id}: the outcome depends on cycle timing ({key} "
                                         f"{result[key]} under the {timing.name} timing against {first[key]})")
            results.append(result)
        outcome = dict(results[0])
        measured = {}
        for number in {n for result in results for n in result["measured"]}:
            seen = [result["measured"].get(number) for result in results]
            measured[number] = "commit" if all(state == "commit" for state in seen) else "maybe"
        outcome["measured"] = measured
        stops = [result["stop"] for result in results if result["stop"] is not None]
        outcome["stop"] = (min(stops), max(stops)) if stops else None
        return outcome

    def commit_tracking(self, job, entries, outcome, counts):
        """Counts, records and measurement updates of a tracking job in issue order."""
        for number, entry in enumerate(entries):
            code = outcome["codes"][number]
            if code is None:
                continue
            counts["created"] += 1
            cand_ = entry.cand
            if code == cand.END_DROPPED:
                counts["dropped"] += 1
                self.counters["CNT_OVERRUN"] += 1
            elif code == cand.END_ABORTED:
                counts["aborted"] += 1
                state = outcome["measured"].get(number)
                if state is not None:
                    self.meas.apply(state, self.measurement(job, cand_, entry.out), measurement_job(job))
            elif code != cand.END_REPORTED:
                counts["failed"] += 1
            else:
                counts["reported"] += 1
                out = entry.out
                timing = record_timing(out["sync"]["fine_timing"], cand_.extra["expected"], job.dec_stages)
                fields = self.meas.report(self.measurement(job, cand_, out), measurement_job(job))
                values, masks = cell_record(job, cand_, out, timing, fields, self.res_index)
                self.write(values, masks, soft_bytes(out["dmrs"]["soft"]))

    def run_search(self, job, counts, start_high, error):
        settings = self.settings(job)
        headroom = self.registers.get("INGRESS") & 0x7
        abort = self.pending("abort")
        bracket = None
        if abort is not None:
            bracket = (abort, abort + self.samples(job, ABORT_CYCLES) + tracking.BURST_SAMPLES)
        target = self.error_target(error)
        try:
            result = search.SearchJob(self, job, settings, headroom).run(self.start_low, start_high, bracket,
                                                                         target)
        except search.SearchError as failure:
            raise ModelError(str(failure)) from failure
        status = jobs.STATUS_DONE
        if result.abort == "taken":
            status = jobs.STATUS_ABORTED
            self.actions.remove(("abort", abort))
            self.expected.notes.append(f"job {job.job_id} aborted at {abort}")
        elif result.abort == "before":
            self.actions.remove(("abort", abort))
            self.expected.notes.append(f"abort at {abort} discarded because no job was active")
        if result.error == "taken":
            status = self.take_error(error, job, "taken")
        counts.update(result.counts)
        self.saturation_seen += result.saturated
        self.counters["CNT_OVERRUN"] += result.overrun
        self.expected.notes.extend(f"job {job.job_id}: {note}" for note in result.notes)
        reports = iter(result.reports)
        for event in result.measured:
            cand_ = event["cand"]
            out = event["out"]
            point_job = search.SearchJob.point_job_of(job, cand_.extra["point"])
            if event["state"] != "report":
                self.meas.apply(event["state"], self.measurement(job, cand_, out), measurement_job(point_job))
                continue
            report = next(reports)
            self.expected.candidates.append((job.job_id, cand_, out))
            timing = record_timing(out["sync"]["fine_timing"], cand_.extra["expected"], job.dec_stages)
            fields = self.meas.report(self.measurement(job, cand_, out), measurement_job(point_job))
            cand_.extra["slot"] = report["slot"]
            values, masks = cell_record(point_job, cand_, out, timing, fields, self.res_index)
            self.write(values, masks, soft_bytes(out["dmrs"]["soft"]))
        # the completion follows the last point's drain, which the timing bounds enclose
        self.start_low = max(self.start_low, result.end)
        rate = jobs.SCS_KHZ[job.scs] * 256 << job.dec_stages
        self.start_cycles = TRACKING_JOB_CYCLES + -(-(result.end_high - result.end) * tracking.CLOCK_KHZ // rate)
        return status, result.end, result.end_high + self.samples(job, TRACKING_JOB_CYCLES)

    def measurement(self, job, cand_, out):
        """Measurement input with the extended timing N of the block's own timebase."""
        timing = record_timing(out["sync"]["fine_timing"], cand_.extra["expected"], job.dec_stages)
        block_timing = (timing + self.jump) & tracking.TIME_MASK
        extended = ((block_timing + ingress.group_delay(job.dec_stages)) & tracking.TIME_MASK) >> job.dec_stages
        return measurement_input(cand_, out, extended)

    # firmware actions at stream samples
    @staticmethod
    def samples(job, cycles):
        """Input samples in a number of cycles at the job's rate, or at the highest rate of the
        stream (one beat every 3 cycles) for a descriptor whose rate is not valid."""
        if job.scs not in jobs.SCS_KHZ or job.dec_stages > 6:
            return -(-2 * cycles // 3)
        return tracking.input_samples(job, cycles)

    def pending(self, kind):
        times = [at for name, at in self.actions if name == kind]
        return min(times) if times else None

    def discard_abort(self, job, start_low):
        """An abort between two jobs finds no job active and is discarded."""
        at = self.pending("abort")
        if at is not None and at + self.samples(job, ABORT_CYCLES) + tracking.BURST_SAMPLES < start_low:
            self.actions.remove(("abort", at))
            self.expected.notes.append(f"abort at {at} discarded before job {job.job_id}")

    def refuse_abort(self, job, start_low, end_high):
        at = self.pending("abort")
        if at is not None and at <= end_high:
            raise ModelError(f"abort at {at} may fall in the rejected job {job.job_id}, which the model "
                             f"does not time")

    def apply_enable_clear(self, job, start_high, end_low, end_high):
        """ENABLE cleared while a job runs: the job completes, and the next job waits for ENABLE."""
        at = self.pending("enable_clear")
        if at is None or at > end_high:
            return
        if at < start_high or at >= end_low:
            raise ModelError(f"ENABLE cleared at {at}, which may fall outside job {job.job_id} "
                             f"(from {start_high} to {end_low})")
        self.actions.remove(("enable_clear", at))
        self.expected.notes.append(f"ENABLE cleared at {at} in job {job.job_id}")
        self.start_cycles += RESUME_CYCLES

    def run_schedule(self, job, schedule, settings, headroom, bracket):
        """Every candidate of the schedule with the end the chain gives it, in issue order.

        With an abort bracket the schedule stops at the first window that
        opens after the latest abort, which no timing bound requests.
        """
        entries = []
        horizon = None if bracket is None else bracket[1] + self.samples(job, 2)
        for cand_ in schedule.candidates():
            if horizon is not None and cand_.extra["open_time"] > horizon:
                return entries, True
            held = self.stream.window(job, headroom, cand_.window_first, cand_.window_last)
            self.saturation_seen += held["saturated"]
            if held["status"] == "dropped":
                schedule.outcome(cand_, None)
                entries.append(tracking.Entry(cand_, cand.END_DROPPED, None))
                continue
            out = process(held["re"], held["im"], held["exp"], held["first"], cand_, settings)
            self.expected.candidates.append((job.job_id, cand_, out))
            code = search.END_CODE[out["end"]]
            schedule.outcome(cand_, out["sync"]["fine_timing"] if out["end"] == END_REPORTED else None)
            entries.append(tracking.Entry(cand_, code, out))
        return entries, False

    def finish(self, job_size, job_ci):
        final = []
        final.append(("JOB_CI", (job_ci + self.completed) % job_size, FULL))
        final.append(("RES_PI", self.res_index, FULL))
        final.append(("CNT_BEAT_DROP", self.counters["CNT_BEAT_DROP"], FULL))
        final.append(("CNT_OVERRUN", self.counters["CNT_OVERRUN"], FULL))
        final.append(("CNT_BUS_ERROR", self.counters["CNT_BUS_ERROR"], FULL))
        if self.fatal:
            # the stopped engine holds no job and discards its prefetch, so it reads idle once drained
            final.append(("STATUS", STATUS_FATAL | STATUS_IDLE, FULL))
        else:
            # no job held, nothing prefetched or in flight once every posted job has completed
            final.append(("STATUS", STATUS_IDLE, FULL))
        # the ingress runs longer than the windows by a cycle-dependent margin
        final.append(("CNT_SATURATION", self.saturation_seen, 0))
        self.expected.registers = final


def actions_of(program):
    """Firmware actions as (kind, timebase) pairs, in time order."""
    out = []
    for action in program.get("actions", []):
        kind = action["action"]
        if kind not in ACTIONS:
            raise ModelError(f"unknown action {kind}; the model knows {', '.join(ACTIONS)}")
        out.append((kind, int(action["at"])))
    return sorted(out, key=lambda pair: pair[1])


def bus_errors_of(program, res_first, res_size):
    """Failed writes and reads of the program: each record error at the number of the record that first
    writes its result ring entry, counted from the start."""
    out = []
    for entry in program.get("bus_errors", []):
        kind = entry["kind"]
        if kind not in BUS_ERROR_KINDS:
            raise ModelError(f"unknown bus error {kind}; the model knows {', '.join(BUS_ERROR_KINDS)}")
        index = int(entry["index"])
        error = {"kind": kind, "index": index, "beats": int(entry.get("beats", (1 << DESCRIPTOR_BEATS) - 1))}
        if kind == "descriptor":
            if not 0 < error["beats"] < 1 << DESCRIPTOR_BEATS:
                raise ModelError(f"descriptor read with the failed beats 0x{error['beats']:x}")
        else:
            if not 0 <= index < res_size:
                raise ModelError(f"bus error at result ring entry {index} of {res_size}")
            error["position"] = (index - res_first) % res_size
        out.append(error)
    return out


def record_timing(fine, expected, stages):
    """TIMING from the 32-bit fine timing, extended around the SSB-rate time of the window."""
    delay = ingress.group_delay(stages)
    around = (expected + delay) >> stages
    extended = around + tracking.signed32(fine - around)
    return ((extended << stages) - delay) & tracking.TIME_MASK


def measurement_input(cand, out, extended=None):
    """Fields of the measurement engine's input; extended is N, without which the table cannot be used."""
    det = out["dmrs"]
    fine = out["sync"]["fine_timing"] if extended is None else extended & 0xFFFF_FFFF
    fields = {
        "nid": out["sss"]["nid"],
        "issb": det["issb"],
        "fine_timing": fine,
        "index_known": cand.ssb_index_known,
        "ssb_index": cand.ssb_index,
        "signal_power": det["signal_power"],
        "noise_power": det["noise_power"],
        "power_exp": det["power_exp"],
        "re_exp": out["demod"]["re_exp"],
        "rssi_energy": out["demod"]["rssi_energy"],
        "rssi_exp": out["demod"]["rssi_exp"],
    }
    if extended is not None:
        fields["extended_timing"] = extended
    return fields


def measurement_job(job):
    return {"lmax": job.lmax, "scs_code": job.scs, "period_code": job.period_code, "dec_stages": job.dec_stages}


def jumps_of(program):
    """Timebase jumps as (number of the first job after the jump, input samples), in job order."""
    out = sorted((int(jump["before_job"]), int(jump["by"])) for jump in program.get("timebase_jumps", []))
    for before, by in out:
        if before <= 0 or by <= 0:
            raise ModelError(f"timebase jump of {by} before job {before}")
    return out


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


def run_program(program, base_dir, out_dir):
    model = BlockModel(program, base_dir)
    expected = model.run()
    write_expected(expected, out_dir)
    return expected


def run_file(program_path, out_dir):
    with open(program_path, encoding="utf-8") as handle:
        program = json.load(handle)
    return run_program(program, os.path.dirname(os.path.abspath(program_path)), out_dir)
