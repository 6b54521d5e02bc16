PSS search
==========

``ff_pss_search`` correlates the search-rate stream against the three PSS with an overlap-save matched filter on the shared FFT engine. Every 128 new search-rate samples close a block. The block's 256-sample frame (the previous 128 samples and the new 128) is transformed forward once per antenna, multiplied by the stored conjugate spectrum of each N_ID2 under five frequency-offset hypotheses, and transformed back. The first 128 lags of every inverse frame are valid. Their powers are combined over the antennas, and for every lag the largest power over the five hypotheses is kept with its hypothesis index. The unit emits the result per block and N_ID2 as 16 beats of 8 lags for the candidate manager.

The hypotheses are bin shifts. A 256-point bin at the search rate is half a subcarrier, so shifts of −2 to +2 bins test offsets of −1, −0.5, 0, +0.5 and +1 subcarrier, and an offset within ±1.25 subcarriers is never more than a quarter subcarrier from a hypothesis.

The unit runs on its own gated clock and uses client port 0 of the FFT engine, which has priority over the demodulator.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 26 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - clock
     - gated clock of the PSS search
   * - ``rst_ni``
     - in
     - reset
     - internal active-low reset
   * - ``job_i``
     - in
     - ``ff_job_par_t``
     - job parameters, not used by this unit
   * - ``run_i``
     - in
     - level
     - accept search-rate samples while high (search jobs only)
   * - ``sample_valid_i``
     - in
     - level
     - ``sample_i`` holds a search-rate sample
   * - ``sample_i``
     - in
     - ``ff_search_sample_t``
     - search-rate index, block exponent, clip depth and one sample per antenna
   * - ``fft_in_valid_o``
     - out
     - level
     - FFT client port 0 input valid
   * - ``fft_in_ready_i``
     - in
     - level
     - FFT client port 0 input ready
   * - ``fft_in_beat_o``
     - out
     - ``ff_fft_beat_t``
     - frame beat to the engine
   * - ``fft_out_valid_i``
     - in
     - level
     - FFT client port 0 result valid
   * - ``fft_out_ready_o``
     - out
     - level
     - result ready, low only while a result region waits to be read out
   * - ``fft_out_beat_i``
     - in
     - ``ff_fft_beat_t``
     - result beat from the engine
   * - ``out_valid_o``
     - out
     - level
     - ``out_o`` holds a result beat
   * - ``out_ready_i``
     - in
     - level
     - the consumer takes the beat
   * - ``out_o``
     - out
     - ``ff_pss_out_t``
     - 8 lags of one block and N_ID2
   * - ``overflow_o``
     - out
     - pulse
     - a block was dropped because its sample slot was still needed
   * - ``idle_o``
     - out
     - flop
     - ``run_i`` was low in the previous cycle and the unit holds no block, frame or result

The module takes the configuration struct ``Cfg`` and the types ``sample_t``, ``fft_beat_t`` and ``out_t`` as parameters. Without RX2 the antenna 1 field of ``sample_i`` is ignored. ``fft_in_valid_o``, ``fft_in_beat_o``, ``out_valid_o`` and ``out_o`` are held until accepted. No handshake is accepted while ``rst_ni`` is low, and ``fft_out_ready_o`` and both valid outputs are low then.

Output beat
-----------

``ff_pss_out_t`` is defined in ``ff_pss_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Width
     - Content
   * - ``index``
     - 32
     - search-rate index of lag 0 of the block, 128 × (b − 1) modulo 2^32 for block b
   * - ``nid2``
     - 2
     - N_ID2 of the correlation
   * - ``group``
     - 4
     - the beat holds lags 8 × ``group`` to 8 × ``group`` + 7
   * - ``last``
     - 1
     - set on group 15
   * - ``clip_loss[i]``
     - 8 × 14
     - clip loss D of the window of lag l = 8 × ``group`` + i (search-rate samples ``index`` + l to ``index`` + l + 127): the sum of 128 − (128 >> c) over the samples of the window, c their ``clip`` field, 0 to 16,256
   * - ``exp``
     - 6
     - exponent E shared by all 128 lags of the block and N_ID2
   * - ``power[i]``
     - 8 × 32
     - unsigned power P of lag 8 × ``group`` + i, representing P × 4^E
   * - ``hyp[i]``
     - 8 × 3
     - hypothesis h (0 to 4) of that power, an offset of (h − 2) / 2 subcarrier

The 16 beats of a block and N_ID2 are sent in group order. The three N_ID2 of a block follow each other in the order 0, 1, 2, and blocks leave in index order.

Lag and SSB-rate index
~~~~~~~~~~~~~~~~~~~~~~

Lag l of a block is the correlation of the stored PSS with the search-rate samples from ``index`` + l to ``index`` + l + 127. The ingress places search-rate sample k at the SSB-rate position 2k − 27 (see Group delay and warm-up in the ingress section), so a peak at lag l marks a PSS whose useful part starts at SSB-rate index

  n0 = 2 × (``index`` + l) − 27 (modulo 2^32)

and the candidate manager finds it in the capture ring at n0 modulo 4,096. A PSS that starts at an even SSB-rate index falls between two lags and shows as two peaks of similar power.

Blocks
------

Search-rate sample k belongs to block b = k >> 7, which is also the SSB-rate block of the same number, so the 128 samples of a block share the block exponent. Block numbers are 25 bits and wrap with the 32-bit index. The successor of a sample is taken modulo 2^32, and the block slot and the overflow distance below modulo 2^25, so the search runs through the wrap of its index without a break. A block is *collected* when its 128 samples are accepted one after the other in index order within one stretch of ``run_i`` high. The frame of block b is the samples 128 × (b − 1) to 128 × b + 127, and block b is *processed* when blocks b − 1 and b are collected and the first sample of b directly follows the last sample of b − 1. Any accepted sample whose index is not the previous accepted index plus 1 abandons the block being collected and the history before it. A sample whose index is a multiple of 128 starts a new block. The first block after ``run_i`` rises or after a gap is collected but not processed, and so is the block that follows an overflowed one. ``run_i`` low for one cycle abandons the block being collected. Blocks already collected are processed after ``run_i`` falls.

Sample buffer and overflow
~~~~~~~~~~~~~~~~~~~~~~~~~~

The samples are held in a ring of four block slots, and block c is written into slot c mod 4. Writing block c overwrites block c − 4, which the frames of blocks c − 4 and c − 3 read. A block waits in a queue of at most three processed blocks until its forward frames have been read out of the ring. When the first sample of block c is accepted while the oldest waiting block p satisfies c − p ≥ 3, block c is not written, ``overflow_o`` pulses for one cycle, and block c is neither collected nor processed. Block c + 1 then lacks its history, so an overflow costs the results of two blocks. Blocks wait only when the FFT engine or the output falls behind, so an overflow means that the consumer held ``out_ready_i`` low for several block durations or that the engine was blocked. An index that jumps ahead by three or more blocks within about 80 cycles of a block's completion also overflows, which the ingress never produces because a restart discards at least one block.

Arithmetic
----------

This section defines every output bit. Integers are two's complement, ``>>`` is an arithmetic right shift, and fl(v) = floor(v + 0.5).

Forward frames
~~~~~~~~~~~~~~

Block b − 1 has exponent e1 and block b exponent e2, with E_f = max(e1, e2). Every 10-bit mantissa M of the frame from a block with exponent e becomes, with d = E_f − e,

  t = (2 × M) >> d, M' = (t + 1) >> 1

which is M / 2^d rounded half up. The engine receives I and Q of M' × 64 as 16-bit values, with frame exponent E_f, for frame samples 0 to 255 (search-rate indices 128 × (b − 1) onward) in natural order. Without RX2 one forward frame is sent per block, and with RX2 one per antenna.

The engine returns the spectrum R_a[k] of antenna a with output exponent e_R(a). Its measure L_R(a) is the bit length of the OR, over the I and Q components c of all 256 bins, of c for c ≥ 0 and −1 − c for c < 0 (0 when all components are 0 or −1). The product shift is

  s_p(a) = max(0, L_R(a) − 4)

Stored spectra
~~~~~~~~~~~~~~

The PSS of N_ID2 = N is d_N(i), i = 0 to 126, from py3gpp ``nrPSS(N)``, placed on SSB subcarrier 56 + i with subcarrier 120 at DC. At the search rate its useful part is

  p_N[n] = Σ_{i=0}^{126} d_N(i) × exp(j2π (i − 64) n / 128), n = 0 to 127

and its 256-point spectrum after padding with 128 zeros is P_N[k] = Σ_{n=0}^{127} p_N[n] × exp(−j2πnk / 256). The table holds the conjugate spectrum scaled by 4:

  T_N[k].re = fl(4 × Re P_N[k]), T_N[k].im = fl(−4 × Im P_N[k])

as 12-bit signed components for k = 0 to 255. No search-halfband response is included. The largest component is 1,091 in magnitude, and \|T.re\| + \|T.im\| never exceeds 1,095, below the 2^11 on which the product shift relies. The even bins are exactly ±512, except bin 126, which is 0 because subcarrier 63 of the padded spectrum carries no PSS. ``scripts/gen_pss_spectra.py`` computes the table in double precision, stops if a scaled component lies within 10^−6 of a half-integer, and writes ``ff_pss_spectra_pkg``. The table is read as 8 banks, bank i holding the bins k ≡ i (mod 8) of all three N_ID2.

Product and inverse frames
~~~~~~~~~~~~~~~~~~~~~~~~~~

Hypothesis h (0 to 4) is the bin shift m = h − 2. The inverse frame for N_ID2 N, hypothesis h and antenna a carries, for k = 0 to 255,

  v = R_a[(k + m) mod 256] × T_N[k] (complex, exact, at most 28 bits per component)

  Y[k] = sat16((v + 2^(s_p − 1)) >> s_p) per component, or sat16(v) when s_p = 0

with frame exponent e_R(a) + s_p(a), which stays below 36. sat16 clamps to −32,768 and 32,767. The engine returns z[l], l = 0 to 255, with output exponent x. Lags 0 to 127 are used and lags 128 to 255 are discarded.

Within one block the frames are sent in this order, each 32 beats: the forward frame of each antenna, then for N = 0, 1, 2, for h = 0 to 4, for each antenna a, the inverse frame (N, h, a). With RX2 a block therefore takes 2 forward and 30 inverse frames, and without it 1 and 15. The frame tag is {a, N, h} in bits 5, 4 to 3 and 2 to 0, and 0 or {a, 5'b0} for a forward frame.

Power, combining and the hypothesis maximum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Powers are unsigned and carry an exponent X meaning units of 4^X. The rounded alignment of a power by d exponent steps is

  A(v, 0) = v, A(v, d) = ((v >> (2d − 1)) + 1) >> 1 for d ≥ 1

which is v / 4^d rounded half up, and is 0 for d ≥ 17.

1. Lag power of antenna a: p_a[l] = z.re² + z.im², exact, with exponent x_a of that frame.
2. Antenna combining: X_h = max over a of x_a, and C_h[l] = min(2^32 − 1, Σ_a A(p_a[l], X_h − x_a)). Without RX2, X_h = x_0 and C_h = p_0. The clamp cannot act, because the engine keeps every output magnitude below 23,300.
3. Hypothesis maximum, per N_ID2 and block: E_0 = X_0, B_0[l] = C_0[l] and H_0[l] = 0. For h = 1 to 4, E_h = max(E_(h−1), X_h), the old value o = A(B_(h−1)[l], E_h − E_(h−1)) and the new value c = A(C_h[l], E_h − X_h). If c > o then B_h[l] = c and H_h[l] = h, otherwise B_h[l] = o and H_h[l] = H_(h−1)[l]. A tie keeps the lower hypothesis.
4. Output: ``power`` = B_4[l], ``hyp`` = H_4[l] and ``exp`` = E_4.

Scale
~~~~~

With x[k] the search-rate samples in the ingress output scale (mantissa × 2^exp) and the correlation c_m[l] = Σ_{n=0}^{127} x[index + l + n] × exp(−jπ m (l + n) / 128) × conj(p_N[n]), the fixed gains are 2^6 at the forward input, 4 in the table and 256 in the inverse transform, so z × 2^x approximates 2^16 × c_m[l] and a lag power P × 4^E approximates 2^32 × \|c_m[l]\|² summed over the antennas. A noiseless PSS of unit subcarrier amplitude, aligned with lag l and with zero offset, gives \|c_0[l]\| = 127 × 128.

Microarchitecture
-----------------

The unit has four parts: the collector, which accepts samples, writes the sample ring and queues processed blocks; the issuer, which streams the frames into the engine; the spectrum buffer; and the result side, which writes forward results into the spectrum buffer and reduces inverse results into the lag buffers.

Collector
~~~~~~~~~

The collector registers every accepted sample and gathers 8 samples into one word of the sample ring. It keeps the exponent of the block being collected, the ``clip`` fields of its samples in a register of 128 fields of 3 bits and their clip loss, the sum of 128 − (128 >> c) (14 bits, at most 16,256). The fields enter the register from the top, so sample n of a complete block sits in field n, and the first sample of a block clears the rest of the register. When the block is complete the collector keeps the exponent, the fields and the loss for the next block as its history. A processed block enters the block queue with its number, the two exponents, the clip fields of both blocks of its frame and the loss of the history block. The issuer hands the index of lag 0, the fields and the loss to the result side when it starts the block.

Issuer
~~~~~~

The issuer takes the oldest queued block and sends its frames back to back, one beat per cycle. A forward beat reads one word of 8 samples per antenna from the sample ring, aligns and scales it. An inverse beat j reads bins 8j + i + m for lanes i = 0 to 7 from the spectrum buffer, rotates them into lane order, looks up T_N[8j + i] from the constant table, and forms the products (four 16 × 12 multipliers per lane), their sums, the rounding increment and the shift with saturation in four register stages. Beats enter an 8-entry FIFO ahead of ``fft_in_valid_o``, and the issuer reads a beat only when the FIFO has room for every beat already in its pipeline, so a stall of the engine never loses data. A frame is started only while fewer than 8 of the unit's frames are inside the engine, which a small queue of frame tags tracks and which also checks the order of the results. The first inverse frame of an antenna waits until that antenna's spectrum is complete. The next block's forward frames are sent only after the last inverse beat of the previous block has read the spectrum buffer, because the spectrum buffer holds one block.

Spectrum buffer
~~~~~~~~~~~~~~~

The spectrum buffer has 8 banks (``ff_ram_1r1w``, 32 bits wide and 32 words per antenna), and bin k of antenna a is word 32a + (k >> 3) of bank k mod 8. A forward result beat writes one word of each bank. For shift m, bank β is read at word j + 1 when m > 0 and β < m, at word j − 1 (modulo 32) when m < 0 and β ≥ 8 + m, and at word j otherwise, so every shift reads all 8 banks once per beat.

Result side
~~~~~~~~~~~

Result beats are accepted at one per cycle and, once accepted, pass through a pipeline that never stalls. The lag pipeline squares the 8 lanes (two 16 × 16 multipliers per lane), adds, aligns and combines. With RX2, the antenna 0 powers of the current hypothesis wait in an antenna buffer of 16 words of 8 powers (``ff_ram_1r1w``, 16 × 256 bits, mapped to register-file macros). The running maximum of each N_ID2 is kept in a best buffer of three regions, one per N_ID2, each 16 words of 8 lags of 35 bits (``ff_ram_1r1w``, 48 × 280 bits, mapped to register-file macros). Each pass over a region reads a word 4 cycles before it writes it back, and two passes over the same word are at least 32 cycles apart, so no bypass is needed.

When the last pass of a region has been written, the region is read out in free read cycles of the best buffer into a 4-entry output FIFO. A region that has not been read out blocks the next block's first write to it by holding ``fft_out_ready_o`` low, which stalls the engine. Nothing is dropped on the result side.

A finished region keeps the index of its block. The clip fields and the history loss are kept apart in the window-loss block (``ff_pss_window_loss``), which queues them in 2 entries as the blocks are handed over and copies them into one set per region when the region is finished. Every region needs its own set because the three regions of one block can wait beside regions of the next. The ``clip_loss`` sums are formed during readout. The window of lag l holds samples l to 127 of the first block of the frame and samples 0 to l − 1 of the second, so D(8g + i) = D(8g) − F(8g, i) + S(8g, i) for i = 0 to 8, where F and S sum the loss 128 − (128 >> c) of fields 8g to 8g + i − 1 of the first and the second block and D(0) is the history loss. A read of group g registers the 8 fields of each block at 8g to 8g + 7. In the next cycle the 8 lane sums and D(8g + 8) are formed from D(8g), with 14-bit arithmetic that wraps, and D(8g + 8) is kept for the next group. Every region starts again from the history loss.

Budget
------

At 240 kHz a block lasts 1,536 cycles. With RX2 the unit sends 32 frames of 32 beats per block, so it holds the engine input for 1,024 cycles, and the 30 inverse frames go back to back. The inverse frames wait for the spectrum of antenna 0, which leaves a gap of about 90 cycles after the forward frames that the demodulator can use.

.. list-table:: Measured at 240 kHz with the engine's output always ready
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - RX2
     - without RX2
   * - engine input beats per block
     - 1,024
     - 512
   * - first to last inverse beat of a block
     - 960 cycles
     - 480 cycles
   * - last sample of a block to its first forward beat
     - 11 cycles
     - 11 cycles
   * - gap between the forward and the first inverse frame
     - 93 cycles
     - 125 cycles
   * - last sample of a block to its last output beat
     - 1,262 cycles (1,266 with the demodulator port busy)
     - 782 cycles (786)

The last output beat of a block therefore leaves about 270 cycles before the next block is complete, and nothing waits between blocks.

The unit uses 48 multipliers (32 of 16 × 12 bits in the issuer and 16 of 16 × 16 bits in the lag pipeline). Every multiplier has registered inputs and outputs, and no register stage holds more than one carry-propagate addition or one variable shift.

.. list-table:: Storage
   :header-rows: 1
   :widths: 30 30 40

   * - Array
     - Shape
     - Realization
   * - sample ring
     - 64 × 320 (160 without RX2)
     - ``ff_ram_1r1w``, register-file macros
   * - spectrum buffer
     - 8 banks of 64 × 32 (32 × 32 without RX2)
     - ``ff_ram_1r1w``, register-file macros
   * - antenna buffer (RX2)
     - 16 × 256
     - ``ff_ram_1r1w``, register-file macros
   * - best buffer
     - 48 × 280
     - ``ff_ram_1r1w``, register-file macros
   * - PSS spectra
     - 3 × 256 × 24 bits
     - constant function in ``ff_pss_spectra_pkg``
   * - clip fields and history loss
     - 782 bits in each of 10 entries (3 block queue, 1 queue input, 1 issuer, 2 clip queue and 3 regions of the window-loss block), and 768 bits in the collector
     - flops

Idle and clock gating
---------------------

``idle_o`` is a flop that is high when ``run_i`` was low in the previous cycle, no block is queued or being sent, no frame is in the engine, the result pipeline is empty, no region waits to be read out and the output FIFO is empty. The sequencer keeps the clock enabled until then. An abort is handled by lowering ``run_i``: the unit finishes the blocks it has already collected and the consumer must take their results.

Assertions
----------

The RTL asserts that the engine results arrive in the order in which frames were sent, with the expected tag and direction; that ``fft_in_valid_o`` and ``out_valid_o`` hold their data until accepted; that no inverse frame exponent sent to the engine exceeds 54; that the sample block exponent is constant within a block; that the clip loss of the block being collected and of a queued history block equals the loss summed over its clip fields and never exceeds 16,256; that every ``clip_loss`` sum is at most 16,256 when it is formed, and that the sum past the last lag of a region equals the loss of the second block; that the spectrum buffer is not read before the antenna's spectrum is complete; that no region is written while it waits to be read out; and that the output FIFO, the block queue and the clip queue of the window-loss block never overflow.

Model interface
---------------

The bit-accurate model should offer:

.. code-block:: python

   pss_search(runs, num_ant, dropped=())

- ``runs``: a list of runs, each a list of ``(k, exp, mantissa, clip)`` in acceptance order for one stretch of ``run_i`` high, with ``mantissa`` an int array ``[num_ant, 2]`` of I and Q (the ``search`` list of the ingress model). ``clip`` may be left out and is then taken as 0.
- ``dropped``: block numbers lost to an overflow, which are then neither collected nor processed.

It returns the list of output beats in order, each a dict with ``index``, ``nid2``, ``group``, ``last``, ``clip_loss`` (8 ints), ``exp``, ``power`` (8 ints) and ``hyp`` (8 ints). The model also provides ``pss_spectra()``, the table T as an int array ``[3, 256, 2]``, and ``lag_to_ssb(index, lag)`` = (2 × (index + lag) − 27) mod 2^32. The forward and inverse transforms are those of the FFT engine model.

Verification
------------

The unit testbench (``dv/unit/pss``) connects the unit to the real FFT engine, whose second client port either stays idle or offers dummy frames back to back. ``pss_vectors.py`` builds SSBs with py3gpp through ``ffwave`` at the SSB rate, passes them through the ingress model without a decimation stage to obtain search-rate samples with block exponents and ``clip`` fields, and writes the expected output beats from the PSS search of the reference model (``ffmodel.pss``). The testbench presents one sample every 12 cycles (240 kHz) or every 96 cycles (30 kHz), compares every output beat bit for bit, the 8 ``clip_loss`` sums included, and checks from the RTL output that the strongest lag of the cell's N_ID2 lies within one lag of the known PSS start (by the relation of lag and SSB-rate index above), is a local maximum over four lags either side, and carries a hypothesis within a quarter subcarrier of the applied offset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content and extra checks
   * - budget
     - 10 blocks at 240 kHz, zero offset: 1,024 engine beats per block (512 without RX2), inverse frames exactly 960 cycles from first to last beat (480), last output beat less than 1,536 cycles after the block's last sample
   * - demodulator busy
     - the same with the second client offering frames at every frame boundary
   * - 30 kHz, ±0.25 subcarrier
     - noisy and noiseless, either of the two nearest hypotheses accepted, and the noiseless PSS clips samples of its block, which follows silence
   * - ±0.5 and ±1.25 subcarrier
     - 240 kHz, hypotheses 3, 1, 4 and 0
   * - noise only
     - bit-exact comparison only
   * - two cells
     - same N_ID2, 12 SSB-rate samples (6 lags) apart, the second 3 dB weaker, both peaks found at their levels, and the PSS clips samples of its block, which the exponent of the noise before it scales
   * - strong after quiet
     - a cell 30 dB above the noise, whose PSS clips tens of samples of its block, some to a depth of 3 or more, and so of two frames
   * - rising noise
     - noise whose level rises by 18 dB from block to block over a cycle of four, so that both blocks of a frame hold clipped samples
   * - deep clip
     - a noiseless cell 24 dB above the level of the other cases after silence, whose PSS clips samples up to depth 7
   * - random and slow consumer
     - ``out_ready_i`` high in 50% and in 12% of cycles, so the readout meets the power pipeline on the best buffer's read port
   * - run gaps and index jumps
     - ``run_i`` low for 4 cycles inside a block, a jump of two blocks at a block boundary and a gap of 10 samples inside a block
   * - overflow
     - ``out_ready_i`` low for 12,000 cycles, at least one ``overflow_o`` pulse, and exactly the blocks that the overflow rule drops are missing
   * - reset
     - reset in mid-traffic, no handshake offered during reset, idle in reset, the beats sent before it match the expectation, and the next case presents its first sample in the first cycle after reset
   * - index wraps
     - six blocks at 240 kHz starting just below the wrap of the 32-bit SSB-rate index, and six starting just below the wrap of the search-rate index, bit-exact across both

The noiseless, two-cell, strong, rising-noise and deep-clip cases must contain clipped samples, and the vector script stops when the model gives one of them no block whose ``clip_loss`` sums are above 0 and differ from lag to lag. It also stops when no sample of the strong case has a clip depth of 3 or more, or no sample of the deep-clip case a depth of 7. The vector log gives the largest clip depth of every case and the number of its beats with a nonzero sum. The testbench reports, for every case, the beats with a sum above 0 and those whose 8 sums are not all equal.

``make test-pss`` runs all cases with RX2 and ``make test-pss-rx1`` without it, both in Verilator with random initial state and assertions on (about 2 s of simulation each). ``make test-pss-icarus`` runs a short budget case, the two-cell case and a short search-index wrap in Icarus. All three pass in ``.ci/run`` on the current sources (Verification, Runs on the current sources). The vector log lists the model's own peak for every case beside the known timing and offset.

Eight one-line faults put into the RTL by hand were each caught: the tie rule of the maximum, the peak measure of the spectrum, the bank address of a shifted read, the product rounding increment, the stall of a region waiting for readout, the read-port priority of the power pipeline, the overflow distance and the history rule of the collector. The read-port priority and the history rule were caught only after the slow-consumer and index-jump cases had been added for them. Three faults in the ``clip_loss`` sums, each put into a copy of the sources, were caught by ``make test-pss-rx1``: every window taken one sample late, the clip fields of the two blocks swapped at readout, and the fields of a block stored in reverse order. The swapped fields also stop the simulation on the range assertion of the output sums, and ``make test-pss-icarus``, which runs without assertions, catches them by the comparison alone.

Verilator lint with ``-Wall`` and slang accept both builds of the unit, and Yosys (``read_slang``, ``proc``, ``check``) reports no problem and no latch. The unit is instantiated in ``ff_cell_search``, where the top-level search tests exercise it. ``make test-pss-spectra`` reads ``ff_pss_spectra_pkg`` as data and checks every entry against an FFT of py3gpp's ``nrPSS``, independently of the table generator.
