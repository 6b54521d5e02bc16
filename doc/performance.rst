Performance
===========

The acceptance figures are measured on the reference model from the input sample stream. Every trial is one SSB burst in a stream at four times the SSB rate. The stream passes through the ingress (NCO, two halfband stages and block floating point), the PSS search and the candidate manager, and every dispatch runs through the candidate path of fine sync, the SSB demodulator, the SSS detector and the DMRS detector. The bit-accurate mode of the model follows the specification of every unit. The floating-point mode runs the same algorithms without rounding, saturation or block scaling. The RTL is compared with the bit-accurate model on the same streams, the candidate path from the dispatches and the whole block from the input stream. The scripts are in ``dv/perf``, the chain testbench in ``dv/chain``, and the make targets in ``dv/perf.mk``.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 22 30 18

   * - Target
     - Requirement
     - Measured
     - Make target
   * - Quantization loss at 90% detection and 1% false alarm per window, two antennas
     - at most 0.5 dB
     - 0.01 dB (90% points at −4.92 dB and −4.93 dB, false alarm 1.00% in both modes)
     - ``make perf-quant``
   * - Correct N_ID among reports at −3 dB, two antennas
     - at least 99%
     - 100.00% (1,078 of 1,078)
     - ``make perf-detect``
   * - Correct N_ID among reports at −3 dB, one antenna
     - at least 99%
     - 99.33% (887 of 893)
     - ``make perf-detect``
   * - Residual CFO RMS at 0 dB, two antennas
     - at most 2% of the subcarrier spacing
     - 0.468%
     - ``make perf-detect``
   * - Residual CFO RMS at 0 dB, one antenna
     - at most 2% of the subcarrier spacing
     - 0.641%
     - ``make perf-detect``
   * - FFT window never after the first path at 0 dB, two antennas
     - no late window in 1,000 streams
     - 0 late
     - ``make perf-earliest``
   * - The same with one antenna
     - no late window in 1,000 streams
     - 0 late
     - ``make perf-earliest``
   * - RTL candidate path bit-exact on the dispatches of 100 streams of the quantization set
     - every output equal
     - 74 of 74 dispatches, no mismatch in 88,578 fields
     - ``make perf-rtl-exact``
   * - RTL bit-exact from the input stream on 100 streams of the quantization set
     - every record field, soft bit and completion count equal
     - 100 of 100 streams, no mismatch in 174 records and 63,936 soft bits
     - ``make perf-rtl-exact``

The quantization loss is measured at 1% false alarm per window. At the reset values of SEARCH_CFAR and SEARCH_DISPATCH the search dispatches nothing in any of the 10,000 noise-only streams of either antenna count, so no candidate threshold can bring the false alarm up to its limit there. The loss runs therefore program both search registers lower, as firmware may, and calibrate the candidate thresholds at that setting (see Thresholds). ``make perf-detect`` and ``make perf-rtl-exact`` keep the reset values, where the calibration gives thresholds of 0 and a false alarm of 0 in 10,000 streams.

Neither the earliest-path rule nor the requirements name an antenna count, and the reduced build has one antenna, so the FFT window placement is held to the same target with one antenna and with two.

Test streams
------------

Every trial is generated at the input rate with the functions of the waveform generator ``ffwave`` and the impairments of the verification section, in this order:

1. an SSB at 30 kHz with a random N_ID, a random i_SSB (L_max of 8) and 864 random PBCH bits, every RE at unit power,
2. the per-symbol carrier phase of an SSB centre drawn between 3.3 and 4.2 GHz, with SYMBOL_PHASE set by the rule of the interface specification,
3. per antenna, the three-path channel with paths at 0, 1 and 12 SSB-rate samples and an independent uniform phase per path,
4. a carrier frequency offset drawn uniformly within ±1.25 subcarriers, and a raster offset of the SSB from the input DC drawn uniformly within ±10 MHz,
5. complex white Gaussian noise over the whole input band, per antenna, at the per-RE SNR of the point,
6. scaling to an RMS of 0.25 of full scale over signal and noise, and rounding to 16 bits.

The stream holds 12 SSB-rate blocks (12,288 input samples per antenna). DEC_STAGES is 2, and NCO_STEP moves the raster offset to DC. The offset that the NCO leaves, below 10^−6 subcarrier, is added to the true CFO. The first path's PSS useful part starts at a random SSB-rate index among the lags of search block 5. The ingress warms up on blocks 0 and 1, the first processed search block (block 3) sets the noise floors, and the CFAR test runs from block 4. The search stops after block 7, when the candidate manager is flushed, so the window of every dispatch lies within the stream. A sequencer with eight slots takes every dispatch at once and answers it. Within one burst no entry can be dispatched twice, so the answers do not change the dispatches. The duplicate rule of search jobs applies to the reports of a trial. Noise-only streams are drawn the same way without the SSB.

Every random draw of a trial is made from a seed that is fixed by the trial's measurement, antenna count and number. The SNR only scales the noise, so the points of one trial number share their signal, channel and noise shape, and the two models see the same stream.

.. list-table:: Settings of every run
   :header-rows: 1
   :widths: 34 22 44

   * - Register or field
     - Value
     - Note
   * - FINE_SYNC
     - 0x0004_1080
     - reset value: fraction 0x80, half range 16, advance 4
   * - INGRESS
     - 0x1
     - reset value, headroom 1
   * - SEARCH_CFAR, SEARCH_DISPATCH
     - 0x0C00, 0x1000
     - reset values, except 0x0380, 0x0380 in the quantization-loss runs
   * - SEARCH_DOMINANCE, SEARCH_MERGE
     - 10, 15
     - reset values
   * - DEC_STAGES, EXP_FLOOR
     - 2, 0
     -
   * - SCS, LMAX, PERIOD
     - 30 kHz, 8, 20 ms
     -
   * - RETRY, CELLS_WANTED
     - 1, 0
     - neither acts within one burst

The floating-point mode takes the stream before rounding through the ingress without quantization or block scaling, the search halfband and the exact correlations of the PSS search. Its lag powers are put into the 32-bit mantissa and exponent form that the candidate manager takes, with the exponent chosen per region, so both modes share the candidate manager. Its dispatches go through the floating-point candidate path.

Thresholds
----------

A noise-only stream is a false alarm when any of its dispatches would be reported, with any N_ID. The three thresholds (THR_PSS_QUALITY, THR_SSS and THR_DMRS) are set by one rule for each model and antenna count. Each model runs 10,000 noise-only streams with the thresholds at zero. For each stream the largest value of each metric over its dispatches is kept, or 0 when nothing was dispatched. Each threshold is then placed at the same rank of its own sorted values, so each step rejects the same share of noise on its own, and the lowest rank at which at most 1% of the streams report a candidate is taken. The bit-accurate thresholds are whole register values.

The rule is applied at two settings of the search registers. At the reset values it serves ``make perf-detect`` and ``make perf-rtl-exact``. For the quantization loss, SEARCH_CFAR and SEARCH_DISPATCH are both set to 0x0380, so a peak must be 3.5 times the noise floor to be reported and dispatched. At that value noise alone dispatches in more than a third of the streams, far more than the 1% that the thresholds must leave, so the false alarm is set by the three candidate thresholds and not by the search alone. A lower value would add dispatches, and run time, to every stream. The candidate manager has no floating-point mode, so both modes use the same search registers, and each mode takes its thresholds from its own noise-only streams.

.. list-table:: Calibration (``make perf-quant`` and ``make perf-detect`` run it first)
   :header-rows: 1
   :widths: 16 18 10 16 24 16

   * - SEARCH_CFAR, SEARCH_DISPATCH
     - Model
     - Antennas
     - Streams with a dispatch
     - Thresholds
     - False alarm
   * - 0x0C00, 0x1000
     - bit-accurate
     - 2
     - 0 of 10,000
     - 0, 0, 0
     - 0.00%
   * - 0x0C00, 0x1000
     - floating-point
     - 2
     - 0 of 10,000
     - 0, 0, 0
     - 0.00%
   * - 0x0C00, 0x1000
     - bit-accurate
     - 1
     - 0 of 10,000
     - 0, 0, 0
     - 0.00%
   * - 0x0380, 0x0380
     - bit-accurate
     - 2
     - 3,793 of 10,000
     - 1,804, 1,735, 829
     - 1.00%
   * - 0x0380, 0x0380
     - floating-point
     - 2
     - 3,786 of 10,000
     - 1,799.9, 1,729.1, 828.0
     - 1.00%

The noise-only streams at 0x0380 gave 5,188 dispatches in the bit-accurate mode and 5,179 in the floating-point mode. The quantization loss below was measured with these thresholds.

The thresholds are written once per model version into the perf build folder and reused by ``make perf-quant``, ``make perf-detect`` and ``make perf-rtl-exact``.

Quantization loss
-----------------

A trial is detected when one of its reports carries the N_ID that was sent. Both models run the same 2,000 streams with two antennas at each of five per-RE SNR points, from −6 dB to −3 dB in steps of 0.75 dB, with SEARCH_CFAR and SEARCH_DISPATCH at 0x0380 and the thresholds that each mode calibrated at that setting. For each model a probit curve (the normal distribution function of a straight line in SNR dB) is fitted to the 10,000 outcomes by maximum likelihood, and the 90% point is read from the fit. The loss is the bit-accurate 90% point minus the floating-point one. ``make perf-quant`` fails when the loss exceeds 0.5 dB or when a 90% point lies outside the measured points.

The points lie below −3 dB because at 0x0380 the search dispatches weak peaks and the candidate thresholds decide. ``make perf-quant`` took 24 minutes on three workers, after a calibration of 14 minutes, on the current sources.

.. list-table:: Detection at 1% false alarm per window, two antennas, 2,000 streams per point (``make perf-quant``)
   :header-rows: 1
   :widths: 25 25 25 25

   * - Per-RE SNR
     - Bit-accurate
     - Floating-point
     - Difference
   * - −6.00 dB
     - 68.80%
     - 68.80%
     - 0.00%
   * - −5.25 dB
     - 84.65%
     - 85.00%
     - −0.35%
   * - −4.50 dB
     - 94.45%
     - 94.45%
     - 0.00%
   * - −3.75 dB
     - 98.30%
     - 98.35%
     - −0.05%
   * - −3.00 dB
     - 99.80%
     - 99.80%
     - 0.00%

The fitted 90% points are −4.92 dB in the bit-accurate mode and −4.93 dB in the floating-point mode, a loss of 0.01 dB. The bit-accurate thresholds (PSS quality, SSS, DMRS) are 1,804, 1,735 and 829, with a false alarm of 1.00% per window, and noise alone dispatches in 37.93% of the windows.

Detection accuracy and residual CFO
-----------------------------------

``make perf-detect`` runs the bit-accurate model with the thresholds of the antenna count on 2,000 streams at −3 dB and on another 2,000 at 0 dB, for two antennas and for one. The accuracy is the share of reports that carry the N_ID that was sent. Every stream at −3 dB without a report of its cell, or with a report of another N_ID, is printed with its trial number, seed and the N_ID sent, and for each dispatch the step that failed or the N_ID found, or "no dispatch". The residual CFO of a report of the cell is its total CFO (fine sync plus the DMRS detector's residual) minus the offset that was applied, and its RMS over all such reports at 0 dB is given as a fraction of the subcarrier spacing.

.. list-table:: Bit-accurate model, 2,000 streams per row (``make perf-detect``)
   :header-rows: 1
   :widths: 14 20 22 14 15 15

   * - Antennas
     - Correct N_ID at −3 dB
     - Printed at −3 dB
     - Cell reported at −3 dB
     - CFO RMS at 0 dB
     - Largest CFO error at 0 dB
   * - 2
     - 1,078 of 1,078 (100.00%)
     - 922 without a dispatch
     - 53.90%
     - 0.468% (1,826 reports)
     - 1.72%
   * - 1
     - 887 of 893 (99.33%)
     - 1,107 without a dispatch, 6 wrong N_ID
     - 44.35%
     - 0.641% (1,631 reports)
     - 2.21%

``make perf-detect`` took 14 minutes for the calibration and 15 minutes for the measurement on three workers, on the current sources. With one antenna, 6 reports carry a wrong N_ID (trials 202, 1173, 1539, 1631, 1926 and 1949 at −3 dB). Each of them has its fine timing within one sample of the first path and its fine-sync CFO within 0.08 subcarrier, so these are errors of the SSS detector. Every other printed stream has no dispatch at all.

FFT window placement
--------------------

``make perf-earliest`` checks the earliest-path rule of fine sync on 1,000 streams at 0 dB per antenna count, in both model modes. The streams are the test streams above. The coarse timing is set by a random whole lag that keeps all three paths within the 16 lags on either side that fine sync searches, and the coarse CFO is the nearest search hypothesis. The FFT window of symbol 0 starts at the fine timing minus the advance of 4 samples. A window is late when it starts after the first path's useful part, and early when it starts more than 6 samples ahead of it, where the 12-sample path reaches into the window from the cyclic prefix. The target fails on any late window, and early windows are only counted.

.. list-table:: 1,000 streams per row (``make perf-earliest``)
   :header-rows: 1
   :widths: 14 14 14 58

   * - Antennas
     - Late
     - Early
     - Window start minus first path (samples: streams)
   * - 2
     - 0
     - 4
     - −16: 1, −9: 1, −7: 2, −6: 3, −5: 400, −4: 588, −3: 5
   * - 1
     - 0
     - 22
     - −22: 1, −21: 1, −18: 1, −17: 1, −13: 3, −12: 1, −10: 2, −9: 1, −8: 2, −7: 9, −6: 10, −5: 324, −4: 613, −3: 17, −2: 14

The rows are those of the bit-accurate mode. The floating-point mode has the same late and early counts, and its histograms move one stream (two antennas) and two streams (one antenna) to a neighbouring offset.

With the earlier rule (a floor of (5 × E) >> 6 and no lags ahead of −H) the same streams gave 5 late windows with one antenna, 7 or 8 samples after the first path, in both modes. In each of them the first two paths had faded, the floor set the threshold at 0.71 to 0.95 of the peak lag power, and the best span energy over the first paths was 0.49 to 0.80 of it. One of the five had its first path at −H, and only the three extra lags ahead of the range brought its span energy back above the threshold. The lower floor costs early windows, which the earlier rule gave 0 times with two antennas and 4 times with one.

``make perf-earliest`` also places the window for a single path without noise, 200 streams per antenna count drawn in the same way, with the coarse timing anywhere within the 16 lags. The window should start at the advance ahead of the path (−4).

.. list-table:: One path without noise, 200 streams per row (``make perf-earliest``)
   :header-rows: 1
   :widths: 14 22 40 24

   * - Antennas
     - Model
     - Window start minus path (samples: streams)
     - Clipped PSS samples, mean over early and other streams
   * - 2
     - bit-accurate
     - −5: 35, −4: 165
     - 146.8, 95.6
   * - 2
     - floating-point
     - −4: 200
     -
   * - 1
     - bit-accurate
     - −5: 41, −4: 159
     - 144.3, 111.9
   * - 1
     - floating-point
     - −4: 200
     -

A window one sample early stays within the cyclic prefix. It comes from the bit-accurate mode only. In a noiseless stream the ring blocks ahead of the SSB are silent, and the ingress scales each block with the exponent taken from the block before it, so the first block of the SSB gets exponent 0 and its samples clip at the 10-bit mantissa. A PSS sample counts as clipped when a mantissa of either part on any antenna is at −512 or 511, and the script gives the mean count per stream for the streams with an early window and for the others. The span that ends one lag ahead of the path lies near half of the peak lag power (0.47 in the floating-point mode), and the clipping moves it across the fraction in about a fifth of the streams, more often the more PSS samples clip. With noise at 30 dB per RE, which sets the exponent before the SSB, the 200 one-antenna streams gave 1 early window in a model run outside the make targets.

RTL chain
---------

The chain testbench ``tb_ff_chain`` (``dv/chain``) instantiates the capture ring, fine sync, the demodulator, the FFT engine, the RE buffer, the SSS and DMRS detectors and the measurement engine from the top-level file list, all on one free clock without gating. The FFT engine's search port is idle. Each record of its vector file is one dispatch of a stream. The record holds the bit-accurate ingress output of the stream from the first block of the dispatch's window to the end of its last block, moved to SSB-rate indices from 4,096 times the record number, and the candidate that the model's candidate manager dispatched. For each record the testbench opens the window in the ring ahead of its samples, writes the samples into the ring at the full rate of one every two cycles, and issues the candidate to fine sync when the ring reports the window complete. The measurement result and the soft bits are taken with 70% random ready, and the soft bits only after the measurement result, as the result DMA takes them. Record n uses slot n mod 8. A frequency-step failure leaves the window held, so the testbench closes it.

Every output of every unit is compared with the bit-accurate model chain:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Compared
   * - fine sync
     - ``fine_timing``, ``cfo``, ``pss_quality``, the candidate passed through, or the frequency-failure end and its slot
   * - demodulator
     - ``re_exp``, ``pss_metric``, ``rssi_energy``, ``rssi_exp``, every RE buffer word written (and that no other word is written), the window release slot
   * - SSS detector
     - ``nid``, ``sss_metric``, ``second_nid1``, ``second_metric``, ``second_valid``, or the identity-failure end
   * - DMRS detector
     - ``issb``, ``residual_cfo``, ``dmrs_metric``, ``signal_power``, ``noise_power``, ``power_exp``, the 864 soft bits and ``last``, or the DMRS-failure end
   * - measurement engine
     - RSRP, RSSI, SINR and the count, with the table kept across records as the model keeps it
   * - ring
     - the window opened without a stale answer, and no window dropped

Each result must also carry the previous unit's result unchanged. A mismatch is printed as the record, the unit, the field, the expected value and the value seen.

``make perf-rtl-exact`` runs the dispatches of trials 0 to 99 of the quantization set, trial n at SNR point n mod 5, with the bit-accurate two-antenna thresholds. 74 of the 100 streams dispatch one candidate each and 26 dispatch none. All 74 candidates are reported and match the model in every field (88,578 fields compared). ``make test-chain`` takes the first five dispatches of the quantization set, from its first nine streams, with thresholds set to give two reports and one of each failure end, and it is part of ``make test``. The C++ of the testbench is compiled without optimization because its compile time dominates that test. ``make test-chain-icarus`` runs the same five records in Icarus outside ``make test`` and matches as well.

RTL from the input stream
-------------------------

``make perf-rtl-exact`` also runs every trial through the whole block in the top-level testbench (``ff_tb_top``, default build, test ``top_program``), from the AXI4-Stream input to the records and soft bits in memory. The script ``dv/perf/stream_exact.py`` writes one case per trial into the perf build folder and runs the reference model on it. A case holds the trial's 16-bit samples as the beat file, starting at timebase 0 and followed by 8 blocks of zeros so that the job can finish, the register writes of the settings table with the calibrated thresholds, and one neighbour job. Each beat carries two samples, and a beat is offered every 24 cycles, the input rate of 30.72 MHz. The expected records, soft bits and final registers are those of the model's run of the same program.

.. list-table:: Neighbour job of every case
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Value
     - Note
   * - START
     - 3,712
     - first period start, above the setup bound with a margin
   * - WINDOW_OFFSET, WINDOW_LENGTH
     - 0, 587
     - coarse timings 943 to 1,529 admitted
   * - NUM_PERIODS, RETRY, CELLS_WANTED, EXP_FLOOR
     - 1, 1, 0, 0
     -
   * - NCO_STEP, SYMBOL_PHASE
     - of the trial
     -
   * - JOB_ID
     - 0x5E00 plus the trial number
     -

With these values the search interval runs from input sample 486 to 9,193, and under every timing bound of the model the PSS search processes blocks 3 to 7 and the candidate manager is flushed after block 7, as in the acceptance flow. The ingress output after its warm-up depends only on the samples and their timebase index, so the job reproduces the acceptance flow exactly. The script checks this for every trial: each dispatch of the acceptance run must lie in the timing window, and the model's reports of the job must equal the acceptance run's reports in N_ID, fine timing, PSS quality, SSS and DMRS metrics and CFO. A trial that fails either check, that the model cannot run, or whose simulation ends without a verdict counts as failed.

The testbench compares every cell record with the model's record under the model's mask, all 864 soft-bit bytes of each cell record, the completion record (status, JOB_ID, the eight counts and JOB_INDEX), and the final registers. It also applies its own checks of the record order, RES_PI, the result ring and the duplicate rule, and matches each cell record to the trial's SSB. One field is not compared with the model: END_TIME, which the model masks because it depends on cycle timing. RESULT_INDEX is checked against the ring entry instead. The script prints, for every trial, the records and soft bits compared and the mismatches, and a final line with the totals. A failed trial is printed with its seed, SNR, N_ID, beat file and the testbench's first error, decoded to the first differing field with its expected and seen values. The testbench ends the test at its first error, so later mismatches of the same trial are not counted.

``make perf-rtl-exact`` runs trials 0 to 99 of the quantization set, trial n at SNR point n mod 5, with the bit-accurate two-antenna thresholds at the reset search registers. The model runs a search whose first block starts at sample 0 of the stream, because the ingress presents block 2 onward whole from the first sample (microarchitecture specification, Ingress, Group delay and warm-up). In the last run every trial reproduced the acceptance run, and the RTL matched the model in all 100 trials: 74 cell records and 100 completions, and 63,936 soft bits, with no mismatch. The 26 trials without a dispatch compare their completion only.

Run times
---------

The measurements use Python multiprocessing, one worker per core given unless ``PERF_JOBS`` sets the number. The times below come from runs with ``PERF_JOBS=3`` on a shared machine with 8 cores under a load average of 7 to 18.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Step
     - Wall time
   * - calibration, run by the first target that needs it
     - 14 minutes (load 7 to 10) to 36 minutes (load 15 to 18), and 25 minutes with two workers (load 12) for both settings of the search registers
   * - ``make perf-quant`` after the calibration
     - 37 minutes at 0x0380 with three workers
   * - ``make perf-detect`` after the calibration
     - 16 minutes
   * - ``make perf-earliest``
     - 2 to 3 minutes (two workers, load 12)
   * - ``make perf-rtl-exact`` after the calibration
     - about 9 minutes with ``PERF_JOBS=2``, including the builds of the chain and top-level testbenches
   * - ``make test-chain``
     - 7 seconds of simulation after the testbench build
   * - ``make test-chain-icarus``
     - 6 minutes including the Icarus build

Limits
------

- One burst per trial, so the merging of list entries across bursts, retries and the retry with an excluded N_ID1 are not exercised.
- The candidate manager has no floating-point mode, so its own arithmetic is the same in both modes and is not part of the quantization loss.
- The one-antenna figures come from the model alone.
- All trials use 30 kHz with DEC_STAGES 2.
