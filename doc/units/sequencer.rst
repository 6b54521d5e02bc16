Sequencer
=========

The sequencer ``ff_seq`` runs the job ring, decodes descriptors, schedules the windows of tracking jobs and the raster points and search intervals of search jobs, turns the candidate manager's dispatches into candidates, owns the 8 candidate slots, and computes the clock-gate enables. It is always on. It consists of nine modules and a package:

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
   * - ``ff_seq_search``
     - raster points, period grid, search intervals, the candidate manager's start, clear and run, early end
   * - ``ff_seq_grid``
     - the period grid engine of one schedule: the period, group delay and warm-up of the job, the two-cycle 48-bit adder, and the alignment of a time to the first period start past the setup bound; ``ff_seq_track`` and ``ff_seq_search`` each hold one
   * - ``ff_seq_reach``
     - the compare of a 48-bit time with the timebase in two registered stages, low word first; ``ff_seq_track`` holds one per cell and ``ff_seq_search`` one for each end of its interval
   * - ``ff_seq_dispatch``
     - dispatch intake, admission and coverage checks, search candidates, outcomes
   * - ``ff_seq_dup``
     - duplicate rule, reported cells, claims, pending masks and wait flags, second N_ID1 dominance
   * - ``ff_seq_gate``
     - ingress run and clock-gate enables
   * - ``ff_seq_pkg``
     - decoded descriptor, counts, raster point types, window and scheduling constants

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
     - every sample below it is in the ring, for the coverage check of dispatches and for assertions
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
   * - ``dup_wait_o``
     - out
     - ``ff_slot_mask_t``
     - flop per slot, set while the slot's duplicate decision is pending, to the measurement engine
   * - ``ingress_run_o``
     - out
     - level
     - ``run_i`` of the ingress
   * - ``pss_run_o``
     - out
     - level
     - ``run_i`` of the PSS search
   * - ``cand_start_o``, ``cand_clear_o``, ``cand_run_o``
     - out
     - pulse, pulse, level
     - ``start_i``, ``clear_i`` and ``run_i`` of the candidate manager
   * - ``cand_period_o``, ``cand_cells_wanted_o``
     - out
     - ``ff_sidx_t``, ``logic [7:0]``
     - burst period P_s in SSB-rate samples and CELLS_WANTED, stable during a search job
   * - ``cand_done_i``, ``cand_settled_i``, ``cand_retired_count_i``
     - in
     - level, level, ``logic [15:0]``
     - ``done_o``, ``settled_o`` and ``retired_count_o`` of the candidate manager
   * - ``dispatch_valid_i``, ``dispatch_ready_o``, ``dispatch_i``
     - in, out, in
     - handshake, ``ff_dispatch_t``
     - candidate request from the manager
   * - ``outcome_valid_o``, ``outcome_o``
     - out
     - pulse, ``ff_outcome_t``
     - outcome of a dispatch, by its tag
   * - ``slot_points_o``
     - out
     - ``ff_points_t``
     - raster point of each slot's candidate, zero outside search jobs
   * - ``sss_snoop_valid_i``, ``sss_snoop_i``
     - in
     - level, ``ff_sss_res_t``
     - transfer of the SSS to DMRS handshake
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

A prefetched descriptor starts when no job is held, ENABLE is set and the ingress reports idle (its bit of ``idle_i``). A job is held from its start until the cycle of ``job_ci_advance_o``, which follows ``cmpl_done_i`` by one cycle, so the next job becomes active three cycles after ``cmpl_done_i`` at the earliest.

The wait for the ingress keeps D, NCO_STEP and EXP_FLOOR of ``job_o`` in place until the last sample of a run has reached the capture ring. A job that is aborted while a window captures, or whose last window is answered stale, decides its completion a few cycles after the ingress stops, and the completion write can return before the ingress pipeline has drained. Without the wait, the next job's parameters would reach the ingress, the ring and the measurement engine while the ingress still presents samples of the old job, and the ring would file them under the new decimation. A tracking job that ends normally decides only after its last candidate has left the detectors, and a search job waits for the ingress in its drain, so the wait delays a start only after such an early decision. ``job_o`` changes only in a cycle after one in which the ingress was idle and not running, which an assertion checks.

With ENABLE clear and no job held, a prefetched descriptor is discarded, and a descriptor that returns from an outstanding read is discarded too. A read that was outstanding at any time while ENABLE was clear and no job was held is discarded even if ENABLE is set again before it returns, because firmware may have written JOB_CI in between. With ENABLE clear and a job held, a returning descriptor is kept and then discarded when that job retires.

Decode
------

A descriptor is decoded in the cycle it is accepted, into ``ff_seq_desc_t``. The status is bus error when ``desc_error_i`` is set, else malformed when any rule of the interface specification is broken, else unsupported when the job is a tracking job without TRACK or uses SCS 3 or 4 without FR2. The neighbour window is checked against 19,200 × 2^(PERIOD + SCS), the period in SSB-rate samples. JOB_ID is taken from word 0 unless ``desc_error_i`` is set and ``desc_word0_ok_i`` is clear.

In a tracking job, the three words of each cell at and above NUM_CELLS are ignored entirely, including their reserved bits and SSB_INDEX. Firmware can therefore reuse a descriptor slot without clearing old cells. In initial jobs words 9 to 31 and in neighbour jobs words 8 to 31 are reserved.

Job state
---------

A job that is not well formed and supported completes at once. Its completion decision falls in the first cycle after its start, with zero counts. A tracking job decides its completion in the first cycle in which every slot is free, no window close is pending and every cell has finished its periods, or, after an abort or a record bus error, in the first cycle in which every slot is free. A search job decides in the first cycle in which ``ff_seq_search`` is done and every slot is free. After an abort the search is done once its last interval has been cut short and the path has drained (see Search schedule).

The completion record is registered in the cycle of the decision. END_TIME is the timebase of that cycle and JOB_INDEX the ring index the descriptor was read from. RETIRED is the manager's count taken when the last point ended, and 0 in tracking jobs. After the handshake the sequencer waits for ``cmpl_done_i`` or ``cmpl_fatal_i``.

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

IDLE is set when no job is held, the prefetch buffer is empty and no read is requested or outstanding. Setting ENABLE on an empty ring while idle therefore raises JOB_EMPTY once. Once the engine has stopped (see below), IDLE also waits for every bit of ``idle_i``.

``cmpl_fatal_i`` stops the engine. No further read is requested, no record is written and JOB_CI does not advance, until a hard reset. A read request that the DMA has not taken is withdrawn, because the DMA takes none once it has stopped. A read that is outstanding is accepted and discarded, so the DMA never waits on the sequencer. The prefetch buffer is emptied, the kill mask covers every live slot, and ``ev_job_empty_o`` stays low. ``active_o`` and ``prefetched_o`` are then low, and ``idle_o`` rises when no read is requested or outstanding and every unit reports idle. Together with the DMA's own idle flag this gives STATUS.IDLE, which tells firmware that a hard reset leaves no response in flight.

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

A cell has at most one candidate, and its slot is the cell number. The schedule is computed by one engine shared by the cells (``ff_seq_grid``), one cell at a time, with the 48-bit sums split into a 32-bit low word and a 16-bit high word in consecutive cycles. The first period is found by restoring division of the distance to the bound, which subtracts 19,200 × 2^t for t from 32 down to PERIOD + SCS + D, so a HALF_FRAME of any age costs at most 66 cycles. The open times of all cells are compared with the timebase in parallel, each in its own ``ff_seq_reach``.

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

Search schedule
---------------

``ff_seq_search`` runs the raster points of a search job one at a time and, within a point, the search interval of every period. The rules visible at the ports are in the interface specification (Search jobs). With D, W = W(D), G = G(D), P and P_s as there, the module uses these constants:

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Constant
     - Value
     - Use
   * - lead L
     - 512 × 2^D + W + 32 input samples
     - PSS search and ingress start ahead of a window: two blocks for the overlap-save frame, the warm-up and the compare latency
   * - tail T
     - 768 × 2^D + G input samples
     - PSS search stop after a window: the PSS and the block holding its last lag
   * - setup margin
     - L + 256 input samples
     - earliest first period start after the setup time
   * - ingress tail
     - 1,024 SSB-rate samples
     - the ingress runs on after the PSS search stops, so a window of a late peak still completes
   * - warm span
     - 8,192 SSB-rate samples
     - an ingress run this long has rewritten the whole ring

The derived constants settle within 8 cycles of the job start, and point 0 is set up in the ninth cycle. Setting up a point takes the timebase t_s, forms B = t_s + L + 256, and, if B is after START (48-bit difference), divides B − START by P with a restoring division that subtracts 19,200 × 2^j for j from 32 down to PERIOD + SCS + D. With the remainder r, S_0 = B + P − r, or B for r = 0. Otherwise S_0 = START. Every 48-bit sum takes two cycles, the low word first, so a setup takes at most about 75 cycles. The division and the sums run in the module's own instance of ``ff_seq_grid``, the engine of the tracking schedule.

The interval of period k runs from on_k = A_k − L to off_k = A_k + Λ + T. The PSS search runs (``pss_run_o``) from the first cycle in which the timebase has reached on_k until it reaches off_k. Both compares use the sign of the 48-bit difference with the timebase, registered in two stages by ``ff_seq_reach``. At off_k the next period's times are formed (on + P, off + P, two cycles each), and the compares are ignored for the two cycles that follow. If the new on time has already passed, which is always the case in initial jobs, the run continues without a break. After the last period the module waits for the PSS search to go idle, then drains.

The candidate manager's run (``cand_run_o``) rises while ``pss_run_o`` is high, the manager is idle, ``cand_run_o`` has been low for 3 cycles, and no start or clear is given in that or the previous cycle. It falls once ``pss_run_o`` has been low for 3 cycles and the PSS search is idle, so the manager flushes the last block. ``cand_start_o`` is the cycle after the search job start, and ``cand_clear_o`` the cycle of the next point's setup.

A point is drained when the ingress tail has ended, ``cand_run_o`` is low, the manager is idle and settled, ``ff_seq_dispatch`` holds no dispatch and owes no outcome, every slot is free and the ingress is idle. The next point then clears the lists, counts ``point_index_o`` up by one and adds RASTER_NCO_STEP and RASTER_PHASE_STEP to the job parameters ``nco_step`` and ``symbol_phase_step``, which the ingress and the demodulator take from ``job_o``. After the last point, after an early end while a point runs or after an abort or record bus error, the module cuts the current interval short, drains and is done. RETIRED is taken from ``cand_retired_count_i`` when the last point has drained.

The period grid g' is the SSB-rate index (S + G) >> D of the latest period start that has passed. It is loaded at the first setup of the job and advanced by P_s in every cycle in which the SSB-rate timebase has reached the next grid time, as a signed 32-bit difference. It therefore stays within one period of the timebase across any wrap of the 32-bit index. Because every point's periods start on the START grid, g' continues across points.

Dispatch
--------

``ff_seq_dispatch`` takes a dispatch when it holds none, a slot is usable (free and owing no outcome), a point is between its first interval and the end of its drain, the manager's gate is open in that cycle (the manager sees the transfer only on its own clock edge), the early end has not been reached, and no start or clear is given. A dispatch left offered after an early end is therefore withdrawn by the next start instead of being taken in another job. Evaluation takes four steps:

1. span: first = c − 18 − H, last = c + 1,077 + H and the offset c − g';
2. phase: the offset is folded once into 0 to P_s − 1 by adding or subtracting P_s, and a dispatch whose offset lies outside −P_s to 2 × P_s − 1 is marked out of bound;
3. decide: the dispatch is refused when it is out of bound, outside the neighbour window, not covered by a warm ingress run, or when the search is no longer accepting;
4. create: the candidate goes to ``ff_seq_slots`` in the lowest usable slot with the fields below.

Refused dispatches return an outcome with ``created`` clear and code ``EndDropped``, or ``EndAborted`` once the job terminates or has ended early. The window is covered when the block holding its first sample starts at or after the first warm block of the current ingress run, or the run has lasted the warm span, or the previous run of the point covered both its first block and its last sample. The first warm block of a run starting at timebase t is ((t + W + 2^D − 1 + 32) >> D). The previous run ends at ``ring_write_index_i``, which is taken when the run stops and followed until the next run starts, so the ingress flush is included. The timebase of the stop is not used, because the samples still in the ingress pipeline are written only after the stop and a word left incomplete is never written, so a window ending in that word would never complete. The previous run is forgotten at a new point, at a new job and one warm span after it stopped. The ingress is kept running while a dispatch is under evaluation.

.. list-table:: Candidate of a search job
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``slot``
     - the lowest slot that is free and owes no outcome
   * - ``tracking``, ``nid_known``, ``ssb_index_known``, ``nid``, ``ssb_index``
     - 0
   * - ``nid2``, ``exclude_valid``, ``exclude_nid1``, ``coarse_timing``, ``coarse_cfo``
     - from the dispatch
   * - ``window_first``, ``window_last``
     - first and last above

The raster point k of the job (0 in a neighbour job) is stored per slot at the create, next to the tag, and ``slot_points_o`` presents it to the result DMA, which copies the point of the result's slot into RASTER_POINT of the cell record. A dispatch is created only while its point runs, so the stored point is the one at which the candidate was dispatched. Outside search jobs ``ff_seq`` drives ``slot_points_o`` to zero, so tracking records give point 0.

A slot stays owned by its dispatch until the outcome has left, so a slot that ended is reused only after its outcome. The end of each owned slot (or the stale answer to its open) is held per slot and sent as an outcome, one per cycle, a refusal first and then the lowest slot. The outcome carries the tag, ``created``, the end code, and the identity fields that ``ff_seq_dup`` took from the SSS result of that slot (zero if it never reached the SSS detector).

Duplicates
----------

``ff_seq_dup`` watches the transfer from the SSS detector to the DMRS detector in search jobs. A candidate passes a six-stage pipeline, one candidate at a time (the SSS detector needs far longer per candidate): its phase x(t) from the fine timing and g', the match range x ± 274 folded into the period, and a parallel compare with a table of 40 reported cells and with the claims of the 8 slots. In the last stage, a match with the table kills the slot through ``ff_seq_slots``, which ends it as a duplicate. So does a matched claim whose slot is reported in that cycle or in the cycle of the compare, because its table entry is written too late for the compare. Otherwise the slot claims its N_ID and phase until it ends, and a reported end moves the claim into the table. The table and claims are cleared at the job start. A candidate that ends while in the pipeline leaves it.

A slot that claims its cell also keeps a pending mask, the slots whose claims it matched and that have not ended. Every end clears its slot's bit in all masks and the slot's own mask. When a slot named in a pending mask is reported, ``dup_kill_o`` names the waiting slot in that cycle, so the kill mask of the next cycle holds it and it ends as a duplicate, whatever unit end it meets there. A slot whose mask has emptied goes on with its claim alone. The masks are cleared at the job start.

Each slot has a wait flag in ``dup_wait_o``, a flop that is set exactly while the slot's pending mask is not empty. For a candidate that passes from the SSS detector to the DMRS detector in cycle t, the last stage compares and claims in cycle t + 6, and its flag is set from cycle t + 7. The flag falls in the cycle after the end of the last slot left in the mask, or after the slot's own end. The measurement engine does not pass on the SSB of a waiting slot (Measurement engine, Hold), so a candidate that ends as a duplicate never enters the measurement average. Tracking jobs snoop nothing, and their flags stay clear.

The next cycle is early enough because the candidate path keeps its order. Candidates leave the SSS detector, pass the DMRS detector and the measurement engine and reach the result DMA one after another, and records become visible one per cycle in ring order, so a waiting slot cannot be reported before the slots in its mask have ended. When one of them is reported, the waiting slot's flag is still set in that cycle, and the kill arrives in the next. The measurement engine offers an output only in the cycle after one in which the flag was clear, so the kill finds the SSB not yet offered, and a waiting candidate never reaches the result DMA. The kill therefore never reaches a record in the DMA, and no younger record dies with it.

The hold cannot deadlock the path. The slots in a waiting slot's mask left the SSS detector ahead of it, so while it is held in the measurement engine they are in the result DMA or have ended. The DMRS detector accepted the waiting candidate only after the last soft-bit beat of every candidate ahead of it had been taken, and the DMA takes the beats of a candidate only after its measurement result. The earlier slots' soft bits and records are therefore in the DMA, and their ends wait only for AXI4 write responses, never on the DMRS detector or anything else that the held SSB stops.

Assertions check that no slot is reported while its pending mask names a slot, that a pending mask names only slots that hold a claim, that each wait flag matches its pending mask, that no flag is set outside a search job, and that every claim belongs to an owned slot.

The table is sized for every cell a search job can report. The early end is reached when REPORTED equals CELLS_WANTED (1 to 32), which is from the cycle after the record of the last wanted cell became visible. From then on no dispatch is taken, a dispatch under evaluation is refused and the search is cut short. The candidate manager raises ``cand_done_i`` for the same cell some cycles later, after its outcome, and the sequencer does not wait for it. At most the other 7 slots still hold candidates, so a job reports at most CELLS_WANTED + 7 = 39 cells, and the table never fills. An assertion checks that no reported cell finds it full.

In the same pipeline the module computes N_ID1 = ⌊N_ID / 3⌋ and the dominance of the second N_ID1 with the 17-bit constant R(SEARCH_DOMINANCE) of the interface specification, one 16 × 17 multiply registered, for the outcome.

Candidate slots
---------------

A slot is free, opening (the open is requested or awaits its answer), live, or waiting for the close of its window. A candidate is created by the open OK answer and counted in CREATED then. A live candidate waits for its window, is queued when the ring completes the window, is issued to fine sync, and ends exactly once. Opens may follow each other in consecutive cycles.

Queued candidates are issued in the order in which their windows completed, and windows completing in the same cycle go lowest slot first. An age matrix over the queued slots selects the oldest, leaving out any slot that ends in that cycle. ``cand_o`` and ``cand_valid_o`` come from a register that is held until the transfer, except that an end of its slot, normally a kill, empties it.

Ends are taken from the four unit inputs and from kills. A unit end counts under its code. A slot in the kill mask of a cycle ends in that cycle, as dropped if the kill came from a ring drop, as a duplicate if it came from ``ff_seq_dup`` and as aborted otherwise, and any unit end for it in that cycle is ignored. The kill mask of a cycle holds the live slots that the ring dropped or ``ff_seq_dup`` killed in the previous cycle and, while the job is terminating, all live slots. A unit end in the cycle of the drop pulse or of ``dup_kill_o`` is counted under its own code, and no kill is then sent for that slot. When a ring drop meets a duplicate kill or an abort, the candidate counts as dropped, and when a duplicate kill meets an abort, as a duplicate.

The sequencer closes the window of a candidate that ends by a kill or by fine sync, one close per cycle in slot order, and the slot becomes free once its close is sent. The ring ignores a close for a slot it does not hold, which is the case after a drop. Ends from the SSS detector, the DMRS detector and the DMA come after the demodulator's release and need no close.

A window is opened only on a free slot, and a read request of fine sync or the demodulator belongs to a live candidate, so no window is ever opened on the slot of a ring read. The capture ring's proof assumes this for a request that waits at the ring. ``ff_cell_search`` asserts the assumption in that form and, for every window open, the stronger rule against any valid read request of either port.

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
   * - demodulator, SSS, DMRS, measurement
     - any kill
   * - PSS search
     - ``pss_run_o``
   * - candidate manager
     - any kill, a start or clear, an outcome, a change of ``cand_run_o``, or ``cand_settled_i`` low
   * - FFT
     - none

``ingress_run_o`` is high from the cycle after a window open is requested until the cycle after no window is opening or waiting for completion, and in search jobs also while the search interval or its ingress tail runs or a dispatch is evaluated. The candidate manager is not kept clocked through a search interval, because its ``wake_i`` holds the PSS search's output valid. Its idle flag can rise before its counts have settled, so the request holds its clock until ``settled_o`` is high. Otherwise settling stops with the clock, and the drain of a point, which waits for it, never ends. A window that opens after the ingress stopped gets its own full warm-up, so the ingress is never kept running across a gap. The ingress enable stays high after ``ingress_run_o`` falls until the ingress reports idle. ``wake_i`` of the ingress must not include the stream beats, which arrive in every period.

Verification
------------

``dv/unit/seq`` holds a self-checking testbench with behavioural stand-ins for the register file, the DMA, the ring, the ingress, the candidate units, the PSS search and the candidate manager, and a reference model of the tracking and search schedules written from this section. Each stand-in advances only in cycles in which its enable is high. As in the real units, the stand-in manager can report idle before its counts have settled, and the stand-in ring trails the timebase by a few samples and writes whole words of 8 samples only, so a stopped run leaves its last partial word unwritten. The testbench checks every completion record field by field against its own count of the candidates, every window and candidate against the model, the issue order, that the ingress ran from its warm-up deadline to the completion of every window, that every valid or kill into a unit finds its enable high, and that D, NCO_STEP and EXP_FLOOR of ``job_o`` change only after a cycle in which the stand-in ingress was idle and not running. The stand-in ingress takes 12 cycles to drain, and the stand-in ring completes no window after a change of D until samples of the new D arrive. In search jobs it also checks the start of every point on the START grid, the on and off times of every search interval, the NCO step and symbol phase of every point, one outcome per dispatch with its identity fields, the refusals and the duplicate rule against its own table of reported cells and claims, including that no candidate is reported while an earlier one it matched is in flight, ``dup_wait_o`` in every cycle against its own record of the earlier slots each claim matched, and the manager's rules on start, clear, run and dispatch.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Content
   * - ``test-seq``
     - Verilator: rejected descriptors through a ring of 4 entries (among them search descriptors with CELLS_WANTED 0 and 33), one cell over 11 periods reaching both drift limits, one cell with D = 1 and a HALF_FRAME about 10^11 samples old, one cell with D = 6 and the largest remainder of 2^D, eight cells with every kind of end and two kills meeting a unit end in a job with CELLS_WANTED 255, abort with candidates in flight and at the completion decision, an abort while a window captures with a prefetched job of another D, NCO step and exponent floor behind it, ENABLE cleared with a prefetched descriptor and with a read outstanding, the first period on both sides of its bound, a record bus error, a completion write failure with STATUS, the kill mask and JOB_EMPTY checked for 1,500 cycles after it, and five search cases: an initial job of three raster points with every end, duplicates within a period, across periods and across points, and retries pending at each point end; an early end after two cells, whose interval and refusal checks stop with the record of the second; an abort with candidates in flight and a dispatch under evaluation; a neighbour job with peaks inside and outside its window and dispatches after the ingress stopped; and deferred duplicates, a later candidate reported after the DMRS failure of the earlier one it matched, one killed by the earlier one's record and a chain of three, with four wait flags raised
   * - ``test-seq-power``
     - Verilator: one 20 ms period of one cell at 15 kHz with D = 0 at the real sample rate
   * - ``test-seq-icarus``
     - Icarus: the rejection, one-cell, abort at decision, enable, first period, early end and failure cases
   * - ``test-seq-icarus-min``
     - Icarus, reduced build: the rejection, early end and failure cases
   * - ``test-seq-formal``
     - SymbiYosys on ``ff_seq_slots``: the order and kill tasks of the formal suite's slot harness, proved without a bound by PDR

With stand-in units that stay busy for about 5,000 cycles per candidate, the datapath enables were active in 1.94% of the cycles of the power case (``make test-seq-power``), against the tracking power budget of 3%. The figure for the whole block is measured at the top level.

The proof uses the slot harness of ``make formal`` (Formal verification, Candidate slots), whose counts task also proves the count balance of the completion record without a bound. The unit test runs the two tasks that need no induction, which take under a minute together.
