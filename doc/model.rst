Reference model
===============

The reference model ``ffmodel`` (``dv/py/ffmodel``) is a NumPy implementation of the block at transaction level. It was written from the interface and microarchitecture specifications alone, without the RTL, and it gives the expected records of the top-level tests. Its unit functions follow the model interface subsections of the unit sections, so a unit testbench can take its expected values from them too. Where the model and the RTL disagree, the specification decides which one is fixed.

Each unit with numerics has one module with a bit-accurate function, which follows the arithmetic of its unit section step by step on NumPy integer arrays, and a floating-point counterpart, which runs the same algorithm on complex values with exact rotations and no rounding, saturation or block scaling. The floating-point mode is the reference for the quantization loss. The PSS, SSS and PBCH DMRS sequences are written out from their definitions in the model and are checked against py3gpp in the self-tests.

Unit functions
--------------

The bit-accurate functions take and return integers as the unit sections define them. Arrays are ``numpy.int64``.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Module
     - Bit-accurate function
     - Floating-point counterpart
   * - ``fft``
     - ``fft(re, im, exp=0, inverse=False)`` returns ``(re, im, out_exp, shift)`` for one frame or a stack of frames of 256
     - ``fft_float(x, exp=0, inverse=False)``
   * - ``cordic``
     - ``cordic(x, y, phase=0, vector=False, in_width=18, out_width=None)`` returns ``(out_x, out_y, out_phase)``, also on arrays
     - ``cordic_float(x, y, phase, vector)``
   * - ``ingress``
     - ``ingress(samples, first_index, dec_stages, nco_step, exp_floor, headroom, num_ant, received=None, start=None)`` as in the ingress section, and ``run(...)`` with the same arguments returning arrays
     - ``ingress_float(samples, first_index, dec_stages, nco_step, num_ant)``
   * - ``ring``
     - ``window(index, exps, bad, mantissa, window_first, window_last)`` and ``block_flags(index, bad)``
     - none
   * - ``fine_sync``
     - ``fine_sync(x_re, x_im, exp, first, cand, thr)``
     - ``fine_sync_float(x, first, cand, thr)``
   * - ``demod``
     - ``demod(x_re, x_im, exp, first, sync, advance, symbol_phase, antennas)`` and ``pss_metric(h_re, h_im)``
     - ``demod_float(x, first, sync, advance, symbol_phase, antennas)``
   * - ``sss``
     - ``sss_detect(re_re, re_im, nid2, exclude_nid1, known_nid, thr, antennas)``, ``ratio(n, d)`` and ``sss_sequence(nid)``
     - ``sss_detect_float(y, h, nid2, exclude_nid1, known_nid)``
   * - ``dmrs``
     - ``dmrs_detect(re_re, re_im, nid, lmax, ssb_index, thr, antennas)``, which also returns the channel estimate ``h_re``, ``h_im`` and the rotators ``w`` and ``w0``, and ``dmrs_sequence(nid, issb)``
     - ``dmrs_detect_float(res, h_pss, nid, lmax, ssb_index)``, which returns the estimate ``h`` at the RE scale
   * - ``meas``
     - ``MeasTable(antennas)`` with ``update(ssb, job, commit=True)`` returning ``(rsrp, rssi, sinr, count)``, ``instant(ssb, antennas)`` and ``db(x, e)``
     - ``instant_float(signal, rssi, sinr)``
   * - ``chain``
     - ``process(x_re, x_im, exps, first, cand, settings)`` runs one candidate from fine sync to the DMRS detector and returns its end and every unit's result
     - ``process_float(x, first, cand, settings)``, which adds the three measurements

The floating-point functions take complex samples at the ingress output scale. Their metrics are in the units of the bit-accurate fields (Q8.8 metrics, CFO in 2^-12 subcarrier) but unrounded, so the two modes can be compared field by field. In the DMRS channel estimate the floating-point mode uses √2 where the unit multiplies by 181/128, and exact weights of 1/8, 1/3 and 1/2 for the averages.

Block model
-----------

``block.BlockModel(program, base_dir)`` takes the program that ``ffwave`` writes (build options, register writes, descriptors in ring order and the beat file) and returns the records, soft bits and final register values that the block must produce. It applies the register writes with their access rules, decodes each descriptor, and completes it as malformed, unsupported or done with the rules of the interface specification. A tracking job follows the schedule of the sequencer section: the first period of each cell, the window and coarse timing of each period, the issue order by window completion with the lowest slot first, the late skip, and the timing and drift update after each end. For every window the model runs the ingress from the warm-up deadline of the window's first block, takes the window through the ring and passes the candidate through the chain. Each reported candidate updates the measurement table, which is kept across jobs as in the block, and gives a cell record and its soft bits. The completion follows the job's cell records.

The command line runs the model on a case folder:

.. code-block:: text

   python -m ffmodel DIR/program.json --out DIR/expected [--verbose]

It writes ``records.hex`` and ``soft.hex`` in the format of the verification section, and two further files. ``registers.hex`` holds the expected register values after the last job, one line per register with its offset, value and mask in hex. ``notes.txt`` lists the reason of every rejected job. The command exits with status 1, and writes nothing, when the program asks for something the model cannot predict.

TIMING extends the 32-bit fine timing around the SSB-rate time of the candidate's window, as the result DMA extends it around the timebase. The expected registers are JOB_CI, RES_PI, the four counters and STATUS, which holds only IDLE once every posted job has completed.

Record fields that depend on cycle timing are masked. They are END_TIME in every completion, and CNT_SATURATION among the registers, because the ingress presents samples after a window's last one for a number of cycles that the model does not know. SLOT is the cell number, as the sequencer assigns it.

Limits
------

The model predicts what the stream and the program determine. It assumes the following of a case, and a case that breaks an assumption must mask the affected fields:

- no input beat is dropped, so no block is bad,
- no window is overwritten before its last read, which a result ring left full for long can cause,
- no AXI response is an error,
- no job is aborted, and ENABLE stays set,
- the first period of a tracking cell does not depend on the exact cycle in which its schedule is set up,
- HALF_FRAME lies within 2^47 input samples of the timebase,
- whether a tracking window is skipped as late does not depend on the exact cycle in which the cell's previous period ends.

The model bounds the timebase at a job start. The earliest is 0 for the first job and the end of the previous job's last window for a later one. The latest follows the earliest by 1,536 cycles for the first job, by 24,576 cycles after a tracking job (its completion follows its last window by up to the latency target) and by 1,536 more cycles for each rejected job in between. Cell c is set up within 8 + 100 (c + 1) cycles of the job start. Cycles are converted to input samples at the job's input rate, 256 × SCS × 2^D per second, rounded up, and a burst of 8 beats (16 samples) is added to the latest bound. The end of a period falls between the completion of its window and 24,576 cycles later. When the bounds give different first periods or different skip decisions, the model stops with an error instead of guessing.

Initial and neighbour jobs complete as unsupported, as the interface specification states while the PSS search and the candidate manager are not built, and the model has no search path.

Self-tests
----------

``make test-model-NAME`` runs one group of self-tests through ``dv/py/tests/run.py``. They check properties that the specification states and that do not depend on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Name
     - Checks
   * - ``fft``
     - every bin of random frames at every shift count, impulses, DC, Nyquist patterns and a tone within the bound B of ``numpy.fft``, the bound values, the output exponent, forward and inverse round trips, and the signal-to-error ratios of full-scale and 10-bit frames within 1 dB of the stated figures
   * - ``cordic``
     - the examples of the CORDIC section bit for bit, the arctangent table, and the rotation and vectoring bounds on 100,000 vectors per mode
   * - ``tables``
     - PSS and SSS against py3gpp for every N_ID, the DMRS for a sample of cell IDs and all eight i_SSB, the fine-sync replica and its bias, the NCO, rotator and reciprocal tables, the ratio unit, and the DC gain and alias rejection of the halfband sets
   * - ``ingress``
     - group delay against tones for every D, agreement with the floating-point chain with an NCO shift, the warm-up W(D), exponents from the previous block, the NCO direction, bad flags around a dropped beat, and the search stage
   * - ``fine_sync``
     - the CFO estimate over ±0.6 subcarrier and after a coarse correction up to 1.25 subcarriers, the earliest-path rule on two paths at two fractions, and the quality of a clean PSS against the replica's own loss
   * - ``pss_invariant``
     - an aligned noiseless PSS gives a PSS metric of exactly 127 for every N_ID2, one and two antennas, random channel phases and levels, window advances and symbol phases
   * - ``detect``
     - N_ID, i_SSB, timing and every PBCH bit on noiseless SSBs built with py3gpp for a sample of cell IDs and all eight i_SSB, the tracking rules, the half-frame bit with L_max of 4, the total CFO, and the stated noise averages of the three metrics
   * - ``dmrs``
     - The channel estimate on RE buffers built from py3gpp SSBs behind a noiseless flat channel. With h = 128 m (1 + j) no rounding is left, and every pilot must hold exactly 181 m (1 + j) with φ = 0 and both rotators at (2^14, 0). Random channels, with σ on both sides of 0 and with a phase step between symbols, must give the channel at the phase of symbol 2 within 3ε + 2 + \|H\| / 2,048 per component, where ε is the input rounding in the normalized scale. The group also checks the exact floating-point estimate, the band and edge pilots of every v, and the stated gain (0.875 to 1.07 up to 16 samples of delay) and noise factor (0.62) of the filter
   * - ``float``
     - the two modes agree on clean SSBs at 10 and 30 dB SNR: the same timing, N_ID and i_SSB, 0.5 dB on the three metrics, RSRP and RSSI (and the SINR at 10 dB), 3 units of 2^-12 subcarrier on the CFO, an RMS difference of the channel estimates below 2 %, and a soft-bit correlation above 0.99
   * - ``meas``
     - the logarithm, the antenna offsets, the zero cases, the averaging steps, count saturation, both key forms with the phase tolerance and its wrap, replacement of the oldest entry, an uncommitted update, and RSRP, RSSI and SINR of an SSB of known level
   * - ``meas_log``
     - the logarithm against 256 × 10 log10 within the 0.0125 dB that the measurement section states
   * - ``tracking``
     - the period, the window and coarse timing of a cell, the first-period bound on both sides and the error when it is ambiguous, the later set-up of higher cells, a HALF_FRAME 10^11 samples old, the 2^47 range, the late skip and its ambiguity, the cell words above NUM_CELLS, the drift and expectation rule over eight periods with one missed report, and the issue order within one ring word and across words
   * - ``block``
     - a generated case with tracking, malformed and unsupported jobs: one completion per job in ring order, the count identity, REPORTED against the cell records, CREATED + SKIPPED against cells times periods, the cell records against the waveform's truth, the final STATUS, JOB_CI and RES_PI, and the reduced build
