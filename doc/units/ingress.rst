Ingress
=======

The ingress turns the input stream of one job into SSB-rate samples for the capture ring and search-rate samples for the PSS search. Beats from the stream interface enter a small input FIFO. Each sample is shifted by the NCO, decimated by D halfband stages (``dec_stages`` of the job, 0 to 6) to 256 samples per symbol, and scaled to a 10-bit mantissa with one exponent per block of 256 samples. A further halfband stage halves the rate again for the search. Every output carries its absolute index, so no later unit keeps its own time.

The ingress runs on its own gated clock. The sequencer starts it with ``run_i`` ahead of the samples it needs and stops it when they have drained.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 24 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - clock
     - gated clock of the ingress
   * - ``rst_ni``
     - in
     - reset
     - internal active-low reset
   * - ``job_i``
     - in
     - ``ff_job_par_t``
     - ``dec_stages``, ``nco_step`` and ``exp_floor`` are used, and must be stable while ``run_i`` is high or ``idle_o`` is low
   * - ``headroom_i``
     - in
     - ``logic [2:0]``
     - block exponent headroom in bits (INGRESS register)
   * - ``run_i``
     - in
     - level
     - accept beats while high
   * - ``beat_valid_i``
     - in
     - level
     - a beat is presented
   * - ``beat_data_i``
     - in
     - ``logic [TdataW-1:0]``
     - ``tdata`` of the beat, 128 bits with RX2 and 64 without
   * - ``beat_index_i``
     - in
     - ``ff_time_t``
     - input-sample index of the first sample of the beat
   * - ``sample_valid_o``
     - out
     - level
     - ``sample_o`` holds an SSB-rate sample
   * - ``sample_o``
     - out
     - ``ff_ssb_sample_t``
     - SSB-rate index, block exponent, bad flag and one sample per antenna
   * - ``search_valid_o``
     - out
     - level
     - ``search_o`` holds a search-rate sample
   * - ``search_o``
     - out
     - ``ff_search_sample_t``
     - search-rate index, block exponent, clip depth and one sample per antenna
   * - ``drop_o``
     - out
     - pulse
     - a beat was dropped because the FIFO was full
   * - ``saturation_count_o``
     - out
     - ``logic [2:0]``
     - output samples saturated in this cycle
   * - ``idle_o``
     - out
     - flop
     - ``run_i`` was low in the previous cycle and the FIFO and every stage are empty

Outputs are valid-only, with no backpressure. An SSB-rate sample is presented at most once every 6 cycles and a search-rate sample at most once every 12 cycles. Without RX2 the antenna 1 fields of both outputs are zero.

The package ``ff_ingress_pkg`` provides ``group_delay(dec_stages)`` and ``warmup_samples(dec_stages)`` with the values of the table under Group delay and warm-up.

Notation
--------

Input samples are numbered by the timebase, so input sample m is the m-th sample received since reset. With D stages, SSB-rate sample n is computed when input sample n × 2^D is the newest one, and search-rate sample k when SSB-rate sample 2k is. A block is the 256 SSB-rate samples 256b to 256b + 255. All divisions written ``>>`` below are arithmetic right shifts, which round toward minus infinity. Sample I and Q components are processed alike and independently, and the two antennas likewise, unless a rule says otherwise.

Input FIFO and run control
--------------------------

A beat is accepted in a cycle in which ``beat_valid_i`` and ``run_i`` are both high, except in the first cycle after reset. An accepted beat is written into an 8-entry FIFO. When the FIFO is full the beat is dropped instead and ``drop_o`` pulses for one cycle. Beats presented while ``run_i`` is low are ignored and are not counted. A beat is *received* when it is written into the FIFO.

A dropped beat starts an overload, in which every accepted beat is dropped with its own pulse of ``drop_o``, even when the FIFO has room. The overload ends in the first cycle in which the FIFO is empty and at least 11 cycles have passed since the reader took its last beat, or when ``run_i`` is low. The beat received after an overload is fresh, and because its guard (below) has already passed while the FIFO drained, the reader takes it in the cycle after it is written. The FIFO therefore starts empty again with its whole depth for bursts. A fresh beat written behind other beats would instead hold the reader for the guard while the stream kept coming at the reader's own rate, so the FIFO would stay full.

Every received beat is classed by the writer:

- It is a *start* when it is the first beat received after reset, or the first after a cycle in which ``run_i`` was low.
- It is *fresh* when it is a start, or when its index differs from the index of the previous received beat plus 2. A fresh beat that is not a start follows a dropped beat.

The reader takes one beat from the FIFO every R(D) cycles at most, which is the highest sustained beat rate for D (12 cycles for D = 0, 6 for D = 1 and 3 for D from 2 to 6). A fresh beat is held until 12 cycles after the previous beat was read. This guard keeps the samples that one stage combines far enough apart in time for its shared multipliers, and the stages then need no other hazard logic. The reader passes the two samples of a beat to the NCO one after the other, the earlier first, spaced by 6 cycles for D = 0, 3 for D = 1 and 1 for D from 2 to 6.

The FIFO absorbs bursts of up to 8 back-to-back beats at a sustained rate of one beat every R(D) cycles. When a longer burst fills it, the reader empties the 8 entries within 7 × R(D) + 12 cycles of the last beat of the burst, allowing for one start among them that the guard holds, and the overload ends 11 cycles after the last read. Every beat dropped after the burst therefore arrives less than 7 × R(D) + 23 cycles after its last beat.

NCO
---

The NCO phase of input sample m is derived from its absolute index, so the output does not depend on when the ingress was started:

  phi(m) = (NCO_STEP × m) mod 2^32

NCO_STEP is taken as a 32-bit two's complement number, and only the low 32 bits of m matter. The phase is truncated to a 10-bit table index k = phi(m) >> 22. The quarter-wave table has 257 entries

  Q[i] = floor(32767 × cos(2π i / 1024) + 0.5), for i = 0 to 256,

(Q[0] = 32767, Q[128] = 23170, Q[256] = 0). With quadrant q = k >> 8 and r = k mod 256, the cosine c and sine s of the phase are:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - q
     - c
     - s
   * - 0
     - Q[r]
     - Q[256 − r]
   * - 1
     - −Q[256 − r]
     - Q[r]
   * - 2
     - −Q[r]
     - −Q[256 − r]
   * - 3
     - Q[256 − r]
     - −Q[r]

The input sample x = xr + j·xi (16-bit I and Q) is multiplied by c + j·s and rounded half up to the input scale:

  yr = (xr × c − xi × s + 2^14) >> 15

  yi = (xr × s + xi × c + 2^14) >> 15

The result is an 18-bit signed integer per component. The magnitude cannot exceed 2^16, so no saturation is applied. A positive NCO_STEP moves the spectrum up.

Halfband stages
---------------

The chain has six hardware stages. The stage at position p (p = 1 to 6) decimates from 256 × 2^p to 256 × 2^(p−1) samples per symbol, so p = 1 produces the SSB rate. With D stages in use, the NCO output enters position D and passes through positions D, D − 1, down to 1. With D = 0 the NCO output is the SSB-rate stream.

Every stage is a halfband filter of 4K − 1 taps. Its centre tap is 1/2 and its other nonzero taps are h[i] / 2^16 at distances ±(2i + 1) from the centre, for i = 0 to K − 1. Three coefficient sets are used:

.. list-table::
   :header-rows: 1
   :widths: 14 10 14 62

   * - Set
     - K
     - Used at
     - h[0] to h[K−1]
   * - long
     - 14
     - p = 1, search
     - 20799, −6769, 3870, −2570, 1810, −1306, 946, −680, 480, −330, 218, −137, 80, −54
   * - mid
     - 4
     - p = 2
     - 19965, −4636, 1263, −213
   * - short
     - 2
     - p = 3 to 6
     - 18639, −2269

The coefficients are 16-bit signed integers. The generator (``scripts/gen_halfband.py``) designs each set as an equiripple halfband with the Parks-McClellan algorithm: the odd taps are a type II lowpass of 2K taps over the band from 0 to twice the passband edge, halved and rounded to the nearest integer of the 2^16 scale. The passband edges are 112/512, 60/512 and 30/512 of the stage input rate for the long, mid and short sets. With a subcarrier being 1/256 of the SSB rate, these are 112 subcarriers at p = 1, 120 subcarriers at p = 2 and p = 3, and 56 subcarriers in the search stage. The long set rejects the aliases of the band below 112 subcarriers by at least 61 dB and the others reject theirs by at least 66 dB. The DC gains are 0.9992 (long), 0.9998 (mid) and 0.9996 (short).

A stage keeps the input samples whose index m has bit D − p equal to zero, that is the multiples of 2^(D−p+1), and computes one output for each kept sample. The output carries the index of that kept sample. In a contiguous stream, with u = 2^(D−p) the spacing of the stage input, the output at kept sample index m is

  acc = 2^15 × x(m − (2K − 1)u) + Σ_{i=0}^{K−1} h[i] × ( x(m − (2K − 2 − 2i)u) + x(m − (2K + 2i)u) )

  y(m) = clamp((acc + 2^15) >> 16, −2^17, 2^17 − 1)

The sum is exact, so the order of the additions does not matter. The clamp to 18 bits only acts on inputs near full scale that the filter ripple reinforces, and it is not counted.

After a gap the stage does not know that samples are missing. It keeps the 2K most recent kept samples it received (the current one included) and the K most recent other samples, and applies the formula to them as if they were contiguous. Such outputs are flagged dirty (see Validity), and the model reproduces their values by applying the same rule to the received sequence.

Search stage
------------

The search stage applies the long set to the SSB-rate stream before block floating point, with the same arithmetic, and keeps the even SSB-rate indices. Search-rate sample k is computed at SSB-rate sample n = 2k. It is presented if and only if SSB-rate sample 2k was presented, and it is scaled like an SSB-rate sample with the exponent of sample 2k, so the block exponent is shared by the 128 search-rate samples of a block. The search stage processes every SSB-rate sample that the chain produces, including those of the warm-up, so its first presented samples are already settled.

Validity
--------

A received input sample is one of a received beat. An input sample is *missing* when it was not received, and every sample before a start counts as missing for the samples after the start.

The chain produces SSB-rate sample n if and only if input sample n × 2^D was received. Each produced sample has three flags:

- dirty: some input sample from n × 2^D − S(D) to n × 2^D is missing, where S(D) = 2 × G(D) is the span of the chain.
- fresh: an input sample between the previous produced sample and this one is missing, or this is the first sample produced since reset.
- start: a start beat was received after the previous produced sample and at or before input sample n × 2^D.

Block floating point
--------------------

The peak measure of a produced sample is the largest of \|I\| and \|Q\| over its antennas (an 18-bit magnitude, 2^17 for −2^17). The exponent chosen from a peak P with headroom h (``headroom_i``) and floor F (``exp_floor``) is

  E(P) = max(F, min(15, max(0, L(P) + h − 9)))

where L(P) is the bit length of P (L(0) = 0, L(1) = 1, L(255) = 8). With h = 1 the block after a block of peak P leaves one bit of headroom in the 10-bit mantissa.

The produced samples are processed in order by a state machine with three modes. It is in Warm after reset and after every sample with the start flag.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Mode
     - Action on a produced sample n in block b = n >> 8
   * - Warm
     - If the sample is not dirty and n is a multiple of 256, the mode becomes Measure, the current block is b and the peak is the sample's peak measure. The sample is not presented.
   * - Measure
     - If the sample is dirty or fresh, the sample is handled as in Warm. Otherwise, if b is the current block, the peak is raised to the sample's measure and the sample is not presented. Otherwise the mode becomes Emit, the exponent becomes E(peak), the current block becomes b, the peak becomes the sample's measure and the sample is presented.
   * - Emit
     - If b differs from the current block, the exponent becomes E(peak), the current block becomes b and the peak is cleared. The peak is raised to the sample's measure and the sample is presented with the exponent and with ``bad`` set if the sample is dirty or fresh.

A start flag forces Warm before the table is applied, so a sample with the start flag is never presented. The peak of a block in Emit includes its bad samples. When a gap skips whole blocks, the exponent comes from the last block that produced samples.

A presented value v with exponent e becomes the mantissa

  t = (2 × v) >> e, M = clamp((t + 1) >> 1, −512, 511)

which is v / 2^e rounded half up. A sample of one antenna is saturated when the clamp changes its I or its Q.

The clip depth of a component with the rounded value m = (t + 1) >> 1 is

  c = min(7, L(u >> 9)), with u = m for m ≥ 0 and u = −m − 1 for m < 0,

and L the bit length above. It is 0 exactly when the clamp leaves the component unchanged. A component of depth c from 1 to 6 had a magnitude of 2^(8+c) to 2^(9+c) units of the exponent, so the clamp kept 2^−c to 2^(1−c) of it. The ``clip`` field of a search-rate sample (3 bits) is the largest depth over its antennas and components, so it is not 0 exactly when the sample of one antenna is saturated. ``saturation_count_o`` counts the saturated samples of the SSB-rate and the search-rate outputs presented in the same cycle, over both antennas, and ranges from 0 to 4.

The index in ``sample_o`` is n modulo 2^32 and the index in ``search_o`` is k modulo 2^32.

Group delay and warm-up
-----------------------

SSB-rate sample n represents the input signal at input sample n × 2^D − G(D), and search-rate sample k the SSB-rate signal at 2k − 27, that is input sample (2k − 27) × 2^D − G(D).

The warm-up is the lead that the ingress needs to present block b whole and with an exponent from the whole block b − 1: if ``run_i`` is high when the beat carrying input sample t is presented, stays high, and no beat is dropped, block b is presented whole provided t ≤ 256 × b × 2^D − W(D). W(D) = 256 × 2^D + S(D).

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 46

   * - D
     - G(D), input samples
     - W(D), input samples
     - W(D) in SSB-rate samples
   * - 0
     - 0
     - 256
     - 256
   * - 1
     - 27
     - 566
     - 283
   * - 2
     - 61
     - 1,146
     - 286.5
   * - 3
     - 125
     - 2,298
     - 287.25
   * - 4
     - 253
     - 4,602
     - 287.6
   * - 5
     - 509
     - 9,210
     - 287.8
   * - 6
     - 1,021
     - 18,426
     - 287.9

Start and stop
--------------

When ``run_i`` rises the first received beat is a start. The stages compute from their old contents until they have settled, and the state machine discards everything up to the first clean block boundary and the block after it. Nothing needs to be cleared.

When ``run_i`` falls, later beats are ignored. The beats already in the FIFO are processed and every SSB-rate sample that they complete is presented, so the last presented sample is the last one whose newest input sample was received. The last block is normally presented only in part. ``idle_o`` rises when the FIFO and all stages are empty and ``run_i`` has been low for a cycle. The sequencer must keep the clock enabled until then, and it changes no field of ``job_i`` that the ingress reads (D, NCO_STEP and EXP_FLOOR) while ``run_i`` is high or ``idle_o`` is low, so every sample of a run is computed and filed with the run's own parameters. A new start always goes through the warm-up, even when its first beat continues the previous index.

The beat received after an overload is fresh. The chain keeps its timing because every stage selects samples by index, and the outputs whose span contains the dropped samples are presented with ``bad`` set, as is the first output after the gap. The capture ring marks their blocks bad.

Resources
---------

Every multiplier has registered inputs and outputs, and every pipeline stage has at most one carry-propagate addition. The NCO uses three 16 × 16 multipliers for the phase, shared by the antennas, and one complex multiplier (four 16 × 16 real multipliers) per antenna. A halfband stage folds each symmetric pair with one addition and shares its multipliers in lanes. A lane has one 19 × 16 multiplier for I and one for Q, each followed by an accumulator, and takes one tap pair per cycle, so a stage with L lanes needs ceil(K / L) cycles per output. That must not exceed the shortest time between two kept samples of the stage, c, which the read pacing and the gap guard set.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 14 20 20

   * - Stage
     - K
     - c (cycles)
     - Lanes
     - Cycles per output
     - Multipliers per antenna
   * - p = 6, 5, 4, 3
     - 2
     - 3
     - 1
     - 2
     - 2 each
   * - p = 2
     - 4
     - 3
     - 2
     - 2
     - 4
   * - p = 1
     - 14
     - 6
     - 3
     - 5
     - 6
   * - search
     - 14
     - 12
     - 2
     - 7
     - 4

With RX2 the ingress has 55 multipliers: 3 for the phase and 26 per antenna.

Model interface
---------------

The bit-accurate model should offer:

.. code-block:: python

   ingress(samples, first_index, dec_stages, nco_step, exp_floor, headroom,
           num_ant, received=None, start=None)

- ``samples``: int16 array ``[num_ant, 2 × B, 2]`` of I and Q for input samples ``first_index`` to ``first_index + 2B − 1`` (the layout of ``ffwave.beats``), ``first_index`` even.
- ``received``: bool array of B, beat j written into the FIFO (default: every beat).
- ``start``: bool array of B, beat j is a start (default: only the first received beat).

It returns a dict with ``ssb``, a list of ``(n, exp, bad, mantissa)`` for every presented SSB-rate sample in order, ``search``, a list of ``(k, exp, mantissa, clip)``, and ``saturated``, the total count. ``mantissa`` is an int array ``[num_ant, 2]`` of I and Q. The model also provides ``group_delay(dec_stages)`` and ``warmup_samples(dec_stages)``.

Verification
------------

The unit testbench (``dv/unit/ingress``) drives the ingress and the stream interface from the beat schedule of ``ingress_test.py`` and logs every beat that was written or dropped and every output. The script then runs ``ffmodel.ingress`` on the beats that were written and compares every presented SSB-rate and search-rate sample bit for bit, the ``clip`` field included, as well as the total of ``saturation_count_o`` and the package delays. The input is a tone with noise per antenna, with a level per block. The Verilator tests (``test-ingress``, ``test-ingress-min``) run every case. The Icarus tests (``test-ingress-icarus``, ``test-ingress-icarus-min``) run the scale vectors and the cases d2_240k, drop_d2, overload_d2, saturation and clip_depths.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Content and extra checks
   * - d6_15k to d0_30k
     - every D at the highest beat rate and slower, NCO shifts of both signs, an exponent floor of 3 and a headroom of 2. The exponent must change in every case of two blocks or more
   * - start_early, start_late
     - the same signal with ``run_i`` raised 700 beats apart, and the samples presented by both must be equal
   * - burst_of_8
     - bursts of 8 back-to-back beats, with no drop
   * - drop_d2, drop_d0
     - a burst that fills the FIFO, then a slower stream, and samples with ``bad`` set must follow
   * - overload_d1, overload_d2, overload_d4
     - a burst of 40 beats and a later burst of 8 in a stream at the job's rate. The drops must form one run that starts inside the first burst and ends less than 7 × R(D) + 23 cycles after it, and a whole clean block must follow
   * - stop_restart
     - ``run_i`` low for 300 beats
   * - saturation
     - headroom 0 and a block 90 times as loud as the one before, with saturated samples
   * - clip_depths
     - headroom 0 and pairs of quiet blocks, each pair followed by a block 5, 25 or 250 times as loud, which must give search-rate samples of clip depths 1, 3, 6 and 7
   * - scale vectors
     - a second ``ff_ingress_scale`` driven with chain values on every clamp, depth and rounding boundary at every exponent, and full-scale values at exponent 0, whose bit length of 8 gives depth 7. The depth, the count of saturated antennas and the mantissas are compared with ``mantissa`` and ``clip_depth`` of the model, and every depth from 0 to 7 must occur
   * - reset
     - reset in mid-traffic, no output and ``idle_o`` high during it, and a beat in the first cycle after it

The script prints the number of search-rate samples of each clip depth for every case and in total. It fails when a case lacks a required depth, or when no search-rate sample of non-zero depth was compared.
