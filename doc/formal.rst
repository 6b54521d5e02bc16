Formal verification
===================

The proofs cover the places where a fault hides most easily from random simulation: the queues of the common cells, the ownership of the candidate slots, the order in which results become visible, the bursts of the AXI4 manager and the windows of the capture ring. Each proof is a harness in ``dv/formal`` that instantiates one RTL module at a small size, constrains its inputs to what the neighbouring units guarantee, keeps reference state from the ports (and from internal state where its section says so), and states the properties as immediate assertions that Yosys accepts. SymbiYosys reads the RTL with ``read_slang``. The module's own assertions are read in the same pass and are proved with the harness, except in the result DMA proof, where the bound is spent on the harness alone.

Every property is also written as a concurrent assertion in a Verilator testbench (``tb_formal_*.sv`` beside each harness). The testbench drives the harness with random stimulus under the same assumptions, which the harness then checks as assertions, so a stimulus that leaves the assumptions fails. Each testbench runs 4,000 to 20,000 cycles with an asynchronous reset in the middle, and fails when its stimulus never reaches the events it is meant to check.

Running
-------

``make formal`` runs every proof and every testbench and prints one line for each. A proof line gives PASS, the kind of proof (unbounded with abc pdr, unbounded by k-induction with its depth, or bounded with its depth), the solver and the run time. Any result other than PASS from SymbiYosys is a FAIL, including an error, a time-out and an undecided induction. The target fails on any FAIL or on a missing line. With more than one job, the longest proofs start first. Work directories and logs are written to ``build/formal``.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 16 30 20 34

   * - Proof
     - Module and size
     - Kind
     - Properties
   * - ``fifo-depth2/3/4``
     - ``ff_fifo``, 4-bit entries, depths 2, 3 and 4
     - unbounded, abc pdr
     - ordering and integrity of a tracked word, no push when full, flags and count, stall held, drain bound
   * - ``skid``
     - ``ff_skid``, 4-bit entries
     - unbounded, abc pdr
     - the same, and full throughput
   * - ``slots-order``
     - ``ff_seq_slots``, 8 slots
     - unbounded, abc pdr
     - slot ownership, single end, kill wins over a unit end, issue order, close progress
   * - ``slots-counts``
     - ``ff_seq_slots``, 8 slots
     - unbounded, k-induction depth 3
     - completion counts, issued candidate data
   * - ``slots-kill``
     - ``ff_seq_slots``, 8 slots
     - unbounded, abc pdr
     - no candidate is handed to fine sync in the cycle of its kill
   * - ``results``
     - ``ff_dma_results``, queue of 4, ring of 3 entries, 3 slots
     - bounded, depth 18
     - ring order, record after its soft bits, visibility after every response, killed records never visible, truthful ends
   * - ``axi``
     - ``ff_axi_mgr``, 2 writers, 2 reads and 2 writes outstanding, bursts of up to 4 beats
     - bounded, depth 12
     - AW, AR and W in command order, W data from its own client, response routing, outstanding limits, 4 KB pages
   * - ``ring``
     - ``ff_ring``, one antenna, 4 blocks of 16 samples, 2 windows, 10-bit sample index
     - unbounded, k-induction depth 3
     - a window's written words stay in the ring while it is open, completion only after its last sample, and the module's own assertions

FIFO and skid buffer
--------------------

One word is tracked from its push: its value, the number of words ahead of it, and the cycles with ``out_ready_i`` high since it entered. The input holds valid and data until ready, and ``flush_i`` (FIFO only) is free.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``token_in_order``
     - the tracked word leaves with its value when every word ahead of it has left, so no word is lost, duplicated or reordered
   * - ``token_inside``, ``token_progress``
     - the tracked word is still inside, and it leaves within Depth cycles of a ready output (2 for the skid buffer)
   * - ``count_matches``, ``valid_when_held``, ``ready_when_room``
     - ``count_o`` and the flags follow the number of words held, ready from the first edge after reset
   * - ``no_push_when_full``
     - no write is accepted while full
   * - ``stall_kept``
     - a stalled output keeps its valid and data, except across a flush
   * - ``full_throughput``
     - (skid) a ready output in one cycle gives a ready input in the next
   * - ``no_transfer_in_reset``
     - neither side is ready or valid while reset is held
   * - ``drains``
     - (testbench) Depth cycles of a ready output and no input leave the FIFO empty

Candidate slots
---------------

The harness keeps its own set of live candidates from ``created_o`` and ``ended_o``, the windows that completed, the candidates handed to fine sync, the closes owed, and totals of created and ended candidates since the job start. Two slots are chosen freely and held, and the candidate created on the first is recorded. The ring answers every open in the next cycle with OK or stale, ``win_complete_i`` and ``win_drop_i`` are free, units end only candidates that were handed to fine sync and are live, at most one unit ends a slot in a cycle, and a job starts or decides only with the slots idle.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``create_only_free``, ``open_only_free``
     - a slot is opened and created only when it holds no candidate, owes no close and has no open in flight
   * - ``end_only_live``, ``kill_only_live``, ``reported_is_end``
     - every created candidate ends at most once, and only while live
   * - ``kill_wins``
     - a killed slot ends in that cycle and never as reported, whatever a unit ends for it
   * - ``close_only_owed``, ``close_progress``
     - closes go only to slots ended by a kill or by fine sync, and a close owed for more than a cycle is sent in the next cycle
   * - ``issue_after_complete``, ``issue_once``
     - a candidate is offered only after its window completed, and handed over once
   * - ``issue_in_order``
     - of the two chosen slots, the one whose window completed first (or in the same cycle with the lower slot) is handed over first
   * - ``issue_data``
     - the candidate handed over on the first chosen slot is the one created on it
   * - ``counts_created``, ``counts_ended``, ``counts_balance``
     - CREATED counts every creation, the five end counts add up to every end, and CREATED equals their sum plus the live candidates while no count saturates, so at every completion decision (no live candidate) the counts add up
   * - ``idle_at_decision``
     - no candidate is live when the job decides its completion
   * - ``issue_not_killed``
     - no candidate is handed to fine sync in the cycle its slot is killed

The window bounds, coarse timing and coarse CFO of ``create_cand_i`` are held at zero, because the store is a plain register array and the remaining fields tell candidates apart. ``slots-counts`` needs the harness to state that its live set, completed set and open answer agree with the module's flops, that the age matrix orders every pair of queued slots and picks at most one, and that the store holds the recorded candidate. These invariants are proved with it.

Result DMA
----------

The harness plays the CSR ring registers (RES_SIZE 3, RES_PI advanced by ``res_pi_advance_o``, RES_CI advanced by firmware behind RES_PI), the soft-bit writer and the AXI4 manager. The soft-bit writer issues four bursts under the tag of its start, reports its last beat once, and goes idle only after its bursts or after a stop. The manager takes one command per cycle, keeps at most four writes outstanding, and answers them in command order, a record only after its last beat. Each cell carries its slot and a sequence number, and completions are offered only when no cell is held. A slot holds one candidate at a time, and a cell is offered only while no completion waits. Cell slots are limited to 0 to 2.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``write_in_ring``, ``record_in_ring``
     - soft bits and records are written only to entries that firmware has released, and soft bits start only when the entry after theirs is free
   * - ``record_after_soft``
     - a cell record is written after the OKAY responses of all four soft-bit bursts of the same candidate, with none outstanding
   * - ``visible_after_responses``
     - RES_PI advances past an entry only when its last record write returned OKAY, no write to the entry is outstanding, and for a cell record its four soft-bit bursts returned OKAY
   * - ``visible_is_live``
     - a cell record becomes visible only for a candidate that is still held and not killed in that cycle, so a killed record never becomes visible
   * - ``reported_at_visibility``, ``end_once``, ``end_code``
     - EndReported is given exactly when a cell record becomes visible and names its slot, and every end is for a held candidate that is not being killed
   * - ``completion_after_cells``
     - a completion becomes visible with ``cmpl_done_o`` and only after every cell accepted before it has ended, so it never passes a cell record of its job
   * - ``cell_event``
     - ``ev_cell_o`` and ``ev_job_done_o`` mark exactly the visible cell records and completions

AXI4 manager
------------

The harness keeps the write commands in the order they were taken, with their client, tag, length and address, and the read commands likewise. Clients hold commands until ready, bursts are at most 4 beats and stay inside a 4 KB page, and every data word names its client and counts its beats. The subordinate answers B only after both the address and the last beat of a burst, and R only for an accepted read.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``aw_in_order``, ``ar_in_order``
     - addresses go out in command order with the command's address and length, ID 1 for writes and 0 for reads, INCR
   * - ``w_in_order``
     - W beats follow the commands in order, carry the owning client's data in its own order, WLAST on the last beat only, all strobes set
   * - ``w_ahead_bounded``, ``writes_bounded``, ``reads_bounded``
     - W runs at most the limit of bursts ahead of AW, and writes and reads outstanding stay within their limits
   * - ``aw_in_page``, ``ar_in_page``
     - no burst crosses a 4 KB boundary
   * - ``response_routed``
     - each B reaches the client and tag of its command in the next cycle, and no response is made up
   * - ``read_beats_in_order``
     - read beats reach the client in the order they arrived
   * - ``quiet_in_reset``
     - no valid or ready on the bus and no command taken while reset is held

The manager is proved with ``MaxReads`` and ``MaxWrites`` at 2. The block uses 4.

Capture ring
------------

The ring is proved with a package derived from ``ff_pkg`` at build time: 16-sample blocks, 4 blocks, 2 windows and a 10-bit sample index. The derivation fails when a replaced line is not found. ``ff_ring_read`` is read from a copy in which ``$stable(x)`` is written ``x == $past(x)``. The testbench uses the same derived package. One window slot and one ring word address are chosen freely. The harness reads the window state and the word writes inside the ring, and records the absolute word last written at that address. The proof is unbounded, by k-induction of depth 3 with the invariants of the second table, so it holds in every state reachable from reset under the assumptions below, across any number of gaps, restarts and wraps of the 10-bit index.

Samples arrive at most every second cycle, and indices only go forward, by less than 200 at a time, so a jump can pass the ring length of 64 samples and restart the ring. The timebase is a free input, except that a window opens within 256 samples (a quarter of the 10-bit index range) of its low bits, as the ring asserts. The ring may therefore expire in any cycle without a sample in its input stages, and any sample may restart it, which covers every timing of a long stop. ``dec_stages_i`` is tied to 0, because a change of it acts through the same expiry. Windows span less than the ring and open within 128 samples of the stream, ahead of it or behind it, from the first cycle after reset. Nothing else restricts where a window opens, so the proof includes windows that start behind the first sample after reset and windows opened after a gap over samples that the gap skipped, including those between the write index and the received index. The stream runs at most 256 samples past the last sample of an open window. This stands in for the 2^31 samples within which the 32-bit index compares keep their meaning, because a window held while gaps skip its blocks would otherwise see the 10-bit compares turn around.

Reads go to held windows and stay inside them, with the length of a request counted without wrapping the index. A request that waits for the read engine is presented unchanged until it is taken, and its slot is not opened again meanwhile, because a slot is opened again only after its candidate has ended, when no unit requests reads for it. A harness that compared the end of a request in the wrapped index let a request of 128 beats or more pass the write index, which ``a_read_behind_write_index`` reports. The bounded proof of depth 14 never reached a held window, and an abc pdr run found the case at step 21.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``window_intact``
     - while the chosen window is open, and either completed or not bad, every one of its words below the write index is the word last written at its address, so no held block is overwritten without dropping the window and no window is served stale
   * - ``complete_written``
     - a window completes only after its last sample is below the write index
   * - ``no_beat_after_end``
     - a cycle after the chosen window ended, and while it stays closed, no read beat for its slot

The invariants are immediate assertions in the harness and are proved with the properties. They read the ring's flops, including those of its read engine and output FIFO.

.. list-table:: Invariants of the ring proof
   :header-rows: 1
   :widths: 26 74

   * - Invariant
     - Statement
   * - ``inv_stream``
     - the harness's last index and sample register agree with the ring's input stage and expected index unless the ring has expired since its last sample, and a registered sample obeys the stream rules
   * - ``inv_received``
     - the received index, the expected index and the current block agree once the event stage is empty, and every stored exponent is zero
   * - ``inv_write_index``
     - the write index is the received index rounded down to a word
   * - ``inv_slots``
     - no slot is valid before the first sample, every valid slot holds a block of its own low bits, and the latest received block is stored
   * - ``inv_stored_word``
     - the watched address holds the word of the block stored in its slot when that block is valid and not bad, and the word lies below the write index or the block is not the latest
   * - ``inv_window_shape``
     - an open window ends at or after its first sample, spans less than the ring, keeps its span register, and is completed only after a sample was received
   * - ``inv_window_near``
     - the last sample of an open window lies from 256 samples behind the write index to 447 ahead of it, and before the first sample after a reset or an expiry is received, the window's first sample lies from 128 before the harness's next index to 127 after it, or from 328 before it while that sample is in the ring's input or event stage
   * - ``inv_window_blocks``
     - every block of an open window that is neither completed nor bad, up to the latest received block, is stored and not bad
   * - ``inv_held_blocks``
     - every block of a held window is stored, and its last sample is below the write index
   * - ``inv_reader``
     - a request in progress has beats left, and while its slot is open, the window is held and the rest of the request lies inside it
   * - ``inv_requests``
     - a waiting request for an open slot names a held window and lies inside it
   * - ``inv_fifo``
     - the output FIFO's count is at most 4 and its pointers differ by its count
   * - ``inv_beats``
     - every beat in the read pipeline and the output FIFO belongs to the request in progress, and a beat is held for a closed slot only in the cycle its end cancels the request

The module's own assertions are part of the proof, among them that no read is issued beyond the write index or for a window that is not open, and that every valid slot holds one of the 4 blocks up to the last received one (``a_slot_recent``), which keeps a stored block number from being taken for a later block of the same number. A completed window is marked bad by a later bad sample anywhere in a block it covers. This has no effect, because a completed window is not evaluated again, so the intact check applies to completed windows whether marked or not.

Each proved statement is also a concurrent assertion of the testbench, invariants included. The testbench releases a window before the stream would run more than 256 samples past it, holds back opens on the slot of a waiting request, and fails when no window is opened after a gap between the write index and the received index or the ring never expires. Its timebase moves on with the stream index, by the index step of each sample, so that its low bits equal the harness's next index, and it jumps by 2^30 about once in 1,000 cycles. In the last run it completed 102 windows, dropped 282, read 350 beats, opened 2 windows in that place and saw 6 expiries.

A copy of the ring that does not empty the slots of skipped blocks failed the induction at ``a_slot_recent``, and a bounded run of depth 14 found the assertion failing at step 9, so the case is reachable. The proof was also run against two copies of the ring, each with one fault that lets a window over skipped samples complete: one without the marking of open windows that a gap meets, and one without the marking of a block whose last samples a gap skips. Both failed the induction. A bounded run of depth 12 without the invariants found ``window_intact`` failing at step 6 on each, so both faults are reachable. These runs are not part of the target.

Results
-------

Every proof and testbench passed in the last run of ``make -j2 formal``, the job count of CI, in 6.5 minutes of wall time on a machine shared with other jobs. The proof times below are from that run. On the same machine and at the same job count, the run before the ring proof became unbounded took 7.3 minutes, with the bounded ring proof at 197 s.

.. list-table:: Results of ``make -j2 formal``
   :header-rows: 1
   :widths: 22 12 66

   * - Proof or testbench
     - Result
     - Kind and time
   * - ``fifo-depth2/3/4``, ``skid``
     - PASS
     - unbounded, 1 to 5 s each
   * - ``slots-order``
     - PASS
     - unbounded, 38 s
   * - ``slots-counts``
     - PASS
     - unbounded, k-induction depth 3, 242 s
   * - ``slots-kill``
     - PASS
     - unbounded, 6 s
   * - ``results``
     - PASS
     - bounded, depth 18, 178 s
   * - ``axi``
     - PASS
     - bounded, depth 12, 96 s
   * - ``ring``
     - PASS
     - unbounded, k-induction depth 3, 189 s
   * - the six testbenches
     - PASS
     -

The ring's expiry, its decimation input, the emptying of skipped slots and the rule that a window opens near the timebase came after that run. With all of them ``make formal-ring`` passed on its own in 154 s, and ``make formal-sim-ring`` passed. The other proofs and testbenches were not run again.

What is not covered
-------------------

- The bounded proofs hold only for the stated number of cycles from reset. For the result DMA this reaches one cell record from its measurement result to RES_PI (at cycle 15 in a cover run), completions and kills around it, but not two cell records in flight.
- The ring proof keeps the watched word modulo the 10-bit index, so it cannot tell a block from the block 2^10 samples later. ``a_slot_recent`` closes that gap for stored blocks, and ``test-ring`` runs the case in the full ring over 2^20 laps.
- The result DMA proof abstracts the soft-bit writer and the manager. ``ff_dma_soft``, ``ff_dma_build`` and ``ff_dma_fetch`` are not proved, and the result DMA's own assertions are checked only in its testbench.
- The manager proof does not check the data of bursts longer than 4 beats or limits of 4 outstanding.
- The ring proof checks the identity of written words, not their sample lanes, and does not cover two antennas.
- No proof covers a real 32-bit sample index wrapping, the sequencer's job state and tracking schedule, or the units of the datapath.
- The search path has no proof. None covers the candidate manager's rule that an entry in flight or awaiting a retry is never replaced, the return of outcomes by entry tag, or the sequencer's dispatch and duplicate checks.
