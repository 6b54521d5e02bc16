SSB demodulator
===============

``ff_demod`` turns one candidate at a time into resource elements. It reads the four SSB symbols of the candidate from the capture ring on client port 1, derotates them by the CFO of fine sync with a phase ramp that is continuous over the SSB, and sends each symbol of each antenna through the FFT engine on its client port 1. From the spectra it takes the 240 subcarriers of the SSB, removes the linear phase of the FFT window advance and the per-symbol carrier phase, and writes symbols 1 to 3 and the PSS channel estimate into one of the three RE buffers with one common exponent. It also forms the frequency-domain PSS metric and the time-domain energy of the SSB for RSSI, releases the ring window after its last read, and hands ``ff_demod_res_t`` to the SSS detector.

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
     - ``symbol_phase_step`` (SYMBOL_PHASE)
   * - ``thr_i``
     - in
     - ``ff_thresholds_t``
     - ``fft_advance``
   * - ``sync_valid_i``, ``sync_ready_o``, ``sync_i``
     - in, out, in
     - ``sync_res_t`` (``ff_sync_res_t``)
     - result of fine sync
   * - ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_req_o``
     - out, in, out
     - ``rd_req_t`` (``ff_ring_rd_req_t``)
     - ring read requests, client port 1
   * - ``rd_valid_i``, ``rd_ready_o``, ``rd_beat_i``
     - in, out, in
     - ``rd_beat_t`` (``ff_ring_rd_beat_t``)
     - ring read beats
   * - ``fft_in_valid_o``, ``fft_in_ready_i``, ``fft_in_beat_o``
     - out, in, out
     - ``fft_beat_t`` (``ff_fft_beat_t``)
     - frames to the FFT engine, client port 1
   * - ``fft_out_valid_i``, ``fft_out_ready_o``, ``fft_out_beat_i``
     - in, out, in
     - ``fft_beat_t``
     - spectra from the FFT engine
   * - ``release_valid_o``, ``release_slot_o``
     - out
     - ``ff_slot_t``
     - one-cycle window release after the last ring read
   * - ``rebuf_wr_valid_o``, ``rebuf_wr_o``
     - out
     - ``rebuf_req_t`` (``ff_rebuf_req_t``)
     - RE buffer writes
   * - ``res_valid_o``, ``res_ready_i``, ``res_o``
     - out, in, out
     - ``demod_res_t`` (``ff_demod_res_t``)
     - result to the SSS detector, RE buffer written
   * - ``rebuf_free_i``
     - in
     - 3 bits
     - one-cycle pulse per buffer from the SSS and DMRS detectors
   * - ``kill_i``
     - in
     - ``ff_slot_mask_t``
     - kill pulse, one bit per slot
   * - ``idle_o``
     - out
     - flop
     - no candidate, no frame in the FFT engine, no pending output

Arithmetic
----------

t_f is the fine timing and F the CFO of ``ff_sync_res_t``, A = min(FINE_SYNC advance, 18) the window advance (the window holds only the normal cyclic prefix before the PSS), Φ the job's SYMBOL_PHASE, and u, C, S and the rotator as defined in the fine sync section.

FFT windows
~~~~~~~~~~~

The FFT window of symbol l (0 to 3) starts at s_l = t_f + 274 l − A and holds 256 samples.

Exponent alignment
~~~~~~~~~~~~~~~~~~

E_c is the largest block exponent over the blocks that s_0 to s_3 + 255 touch, found by one-word probe reads as in fine sync. Every sample is aligned to E_c, giving u_a(n).

Derotation
~~~~~~~~~~

y_a(n) is u_a(n) derotated with ψ(n) = (F × (n − t_f)) mod 2^20, so the correction phase is zero at the PSS useful-part start and continuous over the SSB.

Frames
~~~~~~

Frame (l, a) carries the mantissas D(n) = 8 × y_a(s_l + n), n = 0 to 255, with exponent E_c, ``inverse`` clear and tag {g, l, a}, where g is a 3-bit candidate count that advances with every accepted candidate. D × 2^E_c is 16 times the ingress-scale value (the rotator doubles it and the shift adds 8). The frames go out in the order (0,0), (0,1), (1,0), ... (3,1), or (0,0) to (3,0) without RX2.

Common exponent
~~~~~~~~~~~~~~~

In a first read of the four symbols, before any frame is sent, the demodulator measures each frame D as the FFT engine does (its level L, the highest set bit over the ones-complement magnitudes of all components, FFT engine section), takes S_{l,a} = max(0, L − 5), and sets

  re_exp = E_c + max S_{l,a}.

The engine's output exponent of a frame never exceeds E_c + S_{l,a}. It is lower for a frame that the engine normalizes up, and the extra precision is then shifted off with σ below.

Resource elements
~~~~~~~~~~~~~~~~~

A bin b of frame (l, a) arrives with the engine's output exponent e_o of that frame and mantissa X. Its signed frequency is f = b for b < 128 and f = b − 256 otherwise, and it carries SSB subcarrier k = f + 120 when 0 ≤ f + 120 < 240 (bins 120 to 135 carry none). The phase correction in turns × 2^16 is

  φ = (256 × f × A + l × Φ) mod 2^16,

which removes the window advance and applies the carrier phase of symbol l (Carrier phase, interface specification). With i = ((φ + 32) >> 6) mod 1,024, w = C(i) + jS(i), the exact product v = X × w and σ = re_exp − e_o, the resource element is

  R = sat16((v + 2^(10 + σ)) >> (11 + σ)),

I and Q separately, where sat16 limits to −32,768 to 32,767. R × 2^re_exp approximates 16 × (2,047/2,048) times the DFT of the derotated ingress-scale samples of the window.

RE buffer contents
~~~~~~~~~~~~~~~~~~

For l from 1 to 3, R(k) goes to word 128a + 32(l − 1) + k/8, element k mod 8. The PSS channel estimate is H_a(j) = d(j) × R(56 + j) for j = 0 to 126 in symbol 0, with d(j) the PSS of ``nid2`` (``ff_demod_tables_pkg``, generated by ``scripts/gen_sync_tables.py``). H_a(j) goes to word 128a + 96 + j/8, element j mod 8, and element 7 of word 111 (and of word 239) is zero. Words 30, 31, 62, 63, 94, 95 and 112 to 127 of each antenna are not written.

PSS metric
~~~~~~~~~~

With S_a = Σ_j H_a(j) and E_a = Σ_j \|H_a(j)\|², both exact,

  N = Σ_a \|S_a\|², D = Σ_a E_a, β = max(0, bitlen(D) − 24), N' = N >> β, D' = D >> β,

and ``pss_metric`` is 0 when D' is zero and min(127, floor((2N' + D') / (2D'))) otherwise. bitlen(v) is the number of bits of the unsigned value v (0 for v = 0). By the Cauchy-Schwarz inequality N ≤ 127 D, so the metric runs from about 1 for noise to 127. For an aligned noiseless PSS every H_a(j) is the same channel value up to rounding, N/D is within 10^-3 of 127 and the metric is exactly 127. The unit test checks that invariant on its own.

RSSI energy
~~~~~~~~~~~

``rssi_energy`` = Σ_a Σ_l Σ_{n=s_l..s_l+255} \|u_a(n)\|², exact in 32 bits, and ``rssi_exp`` = E_c, so the energy is ``rssi_energy`` × 2^(2 E_c) in squared ingress units, summed over the antennas and over 1,024 samples per antenna.

Result
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field of ``ff_demod_res_t``
     - Value
   * - ``sync``
     - the fine sync result as received
   * - ``rebuf``
     - the buffer written
   * - ``re_exp``
     - re_exp
   * - ``pss_metric``
     - the PSS metric
   * - ``rssi_energy``, ``rssi_exp``
     - the RSSI energy and E_c

Operation
---------

A candidate is accepted when the unit is idle and the next buffer in rotation (0, 1, 2, 0, ...) is free. The unit then reads the ring in three phases: the exponent probes, a first read of the four symbols that yields S_{l,a}, and one read per frame. Symbol l is read from the word holding s_l, 33 words (32 when s_l is a multiple of 8), and a realigner turns the words into 32 beats of 8 samples from s_l. The first read takes one request per symbol. Frame reads are requested in pieces of at most 8 words, each only when the 16-beat FIFO in front of the FFT port has room for all the words requested and not yet delivered, so the ring is never stalled (``rd_ready_o`` is always high). The RSSI energy is accumulated from the realigned frame reads. The window is released in the cycle after the last beat of the last frame read has been taken. Spectra are consumed at one beat per cycle (``fft_out_ready_o`` is always high), and every output beat of bins that carry subcarriers becomes one RE buffer write. The result is offered when the last spectrum has been written and the metric divider has finished.

.. list-table:: Cycles per candidate in ``make test-demod`` and ``make test-demod-rx1`` (ring latency 3 cycles, 0 or 20% beat gaps, FFT engine without PSS search traffic)
   :header-rows: 1
   :widths: 30 70

   * - Build
     - Cycles from acceptance to result
   * - RX2
     - 635 to 726
   * - without RX2
     - 458 to 525

At 240 kHz the PSS search holds the engine for 1,024 of every 1,536 cycles, which can stretch the eight frames of a candidate by up to about 500 cycles. In ``top_search_abort`` at 240 kHz the demodulator waits while the PSS search holds the engine (Verification, Failures in the first runs), but the stretch has not been measured.

RE buffer ownership
~~~~~~~~~~~~~~~~~~~

The demodulator keeps a busy flag and the slot of each buffer. A buffer becomes busy when a candidate is accepted into it and free on its bit of ``rebuf_free_i`` or when a kill names its slot. An assertion checks that a free pulse names a busy buffer.

Kill
~~~~

A kill of the held slot frees the buffer and stops the unit. Ring requests stop at once and beats still arriving are discarded. A frame that has been partly sent to the FFT engine is completed with zero samples and the same tag, because the engine's framing needs 32 beats with constant frame fields, and every spectrum whose tag carries an older candidate count is consumed and discarded. No write, release or result follows for the killed candidate. The unit accepts the next candidate 16 cycles after the kill, once its pipeline has drained and the padding has finished.

Structure
~~~~~~~~~

``ff_demod`` holds the RE buffer ownership, the window geometry, the control state machine, the count of spectra and the result. The datapath is split into the submodules below, in the order in which a sample passes through them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``ff_demod_read``
     - exponent probes (``ff_exponent_probe``), first and frame read requests, the credits of the frame FIFO and the count of returned beats
   * - ``ff_demod_align``
     - exponent alignment (``ff_exponent_align``), realignment to 32 beats from s_l, and the RSSI energy
   * - ``ff_fine_sync_rotator``
     - derotation by the CFO, the same module as in fine sync
   * - ``ff_demod_feed``
     - shift counts S_{l,a} from the first read, the frame FIFO, and the FFT input with its zero padding after a kill
   * - ``ff_demod_extract``
     - phase correction, PSS sign removal, RE buffer writes and the PSS sums
   * - ``ff_demod_metric``
     - PSS metric

The rotator and ``ff_demod_extract`` take C(k) and S(k) from the phasor function of ``ff_phasor_pkg``, which reads the quarter-wave table of ``ff_fine_sync_tables_pkg``.

RE buffer
---------

``ff_rebuf`` holds the three buffers as ``ff_ram_1p`` instances of 256 words by 256 bits. It has one write port from the demodulator and two read ports, one for the SSS detector and one for the DMRS detector. Each port addresses a buffer and a word with ``ff_rebuf_req_t``. A request goes to its RAM in the cycle it is presented and the RAM output is registered, so read data appear in the second cycle after the request and are valid in that cycle only. Reads can be issued back to back. The port's ``write`` bit must be set on the write port and clear on the read ports. No two ports may address one buffer in the same cycle, which an assertion checks, so a buffer is driven by exactly one port at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - clock
     - clock of the demodulator's gate
   * - ``wr_valid_i``, ``wr_i``
     - in
     - ``rebuf_req_t``
     - write of one word
   * - ``sss_valid_i``, ``sss_req_i``
     - in
     - ``rebuf_req_t``
     - read request of the SSS detector
   * - ``sss_rdata_o``
     - out
     - ``ff_iq16_t [7:0]``
     - its read data, two cycles later
   * - ``dmrs_valid_i``, ``dmrs_req_i``
     - in
     - ``rebuf_req_t``
     - read request of the DMRS detector
   * - ``dmrs_rdata_o``
     - out
     - ``ff_iq16_t [7:0]``
     - its read data, two cycles later

The module holds no control state (only the buffer index of each read port and the read data), so it has no reset.

Model interface
---------------

The bit-accurate model should offer

``demod(x_re, x_im, exp, first, sync, advance, symbol_phase, antennas) -> dict``

- ``x_re``, ``x_im``, ``exp``, ``first``: as for ``fine_sync``,
- ``sync``: ints ``fine_timing``, ``cfo``, ``nid2``,
- ``advance``: the FINE_SYNC field before the limit to 18, ``symbol_phase``: SYMBOL_PHASE,

and return the int arrays ``frames_re``, ``frames_im`` [frame][256] of the FFT input mantissas in send order, ``shifts`` [frame], the int ``e_c``, ``re_exp``, ``pss_metric``, ``rssi_energy``, ``rssi_exp``, and ``rebuf_re``, ``rebuf_im`` [antennas × 128][8] with the written words (unwritten words as zero) plus the bool array ``written`` [antennas × 128]. It uses the FFT engine model for the spectra. A second function ``pss_metric(h_re, h_im) -> int`` taking int arrays [antennas][127] serves the invariant test.
