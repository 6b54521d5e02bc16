Sequencer
=========

The sequencer ``ff_seq`` runs the job ring, decodes descriptors, schedules the windows of tracking jobs, owns the 8 candidate slots, and computes the clock-gate enables. It is always on. It consists of four modules and a package:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Content
   * - ``ff_seq_job``
     - descriptor fetch and prefetch buffer, decode, job state, abort and bus error, completion record, status and events
   * - ``ff_seq_track``
     - per-cell tracking schedule, timing update and drift, window requests
   * - ``ff_seq_slots``
     - slot life, window opens and closes, issue order, ends, kill mask, completion counts
   * - ``ff_seq_gate``
     - ingress run and clock-gate enables
   * - ``ff_seq_pkg``
     - decoded descriptor, counts, window and scheduling constants

Initial and neighbour jobs are decoded and counted like tracking jobs and complete with status unsupported, because the PSS search and the candidate manager are not built yet.

Ports
-----

Status outputs map one to one onto the fields of ``ff_csr_stat_t`` with the same name. Events are one-cycle pulses.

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
     - free-running clock and internal active-low reset
   * - ``ctrl_i``
     - in
     - ``ff_csr_ctrl_t``
     - ENABLE, the ABORT pulse, the job ring registers, FINE_SYNC half range and CG_OVERRIDE
   * - ``ssb_index_o``, ``ssb_offset_i``
     - out, in
     - ``logic [5:0]``, ``logic [19:0]``
     - read port of SSB_TABLE, combinational in the register file
   * - ``job_ci_advance_o``
     - out
     - pulse
     - the register file adds one to JOB_CI modulo JOB_SIZE at the end of this cycle
   * - ``active_o``, ``prefetched_o``, ``fatal_o``, ``idle_o``
     - out
     - level
     - STATUS.ACTIVE, PREFETCHED, FATAL and IDLE
   * - ``job_ring_empty_o``, ``active_job_id_o``
     - out
     - level, ``logic [15:0]``
     - JOB_PI equals JOB_CI, and JOB_ID of the active job or 0
   * - ``ev_job_empty_o``, ``ev_bus_error_o``, ``ev_fatal_o``, ``ev_job_rejected_o``
     - out
     - pulse
     - events for the causes JOB_EMPTY, BUS_ERROR, FATAL and JOB_REJECTED
   * - ``ev_overrun_o``, ``overrun_count_o``
     - out
     - pulse, ``logic [3:0]``
     - candidates that ended as dropped in the previous cycle, and how many
   * - ``gate_status_o``, ``datapath_active_o``
     - out
     - ``ff_gate_mask_t``, level
     - CG_STATUS, and the OR of all enables and ``fft_active_i`` for ACTIVE_CYCLES
   * - ``timebase_i``
     - in
     - ``ff_time_t``
     - input samples received so far, from the stream interface
   * - ``fetch_valid_o``, ``fetch_ready_i``, ``fetch_index_o``
     - out, in, out
     - handshake, ``ff_ring_index_t``
     - descriptor read request to the DMA, one outstanding
   * - ``desc_valid_i``, ``desc_ready_o``, ``desc_i``
     - in, out, in
     - handshake, ``ff_descriptor_t``
     - the 32 descriptor words
   * - ``desc_error_i``, ``desc_word0_ok_i``
     - in
     - level with ``desc_valid_i``
     - a beat of the read failed, and word 0 returned OKAY
   * - ``cmpl_valid_o``, ``cmpl_ready_i``, ``cmpl_record_o``
     - out, in, out
     - handshake, ``ff_record_t``
     - completion record to the DMA
   * - ``cmpl_done_i``, ``cmpl_fatal_i``
     - in
     - pulse
     - the record became visible, or its write failed, at least one cycle after the handshake
   * - ``rec_bus_error_i``
     - in
     - pulse
     - a soft-bit or cell-record write failed, no later than the end of that candidate
   * - ``job_o``
     - out
     - ``ff_job_par_t``
     - parameters of the active job, stable until the next job starts
   * - ``win_open_valid_o``, ``win_open_o``
     - out
     - pulse, ``ff_win_open_t``
     - open a window, at most one per cycle
   * - ``win_open_ok_i``, ``win_open_stale_i``
     - in
     - pulse
     - answer to the open of the previous cycle
   * - ``win_close_valid_o``, ``win_close_slot_o``
     - out
     - pulse, ``ff_slot_t``
     - close the window of a candidate that ended before the demodulator released it
   * - ``win_complete_i``, ``win_drop_i``
     - in
     - ``ff_slot_mask_t``
     - window complete and window dropped pulses
   * - ``ring_write_index_i``
     - in
     - ``ff_sidx_t``
     - every sample below it is in the ring, used by assertions only
   * - ``cand_valid_o``, ``cand_ready_i``, ``cand_o``
     - out, in, out
     - handshake, ``ff_cand_t``
     - candidate to fine sync
   * - ``sync_snoop_valid_i``, ``sync_snoop_i``
     - in
     - level, ``ff_sync_res_t``
     - transfer of the fine sync to demodulator handshake
   * - ``end_fine_i``, ``end_sss_i``, ``end_dmrs_i``, ``end_dma_i``
     - in
     - ``ff_end_t``
     - candidate ends
   * - ``kill_o``
     - out
     - ``ff_slot_mask_t``
     - kill pulse to every candidate unit and the ring
   * - ``ingress_run_o``
     - out
     - level
     - ``run_i`` of the ingress
   * - ``idle_i``, ``wake_i``, ``fft_active_i``
     - in
     - ``ff_gate_mask_t``, level
     - unit idle flags, the OR of the valids into each unit from other units, and the FFT engine's own activity
   * - ``gate_en_o``
     - out
     - ``ff_gate_mask_t``
     - enable of each ``ff_clock_gate``, in ``ff_gate_e`` order

Job ring
--------

The sequencer holds at most one active job and one prefetched descriptor, and has at most one descriptor read outstanding. It requests the entry at JOB_CI when no job is held and at JOB_CI + 1 (modulo JOB_SIZE) while a job is held, because JOB_CI keeps pointing at the held job until its completion is visible. A read is requested when ENABLE is set, the engine is not stopped, the prefetch buffer is empty, no read is outstanding and the ring holds more entries than the held job. The request index is registered with the request.

A prefetched descriptor starts when no job is held and ENABLE is set. A job is held from its start until the cycle of ``job_ci_advance_o``, which follows ``cmpl_done_i`` by one cycle, so the next job becomes active three cycles after ``cmpl_done_i``.

With ENABLE clear and no job held, a prefetched descriptor is discarded, and a descriptor that returns from an outstanding read is discarded too. A read that was outstanding at any time while ENABLE was clear and no job was held is discarded even if ENABLE is set again before it returns, because firmware may have written JOB_CI in between. With ENABLE clear and a job held, a returning descriptor is kept and then discarded when that job retires.

Decode
------

A descriptor is decoded in the cycle it is accepted, into ``ff_seq_desc_t``. The status is bus error when ``desc_error_i`` is set, else malformed when any rule of the interface specification is broken, else unsupported when the job is an initial or neighbour job, a tracking job without TRACK, or uses SCS 3 or 4 without FR2. JOB_ID is taken from word 0 unless ``desc_error_i`` is set and ``desc_word0_ok_i`` is clear.

In a tracking job, the three words of each cell at and above NUM_CELLS are ignored entirely, including their reserved bits and SSB_INDEX. Firmware can therefore reuse a descriptor slot without clearing old cells. In initial jobs words 9 to 31 and in neighbour jobs words 8 to 31 are reserved.

Job state
---------

A job that is not well formed and supported completes at once. Its completion decision falls in the first cycle after its start, with zero counts. A tracking job decides its completion in the first cycle in which every slot is free, no window close is pending and every cell has finished its periods, or, after an abort or a record bus error, in the first cycle in which every slot is free.

The completion record is registered in the cycle of the decision. END_TIME is the timebase of that cycle and JOB_INDEX the ring index the descriptor was read from. RETIRED is 0 and DUPLICATE stays 0 until the search path exists. After the handshake the sequencer waits for ``cmpl_done_i`` or ``cmpl_fatal_i``.

.. list-table:: Events
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Cycle
   * - ``job_ci_advance_o``
     - the cycle after ``cmpl_done_i``
   * - ``ev_job_rejected_o``, ``ev_bus_error_o``
     - with ``job_ci_advance_o``, for status malformed or unsupported and for status bus error
   * - ``ev_fatal_o``
     - the cycle after ``cmpl_fatal_i``
   * - ``ev_job_empty_o``
     - the cycle after ENABLE, IDLE and an empty job ring first hold together

IDLE is set when no job is held, the prefetch buffer is empty and no read is requested or outstanding. Setting ENABLE on an empty ring while idle therefore raises JOB_EMPTY once.

``cmpl_fatal_i`` stops the engine. No further read is requested, no record is written and JOB_CI does not advance, until a hard reset. A read that is outstanding at that moment is accepted and discarded, so the DMA never waits on the sequencer.

Abort and record bus error
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ctrl_i.abort`` is taken in the cycle it is high if a well-formed job is running and has not decided its completion. An abort in the cycle of the decision is discarded, because the decision clears it. Two cycles after the abort the kill mask covers every candidate, and every candidate created later in the job is killed in the cycle after its creation. No window is requested later than the cycle after the abort.

``rec_bus_error_i`` ends the job in the same way with status bus error. The DMA ends the failing candidate with ``EndAborted`` in the same cycle or earlier, or leaves it to the kill. A bus error that follows an abort before the decision sets the status to bus error.

Tracking schedule
-----------------

Each cell c keeps E, the expected PSS useful-part start of its next period in input samples (48 bits), its drift (−63 to 63) and whether its previous period was reported. With D the halfband stages, G = G(D) and W = W(D) the group delay and warm-up of the ingress section, H the FINE_SYNC half range and P = 19,200 × 2^(PERIOD + SCS + D), the first expectation is

  E = HALF_FRAME + 2^D × SSB_TABLE[SSB_INDEX] + k0 × P

where k0 is the first k ≥ 0 for which E ≥ t0 + ((274 + H) × 2^D) + W − G + 96, and t0 is the timebase when the cell's schedule is set up. The cells are set up one after another, each within 100 cycles, starting 8 cycles after the job start. The bound keeps the open time of the first window at least 64 input samples after t0, so no window is planned whose ingress start has passed. The sign of the 48-bit difference decides whether HALF_FRAME lies in the past, so it must be within 2^47 input samples of the timebase. The SSB_TABLE entry and H are read once per job, and later writes take effect with the next job.

For a period with expectation E the window is

  c = (E + G) >> D modulo 2^32, first = c − 18 − H, last = c + 1,077 + H

in SSB-rate samples, and c is the candidate's coarse timing. The window opens, and the ingress starts, at the input sample

  S = 2^D × (first rounded down to a multiple of 256) − W − 32

which is the warm-up of the ingress section ahead of the block holding the window's first sample, plus 32 samples for the compare and arbitration latency. A window whose open time has passed by more than 32 samples when its turn comes is skipped and counted in SKIPPED, because the ingress may not have run for its warm-up. At two input samples per cycle, eight cells that reach their open times together are opened within about 24 samples, so a late turn is not expected, and the testbench has not produced one. A window answered stale is counted in SKIPPED too.

When the period ends, E advances. A period ends with the candidate's end, or with the stale answer or the late skip. If the candidate was reported with fine timing n, the measured timing is M = n × 2^D − G and the error is e = M − E, formed modulo 2^32 and taken as signed. If the previous period was also reported, the drift becomes the sum of the drift and e shifted right arithmetically by 2, limited to ±63. Then

  E ← E + P + drift + e if reported, E ← E + P + drift otherwise

so a reported period continues from M + P + drift. A cell that has run NUM_PERIODS periods is done. Skipped, failed, dropped and aborted periods count as periods without a report.

A cell has at most one candidate, and its slot is the cell number. The schedule is computed by one shared engine, one cell at a time, with the 48-bit sums split into a 32-bit low word and a 16-bit high word in consecutive cycles. The first period is found by restoring division of the distance to the bound, which subtracts 19,200 × 2^t for t from 32 down to PERIOD + SCS + D, so a HALF_FRAME of any age costs at most 66 cycles. The open times of all cells are compared with the timebase in parallel in two stages.

.. list-table:: Candidate of a tracking job
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``slot``
     - the cell number
   * - ``tracking``, ``nid_known``, ``ssb_index_known``
     - 1
   * - ``nid``, ``ssb_index``
     - N_ID and SSB_INDEX of the cell
   * - ``nid2``
     - N_ID modulo 3
   * - ``exclude_valid``, ``exclude_nid1``
     - 0
   * - ``window_first``, ``window_last``, ``coarse_timing``
     - first, last and c above
   * - ``coarse_cfo``
     - CELL_CFO sign-extended to 20 bits

Candidate slots
---------------

A slot is free, opening (the open is requested or awaits its answer), live, or waiting for the close of its window. A candidate is created by the open OK answer and counted in CREATED then. A live candidate waits for its window, is queued when the ring completes the window, is issued to fine sync, and ends exactly once. Opens may follow each other in consecutive cycles.

Queued candidates are issued in the order in which their windows completed, and windows completing in the same cycle go lowest slot first. An age matrix over the queued slots selects the oldest, leaving out any slot that ends in that cycle. ``cand_o`` and ``cand_valid_o`` come from a register that is held until the transfer, except that an end of its slot, normally a kill, empties it.

Ends are taken from the four unit inputs and from kills. A unit end counts under its code. A slot in the kill mask of a cycle ends in that cycle, as dropped if the kill came from a ring drop and as aborted otherwise, and any unit end for it in that cycle is ignored. The kill mask of a cycle holds the live slots that the ring dropped in the previous cycle and, while the job is terminating, all live slots. A unit end in the cycle of the drop pulse is counted under its own code, and no kill is then sent for that slot. When a ring drop and an abort meet, the candidate counts as dropped.

The sequencer closes the window of a candidate that ends by a kill or by fine sync, one close per cycle in slot order, and the slot becomes free once its close is sent. The ring ignores a close for a slot it does not hold, which is the case after a drop. Ends from the SSS detector, the DMRS detector and the DMA come after the demodulator's release and need no close.

The counts of the completion record saturate at 65,535. In every cycle, CREATED equals the sum of the five end counts plus the live candidates while no count is saturated.

Clock gating
------------

Each enable follows the rule of the microarchitecture specification. The sequencer adds its own requests into each unit:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Own request
   * - ingress
     - ``ingress_run_o``
   * - ring
     - a window open or close, or any kill
   * - fine sync
     - ``cand_valid_o`` or any kill
   * - demodulator, SSS, DMRS, measurement, candidate manager
     - any kill
   * - FFT, PSS search
     - none

``ingress_run_o`` is high from the cycle after a window open is requested until the cycle after no window is opening or waiting for completion. A window that opens after the ingress stopped gets its own full warm-up, so the ingress is never kept running across a gap. The ingress enable stays high after ``ingress_run_o`` falls until the ingress reports idle. ``wake_i`` of the ingress must not include the stream beats, which arrive in every period.

Verification
------------

``dv/unit/seq`` holds a self-checking testbench with behavioural stand-ins for the register file, the DMA, the ring, the ingress and the candidate units, and a reference model of the tracking schedule written from this section. Each stand-in advances only in cycles in which its enable is high. The testbench checks every completion record field by field against its own count of the candidates, every window and candidate against the model, the issue order, that the ingress ran from its warm-up deadline to the completion of every window, and that every valid or kill into a unit finds its enable high.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Content
   * - ``test-seq``
     - Verilator: rejected descriptors through a ring of 4 entries, one cell over 11 periods reaching both drift limits, one cell with D = 1 and a HALF_FRAME about 10^11 samples old, one cell with D = 6 and the largest remainder of 2^D, eight cells with every kind of end and two kills meeting a unit end, abort with candidates in flight and at the completion decision, ENABLE cleared with a prefetched descriptor and with a read outstanding, the first period on both sides of its bound, a record bus error, and a completion write failure
   * - ``test-seq-power``
     - Verilator: one 20 ms period of one cell at 15 kHz with D = 0 at the real sample rate
   * - ``test-seq-icarus``
     - Icarus: the rejection, one-cell, abort at decision, enable, first period and failure cases
   * - ``test-seq-icarus-min``
     - Icarus, reduced build: the rejection and failure cases
   * - ``test-seq-formal``
     - SymbiYosys on ``ff_seq_slots``: k-induction of the slot assertions and BMC of all assertions to depth 8

With stand-in units that stay busy for about 5,000 cycles per candidate, the datapath enables were active in 1.94% of the cycles of the power case, against the tracking power budget of 3%. The figure for the whole block is measured at the top level.

The proof reads ``ff_seq_slots`` with its own assertions, which is why their stability checks are written with ``$past``. The ring and the units may end any slot in any cycle, and the remaining checks of their side of the interfaces become assumptions. k-induction at depth 3 proves, without a bound, that a slot ends only while it holds a candidate, is created only while it holds none, is killed only while it holds one, and that the slot flags and the issue register agree, together with a per-slot count of creations minus ends in the harness that must equal the live flag. The count balance of the completion record is checked by BMC to a depth of 8 cycles only, because the induction solver does not finish on it.
