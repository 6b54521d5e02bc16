Register file, AXI4 manager and result DMA
==========================================

The control path connects the block to software. ``ff_csr`` is the APB4 register file. ``ff_dma`` fetches job descriptors, turns each candidate's measurement result and soft bits into a cell record and its soft-bit slot, writes the completion records of the sequencer, and advances RES_PI. Inside it, ``ff_dma_fetch`` reads descriptors, ``ff_dma_build`` forms the cell record fields, ``ff_dma_soft`` writes soft bits, and ``ff_dma_results`` keeps the result ring entries in order and writes the records. ``ff_axi_mgr`` is the only driver of ``m_axi`` and serves these clients. All of it is always on. Register offsets, field positions and widths, reset values and the record and descriptor layouts are named constants in ``ff_regs_pkg``, and ``include/ff_cell_search_regs.h`` carries the same names for software.

Register file
-------------

``ff_csr`` decodes every transfer in its setup phase and completes it in the access phase without wait states. The setup phase registers the read data, the PSLVERR decision and the word address, and the access phase performs the write. A read therefore returns the state of the setup cycle, and a read of TIMEBASE_LO captures bits 47:32 into TIMEBASE_HI in that cycle. ``pready`` comes from a flop that is cleared by reset and set by the first clock edge after it, so a transfer whose setup phase is the first cycle after reset completes without a wait state.

.. list-table::
   :header-rows: 1
   :widths: 22 8 24 46

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, reset
     - free-running clock, internal reset
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4 completer, 12-bit address, 32-bit data
   * - ``ctrl_o``
     - out
     - ``ff_csr_ctrl_t``
     - register contents as levels, ``abort`` as a pulse in the cycle after the write
   * - ``stat_i``
     - in
     - ``ff_csr_stat_t``
     - status levels, event pulses, counter increments, index advances and the timebase
   * - ``ssb_index_i``, ``ssb_offset_o``
     - in, out
     - 6 bits, 20 bits
     - combinational read of the SSB index table (3 index bits without FR2)
   * - ``irq_o``
     - out
     - flop
     - OR of the enabled causes

The register file applies the access rules of the interface specification (Registers, Access rules): reserved bits, counter writes, firmware writes that meet an advance by the block, counter increments per cycle, the cycle in which ``irq_o`` rises and IRQ_RAW bit 3.

AXI4 manager
------------

``ff_axi_mgr`` has one read client and ``NumWriters`` write clients (two in ``ff_dma``). A client hands over a command (address, length, tag) and, for a write, exactly length + 1 data beats. Write commands are taken one per cycle in round-robin order and pushed at once into the AW queue (two entries), a routing queue that steers the W channel to the owning client, and a response queue (four entries each). W data therefore moves as soon as its command is taken, without waiting for the AW handshake, and runs at most four bursts ahead of its address. WLAST is generated from the length. Every write has ID 1 and every read ID 0, so responses return in command order and the response queue names the client and tag of each B. Up to four reads and four writes are outstanding. AW, W and AR are driven from queue flops, and ``r_ready`` and ``b_ready`` are low while in reset.

.. list-table::
   :header-rows: 1
   :widths: 30 8 24 38

   * - Port
     - Dir
     - Type
     - Description
   * - ``rd_cmd_valid_i``, ``rd_cmd_ready_o``, ``rd_cmd_i``
     - in, out, in
     - ``ff_mgr_rd_cmd_t``
     - read burst, address and length
   * - ``rd_beat_valid_o``, ``rd_beat_ready_i``, ``rd_beat_o``
     - out, in, out
     - ``ff_mgr_rd_beat_t``
     - read data with ``error`` (SLVERR or DECERR) and ``last``
   * - ``wr_cmd_valid_i``, ``wr_cmd_ready_o``, ``wr_cmd_i``
     - in, out, in
     - ``ff_mgr_wr_cmd_t`` per client
     - write burst, address, length and tag
   * - ``wr_data_valid_i``, ``wr_data_ready_o``, ``wr_data_i``
     - in, out, in
     - ``ff_mgr_data_t`` per client
     - write data, taken only for the client whose burst is next on W
   * - ``wr_rsp_valid_o``, ``wr_rsp_o``
     - out
     - pulse per client, ``ff_mgr_wr_rsp_t``
     - write response with the command's tag and ``error``
   * - ``bus_error_o``
     - out
     - pulse
     - one per erroneous response
   * - ``idle_o``
     - out
     - level
     - nothing queued or outstanding
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 manager port of the block

A command reaches AW in the cycle after it is taken, and its first data beat reaches W two cycles after the client offers it. A response reaches its client in the cycle after the B or R handshake. The manager cannot tell a response to a transaction issued before a reset from a new one, so it must be reset together with the memory system or while ``idle_o`` is high (interface specification, Abort, enable and reset). Its assertions flag a B or R response that arrives with nothing outstanding. Each R beat and each B with SLVERR or DECERR counts once in CNT_BUS_ERROR, so a descriptor read with eight failed beats counts eight. When a failed read beat and a failed write response meet in one cycle, ``bus_error_o`` gives the second one in a later cycle.

Descriptor fetch
----------------

``ff_dma_fetch`` takes one fetch request at a time, reads the 128 bytes at JOB_BASE + 128 × index in one burst of eight beats, and holds the descriptor on ``desc_o`` until ``desc_ready_i``. ``desc_error_o`` is set when any beat returned SLVERR or DECERR, and ``desc_word0_ok_o`` when the first beat, which holds word 0, returned OKAY. Words of a failed beat are not valid. After a completion write has failed no further fetch request is accepted. Because only one descriptor is prefetched, the read side never has more than one burst outstanding in this block.

Cell records
------------

``ff_dma_build`` takes one measurement result at a time and holds its record fields. It forms TIMING in four registered steps, one add each. The fine timing n is an SSB-rate index modulo 2^32. With t = timebase >> D taken when the result is accepted, the extended index is N = t + d, where d is n − t modulo 2^32 read as a signed number, and TIMING = ((N << D) − G(D)) modulo 2^48, with G(D) from ``ff_ingress_pkg::group_delay``. N is formed by the functions ``index_side`` (the borrow and the sign of n minus the low word of t, registered) and ``index_high`` (the high word of t moved by the two) of ``ff_pkg``, which the measurement engine uses for its epochs. CFO is the fine-sync CFO plus the DMRS residual CFO, sign-extended to 32 bits. The other fields are copied, with the index fields as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 22 14 30

   * - Candidate
     - SSB_INDEX
     - INDEX_FULL
     - HALF_FRAME
   * - tracking (``cand.tracking``)
     - ``cand.ssb_index``
     - 1
     - i_SSB bit 2 when L_max is 4, else 0
   * - search, L_max 4
     - i_SSB bits 1:0
     - 1
     - i_SSB bit 2
   * - search, L_max 8
     - i_SSB
     - 1
     - 0
   * - search, L_max 64
     - i_SSB
     - 0
     - 0

RASTER_POINT is the entry of ``slot_points_i`` for the result's slot, taken when the result is accepted.

Result ring
-----------

``ff_dma_results`` keeps up to four result ring entries between allocation and RES_PI in a queue in ring order. An entry is allocated when its writing starts, which is when its soft bits begin for a cell record and when the record writer takes it for a completion. A waiting completion goes ahead of a waiting cell. The next index is RES_PI when no live entry is queued, else the index after the youngest live entry, and it is allocated only while the index after it differs from RES_CI. A record that waits for room raises ``result_wait_o``, and ``ev_result_full_o`` pulses in the first cycle of each wait.

A candidate's soft bits are taken only after its measurement result has been taken and its entry allocated. The DMRS detector hands its result on before its first soft-bit beat and the measurement engine does not wait for soft bits, so the order cannot deadlock. Each beat becomes 16 sign-extended bytes, value 0 in the lowest byte. The 54 beats go out in four INCR bursts of 16, 16, 16 and 6 beats at SOFT_BASE + 1,024 × index + 256 × b, and the address of each burst is issued when its first beat has arrived, so a slow stream never holds an unfilled burst open. When every soft-bit response has returned, the record writer sends the record as one burst of four beats to RES_BASE + 64 × index, and the next candidate's soft bits may start while that record's response is outstanding. Records and completions share one write client, so they reach memory in allocation order.

The oldest queued entry becomes visible when its record response has returned. In that cycle ``res_pi_advance_o`` is high, together with ``ev_cell_o`` and an EndReported on ``end_o`` for a cell record, or ``ev_job_done_o`` and ``cmpl_done_o`` for a completion.

Kills and bus errors
--------------------

A kill removes every queued or held record of the killed slots. Writes already issued complete, which includes a burst whose address was already offered to the manager and a record whose write had begun. A burst whose soft-bit beats stop is padded with zero bytes, because an issued burst must carry all its beats. The entry is allocated again to the next record, and the same write ID keeps the new writes behind the old ones. A record whose slot is killed in the cycle it would become visible does not become visible and emits no end.

A failed soft-bit or record write ends its candidate with EndAborted on ``end_o`` and ``rec_bus_error_o`` with the slot, and the rest of that candidate's soft bits is read and discarded. Records younger than a killed or failed one whose writes have started cannot become visible in ring order, because their soft-bit slots follow the freed entry. Each of them ends with EndAborted unless its slot is killed first. In the abort and bus-error flows of the sequencer all of them are killed, so this case is seen only when a single candidate behind others is killed. Aborted ends are emitted oldest first in cycles without a reported end. A completion is never allocated while a live cell record is queued, so it can never be caught behind a dead one. The completion of a job ended by a bus error therefore goes to the first entry that RES_PI has not passed.

A failed completion write raises ``cmpl_fatal_o`` once. From then on nothing is allocated, nothing becomes visible and no fetch is accepted, measurement results and soft bits are taken and discarded so that no unit stalls, and only a reset leaves the state. Writes and reads already issued complete, and ``idle_o`` then rises, so STATUS.IDLE can tell firmware when a reset leaves no response in flight.

Ports of the result DMA
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, reset
     - free-running clock, internal reset
   * - ``ctrl_i``, ``job_i``, ``timebase_i``
     - in
     - ``ff_csr_ctrl_t``, ``ff_job_par_t``, ``ff_time_t``
     - ring registers, job parameters, timebase
   * - ``fetch_valid_i``, ``fetch_ready_o``, ``fetch_index_i``
     - in, out, in
     - ``ff_ring_index_t``
     - descriptor fetch request
   * - ``desc_valid_o``, ``desc_ready_i``, ``desc_o``
     - out, in, out
     - ``ff_descriptor_t``
     - fetched descriptor
   * - ``desc_error_o``, ``desc_word0_ok_o``
     - out
     - levels with ``desc_valid_o``
     - any beat failed, word 0 valid
   * - ``cmpl_valid_i``, ``cmpl_ready_o``, ``cmpl_record_i``
     - in, out, in
     - ``ff_record_t``
     - completion record, taken when its last beat is written
   * - ``cmpl_done_o``, ``cmpl_fatal_o``
     - out
     - pulses
     - completion visible, completion write failed
   * - ``meas_valid_i``, ``meas_ready_o``, ``meas_i``
     - in, out, in
     - ``ff_meas_res_t``
     - measurement result of a candidate
   * - ``soft_valid_i``, ``soft_ready_o``, ``soft_i``
     - in, out, in
     - ``ff_soft_beat_t``
     - 54 soft-bit beats per candidate
   * - ``kill_i``
     - in
     - ``ff_slot_mask_t``
     - kill pulse, one bit per slot
   * - ``slot_points_i``
     - in
     - ``ff_points_t``
     - raster point of each slot's candidate, from the sequencer
   * - ``end_o``
     - out
     - ``ff_end_t``
     - EndReported or EndAborted, at most one per cycle
   * - ``rec_bus_error_o``, ``rec_bus_error_slot_o``
     - out
     - pulse, ``ff_slot_t``
     - a soft-bit or record write failed, with the aborted end of that slot
   * - ``res_pi_advance_o``, ``ev_cell_o``, ``ev_job_done_o``
     - out
     - pulses
     - RES_PI advance and its cause events
   * - ``result_wait_o``, ``ev_result_full_o``
     - out
     - flop, pulse
     - a record waits for room in the result ring
   * - ``inc_bus_error_o``
     - out
     - pulse
     - CNT_BUS_ERROR increment
   * - ``idle_o``
     - out
     - level
     - nothing held, queued or outstanding
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 manager port

``end_o``, ``res_pi_advance_o``, ``cmpl_done_o`` and the cause events depend combinationally on ``kill_i`` so that a same-cycle kill wins. ``fetch_ready_o``, ``meas_ready_o`` and ``soft_ready_o`` are low while in reset. A record's fields are ready five cycles after its measurement result is taken. With a memory that answers every handshake at once, RES_PI advances 14 cycles after the candidate's last soft-bit beat (``test-dma-latency``).

Verification
------------

The unit tests run in Verilator through the Makefile, and the register file test also runs in Icarus in both builds. The DMA testbench plays the sequencer, the DMRS detector, the measurement engine and the firmware, against an AXI4 memory model with random backpressure and latency on every channel, error injection, and checks of the burst rules, the four-write limit, W ahead of AW and the record-after-soft-bits order. A write lands in the model's memory only when its response is handed over, so a record that became visible early would be seen with stale contents.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``test-csr``, ``test-csr-icarus``, ``test-csr-icarus-min``
     - reset values, access types and field masks of every register, every PSLVERR case, W1C and counter clear with a same-cycle event, counter saturation (by forcing a counter near its limit), TIMEBASE capture, interrupt line, ring index advance, ``ctrl_o`` mapping, SSB table, reset in mid-access and an access in the first cycle after reset
   * - ``test-regs-header``
     - the header compiled with ``-Wall -Werror`` against the package, every name and value, no name missing or extra
   * - ``test-dma``
     - records and soft bits of about 140 candidates against independently computed contents, ring order, completions, four writes outstanding, descriptor fetches in between
   * - ``test-dma-fetch``
     - 60 descriptors with SLVERR and DECERR on chosen beats
   * - ``test-dma-full``
     - result rings of 3 and 2 entries with slow firmware, ``result_wait_o`` and its pulses, no write to an entry firmware has not released
   * - ``test-dma-error``
     - failed soft-bit and record writes, failed descriptor reads, a failed completion write and the stop that follows with ``idle_o`` high 200 cycles later, CNT_BUS_ERROR increments
   * - ``test-dma-kill``
     - random kills and aborts, kills of a record with a younger one behind it, kills swept across the cycle a record becomes visible and the cycle the next entry is allocated
   * - ``test-dma-reset``
     - reset in mid-traffic, no valid in reset, a fetch in the first cycle after reset, traffic afterwards
   * - ``test-dma-latency``
     - the same checks with a memory that answers at once

Twenty-one one-line faults were applied by hand to copies of the DMA RTL, seven to the register file and seven to the header and package, and each was run against these tests. All faults in the register file, header and package were caught. Of the DMA faults four survive: an L_max comparison that differs only for the malformed code 3, a burst address issued one beat earlier (still legal), a looser outstanding-write compare that the four-entry queues already bound, and the completion guard against live cell records, which no sequencer following the interface specification can reach. The block runs in every top-level test, and its result ring logic (``ff_dma_results``) and the AXI4 manager have bounded proofs in ``make formal`` (Formal verification, Result DMA and AXI4 manager).
