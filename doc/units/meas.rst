Measurement engine
==================

``ff_meas`` turns the powers of one SSB into SSB-RSRP, RSSI and SINR in units of 1/256 dB and averages them per cell and SSB in a table of 64 entries. It takes the DMRS detector's result, computes the three instant values with one logarithm unit, looks the SSB up in the table by parallel compare, and passes the result on with the averaged values and the number of SSBs in the average (MEAS_COUNT).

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
     - ``scs``, ``lmax``, ``period_code``, ``dec_stages``
   * - ``timebase_i``
     - in
     - ``ff_time_t``
     - the timebase of the stream interface, in input samples
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in, out, in
     - ``dmrs_res_t`` (``ff_dmrs_res_t``)
     - result of the DMRS detector
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out, in, out
     - ``meas_res_t`` (``ff_meas_res_t``)
     - the result with ``ff_meas_t`` to the result DMA
   * - ``kill_i``
     - in
     - ``ff_slot_mask_t``
     - kill pulse, one bit per slot
   * - ``hold_i``
     - in
     - ``ff_slot_mask_t``
     - slots whose duplicate decision is pending (``dup_wait_o`` of the sequencer)
   * - ``idle_o``
     - out
     - flop
     - no SSB held

The struct types are type parameters with the ``ff_pkg`` defaults. One SSB is held at a time. The output is offered about 19 cycles after acceptance unless the SSB's slot is set in ``hold_i``.

Logarithm
---------

For an unsigned x > 0 and a signed exponent E, with b = bitlen(x) − 1 and i the eight bits below the leading one of x (truncated, zero-filled when x has fewer bits),

  dB(x, E) = (((b + E) × 197,283 + 128) >> 8) + T(i),

which is 256 × 10 log10(x × 2^E) to within 0.0125 dB. 197,283 is 2^8 × 256 × 10 log10(2) rounded. T(i) = round(2,560 × log10(1 + (i + 0.5) / 256)) is a generated table (``ff_meas_log_pkg``, ``scripts/gen_meas_log_table.py``). dB(0, E) is undefined and handled below. sat16 limits a value to −32,768 to 32,767.

Instant values
--------------

The reference of 0 dB is an input sample of power 2^30 (a full-scale real or imaginary part alone). The ingress keeps the input scale (its halfband DC gain, from 0.9973 to 0.9999 depending on D, is ignored), and an RE of the demodulator is 16 times the 256-point DFT of the ingress-scale samples. With the DMRS detector's per-RE signal power, the RSRP per SSB is

  RSRP = sat16(dB(``signal_power``, ``power_exp`` + 2 ``re_exp`` − 85) − K_P),

with K_P = 6,864 for one antenna and 7,635 for two (256 × 10 log10(480 A_n)). The RSSI is the mean power of an input sample per antenna over the four SSB symbols,

  RSSI = sat16(dB(``rssi_energy``, 2 ``rssi_exp`` − 40) − K_S),

with K_S = 0 for one antenna and 771 for two. The SINR is

  SINR = sat16(dB(``signal_power``, 0) − dB(``noise_power``, 0)).

RSRP and RSSI are −32,768 when their power is zero. The SINR is −32,768 when ``signal_power`` is zero and 32,767 when only ``noise_power`` is zero.

Table
-----

An entry holds a valid bit, the key, the epoch of its last SSB (below), and the three averages with their count. The key is the N_ID, the numerology of the job (its ``scs`` code and ``dec_stages``) and one of two forms:

- The full SSB index, in tracking candidates (``ssb_index_known``: the candidate's ``ssb_index``) and in search jobs with L_max of 4 (i_SSB mod 4) or 8 (i_SSB).
- The three LSBs of the index together with the timing phase, in search jobs with L_max of 64, where the DMRS gives only those LSBs. With s = 8 + μ + ``period_code`` and P = 75 × 2^s the burst period in SSB-rate samples (μ is 0, 1, 3 and 4 for 15, 30, 120 and 240 kHz, so P is the period of 5 × 2^``period_code`` ms), the phase of the fine timing t is t mod P, computed as ((t >> s) mod 75) × 2^s + (t mod 2^s). The mod 75 uses a multiplication by 28,633,116 = ⌈2^31 / 75⌉, a shift by 31 and one correcting subtraction, exact for every t.

An SSB matches an entry when the entry is valid and not too old (below), with the same N_ID, numerology, key form and index, and for the phase form when the SSB's phase lies within 64 SSB-rate samples of the entry's phase. The fine timing counts SSB-rate samples, whose relation to the timebase changes with D, so an entry of another ``dec_stages`` is never matched even at the same subcarrier spacing. Beams of one cell are at least one SSB apart, far more than the tolerance, and the phase of one beam moves only by the timing estimate's jitter from burst to burst. The lowest matching entry is used.

An entry ages by the timebase, so that it is never matched across a wrap of the 32-bit index that the phase rule below cannot see. With t = timebase >> D taken when the SSB is accepted and d the fine timing n minus t modulo 2^32, read as a signed number, the extended timing of the SSB is N = t + d modulo 2^48. This is the extension that the result DMA applies for TIMING, so N = ((TIMING + G(D)) mod 2^48) >> D for the SSB's record. The epoch of the SSB is N >> 28, 20 bits, and an entry keeps the epoch of its last SSB. The entry is too old when its epoch differs from the SSB's by more than one, modulo 2^20. An entry whose last SSB lies less than 2^28 SSB-rate samples before the SSB is therefore always eligible, and one whose last SSB lies 2^29 or more before it (and less than 2^48 − 2^29) never is. In between, the result depends on the epoch boundaries. An entry that is too old stays in the table until the allocation pointer reaches it.

Because 2^32 is not a multiple of P, the phase of a timing jumps by W = 2^32 mod P where the index wraps. The SSB's phase p is therefore first moved to the entry's side of the wrap, using the two MSBs of both timings (bits 3 and 2 of the entry's epoch):

- (p + W) mod P when the entry's MSBs are 3 and the SSB's are 0, so the index wrapped after the entry's last SSB,
- (p − W) mod P when the entry's MSBs are 0 and the SSB's are 3, so the SSB comes before a wrap that the entry's last SSB followed,
- p otherwise.

The SSB matches when min(d, P − d) ≤ 64, with d the absolute difference of the moved phase and the entry's phase. W is 2^s × (2^(32 − s) mod 75). The age rule keeps an eligible entry's last timing less than 2^29 SSB-rate samples from the SSB's, so the match is exactly that of (N − N_e) mod P for the SSB's extended timing N and the entry's last one N_e.

With c the count of the matched entry, each average A of RSRP, RSSI and SINR becomes A + ((x − A) >> k) for the instant value x, with k = 1 for c = 1, 2 for c of 2 or 3, and 3 from 4 on, and the count becomes min(c + 1, 255). The average thus takes the mean of the first two SSBs and then settles to a step of 1/8. Without a match the instant values, the key, the epoch and a count of 1 go into the entry at the allocation pointer, which then advances modulo 64, so the entry allocated longest ago is replaced once the table is full. The output carries the new averages and count.

The table is written in the cycle in which the output is taken, so an SSB killed before that leaves the table unchanged. The table is kept across jobs and cleared only by reset.

The comparison with an entry's phase is an interval test. The moved phase for each of the three cases and the bounds 64 below and above it modulo P are formed in the key steps, so that the 64 entries need only a choice of bounds by their MSBs and two 24-bit compares each. The extended timing is formed in the same steps, with the functions ``index_side`` and ``index_high`` of ``ff_pkg`` that the result DMA uses for TIMING, and each entry compares its epoch for equality with the SSB's epoch and its two neighbours.

Hold
~~~~

In search jobs a candidate whose cell matches an earlier candidate still in flight waits for that candidate's end (interface specification, Duplicates), and the sequencer sets its slot in ``hold_i`` meanwhile. While the bit of the SSB's slot is set, the output is not offered and the table is not written. The output is offered in the cycle after the first cycle in which the bit is clear, and from then on it is held until taken. When the earlier candidate is reported, the kill for the waiting slot arrives no later than the first cycle in which its bit is clear, so the SSB is dropped before it is offered (Kill). When the earlier candidate ends otherwise, the SSB goes on as if it had never waited. The bit of a slot rises 7 cycles after the candidate leaves the SSS detector, hundreds of cycles before its SSB can reach the output, so it never rises while the output is offered.

Kill
~~~~

A kill whose mask names the held SSB's slot drops it within one cycle, whether or not its slot is held. No output and no table write follow.

Assertions
~~~~~~~~~~

The module checks that the output is held until taken, that the hold bit of the SSB's slot is clear while the output is offered, that the phase lies below the period, and that ``in_ready_o`` is high only while idle. The logarithm unit checks its alignment.

Model interface
---------------

The bit-accurate model should offer a class ``MeasTable(antennas)`` with the method

``update(ssb, job, commit) -> (rsrp, rssi, sinr, count)``

where ``ssb`` holds the ints ``nid``, ``issb``, ``fine_timing``, ``extended_timing`` (N), ``index_known``, ``ssb_index``, ``signal_power``, ``noise_power``, ``power_exp``, ``re_exp``, ``rssi_energy`` and ``rssi_exp``, ``job`` holds ``lmax`` (4, 8 or 64), ``scs_code`` (0, 1, 3 or 4), ``period_code`` and ``dec_stages``, and ``commit`` is false for an SSB that is killed, which leaves the table unchanged. A function ``db(x, e) -> int`` serves the logarithm alone.

Verification
------------

``make test-meas`` (two antennas), ``test-meas-min`` (one antenna) and ``test-meas-icarus`` run the testbench ``dv/unit/meas/tb_ff_meas.sv`` on the vector file of ``meas_vectors.py``, whose timings all lie in epoch 0 at D = 0, and then on 24 SSBs at 120 kHz with a 20 ms period whose counts were derived by hand from the rules above. The testbench sets ``timebase_i`` 500 input samples after each SSB's extended timing, shifted left by D. All of them carry equal powers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - SSBs
     - Content and expected counts
   * - 13 across the wrap
     - search SSBs whose timings cross the 32-bit wrap, with counts from the phase rule applied to the timings counted without the wrap: a cell seen over four bursts across the wrap, an entry made after the wrap and matched by an SSB before it, and pairs across the wrap at distances of 64 (match) and 65 (no match) from a whole period
   * - 5 of one tracked beam
     - counts 1 and 2 at D = 0, then 1 at 240 kHz and 1 at D = 1, then 3 at 120 kHz and D = 0 again
   * - 5 of one beam by phase
     - in epochs 64, 65 (count 2), 67 (count 1, too old), 67 + 16 at the same 32-bit timing (count 1), and 100 periods later in that epoch (count 2)
   * - 1 of the tracked beam
     - four epochs after its last SSB, count 1

On the table without the numerology key and the age rule, which keeps two timing bits, the testbench failed on seven of the hand-derived counts, at each SSB whose count here is 1 because of the key or the age, and at the two later SSBs of those entries.

The vector file also holds an SSB whose slot is held for 60 cycles after acceptance and then released, one killed in the cycle in which its 45-cycle hold falls, the next SSB of that beam, whose average and count show the table unchanged by the killed one, and an SSB while another slot is held. The testbench fails on any output offered while its slot is held, and requires every SSB without a hold of its own to be offered at the same latency. The measurement engine without the hold failed on the two held SSBs and on the count of the SSB after the killed one.
