Formal verification
===================

The proofs cover the places where a fault hides most easily from random simulation: the queues of the common cells, the ownership of the candidate slots, the order in which results become visible, the bursts of the AXI4 manager and the windows of the capture ring. Each proof is a harness in ``dv/formal`` that instantiates one RTL module at a small size, constrains its inputs to what the neighbouring units guarantee, keeps reference state from the ports (and from internal state where its section says so), and states the properties as immediate assertions that Yosys accepts. SymbiYosys reads the RTL with ``read_slang``. The module's own assertions are read in the same pass and are proved with the harness, except in the result DMA proof, where the bound is spent on the harness alone.

Every property is also written as a concurrent assertion in a Verilator testbench (``tb_formal_*.sv`` beside each harness). The testbench drives the harness with random stimulus under the same assumptions, which the harness then checks as assertions, so a stimulus that leaves the assumptions fails. Each testbench runs 4,000 to 20,000 cycles with an asynchronous reset in the middle, and fails when its stimulus never reaches the events it is meant to check.

Running
-------

``make formal`` runs every proof and every testbench and prints one line for each. A proof line gives PASS, the kind of proof (unbounded with abc pdr, unbounded by k-induction with its depth, or bounded with its depth), the solver and the run time. Any result other than PASS from SymbiYosys is a FAIL, including an error, a time-out and an undecided induction. The target fails on any FAIL or on a missing line. Work directories and logs are written to ``build/formal``.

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
     - bounded, depth 14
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

The ring is proved with a package derived from ``ff_pkg`` at build time: 16-sample blocks, 4 blocks, 2 windows and a 10-bit sample index. The derivation fails when a replaced line is not found. ``ff_ring_read`` is read from a copy in which ``$stable(x)`` is written ``x == $past(x)``. The testbench uses the same derived package. One window slot and one ring word address are chosen freely. The harness reads the window state and the word writes inside the ring, and records the absolute word last written at that address.

Samples arrive at most every second cycle, and indices only go forward, by less than 200 at a time, so a jump can pass the ring length of 64 samples and restart the ring. Windows span less than the ring and open within 128 samples of the stream, ahead of it or behind it, from the first cycle after reset. Reads go to held windows and stay inside them. Nothing else restricts where a window opens, so the proof includes windows that start behind the first sample after reset and windows that start between the write index and the last received sample after a gap. A ring that judges opens by the write index and has no restart lets both kinds complete although their samples were never written. Run at depth 26 against such a ring with jumps below 16, the harness fails ``window_intact`` at step 4 on the first kind, and at step 14 on the second when the first kind is assumed away. Step 14 lies one beyond the depth of ``formal-ring``, and the same harness at depth 16 passes on the shipped ring in 717 s, a run that is not part of the target.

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
     - (testbench) no read beat for the chosen slot a cycle after its window ended

The module's own assertions are part of the proof, among them that no read is issued beyond the write index or for a window that is not open. A completed window is marked bad by a later bad sample anywhere in a block it covers. This has no effect, because a completed window is not evaluated again, so the intact check applies to completed windows whether marked or not.

Results
-------

Every proof and testbench passed in the last run of ``make formal``, which ran them one at a time in 19.6 minutes of wall time on a machine shared with other jobs. The proof times below are from that run.

.. list-table:: Results of ``make formal``
   :header-rows: 1
   :widths: 22 12 66

   * - Proof or testbench
     - Result
     - Kind and time
   * - ``fifo-depth2/3/4``, ``skid``
     - PASS
     - unbounded, 3 to 14 s each
   * - ``slots-order``
     - PASS
     - unbounded, 96 s
   * - ``slots-counts``
     - PASS
     - unbounded, k-induction depth 3, 194 s
   * - ``slots-kill``
     - PASS
     - unbounded, 6 s
   * - ``results``
     - PASS
     - bounded, depth 18, 191 s
   * - ``axi``
     - PASS
     - bounded, depth 12, 127 s
   * - ``ring``
     - PASS
     - bounded, depth 14, 379 s
   * - the six testbenches
     - PASS
     -

What is not covered
-------------------

- The bounded proofs hold only for the stated number of cycles from reset. For the result DMA this reaches one cell record from its measurement result to RES_PI (at cycle 15 in a cover run), completions and kills around it, but not two cell records in flight. For the ring, a word of a good window is first written after 8 contiguous samples, about 20 cycles, so the depth of 14 covers opens, stale answers, restarts and bad marking but not a written or completed good window, nor a window opened between the write index and the received index after a gap. ``window_intact`` and ``complete_written`` rest on the testbench there, which completes and drops a few hundred windows at the same size, and on the ring's unit test. An unbounded pdr run of the ring takes more than 10 minutes and is not part of the target.
- The result DMA proof abstracts the soft-bit writer and the manager. ``ff_dma_soft``, ``ff_dma_build`` and ``ff_dma_fetch`` are not proved, and the result DMA's own assertions are checked only in its testbench.
- The manager proof does not check the data of bursts longer than 4 beats or limits of 4 outstanding.
- The ring proof checks the identity of written words, not their sample lanes, and does not cover two antennas.
- No proof covers a real 32-bit sample index wrapping, the sequencer's job state and tracking schedule, or the units of the datapath.
- The search path has no proof. None covers the candidate manager's rule that an entry in flight or awaiting a retry is never replaced, the return of outcomes by entry tag, or the sequencer's dispatch and duplicate checks.
