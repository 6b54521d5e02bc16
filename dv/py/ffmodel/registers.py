"""Register map and the effect of firmware writes."""

REGISTERS = {
    "ID": 0x000, "BUILD": 0x004, "CTRL": 0x008, "STATUS": 0x00C,
    "JOB_BASE_LO": 0x010, "JOB_BASE_HI": 0x014, "JOB_SIZE": 0x018, "JOB_PI": 0x01C,
    "JOB_CI": 0x020, "RES_BASE_LO": 0x024, "RES_BASE_HI": 0x028, "RES_SIZE": 0x02C,
    "RES_PI": 0x030, "RES_CI": 0x034, "SOFT_BASE_LO": 0x038, "SOFT_BASE_HI": 0x03C,
    "IRQ_STATUS": 0x040, "IRQ_ENABLE": 0x044, "IRQ_RAW": 0x048,
    "CNT_BEAT_DROP": 0x050, "CNT_SATURATION": 0x054, "CNT_OVERRUN": 0x058, "CNT_BUS_ERROR": 0x05C,
    "CG_OVERRIDE": 0x060, "CG_STATUS": 0x064, "ACTIVE_CYCLES": 0x068, "TOTAL_CYCLES": 0x06C,
    "TIMEBASE_LO": 0x070, "TIMEBASE_HI": 0x074,
    "THR_PSS_QUALITY": 0x080, "THR_SSS": 0x084, "THR_DMRS": 0x088, "FINE_SYNC": 0x08C,
    "INGRESS": 0x090, "SEARCH_CFAR": 0x094, "SEARCH_DISPATCH": 0x098,
    "SEARCH_DOMINANCE": 0x09C, "SEARCH_MERGE": 0x0A0,
}
SSB_TABLE = 0x100
# major version in the upper byte, minor in the lower
VERSION = 0x0100
NAMES = {offset: name for name, offset in REGISTERS.items()}

RESET = {
    "ID": 0x4646_4353, "JOB_SIZE": 2, "RES_SIZE": 2,
    "THR_PSS_QUALITY": 0x0800, "THR_SSS": 0x0800, "THR_DMRS": 0x0700,
    "FINE_SYNC": 0x0004_1080, "INGRESS": 0x1, "SEARCH_CFAR": 0x0C00,
    "SEARCH_DISPATCH": 0x1000, "SEARCH_DOMINANCE": 0x08, "SEARCH_MERGE": 0x0F,
}

# writable bits of the read-write registers
WRITE_MASK = {
    "CTRL": 0x3, "JOB_BASE_LO": 0xFFFF_FF80, "JOB_BASE_HI": 0xFF, "JOB_SIZE": 0x1FFF,
    "JOB_PI": 0xFFF, "JOB_CI": 0xFFF, "RES_BASE_LO": 0xFFFF_FFC0, "RES_BASE_HI": 0xFF,
    "RES_SIZE": 0x1FFF, "RES_PI": 0xFFF, "RES_CI": 0xFFF, "SOFT_BASE_LO": 0xFFFF_FC00,
    "SOFT_BASE_HI": 0xFF, "IRQ_ENABLE": 0x3FF, "CG_OVERRIDE": 0x3FF,
    "THR_PSS_QUALITY": 0xFFFF, "THR_SSS": 0xFFFF, "THR_DMRS": 0xFFFF, "FINE_SYNC": 0x1F_3FFF,
    "INGRESS": 0x7, "SEARCH_CFAR": 0xFFFF, "SEARCH_DISPATCH": 0xFFFF,
    "SEARCH_DOMINANCE": 0xFF, "SEARCH_MERGE": 0xFF,
}
READ_ONLY = {"ID", "BUILD", "STATUS", "IRQ_RAW", "CG_STATUS", "TOTAL_CYCLES", "TIMEBASE_LO", "TIMEBASE_HI"}
CLEAR_ON_WRITE = {"CNT_BEAT_DROP", "CNT_SATURATION", "CNT_OVERRUN", "CNT_BUS_ERROR", "ACTIVE_CYCLES"}
LOCKED = {"JOB_BASE_LO", "JOB_BASE_HI", "JOB_SIZE", "JOB_CI", "RES_BASE_LO", "RES_BASE_HI",
          "RES_SIZE", "RES_PI", "SOFT_BASE_LO", "SOFT_BASE_HI"}


class RegisterFile:
    """Register values as firmware sets them up before a run."""

    def __init__(self, build):
        self.build = build
        self.table_length = 64 if build["fr2"] else 8
        self.values = {name: RESET.get(name, 0) for name in REGISTERS}
        self.values["BUILD"] = (int(build["rx2"]) | int(build["fr2"]) << 1 | int(build["track"]) << 2
                                | self.table_length << 8 | VERSION << 16)
        self.ssb_table = [0] * 64
        self.errors = []

    def write(self, offset, value):
        """Apply one APB write; returns True when the write signals PSLVERR."""
        value &= 0xFFFF_FFFF
        if offset >= SSB_TABLE and offset < SSB_TABLE + 4 * 64 and offset % 4 == 0:
            index = (offset - SSB_TABLE) // 4
            if index >= self.table_length:
                return self._error(offset, value, "SSB_TABLE entry beyond the build's table")
            self.ssb_table[index] = value & 0xF_FFFF
            return False
        name = NAMES.get(offset)
        if name is None:
            return self._error(offset, value, "address not in the register map")
        if name in READ_ONLY:
            return self._error(offset, value, "write to a read-only register")
        locked = self.values["CTRL"] & 1 or self.values["STATUS"] & 1
        if name in LOCKED and locked:
            return self._error(offset, value, "locked register")
        if name in CLEAR_ON_WRITE:
            self.values[name] = 0
            return False
        if name == "IRQ_STATUS":
            self.values[name] &= ~value & 0x3FF
            return False
        if not self._in_range(name, value):
            return self._error(offset, value, "value out of range")
        self.values[name] = value & WRITE_MASK[name]
        if name == "CTRL":
            self.values[name] &= 0x1
        return False

    def _in_range(self, name, value):
        if name in ("JOB_SIZE", "RES_SIZE"):
            return 2 <= value <= 4096
        if name in ("JOB_PI", "JOB_CI"):
            return value < self.values["JOB_SIZE"]
        if name in ("RES_CI", "RES_PI"):
            return value < self.values["RES_SIZE"]
        return True

    def _error(self, offset, value, reason):
        self.errors.append((offset, value, reason))
        return True

    def get(self, name):
        return self.values[name]

    @property
    def fine_sync(self):
        return self.values["FINE_SYNC"]
