Capture ring
============

The capture ring keeps the last 4,096 SSB-rate samples per antenna, 16 blocks of 256, and serves them to fine sync and the demodulator through windows. A window is an absolute range of SSB-rate indices held for one candidate slot. The ring never waits for a reader: when the writer takes over a block that an open window covers, the window is dropped first.

Each antenna has two ``ff_ram_1p`` banks of 256 words by 160 bits, one for the even and one for the odd 8-sample words. Ring word w (the SSB-rate indices 8w to 8w + 7) is held in bank w mod 2 at address (w >> 1) mod 256. Sample i of a word occupies bits 20i + 19 to 20i as ``ff_iq10_t``. Because two consecutive words are always in different banks, an unaligned read of 8 samples takes one word from each bank in the same cycle. Writes are gathered 8 samples at a time and have priority over reads.

A slot table in flops holds, for each of the 16 block slots, the absolute number of the block it holds (index >> 8, 24 bits), the block exponent, a bad flag and a valid flag. Every check against a block compares with this stored number, never with a number derived from the write index. A valid slot always holds one of the 16 blocks up to the last received one, because a gap empties the slots of the blocks it skips and a restart empties them all, so a stored number is never taken for the block 2^24 blocks later.

Besides the write index, the ring keeps the received index, one past the last sample that has been entered in the slot table. The samples between the two lie in the word being gathered.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 26 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - clock
     - gated clock of the ring
   * - ``rst_ni``
     - in
     - reset
     - internal active-low reset
   * - ``sample_valid_i``
     - in
     - level
     - an SSB-rate sample from the ingress, at most one every 2 cycles
   * - ``sample_i``
     - in
     - ``ff_ssb_sample_t``
     - index, exponent, bad flag and one sample per antenna
   * - ``timebase_i``
     - in
     - ``ff_time_t``
     - the timebase of the stream interface, in input samples
   * - ``dec_stages_i``
     - in
     - ``logic [2:0]``
     - D of the active job
   * - ``win_open_valid_i``
     - in
     - pulse
     - open request
   * - ``win_open_i``
     - in
     - ``ff_win_open_t``
     - slot and first and last SSB-rate index of the window
   * - ``win_open_ok_o``
     - out
     - pulse
     - the window was opened, one cycle after the request
   * - ``win_open_stale_o``
     - out
     - pulse
     - the window was refused as stale, one cycle after the request
   * - ``win_close_valid_i``, ``win_close_slot_i``
     - in
     - pulse, ``ff_slot_t``
     - close a window (sequencer)
   * - ``release_valid_i``, ``release_slot_i``
     - in
     - pulse, ``ff_slot_t``
     - release a window after its last read (demodulator)
   * - ``win_complete_o``
     - out
     - ``ff_slot_mask_t``
     - pulse per window whose samples are all written and good
   * - ``win_drop_o``
     - out
     - ``ff_slot_mask_t``
     - pulse per window dropped by overrun or a bad block
   * - ``write_index_o``
     - out
     - ``ff_sidx_t``
     - start of the word being gathered, a multiple of 8 (every sample below it was written or skipped)
   * - ``kill_i``
     - in
     - ``ff_slot_mask_t``
     - cancel the reads of these slots
   * - ``rd_req_valid_i``, ``rd_req_ready_o``
     - in, out
     - ``logic [1:0]``
     - read request handshake per client (0 fine sync, 1 demodulator)
   * - ``rd_req_i``
     - in
     - ``ff_ring_rd_req_t [1:0]``
     - slot, start index and number of 8-sample beats
   * - ``rd_valid_o``, ``rd_ready_i``
     - out, in
     - ``logic [1:0]``
     - read beat handshake per client
   * - ``rd_beat_o``
     - out
     - ``ff_ring_rd_beat_t``
     - the beat, shared by both clients
   * - ``idle_o``
     - out
     - flop
     - no sample, request, read or window event pending

Writing
-------

A sample is registered on entry. The block of a sample is taken over (claimed) when the first received sample of that block arrives, which happens at least 7 samples before the first word of the block is written. At that point the slot's stored block number, exponent, valid flag and bad flag are replaced, and every open window that covers the block previously stored in the slot is dropped. The block about to be overwritten is therefore found from eight parallel range compares against its stored number.

A sample whose index lies 4,096 samples (the ring length) or more after the expected index, or behind it, restarts the ring, and so do the first sample after reset and the first sample after a long stop (see Stops). A restart clears the valid flag of every slot before the sample claims its own, drops every held window and every open window that starts before the sample, and keeps the windows that start at or after it.

A gap is a sample that is not the expected one and does not restart the ring. It takes over every block that it skips, which are the blocks after the last received block and before the block of the new sample, as the writer would have done on its way. The slot of each skipped block b is emptied, and every open window that covers block b − 16 is dropped. A gap skips at most 15 blocks, so the slots are found by 16 parallel compares of slot offsets and the windows by one range compare each.

The samples of a word are gathered in a register and written to the bank when the sample in position 7 arrives. ``write_index_o`` then becomes the index after that word. A word that is not completed, because the ingress stopped or skipped samples, is never written. The sequencer must therefore keep the ingress running until the word that contains a window's last sample is complete. A window completes at most 4 cycles after the sample that completes its last word. A gap or a restart moves ``write_index_o`` to the start of the word of the new sample, so it never trails the received index by more than a word, and the samples it passes over lie in blocks that are bad, skipped or emptied by the restart.

A block is marked bad when:

- a sample of the block arrives with ``bad`` set,
- the first sample received in the block is not its first sample, or
- the samples after the last one received in the block are skipped (the next received index is not the expected one and the expected one lies inside the block), unless the skip restarts the ring.

Windows
-------

A window is opened with its slot, first and last index, and the ring answers one cycle after the request. Search windows are normally opened behind the received index and tracking windows ahead of it. The open is judged against the received index, not the write index. A sample between the write index and the received index will be written with its word unless a gap follows, and such a gap marks its block bad.

The window is stale, and is not opened, when:

- its first block lies at or below the last received block and its slot does not hold it (it was overwritten, or skipped by a gap or a restart),
- a block that the window covers is taken over in the cycle of the request, by its claim or by a gap that skips the block 16 after it, or
- a restart happens in the cycle of the request and the window starts before the restarting sample.

A window may span at most 16 blocks, and the sequencer's windows span at most 6. A window opened ahead of the received index holds nothing until its own samples arrive, so a window opened a period ahead is never dropped by the blocks written before it.

An open window is marked bad when it is opened over a block that is already bad or over a block at or below the last received block that is not stored, or when later a bad sample arrives in a block it covers or a gap in the received indices meets its range. A window completes when ``write_index_o`` has passed its last index, except in the cycle of a restart or an expiry. At that moment ``win_complete_o`` pulses if the window is not bad, and ``win_drop_o`` pulses otherwise. A dropped window is closed by the ring. A completed window stays open (held) until it is released or closed, and an overwrite of any block it covers drops it with a ``win_drop_o`` pulse, so a drop can follow a completion but not the other way round. A kill cancels the reads of its slot at once, and a close, release or drop cancels them from the next cycle. A kill does not close the window.

When events meet in one cycle, a drop wins over a completion, and an open in the cycle in which one of the window's blocks is taken over is stale. A slot may be opened only while its window is closed, and not in the cycle in which it is closed or released.

Stops
~~~~~

The received index stands still while the ingress is stopped, but the timebase (``timebase_i``) runs on, and the ring uses it to tell a long stop from a short one. It keeps the timebase value T and the decimation D_T of the last cycle in which a sample was presented on ``sample_valid_i`` or in which the ring expired. A cycle in which the timebase has reached T + 2^30 (modulo 2^48), or in which ``dec_stages_i`` differs from D_T, ends a long stop:

- A sample presented in such a cycle restarts the ring.
- If no sample was presented in the two cycles before, the ring expires. It empties the slot table, drops every open window with a ``win_drop_o`` pulse, takes the current timebase and D as T and D_T, and returns to its state after reset, so the next sample restarts it and no window is answered stale or completes until then. An open in the cycle of the expiry is judged as after it. ``write_index_o`` keeps its value until the next sample.

The check runs in the cycles in which the ring's clock runs, and the first of them after a gated stretch sees the whole stop, because the timebase difference is not registered. A change of D counts as a long stop because an SSB-rate index of another decimation stands for another input sample. The sequencer starts a job only while the ingress is idle, so every sample arrives under the D it was produced with. The bound of 2^30 input samples is 2^(30 − D) SSB-rate samples. A shorter stop keeps the ring's contents, and the compares below stay exact across it. A stop of a multiple of 2^32 SSB-rate samples is therefore never taken for a continuous stream, and a window opened during a long stop waits for the new samples. A window opened during the stop is itself dropped at the next expiry, 2^30 input samples later, if no sample has arrived by then. The ring measures the stop at its own input, which trails the input samples by the ingress latency of less than 2^12 input samples, so a test should keep its stops at least that far from the bound.

Index wrap
~~~~~~~~~~

The 32-bit SSB-rate index wraps after about 70 seconds at 240 kHz and 19 minutes at 15 kHz, and the 24-bit block number wraps with it. Every order of two indices is taken from the sign of their 32-bit difference, every order of two block numbers from the sign of their 24-bit difference, and every test of whether a window covers a block from the block's offset to the window's first block modulo 2^24. Stored block numbers are compared only for equality. The ring therefore behaves the same across a wrap, provided that every window is opened within 2^30 SSB-rate samples of the current SSB-rate index (timebase >> D). Because a long stop expires the ring, the received index then lies less than 2^31 samples from every window it is compared with.

The sequencer keeps that rule, and the ring asserts it at every open. A tracking window opens at most 32 input samples after its open time, which lies a warm-up and less than one block ahead of the window's first sample. A search window lies within about three burst periods of the timebase, at most 3 × 19,200 × 2^9 SSB-rate samples, because a dispatch whose offset to the period grid lies outside −P_s to 2 × P_s − 1 is refused and the grid stays within one period of the timebase.

Reads
-----

A read request names the slot, the start index and the number of beats. A beat holds 8 consecutive samples per antenna from start + 8i, with the block exponent of each sample in ``exp`` (a beat that crosses a block boundary carries two exponents) and ``last`` set on the final beat. Starts need not be aligned. The antenna 1 lanes are zero without RX2.

The read engine serves one request at a time. It accepts a request only when it holds no beat, and client 0 wins when both clients request. It then reads one word pair per cycle, except in a cycle with a write, into a 4-entry output FIFO, so a request streams at one beat per cycle while the client is ready. Between two requests the engine is idle for 3 cycles. A request for a slot that is not open, or whose window ends while it is served, ends without further beats, and the beats already in the FIFO are discarded. Reads must stay below the write index, which an assertion checks.

Assertions
----------

The ring checks that a valid slot holds one of the 16 blocks up to the last received one, that a window is opened only on a free slot, spans less than 16 blocks and lies within 2^30 SSB-rate samples of timebase >> D, that no window completes and is dropped in the same cycle, that a release names an open window, that the exponent does not change within a block, that no sample index steps back by less than a ring length, that no read is issued in a write cycle or reaches past the write index, and that a stalled read beat is held.

Verification
------------

The testbench ``dv/unit/ring/tb_ff_ring.sv`` writes samples whose values and block exponents are functions of their index, so every beat read is checked against the index it stands for. Its expectations follow the rules of this section. It runs in phases:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Phase
     - Content and checks
   * - reads
     - unaligned reads of two complete windows from both clients across block edges, with random backpressure and writes in between
   * - window ahead
     - a window opened 40 blocks ahead is kept through several wraps of the ring and completes only when its last word is written
   * - wrap
     - a held window is dropped in the cycle its first block is taken over, and a reopen is stale
   * - overrun during a read
     - the drop ends a slow read, and no beat follows it
   * - stale
     - an open in the cycle in which its first block is taken over is stale
   * - bad block
     - a bad sample drops the windows over its block at completion, and a window opened over a bad block later is dropped as well
   * - kill
     - a kill cancels the reads of its slot and leaves the window open
   * - stop for 5 blocks
     - a held window survives a stop shorter than the ring and is dropped exactly when its first slot is taken again
   * - stop for 300 blocks
     - the restart drops a held window and an open window over skipped samples at the first sample, refuses a window over the old blocks as stale, and keeps a window ahead, which completes
   * - behind the stream
     - a window behind the write index completes at once, windows that start in a word being gathered complete with that word, and after a stop inside a word and three skipped blocks a window over a skipped block is stale and windows over the two bad blocks are dropped
   * - reset
     - reset in mid-traffic clears the outputs, then a sample and an open come in the first cycle after it
   * - first sample after reset
     - windows opened before the first sample and starting before it are dropped, and a window opened after it over an earlier block is stale
   * - stop for 2^32 samples
     - the timebase moves 2^32 on while the stream stops, and the stream resumes at the index it stopped at: the expiry drops a held window, a window opened before the first new sample over the old blocks is dropped by it, the same open after it is stale, and a window ahead completes
   * - timebase jump between two samples
     - the same jump between two samples, with no cycle free for an expiry, restarts the ring at the second sample
   * - decimation change
     - a change of ``dec_stages_i`` drops a held window, and its blocks are stale after the next sample
   * - index wrap
     - from 10 blocks before the 32-bit wrap: a window across the wrap opened ahead and one opened behind it, both read in full, a held window dropped when its slot is taken after the wrap, a stale open of an overwritten block, and a stop of 3 × 2^30 samples of both the index and the timebase, which expires the ring and keeps a window opened ahead of the stream before it resumes, although that window lies 2^30 samples behind the last sample in the 32-bit index
   * - gap laps
     - gaps skip the same slot in 2^20 laps of the ring in a row, the first of them drops a held window over the block that the slot held, and a window then opened on the block 2^24 blocks after that one, whose 24-bit number is the same, is stale

The testbench drives ``timebase_i`` at one input sample per cycle from reset and moves it on for the stops. ``make test-ring`` and ``test-ring-min`` run it in Verilator with random initial state and assertions on, and ``test-ring-icarus`` and ``test-ring-icarus-min`` in Icarus. Only ``test-ring`` runs the 2^20 laps, about 4.2 million cycles, and for that reason its build is optimized like the top-level testbenches instead of at ``-O0``, which keeps the run near 15 seconds. The other three run 16 laps (``+gap_laps=16``), which check the emptying of the skipped slot but cannot reach a block number that repeats.

The phases behind the stream, first sample after reset and stop for 300 blocks fail on a ring that judges opens by the write index and has no restart, and the index wrap phase stops there on the assertion against indices that go backwards. On the ring without the timebase and the emptying of skipped slots, the phases stop for 2^32 samples and timebase jump between two samples fail on the drops and the stale answers they expect, the index wrap phase answers the window ahead as stale, and the gap laps phase keeps the held window and opens the window on the repeated block number, which then completes. The formal proof of the ring is described under Formal verification, Capture ring.
