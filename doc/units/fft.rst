FFT engine
==========

``ff_fft`` computes 256-point forward and inverse DFTs for several clients on one pipeline. It takes one frame of 256 samples every 32 cycles, 8 samples per cycle in natural order, and returns the 256 bins in natural order with the frame's tag. The transform is a radix-2² decimation-in-frequency pipeline of four stages with 16-bit words and block floating point per frame. A frame is written into an input buffer, measured, raised to a common level if its samples are small, transformed, written into an output buffer and read out in natural order, so clients never reorder. Client 0 (the PSS search) has priority over client 1 (the SSB demodulator) at frame boundaries.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 22 46

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - clock, 368.64 MHz
   * - ``rst_ni``
     - in
     - logic
     - asynchronous active-low reset, released synchronously
   * - ``test_mode_i``
     - in
     - logic
     - opens every internal clock gate
   * - ``in_valid_i``
     - in
     - [NumClients-1:0]
     - one valid per client
   * - ``in_ready_o``
     - out
     - [NumClients-1:0]
     - at most one ready high, for the client that owns the current frame or wins the next one
   * - ``in_beat_i``
     - in
     - ``ff_fft_beat_t`` [NumClients-1:0]
     - one beat per client
   * - ``out_valid_o``
     - out
     - [NumClients-1:0]
     - one-hot to the client that sent the frame
   * - ``out_ready_i``
     - in
     - [NumClients-1:0]
     - one ready per client, may be low at any time
   * - ``out_beat_o``
     - out
     - ``ff_fft_beat_t``
     - shared by all clients
   * - ``idle_o``
     - out
     - logic
     - flop, high when no frame or part of one is inside the engine
   * - ``active_o``
     - out
     - logic
     - high in every cycle in which an internal clock-gate enable is high

``NumClients`` is 2 in the design and may be at most 8. A frame is 32 beats. Beat k carries samples (or bins) 8k to 8k + 7 in lanes 0 to 7, ``last`` marks beat 31, and ``tag``, ``inverse`` and ``exp`` are the same in every beat of a frame. The output beats of a frame carry the tag and ``inverse`` of the input frame, the output exponent and ``last`` on beat 31.

Arithmetic
----------

This section defines the output bit for bit. A model that follows it needs nothing from the RTL.

The forward transform is X[k] = Σ x[n] exp(−j2πnk/256) and the inverse is x[n] = Σ X[k] exp(+j2πnk/256), both sums over 0 to 255 and the inverse without the factor 1/256. A frame with 16-bit mantissas d and exponent e represents the values d × 2^e. The engine returns out exp = in exp + S − N, where N is the left shift it applied to the whole frame before the first rank and S the number of right shifts in the ranks, so the output mantissas times 2^(out exp) approximate the exact transform of the input values.

Words and rounding
~~~~~~~~~~~~~~~~~~

Input samples, output bins and every word between two ranks are 16-bit two's complement I and Q (``ff_iq16_t``). Sums inside a butterfly are formed exactly (18 bits are enough) and products and their sums exactly (32 bits are enough). Two operations narrow a word back to 16 bits, each applied to I and Q separately:

- R(v, s) shifts right by s (0, 1 or 2) with rounding half to even and saturates. With q = floor(v / 2^s) and r = v − q × 2^s, R(v, s) = sat(q + c), where c = 1 if r > 2^(s−1), or if r = 2^(s−1) and q is odd, and c = 0 otherwise. R(v, 0) = sat(v).
- sat(v) = min(32767, max(−32768, v)).

Inverse transform
~~~~~~~~~~~~~~~~~

When ``inverse`` is set, I and Q of every input sample are exchanged before the forward transform, and I and Q of every output bin are exchanged after it. The transform itself is the same for both directions. Because swap(z) = j × conj(z), the result is the inverse DFT above.

Block floating point
~~~~~~~~~~~~~~~~~~~~

The engine measures the whole input frame before it starts the transform. For every one of the 512 components c (I and Q of 256 samples, after the swap, which does not change the result) it forms c for c ≥ 0 and −1 − c for c < 0, a 15-bit value, and ORs all 512 of them into m. L is the index of the highest set bit of m (0 to 14), or −1 when m is zero. With e the input exponent, the frame's left shift N and shift count S are:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Frame
     - N
     - S
   * - L ≥ 10
     - 0
     - L − 5
   * - 0 ≤ L ≤ 9 and e + L ≥ 5
     - 10 − L
     - 5
   * - 0 ≤ L ≤ 9 and e + L < 5
     - e
     - 0
   * - L = −1 (all components 0)
     - 0
     - 0

Every component is multiplied by 2^N before rank 1. The product is exact and fits in 16 bits, because \|c\| ≤ 2^(L+1) and L + N ≤ 10. A frame with small samples is thus raised to L + N = 10, and S = max(0, L + N − 5) holds in every row. The third row applies when the exponent cannot absorb the whole raise. Such a frame is raised only until its output exponent is 0, which keeps every output exponent at or above 0. The output exponent is therefore in exp for a zero frame and min(63, max(0, in exp + L − 5)) otherwise. For L ≥ 5 this equals in exp + max(0, L − 5), and for L ≥ 10 the whole result is that of a frame without normalization.

The eight radix-2 ranks (numbered 1 to 8 in processing order) shift by s_r:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - S
     - Shift per rank
   * - 0 to 8
     - s_r = 1 for r > 8 − S, otherwise s_r = 0, so the last S ranks shift by one
   * - 9
     - s_1 = 2 and s_r = 1 for r = 2 to 8

The output exponent is min(63, in exp + S − N). Clients must keep it below 64, and an assertion reports a frame that saturates it.

Since every component of the raised frame is at most 2^(L+N+1) in magnitude, the complex magnitude of a sample entering rank 1 is at most √2 × 2^(L+N+1). A rank without shift at most doubles the largest magnitude and a rank with shift keeps it, so the rule bounds every intermediate and output magnitude by 2^14.5 (23,170) plus the accumulated rounding, which stays below 23,300. A full-scale input is therefore safe, and ``sat`` never changes a value. A model must still apply it. The half bit between 2^14.5 and 2^15 is the guard that absorbs the rotation of a full-scale component by the twiddles.

Twiddle table
~~~~~~~~~~~~~

The twiddles are 16-bit signed in Q2.14 (1.0 is 16,384):

- W[e].re = round(16384 × cos(2πe/256))
- W[e].im = round(−16384 × sin(2πe/256))

for e = 0 to 255. None of the scaled cosines and sines lies exactly halfway between two integers, so the rounding of ties never arises. W[0] is (16384, 0) and W[64] is (0, −16384). The table is generated by ``scripts/gen_fft_twiddles.py``.

A twiddle multiply T(a, w) gives

- re = sat(floor((a.re × w.re − a.im × w.im + 8192) / 16384))
- im = sat(floor((a.re × w.im + a.im × w.re + 8192) / 16384))

Multiplying by W[0] returns a unchanged. The butterflies round half to even because they drop only one or two bits, where rounding half up would leave a bias of a quarter LSB per rank. The twiddle product drops 14 bits, and its rounding half up is left as it is.

Decomposition
~~~~~~~~~~~~~

The transform runs in place on an array a[0..255] that starts as the (swapped, for an inverse) input in natural order. b_q(i) is bit q of index i. Stage t = 0, 1, 2, 3 works on bits p = 7 − 2t and p − 1 and has three steps:

1. Rank 2t + 1 (BF2I). For every i with b_p(i) = 0, with u = a[i] and v = a[i + 2^p]: a[i] = R(u + v, s) and a[i + 2^p] = R(u − v, s), where s is this rank's shift.
2. Rank 2t + 2 (BF2II). For every i with b_(p−1)(i) = 0, with u = a[i] and v = a[i + 2^(p−1)]: if b_p(i) = 1, v is first replaced by −j × v = (v.im, −v.re), exactly and inside the wide sum. Then a[i] = R(u + v, s) and a[i + 2^(p−1)] = R(u − v, s).
3. Twiddle, in stages 0, 1 and 2 only. Every a[i] becomes T(a[i], W[e]) with e = (i mod 2^(p−1)) × (b_p(i) + 2 × b_(p−1)(i)) × 4^t mod 256.

After stage 3, a[i] holds bin rev(i), where rev reverses the 8 bits of the index. The engine reorders the bins, so the client receives bin k in beat k / 8, lane k mod 8.

The order of operations is part of the definition: each rank reads the results of the previous step, and the shifts and roundings apply where the steps above place them.

Accuracy
~~~~~~~~

Every rounding error is at most 0.5 in I and in Q, and a twiddle differs from exp(−j2πe/256) by at most 0.5 / 16384 in each component. An error grows by at most a factor of 2 in a later rank without shift and not at all in a rank with shift. With G_r the product over the ranks after rank r of 2 (no shift) or 1 (shift), every output bin lies within

  B = Σ over shifting ranks r of 0.71 × G_r + Σ over r = 2, 4, 6 of (0.71 + 1.01) × G_r

of the exact transform scaled by 2^(N−S), where 0.71 is √2 / 2 and 1.01 is 23,300 times the twiddle error. B is 10.8 for S = 9, 10.4 for S = 5 and 143.9 for S = 0. The testbench checks every bin of every frame against ``numpy.fft`` with this bound.

Over 100 frames of uniform random samples at input exponent 0, the model reaches a signal-to-error ratio of 61.9 dB with full-scale samples (S = 9), 62.1 dB with 10-bit samples and 58.3 dB with samples within ±40 (both raised, S = 5), as measured by ``make test-model-fft``. A frame in the third row is raised only partly, so samples within ±8 at input exponent 0 stay at S = 0 and give 30.4 dB. The demodulator's frames (8 × y) and the PSS search's forward frames (64 × M') carry at least 3 and 6 low zero bits, so at exponent 0 their own rounding is far coarser than the engine's.

Pipeline
--------

The pipeline has four stages, each a BF2I rank, a BF2II rank and, in stages 0 to 2, a twiddle multiplier. Every rank and every multiplier step is one register stage, and data enter and leave as 8 lanes per cycle. A butterfly pairs two lanes of the same beat, so before a rank the index bit it works on must sit in a lane bit. The input buffer delivers the frame with index bits b7, b6 and b5 in lane bits 2, 1 and 0 and bits b4 to b0 in beat bits 0 to 4. Five commutators then each exchange one beat bit with one lane bit. A commutator for beat bit j delays the upper lanes of each pair by 2^j cycles, swaps the two halves in the beats where bit j is set and delays the new lower lanes by 2^j, so its latency is 2^j cycles and it holds 8 × 2^j samples.

.. list-table::
   :header-rows: 1
   :widths: 10 28 34 28

   * - Stage
     - Ranks (index bit, lane bit)
     - Commutator ahead of the rank
     - Twiddle index e
   * - 0
     - 1 (b7, 2), 2 (b6, 1)
     - none
     - n × (l2 + 2 l1), n = b5..b0
   * - 1
     - 3 (b5, 0), 4 (b4, 2)
     - rank 4: beat bit 0 with lane bit 2, 1 cycle
     - 4 × n × (l0 + 2 l2), n = b3..b0
   * - 2
     - 5 (b3, 1), 6 (b2, 0)
     - rank 5: beat bit 1 with lane bit 1, 2 cycles. Rank 6: beat bit 2 with lane bit 0, 4 cycles
     - 16 × n × (l1 + 2 l0), n = b1..b0
   * - 3
     - 7 (b1, 2), 8 (b0, 1)
     - rank 7: beat bit 3 with lane bit 2, 8 cycles. Rank 8: beat bit 4 with lane bit 1, 16 cycles
     - none

In the twiddle column, l2 to l0 are the lane bits, which hold the bins produced by the two ranks of the stage. The BF2II rank applies −j to the pairs whose lane bit of the preceding BF2I result is set, so the rotation depends on the lane only. The lanes with a factor of 0 (two per multiplier) carry no multiplier and are delayed to match. A multiplier looks up the twiddle and registers it with the data, forms the four 16 × 16 products in the next stage and adds, rounds and saturates in the third, so no register stage holds more than one multiply or one 32-bit add. A butterfly stage holds one 18-bit add, the rounding increment and the saturation. The twiddle table is a 256-entry constant function (``ff_fft_twiddle_pkg``).

After rank 8 the lanes hold bins with bits k6, k7 and k5 in lane bits 2, 1 and 0, and bits k4 to k0 in beat bits 4 to 0. Every beat carries its frame-relative beat number, the frame's shift count and ``inverse`` along the pipeline. The commutators take their swap timing and the multipliers their twiddle index from the beat number. A valid bit per register stage runs on the free clock beside the data.

Buffers
-------

The input and output buffers each hold two frames in 8 banks of 64 words of 32 bits through ``ff_ram_1r1w`` (2,048 bits per bank, one ``fakeregfile_64x64`` each). Banks are skewed so that 8 samples of one beat always fall into 8 different banks on both sides:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Buffer
     - Bank
     - Word
   * - input, sample n
     - n[7:5] xor n[2:0]
     - slot, n[7:3]
   * - output, bin k
     - k[7:5] xor k[2:0]
     - slot, k[7:3]

The input buffer is written in natural order and read in transform order, the output buffer written in transform order and read in natural order. An XOR rotation by the beat number moves data between lanes and banks on each side. The read data of a bank must be held while ``re_i`` is low, which the RAM wrapper provides.

While a frame is written, the input side ORs the ones-complement magnitudes of its components (see the rule above). At the last beat the shift count and the left shift, both taken from the OR and the exponent, are stored with the slot together with the tag, exponent, ``inverse`` and client. The input read register applies the swap and the left shift to every lane, so the normalization adds no cycle to the latency. The read side starts a full slot on the next cycle and, at its first beat, sends the frame's output exponent, tag, ``inverse`` and client to a four-entry queue that the output side reads when the frame's first bin arrives. A slot accepts the next frame from the cycle in which its last beat is read, because accepted beats are written one cycle later. The output side reads a full slot in natural order into a three-entry queue, which drives ``out_valid_o`` and ``out_beat_o`` from flops.

Flow control
------------

A frame is granted at a frame boundary to the lowest-numbered client with ``in_valid_i`` high and then owns the input until its beat 31 is accepted. The grant is combinational, so a client whose valid rises in the boundary cycle wins it, and back-to-back frames from client 0 keep client 1 waiting. ``in_ready_o`` is low while the slot the frame would use is still held and during the first cycle after reset.

The pipeline between the buffers has no enables of its own. One signal (``move``) opens all its clock gates and advances all its valid bits, and it is low only when a frame's first bin reaches the output buffer while its slot is still held. The whole pipeline then stops and keeps its contents until the client has drained the slot. Only frame starts can stall, because an allocated slot takes the rest of its frame. A stalled output therefore backs up into the input buffer and then to ``in_ready_o``, and no data are lost. Results leave in the order in which frames were granted, so a client that holds ``out_ready_i`` low also delays the results of the other client queued behind it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - sustained rate, frames back to back
     - one frame per 32 cycles in and out
   * - first input beat to first output beat, empty engine, client ready
     - 117 cycles
   * - input buffer read to output buffer write
     - 50 cycles
   * - buffering
     - 2 input frames, 2 output frames, 3 output beats

Clock gating
------------

Every register outside the valid bits and the control state runs on one of 14 clocks from ``ff_clock_gate``. A gate is enabled only in the cycles in which valid data enter or sit in its registers, and for the pipeline gates only when ``move`` is high, so an idle or stalled engine draws no clock in its datapath. All eight lanes of a stage carry data in the same cycles, so the lanes of a stage share its gate. The commutators, whose delay lines hold a frame longer than the butterflies, have gates of their own, and lanes that a commutator does not delay have no registers there.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Gate
     - Enabled while
   * - input register
     - a beat is accepted
   * - input buffer
     - a beat is written or a read is issued
   * - input read register
     - ``move`` and a frame is read or its last read is returning
   * - stage core (one per stage)
     - ``move`` and a valid beat enters a rank or multiplier register
   * - commutator (five)
     - ``move`` and a valid beat enters or sits in its delay lines
   * - output buffer
     - a beat is written or a read is issued
   * - output queue
     - read data return

``active_o`` is the OR of the 14 enables. ``idle_o`` is a flop that goes high one cycle after the engine holds nothing and no beat is accepted, and low in the cycle after a beat is accepted.

Assertions
----------

The RTL asserts that no butterfly or multiplier saturates on a valid beat, that the frame shift count is at most 9, that the left shift loses no bit and leaves the output exponent at or above 0, that beats arrive at every commutator and leave every stage as whole frames in order, that input valid and beat are held until accepted, that ``last`` is on beat 31 and the frame fields are constant, that a buffer slot is never written while full or read while written, that the queues neither overflow nor underflow, that ``out_valid_o`` is one-hot, that a stalled output holds its beat, that the output exponent does not saturate, and that an idle engine has no output valid. The properties are implications, which Verilator checks. Icarus checks no concurrent assertion and cannot parse an implication, so its builds leave them out (``__ICARUS__``).

Verification
------------

The unit testbench (``dv/unit/fft``) drives both client ports from frames that ``fft_vectors.py`` builds and checks every output beat bit for bit against the FFT engine of the reference model (``ffmodel.fft``). The script also checks the model against ``numpy.fft`` with the bound B and checks the round trips. The frames are random full-scale, 10-bit and small samples, random samples at levels from 2^5 to 2^15, full-scale impulses, full-scale DC of both signs, Nyquist patterns, tones, zero frames, forward frames followed by the inverse of their own result, and a frame whose output exponent is 63. Together they use the shift counts 0 and 5 to 9 and left shifts from 0 to 9 except 7. They run in six phases:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Phase
     - Content and checks
   * - throughput
     - client 0 back to back with the output always ready, frame starts exactly 32 cycles apart, latency 117 cycles
   * - priority
     - both clients back to back, no client 1 frame granted while client 0 is valid, no frame interrupted
   * - random
     - both clients with random input gaps, output ready 70% of cycles
   * - backpressure
     - both clients, output ready 20% of cycles
   * - reset
     - reset in mid-traffic, no ready or valid during reset, idle after it
   * - after reset
     - a frame offered from the last reset cycle on is accepted and transformed

Throughout, ``active_o`` must be low whenever ``idle_o`` is high and no client is valid. The test runs in Verilator with random initial state (``make test-fft``) and in Icarus (``make test-fft-icarus``). Faults put by hand into a twiddle entry, the rounding, the shift rule, the arbitration order, the stall, a commutator gate enable, the left shift and the exponent-limited row of the normalization were each caught by the test. Verilator lint with ``-Wall``, slang and Yosys (``read_slang``, ``proc``, ``check``) accept the unit, and Yosys finds no latch other than the 14 clock-gate latches. The synthesis and timing of the engine on its own (``make synth-fft``) are given in Physical design, Units and Small arrays.
