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
     - ``ingress(samples, first_index, dec_stages, nco_step, exp_floor, headroom, num_ant, received=None, start=None)`` as in the ingress section, whose search-rate entries are ``(k, exp, mantissa, clip)``, and ``run(...)`` with the same arguments returning arrays
     - ``ingress_float(samples, first_index, dec_stages, nco_step, num_ant)``, and ``search_float(ssb_index, z)`` for the search stage
   * - ``pss``
     - ``pss_search(runs, num_ant, dropped=())``, ``pss_spectra()`` and ``lag_to_ssb(index, lag)`` as in the PSS search section, and ``process_blocks(...)`` on arrays of blocks. A run holds ``(k, exp, mantissa)`` or ``(k, exp, mantissa, clip)`` per sample, and every output beat carries ``clip_loss``, one sum per lane. ``block_regions(runs, num_ant, dropped=())`` and ``regions_of(beats)`` give ``(index, regions, clip_loss)`` per processed block, with ``clip_loss`` the 128 sums of the lags
     - ``pss_search_float(first, x)``, which returns 2^32 times the summed correlation power per lag with its hypothesis
   * - ``cand``
     - ``CandModel(cfar, dispatch, dominance, merge, period, budget, cells_wanted)`` with ``start``, ``clear``, ``block(index, regions, run=True, clip_loss=0)``, ``stop``, ``take``, ``offer``, ``take_one`` and ``outcome``, where ``clip_loss`` is the ``clip_loss`` field of the block's beats
     - ``CandFloat`` with the same methods, on float powers with exponent 0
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
     - ``sss_detect(re_re, re_im, nid2, exclude_nid1, known_nid, thr, antennas)``, ``sss_timing(re_re, re_im, nid, fraction, antennas)``, ``sss_cancel(v_re, v_im, nid)``, ``ratio(n, d)`` and ``sss_sequence(nid)``
     - ``sss_detect_float(y, h, nid2, exclude_nid1, known_nid)`` and ``sss_timing_float(y, nid, fraction)``
   * - ``dmrs``
     - ``dmrs_detect(re_re, re_im, nid, lmax, ssb_index, thr, antennas, exclude_nid1=-1)``, which also returns the channel estimate ``h_re``, ``h_im`` and the rotators ``w`` and ``w0``, and ``dmrs_sequence(nid, issb)``
     - ``dmrs_detect_float(res, h_pss, nid, lmax, ssb_index, exclude_nid1)``, which returns the estimate ``h`` at the RE scale
   * - ``meas``
     - ``MeasTable(antennas)`` with ``update(ssb, job, commit=True)`` returning ``(rsrp, rssi, sinr, count)``, ``instant(ssb, antennas)`` and ``db(x, e)``; ``ssb`` carries ``extended_timing`` and ``job`` carries ``dec_stages``, as the measurement section lists
     - ``instant_float(signal, rssi, sinr)``
   * - ``chain``
     - ``process(x_re, x_im, exps, first, cand, settings)`` runs one candidate from fine sync to the DMRS detector and returns its end and every unit's result
     - ``process_float(x, first, cand, settings)``, which adds the three measurements

The candidate manager model follows the model interface of its section. ``offer()`` returns the dispatch the unit offers, and ``take_one()`` takes it, so a caller can take dispatches one at a time at the moments it chooses. Outcome codes are those of ``ff_end_e`` (reported 0, frequency failure 1, identity failure 2, DMRS failure 3, duplicate 4, dropped 5, aborted 6).

``sss_measured`` returns 1 for every search candidate and 0 for a tracking candidate, so every search candidate that passes THR_SSS is measured, whatever its retry, SECOND_VALID and fine lag. It keeps the arguments of the block model's call, which no longer change the choice. ``fine_lag`` gives the fine lag as t_f − c modulo 2^32, read as a signed value. ``chain.process`` runs ``sss_timing`` on every measured candidate, sets ``measured`` in its result and returns the fine-sync result with the cell timing in place of the fine timing, as the SSS detector's result does. The duplicate rule, the measurement table and TIMING of the block model all take that timing. The floating-point chain takes SECOND_VALID as its unrounded m_2 against THR_SSS. ``sss_timing_float`` uses exact twiddles and no narrowing, and scales its floor by 2^14 / 49 so that the floor keeps its ratio to the profile.

Only the retry is passed to ``dmrs_detect`` with its excluded N_ID1, which makes it an own-SSS candidate of the DMRS detector: the channel of the band pilots comes from the cell's own SSS with the excluded cell's SSS cancelled, and the coherent test adds M_F to every M_i. ``sss_detect`` cancels the excluded cell's SSS in that retry, and for every other passing search candidate it returns the second metric m_2 formed on the products with h1 cancelled, together with ``second_power`` and ``second_energy``. The floating-point functions apply the same cancellation without rounding (c is T / 16), form the coherent test on complex values and limit M* only at 0.

The floating-point functions take complex samples at the ingress output scale. Their metrics are in the units of the bit-accurate fields (Q8.8 metrics, CFO in 2^-12 subcarrier) but unrounded, so the two modes can be compared field by field. In the DMRS channel estimate the floating-point mode uses √2 where the unit multiplies by 181/128, and exact weights of 1/8, 1/3 and 1/2 for the averages. The floating-point PSS search computes the correlation of every lag exactly, with the bin shift as a rotation of the samples. The floating-point candidate manager keeps the floor as an exact power, uses 256 × log2 of the power for the levels and 256 × log2(10) / 10 per decibel, and accumulates the power over the floor without rounding. It raises the level of a lag with saturated samples in its window by the same number of decibels as the bit-accurate manager, with no limit at 65,535.

Block model
-----------

``block.BlockModel(program, base_dir)`` takes the program that ``ffwave`` writes (build options, register writes, descriptors in ring order and the beat file) and returns the records, soft bits and final register values that the block must produce. It applies the register writes with their access rules, decodes each descriptor, and completes it as malformed, unsupported or done with the rules of the interface specification. A tracking job follows the schedule of the sequencer section: the first period of each cell, the window and coarse timing of each period, the issue order by window completion with the lowest slot first, the late skip, and the timing and drift update after each end. For every window the model runs the ingress from the warm-up deadline of the window's first block, takes the window through the ring and passes the candidate through the chain. Each reported candidate updates the measurement table, which is kept across jobs as in the block, and gives a cell record and its soft bits. The table is keyed by the job's SCS and DEC_STAGES as well, and ages its entries by the extended timing N of the measurement section, which the model forms from the record's TIMING moved by the timebase jumps of the program. The completion follows the job's cell records.

A search job follows the search rules of the interface specification and the search schedule of the sequencer section. For each raster point the model forms the shift and the per-symbol phase, sets the point up after the previous one has drained, finds its first period and the search intervals of its periods, and merges the intervals that meet. An interval that starts while the ingress still runs for the previous one (its ingress tail or a window that has not completed) continues that run, so its first block needs no warm-up and the coverage rule counts the run from its start. Otherwise the ingress starts again with the interval. The PSS search output of every block comes from the ingress output with the point's shift, computed once per block, together with the number of saturated search-rate samples in the window of each lag, which the manager takes for the raised levels of the block's lags. The candidate manager model takes the processed blocks of each interval and flushes at its end, and it is cleared at every new point. A candidate keeps the number of the point in which it was created, and its cell record gives that number as RASTER_POINT. An event list in timebase order then plays the sequencer: block ends, dispatches taken while a slot is free, the refusal rules (neighbour window, bound on the offset to the period grid, ingress coverage, early end), the stale answer of the ring, issue in the order of window completion, and the ends of fine sync, the SSS detector, the DMRS detector and the result DMA. The duplicate rule is applied when a candidate leaves the SSS detector, against every cell the job has reported and the claims of the candidates ahead of it. A match with a reported cell ends the candidate as a duplicate at once. A match with claims only defers the decision, and the candidate keeps its own claim meanwhile. It ends as a duplicate one input sample after the end of the first of those candidates that is reported, and goes on as if it had matched none when they have all ended otherwise. The model stops with an error if a candidate would be reported before a candidate that it matched has ended. The measurement engine holds a deferred candidate until its decision, so a deferred candidate that ends as a duplicate, or is killed while it waits, never updates the measurement table. The model stops with an error if a job reports more than CELLS_WANTED + 7 cells, the size of the block's table. Each end returns its outcome with the identity fields of the SSS result and the dominance of the second N_ID1. The completion counts come from the same list, and RETIRED is the manager's count after the last point.

An abort of a search job is taken at a timebase value. From then on every dispatch is refused as aborted, the PSS search keeps only the blocks whose last sample came before the abort, the manager flushes, and every live candidate ends as aborted two cycles later, whatever stage it has reached. Candidates that ended before that keep their ends, and no later point is searched. The completion has status aborted, and RETIRED is the manager's count once the point has drained, so it includes entries still waiting for a retry but not retry requests that were refused after the abort. An abort that falls before the job starts, or after the job has decided its completion, is discarded and is tested against the next job. An ENABLE clear changes no record of the job in which it falls, and it delays the start of the next job by the time firmware takes to set ENABLE again.

An abort of a tracking job is applied to the job's candidates in issue order, each with the window it would have without the abort. The model times every candidate through fine sync, the demodulator, the SSS and DMRS detectors and the result DMA with the same bounds as the candidates of a search job, one candidate at a time per unit, and issues it when its window is complete. A window requested no later than the cycle after the abort creates its candidate, and a later window creates none and is in no count. A candidate that has ended two cycles after the abort keeps its end, and every other created candidate ends as aborted. The job decides its completion when its last candidate has ended, and an abort at or after that time is discarded.

A failed write is given by its result ring entry. A record error fails the first record written to that entry, which is a cell record or a completion. A soft-bit error fails the first cell record written there. A failed cell record ends its candidate as aborted and stops the job like an abort taken when the write fails, which the model places at the DMRS end of the candidate and at the time its record would have become visible. The job completes with status bus error in the entry of the failed record, and CNT_BUS_ERROR counts one. A failed completion write leaves the job's cell records visible and stops the engine, so no later job runs, RES_PI stays at the completion's entry, JOB_CI stays at the job, and STATUS is expected to read FATAL and IDLE with every other field 0. A failed descriptor read completes its job at once with status bus error and no candidate, with JOB_ID 0 when the first beat failed, and CNT_BUS_ERROR counts every failed beat.

A killed candidate may have passed its measurement to the result DMA, which updates the measurement table, before the kill. When a kill falls between the DMRS end and the time the record would have become visible under any of the bounds, and the candidate is not held for its duplicate decision, the model keeps the table both with and without that update. RSRP, RSSI, SINR and MEAS_COUNT of a later record are masked where the alternatives differ. The candidate of a failed record write has always updated the table.

A dropped beat takes its samples out of the ingress input as the ingress section states. The PSS search then skips every block whose frame holds a gap, so the block of the gap and the one after it are not processed, and the manager flushes at the next processed block. The search stage presents its transient after the gap with no flag, so peaks can appear there. A window over a bad block is dropped when it completes, the candidate ends as dropped and is counted in CNT_OVERRUN, and its entry waits for the next peak. Around a dropped beat the ingress is run from the start of the search run, or from the open time of a tracking window, because a gap in the warm-up moves the first presented block.

The cycle timing of the block decides some of these steps, for example whether the first block of an interval is processed or when an outcome arrives. The model therefore runs a search job three times, with the earliest timing that the specification allows for each step, with the latest, and with one in between, and stops with an error when the runs give different records or counts. With an abort it runs five times: the earliest and the latest timing each with the earliest and the latest abort, and the middle timing with the abort in between. A failed cell-record write is run the same way, with the failure at the DMRS end and at the visible time of its record, and halfway under the middle timing. The candidates of an aborted tracking job, and of one that meets a failed write, are timed with the same bounds. A SLOT field is masked when it differs between the runs, when the take of its dispatch and the end of another candidate of the job fall in overlapping ranges of time over the runs, or when its dispatch is taken while a candidate whose slot is masked by these rules may be live, because the slot of a take depends on which candidates have ended by then.

.. list-table:: Timing bounds of a search job, in cycles unless stated
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Earliest
     - Between
     - Latest
   * - interval start and stop after the timebase compare
     - 0 input samples
     - 0 input samples
     - 12 input samples
   * - search sample after its input sample
     - 64
     - 64
     - 0
   * - block end in the manager after the block's last sample
     - 700
     - 1,300
     - 2,600
   * - fine sync, demodulator, SSS detector, DMRS detector
     - 900, 600, 1,400, 900
     - 1,200, 1,000, 1,450, 1,200
     - 1,500 each
   * - m_2 of a passing search candidate without an excluded N_ID1, after the decision
     - 0
     - 40
     - 80
   * - timing stage of a measured candidate, from the decision
     - 900
     - 1,150
     - 1,500
   * - record visible after the DMRS detector
     - 300
     - 1,000
     - 3,000
   * - point drained after its last end
     - 0
     - 1,000
     - 3,000
   * - ingress run that reaches the next interval, against the interval start
     - 12 input samples early
     - exact
     - 12 input samples late
   * - abort taken after the sample of its event
     - 0
     - halfway
     - 64, and 16 input samples
   * - live candidates killed after the abort
     - 2
     - 2
     - 2
   * - point drained after the abort
     - 0
     - 1,000
     - 1,024 SSB-rate samples and 3,000

The earliest bound processes the most blocks at the start of an interval and the fewest at its end, and the latest bound the reverse. The timing stage of the SSS detector takes one measured candidate at a time while the correlator goes on. It starts at the decision, or when the previous candidate leaves it, and a search candidate's SSS result leaves when both its m_2 and its cell timing are known. SSS results leave in acceptance order.

The command line runs the model on a case folder:

.. code-block:: text

   python -m ffmodel DIR/program.json --out DIR/expected [--abort EVENT] [--enable-clear EVENT]
       [--bus-error KIND:INDEX[:BEATS]] [--verbose]

``--abort`` and ``--enable-clear`` name the event at which firmware writes CTRL.ABORT or clears CTRL.ENABLE. EVENT is a key of the program's ``events`` or a timebase value. ``--bus-error`` names a response of SLVERR or DECERR: ``record`` and ``soft`` fail once on the record or the soft bits written to result ring entry INDEX, and ``descriptor`` fails the read of the descriptor at job ring index INDEX on the beats set in the mask BEATS (all eight by default). Besides the fields that ``ffwave`` writes, the model reads these optional fields of the program:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - ``events``
     - timebase value of each named event of the case, as in ``program.txt``
   * - ``actions``
     - firmware actions as objects with ``action`` (``abort`` or ``enable_clear``) and ``at`` (timebase value), added to those of the options
   * - ``dropped_beats``
     - numbers of the beats, counted from 0, that the ingress input FIFO drops
   * - ``bus_errors``
     - failed responses as objects with ``kind`` (``record``, ``soft`` or ``descriptor``), ``index`` and, for a descriptor, ``beats``, added to those of the options
   * - ``timebase_jumps``
     - forward moves of the block's timebase between jobs, as objects with ``before_job`` and ``by`` (input samples). They change only the age of measurement entries, because the descriptors and TIMING stay unmoved

It writes ``records.hex`` and ``soft.hex`` in the format of the verification section, and two further files. ``registers.hex`` holds the expected register values after the last job, one line per register with its offset, value and mask in hex. ``notes.txt`` lists the reason of every rejected job. The command exits with status 1, and writes nothing, when the program asks for something the model cannot predict, such as a search job whose result depends on cycle timing.

TIMING extends the 32-bit fine timing around the SSB-rate time of the candidate's window, as the result DMA extends it around the timebase. The expected registers are JOB_CI, RES_PI, the four counters (CNT_BEAT_DROP is the number of listed dropped beats) and STATUS, which holds only IDLE once every posted job has completed, and only FATAL and IDLE after a failed completion write.

Record fields that depend on cycle timing are masked. They are END_TIME in every completion, and CNT_SATURATION among the registers, because the ingress presents samples after a window's last one for a number of cycles that the model does not know. SLOT is the cell number in tracking jobs, as the sequencer assigns it.

Limits
------

The model predicts what the stream and the program determine. It assumes the following of a case, and a case that breaks an assumption must mask the affected fields:

- every beat that the ingress drops is listed in ``dropped_beats``, and each falls while the ingress runs,
- no window is overwritten before its last read, which a result ring left full for long can cause,
- no AXI response is an error other than those listed in ``bus_errors``, each of which fails exactly one record write or one descriptor read,
- an abort falls in a search or tracking job or between jobs, never in a rejected job, and not in a job that also meets a failed write,
- no tracking window is skipped in a job that is aborted or meets a failed write,
- a record becomes visible within the bound of the timing table after the DMRS end, which a memory that delays write responses by more than about 1,400 cycles breaks, because a cell record waits for the responses of its soft bits and then of its own write,
- ENABLE is cleared only while a job runs, and firmware sets it again within 8,192 cycles of that job's completion,
- the first period of a tracking cell does not depend on the exact cycle in which its schedule is set up,
- a search job ends within the stream,
- HALF_FRAME lies within 2^47 input samples of the timebase,
- whether a tracking window is skipped as late does not depend on the exact cycle in which the cell's previous period ends.

The model bounds the timebase at a job start. The earliest is 0 for the first job and the end of the previous job's last window for a later one. The latest follows the earliest by 1,536 cycles for the first job, by 24,576 cycles after a tracking job (its completion follows its last window by up to the latency target) and by 1,536 more cycles for each rejected job in between. Cell c is set up within 8 + 100 (c + 1) cycles of the job start. Cycles are converted to input samples at the job's input rate, 256 × SCS × 2^D per second, rounded up, and a burst of 8 beats (16 samples) is added to the latest bound. The end of a period falls between the completion of its window and 24,576 cycles later. When the bounds give different first periods or different skip decisions, the model stops with an error instead of guessing.

A search job ends, for the bounds of the next job's start, between the drain of its last point under the earliest timing and that under the latest timing, plus the 24,576 cycles used after a tracking job. A case in which a strong cell's own SSS and PBCH symbols pass the dominance mask creates many candidates that fail, and such a case is usually refused as timing dependent.

The abort is taken between the sample of its event and 64 cycles later (a register read and the write of CTRL), plus a burst of 16 samples. An abort of which some timing bounds say that it falls before or after the job, or that changes a count or a record between them, stops the model with an error. This happens when the abort falls close to a dispatch, to the end of a candidate or to the start or completion of a job. The next job's start bounds follow from the drain of the aborted point.

Some outcomes are not fixed by the specification, and the model does not predict them:

- Which beats a burst drops. The ingress reads at most one beat every R(D) cycles, so the drops of a burst depend on the read phase and on the FIFO level when it starts. The model takes the dropped beats from the program and does not derive them from the stream's timing.
- Whether the ingress tail of 1,024 SSB-rate samples runs after an abort cuts an interval short. It changes only the end of the job, so the model takes both for the bounds of the next job's start.
- An abort that falls close to the completion decision of a tracking job, or close to a window request or the end of a candidate. The model stops with an error, and ``top_track_abort_decision`` checks such aborts by rule.

Self-tests
----------

``make test-model-NAME`` runs one group of self-tests through ``dv/py/tests/run.py``. They check properties that the specification states and that do not depend on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Name
     - Checks
   * - ``fft``
     - every bin of random frames at every shift count the rule gives (0 and 5 to 9), impulses, DC, Nyquist patterns and a tone within the bound B of ``numpy.fft``, the bound values, the output exponent and the left shift in each row of the normalization, forward and inverse round trips, and the signal-to-error ratios of full-scale, 10-bit, ±40 and ±8 frames within 1 dB of the stated figures (the test prints the measured ratios)
   * - ``cordic``
     - the examples of the CORDIC section bit for bit, the arctangent table, and the rotation and vectoring bounds on 100,000 vectors per mode
   * - ``tables``
     - PSS and SSS against py3gpp for every N_ID, the DMRS for a sample of cell IDs and all eight i_SSB, the fine-sync replica and its bias, the NCO, rotator and reciprocal tables, the ratio unit, and the DC gain and alias rejection of the halfband sets
   * - ``ingress``
     - group delay against tones for every D, agreement with the floating-point chain with an NCO shift, the warm-up W(D), exponents from the previous block, the NCO direction, bad flags around a dropped beat, the search stage, and the clip depth at the clamp edges, at exponents 0 and 1 and at full scale
   * - ``fine_sync``
     - the CFO estimate over ±0.6 subcarrier and after a coarse correction up to 1.25 subcarriers, the span rule of the fine lag against its definition on a single path and on two paths at two fractions, and the quality of a clean PSS against the replica's own loss
   * - ``pss_invariant``
     - an aligned noiseless PSS gives a PSS metric of exactly 127 for every N_ID2, one and two antennas, random channel phases and levels, window advances and symbol phases
   * - ``detect``
     - N_ID, i_SSB, timing and every PBCH bit on noiseless SSBs built with py3gpp for a sample of cell IDs and all eight i_SSB, the tracking rules, the half-frame bit with L_max of 4, the total CFO, and the stated noise averages of the three metrics. For two cells of one N_ID2 3 dB apart at 0, 6 and 20 samples, the cancellation, the second metric m_2 (with P_2 and E_2) and the retry's shift, energy and powers must equal the rules worked out one subcarrier at a time with py3gpp's SSS. The group also checks the bound of the cancellation, that a cell on a flat channel leaves nothing away from the ends of the SSS, that the weaker cell passes m_2 and the retry, that a lone cell leaves SECOND_VALID clear, that tracking and failed candidates keep M(h2), and that the floating-point mode finds the same N_ID1 within 0.5 dB
   * - ``dmrs``
     - The channel estimate on RE buffers built from py3gpp SSBs behind a noiseless flat channel. With h = 128 m (1 + j) no rounding is left, and every pilot must hold exactly 181 m (1 + j) with φ = 0 and both rotators at (2^14, 0). Random channels, with σ on both sides of 0 and with a phase step between symbols, must give the channel at the phase of symbol 2 within 3ε + 2 + \|H\| / 2,048 per component, where ε is the input rounding in the normalized scale. The group also checks the exact floating-point estimate, the band and edge pilots of every v, and the stated gain (0.875 to 1.07 up to 16 samples of delay) and noise factor (0.62) of the filter. For a measured candidate, E_F, M_F, M* and the selection must equal the coherent test worked out with py3gpp's DMRS for the weaker of two cells of one N_ID2, with one and two antennas, also with a known SSB index. On the exact flat channel with the SSS of an absent cell cancelled, every pilot of the estimate must equal the average formed by hand with E = 2 S. The floating-point mode must select the same i_SSB within 0.5 dB of the DMRS metric
   * - ``float``
     - the two modes agree on clean SSBs at 10 and 30 dB SNR: the same timing, N_ID and i_SSB, 0.5 dB on the three metrics, RSRP and RSSI (and the SINR at 10 dB), 3 units of 2^-12 subcarrier on the CFO, an RMS difference of the channel estimates below 2 %, and a soft-bit correlation above 0.99
   * - ``meas``
     - the logarithm, the antenna offsets, the zero cases, the averaging steps, count saturation, both key forms with the phase tolerance and its wrap around the period, the phase match across the 32-bit index wrap (W = 2^32 mod P, four periods of one cell, an entry matched from before the wrap, and 64 and 65 samples from a whole period), replacement of the oldest entry, an uncommitted update, the numerology key (another SCS, or the same SCS with another D, starts its own average), the epoch age on both sides of 2^28 and 2^29 samples, across the 48-bit wrap and after a stop of 2^32, and RSRP, RSSI and SINR of an SSB of known level
   * - ``meas_log``
     - the logarithm against 256 × 10 log10 within the 0.0125 dB that the measurement section states
   * - ``tracking``
     - the period, the window and coarse timing of a cell, the first-period bound on both sides and the error when it is ambiguous, the later set-up of higher cells, a HALF_FRAME 10^11 samples old, the 2^47 range, the late skip and its ambiguity, the cell words above NUM_CELLS, the drift and expectation rule over eight periods with one missed report, and the issue order within one ring word and across words
   * - ``pss``
     - the stored spectra against an FFT of py3gpp's ``nrPSS`` and their bounds, the lag relation around the 32-bit wrap, the rounded alignment, the peak lag and hypothesis of a noiseless PSS for every N_ID2 at offsets of 0, ±0.5 and ±1 subcarrier, the scale of an aligned PSS (127 × 128), agreement with the floating-point search within 1% RMS of the power, the collector rules for a gap, a new run and an overflow, a search index that wraps, and the floating-point search stage against the bit-accurate one
   * - ``cand``
     - levels and metrics against their definitions, the noise floor on exponential noise against the fixed point of the clip rule, floor normalization, a floor kept under a region whose exponent it cannot align to, a cell dispatched with its timing and coarse CFO, merging into a confirmed entry, entries in flight never replaced by a stronger peak (review case R4), retries and retirement with the RETIRED count across a clear and a start, the phase tolerance across the period wrap, the same dispatches from the floating-point manager, and in both modes the dominance mask of a strong cell whose SSS and PBCH symbols lie 9 dB or more under its PSS in two lists, which hides weak cells 100 SSB-rate samples before and 400 after its PSS and none 1,500 samples after it, the same cell with its symbols 7 dB under its PSS, which survive and still hide none 1,500 samples after it, and a second survivor 600 samples after the strong PSS that hides a cell 1,000 samples after it when it lies 2 dB under the strong PSS and not when it lies 5 dB under it. For clipped lags, in both modes, a strong PSS whose own SSS and PBCH peaks lie 2.5 dB under it carries the mask over a cell 1,500 samples (23 bins) after it when no lag window lost amplitude to the clamp, and with a clip loss of 8,192 (6 dB) in the window of every lag of its block the raised levels mask those peaks and the later cell is dispatched. The raise is 0, 4, 512, 1,024 and 3,584 levels at a clip loss of 0, 64, 8,192, 12,288 and 16,256, and the raised level stops at 65,535
   * - ``search``
     - generated search jobs at 15 kHz: every cell of an initial job reported once over three periods with its timing, i_SSB and CFO, a neighbour window that admits one of two cells, three raster points with the cells at the middle one, duplicates found across two raster points, an early end, identity failures with a retry per period and RETIRED with a retry pending at the point end, two cells of one N_ID2 3 dB apart reported through the retry with the first N_ID1 excluded (review case 3), the weaker one within the timing tolerance of its own first path, the cases of ``top_search_same_nid2_weak_first`` and ``top_search_same_nid2_half_range`` with their first candidate measured and every record within the tolerance of its own first path, the case of ``top_search_same_nid2_early_weak`` with its candidate measured although SECOND_VALID is clear and the fine lag lies inside the half range, the fine timing on the weaker cell's first path outside the tolerance and the record within it, the choice of a measured candidate, set for every search candidate and clear for every tracking candidate over combinations of retry, SECOND_VALID, fine lag and half range (0 included), the fine lag across the 32-bit wrap, and in both modes of the chain a later cell reported with the earlier one's N_ID1 second, an earlier cell outside the half range, a lone cell measured at the end of the range and inside it, a tracking candidate that keeps its fine timing and a retry that alone is an own-SSS candidate of the DMRS detector, the cell timing of both modes on a cell 3 dB below another of its N_ID2 with path delays from −40 to 60 samples, a duplicate table that still holds the first of 39 reported cells with CELLS_WANTED 32 and stops the model at the 40th, a later candidate that goes on after the earlier candidate it matched fails, one that ends as a duplicate after the earlier one is reported and never before, a chain of three in which the third waits for the second once the first has failed, a deferred candidate that passes its DMRS end and is then killed, as a duplicate of the reported earlier candidate or by an abort while it waits, and is never measured, while a candidate that waits for nothing and is aborted after its DMRS end may have been, the case of ``top_search_duplicate_meas_240k`` with the echo a duplicate and MEAS_COUNT 1 and 2 in the two records, unmasked with the averages, the dominance constant R(d), and the check that the two timing bounds agree
   * - ``search_control``
     - generated search jobs with firmware actions and dropped beats: an abort with a candidate in flight at 240 kHz (status aborted, CREATED and ABORTED 1, the next job's records unchanged apart from RESULT_INDEX), an abort before the first dispatch, one in the next job and one after the last job, aborts near a dispatch that are refused as timing dependent, an abort with two retries pending that counts them in RETIRED, ENABLE cleared in a job with the records unchanged and between jobs refused, a beat dropped in a window that ends its candidates as dropped with CNT_OVERRUN and CNT_BEAT_DROP, the blocks the PSS search skips around a dropped beat against a run without it, a drop after the window, and two neighbour intervals 500 samples apart (the ingress runs on) and 1,500 samples apart (it starts again), each reporting both cells, and failed record and soft-bit writes of the first cell record (status bus error, CREATED and ABORTED 1, the next job's cell reported), a failed record of the second job, a failed completion write that stops the engine (STATUS 0x14, RES_PI and JOB_CI held), a soft-bit error that passes over a completion, failed descriptor reads with and without word 0, and an abort together with a failed write refused
   * - ``block``
     - a generated case with tracking, malformed and unsupported jobs: one completion per job in ring order, the count identity, REPORTED against the cell records, CREATED + SKIPPED against cells times periods, the cell records against the waveform's truth, the final STATUS, JOB_CI and RES_PI, and the reduced build, and a tracking job of three entries at 240 kHz aborted before its first window (CREATED 0, the next job's records unchanged), with a window open and a candidate in flight, and with its first candidate reported and the second in flight, aborts near an end refused, an abort after the last job discarded, a failed write of the second cell record (status bus error, CNT_BUS_ERROR 1), a failed completion write (three cell records, STATUS 0x14, RES_PI 3, JOB_CI 0), and CELLS_WANTED of 0, 1, 32, 33 and 255 in initial and neighbour descriptors and of 0, 33 and 255 in tracking descriptors
