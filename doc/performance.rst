Performance
===========

The quantization and detection targets rest on the candidate path: fine sync, the SSB demodulator, the SSS detector and the DMRS detector with their thresholds. They are measured on the reference model, whose bit-accurate mode follows the specification of every unit and whose floating-point mode runs the same algorithms without rounding, saturation or block scaling. The RTL of the same path is compared with the bit-accurate model on a subset of the same windows, so the figures apply to the RTL as long as that comparison holds. The scripts are in ``dv/perf``, the chain testbench in ``dv/chain``, and the make targets in ``dv/perf.mk``.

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
     - −0.01 dB (bit-accurate −4.81 dB, floating-point −4.81 dB per-RE SNR)
     - ``make perf-quant``
   * - RTL bit-exact on 100 windows of the quantization set
     - every output equal
     - 100 of 100 windows, no mismatch in 111,331 fields
     - ``make perf-rtl-exact``
   * - Correct N_ID among detections at −3 dB, two antennas
     - at least 99%
     - 100.00% (1,995 of 1,995)
     - ``make perf-detect``
   * - Correct N_ID among detections at −3 dB, one antenna
     - at least 99%
     - 98.56% (1,638 of 1,662), missed
     - ``make perf-detect``
   * - Residual CFO RMS at 0 dB, two antennas
     - at most 2% of the subcarrier spacing
     - 0.488%
     - ``make perf-detect``
   * - Residual CFO RMS at 0 dB, one antenna
     - at most 2% of the subcarrier spacing
     - 0.697%
     - ``make perf-detect``

The one-antenna accuracy misses its target. The requirement names no antenna count, and the reduced build has one antenna, so both counts are held to the same targets and ``make perf-detect`` fails on either.

Test windows
------------

Every trial is one candidate window. It is generated at the SSB rate with the functions of the waveform generator ``ffwave`` and the impairments of the verification section, in this order:

1. an SSB with a random N_ID, a random i_SSB (L_max of 8) and 864 random PBCH bits, every RE at unit power,
2. the per-symbol carrier phase of an SSB centre drawn between 3.3 and 4.2 GHz at 30 kHz, with SYMBOL_PHASE set by the rule of the interface specification,
3. per antenna, the three-path channel with paths at 0, 1 and 12 SSB-rate samples and an independent uniform phase per path,
4. a carrier frequency offset drawn uniformly within ±1.25 subcarriers,
5. complex white Gaussian noise per antenna at the per-RE SNR of the point,
6. scaling to an RMS of 0.25 of full scale over signal and noise, and rounding to 16 bits.

The stream of a window is 8 blocks long. The PSS starts at a random position in the third block, and the coarse timing differs from it by a random whole lag that keeps all three paths within the 16 lags on either side that fine sync searches. The PSS search is not built, so the coarse CFO of the candidate is taken as the nearest of its five hypotheses (−1 to +1 subcarrier in half steps). Noise-only windows are drawn the same way without the SSB.

The bit-accurate model receives the 16-bit samples through the ingress model with no decimation stage (D = 0, NCO step 0, headroom 1, exponent floor 0), so the first block only warms up the block exponent and every window is served by the ring model as the RTL ring would serve it. The floating-point model receives the same samples before rounding. The FINE_SYNC register keeps its reset value (fraction 0x80, half range 16, advance 4). Every random draw of a trial is made from a seed that is fixed by the trial's measurement, antenna count and number. The SNR only scales the noise, so the points of one trial number share their signal, channel and noise shape, and the two models always see the same window.

Thresholds
----------

A noise-only window is a false alarm when its candidate would be reported, with any N_ID. The three thresholds (THR_PSS_QUALITY, THR_SSS and THR_DMRS) are set by one rule for each model and antenna count. Each model runs 10,000 noise-only windows with the thresholds at zero, and each threshold is then placed at the same rank of its own sorted noise metrics. The lowest rank at which at most 1% of the windows pass all three steps is taken, so each step rejects the same share of noise on its own. The bit-accurate thresholds are whole register values.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 14 14 14 14

   * - Model
     - Antennas
     - Rank
     - THR_PSS_QUALITY
     - THR_SSS
     - THR_DMRS
     - False alarm
   * - bit-accurate
     - 2
     - 7,810
     - 1,316
     - 1,798
     - 889
     - 1.00%
   * - floating-point
     - 2
     - 7,811
     - 1,316.1
     - 1,798.4
     - 889.0
     - 1.00%
   * - bit-accurate
     - 1
     - 7,770
     - 1,751
     - 1,776
     - 888
     - 0.99%

The same thresholds serve all three measurements. They are written once per model version into the perf build folder and reused by ``make perf-quant``, ``make perf-detect`` and ``make perf-rtl-exact``.

Quantization loss
-----------------

A window is detected when its candidate passes all three thresholds and reports the N_ID that was sent. Both models run the same 2,000 windows with two antennas at each of seven per-RE SNR points. For each model a probit curve (the normal distribution function of a straight line in SNR dB) is fitted to the 14,000 outcomes by maximum likelihood, and the 90% point is read from the fit. The loss is the bit-accurate 90% point minus the floating-point one. ``make perf-quant`` fails when the loss exceeds 0.5 dB or when a 90% point lies outside the measured points.

.. list-table:: Detection over 2,000 windows per point (``make perf-quant``)
   :header-rows: 1
   :widths: 30 35 35

   * - Per-RE SNR (dB)
     - Bit-accurate
     - Floating-point
   * - −6.0
     - 67.85%
     - 67.70%
   * - −5.5
     - 80.20%
     - 80.10%
   * - −5.0
     - 87.75%
     - 87.65%
   * - −4.5
     - 93.25%
     - 93.05%
   * - −4.0
     - 96.10%
     - 96.10%
   * - −3.5
     - 98.50%
     - 98.55%
   * - −3.0
     - 99.50%
     - 99.50%

The fits put the 90% point at −4.81 dB for both models, and the loss is −0.01 dB. The two models differ by at most 4 of the 2,000 windows at any point, so the quantization of the candidate path costs far less than the target allows. Note that the halfband chain of the ingress is not part of this figure, because the windows enter at D = 0.

Detection accuracy and residual CFO
-----------------------------------

``make perf-detect`` runs the bit-accurate model with the thresholds of the antenna count on 2,000 windows at −3 dB and on another 2,000 at 0 dB, for two antennas and for one. The accuracy is the share of reported candidates that carry the N_ID that was sent. Every window at −3 dB that was not reported with the right N_ID is printed with its trial number, seed, the N_ID sent, and the N_ID found or the step that failed. The residual CFO of a reported candidate is its total CFO (fine sync plus the DMRS detector's residual) minus the offset that was applied, and its RMS over all reported candidates at 0 dB is given as a fraction of the subcarrier spacing.

.. list-table:: Bit-accurate model, 2,000 windows per row (``make perf-detect``)
   :header-rows: 1
   :widths: 14 20 18 16 16 16

   * - Antennas
     - Correct N_ID at −3 dB
     - Misses at −3 dB
     - Detected at −3 dB
     - CFO RMS at 0 dB
     - Largest CFO error at 0 dB
   * - 2
     - 1,995 of 1,995 (100.00%)
     - 4 identity, 1 DMRS
     - 99.75%
     - 0.488%
     - 2.07%
   * - 1
     - 1,638 of 1,662 (98.56%)
     - 250 identity, 88 DMRS, 24 wrong N_ID
     - 81.90%
     - 0.697%
     - 2.55%

The 24 wrong reports with one antenna are wrong N_ID1 decisions of the SSS detector that passed the SSS and DMRS thresholds of the wrong cell. The thresholds are not raised to meet the target, because they are the operating point of the quantization measurement.

RTL chain
---------

The chain testbench ``tb_ff_chain`` (``dv/chain``) instantiates the capture ring, fine sync, the demodulator, the FFT engine, the RE buffer, the SSS and DMRS detectors and the measurement engine from the top-level file list, all on one free clock without gating. The FFT engine's search port is idle. For each trial the testbench opens the window in the ring ahead of its samples, writes the ingress model's SSB-rate samples into the ring at the full rate of one every two cycles, and issues the candidate to fine sync when the ring reports the window complete. The measurement result and the soft bits are taken with 70% random ready, and the soft bits only after the measurement result, as the result DMA takes them. Trials run one after another, and trial n uses slot n mod 8 and sample indices from 2,048 n. A frequency-step failure leaves the window held, so the testbench closes it.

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
     - RSRP, RSSI, SINR and the count, with the table kept across trials as the model keeps it
   * - ring
     - the window opened without a stale answer, and no window dropped

Each result must also carry the previous unit's result unchanged. A mismatch is printed as the trial, the unit, the field, the expected value and the value seen. A frequency failure is compared through its end only, because fine sync sends no result for it.

``make perf-rtl-exact`` runs trials 0 to 99 of the quantization set, trial n at SNR point n mod 7, with the bit-accurate two-antenna thresholds. 91 of them are reported, 7 end as identity failures and 2 as DMRS failures. All 100 match the model in every field (111,331 fields compared). ``make test-chain`` runs trials 0 to 4 with thresholds set to give two reports and one of each failure end, and it is part of ``make test``. The C++ of the testbench is compiled without optimization because its compile time dominates that test. ``make test-chain-icarus`` runs the same five trials in Icarus outside ``make test`` and matches as well.

Run times
---------

The measurements use every core through Python multiprocessing, and ``PERF_JOBS`` sets the number of workers. ``make perf`` runs the three measurements. The times below come from one such run on a shared machine with 8 cores under a load average of 12 to 22, which took 28 minutes and 53 CPU minutes in all. The calibration runs once and is reused until the model or the trial definition changes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Wall time
   * - calibration, run by the first target that needs it
     - 6 minutes
   * - ``make perf-quant`` after the calibration
     - 12 minutes
   * - ``make perf-detect`` after the calibration
     - 7 minutes
   * - ``make perf-rtl-exact`` after the calibration and the testbench build
     - 3 minutes
   * - ``make test-chain``
     - 34 to 46 seconds including the testbench build
   * - ``make test-chain-icarus``
     - 7 minutes including the Icarus build

Limits
------

- The PSS search and the candidate manager are not built, so their errors are not in these figures. The coarse CFO is always the nearest hypothesis, and the coarse timing always keeps the channel inside the fine-sync range.
- The windows enter the ingress at D = 0, so the halfband stages and a nonzero NCO step are not exercised here.
- The chain testbench runs one candidate at a time without kills, so units never hold two candidates at once in these runs.
- The RTL comparison covers the default build with two antennas. The one-antenna figures come from the model alone.
