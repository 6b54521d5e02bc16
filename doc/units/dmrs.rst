DMRS detector
=============

``ff_dmrs`` finishes the candidate after its N_ID is known. It generates the PBCH DMRS of the eight i_SSB hypotheses, tests them in parallel by differential correlation, measures the phase drift between the SSB symbols, builds a channel estimate from the DMRS of symbols 1 and 3, and equalizes the 432 PBCH data resource elements over both antennas into 864 soft bits of 6 bits. It reports i_SSB, the residual CFO, the DMRS metric and the signal and noise powers for the measurement engine, or ends the candidate as a DMRS failure.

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
     - ``lmax``
   * - ``thr_i``
     - in
     - ``ff_thresholds_t``
     - ``dmrs_metric_min`` (THR_DMRS)
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in, out, in
     - ``sss_res_t`` (``ff_sss_res_t``)
     - candidate from the SSS detector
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
     - ``dmrs_res_t`` (``ff_dmrs_res_t``)
     - result to the result DMA and the measurement engine
   * - ``soft_valid_o``, ``soft_ready_i``, ``soft_o``
     - out, in, out
     - ``soft_beat_t`` (``ff_soft_beat_t``)
     - 54 beats of 16 soft bits, after the result has been taken
   * - ``end_o``
     - out
     - ``ff_end_t``
     - one-cycle DMRS-failure end to the sequencer
   * - ``rebuf_free_o``
     - out
     - 3 bits
     - one-cycle pulse that frees the buffer after the last read
   * - ``kill_i``
     - in
     - ``ff_slot_mask_t``
     - kill pulse, one bit per slot
   * - ``idle_o``
     - out
     - flop
     - no candidate, no pending result or soft bit

The struct types are type parameters with the ``ff_pkg`` defaults. Each accepted candidate leaves through exactly one of ``res_o`` (followed by its 54 soft-bit beats) and ``end_o``, unless it is killed.

Notation
--------

y_{l,a}(k) is the resource element of SSB symbol l (1 to 3) at subcarrier k of antenna a (word 128a + 32(l − 1) + k/8, element k mod 8), and G_a(n) the PSS channel estimate (word 128a + 96 + n/8). v = N_ID mod 4 with N_ID the ``nid`` of the SSS result. bitlen, mb, ``>>`` and ratio are as in the SSS detector section. A_n is the number of antennas (1 or 2). Complex products are exact unless a rounding is given, and roundings apply to I and Q separately.

Normalization
-------------

The unit reads, per antenna, words 0 to 29, 32 to 37, 39 to 54, 56 to 61, 64 to 93 and 96 to 111 (104 words). B is the largest mb over all components of these words, σ = 13 − B, and every value x used below is the normalized

  x' = x × 2^σ for σ ≥ 0, x' = (x + 2^(−σ−1)) >> −σ for σ < 0.

Every normalized component lies in [−2^13, 2^13]. Below, y and G denote normalized values.

Sequences
---------

For hypothesis i (0 to 7), c_init = 2^11 (i + 1)(⌊N_ID / 4⌋ + 1) + 2^6 (i + 1) + v, and c is the Gold sequence of TS 38.211, section 5.2.1, with N_C = 1,600. The unit starts the x2 register of every hypothesis from c_init multiplied by the 31 by 31 matrix of 1,600 steps (or of 1,768 steps for the symbol-3 generator, which starts at m = 84), a generated constant (``ff_dmrs_gold_pkg``, ``scripts/gen_gold_jump.py``). The unnormalized DMRS symbol is

  r_i(m) = (1 − 2c(2m)) + j(1 − 2c(2m + 1)), m = 0 to 143,

which is √2 times py3gpp ``nrPBCHDMRS(N_ID, i)``. Pilot j (0 to 59) lies at k_j = v + 4j. Symbol 1 carries m = j, symbol 3 carries m = 84 + j, and symbol 2 carries m = 60 + j for j = 0 to 11 and m = 24 + j for j = 48 to 59.

Hypothesis test
---------------

A pair is two neighbouring pilots j, j + 1 of one symbol: j = 0 to 58 in symbols 1 and 3, and j = 0 to 10 and 48 to 58 in symbol 2, 140 pairs in all. With m and m' the sequence indices of the two pilots,

- D = Σ_a y_{l,a}(k_j) × conj(y_{l,a}(k_{j+1})), narrowed to D_q = (D + 2^11) >> 12,
- q_i = r_i(m) × conj(r_i(m')) / 2, which is one of 1, −1, j, −j,
- Corr_i = Σ_pairs D_q × conj(q_i) and E_D = Σ_pairs (Re D_q)² + (Im D_q)².

The differential form is insensitive to the channel phase and to the residual CFO. For the metrics, the eight Corr_i are narrowed by one common shift t = max(0, W − 16), where W is the largest mb over their 16 components, to K_i = Corr_i >> t, and

  P_i = (Re K_i)² + (Im K_i)², M_i = ratio(2^(2t) × P_i, E_D)

(Q8.8, about 1.0 for an unrelated sequence and up to 140 for a noiseless cell on a flat channel).

The allowed hypotheses are all eight, except when the candidate's ``ssb_index_known`` is set (tracking). With the known SSB index x, they are then i = x mod 4 and x mod 4 + 4 for L_max of 4, and i = x mod 8 otherwise. The unit still computes every hypothesis. The selected î is the allowed i with the largest P_i, ties to the smaller i, and the DMRS metric is M_î. The candidate ends with ``EndDmrsFail`` on ``end_o`` when M_î < THR_DMRS, and its RE buffer's bit of ``rebuf_free_o`` pulses in the same cycle. THR_DMRS is sampled at that decision.

For L_max of 4, bit 2 of î is the half-frame bit. Otherwise î is the three LSBs of the SSB index.

Phase drift and residual CFO
----------------------------

Two terms measure the phase advance over two symbols:

- T(j) = Σ_a y_{3,a}(k_j) × conj(y_{1,a}(k_j)), T_q = (T + 2^11) >> 12, and S_D = Σ_{j=0..59} T_q × r_î(j) × conj(r_î(84 + j)) / 2, from the DMRS of symbols 1 and 3,
- U(n) = Σ_a d(n) y_{2,a}(56 + n) × conj(G_a(n)), U_q = (U + 2^11) >> 12, and S_P = Σ_{n=0..126} U_q, from the SSS of symbol 2 and the PSS estimate of symbol 0, where d is the SSS of N_ID.

Both terms approximate |h|² per pilot times the phase advance, so they are added with equal weight, S = S_D + S_P. S is brought to the 18-bit CORDIC input as (Re S >> σ_S, Im S >> σ_S), with σ_S ≥ 0 the smallest shift that puts both components in [−2^17, 2^17). ``ff_cordic`` in vectoring mode returns the phase φ, read as signed turns × 2^16. The symbols are 274 SSB-rate samples apart, so

  ``residual_cfo`` = (φ × 7,654 + 2^17) >> 18

in units of 2^-12 subcarrier (4/137 per unit of φ, to within 2 × 10^-5). A positive value means that the SSB lies above the frequency that the demodulator removed. The range is about ±0.23 subcarrier.

The half-drift rotator is w = ff_cordic in rotation mode applied to (2^14, 0) with the phase θ = φ >> 1 (signed, modulo 2^16). Its outputs Re w and Im w are 19-bit signed values close to 2^14 cos(2πθ / 2^16) and 2^14 sin(2πθ / 2^16). The CORDIC section defines its arithmetic.

Channel estimate and powers
---------------------------

For every antenna and pilot j, with the selected hypothesis î,

- P1 = y_{1,a}(k_j) × conj(r_î(j)) and P3 = y_{3,a}(k_j) × conj(r_î(84 + j)),
- A = (P1 × w + 2^13) >> 14 and B = (P3 × conj(w) + 2^13) >> 14, which bring both symbols to the phase of symbol 2,
- H2 = A + B and D2 = A − B,
- H(j) = sat16((H2 + 1) >> 1), the stored estimate, about √2 h in the normalized scale.

The sums Σ_{a,j} |H2|² = Q_S and Σ_{a,j} |D2|² = Q_N are exact. With κ = max(0, bitlen(max(Q_S, Q_N)) − 32),

- ``signal_power`` = max(Q_S − Q_N, 0) >> (κ + 1),
- ``noise_power`` = Q_N >> κ,
- ``power_exp`` = κ − 2σ + 32.

``signal_power`` / ``noise_power`` is the SINR. In units of the RE mantissa squared (at ``re_exp``), the per-RE signal power is ``signal_power`` × 2^(``power_exp`` − 31) / (480 A_n) and the per-RE noise power ``noise_power`` × 2^(``power_exp`` − 32) / (240 A_n).

Equalization and soft bits
--------------------------

The data REs are the REs of symbols 1 and 3 with k mod 4 ≠ v, and the REs of symbol 2 with k < 48 or k ≥ 192 and k mod 4 ≠ v. For a data RE at subcarrier k of symbol l:

1. Interpolation per antenna: Ĥ = H(0) for k < v, Ĥ = H(59) for k > 236 + v, and otherwise, with j = (k − v) >> 2 and δ = (k − v) mod 4, Ĥ = ((4 − δ) H(j) + δ H(j + 1) + 2) >> 2.
2. Combining: x = Σ_a conj(Ĥ_a) × y_{l,a}(k) and x_q = (x + 2^11) >> 12.
3. Phase: x_r = (x_q × w + 2^13) >> 14 for l = 1, x_r = x_q for l = 2, and x_r = (x_q × conj(w) + 2^13) >> 14 for l = 3.
4. Scaling: with N' = max(``Q_N``, 1), L = bitlen(N'), the reciprocal R(i) of N' as in ratio, and τ = L − 8 − A_n, each of Re x_r and Im x_r gives
   u = clamp(x_r × 2^(22 − τ), −2^13, 2^13) (for τ > 22 the product is x_r >> (τ − 22)), and the soft value
   b = clamp((u × R(i) + 2^21) >> 22, −31, 31).

The soft value is about 4.27 times the bit LLR 2 Re(x) / σ² of a QPSK symbol with noise variance σ², so at −3 dB SNR per antenna the values spread over most of the range and saturate rarely. Re x_r gives PBCH bit 2e and Im x_r bit 2e + 1 of the e-th data RE in PBCH order (symbol 1, 2, 3, each with k ascending, TS 38.211, section 7.4.3.1.3). A positive value means the bit is more likely 0. Beat b of ``soft_o`` carries bits 16b to 16b + 15 with bit 16b in ``value[0]``, and ``last`` is set on beat 53. A value is a 6-bit two's complement number.

.. list-table:: Result
   :header-rows: 1
   :widths: 25 75

   * - Field of ``ff_dmrs_res_t``
     - Value
   * - ``sss``
     - the SSS result as received
   * - ``issb``
     - î
   * - ``residual_cfo``
     - the residual CFO
   * - ``dmrs_metric``
     - M_î
   * - ``signal_power``, ``noise_power``, ``power_exp``
     - as above

Operation
---------

The unit takes one candidate at a time and accepts the next when the last soft-bit beat of the previous one has been taken. After acceptance it forms the jumped x2 states of the 16 generators, one hypothesis per cycle. It then reads the 104 words per antenna twice: a normalization sweep that finds B, and a pilot sweep. The pilot sweep reads, for each word position of symbols 1 and 3, symbol 1 of antenna 0 and of antenna 1 and then symbol 3 of both, followed by the symbol-2 DMRS words and the SSS and PSS-estimate words. Without RX2 the antenna-1 slots stay in the schedule and read as zero. The pilot sweep feeds the 140 pairs, the eight Corr_i, the eight S_D candidates (one per hypothesis) and S_P. After the decision the CORDIC takes the angle and then the rotator. A channel sweep reads symbols 1 and 3 again, stores H for 60 pilots and both antennas in flops, and accumulates Q_S and Q_N. The result is offered at that point. The equalization sweep reads each data word of both antennas, handles one data RE per cycle, and packs the soft values into beats behind a small FIFO, and a word is read only when the FIFO has room for its values. The RE buffer is freed a few cycles after the last read, once its data has arrived, while the soft-bit beats may still wait for ``soft_ready_i``. The soft-bit stream starts only after the result has been taken.

The unit test measures about 650 cycles from acceptance to the result and 1,225 cycles to the freeing of the buffer, which ends the processing, against the budget of 1,500. Backpressure on ``soft_ready_i`` adds to the latter once the four-beat FIFO is full.

Kill
~~~~

A kill whose mask names the held slot discards the candidate within one cycle, including its pending result and every soft-bit beat not yet taken. No further read, result, beat, end or free pulse follows for it.

Assertions
~~~~~~~~~~

The module checks that ``res_o`` and ``soft_o`` are held until taken, that no soft-bit beat is offered before the result has been taken, that exactly 54 beats follow a result with ``last`` on the final one, that ``in_ready_o`` is low while a candidate is held, and that a free pulse names the held buffer.

Model interface
---------------

The bit-accurate model should offer

``dmrs_detect(re_re, re_im, nid, lmax, ssb_index, thr, antennas) -> dict``

- ``re_re``, ``re_im``: int arrays [antennas × 128][8], the RE buffer words (antenna a at word offset 128a),
- ``nid``: the N_ID of the SSS result, ``lmax``: 4, 8 or 64, ``ssb_index``: the known SSB index for tracking or −1, ``thr``: THR_DMRS, ``antennas``: 1 or 2,

returning the ints ``sigma`` (σ), ``fail``, ``issb``, ``dmrs_metric``, ``phase`` (φ), ``residual_cfo``, ``signal_power``, ``noise_power``, ``power_exp``, the int arrays ``metrics`` [8] of M_i and ``soft`` [864] of the soft values in PBCH order, and the complex int pair ``w``. It uses the CORDIC model for φ and w. ``dmrs_sequence(nid, issb) -> int array [288]`` returns c(0) to c(287) for the sequence test.
