SSS detector
============

``ff_sss`` finds the physical-layer cell identity group N_ID1 of one candidate at a time. It reads the SSS resource elements and the PSS channel estimate of the candidate from the RE buffer, forms their antenna-combined products, and correlates the products coherently against the SSS of every N_ID1 for the candidate's N_ID2. The correlator has 16 lanes that take two subcarriers each per cycle, so the 336 hypotheses take 21 passes of 64 cycles. The sequences come from two 7-bit LFSRs. The unit reports the best two N_ID1 with their metrics, or ends the candidate as an identity failure and frees its RE buffer. Two cells of one N_ID2 share the PSS channel estimate, so the unit removes the SSS of the stronger cell from the products before it measures the weaker one, both for the second metric and in the retry with an excluded N_ID1. For every search candidate that passes it also measures the timing of the reported cell from that cell's own SSS.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 24 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, reset
     - unit clock from its clock gate, internal reset
   * - ``job_i``
     - in
     - ``ff_job_par_t``
     - parameters of the active job (not used by this unit)
   * - ``thr_i``
     - in
     - ``ff_thresholds_t``
     - ``sss_metric_min`` (THR_SSS) and ``fine_peak_fraction`` (FINE_SYNC)
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in, out, in
     - ``demod_res_t`` (``ff_demod_res_t``)
     - candidate from the demodulator, RE buffer written
   * - ``rebuf_valid_o``, ``rebuf_req_o``
     - out
     - ``rebuf_req_t`` (``ff_rebuf_req_t``)
     - RE buffer read request, ``write`` always clear
   * - ``rebuf_rdata_i``
     - in
     - ``ff_iq16_t [7:0]``
     - read data, two cycles after the request
   * - ``res_valid_o``, ``res_ready_i``, ``res_o``
     - out, in, out
     - ``sss_res_t`` (``ff_sss_res_t``)
     - result to the DMRS detector
   * - ``end_o``
     - out
     - ``ff_end_t``
     - one-cycle identity-failure end to the sequencer
   * - ``rebuf_free_o``
     - out
     - 3 bits
     - one-cycle pulse that frees a buffer after an identity failure
   * - ``kill_i``
     - in
     - ``ff_slot_mask_t``
     - kill pulse, one bit per slot
   * - ``idle_o``
     - out
     - flop
     - no candidate, no pending result

The struct types are type parameters with the ``ff_pkg`` defaults. Each accepted candidate leaves through exactly one of ``res_o`` and ``end_o``, unless it is killed.

Notation
--------

Y_a(n) is the resource element of SSB symbol 2 at subcarrier 56 + n of antenna a, read from word 128a + 39 + n/8, element n mod 8. H_a(n) is the PSS channel estimate, word 128a + 96 + n/8, element n mod 8. n runs from 0 to 126, and a over the antennas of the build. All values are integers. ``>>`` on a signed value rounds toward minus infinity. bitlen(v) is the number of bits of an unsigned v (0 for v = 0), and for a signed v the magnitude width is mb(v) = bitlen(v) for v ≥ 0 and bitlen(−v − 1) for v < 0.

Products
--------

The exact products are

  z(n) = Σ_a Y_a(n) × conj(H_a(n)),

so Re z = Σ_a (Re Y × Re H + Im Y × Im H) and Im z = Σ_a (Im Y × Re H − Re Y × Im H), at most 34 bits signed. z(127) is zero.

The products are narrowed with one shift for the whole candidate. B is the largest mb over the real and imaginary parts of z(0) to z(126), s = max(0, B − 14), and

  q(n) = (z(n) + 2^(s−1)) >> s for s > 0, q(n) = z(n) for s = 0,

I and Q separately. Every component of q lies in [−2^14, 2^14]. The product energy is the exact sum

  E = Σ_{n=0..126} (Re q(n))² + (Im q(n))².

Sequences
---------

The SSS of TS 38.211, section 7.4.2.3, equals py3gpp ``nrSSS``:

- x0(i + 7) = (x0(i + 4) + x0(i)) mod 2 and x1(i + 7) = (x1(i + 1) + x1(i)) mod 2, both starting from x(0) = 1 and x(1) to x(6) = 0,
- m0 = 15 ⌊N_ID1 / 112⌋ + 5 N_ID2 and m1 = N_ID1 mod 112,
- d(n) = (1 − 2 x0((n + m0) mod 127)) × (1 − 2 x1((n + m1) mod 127)).

Pass p (0 to 20) tests N_ID1 = 16p + λ in lane λ (0 to 15). The 16 hypotheses of a pass share m0, and lane λ uses x1 shifted by λ from lane 0, so a 7-bit x0 register and a 17-bit window of x1 serve every lane. Both registers step by two positions per cycle. Between passes the x1 start advances by 16 positions through a constant jump, and it returns to position 0 when ⌊N_ID1 / 112⌋ changes, where the x0 start advances by 15 positions.

Correlation and decision
------------------------

For each N_ID1 h the correlation is exact,

  C(h) = Σ_{n=0..126} d_h(n) × q(n)

(at most 22 bits signed per component). It is narrowed and squared as

  C'(h) = (C(h) + 16) >> 5, P(h) = (Re C'(h))² + (Im C'(h))²,

with C' at most 17 bits signed and P below 2^33.

The metric of h is the Q8.8 value M(h) = ratio(2^10 × P(h), E), the correlation power over the mean power that an unrelated sequence would collect (see Ratio below). An unrelated sequence averages about 1.0 (256), and a noiseless cell on a flat channel reaches about 127 (32,512).

The set of tested hypotheses leaves out N_ID1 = ``exclude_nid1`` when ``exclude_valid`` of the candidate is set. The best N_ID1 h1 is the one with the largest P, and the second h2 the one with the largest P among the others. Ties go to the smaller N_ID1 in both cases.

A search candidate (``nid_known`` clear) passes when M(h1) ≥ THR_SSS. The result then carries N_ID = 3 h1 + N_ID2 and M(h1).

A tracking candidate (``nid_known`` set) checks the known cell. k is the N_ID1 for which 3k + N_ID2 equals the candidate's ``nid``. It is also left out of the set for h1 and h2, and the candidate passes when M(k) ≥ THR_SSS. The result carries the candidate's own ``nid`` and M(k), and the best other N_ID1 (h1 of the reduced set) is reported as the second. The unit still runs all 21 passes, because the second-best report is useful to firmware. The sequencer must set ``nid2`` to ``nid`` mod 3. Otherwise no hypothesis matches, M(k) is taken as 0 and the candidate fails.

A candidate that fails ends with ``EndIdentityFail`` on ``end_o`` and its RE buffer's bit of ``rebuf_free_o`` pulses in the same cycle. No result follows.

Cancellation
------------

The PSS channel estimate of two cells of one N_ID2 is the sum of both channels, so every product carries the stronger cell's SSS weighted by its channel power. That term is smooth across the subcarriers apart from the sign pattern of its sequence, and a local average removes it. For complex values v(n), n = 0 to 126, and an SSS d(n), the cancellation is

  x(n) = d(n) × v(n) for 0 ≤ n ≤ 126, and x(n) = 0 otherwise,

  T(n) = x(n − 4) + 2 (x(n − 3) + x(n − 2) + ... + x(n + 3)) + x(n + 4), exact,

  c(n) = (T(n) + 8) >> 4, I and Q separately,

  cancel(v, d)(n) = v(n) − d(n) × c(n).

c is the average of d × v over nine subcarriers with the end taps at half weight. A value that lies within [−2^k, 2^k] leaves a result within [−2^(k+1), 2^(k+1)]. The DMRS detector applies the same cancellation to the SSS resource elements.

The retry with an excluded N_ID1 (a search candidate, ``nid_known`` clear, with ``exclude_valid`` set) narrows its products by one bit more, s = max(0, B − 13), so that q lies within [−2^13, 2^13]. Before the correlation q(n), n = 0 to 126, is replaced by cancel(q, d_0)(n), with d_0 the SSS of N_ID 3 × ``exclude_nid1`` + N_ID2, and E, C(h), P(h) and every metric of the candidate use the replaced values. q(127) stays zero. The ranking, the decision and the result are otherwise as above.

Second metric
-------------

A search candidate without an excluded N_ID1 that passes reports the second N_ID1 h2 of the ranking with a metric measured after the cancellation of h1. With the products q of the candidate (within [−2^14, 2^14]) and d_1 and d_2 the SSS of 3 h1 + N_ID2 and 3 h2 + N_ID2,

- r(n) = cancel(q, d_1)(n), within [−2^15, 2^15],
- C_2 = Σ_{n=0..126} d_2(n) × r(n), exact (at most 23 bits signed per component),
- E_2 = Σ_{n=0..126} (Re r(n))² + (Im r(n))², exact and below 2^38,
- C'_2 = (C_2 + 16) >> 5 and P_2 = (Re C'_2)² + (Im C'_2)²,
- m_2 = ratio(2^10 × P_2, E_2).

The result carries m_2 as ``second_metric`` and ``second_valid`` = m_2 ≥ THR_SSS. In tracking and in the retry with an excluded N_ID1 the second metric is M(h2) of the ranking as before. The weaker of two cells of one N_ID2 is found only when it ranks second on the products q, because h2 is not chosen again after the cancellation.

.. list-table:: Result
   :header-rows: 1
   :widths: 25 75

   * - Field of ``ff_sss_res_t``
     - Value
   * - ``demod``
     - the demodulator's result as received, except that ``sync.fine_timing`` holds the cell timing t_c for a measured candidate (see Cell timing)
   * - ``nid``
     - 3 h1 + N_ID2 for search, the candidate's ``nid`` for tracking
   * - ``sss_metric``
     - M(h1) for search, M(k) for tracking
   * - ``second_nid1``, ``second_metric``
     - h2 and m_2 for search without an excluded N_ID1, h2 and M(h2) for the retry with one, h1 of the reduced set and its metric for tracking
   * - ``second_valid``
     - the reported second metric ≥ THR_SSS

Cell timing
-----------

Two cells of one N_ID2 send the same PSS. When they share a list entry, fine sync locks onto the stronger PSS or stops at an end of its half range, and the cell that the SSS detector reports can lie up to 64 SSB-rate samples away (one bin of the candidate manager). This holds for the first candidate of the entry, whichever cell wins it, as well as for the retry with an excluded N_ID1, and a lone cell cannot be told from the first candidate of a shared entry. The unit therefore measures the timing of the reported cell from its SSS, which no other cell shares.

Every search candidate (``nid_known`` clear) that passes THR_SSS is *measured*, the first candidate of an entry and the retry with an excluded N_ID1 alike, whatever its second metric and its fine timing. t_f is the candidate's fine timing (``sync.fine_timing``), and the result of a measured candidate carries the cell timing t_c in place of t_f. A tracking candidate keeps its fine timing. A candidate that fails THR_SSS ends as an identity failure and is not measured, and a killed candidate leaves no result. The demodulator has already placed the FFT windows of the candidate at the fine timing, so only the reported timing changes.

The notation is that of the sections above, with N_ID = 3 h1 + N_ID2 the reported cell and d(n) its SSS, and f the earliest-path fraction ``fine_peak_fraction`` of FINE_SYNC (Q0.8).

Narrowing. B_Y is the largest mb over the real and imaginary parts of Y_a(n), n = 0 to 126, over the antennas of the build, and s_Y = max(0, B_Y − 11). Each component of Y_a(n) is narrowed as

  Y'_a(n) = (Y_a(n) + 2^(s_Y−1)) >> s_Y for s_Y > 0, Y'_a(n) = Y_a(n) for s_Y = 0,

so it lies in [−2^11, 2^11]. The energy E_Y = Σ_a Σ_{n=0..126} \|Y'_a(n)\|² is exact and below 2^32.

Delay profile. U_a(n) = d(n) × Y'_a(n). For a lag τ (a signed number of SSB-rate samples) and subcarrier n, the phase index is k = (n × τ) mod 256 and the octant o = ((k + 16) >> 5) mod 8. The twiddle W(o) is the integer pair nearest to 7 exp(+j2πo/8):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - o
     - W(o)
     - U × W(o)
   * - 0
     - 7
     - 7 Re U + j 7 Im U
   * - 1
     - 5 + 5j
     - 5 (Re U − Im U) + j 5 (Re U + Im U)
   * - 2
     - 7j
     - −7 Im U + j 7 Re U
   * - 3
     - −5 + 5j
     - −5 (Re U + Im U) + j 5 (Re U − Im U)
   * - 4
     - −7
     - −7 Re U − j 7 Im U
   * - 5
     - −5 − 5j
     - −5 (Re U − Im U) − j 5 (Re U + Im U)
   * - 6
     - −7j
     - 7 Im U − j 7 Re U
   * - 7
     - 5 − 5j
     - 5 (Re U + Im U) − j 5 (Re U − Im U)

For every lag τ from −67 to +64 and every antenna,

  g_a(τ) = Σ_{n=0..126} U_a(n) × W(o), exact (at most 23 bits signed per component),

  K_a(τ) = (g_a(τ) + 64) >> 7, I and Q separately, and L(τ) = Σ_a \|K_a(τ)\|², 32 bits unsigned.

The demodulator has removed the window advance, so a path that arrives Δ samples after t_f turns the phase of subcarrier n by −2πnΔ/256 plus a constant, and its energy collects in L(Δ). The SSS of another cell, the stronger one included, spreads evenly over the lags. The octant twiddles lose about 0.2 dB against exact ones, and their largest image of a path lies 17 dB below it.

First path. The rule is fine sync's earliest-path rule over the span of four lags:

- S(d) = L(d − 3) + L(d − 2) + L(d − 1) + L(d) for d from −64 to +64, exact,
- L_max is the largest L(d) for d from −64 to +64,
- the floor is F = (3 × E_Y) >> 7, about twice the mean span energy of lags that hold only noise and the SSS of other cells,
- T = min(L_max, max((f × L_max) >> 8, F)), with (f × L_max) >> 8 formed from the exact 40-bit product,
- d_pk is the smallest d from −64 to +64 with L(d) = L_max, and d_lo = max(−64, d_pk − 18),
- d_c is the smallest d from d_lo to d_pk with S(d) ≥ T, an unsigned comparison.

d_c always exists because S(d_pk) ≥ L_max ≥ T. The cell timing is t_c = t_f + d_c modulo 2^32. The range covers the 64 SSB-rate samples of a candidate manager bin on either side of the fine timing, and the lags −67 to −65 give the first spans their full four lags. The first path is looked for only within the cyclic prefix of 18 samples ahead of the peak. The range holds four times as many lags as fine sync searches, and the SSS of the other cell of a shared entry, which can be the stronger one, lifts every lag, so a search over the whole range would more often take a span of interference far ahead of a faded cell. t_c is held to the timing tolerance of the fine sync section.

Ratio
-----

ratio(N, D) approximates 256 N / D for unsigned N and D with a 128-entry reciprocal table and one 16 by 16 multiplication. It is shared by the DMRS detector.

1. ratio is 0 when N is 0. D is replaced by 1 when it is 0.
2. L_D = bitlen(D) and i = ⌊D × 2^(8 − L_D)⌋ − 128, the seven bits after the leading one (0 to 127).
3. L_N = bitlen(N) and m = ⌊N × 2^(16 − L_N)⌋, the top 16 bits of N (2^15 to 2^16 − 1).
4. R(i) = ⌊2^23 / (2i + 257) + 1/2⌋, from 32,640 for i = 0 down to 16,416 for i = 127.
5. p = m × R(i) and e = L_N − L_D − 22.
6. ratio is 65,535 when e ≥ 0, and otherwise min(65,535, (p + 2^(−e−1)) >> −e), which is 0 for −e > 32.

The relative error is below 0.4 %. R is a generated table (``ff_sss_recip_pkg``, ``scripts/gen_recip_table.py``).

Operation
---------

The unit accepts a candidate when its correlator is idle, even while the previous result still waits for ``res_ready_i``. The RE buffer is read in two sweeps of 64 cycles. Each sweep reads, for every group of eight subcarriers, Y and H of antenna 0 and then of antenna 1, one word per cycle (without RX2 the antenna-1 slots stay empty so the schedule is the same). Four complex multipliers form z for two subcarriers of both antennas per cycle. The first sweep only finds B. The second sweep forms q in ``ff_sss_resid``, which gathers the pairs of a group into a word of eight for the cancellation unit ``ff_sss_cancel`` and splits the cancelled word into pairs again. The cancellation forms c for a word once the next word has arrived, and a zero word follows the last one. Only the retry with an excluded N_ID1 loads a sequence into it, and every other candidate passes with c = 0. Its output is summed into E, written into a 64-entry array of subcarrier pairs in flops, and fed to pass 0 of the correlator directly. Passes 1 to 20 read the array. At the end of each pass the 16 lane sums are copied to a holding register, and a serial stage narrows, squares and ranks one lane per cycle during the next pass. After the last pass the two metrics (three in tracking) go through the ratio unit in turn, and the decision follows.

For a search candidate without an excluded N_ID1 the array is read once more after the last pass has been ranked, through the cancellation unit with d_1. One accumulator correlates the output with d_2, E_2 is summed on the same squarers as E, and the ratio unit forms m_2. A passing candidate waits in the result register for m_2 and its cell timing. The correlator takes the next candidate at the decision, and the first sweep of that candidate reads only the RE buffer, so the array has been read out before its next products are written.

The THR_SSS value is sampled when the decision is taken, and for ``second_valid`` when m_2 is formed. A candidate takes 1,467 cycles from acceptance to result or end, as measured by the unit test (``make test-sss``), against the budget of 1,500. The gathering and the cancellation add 15 of them, for every candidate. A search candidate without an excluded N_ID1 that passes has its m_2 up to 80 cycles after the decision, while its timing stage runs. The timing stage takes up to 1,145 cycles in the same test, against a budget of 1,500 of its own. It ends after m_2, so a measured candidate's result leaves up to 1,145 cycles after the correlator's end, and up to 2,612 cycles after acceptance.

Timing stage
~~~~~~~~~~~~

``ff_sss_time`` measures the cell timing in a stage of its own behind the decision, so the correlator takes the next candidate while it runs. The decision writes every passing candidate into the result register. A tracking candidate is offered at once. A passing search candidate starts the stage in the cycle of the decision, also when its m_2 is still to come, because t_c depends only on the reported N_ID and the RE buffer. The stage takes the buffer of the result register and the N_ID of the decision, and samples f in that cycle. m_2 is written into the result register when it arrives, up to 80 cycles after the decision, and t_c when the stage ends. A measured candidate is held in the result register with ``res_valid_o`` low until both are written, and ``res_valid_o`` rises in the cycle after the later of the two. The correlator does not write the result register while it is occupied, so results leave in acceptance order.

The stage reads the SSS words through the unit's read port in the cycles in which the correlator does not read, and its reads wait while the correlator sweeps. It first forms the 127 SSS bits of the reported N_ID (eight per cycle) and reads the 16 SSS words of each antenna once to find B_Y. The profile then takes nine passes of 64 cycles, each reading the SSS words again. In each cycle 16 lanes take two subcarriers of both antennas for 16 consecutive lags, pass p holding lags −67 + 16p to −52 + 16p (lags above 64 are dropped). A lane forms k from a phase register that steps by 2τ per cycle. d(n) = −1 adds four to the octant, so the eight products of W with Y' are formed once per subcarrier and each lane only selects. E_Y is accumulated over passes 0 to 3, one antenna and one component each. After each pass a serial stage reads the 16 lane sums, one per cycle, before the next pass starts, and narrows, squares and adds them and keeps L_max and d_pk.

Three cycles after the last lag the threshold T and d_lo are known. The stage then computes the lags d_lo − 3 to d_lo + 28 again in two passes of 16 lanes, and d_c is the first lag from d_lo to d_pk whose S reaches T. No S is stored, and no stored value is searched. t_c is then written into the result register and ``res_valid_o`` rises.

Kill
~~~~

A kill whose mask names a held slot, the candidate in the correlator, the candidate in the timing stage or waiting for m_2, or the result waiting at ``res_o``, discards it within one cycle. No further read, result, end or free pulse follows for it. The demodulator frees the buffer of a killed slot itself. The products of a killed candidate that are still in the multipliers are dropped as they leave them, also when the unit clock is gated before that, and the next candidate starts its sweeps from the first word.

Assertions
~~~~~~~~~~

The module checks that ``res_o`` and ``res_valid_o`` are held until taken, that ``in_ready_o`` is low while the correlator holds a candidate, that a free pulse names the candidate's buffer together with an identity-failure end, that no read is issued while idle, that the correlator and the timing stage never read in the same cycle, that a measured candidate is not offered before its cell timing nor a candidate that waits for m_2 before it, that m_2 arrives no later than the cell timing, that the timing stage runs only for a held candidate and starts only while it is idle, that a product pair reaches the narrowing only during a sweep of the candidate held, and that the replay for m_2 and the decision never use the ratio unit in the same cycle. ``ff_sss_resid``, which also narrows the products, checks that the product shift leaves every q within 16 bits, that the products of a new candidate never reach the cancellation while the replay is still in it, that a cancelled word never arrives before the previous one has been split into pairs, and that every cancelled product of the correlator stays within 16 bits. ``ff_sss_corr`` checks that no product is stored while the array is replayed. The timing stage checks that every SSS word finds room in its buffer, that no pass starts before the sequence is formed, that d_lo lies within 18 lags ahead of d_pk, and that a span reaches T by d_pk.

Model interface
---------------

The bit-accurate model should offer

``sss_detect(re_re, re_im, nid2, exclude_nid1, known_nid, thr, antennas) -> dict``

- ``re_re``, ``re_im``: int arrays [antennas × 128][8], the RE buffer words of the candidate (antenna a at word offset 128a),
- ``nid2``: 0 to 2, ``exclude_nid1``: N_ID1 to leave out or −1, ``known_nid``: the known N_ID for tracking or −1, ``thr``: THR_SSS, ``antennas``: 1 or 2,

returning the ints ``shift`` (s), ``energy`` (E), ``fail`` (0 or 1), ``nid``, ``sss_metric``, ``second_nid1``, ``second_metric``, ``second_valid``, ``second_power`` (P_2) and ``second_energy`` (E_2), both 0 where no m_2 is formed, and the int array ``power`` [336] of P(h) (0 for an excluded h). For the retry with an excluded N_ID1, E and P(h) are those of the cancelled products. A second function ``ratio(n, d) -> int`` serves the DMRS detector. ``sss_sequence(nid) -> int array [127]`` returns d(n) as ±1 for the sequence test, and ``sss_cancel(v_re, v_im, nid) -> (re, im)`` returns cancel(v, d) for int arrays [127] and the SSS d of ``nid``.

The cell timing is a separate function,

``sss_timing(re_re, re_im, nid, fraction, antennas) -> dict``

- ``re_re``, ``re_im``: as above, ``nid``: the reported N_ID, ``fraction``: f, ``antennas``: 1 or 2,

returning the ints ``shift`` (s_Y), ``energy`` (E_Y), ``floor`` (F), ``peak`` (L_max), ``peak_lag`` (d_pk), ``threshold`` (T) and ``lag`` (d_c), and the int arrays ``power`` [132] of L(τ) from lag −67 and ``span`` [129] of S(d) from lag −64. The choice of a measured candidate is

``sss_measured(exclude_nid1, known_nid, second_valid, fine_lag, half_range) -> int``

- ``known_nid``: as for ``sss_detect``, the other arguments as the block model passes them, none of which changes the choice,

returning 1 for a search candidate (``known_nid`` −1) and 0 for a tracking candidate. It applies to candidates that pass, and the block model adds ``lag`` to the fine timing of every measured candidate when it leaves the SSS detector.
