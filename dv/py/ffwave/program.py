"""Register writes and job descriptors of a case, for the testbench and the reference model."""

from fractions import Fraction

from .frame import Numerology

REGISTERS = {
    "CTRL": 0x008,
    "JOB_BASE_LO": 0x010,
    "JOB_BASE_HI": 0x014,
    "JOB_SIZE": 0x018,
    "JOB_PI": 0x01C,
    "JOB_CI": 0x020,
    "RES_BASE_LO": 0x024,
    "RES_BASE_HI": 0x028,
    "RES_SIZE": 0x02C,
    "RES_PI": 0x030,
    "RES_CI": 0x034,
    "SOFT_BASE_LO": 0x038,
    "SOFT_BASE_HI": 0x03C,
    "IRQ_ENABLE": 0x044,
    "CG_OVERRIDE": 0x060,
    "THR_PSS_QUALITY": 0x080,
    "THR_SSS": 0x084,
    "THR_DMRS": 0x088,
    "FINE_SYNC": 0x08C,
    "INGRESS": 0x090,
    "SEARCH_CFAR": 0x094,
    "SEARCH_DISPATCH": 0x098,
    "SEARCH_DOMINANCE": 0x09C,
    "SEARCH_MERGE": 0x0A0,
}
SSB_TABLE = 0x100
CLOCK_HZ = 368_640_000
FINE_SYNC_RESET = 0x0004_1080

BUILDS = {
    "default": {"rx2": True, "fr2": True, "track": True},
    "min": {"rx2": False, "fr2": False, "track": False},
}
SCS_CODE = {15: 0, 30: 1, 120: 3, 240: 4}
LMAX_CODE = {4: 0, 8: 1, 64: 2}
PERIOD_CODE = {5: 0, 10: 1, 20: 2, 40: 3, 80: 4, 160: 5}
JOB_TYPE = {"initial": 1, "neighbour": 2, "tracking": 3}
# search jobs take 1 to 32, and the largest leaves an early end to the cases that set it
SEARCH_CELLS_WANTED = 32

RING_DEFAULTS = {
    "job_base": 0x0001_0000,
    "job_size": 8,
    "job_first": 0,
    "res_base": 0x0002_0000,
    "res_size": 16,
    "res_first": 0,
    "soft_base": 0x0010_0000,
}


def nco_step(offset_hz, sample_rate):
    """Turns per input sample x 2^32 that move an SSB at offset_hz to DC."""
    if abs(offset_hz) >= sample_rate / 2:
        raise ValueError("SSB offset outside the stream bandwidth")
    return round(-offset_hz * (1 << 32) / sample_rate) & 0xFFFF_FFFF


def symbol_phase_step(f_ssb_hz, scs_hz):
    """SYMBOL_PHASE: 2^16 x frac(f_SSB x 274 / (256 x scs)), rounded."""
    turns = Fraction(f_ssb_hz * 274, 256 * scs_hz)
    fraction = turns - (turns.numerator // turns.denominator)
    return int(fraction * (1 << 16) + Fraction(1, 2)) & 0xFFFF


def signed_field(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if not low <= value <= high:
        raise ValueError(f"{value} does not fit {bits} signed bits")
    return value & ((1 << bits) - 1)


def segment_starts(waves):
    """First input sample of each segment of the stream."""
    starts = [0]
    for wave in waves[:-1]:
        starts.append(starts[-1] + int(wave["samples"]))
    return starts


class Program:
    def __init__(self, case):
        self.case = case
        wave = case["wave"]
        self.build_name = case.get("build", "default")
        self.build = BUILDS[self.build_name]
        self.waves = [wave] + list(case.get("segments", []))
        self.numerologies = [Numerology(int(w["scs_khz"]), int(w.get("decimation", 0)), w.get("ssb_case"),
                                        w.get("lmax")) for w in self.waves]
        self.segment_starts = segment_starts(self.waves)
        for num in self.numerologies[1:]:
            if num.sample_rate != self.numerologies[0].sample_rate:
                raise ValueError("every segment of a stream must have the input rate of the first")
        self.num = self.numerologies[0]
        self.wave = wave
        self.rings = dict(RING_DEFAULTS)
        self.rings.update(case.get("rings", {}))
        self.registers = []
        self.jobs = []
        self.timebase_offset = int(case.get("timebase_offset", 0))
        self.jumps = [(int(j["before_job"]), int(j["by"])) for j in case.get("timebase_jumps", [])]
        self._registers()
        first = self.rings["job_first"]
        for number, job in enumerate(case.get("jobs", [])):
            index = (first + number) % self.rings["job_size"]
            self.jobs.append({"ring_index": index, "words": self._descriptor(job)})
        self._check_jumps()
        self.testbench_words = [self._shifted(job, entry["words"], self.job_offset(number))
                                for number, (job, entry) in enumerate(zip(case.get("jobs", []), self.jobs))]

    def _registers(self):
        rings = self.rings
        write = self.registers.append
        write((REGISTERS["JOB_BASE_LO"], rings["job_base"] & 0xFFFF_FF80))
        write((REGISTERS["JOB_BASE_HI"], (rings["job_base"] >> 32) & 0xFF))
        write((REGISTERS["JOB_SIZE"], rings["job_size"]))
        write((REGISTERS["JOB_CI"], rings["job_first"]))
        write((REGISTERS["RES_BASE_LO"], rings["res_base"] & 0xFFFF_FFC0))
        write((REGISTERS["RES_BASE_HI"], (rings["res_base"] >> 32) & 0xFF))
        write((REGISTERS["RES_SIZE"], rings["res_size"]))
        write((REGISTERS["RES_PI"], rings["res_first"]))
        write((REGISTERS["RES_CI"], rings["res_first"]))
        write((REGISTERS["SOFT_BASE_LO"], rings["soft_base"] & 0xFFFF_FC00))
        write((REGISTERS["SOFT_BASE_HI"], (rings["soft_base"] >> 32) & 0xFF))
        for name, value in self.case.get("registers", {}).items():
            write((REGISTERS[name], int(value)))
        table_len = 64 if self.build["fr2"] else 8
        for index in range(min(table_len, len(self.num.ssb_first_symbols))):
            offset = self.num.pss_offset(index) // self.num.oversample
            write((SSB_TABLE + 4 * index, offset))

    def job_offset(self, number):
        """Timebase of the block minus that of the stream while job number runs."""
        return self.timebase_offset + sum(by for before, by in self.jumps if before <= number)

    def _check_jumps(self):
        """A jump keeps ring blocks and the NCO phase of every later job, as the moved timebase must."""
        previous = 0
        for before, by in self.jumps:
            if not 0 < before < len(self.jobs) or before <= previous or by <= 0:
                raise ValueError("timebase jumps go forward, each before a later job other than the first")
            previous = before
            for entry in self.jobs[before:]:
                stages = (entry["words"][1] >> 4) & 0x7
                if by % (4096 << stages) or entry["words"][2]:
                    raise ValueError(f"a jump of {by} needs a multiple of 4,096 x 2^D and NCO_STEP 0 in later jobs")

    def segment_of(self, job):
        number = int(job.get("segment", 0))
        if not 0 <= number < len(self.waves):
            raise ValueError(f"job names segment {number}, the case has {len(self.waves)}")
        return number

    def fine_half_range(self):
        value = FINE_SYNC_RESET
        for offset, written in self.registers:
            if offset == REGISTERS["FINE_SYNC"]:
                value = written
        return (value >> 8) & 0x3F

    def _common(self, job, words):
        segment = self.segment_of(job)
        wave = self.waves[segment]
        num = self.numerologies[segment]
        default_wanted = SEARCH_CELLS_WANTED if job["type"] in ("initial", "neighbour") else 0
        words[0] = JOB_TYPE[job["type"]] | (int(job.get("job_id", 0)) << 16)
        words[1] = (SCS_CODE[num.scs_khz]
                    | (num.decimation << 4)
                    | (LMAX_CODE[num.lmax] << 8)
                    | (PERIOD_CODE[int(wave.get("period_ms", 20))] << 10)
                    | (int(job.get("retry", 0)) << 16)
                    | (int(job.get("num_periods", 1)) << 24))
        offset_hz = float(wave.get("ssb_offset_hz", 0.0)) + float(job.get("nco_error_hz", 0.0))
        words[2] = nco_step(offset_hz, num.sample_rate)
        f_ssb = int(wave.get("f0_hz", 0))
        words[3] = (symbol_phase_step(f_ssb, num.scs_hz)
                    | (int(job.get("exp_floor", 0)) << 16)
                    | (int(job.get("cells_wanted", default_wanted)) << 24))
        start = int(job.get("start", 0))
        words[4] = start & 0xFFFF_FFFF
        words[5] = (start >> 32) & 0xFFFF

    def half_frame_start(self, cell, ssb_index, lead, segment=0):
        """First burst half-frame of a cell whose SSB lies at least lead input samples into its segment."""
        wave = self.waves[segment]
        num = self.numerologies[segment]
        period = int(wave.get("period_ms", 20)) // 5
        origin = int(wave.get("frame_start", 0)) + int(cell.get("delay", 0))
        origin += int(wave.get("burst_half_frame", 0)) * num.half_frame
        step = period * num.half_frame
        start = origin - ((origin + num.pss_offset(ssb_index) - lead) // step) * step
        while start + num.pss_offset(ssb_index) < lead:
            start += step
        return start

    def _tracking(self, job, words):
        segment = self.segment_of(job)
        num = self.numerologies[segment]
        cells = job["cells"]
        if not 1 <= len(cells) <= 8 and not job.get("allow_bad_count"):
            raise ValueError("a tracking job lists 1 to 8 cells")
        words[6] = len(cells) & 0xF
        lead = int(job.get("lead", 0))
        wave_cells = self.waves[segment].get("cells", [])
        for c, entry in enumerate(cells):
            source = wave_cells[entry["cell"]] if "cell" in entry else {}
            nid = int(entry.get("nid", source.get("nid", 0)))
            ssb_index = int(entry.get("ssb_index", 0))
            if "half_frame" in entry:
                half_frame = int(entry["half_frame"])
            else:
                half_frame = self.half_frame_start(source, ssb_index, lead, segment)
            if segment:
                # the SSB table holds the first segment's offsets, so HALF_FRAME is moved to put
                # HALF_FRAME + 2^D x SSB_TABLE on the segment's PSS
                table = self.num.pss_offset(ssb_index) // self.num.oversample
                half_frame += self.segment_starts[segment] + num.pss_offset(ssb_index) - (table << num.decimation)
            half_frame += int(entry.get("timing_error", 0))
            if half_frame < 0:
                raise ValueError("half-frame start before the stream; move frame_start later")
            cfo = float(entry.get("cfo_sc", source.get("cfo_sc", 0.0))) + float(entry.get("cfo_error_sc", 0.0))
            words[8 + 3 * c] = nid | (ssb_index << 16)
            words[9 + 3 * c] = half_frame & 0xFFFF_FFFF
            words[10 + 3 * c] = ((half_frame >> 32) & 0xFFFF) | (signed_field(round(cfo * 4096), 16) << 16)

    def _raster(self, job, words):
        """Raster points of an initial job, with point raster_point centred on the stream's SSB.

        Points lie raster_step_hz apart in absolute frequency. NCO_STEP and
        SYMBOL_PHASE of the first point are set so that point raster_point
        gets exactly the values of the SSB centre.
        """
        num = self.num
        words[6] = int(job.get("raster_count", 1)) & 0xFFFF
        if "raster_step_hz" in job:
            step_hz = int(job["raster_step_hz"])
            point = int(job.get("raster_point", 0))
            nco_increment = nco_step(step_hz, num.sample_rate)
            phase_increment = symbol_phase_step(step_hz, num.scs_hz)
            words[2] = (words[2] - point * nco_increment) & 0xFFFF_FFFF
            phase = (words[3] & 0xFFFF) - point * phase_increment
            words[3] = (words[3] & 0xFFFF_0000) | (phase & 0xFFFF)
            words[7] = nco_increment
            words[8] = phase_increment
        words[7] = int(job.get("raster_nco_step", words[7])) & 0xFFFF_FFFF
        words[8] = int(job.get("raster_phase_step", words[8])) & 0xFFFF

    def _descriptor(self, job):
        words = [0] * 32
        if job["type"] != "raw":
            self._common(job, words)
            if job["type"] == "tracking":
                self._tracking(job, words)
            elif job["type"] == "initial":
                self._raster(job, words)
            elif job["type"] == "neighbour":
                words[6] = int(job.get("window_offset", 0)) & 0xFF_FFFF
                words[7] = int(job.get("window_length", 0)) & 0xFF_FFFF
        for index, value in job.get("words", {}).items():
            words[int(index)] = int(value) & 0xFFFF_FFFF
        for index, value in job.get("set_bits", {}).items():
            words[int(index)] |= int(value) & 0xFFFF_FFFF
        return words

    def _shifted(self, job, words, offset):
        """Descriptor for a block whose timebase is ahead of the stream by offset while the job runs.

        The model runs on the unshifted program, and the testbench adds the
        offset to the timing of every expected record of the job.
        """
        words = list(words)
        if offset == 0:
            return words
        if job["type"] == "tracking":
            for c in range(words[6] & 0xF):
                start = words[9 + 3 * c] | (words[10 + 3 * c] & 0xFFFF) << 32
                start = (start + offset) & 0xFFFF_FFFF_FFFF
                words[9 + 3 * c] = start & 0xFFFF_FFFF
                words[10 + 3 * c] = (words[10 + 3 * c] & 0xFFFF_0000) | (start >> 32)
        elif job["type"] in ("initial", "neighbour"):
            start = (words[4] | (words[5] & 0xFFFF) << 32) + offset
            words[4] = start & 0xFFFF_FFFF
            words[5] = (words[5] & 0xFFFF_0000) | ((start >> 32) & 0xFFFF)
        return words

    def model_view(self, truth=None, beats_name="beats.hex"):
        view = {
            "build": self.build,
            "antennas": 2 if self.build["rx2"] else 1,
            "beats": beats_name,
            "registers": [[offset, value] for offset, value in self.registers],
            "jobs": self.jobs,
        }
        if truth is not None:
            view["events"] = dict(self.events(truth))
        if self.jumps:
            view["timebase_jumps"] = [{"before_job": before, "by": by} for before, by in self.jumps]
        return view

    def beat_interval(self):
        """Cycles of the 368.64 MHz clock per beat at the input rate of the case."""
        cycles, remainder = divmod(CLOCK_HZ * 2, self.num.sample_rate)
        if remainder or cycles < 3:
            raise ValueError(f"input rate {self.num.sample_rate} is not a beat every 3 or more whole cycles")
        return cycles

    def expected_cells(self, truth):
        """Cells a search job must report exactly once: job number, N_ID, phase, earliest timing and point.

        The phase is the PSS useful-part start of the cell's SSB index modulo
        the burst period, in input samples. from_period names the first period
        of the job, counted from START, in which the record may fall. The
        raster point of a cell of an initial job is its own raster_point, or
        else the job's point centred on the SSB. Other jobs give -1, which
        the testbench takes as any point.
        """
        out = []
        for number, job in enumerate(self.case.get("jobs", [])):
            segment = self.segment_of(job)
            wave = self.waves[segment]
            period = int(wave.get("period_ms", 20)) // 5 * self.numerologies[segment].half_frame
            first_cell = sum(len(earlier.get("cells", [])) for earlier in self.waves[:segment])
            job_point = -1
            if job["type"] == "initial":
                job_point = int(job.get("raster_point", 0)) if "raster_step_hz" in job else 0
            for entry in job.get("expect", []):
                cell = first_cell + entry["cell"]
                starts = [ssb["pss_start"] for ssb in truth["ssbs"]
                          if ssb["cell"] == cell and ssb["ssb_index"] == entry.get("ssb_index", 0)]
                if not starts:
                    raise ValueError(f"job {number} expects cell {entry['cell']}, which has no such SSB")
                nid = int(wave["cells"][entry["cell"]]["nid"])
                after = 0
                if "from_period" in entry:
                    after = int(job.get("start", 0)) + int(entry["from_period"]) * period
                if "raster_point" in entry and job["type"] != "initial":
                    raise ValueError(f"job {number} names a raster point for cell {entry['cell']}, "
                                     "which only an initial job has")
                point = int(entry.get("raster_point", job_point))
                if job["type"] == "initial" and not 0 <= point < int(job.get("raster_count", 1)):
                    raise ValueError(f"job {number} expects cell {entry['cell']} at raster point {point}, "
                                     f"outside its {int(job.get('raster_count', 1))} points")
                out.append((number, nid, starts[0] % period, after, point))
        return out

    def events(self, truth):
        """Stream samples at which a test acts, each given after the PSS start of one SSB of a cell."""
        out = []
        for name, event in self.case.get("events", {}).items():
            starts = [ssb["pss_start"] for ssb in truth["ssbs"]
                      if ssb["cell"] == event["cell"] and ssb["ssb_index"] == event.get("ssb_index", 0)]
            occurrence = int(event.get("occurrence", 0))
            if occurrence >= len(starts):
                raise ValueError(f"event {name} refers to an SSB that the stream does not hold")
            out.append((name, starts[occurrence] + int(event.get("after", 0))))
        return out

    def memory(self, number, job):
        """Ready percentages of AW, W, AR, B and R, latency bounds and seed of the memory while a job runs."""
        memory = job["memory"]
        ready = [int(value) for value in memory.get("ready", [100] * 5)]
        low, high = (int(value) for value in memory.get("latency", [1, 8]))
        seed = int(memory.get("seed", int(self.case.get("seed", 0)) + number))
        if len(ready) != 5 or not all(1 <= value <= 100 for value in ready) or not 1 <= low <= high:
            raise ValueError(f"job {number}: memory needs five percentages from 1 to 100 and 1 <= low <= high")
        return ready + [low, high, seed]

    def write_testbench(self, path, truth=None):
        stream = self.case.get("stream", {})
        interval = int(stream.get("interval", self.beat_interval()))
        with open(path, "w", encoding="ascii") as handle:
            handle.write(f"build {self.build_name}\n")
            handle.write(f"rings {self.rings['job_base']:x} {self.rings['job_size']} {self.rings['job_first']} "
                         f"{self.rings['res_base']:x} {self.rings['res_size']} {self.rings['res_first']} "
                         f"{self.rings['soft_base']:x}\n")
            handle.write(f"stream {interval} {int(stream.get('depth', 1))} {int(stream.get('idle_pct', 0))}\n")
            handle.write(f"oversample {self.num.oversample}\n")
            if self.timebase_offset:
                handle.write(f"timebase {self.timebase_offset:x}\n")
            for before, by in self.jumps:
                handle.write(f"jump {before} {by:x}\n")
            for offset, value in self.registers:
                handle.write(f"reg {offset:x} {value:x}\n")
            for job, words in zip(self.jobs, self.testbench_words):
                text = " ".join(f"{w:08x}" for w in words)
                handle.write(f"job {job['ring_index']} {text}\n")
            for number, job in enumerate(self.case.get("jobs", [])):
                if "memory" in job:
                    values = " ".join(str(value) for value in self.memory(number, job))
                    handle.write(f"memory {number} {values}\n")
            if truth is not None:
                for number, job in enumerate(self.case.get("jobs", [])):
                    if "expect" in job:
                        handle.write(f"expect_job {number}\n")
                for number, nid, phase, after, point in self.expected_cells(truth):
                    handle.write(f"expect_cell {number} {nid} {phase} {after} {point}\n")
                for name, sample in self.events(truth):
                    handle.write(f"event {name} {sample}\n")
            handle.write("end\n")
