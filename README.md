# filefish-ics

filefish-ics is a 5G NR cell search subsystem for an always-on handset modem, written in SystemVerilog for one 368.64 MHz clock on ASAP7. It sits beside the main receiver on the digital front end's sample stream. Firmware queues jobs in memory, and the block returns cell IDs, timing, frequency offset, SSB measurements and equalized PBCH soft bits for an external polar decoder.

```
              +---------+   +--------------+   +-----------+   +-------------+
 s_axis ----->| ingress |-->| capture ring |-->| fine sync |-->| demodulator |<--> FFT
 (AXI4-S)     | NCO, HB |   | 2 x 4,096    |   +-----------+   +------+------+
              | BFP     |   +--------------+                          | RE buffer
              +----+----+                                      +------v------+
                   | search rate                               | SSS, DMRS   |
                   v                                           | measurement |
              PSS search --> candidate manager                 +------+------+
                                    |                                 |
 apb -------> registers <------> sequencer ---------------------> result DMA <--> m_axi
                  |                                                              (AXI4)
 irq_o <----------+
```

## Features

- AXI4-Stream sample input with two 16-bit I/Q samples per beat per antenna, up to 245.76 Msps, never stalled.
- SSB subcarrier spacings of 15, 30, 120 and 240 kHz, one or two receive antennas.
- Job ring and result ring in memory over a 128-bit AXI4 manager, APB4 registers and one level interrupt.
- Known-cell tracking of up to 8 cells with per-cell timing and drift.
- Build options RX2, FR2 and TRACK in one configuration struct. The default build has all three, and the reduced build (define `FF_BUILD_MIN`) has none.
- Clock gating of every datapath unit through one gating-cell wrapper.

The specification is in `doc/`: `interface.rst` (ports, registers, rings, records, ordering, errors), `microarchitecture.rst` (units, numeric formats and budgets), `design_review.rst` and `verification.rst`. The register header for software is `include/ff_cell_search_regs.h`.

## Build and test

The tools are Verilator 5.052, Icarus Verilog 13, slang, Yosys 0.69 with read_slang, Verible, gcc, and Python 3.11 with the packages in `dv/requirements.txt`.

```
.ci/run
```

runs the CI flow on a clean clone: it installs the Python packages into `build/venv`, then runs `make lint`, `make elab` and `make test`, and ends with a line of the form `N passed, N failed`. The targets can also be run one by one:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the reduced build |
| `make elab` | Yosys with read_slang on both builds, failing on an unintended latch, a combinational loop or a conflicting driver |
| `make test` | unit and top-level tests, with assertions on and random initial state |
| `make latency` | the four latency tests, with the worst record latency per numerology |
| `make perf` | the quantization loss, N_ID accuracy, residual CFO and RTL bit-exactness measurements (about half an hour on 8 cores) |

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| record latency after the candidate's last SSB sample, four candidates queued, 15 kHz | 20,000 cycles | 11,601 cycles | `make latency` |
| the same at 30 kHz | 20,000 cycles | 10,149 cycles | `make latency` |
| the same at 120 kHz | 20,000 cycles | 9,039 cycles | `make latency` |
| the same at 240 kHz | 20,000 cycles | 8,851 cycles | `make latency` |
| tracking datapath enables, one SSB per 20 ms at 15 kHz, with stand-in units | 3% of cycles | 1.944% | `make test-seq-power` |
| quantization loss at 90% detection and 1% false alarm per window, two antennas, 2,000 trials per point | 0.5 dB | −0.01 dB | `make perf-quant` |
| correct N_ID among detections at −3 dB, three-path channel, offsets across ±1.25 subcarriers, two antennas | 99% | 100.00% | `make perf-detect` |
| the same with one antenna | 99% | 98.56%, missed | `make perf-detect` |
| residual CFO RMS at 0 dB, two antennas | 2% of the subcarrier spacing | 0.488% | `make perf-detect` |
| the same with one antenna | 2% of the subcarrier spacing | 0.697% | `make perf-detect` |
| RTL bit-exact against the bit-accurate model | 100 trials | 100 of 100 | `make perf-rtl-exact` |

The latency figures are the worst case over 12 records per numerology, with the SSB end early, mid and late in a 256-sample block. The signal-path figures run the candidate path from the ring onward; the halfband chain and the PSS search are not in them, and each candidate takes the nearest of the five search hypotheses as its coarse CFO. No layout has been run on the whole block.

## Known issues

See `doc/known_issues.rst`.
