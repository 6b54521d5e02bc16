Capture ring
============

The capture ring keeps the last 4,096 SSB-rate samples per antenna, 16 blocks of 256, and serves them to fine sync and the demodulator through windows. A window is an absolute range of SSB-rate indices held for one candidate slot. The ring never waits for a reader: when the writer takes over a block that an open window covers, the window is dropped first.

Each antenna has two ``ff_ram_1p`` banks of 256 words by 160 bits, one for the even and one for the odd 8-sample words. Ring word w (the SSB-rate indices 8w to 8w + 7) is held in bank w mod 2 at address (w >> 1) mod 256. Sample i of a word occupies bits 20i + 19 to 20i as ``ff_iq10_t``. Because two consecutive words are always in different banks, an unaligned read of 8 samples takes one word from each bank in the same cycle. Writes are gathered 8 samples at a time and have priority over reads.

A slot table in flops holds, for each of the 16 block slots, the absolute number of the block it holds (index >> 8, 24 bits), the block exponent, a bad flag and a valid flag. Every check against a block compares with this stored number, never with a number derived from the write index, so the ring stays correct after the ingress was stopped for any number of blocks.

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
     - one past the last sample written, a multiple of 8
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

The samples of a word are gathered in a register and written to the bank when the sample in position 7 arrives. ``write_index_o`` then becomes the index after that word. A word that is not completed, because the ingress stopped or skipped samples, is never written. The sequencer must therefore keep the ingress running until the word that contains a window's last sample is complete. A window completes at most 4 cycles after the sample that completes its last word.

A block is marked bad when:

- a sample of the block arrives with ``bad`` set,
- the first sample received in the block is not its first sample, or
- the samples after the last one received in the block are skipped (the next received index is not the expected one and the expected one lies inside the block).

Windows
-------

A window is opened with its slot, first and last index. The ring answers one cycle after the request. The window is stale, and is not opened, when its first block lies at or below the last written block and its slot does not hold it (it was overwritten or never written), or when the block being overwritten in the cycle of the request is one that the window covers. A window may span at most 16 blocks, and the sequencer's windows span at most 6. A window may be opened ahead of the write index, and it then holds nothing until its own samples are written, so a window opened a period ahead is never dropped by the blocks written before it.

An open window is marked bad when it is opened over a block that is already bad, over a block at or below the last written block that is not stored, or when later a bad sample arrives in a block it covers, or a gap in the received indices meets its range. A window completes when ``write_index_o`` has passed its last index. At that moment ``win_complete_o`` pulses if the window is not bad, and ``win_drop_o`` pulses otherwise. A dropped window is closed by the ring. A completed window stays open (held) until it is released or closed, and an overwrite of any block it covers drops it with a ``win_drop_o`` pulse, so a drop can follow a completion but not the other way round. A kill cancels the reads of its slot at once, and a close, release or drop cancels them from the next cycle. A kill does not close the window.

When events meet in one cycle, a drop wins over a completion, and an open in the cycle in which one of the window's blocks is taken over is stale. A slot may be opened only while its window is closed, and not in the cycle in which it is closed or released.

Reads
-----

A read request names the slot, the start index and the number of beats. A beat holds 8 consecutive samples per antenna from start + 8i, with the block exponent of each sample in ``exp`` (a beat that crosses a block boundary carries two exponents) and ``last`` set on the final beat. Starts need not be aligned. The antenna 1 lanes are zero without RX2.

The read engine serves one request at a time. It accepts a request only when it holds no beat, and client 0 wins when both clients request. It then reads one word pair per cycle, except in a cycle with a write, into a 4-entry output FIFO, so a request streams at one beat per cycle while the client is ready. Between two requests the engine is idle for 3 cycles. A request for a slot that is not open, or whose window ends while it is served, ends without further beats, and the beats already in the FIFO are discarded. Reads must stay below the write index, which an assertion checks.

Assertions
----------

The ring checks that a window is opened only on a free slot and spans less than 16 blocks, that no window completes and is dropped in the same cycle, that a release names an open window, that the exponent does not change within a block, that indices do not go backwards, that no read is issued in a write cycle or reaches past the write index, and that a stalled read beat is held.
