from .frame import Numerology
from .waveform import WaveSpec, generate, symbol_phase_cycles
from . import beats
