Interface specification
=======================

The cell search block ``ff_cell_search`` takes the digital front end's sample stream on an AXI4-Stream port, is controlled over APB4, and reads job descriptors and writes result records and PBCH soft bits through a 128-bit AXI4 manager. Firmware places jobs in a descriptor ring in memory and advances the job producer index. The block fetches each job, processes it, writes one cell record per reported cell and one completion record per job into the result ring, and raises a level interrupt. Everything runs on one clock with one active-low asynchronous reset.

This document specifies what is visible at the ports, in the registers and in memory. Internal structure is described in the microarchitecture specification.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 50

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - clock
     - 368.64 MHz clock
   * - ``rst_ni``
     - in
     - reset
     - asynchronous active-low hard reset
   * - ``test_mode_i``
     - in
     - static
     - forces every clock gate open and bypasses the reset synchronizer, for scan; low in functional operation
   * - ``s_axis_req_i``
     - in
     - ``ff_axis_req_t``
     - sample stream ``tvalid`` and ``tdata`` (128 bits, 64 bits without RX2)
   * - ``s_axis_rsp_o``
     - out
     - ``ff_axis_rsp_t``
     - ``tready``
   * - ``apb_req_i``
     - in
     - ``ff_apb_req_t``
     - APB4 completer request, 12-bit address, 32-bit data
   * - ``apb_rsp_o``
     - out
     - ``ff_apb_rsp_t``
     - ``pready``, ``prdata``, ``pslverr``
   * - ``m_axi_req_o``
     - out
     - ``ff_axi_req_t``
     - AXI4 manager request channels (AW, W, AR, and B and R ready)
   * - ``m_axi_rsp_i``
     - in
     - ``ff_axi_rsp_t``
     - AXI4 manager response channels (B, R, and AW, W and AR ready)
   * - ``irq_o``
     - out
     - level
     - OR of the enabled interrupt causes

The bus structs are type parameters of the top level (``axis_req_t``, ``axis_rsp_t``, ``apb_req_t``, ``apb_rsp_t``, ``axi_req_t``, ``axi_rsp_t``), with defaults from ``ff_pkg``. The build options are fields of the configuration struct ``ff_cfg_t`` (parameter ``Cfg``).

.. list-table:: Build options
   :header-rows: 1
   :widths: 12 88

   * - Option
     - Effect when removed
   * - RX2
     - ``tdata`` narrows to 64 bits and the second antenna datapath is removed
   * - FR2
     - only 15 and 30 kHz subcarrier spacing, SSB index table of 8 entries
   * - TRACK
     - a tracking descriptor completes with status unsupported

The default build has all three options. The reduced build removes all three and is selected by the define ``FF_BUILD_MIN``.

Sample stream
~~~~~~~~~~~~~

Each beat carries two consecutive complex samples per antenna. Antenna 0 occupies ``tdata[63:0]`` and antenna 1 ``tdata[127:64]``. Within an antenna, the earlier sample is in bits 31:0 and the later in bits 63:32. Each sample holds I in its low 16 bits and Q in its high 16 bits, as signed two's complement.

``tready`` is high in every cycle in which the block is out of reset, so the stream is never stalled. The stream must carry the input rate of the active job, 256 × SCS × 2^D samples per second and antenna (two samples per beat), which is at most one beat every three cycles. The block sustains that rate and absorbs bursts of up to 8 back-to-back beats around it.

A beat that finds the input FIFO full is dropped, and so is every later beat until the FIFO has drained and the ingress can take the next beat at once. Every dropped beat increments the drop counter, sets cause BEAT_DROP and marks bad the capture ring block that it would have filled. When the stream returns to the job's input rate after a burst, every beat dropped after the last beat of the burst arrives less than 7 × R + 23 cycles after that beat, where R is the beat interval at the highest input rate of the job's D. At that rate this bounds the number of beats dropped after the burst as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - D
     - R, cycles
     - beats dropped after the burst, at most
   * - 0
     - 12
     - 8
   * - 1
     - 6
     - 10
   * - 2 to 6
     - 3
     - 14

Once the first beat after the drops has been taken, no beat is dropped while the stream keeps the job's rate, and bursts of up to 8 back-to-back beats are absorbed again.

The timebase counts input samples from reset: beat number b (counting from 0 after reset) carries input samples 2b and 2b+1. Dropped beats advance the timebase. The timebase is 48 bits wide and is readable in TIMEBASE_LO and TIMEBASE_HI. All timing in descriptors and records is in input samples of this timebase.

APB4
~~~~

Every register is 32 bits at a word-aligned address. A transfer completes with one wait state or none. ``pstrb`` must be all ones on a write. ``pprot`` is ignored. PSLVERR is signalled, and the access has no effect, for:

- an address that is not in the register map, or not word-aligned,
- a write to a read-only register,
- a write with ``pstrb`` not all ones,
- a write to a configuration register that is locked (see the register map) while CTRL.ENABLE is set or STATUS.ACTIVE is set,
- a write of an out-of-range value to JOB_SIZE, RES_SIZE, JOB_PI, RES_CI, JOB_CI or RES_PI, where the whole written word is checked, so a set reserved bit is out of range,
- an access to SSB_TABLE entries 8 to 63 in a build without FR2.

A read returns zero in ``prdata`` when PSLVERR is signalled.

AXI4 manager
~~~~~~~~~~~~

The manager uses INCR bursts of 16-byte beats (``size`` 4), never crosses a 4 KB boundary, and has up to 4 read and 4 write transactions outstanding. Write data never precedes its address by more than the outstanding limit. ``cache`` is 4'b0011, ``prot`` 3'b000, ``lock``, ``qos`` and ``region`` are zero. Read IDs are 0 and write IDs are 1. All ``strb`` bits are set. The manager accepts any delay and backpressure on every channel. Its response handling is given under Errors.

Registers
---------

Access types: RO read-only, RW read-write, W1C write one to clear, WO write-only (reads return zero), WC any write clears. "Locked" registers are writable only while CTRL.ENABLE is clear and STATUS.ACTIVE is clear.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4646_4353
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - see fields
     - [0] RX2, [1] FR2, [2] TRACK, [15:8] SSB table length (64 or 8), [23:16] minor version 0x00, [31:24] major version 0x01
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE (RW), [1] ABORT (WO, write 1 requests an abort)
   * - 0x00C
     - STATUS
     - RO
     - 0x0000_0010
     - [0] ACTIVE, [1] PREFETCHED, [2] FATAL, [3] RESULT_WAIT, [4] IDLE, [31:16] JOB_ID of the active job
   * - 0x010
     - JOB_BASE_LO
     - RW locked
     - 0
     - [31:7] job ring base address bits 31:7 (bits 6:0 read zero)
   * - 0x014
     - JOB_BASE_HI
     - RW locked
     - 0
     - [7:0] job ring base address bits 39:32
   * - 0x018
     - JOB_SIZE
     - RW locked
     - 2
     - [12:0] entries in the job ring, 2 to 4,096
   * - 0x01C
     - JOB_PI
     - RW
     - 0
     - [11:0] job producer index, below JOB_SIZE
   * - 0x020
     - JOB_CI
     - RW locked
     - 0
     - [11:0] job consumer index, advanced by the block
   * - 0x024
     - RES_BASE_LO
     - RW locked
     - 0
     - [31:6] result ring base address bits 31:6
   * - 0x028
     - RES_BASE_HI
     - RW locked
     - 0
     - [7:0] result ring base address bits 39:32
   * - 0x02C
     - RES_SIZE
     - RW locked
     - 2
     - [12:0] entries in the result ring, 2 to 4,096
   * - 0x030
     - RES_PI
     - RW locked
     - 0
     - [11:0] result producer index, advanced by the block
   * - 0x034
     - RES_CI
     - RW
     - 0
     - [11:0] result consumer index, below RES_SIZE
   * - 0x038
     - SOFT_BASE_LO
     - RW locked
     - 0
     - [31:10] soft-bit area base address bits 31:10
   * - 0x03C
     - SOFT_BASE_HI
     - RW locked
     - 0
     - [7:0] soft-bit area base address bits 39:32
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - latched interrupt causes (see Interrupt causes)
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per cause
   * - 0x048
     - IRQ_RAW
     - RO
     - 0
     - [2] result ring full and a record waiting, [3] job ring empty while enabled and idle, [7] fatal
   * - 0x050
     - CNT_BEAT_DROP
     - RO, WC
     - 0
     - dropped input beats, saturating
   * - 0x054
     - CNT_SATURATION
     - RO, WC
     - 0
     - ingress samples saturated, saturating
   * - 0x058
     - CNT_OVERRUN
     - RO, WC
     - 0
     - candidates dropped by overrun or a bad block, saturating
   * - 0x05C
     - CNT_BUS_ERROR
     - RO, WC
     - 0
     - AXI responses SLVERR or DECERR, saturating
   * - 0x060
     - CG_OVERRIDE
     - RW
     - 0
     - [9:0] forces the clock-gate enable of each datapath unit on, for debug
   * - 0x064
     - CG_STATUS
     - RO
     - 0
     - [9:0] current clock-gate enables
   * - 0x068
     - ACTIVE_CYCLES
     - RO, WC
     - 0
     - cycles in which any datapath enable was active, saturating; a write clears it and TOTAL_CYCLES
   * - 0x06C
     - TOTAL_CYCLES
     - RO
     - 0
     - cycles since reset or the last write to ACTIVE_CYCLES, saturating
   * - 0x070
     - TIMEBASE_LO
     - RO
     - 0
     - timebase bits 31:0; a read captures bits 47:32 into TIMEBASE_HI
   * - 0x074
     - TIMEBASE_HI
     - RO
     - 0
     - [15:0] timebase bits 47:32 as captured by the last read of TIMEBASE_LO
   * - 0x080
     - THR_PSS_QUALITY
     - RW
     - 0x0800
     - [15:0] minimum fine-sync PSS quality, else frequency-step failure
   * - 0x084
     - THR_SSS
     - RW
     - 0x0800
     - [15:0] minimum SSS metric, else identity failure
   * - 0x088
     - THR_DMRS
     - RW
     - 0x0700
     - [15:0] minimum DMRS metric, else DMRS failure
   * - 0x08C
     - FINE_SYNC
     - RW
     - 0x0004_1080
     - [7:0] earliest-path fraction of the peak (Q0.8), [13:8] lag half range, [20:16] FFT window advance into the cyclic prefix in SSB-rate samples
   * - 0x090
     - INGRESS
     - RW
     - 0x1
     - [2:0] block exponent headroom in bits
   * - 0x094
     - SEARCH_CFAR
     - RW
     - 0x0000_0C00
     - [15:0] reporting threshold over the noise floor (Q8.8, linear power ratio)
   * - 0x098
     - SEARCH_DISPATCH
     - RW
     - 0x0000_1000
     - [15:0] dispatch threshold of an accumulated entry metric (Q8.8 over the noise floor)
   * - 0x09C
     - SEARCH_DOMINANCE
     - RW
     - 0x0000_0008
     - [7:0] dominance ratio in whole dB
   * - 0x0A0
     - SEARCH_MERGE
     - RW
     - 0x0000_000F
     - [7:0] merge tolerance in SSB-rate samples
   * - 0x100 + 4i
     - SSB_TABLE[i]
     - RW
     - 0
     - [19:0] PSS useful-part start of SSB index i within the half frame, in SSB-rate samples; i from 0 to 63 (0 to 7 without FR2)

The ID and BUILD registers identify the block and its options to firmware. BUILD gives the release as a major and a minor version number, so release 1.0 reads 0x0100 in bits 31:16. STATUS.IDLE is set when no job is active, no descriptor is prefetched, no descriptor read is in flight, and the result DMA holds no record and has no bus transaction outstanding. After a failed completion write, STATUS reads as given under Errors. SSB_TABLE, FINE_SYNC and the thresholds are read by the block while a job runs, so firmware must change them only while no job is active. JOB_CI and RES_PI are advanced by the block and written by firmware only to resume a ring after a hard reset. A new JOB_SIZE or RES_SIZE is not checked against the current indices, so firmware must bring every index of a ring below its size before it sets ENABLE. The thresholds are in the metric formats of the microarchitecture specification.

Access rules
~~~~~~~~~~~~

The register file follows these rules, besides the PSLVERR cases of APB4 (an address that is not word-aligned, and the range check of the whole written word of JOB_SIZE, RES_SIZE, JOB_PI, JOB_CI, RES_PI and RES_CI).

- Reserved bits are ignored on writes and read as zero.
- A write of any value to a counter of access RO, WC clears it. TOTAL_CYCLES, TIMEBASE_LO and TIMEBASE_HI are read-only and refuse writes with PSLVERR.
- A firmware write of JOB_CI or RES_PI takes effect over an advance by the block in the same cycle.
- CNT_OVERRUN can add up to 15 in one cycle and CNT_SATURATION up to 7, when several candidates are dropped or several samples saturate in that cycle.
- ``irq_o`` rises in the cycle in which the cause bit first reads as set in IRQ_STATUS, with its enable set, because it is registered from the next-state values of IRQ_STATUS and IRQ_ENABLE.
- IRQ_RAW bit 3 is CTRL.ENABLE AND STATUS.IDLE AND an empty job ring.

Search settings
~~~~~~~~~~~~~~~

The reset values of THR_PSS_QUALITY, THR_SSS, THR_DMRS and the four search registers are the setting from which firmware starts a search. They serve isolated cells, and the weaker of two cells of one N_ID2 3 dB apart wherever the detectors can tell it apart on the shared PSS channel estimate. SEARCH_DOMINANCE sets two rules with one ratio, and its reset value of 8 dB lies between their needs. The dominance mask of the candidate manager must stay below the 7 to 10 dB by which a strong cell's own SSS and PBCH symbols correlate under its PSS peak, or those symbols are dispatched as candidates that fail. At 8 dB the strongest of them pass now and then and fail, but they do not extend the mask beyond the cell's SSB (microarchitecture specification, Candidate manager, Dominance). That holds also where the ingress saturates the cell's PSS, at every level of the cell above the noise, because the mask raises the level of every lag by the amplitude that the clamp took from its window. The test of the second N_ID1 (Fallback) compares the best metric with the second one, which is formed after the stronger cell's SSS is cancelled. For a cell 3 dB weaker than a cell of the same N_ID2 the second metric lies about 3 to 5 dB below the best, inside the ratio. THR_SSS (0x0800) and THR_DMRS (0x0700) let the weaker cell of such a pair and cells whose SSBs overlap pass. They lie above the thresholds that give a false alarm of 1% per window on noise alone with two antennas at the lowest search setting in Performance, Thresholds (PSS quality 1,804, SSS 1,735 and DMRS 829 at SEARCH_CFAR and SEARCH_DISPATCH of 0x0380, ``make perf-quant``), and at the reset SEARCH_CFAR and SEARCH_DISPATCH noise alone dispatches no candidate.

Where several strong cells, or the beams of one cell, have SSBs that overlap or follow each other within about one SSB, the SSS and PBCH symbols of all of them pass a mask of 8 dB and their candidates fill the eight slots and the lists (28 to 34 candidates for the four cells of ``top_search_queue_240k`` in one neighbour window at 240 kHz, in model runs outside the make targets). Firmware should then lower SEARCH_DOMINANCE to 5 dB, which still holds the second metric of a cell 3 dB weaker than a cell of the same N_ID2.

The settings serve streams in which nothing but SSBs stands above the noise within about four symbols of an SSB. They are not calibrated for a cell that sends data in the symbols around its SSB, as PDCCH and PDSCH can. Such data symbols correlate with the PSS, and their peaks pass the CFAR test and the dominance mask like those of a cell, so they are dispatched as candidates that hold the slots and mostly fail. In such a stream a cell can be missed in a period, and a candidate on data symbols can pass THR_SSS and THR_DMRS and be reported as a cell that the stream does not hold. No setting of the search registers has been measured on such streams.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Situation
     - Setting
   * - isolated cells, and two cells of one N_ID2 3 dB apart (Design review, case 3)
     - reset values
   * - several strong cells, or beams of one cell, whose SSBs overlap or follow each other within about one SSB
     - reset values, with SEARCH_DOMINANCE 5
   * - cells that send data in the symbols around their SSBs
     - none measured (see above)

Interrupt causes
~~~~~~~~~~~~~~~~

A cause bit in IRQ_STATUS is set by its event and stays set until firmware writes one to it. ``irq_o`` is the OR over all bits of IRQ_STATUS AND IRQ_ENABLE and is driven from a flop.

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - Bit
     - Cause
     - Event
   * - 0
     - JOB_DONE
     - a completion record became visible (RES_PI advanced past it)
   * - 1
     - CELL
     - a cell record became visible
   * - 2
     - RESULT_FULL
     - a record is waiting because the result ring is full
   * - 3
     - JOB_EMPTY
     - ENABLE, STATUS.IDLE and an empty job ring first hold together (so setting ENABLE on an empty ring raises it once)
   * - 4
     - BEAT_DROP
     - an input beat was dropped
   * - 5
     - OVERRUN
     - a candidate ended as dropped
   * - 6
     - BUS_ERROR
     - a job completed with status bus error
   * - 7
     - FATAL
     - the engine stopped because a completion record could not be written
   * - 8
     - SATURATION
     - the ingress saturated a sample
   * - 9
     - JOB_REJECTED
     - a job completed with status malformed or unsupported

Rings and records
-----------------

Job ring
~~~~~~~~

The job ring holds JOB_SIZE descriptors of 128 bytes at JOB_BASE + 128 × index. It is empty when JOB_PI equals JOB_CI. Firmware writes a descriptor, then advances JOB_PI, and must keep at least one entry free. The block fetches the descriptor at JOB_CI while the previous job is active, so one job is active and one is prefetched. JOB_CI advances, modulo JOB_SIZE, when the job's completion record has been written and its write response has returned. Firmware may reuse a descriptor slot only after JOB_CI has passed it.

The block fetches a job only while CTRL.ENABLE is set. Clearing ENABLE lets the active job run to its completion and starts no further job. A descriptor that was prefetched while ENABLE is clear and no job is active is discarded, and it is fetched again after ENABLE is set because JOB_CI has not passed it. A descriptor read already requested when ENABLE is cleared is still issued and is then treated as an outstanding read (Concurrent requests).

Result ring
~~~~~~~~~~~

The result ring holds RES_SIZE records of 64 bytes at RES_BASE + 64 × index, in the order written. A record is either a cell record or a completion record (word 0 bits 3:0). The ring is full when RES_PI + 1 equals RES_CI modulo RES_SIZE. Each result ring entry owns a soft-bit slot of 1,024 bytes at SOFT_BASE + 1,024 × index, used only by cell records. Firmware advances RES_CI after it has read a record and its soft bits.

Ordering
~~~~~~~~

The block keeps these rules, and the testbench checks them:

1. A cell record is written after the write responses of all its soft bits have returned.
2. RES_PI advances past a record only after the write responses of the record and its soft bits have returned, and it advances in ring order.
3. A job's completion record follows every cell record of that job in the result ring.
4. JOB_CI advances past a job only after RES_PI has advanced past its completion record.
5. Each fetched job yields exactly one completion record, including aborted, malformed and unsupported jobs. The only exception is a hard reset.
6. Interrupt causes JOB_DONE and CELL are set in the cycle RES_PI advances.

Job descriptor
~~~~~~~~~~~~~~

A descriptor is 32 little-endian 32-bit words. Words 0 to 5 are common to every job type.

.. list-table:: Common words
   :header-rows: 1
   :widths: 8 12 20 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - JOB_TYPE
     - 1 initial, 2 neighbour, 3 tracking
   * - 0
     - 15:4
     - reserved
     - must be zero
   * - 0
     - 31:16
     - JOB_ID
     - echoed in every record of the job
   * - 1
     - 2:0
     - SCS
     - SSB subcarrier spacing: 0 15 kHz, 1 30 kHz, 3 120 kHz, 4 240 kHz
   * - 1
     - 6:4
     - DEC_STAGES
     - halfband stages D from the input rate to the SSB rate, 0 to 6; the input rate is 256 × SCS × 2^D
   * - 1
     - 9:8
     - LMAX
     - 0 four, 1 eight, 2 sixty-four SSBs per burst
   * - 1
     - 12:10
     - PERIOD
     - burst period 0 5 ms, 1 10 ms, 2 20 ms, 3 40 ms, 4 80 ms, 5 160 ms
   * - 1
     - 19:16
     - RETRY
     - retry budget of a search entry
   * - 1
     - 31:24
     - NUM_PERIODS
     - burst periods to run, 1 to 255
   * - 2
     - 31:0
     - NCO_STEP
     - signed frequency shift in turns per input sample × 2^32 that moves the SSB centre to DC
   * - 3
     - 15:0
     - SYMBOL_PHASE
     - per-symbol carrier phase step in turns × 2^16 (see Carrier phase)
   * - 3
     - 19:16
     - EXP_FLOOR
     - lowest block exponent the ingress may choose
   * - 3
     - 31:24
     - CELLS_WANTED
     - number of reported cells after which a search ends early, 1 to 32 in initial and neighbour jobs, ignored in tracking jobs
   * - 4
     - 31:0
     - START_LO
     - timebase value at which the first burst period of a search starts
   * - 5
     - 15:0
     - START_HI
     - bits 47:32 of the start

.. list-table:: Tracking job, words 6 to 31
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - 6
     - 3:0
     - NUM_CELLS
     - tracked cells, 1 to 8
   * - 8 + 3c
     - 9:0
     - N_ID
     - physical cell ID of cell c
   * - 8 + 3c
     - 21:16
     - SSB_INDEX
     - SSB index of cell c
   * - 9 + 3c
     - 31:0
     - HALF_FRAME_LO
     - timebase value of a half-frame start of cell c
   * - 10 + 3c
     - 15:0
     - HALF_FRAME_HI
     - bits 47:32 of the half-frame start
   * - 10 + 3c
     - 31:16
     - CELL_CFO
     - signed carrier frequency offset of cell c in units of 2^-12 subcarrier. It must lie within ±0.25 subcarrier of the cell's actual offset, the range around its coarse CFO that fine sync is designed and tested for

.. list-table:: Initial job, words 6 to 31
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - 6
     - 15:0
     - RASTER_COUNT
     - raster points to search, 1 or more
   * - 7
     - 31:0
     - RASTER_NCO_STEP
     - signed increment of NCO_STEP from one raster point to the next
   * - 8
     - 15:0
     - RASTER_PHASE_STEP
     - increment of SYMBOL_PHASE from one raster point to the next

.. list-table:: Neighbour job, words 6 to 31
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - 6
     - 23:0
     - WINDOW_OFFSET
     - start of the timing window after each period start, in SSB-rate samples
   * - 7
     - 23:0
     - WINDOW_LENGTH
     - length of the timing window in SSB-rate samples

Every word not listed is reserved and must be zero. In a tracking job the three words of each cell at and above NUM_CELLS are ignored.

A descriptor is malformed, and completes with status malformed and no candidate, when: JOB_TYPE is not 1, 2 or 3; a reserved bit is set; SCS is 2, 5, 6 or 7; DEC_STAGES is 7; LMAX is 3; PERIOD is 6 or 7; NUM_PERIODS is zero; CELLS_WANTED is 0 or above 32 in an initial or neighbour job; NUM_CELLS is 0 or above 8 in a tracking job; RASTER_COUNT is zero in an initial job; WINDOW_LENGTH is zero, or WINDOW_OFFSET + WINDOW_LENGTH exceeds the burst period in SSB-rate samples, in a neighbour job; or an SSB_INDEX is not below the SSB table length. A well-formed descriptor completes with status unsupported when it asks for an option the build removed: a tracking job without TRACK, or SCS 3 or 4 without FR2.

Carrier phase
~~~~~~~~~~~~~

An NR transmitter restarts the carrier phase at the useful-part start of each OFDM symbol (TS 38.211, section 5.4). After the block's continuous-phase frequency shift, symbol l of the SSB therefore carries the extra phase −2π·f_SSB·t_l, where f_SSB is the absolute frequency of the SSB centre (subcarrier 120 of the SSB) and t_l the useful-part start of the symbol. The four SSB symbols have normal cyclic prefixes, so the phase advances by the same step between each pair of them. Firmware supplies that step as SYMBOL_PHASE = round(2^16 × frac(f_SSB × 274 / (256 × Δf))) modulo 2^16, with Δf the subcarrier spacing. The demodulator multiplies the resource elements of SSB symbol l (0 for the PSS) by exp(+j2π × l × SYMBOL_PHASE / 2^16).

Tracking
~~~~~~~~

A tracking job skips the PSS search. For each cell c and burst period k from 0 to NUM_PERIODS − 1, the block expects the PSS useful-part start at T(c,k) = HALF_FRAME(c) + k × P + 2^D × SSB_TABLE[SSB_INDEX(c)] + drift(c,k), in input samples, where P = period in ms × 3,840 × 2^μ × 2^D, μ is 0, 1, 3 or 4 for 15, 30, 120 and 240 kHz, and D is DEC_STAGES. The first period is the first k for which T(c,k) lies far enough after the job start for the ingress to warm up before the window opens (the bound is given in the sequencer section of the microarchitecture specification), and the job runs NUM_PERIODS periods from there.

Each cell keeps its own timing estimate. After a candidate of the cell is reported, the cell's next expected timing is its measured fine timing plus P plus its drift. When two consecutive periods of a cell are both reported, the difference between the measured timing and the expected timing is added, divided by 4 (arithmetic shift right by 2, rounding toward minus infinity), to the cell's drift per period, which then advances every later expectation. A period without a report advances the timing by P plus the drift. The drift starts at zero and is limited to ±63 input samples per period.

HALF_FRAME must lie within 2^47 input samples of the timebase. A window that cannot be opened because its first block has already been overwritten yields no candidate. It is counted in the completion's SKIPPED field.

The capture ring serves a window only with samples of the run in which they were captured. When no SSB-rate sample has reached the ring for 2^30 input samples of the timebase, or when a job with another DEC_STAGES starts, the ring drops every open window, whose candidate ends as dropped, and forgets its samples. A window over samples from before that point is skipped like an overwritten one once the stream has resumed, and dropped when the stream resumes if it was opened before. A window opened ahead of the stream waits for the new samples. A stop shorter than 2^30 input samples keeps the ring's samples. The ring measures the stop where the samples enter it, less than 2^12 input samples after their input, so the bound holds to within that.

Every reported tracking candidate writes a cell record. The duplicate rule applies to search jobs only.

Search jobs
~~~~~~~~~~~

An initial job searches RASTER_COUNT raster points one after another, and a neighbour job searches one point. At each point the PSS search correlates the stream with the three PSS, and the candidate manager keeps the peaks in lists per N_ID2, sorted by their power over the noise floor at every level that a cell can have, merges them over bursts and dispatches the strong ones as candidates. The manager's rules, set by SEARCH_CFAR, SEARCH_DISPATCH, SEARCH_DOMINANCE and SEARCH_MERGE, are given in the microarchitecture specification (Candidate manager). This section gives what the sequencer adds to them.

Raster points
^^^^^^^^^^^^^

Point k, counted from 0, shifts the stream by NCO_STEP + k × RASTER_NCO_STEP modulo 2^32, and its candidates remove the per-symbol carrier phase SYMBOL_PHASE + k × RASTER_PHASE_STEP modulo 2^16 (see Carrier phase). A neighbour job runs NCO_STEP and SYMBOL_PHASE. Every CFO of a point's records is relative to the point's own shift, and each record gives its point in RASTER_POINT.

Periods and dwell
^^^^^^^^^^^^^^^^^

With P the burst period in input samples as in Tracking and P_s = P / 2^D the period in SSB-rate samples, the periods of every point start on the grid START + m × P for integer m. START must lie within 2^47 input samples of the timebase. A point is set up at the timebase value t_s of the ninth cycle after the job start for point 0, and of the cycle after the previous point has ended for the others. Its first period starts at S_0 = START + m × P with the least m ≥ 0 for which

  S_0 ≥ t_s + L + 256, with L = 512 × 2^D + W(D) + 32,

where W(D) and G(D) are the ingress warm-up and group delay (microarchitecture specification, Ingress, Group delay and warm-up). The point then dwells NUM_PERIODS periods, period k starting at S_k = S_0 + k × P. An entry merges at most one peak per burst, so NUM_PERIODS must be large enough for the weakest wanted cell to accumulate a metric above SEARCH_DISPATCH.

The window of period k starts at A_k = S_k + 2^D × WINDOW_OFFSET and is Λ = 2^D × WINDOW_LENGTH input samples long in a neighbour job. In an initial job A_k = S_k and Λ = P, so the windows cover the whole dwell. The PSS search runs from A_k − L to A_k + Λ + T with T = 768 × 2^D + G(D), without a break where the intervals of consecutive periods meet or overlap, and its blocks include every PSS whose useful part starts within a window.

The timing phase of an SSB-rate index n is x(n) = (n − g) modulo P_s, where g = (S + G(D)) >> D for any period start S of the job. All period starts give the same phase because P is a multiple of 2^D. The phase is that of the unwrapped indices: the block forms it from the 32-bit difference to the latest period start, which is exact because c − g' is bounded as below.

Dispatch and windows
^^^^^^^^^^^^^^^^^^^^

The sequencer takes the manager's dispatches one at a time while a slot is free. A dispatch with coarse timing c (the SSB-rate index of the PSS useful-part start) is refused when:

- in a neighbour job, x(c) lies outside WINDOW_OFFSET ≤ x(c) < WINDOW_OFFSET + WINDOW_LENGTH, so peaks outside the timing window are never admitted;
- c − g', with g' the SSB-rate index of the latest period start that has passed, is below −P_s or at least 2 × P_s as a signed 32-bit difference (a request far older than the ring holds);
- the ingress has not run without a break from W(D) input samples ahead of the block that holds the window's first sample, or that run stopped before the capture ring had written the window's last sample (a peak found in the lead of an interval, or one whose window ends in the last samples of a run);
- the job is terminating or its early end has been reached.

An admitted dispatch opens the window c − 18 − H to c + 1,077 + H in SSB-rate samples, where H is the FINE_SYNC half range, in the lowest free slot. A peak is found after its samples have passed, so its window starts behind the ring's write index. The capture ring keeps the 16 latest blocks of 256 samples. If the window's first block has already been overwritten, or is being overwritten in the cycle of the open, the ring answers stale and no candidate is created. Otherwise the candidate is created and counted, and it is issued as soon as the ring has written the window's last sample. A retry has its window ahead of the write index and waits for it.

Every dispatch taken is answered by exactly one outcome to its entry: not created (refused or stale), or the end of its candidate with its code from the table in Candidates and completion counts. A dispatch that is not created returns code 6 (aborted) once the job is terminating or its early end has been reached, and code 5 (dropped) otherwise. The entry then follows the fallback policy below.

Fallback
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Outcome
     - What follows
   * - refused, stale, frequency failure, duplicate, dropped, aborted
     - the entry waits and is dispatched again by its next peak above SEARCH_DISPATCH
   * - identity or DMRS failure, fewer than RETRY retries taken
     - the entry is retried at its next occurrence, one period after the last
   * - identity or DMRS failure, RETRY retries taken
     - the entry is retired and counted in RETIRED
   * - reported, second N_ID1 not dominant
     - the entry is confirmed
   * - reported, second N_ID1 dominant
     - the entry is retried once at its next occurrence with the first N_ID1 excluded
   * - any end of the retry with an excluded N_ID1
     - the entry is confirmed

Dispatch is level-sensitive: an entry above the threshold is dispatched on every occurrence while it waits and a slot is free. It is dispatched at the coarse timing and frequency hypothesis of the strongest of its peaks within SEARCH_MERGE in that occurrence, once every such peak has been searched. A pending retry takes a slot only when the block that ends within 512 SSB-rate samples before its occurrence has been searched, so it holds no slot while it waits for its occurrence. Entries that have a candidate in flight are never replaced by a new peak, and outcomes return by a fixed entry tag. A stronger peak can take the place of an entry that awaits a retry, whose retry then counts as retired. Confirmed and retired entries absorb later peaks at their phase, so a cell is dispatched at most once per point after it has been reported.

The second N_ID1 is dominant when the SSS detector reports it as passing THR_SSS (SECOND_VALID) and its metric m_2 is within SEARCH_DOMINANCE (d dB) of the best metric m_1:

  m_2 × 2^16 ≥ m_1 × R(d), with R(d) = round(2^16 × 10^(−d / 10)) for d ≤ 51 and R(d) = 0 above.

m_2 is measured after the SSS of the best N_ID1 has been removed from the products (microarchitecture specification, SSS detector, Second metric), so a cell that shares the PSS of a stronger one is not weighted by the stronger cell's channel. The retry with an excluded N_ID1 is taken once per entry and does not count against RETRY. The SSS detector removes the SSS of the excluded cell in the same way and reports the best N_ID1 other than the excluded one, with the timing of that cell measured on its own SSS (see Records of search jobs).

Duplicates
^^^^^^^^^^

When a candidate of a search job leaves the SSS detector with N_ID n and timing t, its phase x(t) is compared with every cell the job has reported and with every earlier candidate of the job that has left the SSS detector and has not ended. A cell or candidate matches when it has N_ID n and a phase x' within one symbol, min(e, P_s − e) ≤ 274 with e = \|x(t) − x'\|.

A match with a cell the job has reported kills the candidate at once, and it ends as a duplicate. A match with earlier candidates defers the decision, and the candidate goes on. It is killed and ends as a duplicate when one of those earlier candidates is reported. When every one of them has ended otherwise (a failure, a duplicate, dropped or aborted), the candidate goes on as if it had matched none of them. Every candidate that goes on, deferred or not, counts as an earlier candidate for those that leave the SSS detector after it.

Candidates pass the DMRS detector and the measurement and have their records written in the order in which they left the SSS detector, and at most one record becomes visible per cycle, in ring order. An earlier candidate therefore ends before a later one can be reported. The kill of a deferred candidate takes effect in the cycle after the one in which the earlier candidate's record became visible, which is the first cycle in which the later record could become visible, and it wins over any end of the candidate in that cycle. An end of the deferred candidate in the cycle of that record stands. A cell is thus reported at most once, and a cell whose earlier candidate failed is still reported.

The measurement engine holds a deferred candidate's SSB until the decision, so its table is updated only for a candidate that goes on, and a candidate that ends as a duplicate never enters the measurement average of its cell (microarchitecture specification, Measurement engine, Table). While it holds the SSB, the candidates behind it wait, at most until the earlier candidate's record is visible or the earlier candidate has ended otherwise.

The comparison spans every period and raster point of the job and holds every cell the job reports, which is at most CELLS_WANTED + 7 (see Early end). Tracking jobs have no duplicate rule.

Early end and point end
^^^^^^^^^^^^^^^^^^^^^^^

The search ends early once CELLS_WANTED candidates of the job have been reported, which is when the cell record that brings REPORTED to CELLS_WANTED becomes visible. From the next cycle no further dispatch is taken, a dispatch under evaluation is refused, the PSS search stops and no later point is searched. Candidates in flight finish and are counted as usual, and the job completes with status done. At most seven candidates are in flight at the early end, those of the other slots, so REPORTED can exceed CELLS_WANTED by up to 7.

A point ends when its last interval has passed, the PSS search and the candidate manager have finished their last block, every candidate of the point has ended and every outcome has been applied. The lists are then emptied, and retries still pending are counted as retired. The job decides its completion when its last point has ended, after an early end when every candidate has ended, and after an abort or a record bus error when every slot is free.

Records of search jobs
^^^^^^^^^^^^^^^^^^^^^^

Every reported search candidate writes a cell record. Its N_ID is the SSS detector's, TIMING is the candidate's timing converted to input samples like that of a tracking candidate, and CFO is the sum of the coarse CFO of the peak's hypothesis ((h − 2) × 2,048 for hypothesis h from 0 to 4), the fine-sync estimate and the DMRS residual. SSB_INDEX holds the index from the DMRS hypothesis: the full index with L_max of 4 (i_SSB mod 4) or 8, and its three LSBs with L_max of 64. With L_max of 64 the measurement average is kept per N_ID and timing phase (microarchitecture specification, Measurement engine, Table), so beams of one cell whose indices differ only in the MSBs are averaged apart. SKIPPED is 0 in search jobs.

A search candidate's timing is the cell timing of the SSS detector. Two cells that share a list entry send the same PSS, so fine sync can lock onto the other cell's paths, or stop at an end of the FINE_SYNC half range, up to 64 SSB-rate samples from the cell that the SSS detector reports. The SSS detector therefore replaces the fine timing of every search candidate that passes THR_SSS by the timing of the first path that it finds in the reported cell's own SSS (microarchitecture specification, SSS detector, Cell timing). A tracking candidate's timing is its fine timing. The duplicate rule, the measurement table and TIMING all use the candidate's timing. Every reported timing is held to the timing tolerance of the microarchitecture specification (Fine sync, Timing tolerance).

The retry with an excluded N_ID1 is demodulated at the fine timing and frequency of the shared PSS, which the stronger cell dominates. Its DMRS detector therefore takes the cell's channel from the cell's own SSS, with the SSS of the excluded cell removed, and adds a coherent test of the PBCH DMRS against it to the hypothesis test (microarchitecture specification, DMRS detector, Own SSS and coherent test). DMRS_METRIC of its record is that combined metric. SSS_METRIC, SECOND_NID1 and SECOND_METRIC of the retry are measured on the products with the excluded cell's SSS removed.

Candidates and completion counts
--------------------------------

A candidate is one attempt to process one SSB occurrence. It holds one of 8 slots from its creation to its single end. Its possible ends are listed below, and each is counted in exactly one field of the job's completion record.

.. list-table::
   :header-rows: 1
   :widths: 18 8 16 58

   * - End
     - Code
     - Counted in
     - Cause
   * - reported
     - 0
     - REPORTED
     - its cell record became visible
   * - frequency failure
     - 1
     - FAILED
     - fine-sync PSS quality below THR_PSS_QUALITY
   * - identity failure
     - 2
     - FAILED
     - best SSS metric below THR_SSS, or in tracking the known N_ID1 not matched
   * - DMRS failure
     - 3
     - FAILED
     - best DMRS metric below THR_DMRS
   * - duplicate
     - 4
     - DUPLICATE
     - search jobs only: N_ID and timing phase within one symbol of a cell reported by the job, or of an earlier candidate past the SSS detector that is reported while this one is in flight (see Duplicates). A candidate whose matched earlier candidates all end otherwise is counted under its own end
   * - dropped
     - 5
     - DROPPED
     - its window was overwritten before its last read, or covers a bad block
   * - aborted
     - 6
     - ABORTED
     - the job was aborted, or a bus error ended the job, while the candidate was in flight

The code is the value of ``ff_end_e`` that the units and the outcome of a dispatch carry (3 bits), and code 7 is not used. For every completion, CREATED = REPORTED + FAILED + DUPLICATE + DROPPED + ABORTED. A dispatch that is refused or answered stale creates no candidate and is in no count.

Cell record
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 10 20 62

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - TYPE
     - 1
   * - 0
     - 31:16
     - JOB_ID
     - from the descriptor
   * - 1
     - 9:0
     - N_ID
     - physical cell ID
   * - 1
     - 15:10
     - SSB_INDEX
     - full SSB index in tracking jobs and with L_max of 4 or 8; the three LSBs otherwise
   * - 1
     - 16
     - INDEX_FULL
     - SSB_INDEX is the full index
   * - 1
     - 17
     - HALF_FRAME
     - half-frame bit from the DMRS hypothesis when L_max is 4, else 0
   * - 1
     - 20:18
     - ISSB
     - detected DMRS hypothesis i_SSB
   * - 1
     - 23:21
     - SLOT
     - candidate slot that produced the record
   * - 1
     - 31:24
     - MEAS_COUNT
     - SSBs in the measurement average, saturating at 255
   * - 2
     - 31:0
     - TIMING_LO
     - timebase value of the PSS useful-part start, corrected for the ingress delay
   * - 3
     - 15:0
     - TIMING_HI
     - bits 47:32 of the timing
   * - 4
     - 31:0
     - CFO
     - signed carrier frequency offset in units of 2^-12 subcarrier, total of coarse, fine and residual estimates
   * - 5
     - 15:0
     - RSRP
     - SSB-RSRP in units of 1/256 dB relative to a full-scale input sample, signed
   * - 5
     - 31:16
     - RSSI
     - RSSI in the same units
   * - 6
     - 15:0
     - SINR
     - SINR in units of 1/256 dB, signed
   * - 7
     - 15:0
     - PSS_QUALITY
     - fine-sync PSS quality
   * - 7
     - 31:16
     - SSS_METRIC
     - best SSS metric
   * - 8
     - 15:0
     - DMRS_METRIC
     - best DMRS metric
   * - 8
     - 31:16
     - PSS_METRIC
     - frequency-domain PSS correlation of the demodulator
   * - 9
     - 11:0
     - RESULT_INDEX
     - result ring index of this record, which selects its soft-bit slot
   * - 9
     - 31:16
     - RASTER_POINT
     - raster point k of an initial job at which the candidate was dispatched, 0 in neighbour and tracking jobs
   * - 10
     - 8:0
     - SECOND_NID1
     - second best N_ID1
   * - 10
     - 9
     - SECOND_VALID
     - the second best N_ID1 passed THR_SSS
   * - 10
     - 31:16
     - SECOND_METRIC
     - its SSS metric

Words and bits not listed are zero.

RSRP, RSSI and SINR are running averages over MEAS_COUNT SSBs of one beam of the cell. An average continues only with SSBs of the same N_ID, the same SSB index (or, with L_max of 64 in search jobs, the same timing phase), the same subcarrier spacing and DEC_STAGES, and a last SSB less than 2^28 to 2^29 SSB-rate samples back, by the rule of the microarchitecture specification (Measurement engine, Table). Any other SSB starts a new average with a count of 1. The averages are kept across jobs and cleared only by reset.

Completion record
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 10 20 62

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - TYPE
     - 2
   * - 0
     - 7:4
     - STATUS
     - 0 done, 1 aborted, 2 malformed, 3 unsupported, 4 bus error
   * - 0
     - 31:16
     - JOB_ID
     - from the descriptor, or 0 when the descriptor could not be read
   * - 1
     - 15:0
     - CREATED
     - candidates created
   * - 1
     - 31:16
     - REPORTED
     - candidates reported
   * - 2
     - 15:0
     - FAILED
     - candidates ended by a frequency, identity or DMRS failure
   * - 2
     - 31:16
     - DUPLICATE
     - candidates ended as duplicates
   * - 3
     - 15:0
     - DROPPED
     - candidates dropped
   * - 3
     - 31:16
     - ABORTED
     - candidates aborted
   * - 4
     - 15:0
     - RETIRED
     - search entries retired, including retries still pending at the end of each raster point
   * - 4
     - 31:16
     - SKIPPED
     - tracking occurrences whose window could not be opened in time
   * - 5
     - 31:0
     - END_TIME_LO
     - timebase value when the job ended
   * - 6
     - 15:0
     - END_TIME_HI
     - bits 47:32 of the end time
   * - 7
     - 11:0
     - JOB_INDEX
     - job ring index of the descriptor

Counts saturate at 65,535. Words and bits not listed are zero.

Soft bits
~~~~~~~~~

A cell record's soft bits are 864 bytes at SOFT_BASE + 1,024 × RESULT_INDEX. Byte i holds the 6-bit soft value of PBCH bit i, sign-extended to 8 bits, in the order in which TS 38.211, section 7.4.3.1.3, maps the PBCH bits to resource elements (subcarrier first, then symbol). A positive value means the bit is more likely 0. The remaining 160 bytes of the slot are not written. The soft-bit scaling is given in the DMRS detector section of the microarchitecture specification.

Errors
------

Every read beat and every write response of SLVERR or DECERR increments CNT_BUS_ERROR, so a descriptor read with eight failed beats counts eight.

- On a descriptor read, the job completes with status bus error and no candidate. Its JOB_ID is taken from word 0 if that beat returned OKAY, else 0.
- On a soft-bit or cell-record write, the record does not become visible, RES_PI does not pass that entry, and the candidate is counted as aborted. Every other candidate of the job is aborted, and the job completes with status bus error. The completion record is written to the first result ring entry that RES_PI has not passed. When a record is killed, or its write fails, while a younger record has already started its writes, the younger candidate ends as aborted.
- On a completion-record write, STATUS.FATAL and cause FATAL are set and the engine stops. No further descriptor is fetched and no further record is written. JOB_CI does not advance and a prefetched descriptor is discarded, so after a hard reset the failed job and the one behind it are fetched again from JOB_CI. Every candidate is killed, and a descriptor read that is outstanding completes and is discarded. STATUS then reads FATAL 1, ACTIVE 0, PREFETCHED 0, RESULT_WAIT 0 and JOB_ID 0, and IDLE reads 1 once every unit has drained and no bus transaction is outstanding. Cause JOB_EMPTY is not raised in this state. Only a hard reset leaves it, and firmware can apply one without stray responses once IDLE reads 1.

Abort, enable and reset
-----------------------

Writing one to CTRL.ABORT requests an abort of the active job. The request is taken in the cycle after the write. If a job is active and has not yet decided its completion, every candidate of the job is killed, every unit drains, and the job completes with status aborted, its in-flight candidates counted as aborted. If no job is active, or the active job has already decided its completion (all its candidates have ended and no window remains), the request is discarded. A prefetched descriptor is never aborted by the request; it starts afterwards if ENABLE is still set.

There is no soft reset. The hard reset (``rst_ni`` low) clears every register to its reset value, discards the active and the prefetched job without completion records, ends every candidate without a count, and clears the capture ring's state and the timebase. To resume after a hard reset, firmware writes the rings' base, size and indices (JOB_CI to the value it last read, so the interrupted and the prefetched jobs are fetched again) and sets ENABLE.

The AXI4 manager must not see a response to a transaction that it issued before a reset. The integrator must therefore either reset the block together with its interconnect and memory, or assert ``rst_ni`` only while no transaction is outstanding. Firmware ensures the latter by clearing CTRL.ENABLE, letting the active job complete or aborting it, and waiting until STATUS.IDLE reads 1. With ENABLE clear and IDLE set the block starts no further transaction. After a failed completion write, IDLE reading 1 is enough. A response that arrives with no transaction outstanding is flagged by an assertion of the manager in simulation.

Deassertion of ``rst_ni`` is synchronized inside the block. With ``test_mode_i`` low, while the block is in reset and for the two cycles after ``rst_ni`` rises, ``tready`` and ``pready`` are low and the AXI manager drives no valid. An APB transfer that starts in the first cycle after that completes normally.

Concurrent requests
-------------------

Where two requests meet on one register, index or resource in the same cycle, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - firmware writes JOB_PI while the sequencer compares it with JOB_CI
     - the sequencer uses the old value in that cycle and the new one from the next cycle
   * - firmware writes RES_CI while the DMA tests for a full ring
     - the DMA uses the old value in that cycle and the new one from the next cycle
   * - an event sets a cause while firmware writes one to clear it
     - the cause stays set
   * - an event increments a counter while firmware clears it
     - the counter reads one afterwards
   * - firmware writes CTRL.ABORT in the cycle in which the active job decides its completion
     - the abort is discarded and the job completes with its own status
   * - firmware clears CTRL.ENABLE while a descriptor read is outstanding
     - the read completes; the descriptor is discarded if no job is active, else it is kept and discarded when the active job completes
   * - the capture ring overwrites a block in the cycle a candidate's window over it opens
     - the window is checked against the block being overwritten and the candidate is not created
   * - a unit ends a candidate in the cycle the sequencer kills it
     - the kill wins and the candidate ends as dropped, aborted or duplicate
   * - firmware clears and sets CTRL.ENABLE again while a descriptor read is outstanding
     - the descriptor is discarded when it arrives and is fetched again
   * - the ring drops a candidate's window in the cycle an abort kills it
     - the candidate ends as dropped
   * - a unit ends a candidate in the cycle the ring drops its window
     - the candidate ends with the unit's end code
   * - firmware reads TIMEBASE_LO in the cycle the timebase advances
     - the value before the advance is returned with its matching upper bits

Reads of any register have no side effect, except that a read of TIMEBASE_LO captures TIMEBASE_HI.
