DMRS detector
=============

``ff_dmrs`` finishes the candidate after its N_ID is known. It generates the PBCH DMRS of the eight i_SSB hypotheses, tests them in parallel by differential correlation, and measures the phase drift between the SSB symbols. It then builds a channel estimate at the phase of symbol 2 from the DMRS of symbols 1 to 3, the SSS and the PSS channel estimate, smooths it across the pilots, and equalizes the 432 PBCH data resource elements over both antennas into 864 soft bits of 6 bits, each symbol at its own phase. It reports i_SSB, the residual CFO, the DMRS metric and the signal and noise powers for the measurement engine, or ends the candidate as a DMRS failure. For the retry with an excluded N_ID1, whose cell shares the PSS with a stronger one, it takes the cell's channel from its own SSS instead of the PSS estimate and adds a coherent test of the pilots against that SSS to the hypothesis test.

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

y_{l,a}(k) is the resource element of SSB symbol l (1 to 3) at subcarrier k of antenna a (word 128a + 32(l − 1) + k/8, element k mod 8), and G_a(n) the PSS channel estimate (word 128a + 96 + n/8, element n mod 8). v = N_ID mod 4 with N_ID the ``nid`` of the SSS result. bitlen, mb, ``>>``, ratio and cancel are as in the SSS detector section. d(n), n = 0 to 126, is the SSS of N_ID as ±1 (SSS detector section). A_n is the number of antennas (1 or 2). Complex products are exact unless a rounding is given, and roundings apply to I and Q separately.

An *own-SSS* candidate is the retry with an excluded N_ID1: ``nid_known`` clear and ``exclude_valid`` set in the candidate that the SSS result carries. Other candidates whose cell timing the SSS detector measures are not own-SSS candidates. For it, d_0(n) is the SSS of the excluded cell, N_ID 3 × ``exclude_nid1`` + (N_ID mod 3).

Normalization
-------------

The unit reads, per antenna, words 0 to 29, 32 to 37, 39 to 54, 56 to 61, 64 to 93 and 96 to 111 (104 words). B is the largest mb over all components of these words, σ = 13 − B, and every value x used below is the normalized

  x' = x × 2^σ for σ ≥ 0, x' = (x + 2^(−σ−1)) >> −σ for σ < 0.

Every normalized component lies in [−2^13, 2^13]. Below, y and G denote normalized values.

Sequences
---------

For hypothesis i (0 to 7), c_init = 2^11 (i + 1)(⌊N_ID / 4⌋ + 1) + 2^6 (i + 1) + v, and c is the Gold sequence of TS 38.211, section 5.2.1, with N_C = 1,600. The unit starts the x2 register of every hypothesis from c_init multiplied by the 31 by 31 matrix of 1,600 steps (or of 1,768 steps for the symbol-3 generator, which starts at m = 84), and the symbol-2 generator of the selected hypothesis with the matrix of 1,720 steps (m = 60). The matrices are generated constants (``ff_dmrs_gold_pkg``, ``scripts/gen_gold_jump.py``). The unnormalized DMRS symbol is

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

Own SSS and coherent test
-------------------------

The SSS values of the cell at symbol 2 are, per antenna,

  s_a(n) = d(n) × cancel(y_{2,a}(56 + ·), d_0)(n) for an own-SSS candidate, and s_a(n) = d(n) × y_{2,a}(56 + n) otherwise,

for n = 0 to 126. The cancellation removes the SSS of the excluded cell, so s_a is the cell's own channel plus noise (within [−2^14, 2^14]). A band pilot is one with 57 ≤ k_j ≤ 181, so that n_j = k_j − 56 and both its neighbours lie in the SSS, and its SSS cell is

  S_a(j) = s_a(n_j − 1) + s_a(n_j) + s_a(n_j + 1).

An own-SSS candidate also tests the pilots of symbols 1 and 3 coherently against these cells. For l = 1 and 3, with m_1(j) = j and m_3(j) = 84 + j, and every band pilot j,

- V_l(j) = Σ_a y_{l,a}(k_j) × conj(S_a(j)) (at most 32 bits signed per component) and V'_l(j) = (V_l(j) + 2^11) >> 12,
- F_{l,i} = Σ_j V'_l(j) × conj(r_i(m_l(j))) (at most 26 bits signed) for every hypothesis i,
- E_F = Σ_{l=1,3} Σ_j 2 ((Re V'_l(j))² + (Im V'_l(j))²), below 2^46.

The 32 components of F_{1,i} and F_{3,i} are narrowed by one common shift u = max(0, W_F − 16), with W_F the largest mb over them, to K_{l,i} = F_{l,i} >> u, and

  P_{F,i} = (Re K_{1,i})² + (Im K_{1,i})² + (Re K_{3,i})² + (Im K_{3,i})², M_{F,i} = ratio(2^(2u) × P_{F,i}, E_F),

which averages about 1.0 for an unrelated sequence. The residual CFO of the weaker cell turns the phase between the symbols, so the two symbols are combined by power. The combined metric of hypothesis i is

  M*_i = min(65,535, max(0, M_i + M_{F,i} − 256)),

the selected î is the allowed i with the largest M*_i (ties to the smaller i), and the DMRS metric is M*_î. THR_DMRS applies to it as to M_î. Every other candidate selects and decides as in the hypothesis test above.

Phase drift and residual CFO
----------------------------

Two terms measure the phase advance over two symbols:

- T(j) = Σ_a y_{3,a}(k_j) × conj(y_{1,a}(k_j)), T_q = (T + 2^11) >> 12, and S_D = Σ_{j=0..59} T_q × r_î(j) × conj(r_î(84 + j)) / 2, from the DMRS of symbols 1 and 3,
- U(n) = Σ_a d(n) y_{2,a}(56 + n) × conj(G_a(n)), U_q = (U + 2^11) >> 12, and S_P = Σ_{n=0..126} U_q, from the SSS of symbol 2 and the PSS estimate of symbol 0.

Both terms approximate \|h\|² per pilot times the phase advance, so they are added with equal weight, S = S_D + S_P. S is brought to the 18-bit CORDIC input as (Re S >> σ_S, Im S >> σ_S), with σ_S ≥ 0 the smallest shift that puts both components in [−2^17, 2^17). ``ff_cordic`` in vectoring mode returns the phase φ, read as signed turns × 2^16. The symbols are 274 SSB-rate samples apart, so

  ``residual_cfo`` = (φ × 7,654 + 2^17) >> 18

in units of 2^-12 subcarrier (4/137 per unit of φ, to within 2 × 10^-5). A positive value means that the SSB lies above the frequency that the demodulator removed. The range is about ±0.23 subcarrier.

Two rotators follow from φ. The half-drift rotator w is ff_cordic in rotation mode applied to (2^14, 0) with the phase θ = φ >> 1 (signed, modulo 2^16), and the full-drift rotator w_0 is the same with the phase φ (modulo 2^16). Their outputs are 19-bit signed values close to 2^14 cos(2πθ / 2^16) and 2^14 sin(2πθ / 2^16), and the CORDIC section defines their arithmetic. w moves a value from symbol 1 to symbol 2, conj(w) from symbol 3 to symbol 2, and w_0 from symbol 0 to symbol 2.

Channel estimate
----------------

The estimate H_a(j) is formed for every antenna at the 60 pilot subcarriers k_j, at the phase of symbol 2. Each pilot first collects every value that measures the channel at k_j: the DMRS of the symbols that carry one there and, inside the PSS and SSS band, the PSS estimate and the SSS on k_j and its two neighbours. The values are brought to symbol 2 with the rotators and to a common scale, averaged, and the averages are then smoothed across the pilots. With the selected hypothesis î, per antenna a:

DMRS values. For j = 0 to 59,

- P1(j) = y_{1,a}(k_j) × conj(r_î(j)) and P3(j) = y_{3,a}(k_j) × conj(r_î(84 + j)),
- A(j) = (P1 × w + 2^13) >> 14 and B(j) = (P3 × conj(w) + 2^13) >> 14,

and for the edge pilots j = 0 to 11 and 48 to 59, which symbol 2 also carries, C(j) = y_{2,a}(k_j) × conj(r_î(m)) with m = 60 + j for j < 12 and m = 24 + j for j ≥ 48. Each of A, B and C is about √2 h, with h the channel in the normalized scale.

SSS and PSS values. For a band pilot (Own SSS and coherent test),

- G_c(j) = G_a(n_j − 1) + G_a(n_j) + G_a(n_j + 1),
- E(j) = ((G_c × w_0 + 2^13) >> 14) + S_a(j), the sum of six values of about h each, and for an own-SSS candidate E(j) = 2 S_a(j), because the PSS estimate holds the stronger cell's channel as well,
- E'(j) = (E × 181 + 64) >> 7, which brings E to the scale of the DMRS values (181/128 is close to √2).

Average. The sum X(j) and its weight K(j) are

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Pilot
     - X(j)
     - K(j)
     - Values
   * - band pilot
     - A + B + E'
     - 8,192
     - 8
   * - edge pilot
     - A + B + C
     - 21,845
     - 3
   * - other pilot
     - A + B
     - 32,768
     - 2

and the average is Y(j) = (X × K + 2^15) >> 16. All values of a pilot have about the same noise power, so they are weighted equally. The edge pilots and the band pilots never overlap. Every sum in this section is exact.

Smoothing. For j = 2 to 57,

  H_a(j) = sat16((−2 Y(j − 2) + 5 Y(j − 1) + 10 Y(j) + 5 Y(j + 1) − 2 Y(j + 2) + 8) >> 4),

and H_a(j) = Y(j) for j = 0, 1, 58 and 59. sat16 limits to −32,768 to 32,767. The filter has a gain of 1 at zero delay and stays between 0.875 and 1.07 for path delays up to 16 SSB-rate samples, the span that fits the cyclic prefix after fine timing, while it lowers the noise power of the estimate to 0.62 times. H is about √2 h.

Powers
------

The powers come from the DMRS of symbols 1 and 3 alone. With H2 = A + B and D2 = A − B for every antenna and pilot, the sums Σ_{a,j} \|H2\|² = Q_S and Σ_{a,j} \|D2\|² = Q_N are exact. With κ = max(0, bitlen(max(Q_S, Q_N)) − 32),

- ``signal_power`` = max(Q_S − Q_N, 0) >> (κ + 1),
- ``noise_power`` = Q_N >> κ,
- ``power_exp`` = κ − 2σ + 32.

``signal_power`` / ``noise_power`` is the SINR. In units of the RE mantissa squared (at ``re_exp``), the per-RE signal power is ``signal_power`` × 2^(``power_exp`` − 31) / (480 A_n) and the per-RE noise power ``noise_power`` × 2^(``power_exp`` − 32) / (240 A_n).

Equalization and soft bits
--------------------------

The data REs are the REs of symbols 1 and 3 with k mod 4 ≠ v, and the REs of symbol 2 with k < 48 or k ≥ 192 and k mod 4 ≠ v. For a data RE at subcarrier k of symbol l:

1. Interpolation per antenna: Ĥ = H(0) for k < v, Ĥ = H(59) for k > 236 + v, and otherwise, with j = (k − v) >> 2 and δ = (k − v) mod 4, Ĥ = ((4 − δ) H(j) + δ H(j + 1) + 2) >> 2.
2. Combining: x = Σ_a conj(Ĥ_a) × y_{l,a}(k) and x_q = (x + 2^11) >> 12.
3. Phase: x_r = (x_q × w + 2^13) >> 14 for l = 1, x_r = x_q for l = 2, and x_r = (x_q × conj(w) + 2^13) >> 14 for l = 3. H is at the phase of symbol 2, so this step is the same as taking the estimate of symbol l itself, the interpolation in time that the drift φ describes.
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

The unit takes one candidate at a time and accepts the next when the last soft-bit beat of the previous one has been taken. After acceptance it forms the jumped x2 states of the 16 generators, one hypothesis per cycle. It then reads the 104 words per antenna twice: a normalization sweep that finds B, and a pilot sweep. The pilot sweep reads, for each word position of symbols 1 and 3, symbol 1 of antenna 0 and of antenna 1 and then symbol 3 of both, followed by the symbol-2 DMRS words and the SSS and PSS-estimate words. Without RX2 the antenna-1 slots stay in the schedule and read as zero. The pilot sweep feeds the 140 pairs, the eight Corr_i, the eight S_D candidates (one per hypothesis) and S_P. After the decision the CORDIC takes the angle and then w and w_0 in consecutive cycles.

An own-SSS candidate has an own-SSS sweep between the pilot sweep and the decision. The Gold generators are loaded again and stepped past the 14 pilots below the band. The sweep first reads the SSS words of word positions 7 and 8 (subcarriers 56 to 71) of both antennas, and then, for each position p from 7 to 22, the SSS words of position p + 2 of both antennas followed by symbol 1 of both antennas and symbol 3 of both antennas (100 slots, the SSS slots past position 22 read nothing and supply zeros). The cancellation (``ff_sss_cancel``) forms c for a word once the next word of its antenna has arrived, so the cells of position p are complete before its pilots, which wait in a short delay line. The eight F_{1,i} and F_{3,i} and E_F are summed in the sweep, and the cells S_a(j) of the band pilots are kept in flops for the channel sweep. The decision then takes the eight M_i and the eight M_{F,i} through the ratio unit, one per cycle.

The channel sweep reads the 30 word positions in order, 212 slots in all, grouped per position:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Positions
     - Slots of the group
   * - 0 to 5, 24 to 29
     - symbol 1 and symbol 3 of antenna 0, the same of antenna 1, then symbol 2 of antenna 0 and of antenna 1
   * - 6 to 22
     - symbols 1 and 3 as above, then the SSS word and the PSS-estimate word of the next position for antenna 0 and then antenna 1
   * - 23
     - symbols 1 and 3 as above

The SSS and PSS words are read one position ahead because the cells of the pilots at the word edges use the neighbouring words. At position 22 the four SSS and PSS slots read nothing and supply zeros, which only the cells of pilots outside the band use. One set of eight multipliers rotates the DMRS pilots by w or conj(w) and the PSS cells by w_0. All word kinds leave the rotation pipeline with the same latency, so the sums X of a position are complete one cycle after its last word, before the first word of the next position arrives. The weighting and the smoothing filter then write H into flops, two pilots per antenna and position, and Q_S and Q_N are accumulated in the same sweep. The result is offered when the last pilot has been written. The equalization sweep reads each data word of both antennas, handles one data RE per cycle, and packs the soft values into beats behind a small FIFO, and a word is read only when the FIFO has room for its values. The RE buffer is freed a few cycles after the last read, once its data has arrived, while the soft-bit beats may still wait for ``soft_ready_i``. The soft-bit stream starts only after the result has been taken.

The unit test (``make test-dmrs``) measures 742 cycles from acceptance to the result, 461 cycles to a DMRS-failure end, and 1,318 cycles to the freeing of the buffer, which ends the processing, against the budget of 1,500, for a candidate that is not an own-SSS candidate. The own-SSS sweep and the sixteen ratios add 136 cycles to each of these for an own-SSS candidate, which frees its buffer after 1,454 cycles. Backpressure on ``soft_ready_i`` adds to the last figure once the four-beat FIFO is full.

Kill
~~~~

A kill whose mask names the held slot discards the candidate within one cycle, including its pending result and every soft-bit beat not yet taken. No further read, result, beat, end or free pulse follows for it.

Assertions
~~~~~~~~~~

The unit checks that ``res_o`` and ``soft_o`` are held until taken, that no soft-bit beat is offered before the result has been taken, that exactly 54 beats follow a result with ``last`` on the final one, that ``in_ready_o`` is low while a candidate is held, that a free pulse names the held buffer, and that the estimate is complete within 31 cycles of the last channel-sweep read. The channel datapath checks that the symbol-3 pilots of an antenna follow its symbol-1 pilots and that the positions reach the smoothing filter in order. The own-SSS datapath checks that the pilots of a position meet the SSS cells of that position and that antenna 1 follows antenna 0, and the detection that no ratio of an own-SSS candidate arrives after its last one.

Structure
~~~~~~~~~

``ff_dmrs`` holds the candidate, the sweep selection, the powers, the result and the handshakes. The state type and the constants shared by its submodules are in ``ff_dmrs_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``ff_dmrs_ctrl``
     - control state machine and the slot, position, phase, wait and hypothesis counters
   * - ``ff_dmrs_read``
     - RE buffer reads and normalization
   * - ``ff_dmrs_sequences``
     - jumped x2 states and the Gold generators of the eight hypotheses
   * - ``ff_dmrs_pilot``
     - pair correlations, phase drift terms and E_D
   * - ``ff_dmrs_own``
     - own SSS values with the excluded cell cancelled, their cells, and the coherent test of an own-SSS candidate
   * - ``ff_dmrs_detect``
     - allowed hypotheses, the selection of î and the DMRS metric
   * - ``ff_dmrs_drift``
     - drift angle, the rotators w and w_0 and the residual CFO
   * - ``ff_dmrs_chan``, ``ff_dmrs_smooth``
     - channel estimate, smoothing and the signal and noise sums
   * - ``ff_dmrs_eq``, ``ff_dmrs_pack``
     - equalization and soft-bit beats

Performance
-----------

``make eval-dmrs`` runs ``dv/unit/dmrs/eval_dmrs.py``, which measures the DMRS detector of the bit-accurate reference model over 200 trials per SNR. Each trial builds an SSB with py3gpp for a random N_ID, i_SSB and payload, modulates it at the SSB rate with the normal cyclic prefix, passes it through the three-path channel with an independent random phase per path and antenna, and adds noise at the stated SNR per RE on each of two antennas. The residual CFO left by fine sync is drawn uniformly within ±0.1 subcarrier, and the FFT windows are placed with a fine-timing error drawn uniformly from −2 to 2 samples and an advance of 9 samples. The measured CFO error is that of the reported CFO, because the reported value is the fine-sync estimate plus the residual CFO. A sign error is a soft value whose sign disagrees with the PBCH bit, and a zero value counts as half an error. The known-channel column is MRC with the true channel of each symbol and shows the bound for this channel.

.. list-table:: Two antennas, three-path channel, 200 trials per SNR
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Channel estimate
     - SNR
     - CFO error RMS
     - CFO error max
     - Sign errors
     - Known channel
     - i_SSB errors
   * - DMRS of symbols 1 and 3 only
     - 0 dB
     - 0.0047
     - 0.0172
     - 16.3 %
     - 11.1 %
     - 0
   * - PSS, SSS and DMRS, smoothed
     - 0 dB
     - 0.0047
     - 0.0172
     - 13.6 %
     - 11.1 %
     - 0
   * - DMRS of symbols 1 and 3 only
     - −3 dB
     - 0.0074
     - 0.0190
     - 25.6 %
     - 18.3 %
     - 0
   * - PSS, SSS and DMRS, smoothed
     - −3 dB
     - 0.0074
     - 0.0190
     - 22.1 %
     - 18.3 %
     - 0

CFO errors are in subcarriers. The residual-CFO RMS error of 0.47 % of the subcarrier spacing at 0 dB is well inside the specification's 2 %, and the script fails when it exceeds that limit at 0 dB. The phase-drift estimate does not depend on the channel estimate, so its figures are the same in both rows. The rows of the earlier estimate (DMRS of symbols 1 and 3 averaged at the phase of symbol 2 with linear interpolation, and no smoothing) were measured with the same trials on the unit's earlier expectation script, before the unit test took its expectations from the reference model alone. The estimate of this section removes about half of the gap to the known channel at both SNRs. The floating-point model was not run for these figures.

Model interface
---------------

The bit-accurate model should offer

``dmrs_detect(re_re, re_im, nid, lmax, ssb_index, thr, antennas) -> dict``

- ``re_re``, ``re_im``: int arrays [antennas × 128][8], the RE buffer words (antenna a at word offset 128a),
- ``nid``: the N_ID of the SSS result, ``lmax``: 4, 8 or 64, ``ssb_index``: the known SSB index for tracking or −1, ``thr``: THR_DMRS, ``antennas``: 1 or 2,

returning the ints ``sigma`` (σ), ``fail``, ``issb``, ``dmrs_metric``, ``phase`` (φ), ``residual_cfo``, ``signal_power``, ``noise_power``, ``power_exp``, the int arrays ``metrics`` [8] of M_i and ``soft`` [864] of the soft values in PBCH order, the int arrays ``h_re`` and ``h_im`` [antennas][60] of H, and the complex int pairs ``w`` and ``w0`` (w_0). A further argument ``exclude_nid1`` (default −1) marks an own-SSS candidate with the excluded N_ID1, and the result then also holds the int arrays ``own_metrics`` [8] of M_{F,i} and ``measured_metrics`` [8] of M*_i, and the int ``own_energy`` (E_F). It uses the CORDIC model for φ, w and w_0. ``dmrs_sequence(nid, issb) -> int array [288]`` returns c(0) to c(287) for the sequence test.
