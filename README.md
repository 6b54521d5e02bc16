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

## Release 1.0

This is release 1.0 of the block. The BUILD register reads 0x0100 in bits 31:16 (major version 1, minor version 0), as the register header and the interface specification give. The release has every feature below, and no case is known in which the RTL gives wrong data or hangs. Its open points are listed under Known issues.

## Features

- AXI4-Stream sample input with two 16-bit I/Q samples per beat per antenna, up to 245.76 Msps, never stalled.
- SSB subcarrier spacings of 15, 30, 120 and 240 kHz, one or two receive antennas.
- Job ring and result ring in memory over a 128-bit AXI4 manager, APB4 registers and one level interrupt.
- Initial search over raster points and neighbour search in a timing window, with an overlap-save PSS matched filter, five frequency hypotheses, a CFAR peak manager with sorted lists per N_ID2 and eight candidates in flight.
- A candidate path of fine sync, SSB demodulation on the shared FFT, SSS detection with a retry for a second cell of the same N_ID2, DMRS detection of the eight i_SSB hypotheses, SSB-RSRP, RSSI and SINR measurement and equalized PBCH soft bits. Every search record carries the timing of its own cell, measured on that cell's SSS.
- Known-cell tracking of up to 8 cells with per-cell timing and drift.
- Build options RX2, FR2 and TRACK in one configuration struct. The default build has all three, and the reduced build (define `FF_BUILD_MIN`) has none.
- Clock gating of every datapath unit through one gating-cell wrapper.

The specification is in `doc/`: `interface.rst` (ports, registers, rings, records, ordering, errors), `microarchitecture.rst` (units, numeric formats and budgets), `design_review.rst` and `verification.rst`. The register header for software is `include/ff_cell_search_regs.h`.

## Build and test

The tools are Verilator 5.052, Icarus Verilog 13, slang, Yosys 0.69 with read_slang, Verible, gcc, and Python 3.11 with the packages in `dv/requirements.txt`.

```
.ci/run
```

runs the CI flow on a clean clone: it installs gcc and ccache when they are missing and the Python packages into `build/venv`, then runs lint, elab, the tests in the coverage builds (`make test-coverage`), the coverage report of that run (`make coverage-report`), formal and the mutants, and ends with a line of the form `N passed, N failed`. The targets can also be run one by one:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the reduced build |
| `make elab` | Yosys with read_slang on both builds, failing on an unintended latch, a combinational loop or a conflicting driver |
| `make test` | unit and top-level tests, with assertions on and random initial state |
| `make formal` | the SymbiYosys proofs and their simulation twins |
| `make top-long` | top-level tests over whole burst periods: initial search at every numerology, drift, power |
| `make latency` | the four latency tests, with the worst record latency per numerology |
| `make coverage` | line, branch and cover-point coverage of the top-level and unit tests |
| `make test-coverage` | `make test` in the coverage builds, writing the coverage data of every test |
| `make coverage-report` | the coverage report from the data of the last `make test-coverage` |
| `make mutants` | the 30 planted faults of `dv/mutants.tsv`, each run against its test on a copy of the RTL |
| `make perf` | the quantization loss, N_ID accuracy, residual CFO, FFT window placement and RTL bit-exactness measurements (about an hour) |
| `make synth` | synthesis of the whole block with the OpenROAD flow on ASAP7, built from one run per unit, a run of the top with its units as black boxes and one timing run of the linked netlists at the slow corner (`make -j2 synth`) |
| `make sta` | the timing run of the linked netlists alone |
| `make synth-units` | the same for every unit of the top level, each in its own run (`make -j2 -k synth-units`) |
| `make power` | power per unit with OpenSTA on the netlists of `make synth`, with register activity from RTL simulation of an initial search and of a tracking period (`make -j2 power`) |
| `make gate-top` | the netlists of `make synth` in Icarus from unknown state, with every control output known after reset |
| `make top_track_240k_gate` | the top-level test `top_track_240k` on the netlists of `make synth` in Verilator |

`.ci/run` took 17.1 minutes with six jobs on an otherwise idle eight-core machine. `make test` took 24.5 minutes with two jobs on two cores of the same machine, with its other cores idle (see Known issues).

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| record latency after the candidate's last SSB sample, four candidates queued, tracking, 15 kHz | 20,000 cycles | 11,653 cycles | `make latency` |
| the same at 30 kHz | 20,000 cycles | 10,201 cycles | `make latency` |
| the same at 120 kHz | 20,000 cycles | 9,103 cycles | `make latency` |
| the same at 240 kHz | 20,000 cycles | 8,961 cycles | `make latency` |
| record latency in initial search, two cells, 15 / 30 / 120 / 240 kHz | 20,000 cycles | 7,862 / 6,624 / 5,926 / 6,160 cycles | `make top-long` |
| record latency in neighbour search, four cells with overlapping SSBs and their windows complete before the first record, 15 / 30 / 120 / 240 kHz | 20,000 cycles | 10,341 / 6,403 / 9,650 / 13,224 cycles | `make top-long` |
| tracking datapath enables, one SSB per 20 ms, two periods, 15 kHz | 3% of cycles | 2.21% | `make top-long` |
| the same at 240 kHz | 3% of cycles | 0.17% | `make top-long` |
| quantization loss at 90% detection and 1% false alarm per window, two antennas, 2,000 streams per point from the input stream | 0.5 dB | 0.01 dB, with SEARCH_CFAR and SEARCH_DISPATCH at 0x0380 | `make perf-quant` |
| correct N_ID among reports at −3 dB, three-path channel, offsets across ±1.25 subcarriers, two antennas | 99% | 100.00% | `make perf-detect` |
| the same with one antenna | 99% | 99.33% | `make perf-detect` |
| residual CFO RMS at 0 dB, two antennas | 2% of the subcarrier spacing | 0.468% | `make perf-detect` |
| the same with one antenna | 2% of the subcarrier spacing | 0.641%, largest error 2.21% | `make perf-detect` |
| FFT window never after the first path, 1,000 streams at 0 dB, two antennas | no late window | 0 late | `make perf-earliest` |
| the same with one antenna | no late window | 0 late | `make perf-earliest` |
| RTL bit-exact against the bit-accurate model from the input stream to the records and soft bits | 100 streams | 100 of 100, no mismatch in 174 records and 63,936 soft bits | `make perf-rtl-exact` |
| setup slack after synthesis, slow corner, each of the 15 units alone | 0 ps | every unit +211.6 ps or more (capture ring +211.6 ps from its timebase input to its bad-window flags, fine sync +340.8 ps) | `make synth-UNIT` |
| setup slack of the whole block, linked netlists, slow corner | 0 ps | +340.8 ps, in fine sync; +503.2 ps on the worst path between units; hold +33.3 ps | `make synth` |
| cells and area of the whole block | — | 2,104,533 cells, 296,409 µm² (23,417 µm² of macros) | `make synth` |
| power of the whole block, typical corner, initial search at 30 kHz reporting two cells (6.29 ms window) | no budget | 22.41 mW: 11.71 internal, 2.26 switching, 8.44 leakage | `make power` |
| the same, tracking at 15 kHz with one SSB, average over one 20 ms period | no budget | 15.33 mW: 6.38 internal, 0.47 switching, 8.49 leakage | `make power` |
| the same, while the tracking datapath runs (0.44 ms of the period) | no budget | 21.95 mW: 11.15 internal, 2.32 switching, 8.48 leakage | `make power` |
| layout of each entry of `make pnr` (units below 40,000 cells whole, the worst-path submodule of a larger unit) with extracted parasitics at the slow and fast corners | every net routed, 0 router DRC violations, setup and hold slack of 0 ps or more | met by all ten entries, each with its gate-level test passing (worst BC hold +0.3 ps, worst WC setup +106.0 ps in the capture ring, see Layout by unit). Six large units have no entry below 40,000 cells | `make pnr-ENTRY` |

The tracking latency figures are the worst case over 12 records per numerology, with the SSB end early, mid and late in a 256-sample block. The initial-search latency figures come from two cells 6,000 input samples apart, and every search record waits for the cell timing of the SSS detector. In the neighbour-search cases four candidates are queued, but with overlapping SSBs the detectors fail some of them, so 3, 2, 2 and 4 records are measured. The signal-path figures run from the input sample stream at 30 kHz with DEC_STAGES 2 through the ingress, the PSS search, the candidate manager and the candidate path. At the reset search thresholds none of the noise-only streams dispatches a candidate, so the loss is measured with both search registers at 0x0380, where noise dispatches in 38% of the streams and the candidate thresholds set the 1% false alarm. The accuracy and CFO figures keep the reset values. The whole block is past 40,000 cells, so `make pnr` lays it out entry by entry from one configuration and constraint file, each large unit by the submodule that holds its worst path, and the physical design document lists the entries, their parameters and their results.

### Layout by unit

Each unit below 40,000 cells is laid out whole, and a larger unit by the submodule that holds its worst synthesis path, with the parameters its unit passes. Cells after layout include the clock tree and the hold and repair buffers, and area includes macros. The six units marked none have no part below 40,000 cells that holds their worst path, so they have no layout (see Known issues). The physical design document gives each entry's die, its gate-level test and the hold margin of its run.

| Unit | Laid out | Cells | Area (µm²) | WC setup / hold (ps) | BC setup / hold (ps) | Make target |
| --- | --- | --- | --- | --- | --- | --- |
| stream interface | `ff_stream_in`, whole | 2,331 | 246.2 | +1,493.8 / +48.8 | +1,557.7 / +14.0 | `make pnr-stream_in` |
| register file | `ff_csr`, whole | 15,082 | 1,839.4 | +727.7 / +53.2 | +1,169.0 / +1.1 | `make pnr-csr` |
| sequencer | tracking engine `ff_seq_track`, which holds the worst path | 21,128 | 2,843.0 | +959.9 / +73.6 | +1,432.4 / +15.7 | `make pnr-seq_track` |
| ingress | NCO `ff_ingress_nco`, `NumAnt` 2, which holds the worst path | 21,016 | 2,686.0 | +660.1 / +74.0 | +1,413.5 / +18.8 | `make pnr-ingress_nco` |
| capture ring | `ff_ring`, whole | 41,558 | 12,116.0 | +106.0 / +84.1 | +1,180.7 / +38.3 | `make pnr-ring` |
| FFT engine | none: the twiddle stage that holds the worst path has 43,813 cells | — | — | — | — | `make synth-pnr-fft_twiddle PNR_PARAMS.fft_twiddle='Stage 2'` |
| PSS search | none: the lag stage that holds the worst path has 45,346 cells with one antenna | — | — | — | — | `make synth-pnr-pss_lag PNR_PARAMS.pss_lag='Cfg 3'` |
| candidate manager | lag stage `ff_cand_lag`, which holds the worst path | 20,355 | 2,450.3 | +538.1 / +78.4 | +1,438.1 / +13.3 | `make pnr-cand_lag` |
| fine sync | none: the correlator that holds the worst path has 57,566 cells with one antenna | — | — | — | — | `make synth-pnr-fine_sync_corr PNR_PARAMS.fine_sync_corr='NumAnt 1'` |
| CORDIC (shared) | `ff_cordic`, whole | 17,304 | 2,452.1 | +1,383.9 / +61.5 | +1,746.2 / +0.3 | `make pnr-cordic` |
| demodulator | none: the RE extraction that holds the worst path has 90,716 cells | — | — | — | — | `make synth-pnr-demod_extract` |
| RE buffer | `ff_rebuf`, whole, with its macros | 7,683 | 9,437.7 | +1,482.8 / +77.1 | +1,779.1 / +50.6 | `make pnr-rebuf` |
| SSS detector | product stage `ff_sss_prod`, `TagW` 1, which holds the worst path | 37,178 | 4,990.0 | +495.8 / +79.0 | +1,644.3 / +9.9 | `make pnr-sss_prod` |
| DMRS detector | none: the channel estimate that holds the worst path has 62,234 cells | — | — | — | — | `make synth-pnr-dmrs_chan` |
| measurement unit | none: its top level holds 73,303 of its 74,614 cells | — | — | — | — | `make synth-pnr-meas PNR_PARAMS.meas='Cfg 3'` |
| result DMA | `ff_dma`, whole | 21,384 | 2,760.2 | +1,029.7 / +70.7 | +1,357.3 / +11.5 | `make pnr-dma` |

Every figure of the table was measured by the make target in its row, on the current sources unless said here. The synthesis figures come from one `make synth-UNIT` run per unit and `make synth-top`, timed together by `make sta`, and `make power`, `make gate-top` (Icarus, from unknown state, every control output known after reset) and `make top_track_240k_gate` (Verilator, records matching the model) ran on those netlists and passed. `make pnr-cand_lag` ran on the sources before the floating-point metric of the candidate lists, with its sign-off and `gate-cand_lag` passing, and `make synth-pnr-cand_lag` gives the same netlist on that tree and on the current sources apart from source attributes. The other nine layouts ran on the release sources, whose modules have not changed since (physical design document, Layout results). No layout entry holds the changed part of the candidate manager, so no layout was run again, and the tree holds no engineering-change script or patch. `make latency`, `make top-long` (21 tests) and the four targets of `make perf` passed. `.ci/run` passed on a clean clone with an empty HOME: 6 steps and 147 tests passed, 99.0% of lines and 97.1% of branches covered with every cover point hit, 26 mutants killed, 2 waived and 2 equivalent, in 17.1 minutes with six jobs.

## Known issues

`doc/known_issues.rst` lists every known issue with its reason. The main ones of release 1.0:

- The search settings are not calibrated for cells that send data in the symbols next to their SSBs.
- Six large units (FFT engine, PSS search, fine sync, demodulator, DMRS detector, measurement unit) have no layout entry below 40,000 cells, and four (sequencer, ingress, candidate manager, SSS detector) are laid out only by the submodule that holds their worst path.
- The layouts time their ports against one neighbour clock latency at both corners, which no unit's own tree matches at both, so they carry hold buffers for a skew that the block's own tree would not have.
- `make test` took 24.5 minutes on two cores, against the ten minutes aimed at, and `.ci/run` has not been timed on two cores with the current tests.
- The weaker of two cells of one N_ID2 is retried only when it ranks second on the shared channel estimate, and its PBCH soft bits share their resource elements with the stronger cell.
- Tracking with one antenna is tested only at unit level.
