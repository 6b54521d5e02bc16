"""NR frame timing at the SSB rate and the input rate (TS 38.211 5.3.1, TS 38.213 4.1)."""

BLOCK = 256
CP_NORMAL = 18
TC_PER_SECOND = 480_000 * 4096

SCS_MU = {15: 0, 30: 1, 120: 3, 240: 4}
# G(D) of the ingress in input samples, and the last SSB-rate sample of an SSB after its PSS start
GROUP_DELAY = (0, 27, 61, 125, 253, 509, 1021)
SSB_LAST = 3 * (CP_NORMAL + BLOCK) + BLOCK - 1
DEFAULT_CASE = {15: "A", 30: "C", 120: "D", 240: "E"}

# first symbols of the candidate SSBs in a half frame
_CASE_BASE = {
    "A": ([2, 8], 14),
    "B": ([4, 8, 16, 20], 28),
    "C": ([2, 8], 14),
    "D": ([4, 8, 16, 20], 28),
    "E": ([8, 12, 16, 20, 32, 36, 40, 44], 56),
}
_CASE_SCS = {"A": 15, "B": 30, "C": 30, "D": 120, "E": 240}


class Numerology:
    def __init__(self, scs_khz, decimation, ssb_case=None, lmax=None):
        if scs_khz not in SCS_MU:
            raise ValueError(f"unsupported subcarrier spacing {scs_khz} kHz")
        if not 0 <= decimation <= 6:
            raise ValueError(f"decimation exponent {decimation} out of range")
        self.scs_khz = scs_khz
        self.mu = SCS_MU[scs_khz]
        self.decimation = decimation
        self.oversample = 1 << decimation
        self.ssb_case = ssb_case or DEFAULT_CASE[scs_khz]
        if _CASE_SCS[self.ssb_case] != scs_khz:
            raise ValueError(f"case {self.ssb_case} does not use {scs_khz} kHz")
        if lmax is None:
            lmax = 64 if scs_khz >= 120 else 8
        self.lmax = lmax
        self.scs_hz = scs_khz * 1000
        self.ssb_rate = BLOCK * self.scs_hz
        self.sample_rate = self.ssb_rate * self.oversample
        self.nfft = BLOCK * self.oversample
        self.cp = CP_NORMAL * self.oversample
        self.cp_extra = (2 << self.mu) * self.oversample
        self.symbols_per_half_ms = 7 << self.mu
        self.symbols_per_half_frame = 70 << self.mu
        self.half_frame = self.ssb_rate * 5 // 1000 * self.oversample
        self.ssb_first_symbols = self._first_symbols()

    def _first_symbols(self):
        base, step = _CASE_BASE[self.ssb_case]
        case = self.ssb_case
        if case in ("A", "C"):
            n_list = {4: [0, 1], 8: [0, 1, 2, 3]}[self.lmax]
        elif case == "B":
            n_list = {4: [0], 8: [0, 1]}[self.lmax]
        elif case == "D":
            if self.lmax != 64:
                raise ValueError("case D needs L_max 64")
            n_list = [0, 1, 2, 3, 5, 6, 7, 8, 10, 11, 12, 13, 15, 16, 17, 18]
        else:
            if self.lmax != 64:
                raise ValueError("case E needs L_max 64")
            n_list = [0, 1, 2, 3, 5, 6, 7, 8]
        return [b + step * n for n in n_list for b in base]

    def cp_length(self, symbol):
        """Cyclic prefix of a symbol of the half frame, in input samples."""
        if symbol % self.symbols_per_half_ms == 0:
            return self.cp + self.cp_extra
        return self.cp

    def useful_start(self, symbol):
        """Start of the useful part of a symbol, in input samples from the half-frame start."""
        long_cps = symbol // self.symbols_per_half_ms + 1
        return symbol * (self.nfft + self.cp) + self.cp + long_cps * self.cp_extra

    def pss_offset(self, ssb_index):
        """PSS useful-part start of an SSB index, in input samples from the half-frame start."""
        return self.useful_start(self.ssb_first_symbols[ssb_index])

    def ring_index(self, input_sample):
        """Capture-ring index of the SSB-rate sample nearest to an input sample, after the ingress delay."""
        return (input_sample + GROUP_DELAY[self.decimation] + (self.oversample >> 1)) >> self.decimation

    def ibar(self, ssb_index, half_frame_bit):
        """DMRS index i-bar of TS 38.211 7.4.1.4.1."""
        if self.lmax == 4:
            return (ssb_index & 3) + 4 * half_frame_bit
        return ssb_index & 7
