Microarchitecture specification
===============================

The block is a chain of units on one clock. The stream interface and the timebase take every input beat. The ingress shifts the SSB to DC, decimates it to the SSB rate and scales it to 10 bits, and the capture ring keeps the last 4,096 SSB-rate samples per antenna. In search jobs the ingress also feeds the PSS search at half the SSB rate, and the candidate manager turns its peaks into candidate requests. The sequencer opens a window in the ring for each candidate, from the tracking schedule or from a request, and issues the candidate when the window has been written. Fine sync, the SSB demodulator, the SSS detector and the DMRS detector then process it in issue order, one candidate at a time each, and the result DMA writes its soft bits and cell record. The FFT engine is shared by the demodulator and the PSS search. The register file, the AXI4 manager and the sequencer control the whole.

.. code-block:: text

                       +-----------+     +--------------+     +-----------+
   s_axis --> stream --> ingress   +---->+ capture ring +---->+ fine sync |
              timebase | NCO, HB,  |     | 2 x 4,096    |     +-----+-----+
                       | BFP       |     +------+-------+           |
                       +-----+-----+            |             +-----v------+   +-----+
                             |                  +------------>+ demodulator+<->+ FFT |
                             v                                +-----+------+   +--^--+
                        PSS search ---> candidate manager           |  RE buffer   |
                                               |              +-----v------+      |
   apb --> registers <--> sequencer <----------+              | SSS        |      |
                  |          |  windows, issue, kill, gates   +-----+------+      |
                  v          v                                +-----v------+      |
   m_axi <--> AXI4 manager <-- result DMA <------------------ + DMRS       |  PSS search
                                                              +------------+

The PSS search uses client port 0 of the FFT engine, which has priority over the demodulator's port 1 at frame boundaries.

Conventions
-----------

Time
~~~~

The timebase counts input samples (see the interface specification). With D halfband stages between the input rate and the SSB rate, SSB-rate sample n is aligned with input sample n × 2^D, so every unit derives ring addresses, block numbers and search block numbers from the same index. SSB-rate indices are 32 bits wide and wrap. Every comparison of two indices uses the sign of their 32-bit difference, which is valid while the indices are less than 2^31 apart. The ingress output for SSB-rate sample n represents the input signal at input sample n × 2^D − G(D), where G(D) is the ingress group delay given in the ingress section. A record's TIMING is the fine timing converted back to input samples with that correction.

A block is 256 SSB-rate samples (one useful symbol) and starts at an index that is a multiple of 256. A ring word is 8 consecutive samples starting at a multiple of 8.

Carrier frequency offset
~~~~~~~~~~~~~~~~~~~~~~~~

CFO values (``ff_cfo_t``) are signed 20-bit numbers in units of 2^-12 subcarrier. A positive CFO means that the received SSB lies above DC after the ingress frequency shift. Correcting it multiplies SSB-rate sample n by exp(−j2π × CFO × 2^-12 × (n − n0) / 256), where n0 is the fine timing of the candidate, so the correction phase is zero at the PSS useful-part start.

Phase
~~~~~

Phases (``ff_phase_t``) are unsigned fractions of a turn, 16 bits unless a section says otherwise.

Block exponents
~~~~~~~~~~~~~~~

A ring sample is a 10-bit mantissa with the 4-bit exponent of its block. Its value is mantissa × 2^exp in the ingress output scale. An FFT frame or a set of resource elements is a 16-bit mantissa with a 6-bit exponent in the same scale plus the fixed gains given in each unit's section. A reader that combines samples of blocks with different exponents shifts every sample right to the largest exponent among them, rounding half up.

Units and their interfaces
--------------------------

Each handshake is valid and ready, with the usual rule that a transfer happens in a cycle in which both are high, and that valid and data are held until then. The structs are defined in ``ff_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 18 18 22 42

   * - From
     - To
     - Signal and type
     - Protocol
   * - stream interface
     - ingress
     - beat and its input index
     - valid only, one beat at most every cycle
   * - ingress
     - capture ring
     - ``ff_ssb_sample_t``
     - valid only, at most one per 6 cycles
   * - ingress
     - PSS search
     - ``ff_search_sample_t``
     - valid only, at most one per 12 cycles
   * - sequencer
     - capture ring
     - window open ``ff_win_open_t``, window close slot
     - valid only, answered by open OK or open stale in the next cycle
   * - capture ring
     - sequencer
     - complete mask, drop mask, write index
     - one-cycle pulses per slot, write index as a level
   * - fine sync, demodulator
     - capture ring
     - ``ff_ring_rd_req_t`` and ``ff_ring_rd_beat_t``
     - valid and ready, two client ports, fine sync first in arbitration
   * - sequencer
     - fine sync
     - ``ff_cand_t``
     - valid and ready
   * - fine sync
     - demodulator
     - ``ff_sync_res_t``
     - valid and ready
   * - demodulator
     - FFT engine
     - ``ff_fft_beat_t``
     - valid and ready on client port 1, results returned with the frame tag
   * - demodulator
     - capture ring
     - window release slot
     - valid only, after the last read of the window
   * - demodulator
     - SSS detector
     - ``ff_demod_res_t``
     - valid and ready, RE buffer already written
   * - SSS detector
     - DMRS detector
     - ``ff_sss_res_t``
     - valid and ready
   * - DMRS detector
     - measurement engine
     - ``ff_dmrs_res_t``
     - valid and ready
   * - measurement engine
     - result DMA
     - ``ff_meas_res_t``
     - valid and ready
   * - DMRS detector
     - result DMA
     - ``ff_soft_beat_t``
     - valid and ready, 54 beats per candidate, taken only after the candidate's measurement result
   * - fine sync, SSS, DMRS, result DMA
     - sequencer
     - ``ff_end_t``
     - valid only, one end per candidate
   * - sequencer
     - every candidate unit and the ring
     - kill mask
     - one-cycle pulse, one bit per slot
   * - sequencer
     - measurement engine
     - duplicate wait mask
     - level, one bit per slot, set while the slot's duplicate decision is pending, search jobs only
   * - sequencer
     - result DMA
     - completion record and descriptor fetch
     - valid and ready
   * - register file
     - every unit
     - ``ff_thresholds_t``, ring and control registers
     - levels
   * - sequencer
     - every unit
     - ``ff_job_par_t``
     - levels, stable while a job is active, except ``nco_step`` and ``symbol_phase_step``, which change between raster points while the ingress is stopped
   * - PSS search
     - candidate manager
     - ``ff_pss_out_t``
     - valid and ready, 48 beats per block
   * - candidate manager
     - sequencer
     - ``ff_dispatch_t``
     - valid and ready, taken only while the manager is clocked
   * - sequencer
     - candidate manager
     - ``ff_outcome_t``; start, clear and run
     - valid only, one outcome per dispatch taken; pulses and a level
   * - SSS detector
     - sequencer
     - ``ff_sss_res_t``
     - snooped transfer to the DMRS detector, search jobs only

Kill
~~~~

The sequencer kills a candidate when its job is aborted, when the ring drops its window, or when a bus error ends the job. The kill mask is a one-cycle pulse. A unit that holds a killed candidate, in its pipeline, in an output register or in a pending handshake, discards it within one cycle and emits no end, no result and no further request for it. The capture ring cancels the outstanding reads of a killed slot. The result DMA completes the writes it has already offered to the AXI4 manager, but the killed record never becomes visible. The sequencer itself counts the candidate as dropped or aborted. A unit must accept a kill for a slot it does not hold and ignore it.

RE buffer
~~~~~~~~~

The RE buffer has three buffers, each a 256-word by 256-bit one-port RAM. A word holds 8 resource elements as ``ff_iq16_t``, element i of the word in bits 32i+31 to 32i. The demodulator takes the buffers in rotation and writes one candidate into one buffer. The SSS detector and then the DMRS detector read it. A buffer is free again when the DMRS detector has finished with it, when the SSS detector ends the candidate as an identity failure, or when the candidate is killed. The demodulator keeps the busy flags and the slot of each buffer. At most one unit accesses a buffer at a time, which an assertion checks. Read data is returned two cycles after the request.

.. list-table:: RE buffer layout, per antenna a at word offset 128 × a
   :header-rows: 1
   :widths: 30 20 50

   * - Content
     - Words
     - Order
   * - SSB symbol 1, 240 subcarriers
     - 0 to 29
     - subcarrier k in word k / 8, element k mod 8
   * - SSB symbol 2, 240 subcarriers
     - 32 to 61
     - as above
   * - SSB symbol 3, 240 subcarriers
     - 64 to 93
     - as above
   * - PSS channel estimate, 127 values
     - 96 to 111
     - estimate j (subcarrier 56 + j) in word 96 + j / 8, element j mod 8; element 7 of word 111 is zero

Subcarrier k is numbered from 0 to 239 within the SSB as in TS 38.211, section 7.4.3.1. All elements of one candidate share the exponent ``re_exp`` of ``ff_demod_res_t``.

Windows
~~~~~~~

A candidate's window holds the samples that fine sync and the demodulator read. For coarse timing c (the expected SSB-rate index of the PSS useful-part start) and the fine-sync half range H, the window runs from c − 18 − H to c + 1,077 + H. Reads never reach past the ring's write index, because a candidate is issued only after its window is complete.

Clock gating
~~~~~~~~~~~~

Each datapath unit runs on a clock from its own ``ff_clock_gate``. The sequencer computes every enable. A unit's enable is high in every cycle in which the unit is not idle, in which any valid or pulse into the unit is high, or in which CG_OVERRIDE sets it. Because the gate's latch is transparent while the clock is low, an enable raised by a flop in one cycle lets the unit see the next clock edge, so a unit is clocked whenever an input is presented to it. Every unit reports ``idle_o``, a flop that is high when the unit holds no candidate, no data and no pending output. The FFT engine gates its own stages and reports ``active_o``. ACTIVE_CYCLES counts the cycles in which any enable, including the FFT's, is high.

A flop on a gated clock keeps its value while its gate is closed, so a one-cycle pulse from a gated unit would repeat in every free cycle until the unit is clocked again. The top level therefore registers every enable and takes a pulse from a gated unit (an end, a ring mask, a release, a buffer free, a dropped beat) only in a cycle that follows one of that unit's clock edges.

The always-on logic is the stream interface, the timebase, the sequencer and its timers, the register file, the result DMA and the AXI4 manager.

Reset
~~~~~

``ff_reset_sync`` turns ``rst_ni`` into the internal reset, asserted asynchronously and released on the second clock edge after ``rst_ni`` rises. Every unit uses the internal reset. While it is asserted, ``tready`` and ``pready`` are low.

Rates and budgets
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Budget
   * - clock
     - 368.64 MHz; one multiply per pipeline stage, registered in and out, and at most one 32-bit add per stage
   * - input
     - one beat per 3 cycles sustained, bursts of 8 back-to-back beats
   * - SSB-rate sample period
     - 96, 48, 12 and 6 cycles at 15, 30, 120 and 240 kHz
   * - FFT engine
     - one 256-point frame per 32 cycles
   * - fine sync, SSS and DMRS detectors
     - at most 1,500 cycles per candidate each
   * - latency
     - a record visible within 20,000 cycles of the candidate's last SSB sample at the stream input, with four candidates queued
   * - tracking power
     - datapath enables active in at most 3% of cycles with one SSB per 20 ms period at 15 kHz

Search path
-----------

The rules below bind the candidate manager and the sequencer, whose sections follow with the unit sections. The raster points, the search intervals, the admission of a request, the fallback policy and the duplicate rule are specified in the interface specification (Search jobs).

The candidate manager keeps three sorted lists of 16 entries, one per N_ID2. An entry that has a candidate in flight is never replaced by a new peak, and every outcome returns to its entry by a fixed entry tag that does not change when the list is sorted, so an outcome only ever affects the entry that was dispatched. Dispatch is level-sensitive: an entry above the dispatch threshold is dispatched on any occurrence while a slot is free, at the timing and hypothesis of the strongest of its peaks in that occurrence. The lists rank entries by a floating-point metric that does not saturate at any level of a cell over the noise floor. When the ring answers a window open as stale, or the sequencer refuses the request, no candidate is created and the entry waits for its next peak. The sequencer answers every request it takes with exactly one outcome, by the entry's tag. The duplicate rule applies to search jobs only and is applied by the sequencer when a candidate leaves the SSS detector.

The PSS search and the candidate manager run on their own gated clocks. The PSS search is clocked while ``pss_run_o`` is high and until it reports idle. The candidate manager is clocked while it is not idle, while its counts have not settled (``settled_o`` low), while a PSS result is offered to it, and in the cycles of a start, a clear, an outcome, a kill or a change of its run level. Its idle flag does not wait for the counts, and the sequencer waits for ``settled_o`` before a point ends.

Unit sections
-------------

.. include:: units/common_cells.rst
.. include:: units/cordic.rst
.. include:: units/ingress.rst
.. include:: units/ring.rst
.. include:: units/fft.rst
.. include:: units/pss.rst
.. include:: units/cand.rst
.. include:: units/fine_sync.rst
.. include:: units/demod.rst
.. include:: units/sss.rst
.. include:: units/dmrs.rst
.. include:: units/meas.rst
.. include:: units/control.rst
.. include:: units/sequencer.rst
