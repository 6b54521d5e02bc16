Verification
============

The top-level testbench ``ff_tb_top`` drives ``ff_cell_search`` through its ports with bus-functional models and checks every record the block writes against the transaction-level reference model. Waveforms are built at test time by the generator ``ffwave`` (``dv/py/ffwave``) from case files in ``dv/tests/cases``. The model (``dv/py/ffmodel``) reads the same stream and program and writes the expected records. Unit testbenches cover the hardest units on their own and are described with those units.

Testbench
---------

One Verilator binary is built per build (default and reduced), and the test is selected with ``+test=NAME``. The testbench is module-based SystemVerilog with tasks and runs in Verilator and Icarus.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module or file
     - Function
   * - ``ff_tb_axis_source``
     - replays a beat file with rate control: an average of one beat every ``interval`` cycles, bursts of up to ``depth`` back-to-back beats and random idle cycles; logs the cycle in which each beat was accepted
   * - ``ff_tb_apb_manager``
     - APB4 read and write tasks, with PSLVERR checked against the expected value and the wait states limited to one
   * - ``ff_tb_axi_mem``
     - AXI4 subordinate of 128-bit data over a sparse byte memory, with random latency, random ready or valid on every channel, an AR ready that can be withheld until each read request has waited a set number of cycles, error responses on an address range per channel, and logs of every completed burst
   * - ``ff_tb_top``
     - DUT, clock (2,713 ps period), reset, cycle watchdog, firmware tasks, scoreboard and tests
   * - ``ff_tb_pkg``
     - register map, record fields and failure reporting

The AXI memory checks the manager side of the protocol: INCR bursts of 16-byte beats, aligned addresses, no burst across a 4 KB boundary, the attributes and IDs of the interface specification, WLAST on the last beat only, all strobes set, at most 4 reads and 4 writes outstanding, write data no further ahead of its address than that limit, requests held stable until ready, and no valid in reset or in the two cycles after it. The first clock edge of a simulation is not checked for valids, because from a random initial state the reset synchronizer can read low before any reset edge reaches the flops behind it.

Every test prints exactly one final line, ``TEST PASSED`` or ``TEST FAILED`` with the first error, and ends with ``$finish``. The watchdog fails a test that runs past its cycle limit.

The Verilator builds also take every ``dv/tb/ff_tb_bind_*.sv``, which binds assertions into the block. A case that moves the timebase needs the hierarchical name of the block's sample counter below ``ff_tb_top``, given to make as ``TB_TIMEBASE_PATH``. The testbench forces the counter to the offset for one cycle before ENABLE and reads it back through TIMEBASE_LO and TIMEBASE_HI. A case may also move the timebase forward between two jobs. Firmware then posts the jobs before the jump, waits for their completions, for STATUS.IDLE and for every clock-gate enable to fall, holds the stream for a few cycles, adds the jump to the counter in the same way and posts the remaining jobs. To the block this is a stop of the stream, with the ingress idle, as long as the jump. Without the name such a test fails.

Waveforms
---------

The generator builds each SSB with py3gpp (``nrPSS``, ``nrSSS``, ``nrPBCHDMRS`` and the PBCH and DMRS index functions) and fills the 432 PBCH data REs with QPSK of 864 random bits. Every RE has unit power. The grid is OFDM-modulated at the input rate (256 × SCS × 2^D) with the normal cyclic prefix, and symbols are placed with the frame timing of TS 38.211, section 5.3.1, including the longer cyclic prefix of the first symbol of every 0.5 ms. The SSB positions in the half frame follow TS 38.213, section 4.1 (cases A to E).

The following impairments are applied in order:

1. the per-symbol carrier phase of TS 38.211, section 5.4: symbol l is multiplied by exp(−j2π·f0·t_l), where f0 is the absolute frequency of SSB subcarrier 120 (``f0_hz`` plus the cell's ``f0_offset_hz``) and t_l is the useful-part start counted from stream sample 0 (computed exactly in integers),
2. the drift of the sample clock (``clock_drift``): an SSB sent at input sample t arrives clock_drift × t / P input samples late, where P is the burst period in input samples, so that its timing moves by ``clock_drift`` input samples every period,
3. the frequency offset of the SSB centre from the stream centre (``ssb_offset_hz`` plus the cell's ``f0_offset_hz``),
4. per antenna, the channel: none, or three equal-power paths at 0, 1 and 12 SSB-rate samples, each with its own uniform random phase, fixed for the case,
5. the carrier frequency offset in subcarriers, a continuous rotation from stream sample 0,
6. complex white Gaussian noise, independent per antenna.

The drift moves each SSB by the nearest whole input sample and applies the remainder, at most half a sample, as a phase ramp over its subcarriers. The per-symbol phase keeps the transmitter's timing. The SSB is not stretched by the drift, which moves its last sample by 0.02 input samples at most in ``top_drift_240k``.

The SNR is the SSB power per RE over the noise power in one subcarrier, per antenna, for a cell at 0 dB ``power_db``. The samples are scaled so that the expected RMS magnitude over the SSB symbols (signal and noise) is ``level`` times 32,768, rounded, and saturated to 16 bits, and the number of saturated I and Q values is recorded.

The self-check ``top_ffwave_selfcheck`` compares the generated PSS with ``nrPSS`` and with the m-sequence of TS 38.211 written out independently, the SSS, DMRS and PBCH bits with their sources, the frame timing with a Tc-based computation, the per-symbol phase with an exact rational computation, also for a cell whose SSB lies three subcarriers above ``f0_hz``, the frequency offset with a cyclic-prefix estimate, the clock drift with the delay of every SSB against a run without drift (from the phase slope over its subcarriers), the noise power on noise-only runs, and the beat file layout.

Case files
----------

A case file is a JSON object. ``wave`` describes the stream and ``jobs`` the descriptors. Fields not given take the defaults shown.

.. list-table:: Case file, top level
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``name``, ``seed``
     - case name and the seed of every random draw of the generator
   * - ``build``
     - ``default`` or ``min``
   * - ``wave``
     - stream parameters (next table)
   * - ``stream``
     - ``interval`` (cycles per beat at the input rate of the case), ``depth`` (1) and ``idle_pct`` (0) of the stream source
   * - ``rings``
     - ``job_base``, ``job_size``, ``job_first``, ``res_base``, ``res_size``, ``res_first``, ``soft_base``
   * - ``registers``
     - register writes by name, made after the ring set-up
   * - ``timebase_offset``
     - value of the block's timebase when the stream starts (0), in input samples
   * - ``timebase_jumps``
     - forward moves of the timebase between jobs, each as ``before_job`` (the number of the first job after it) and ``by`` (input samples)
   * - ``segments``
     - further ``wave`` objects whose streams follow that of ``wave``, at its input rate and with its antennas
   * - ``events``
     - stream samples at which a test acts, each named (``at``, ``hold``) and given as ``cell``, ``ssb_index`` (0), ``occurrence`` (0) and ``after``, input samples after that SSB's PSS useful-part start
   * - ``jobs``
     - descriptors in ring order (third table)

.. list-table:: Case file, ``wave``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``scs_khz``, ``decimation``
     - subcarrier spacing and D
   * - ``ssb_case``, ``lmax``
     - SSB pattern (default A, C, D and E for 15, 30, 120 and 240 kHz) and L_max (8, or 64 above 6 GHz)
   * - ``antennas``, ``samples``
     - 1 or 2 antennas, stream length in input samples
   * - ``frame_start``, ``period_ms``, ``burst_half_frame``
     - input sample of a frame start, SSB burst period, half frame of the burst within the period
   * - ``clock_drift``
     - input samples by which the SSB timing moves every burst period (0), later when positive
   * - ``f0_hz``, ``symbol_phase``
     - absolute SSB centre frequency, and whether the per-symbol phase is applied (true)
   * - ``ssb_offset_hz``
     - SSB centre relative to the stream centre
   * - ``channel``, ``snr_db``, ``level``
     - ``none`` or ``three_path``, SNR (no noise when absent), RMS level as a fraction of full scale
   * - ``cells``
     - per cell: ``nid``, ``ssb_indices``, ``power_db``, ``cfo_sc``, ``delay`` (input samples added to the frame start), ``f0_offset_hz`` (whole Hz by which the cell's SSB centre lies above ``f0_hz``, 0). A cell on another raster point than the wave's SSB has the points' spacing here

.. list-table:: Case file, ``jobs`` entry
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``type``
     - ``tracking``, ``initial``, ``neighbour``, or ``raw`` for a descriptor given only by ``words``
   * - ``job_id``, ``num_periods``, ``retry``, ``cells_wanted``, ``exp_floor``, ``start``
     - common descriptor fields; SCS, DEC_STAGES, LMAX, PERIOD, NCO_STEP and SYMBOL_PHASE come from ``wave``. CELLS_WANTED is 32 in search jobs and 0 in tracking jobs unless given
   * - ``segment``
     - the segment of the stream (0 for ``wave``) whose numerology and cells the job uses. START stays a sample of the whole stream
   * - ``cells``
     - tracking cells: ``cell`` (index into the cells of the job's segment), ``ssb_index``, ``timing_error`` (input samples), ``cfo_error_sc``; HALF_FRAME is the first burst half-frame whose SSB starts at or after input sample ``lead`` (0)
   * - ``raster_count``, ``raster_step_hz``, ``raster_point``
     - RASTER_COUNT of an initial job (1), the spacing of its raster points, and the point centred on the SSB (0), from which NCO_STEP, SYMBOL_PHASE, RASTER_NCO_STEP and RASTER_PHASE_STEP follow
   * - ``window_offset``, ``window_length``
     - timing window of a neighbour job in SSB-rate samples
   * - ``expect``
     - cells a search job must report exactly once, each as ``cell`` (index into the cells of the job's segment), ``ssb_index`` (0), optionally ``from_period``, the first period counted from ``start`` in which its record may fall, and in an initial job optionally ``raster_point``, the point whose RASTER_POINT the record must carry (the job's ``raster_point``, or 0 without ``raster_step_hz``); an empty list means no cell record
   * - ``memory``
     - the AXI memory while the job runs: ``ready`` (the percentages of cycles with AWREADY, WREADY, ARREADY, BVALID and RVALID offered, 100 each), ``latency`` (the bounds of the delay of a write response after the last W beat and of read data after AR, 1 and 8 cycles) and ``seed`` (of the memory's draws, the case seed plus the job number). The testbench takes the setting of the first job before ENABLE and that of a later job when firmware reads the completion of the job before it. A job without the field leaves the memory as the job before left it
   * - ``allow_bad_count``
     - true lets a tracking job list no cell or more than eight, for a malformed NUM_CELLS
   * - ``words``, ``set_bits``
     - descriptor words replaced or ORed in after encoding, by word number, to build malformed descriptors

Generated files
---------------

``python -m ffwave CASE --out DIR`` writes the following files.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Content
   * - ``beats.hex``
     - one line per beat in hex, 32 digits with two antennas and 16 with one, in the ``tdata`` layout of the interface specification
   * - ``truth.json``
     - the parameters, the scale and saturation count, the path phases, and per SSB its cell, N_ID, SSB index, half frame, DMRS index, PSS useful-part start and last sample in input samples, the PSS start without drift and the drift delay, the ring index of its last sample, per-symbol phases in turns, and the 864 PBCH bits in PBCH RE order
   * - ``ssbs.txt``
     - the complete SSBs for the testbench: cell, N_ID, SSB index, PSS start, last sample and the ring index of the last sample, in decimal
   * - ``program.json``
     - the model's program (below)
   * - ``program.txt``
     - the same program for the testbench
   * - ``expected/``
     - written by the model (below)

The ring index of an SSB's last sample is the capture-ring index that the last SSB-rate sample of the SSB receives after the ingress delay. SSB-rate sample n represents input sample n × 2^D − G(D), with the group delay G(D) of the ingress specification, so the index is the PSS start plus G(D), divided by 2^D and rounded to the nearest sample, plus 1,077.

``program.txt`` also carries the timebase offset, the events, per expected cell its job, N_ID, PSS start modulo the burst period, earliest timing and raster point (−1 in neighbour jobs, whose records all carry point 0), and per job with a ``memory`` field a ``memory`` line with the job number, the five percentages, the latency bounds and the seed. ``program.json`` has no memory setting, because the model does not depend on it within its limits (Reference model, Limits). When the case moves the timebase, the descriptors of ``program.txt`` carry HALF_FRAME and START moved by the same offset, while ``program.json`` keeps them unmoved. The model therefore runs on a timebase that starts at 0, and the testbench adds the offset to every expected TIMING. This equivalence requires an offset that is a multiple of 4,096 × 2^D and NCO_STEP = 0, so that ring positions, blocks and the NCO phase are unchanged. A timebase jump moves the descriptors of the jobs after it in the same way, and ``program.txt`` gives each jump as a ``jump`` line. ``program.json`` lists the jumps in ``timebase_jumps``, because the measurement table ages by the block's own timebase.

A segment is generated like ``wave`` with the case seed plus 7,919 times its number, and its SSBs are listed in ``truth.json`` and ``ssbs.txt`` at their place in the whole stream, with cell numbers counted on from those of the earlier segments. The SSB table is that of ``wave``, so the HALF_FRAME of a tracking cell in a later segment is set to put HALF_FRAME + 2^D × SSB_TABLE on the cell's PSS, which need not be a half-frame start.

``program.json`` holds ``build`` (the three options as booleans), ``antennas``, ``beats`` (the beat file, relative to the program), ``registers`` (pairs of register offset and value, written in order after reset), ``jobs`` (per job its ``ring_index`` and its 32 descriptor ``words``), and ``events`` (the stream sample of each named event of the case, as in ``program.txt``). After the registers, firmware writes the descriptors, sets JOB_PI past the last job and sets CTRL.ENABLE. The stream starts after ENABLE, so the timebase of the first beat is 0. Every job's first tracked occurrence lies far enough ahead that its first period is period 0.

Expected output
---------------

The model is run as ``python -m ffmodel DIR/program.json --out DIR/expected``. A test in which firmware aborts a job or clears ENABLE adds ``--abort at`` or ``--enable-clear at``, which name the case event ``at`` of ``program.json`` as the stream sample at which firmware acts. The testbench writes CTRL within a register read of that sample, inside the 64 cycles that the model allows. A test in which the memory answers one access with an error adds ``--bus-error`` with the same result ring entry or job ring index at which the testbench places it. The model writes the following files.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Content
   * - ``records.hex``
     - every record in result ring order, cell records and completions alike, as 16 lines per record, one per 32-bit word from word 0; each line is the value and a mask, both as 8 hex digits separated by a space
   * - ``soft.hex``
     - for every cell record in the same order, 864 lines of 2 hex digits, the soft-bit bytes as written to memory
   * - ``registers.hex``
     - the register values expected after the last job, as offset, value and mask, which ``top_program`` and ``top_power`` read back
   * - ``notes.txt``
     - the reason of every rejected job, and the abort or ENABLE clear that the model applied

A mask bit is set where the specification determines the bit from the stream and the program. It is clear in a completion's END_TIME and wherever else the outcome depends on cycle timing, and the testbench checks those fields by rule instead.

Scoreboard
----------

Firmware reads RES_PI on every interrupt and at least every 2,000 cycles, reads each new record and its soft bits from memory, and then advances RES_CI. Every record is checked as follows:

- against ``records.hex`` under its mask, and its soft bits against ``soft.hex``, byte for byte,
- every soft-bit byte is a sign-extended 6-bit value, and RESULT_INDEX equals the record's ring position,
- the records of a job carry its JOB_ID, and jobs complete in ring order with the right JOB_INDEX,
- exactly one completion per fetched job, and none for a job that was not posted,
- CREATED = REPORTED + FAILED + DUPLICATE + DROPPED + ABORTED on every completion, REPORTED equals the number of the job's cell records, and in a tracking job that completed normally CREATED + SKIPPED equals cells × periods,
- END_TIME does not decrease from one completion to the next and does not exceed the samples sent,
- ordering rules 1, 2 and 4 of the interface specification from the AXI memory's write log and the APB reads of RES_PI and JOB_CI,
- no write outside the result ring entries and the first 864 bytes of their soft-bit slots.

Records of search jobs are also checked by rule. Every cell record must match a complete SSB of the stream with its N_ID within 64 SSB-rate samples of its TIMING, so a sidelobe or leakage record fails the test. No two records of one job may carry the same N_ID with timing phases within one symbol (274 SSB-rate samples) modulo the burst period. Where the case lists the cells of a job, each is matched by N_ID and phase to exactly one record, no other record is allowed, a record falls no earlier than its ``from_period``, and in an initial job it carries the cell's raster point. SKIPPED must be 0.

The testbench test ``+test=top_search_rule`` serves search cases whose candidate counts depend on cycle timing, which the model refuses (Reference model, Block model). It runs without the model's files and checks every record and completion by the rules above alone. Every job must be a search job whose cells the case lists, and it must complete with status done and a REPORTED of at least the listed cells. A candidate may end as dropped, so OVERRUN is allowed, but it must be raised exactly when a candidate was dropped, and CNT_OVERRUN must equal the sum of DROPPED. CNT_BEAT_DROP and CNT_BUS_ERROR must be 0, and every clock-gate enable must be low at the end.

Tests
-----

Every top-level test runs with assertions on and from random initial state (``--x-initial unique --x-assign unique`` at build, ``+verilator+rand+reset+2`` at run). Every hard reset of every test checks ``tready``, ``pready`` and ``irq_o`` low in reset and ``tready`` and ``pready`` low for the two cycles after it, and then reads ID with PSEL high in the first cycle after those two, in which ``tready`` must be high. The stream always carries the input rate of the case, 256 × SCS × 2^D samples per second, which is one beat every 192 / 2^D, 96 / 2^D, 24 / 2^D and 12 / 2^D cycles at 15, 30, 120 and 240 kHz. An SSB-rate sample therefore takes 96, 48, 12 and 6 cycles whatever D is, so most cases use D = 0 to keep the beat files short, and the control tests use 240 kHz, the fastest numerology. Only the latency tests run at the full input rate of 245.76 Msps.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - Checks
   * - ``top_ffwave_selfcheck``
     - none
     - the waveform generator (see Waveforms)
   * - ``top_regs``, ``top_regs_min``
     - default, reduced
     - reset value of every register but ACTIVE_CYCLES and TOTAL_CYCLES, STATUS with IDLE set, read-write fields, PSLVERR for an unmapped address, a read-only register, a partial strobe, a locked register while enabled, out-of-range ring values and SSB_TABLE entries 8 to 63 without FR2, write-to-clear counters, TOTAL_CYCLES and ACTIVE_CYCLES with CG_OVERRIDE, JOB_EMPTY with ``irq_o`` and write one to clear, the timebase against the samples sent
   * - ``top_regs_iverilog``
     - default
     - ``top_regs`` in Icarus
   * - ``top_track_15k``, ``_30k``, ``_120k``, ``_240k``
     - default
     - tracking of three entries with two antennas on the three-path channel, cells at 1 to 10 dB SNR, offsets of ±0.25 and ±1.25 subcarriers, firmware timing and frequency errors, two cells overlapping in time at 15 and 30 kHz, the per-symbol phase on and a bursty stream; every record, the soft bits and the final registers against the model
   * - ``top_track_240k_eight``
     - default
     - eight entries of one cell on the eight back-to-back SSBs of a 240 kHz burst, all queued at once, with no overrun; every record against the model
   * - ``top_latency_15k``, ``_30k``, ``_120k``, ``_240k``
     - default
     - three jobs of four candidates whose windows complete within 6 SSB-rate samples of each other, with the SSB ending at positions 32, 128 and 224 of a capture-ring block after the ingress delay; every record against the model and its latency against 20,000 cycles
   * - ``top_reset_mid_job``
     - default
     - hard reset after the first cell record with a job active and the next prefetched and the stream running; ``tready`` and ``pready`` low in reset and for two cycles after, no AXI valid; a write in the first cycle after that instead of the read of ID; reset values, timebase restarted; after a further reset with the block idle, both jobs rerun to the model's records
   * - ``top_reset_min``
     - reduced
     - the same reset after the second completion of six rejected jobs, then firmware resumes behind the last completion it read, and every job completes exactly once
   * - ``top_reset_alone``, ``top_reset_alone_min``
     - default, reduced
     - a reset with nothing else going on, after the ring and threshold registers, SSB_TABLE, IRQ_ENABLE and CG_OVERRIDE were written, ENABLE was set on an empty job ring (JOB_EMPTY and ``irq_o`` high) and 2,000 samples were streamed: once held over one clock edge and once released before the next edge, each followed by the read of ID in its first cycle, every reset value of ``top_regs`` and a timebase of zero, and then JOB_EMPTY raised again on the empty ring
   * - ``top_abort_in_flight``
     - default
     - ABORT 1,500 cycles after the first tracked SSB with a second window pending: status aborted, ABORTED at least one, earlier records against the model, the prefetched job runs afterwards, and a second ABORT with no job is discarded
   * - ``top_enable_clear``
     - default
     - ENABLE cleared in the first job: it completes, no descriptor is fetched and no job starts while ENABLE is clear, JOB_CI stops behind it, and after ENABLE is set again the remaining jobs complete as the model says
   * - ``top_job_ring_wrap``
     - default
     - nine jobs through a 4-entry job ring refilled as JOB_CI advances, seven of them malformed in different fields, among them a tracking job with NUM_CELLS 0 and an initial job with RASTER_COUNT 0
   * - ``top_job_ring_empty``
     - default
     - one job posted, the ring runs empty (JOB_EMPTY, IRQ_RAW, ACTIVE clear), then refilled; JOB_EMPTY is raised again at the end
   * - ``top_result_ring_full``
     - default
     - six records through a 4-entry result ring that firmware leaves unread until RESULT_FULL: RES_PI stops one behind RES_CI, RESULT_WAIT and IRQ_RAW are set, and after the drain every record matches with no overrun
   * - ``top_axi_stress``
     - default
     - three jobs, one of them malformed, with ready and valid withheld on AW, W, AR, B and R at random (40 to 50%), AR ready withheld until each read request has waited 48 cycles, and a latency of 1 to 40 cycles; every record against the model
   * - ``top_err_descriptor``
     - default
     - SLVERR on beats 1 to 7 of one descriptor (JOB_ID kept) and DECERR on every beat of the next (JOB_ID 0): bus-error completions with no candidate, BUS_ERROR and CNT_BUS_ERROR, the jobs around them as the model says
   * - ``top_err_record``, ``top_err_soft``
     - default
     - SLVERR on the second cell record write, or DECERR on one soft-bit burst of the first: that record never becomes visible, the completion takes its entry with status bus error, its candidate counts as aborted, CNT_BUS_ERROR is one
   * - ``top_err_completion``
     - default
     - SLVERR on the completion write of a malformed job with a second one prefetched: from its first read STATUS holds FATAL with ACTIVE, PREFETCHED, RESULT_WAIT and JOB_ID 0, and IDLE reads 1 within 20,000 cycles with no AXI transaction open and every clock-gate enable low; FATAL in IRQ_STATUS with ``irq_o``, no further fetch or write, RES_PI and JOB_CI unchanged, no JOB_EMPTY when firmware then empties the job ring, until a hard reset clears it
   * - ``top_track_err_completion``
     - default
     - SLVERR on the completion of the first of two tracking jobs at 240 kHz (two entries, then one) after its two cell records, with the second job prefetched (checked in the read log): the STATUS checks of ``top_err_completion``, the cell records and the final registers against the model run with ``--bus-error record:2`` (STATUS 0x14), no fetch or write for 5,000 cycles, then after a hard reset both jobs run again from the start of the stream to the records of the model's run without the error, the second descriptor read again
   * - ``top_track_abort_early``, ``top_track_abort_window``, ``top_track_abort_in_flight``
     - default
     - ABORT in a tracking job of three entries of one cell at 240 kHz (SSB indices 0, 1 and 4), 1,200 input samples before the first SSB, 400 samples after the second SSB (the first candidate in the units and the second window open) and 1,600 samples after it (the first record visible, the second candidate in the units, the third window not yet requested): status aborted with CREATED 0, 2 and 2 and ABORTED 0, 2 and 1, the completion, the visible record and the next job of two entries against the model run with ``--abort at``, and every clock-gate enable low at the end
   * - ``top_track_abort_sss``
     - default
     - the case of ``top_track_abort_in_flight`` at 20 dB SNR with ABORT 1,300 SSB-rate samples after the PSS of SSB index 0, while the SSS detector reads the products of the first candidate and the second window is open: no assertion may fire, status aborted with CREATED 2, REPORTED 0 and ABORTED 2, and the next job, whose first candidate is the next one the SSS detector takes, against the model run with ``--abort at``
   * - ``top_track_abort_dmrs``
     - default
     - the case of ``top_track_abort_sss`` with ABORT 1,590 SSB-rate samples after the PSS of SSB index 0, while the DMRS detector reads the SSS and PSS-estimate words of the first candidate in its pilot sweep and the second window is open: no assertion may fire, status aborted with CREATED 2, REPORTED 0 and ABORTED 2, and the next job, whose first candidate is the next one the DMRS detector takes after its clock gate has closed on the killed one, against the model run with ``--abort at``
   * - ``top_track_abort_decision``
     - default
     - 16 tracking jobs of one entry, on SSB indices 0, 4, ... 60 of one cell at 240 kHz, with every memory response 16 cycles after its request. The APB write of ABORT for job j starts 12 + j cycles after the address of its last cell record is accepted, with firmware kept off the APB bus, so that the writes sweep across the cycle in which the job decides its completion. Each completion must be done with every record (the abort discarded), aborted with its last candidate aborted and that record not visible, or aborted with every record visible and ABORTED 0. Once an abort has been discarded, every later one must be, and the sweep must end on both sides of the decision. The visible records are checked against the model's run without the abort, and the test log gives how many jobs ended each way on its DECISION line
   * - ``top_track_abort_sweep``
     - default
     - 16 tracking jobs of one entry on SSB indices 0, 4, ... 60 of one cell at 240 kHz and 20 dB SNR, job j aborted at the case event ``abort_j``, 1,000 + 40j SSB-rate samples after its PSS. The aborts fall while the window waits in the ring, while fine sync or the demodulator reads it with ring requests waiting for the read engine, and while the SSS and DMRS detectors hold the candidate (the clock-gate enables read at each abort are in the log). No assertion may fire, and every job must complete aborted with its one candidate aborted, against the model run with every abort, with the model's final registers and every clock-gate enable low at the end
   * - ``top_track_err_record``
     - default
     - the case of ``top_err_record`` against the model run with ``--bus-error record:1``: the first record visible, status bus error with CREATED 3, REPORTED 1 and ABORTED 2, the rejected job after it, and the final registers
   * - ``top_beat_drop``
     - default
     - 64 back-to-back beats just before an SSB: CNT_BEAT_DROP, BEAT_DROP and OVERRUN, the candidate over the bad block ends as dropped, and the timebase counts the dropped beats
   * - ``top_overload_track_d1``, ``top_overload_track_d2``
     - default
     - a tracking job of one cell at 240 kHz and 20 dB SNR with D = 1 and 2, on a stream at the job's rate (one beat every I = 6 or 3 cycles) that sends 40 back-to-back beats from 300 × 2^D input samples after the PSS and then goes on at its rate, its next beat I cycles after the last of the burst. With R the R(D) of the ingress, CNT_BEAT_DROP must lie between 31 − ⌈40 / R⌉, which the FIFO depth forces, and 33 + ⌊(7R + 22) / I⌋, the burst less the FIFO depth plus the beats that the interface specification (Sample stream) lets drop after it. It must not rise after 7R + 39 cycles from the last beat of the burst (the bound plus 16 cycles for the counter) nor after the first job. That job must complete within 40,000 cycles of the burst with its one candidate dropped, CNT_OVERRUN must equal the dropped candidates, BEAT_DROP and OVERRUN must be raised, and the timebase must count the dropped beats. A second job, on SSB index 6 of the cell after the overload, must match the model
   * - ``top_overload_neighbour_min_d4``, ``top_overload_neighbour_min_d5``
     - reduced
     - the same burst inside the SSB of a cell in a neighbour job at 30 kHz with one antenna and D = 4 and 5 (one beat every 6 or 3 cycles), with the checks of ``top_overload_track_d1``: no cell record, at least one candidate dropped, completion within 200,000 cycles of the burst, and a second neighbour job, whose window lies after the overload, against the model
   * - ``top_unsupported_min``
     - reduced
     - a tracking descriptor, a tracking descriptor at 120 kHz and neighbour descriptors at 120 and 240 kHz complete as unsupported, an SSB index of 9, nine cells and job type 4 as malformed, each against the model

A test that expects records from the model fails when the model has not run or wrote no files.

Search tests
~~~~~~~~~~~~

The search tests run initial and neighbour jobs with the period of 5 ms, the shortest, and one period of dwell unless stated. An initial job needs its whole period (1.84 million cycles), and a second raster point starts two periods after the first, because a point is set up only after the previous one has drained. The Verilator testbench runs at 40,000 to 70,000 cycles per second, so every search test whose dwell covers whole periods runs in ``make top-long``, and ``make test`` keeps the neighbour, abort, enable and wrap tests, whose streams end shortly after their windows. ``top_gating_240k`` spans one whole period, but at 240 kHz that takes under 30 seconds, so it stays in ``make test``. The cases run at the reset values of the thresholds and the search registers unless a row gives a setting and its reason. At the reset SEARCH_DOMINANCE of 8 dB the SSS and PBCH symbols of a clean cell at 20 dB SNR still leave some peaks within 8 dB of its PSS peak, and each of them is dispatched and fails. Where several strong cells overlap within about one SSB, the model finds the outcome of such a case dependent on cycle timing at 8 dB, so those cases take firmware's setting for overlapping cells, SEARCH_DOMINANCE 5 dB (interface specification, Search settings).

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Test
     - Build
     - Target
     - Checks
   * - ``top_search_15k``, ``_30k``, ``_120k``, ``_240k``
     - default
     - top-long
     - initial job over two raster points 240 subcarriers apart with D = 1, two cells of different N_ID2 on one of them (point 1 at 15 and 120 kHz, point 0 at 30 and 240 kHz), offsets of +0.25 and −1.25, −0.25 and +1.25, +1.25 and −0.25, −1.25 and +0.25 subcarriers; at 120 and 240 kHz the first window lies across a ring wrap; every record and the completion against the model, and the latency of each record against 20,000 cycles
   * - ``top_search_min_30k``
     - reduced
     - top-long
     - initial job with one antenna over two raster points, two cells on point 1 on the three-path channel at 12 dB
   * - ``top_search_iverilog``
     - default
     - test
     - a neighbour job at 240 kHz with one cell (N_ID 902, +0.2 subcarrier, 15 dB SNR, no channel) in a window of 800 SSB-rate samples, in Icarus: the cell record, its soft bits and the completion against the model, so the PSS search, the candidate manager and the search side of the sequencer also run in a second simulator; the job completes after about 32,000 cycles, and the cycle limit is 60,000
   * - ``top_search_stale``
     - default
     - test
     - review case R2 in a neighbour job at 120 kHz: four separate cells, then seven cells whose PSS lie within 210 SSB-rate samples of one search block, the N_ID2 2 cell (N_ID 500) first. Firmware leaves a result ring of two entries full until 4,500 input samples after N_ID 500. One record fills the ring and the next three candidates wait behind it in the demodulator and the detectors, so the seven requests meet five free slots. The manager queues the requests of a block by N_ID2, so the request of N_ID 500 waits behind six whose windows start in the same block as its own or later. No held window is older, so no slot frees before its first block is overwritten, and its open must be answered stale. Every peak is dispatched once, so the block must create exactly one candidate fewer than the model's run without the hold, report the model's four records, and end every other candidate as failed or dropped, with CNT_OVERRUN equal to DROPPED. THR_PSS_QUALITY is 0, so that fine sync frees no slot early, and SEARCH_DOMINANCE is 5 dB, the setting for overlapping cells, because at 8 dB the model finds the outcome dependent on cycle timing. A refusal would also create no candidate, but no refusal rule applies to this window, whose first block lies after the warm-up of the running ingress
   * - ``top_search_neighbour``
     - default
     - test
     - neighbour job at 240 kHz with a cell in the window, one 300 SSB-rate samples before it (in the lead of the search interval) and one 200 after it (in the tail): only the first is reported
   * - ``top_search_two_cells``
     - default
     - top-long
     - review case 3: two N_ID2 0 cells 12 SSB-rate samples apart, the second 3 dB weaker, with no channel, over two periods of a neighbour job at 30 kHz; one entry, the first cell reported in period 0 and the second by the retry with the first N_ID1 excluded in period 1, each record against the model and within the fine-sync timing tolerance of its own first path. With the stronger cell's SSS cancelled, the weaker cell's second metric lies 3.1 dB below the first, and the retry's DMRS metric with the coherent test on its own SSS is 4,616
   * - ``top_search_same_nid2_far``, ``top_search_same_nid2_near``
     - default
     - top-long
     - review case 3 at the reset values on the three-path channel: N_ID 231 at +0.15 subcarrier and N_ID 42 3 dB weaker at −0.2 subcarrier, with their first paths 20 and 6 SSB-rate samples apart, over two periods of a neighbour job at 30 kHz and 20 dB SNR. Both cells must be reported, the weaker one from period 1, with no duplicate record, the count identity held, every record against the model, and each record within the fine-sync timing tolerance of its own first path (``top_search_timing``)
   * - ``top_search_same_nid2_weak_first``, ``top_search_same_nid2_half_range``
     - default
     - test
     - the pair of ``top_search_same_nid2_far`` on two other draws of the channel and the noise (seeds 11 and 71), over one period. In the first the weaker cell has slightly more energy on the SSS subcarriers and wins the first candidate, and in the second the coarse timing of the shared entry lies at the weaker cell's first path, 21 samples after the stronger one's. The cell that each case names must be reported, with every record against the model and within the fine-sync timing tolerance of its own first path
   * - ``top_search_same_nid2_early_weak``
     - default
     - test
     - the pair of ``top_search_same_nid2_far`` with N_ID 42 4 dB below N_ID 231 and its first path 16 SSB-rate samples ahead of N_ID 231's, over one period (seed 15). Fine sync stops inside its half range on the first path of N_ID 42, whose second metric stays below THR_SSS, and the SSS detector reports N_ID 231. Its record must match the model and lie within the fine-sync timing tolerance of its own first path, which the fine timing misses by two samples. The case fails on an SSS detector that measures only the retry, candidates with SECOND_VALID set and fine lags at an end of the half range
   * - ``top_search_dominance``
     - default
     - test
     - review case 7: a cell 30 dB above a weak cell of another N_ID2 4,000 SSB-rate samples later, on the three-path channel; exactly the two cells reported, no sidelobe or leakage record
   * - ``top_search_duplicate``
     - default
     - test
     - eight cells at 20 dB SNR with no channel in a neighbour job at 240 kHz with LMAX 8, SSB indices 0 to 7 with their PSS 1,400 SSB-rate samples apart at phases 300 to 10,100, offsets within ±0.5 subcarrier, a window of 12,000 samples from offset 100 and the reset search registers (seed 24). LMAX is set in the descriptor, and the stream places the eight SSBs at their case E positions. Every record and the completion must match the model, and each cell must be reported exactly once. The model's run creates 11 candidates, of which 8 are reported and 3 fail, and none ends as a duplicate, so the duplicate rule is reached at the top level by ``top_search_duplicate_meas_240k``. The cycle limit is 200,000
   * - ``top_search_weak_after_strong_240k``, ``top_search_weak_after_strong_min_30k``
     - default, reduced
     - test
     - the requirements' corner case of a cell 30 dB above a weak neighbour, in four neighbour jobs at 240 kHz with LMAX 8 (descriptor word 1 given in the case) and four at 30 kHz with one antenna, WINDOW_OFFSET 100 and WINDOW_LENGTH 3,200, at the reset search settings. Each job has its own two cells on a flat channel at 6 dB SNR: the weak cell with its PSS at phase 2,000, and a cell of another N_ID2 30 dB stronger with its PSS 1,500 SSB-rate samples earlier, so that the two SSBs do not overlap. Every record and completion is checked against the model, and both cells of every job must be reported. The strong PSS starts 244, 20, 52 and 84 input samples into its ingress block at 240 kHz and 244, 52, 116 and 180 at 30 kHz. The model, with the raised levels of clipped lags, creates 5, 2, 3 and 2 candidates at 240 kHz and 3, 3, 3 and 3 at 30 kHz. The cycle limits are 900,000 and 2.5 million
   * - ``top_search_weak_beside_strong_240k``
     - default
     - test
     - the same corner case with the strong PSS clipped by the ingress, which scales a block with the exponent of the block before. Eight neighbour jobs at 240 kHz with LMAX 8, WINDOW_OFFSET 100 and WINDOW_LENGTH 3,200 run one after another on one stream at 6 dB SNR with no channel, each with new cell IDs. In the first four the weak cell is alone with its PSS at phase 2,000. In the last four a cell of another N_ID2 30 dB stronger has its PSS at phase 500, and only noise lies in the blocks before it. The starts place the strong PSS 24, 38, 54 and 62 input samples into its ingress block, so that its cyclic prefix and most of its samples fall into a block scaled for noise, and each job of the first four has its weak cell at the block position of the weak cell of the matching later job. Every cell must be reported, and every record and completion must match the model, whose raised levels of saturated lags keep the strong cell's own SSS and PBCH peaks masked. The model creates 4, 6, 4 and 2 candidates in the jobs of the weak cell alone and 5, 2, 2 and 3 in those with both cells. The cycle limit is 1.2 million
   * - ``top_search_weak_beside_strong_min_30k``
     - reduced
     - top-long
     - the case of ``top_search_weak_beside_strong_240k`` at 30 kHz with one antenna, with the strong PSS 24, 38, 54 and 62 input samples into its ingress block. A 5 ms period holds only four of the jobs at this rate, so the stream has two segments, the four jobs of the weak cell alone in the first and the four with both cells in the second. The first segment's ``level`` is set so that both segments have the same scale. The model creates 6, 2, 5 and 1 candidates in the jobs of the weak cell alone and 3, 3, 2 and 3 in those with both cells. The cycle limit is 3.5 million, which takes about 35 s of simulation on one core, so the test runs in ``make top-long``
   * - ``top_search_clipped_strong_240k``
     - default
     - test
     - the case of ``top_search_weak_beside_strong_240k`` with the strong cell 40 and 46 dB above the noise, where the clamp cuts its PSS deepest. Twelve neighbour jobs at 240 kHz with LMAX 8, WINDOW_OFFSET 100 and WINDOW_LENGTH 3,200 run one after another on a flat channel, each with new cell IDs, at the reset values of the search, threshold and ingress registers. The stream has two segments of white noise, 0.0025 of full scale per input sample in the first and 0.0015 in the second, with the weak cells at 10 and 16 dB SNR, and no input sample saturates. Each segment starts with a job of the weak cell alone at phase 2,000, followed by five jobs in which a cell of another N_ID2 30 dB stronger has its PSS at phase 500, 22, 30, 42, 54 or 66 input samples into an ingress block that follows blocks of noise. Every cell must be reported, and every record and completion must match the model. The model creates 4, 13, 12, 10, 7 and 4 candidates in the jobs of the first segment and 3, 5, 6, 3, 5 and 2 in those of the second. The cycle limit is 1.3 million
   * - ``top_search_clipped_strong_min_30k``
     - reduced
     - top-long
     - the case of ``top_search_clipped_strong_240k`` at 30 kHz with one antenna. A 5 ms period holds only five of the jobs at this rate, so each segment has the job of the weak cell alone and four jobs with both cells, the strong PSS 22, 38, 54 and 66 input samples into its ingress block. The model creates 7, 8, 10, 9 and 8 candidates in the jobs of the first segment and 4, 12, 6, 7 and 11 in those of the second. The jobs end about 3.4 million cycles into the stream, so the test runs in ``make top-long``. The cycle limit is 4 million
   * - ``top_search_clipped_wrong_hyp_240k``
     - default
     - test
     - the case of ``top_search_clipped_strong_240k`` on a noise draw in which a peak of the strong cell's PSS at a wrong frequency hypothesis survives the mask ahead of the cell's own peak. One neighbour job at 240 kHz with LMAX 8, RETRY 1, WINDOW_OFFSET 100 and WINDOW_LENGTH 3,200 (descriptor word 1 given in the case) runs at the reset values of the search, threshold and ingress registers, on a flat channel with white noise at 0.0015 of full scale per input sample (seed 482637353). N_ID 608 lies 46 dB above the noise with no frequency offset and its PSS at phase 500, 40 input samples into an ingress block that follows blocks of noise, and N_ID 898 lies at 16 dB SNR 1,500 SSB-rate samples later. In the block of the strong PSS, list 2 receives two surviving peaks of N_ID 608 that merge into one entry: one at hypothesis 4 (+1 subcarrier) 7 samples before the PSS, and one at hypothesis 2 a sample after it and 8.4 dB stronger before the raise of clipped lags. Both cells must be reported, and every record and completion must match the model, which requests the entry at the timing and hypothesis of the second peak. A candidate issued at +1 subcarrier fails the SSS test, and the retry would fall after the job's one period, so a manager that requests the entry from its first peak does not report N_ID 608. The model creates 6 candidates. The job completes about 43,500 cycles into the stream, and the test ends after about 45,600 cycles. The cycle limit is 80,000
   * - ``top_search_duplicate_meas_240k``
     - default
     - test
     - the measurement average of a cell whose echo ends as a deferred duplicate. A neighbour job at 240 kHz with LMAX 8, WINDOW_OFFSET 100, WINDOW_LENGTH 2,000 and the reset search registers holds N_ID 417 at 20 dB SNR with no channel and its PSS at phase 800 and at the start of an ingress block, and a copy of its SSB 3 dB weaker 100 SSB-rate samples later (seed 2496). During this job the memory offers AWREADY in 5% and WREADY in 10% of the cycles and answers 200 to 1,500 cycles after the last W beat (the case's ``memory`` field), so the echo leaves the SSS detector and passes the DMRS detector while the cell's record waits for its write responses. A second job of the same geometry follows with the cell alone and every response within 1 to 8 cycles. The first job must report the cell once with DUPLICATE 1, and no soft bits of the echo may precede the completion in its entry. The second job's record must carry MEAS_COUNT 2, and RSRP, RSSI and SINR averaged over the two reported SSBs, as the model gives them unmasked. The first job breaks the model's bound on the time a record takes to become visible (Reference model, Limits), but no field of the case depends on it, because the echo ends as a duplicate whenever the cell's record becomes visible and no other candidate of the job is reported. The cycle limit is 300,000
   * - ``top_search_raster_behind_240k``
     - default
     - top-long
     - a cell at one raster point behind the SSB of a cell at the next. An initial job at 240 kHz with D = 1 searches two raster points 12 subcarriers apart (RASTER_NCO_STEP of −12 / 512 turns per input sample) for one period each, with LMAX 8 (descriptor word 1 given in the case), RETRY 1, CELLS_WANTED 32 and the reset values of the search, threshold and ingress registers. N_ID 126 lies 0.12 subcarrier off point 0 and N_ID 572 (N_ID2 2) on point 1, both at 20 dB SNR on a flat channel with white noise of 0.02 of full scale per input sample, and N_ID 572's PSS follows N_ID 126's by 3,074 SSB-rate samples (seed 12127). At point 1 the SSB of N_ID 126, 12 subcarriers off, leaves about 20 peaks of N_ID2 2 up to 26 dB over the floor, and their entries fill list 2 before the PSS peak of N_ID 572 arrives 37 dB over the floor. The specification lets that peak take the place of an entry that awaits a retry (Candidate manager, Lists). The number of candidates depends on cycle timing here, so the model refuses the case, and the job is checked by rule (``+test=top_search_rule``). N_ID 126 must be reported at point 0 and N_ID 572 at point 1, with no other cell record. Candidates may end as dropped, and CNT_OVERRUN must equal DROPPED. In model runs outside the make targets, the earliest, middle and latest timing bounds create 67, 55 and 45 candidates on this stream, and each reports exactly these two cells. Under each bound the peak of N_ID 572 finds 13 busy entries and 3 that await a retry in list 2, and takes the place of one of the latter. The test ends about 5.56 million cycles into the stream, which takes about 2.5 minutes of simulation on one core (``make top_search_raster_behind_240k``), so it runs in ``make top-long``. The cycle limit is 6 million
   * - ``top_search_hold``
     - default
     - top-long
     - review cases 5 and R4 over three periods of a neighbour job at 120 kHz: 16 beams of N_ID 300, then N_ID 303 6 dB stronger, so that its list is full when it arrives. Firmware leaves a result ring of two entries full until 600 input samples before the first SSB of period 1. The cells are those of the model's run without the hold, in which every cell is reported in period 0 by one candidate. Every record must be one of them and none may be reported twice. At most one cell of the full list may go unreported, which the replacement rule allows, and none whose SSB starts within 2,048 SSB-rate samples before N_ID 303. Such a cell's candidate is still in flight when the peak of N_ID 303 arrives, and in the model the last beam holds the weakest entry of the list (case R4). More cells must be reported after period 0 than can have lacked an entry there (case 5). CNT_OVERRUN must equal DROPPED. SEARCH_DOMINANCE is 5 dB, the setting for overlapping SSBs, because at 8 dB the SSS and PBCH symbols of the back-to-back beams take list entries and slots, and the model without the hold then creates 63 candidates and reports 14 of the 17 cells
   * - ``top_search_hold_restart``
     - default
     - top-long
     - the hold case with eight more cells, N_ID 301 to 311 of N_ID2 1 and 2, in two groups of four SSBs 250 input samples apart. Their candidates are still in flight when the ring restarts for period 1, which drops every held window. The checks of ``top_search_hold`` apply, except that a cell of a list that is not full may go unreported when the model, run on the same stream with the job starting one period later, does not report it either. With RETRY 0 such a cell's entry is retired, so RETIRED must count every such cell
   * - ``top_search_queue_15k``, ``_30k``, ``_120k``, ``_240k``
     - default
     - top-long
     - four cells (N_ID 300, 100, 200 and 402) in a neighbour job at 20 dB SNR, their PSS 12, 31, 50 and 200 SSB-rate samples apart at 15, 30, 120 and 240 kHz, so that the four windows complete within 4,500 cycles. At 120 and 240 kHz they take SEARCH_DOMINANCE 5 dB, firmware's setting for overlapping cells, because at 8 dB the model finds their outcome dependent on cycle timing. Every record and the completion are checked against the model and the latency of each record against 20,000 cycles. At least four candidates must be created, the windows of all four SSBs must be complete before the first record is visible, and every reported candidate must have been in flight with a complete window together with the others (up to four). A window counts as complete 16 samples after its last ring index. Because the SSBs overlap, the model reports 3, 2, 2 and 4 of the cells at 15, 30, 120 and 240 kHz and ends the other candidates of the 48, 36, 34 and 15 created as failures
   * - ``top_malformed_window``
     - default
     - test
     - five neighbour jobs that the interface specification rejects, then one that runs at 240 kHz: WINDOW_LENGTH zero, WINDOW_OFFSET + WINDOW_LENGTH one past the 5 ms period, the sum carried past 24 bits (an offset of 0xFF_FFFF with a length of 1, and an offset of 1 with a length of 0xFF_FFFF), and a sum one past a 160 ms period. The testbench derives each status from the descriptor by the rule of the specification, and every completion (malformed, no candidate) and the last job's record are checked against the model, with JOB_REJECTED raised
   * - ``top_malformed_cells_wanted``
     - default
     - test
     - two initial jobs with CELLS_WANTED 0 and 33 and three neighbour jobs with 0, 33 and 255, then a neighbour job at 240 kHz with CELLS_WANTED 1 that ends early after its one cell, and a tracking job with CELLS_WANTED 255, which tracking jobs ignore. The testbench derives the malformed statuses from the descriptors, and every completion and both cell records are checked against the model, with JOB_REJECTED raised. The other search tests set CELLS_WANTED 32, the largest value, because they count every candidate of the job.
   * - ``top_malformed_reserved``
     - default
     - test
     - a walk of the reserved bits of the job descriptor at 240 kHz: 212 descriptors, each well formed apart from one reserved bit. They set every reserved bit of the common words (the three job types in turn), of the words of each type that also carry a field (words 6 and 8 of an initial job, 6 and 7 of a neighbour job, 6 and 7 of a tracking job, and the first word of each cell of a tracking job of eight cells, cell c taking every eighth of its 16 reserved bits from c on), and one bit of each wholly reserved word of the initial and neighbour jobs. A neighbour job that finds a cell and a tracking job with NUM_CELLS 1, whose words of cells 1 to 7 are all ones and are ignored, run before the walk. The testbench takes the fields from the tables of the interface specification, checks that each job sets at most one reserved bit and that the walk reaches every bit listed, and expects malformed exactly for the walked jobs. Each walked job must complete within 2,000 cycles of the completion before it, so a missed bit, whose job then runs, fails at that job rather than at the cycle watchdog. Every completion and both cell records are checked against the model, with JOB_REJECTED raised. ``dv/tests/gen_malformed_reserved.py`` writes the case file
   * - ``top_search_abort``
     - default
     - test
     - ABORT 1,300 SSB-rate samples after the PSS of the first cell of a neighbour job, with its candidate in flight and some units gated (read from CG_STATUS); the completion of the aborted job, status aborted with CREATED and ABORTED of one, and the next job's records against the model run with ``--abort at``, and every clock-gate enable is low at the end
   * - ``top_search_enable_clear``
     - default
     - test
     - ENABLE cleared at the same point: the search job completes as the model run with ``--enable-clear at`` says, no descriptor is fetched while ENABLE is clear, and the next job runs to the model's records after it is set again
   * - ``top_search_err_record``, ``top_search_err_soft``
     - default
     - test
     - the two neighbour jobs of ``top_search_abort`` with SLVERR on the write of the first cell record, or DECERR on its first soft-bit burst: the completion takes entry 0 with status bus error, CREATED 2, FAILED 1 and ABORTED 1, BUS_ERROR and CNT_BUS_ERROR of one, and the next job reports its cell, each record and the final registers against the model run with ``--bus-error``
   * - ``top_search_err_younger``
     - default
     - test
     - a neighbour job at 240 kHz and 20 dB SNR with N_ID 555 and, 1,100 input samples later and at the same time, N_ID 301 and 302, SEARCH_DOMINANCE 3 dB so that the cells' own three candidates are the only ones (at 5 dB a peak on an SSS symbol is dispatched too and the model finds the outcome dependent on cycle timing), and every memory response 875 to 1,000 cycles after its request. SLVERR on the second cell record, while the third record has issued soft-bit writes before the error returned (checked in the write log): the first record visible, the completion in entry 1 with status bus error, CREATED 3, REPORTED 1 and ABORTED 2, and the next job's cell in entry 2 after the killed record's soft bits, all against the model
   * - ``top_search_err_completion``
     - default
     - test
     - SLVERR on the completion of the first job of ``top_search_err_record``, with the second job prefetched: its cell record visible as the model says, the STATUS checks of ``top_err_completion``, STATUS 0x14 and the final registers against the model, no fetch or write for 5,000 cycles, RES_PI and JOB_CI held. After a hard reset both jobs run again from the start of the stream to the records of the model's run without the error, the second descriptor read again
   * - ``top_search_err_descriptor``
     - default
     - test
     - SLVERR on every beat of the first descriptor of the same case: status bus error with JOB_ID 0 and no candidate, CNT_BUS_ERROR of eight, and the next job against the model
   * - ``top_search_noise``
     - default
     - top-long
     - initial job on noise only at 15 kHz: completion with no cell record
   * - ``top_wrap_track``, ``top_wrap_search``
     - default
     - test
     - the timebase forced to 2^32 − 16,384 before the stream, so that the 32-bit SSB-rate index wraps inside the window of a tracking job at 240 kHz and inside the timing window of a neighbour job at 30 kHz; every record against the model with TIMING moved by the offset
   * - ``top_ring_stop``
     - default
     - test
     - a tracking job of N_ID 640 at 240 kHz, then, with the ingress idle, the timebase moved forward by 2^32 − 16,384 input samples and a tracking job of N_ID 77, whose SSB lies 16,384 samples after that of N_ID 640 in the stream. The ring's input then stops for less than a ring length short of 2^32 input samples, counting the stream between the two ingress runs, and the second window lies on exactly the 32-bit SSB-rate indices of the first, whose samples the ring still holds. Both records against the model with TIMING moved by the jump
   * - ``top_meas_key_age``
     - default
     - test
     - four tracking jobs of N_ID 321, SSB index 0, on a stream of four segments at 61.44 Msps: 240 kHz with D = 0, then three at 120 kHz with D = 1, the last after a timebase jump of 2^31 input samples (2^30 SSB-rate samples). MEAS_COUNT must read 1, 1, 2 and 1, because the second numerology starts its own average, the third job continues it, and the jump leaves it too old. Every record against the model, whose table is keyed and aged in the same way
   * - ``top_gating_240k``
     - default
     - test
     - tracking of one cell at 240 kHz with one SSB per 5 ms, enables measured over one whole period as in ``top_power`` and held to 3%; the duty is four times that of the 20 ms period of the requirement

The job after an abort or after ENABLE is set again has a START far enough ahead that its first period starts there whatever the time of the abort, so the model's records still apply to it.

A cell of ``top_search_hold_restart`` whose period-0 candidate is dropped by the restart is dispatched again from its period-1 peak. In the model, the candidates of N_ID 304 and 305 on their period-1 peaks end as identity failures, although both cells are reported in period 0, and their entries are retired. The make target therefore also builds ``search_hold_restart_late_120k``, the same stream with the job starting at period 1, checks that its beat file equals that of the case, runs the model on it and passes its records to the test with ``+late``. The restart can kill the candidate that the sequencer is offering to fine sync, which withdraws the offer as the Kill rule allows, so fine sync's check of a held candidate (``a_cand_hold``) exempts a candidate whose slot is killed.

Long tests
----------

Besides the search tests whose dwell covers whole periods, three tests run over whole burst periods at the input rate, for millions of cycles. Like those, they are left out of ``make test`` and ``make coverage`` and run with ``make top-long``, which prints the latency and power figures and fails when a test fails.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - Checks
   * - ``top_drift_240k``
     - default
     - one tracking job of two cells over four 5 ms periods at 240 kHz with D = 0, on a sample clock that drifts by −6 input samples per period, with the three-path channel at 8 dB SNR; every record against the model, whose drift rule moves the expected timing of each period
   * - ``top_power``, ``top_power_240k``
     - default
     - one tracking job of one cell over three 20 ms periods at 15 or 240 kHz with D = 0; ACTIVE_CYCLES is cleared 40,000 cycles after firmware has read the first cell record, and ACTIVE_CYCLES and TOTAL_CYCLES are read two periods (14,745,600 cycles) later, when exactly two more cell records must have been read; the enables must be active in at most 3% of the cycles, and every record is checked against the model

In ``top_drift_240k`` the SSBs move by −6 input samples per period. In the model each cell's measured timing lies 6 samples before its expectation in period 1, and the drift rule, at −2 and then −3 samples per period, brings the error down to 4 and 3 samples in periods 2 and 3. The windows of those periods move with the drift, and so do the PSS quality, the metrics and the soft bits of their records. With a drift rule that truncated the quarter error toward zero, or kept no drift, the model's records of periods 2 and 3 differ, so the test checks the rule and its rounding. ``top_power`` and ``top_power_240k`` measure two whole periods between two idle points, with the ingress warm-ups, the candidates of the second and third SSB and the job's completion inside them.

Latency
-------

The latency of a cell record is counted from the cycle in which the stream source delivered the beat holding the candidate's last SSB sample (the last sample of SSB symbol 3 on the direct path, from ``ssbs.txt``) to the end of the APB read that first shows RES_PI past the record. RES_PI is read back to back during the latency tests, so the figure is at most a few cycles above the true one. Each record is matched to its SSB by N_ID and timing. Every ``LATENCY`` line gives the ring index of the SSB's last sample and its position in a block of 256. A latency test fails when its SSBs do not end in each of the first, middle and last quarters of a block (positions 0 to 63, 96 to 159 and 192 to 255). ``make latency`` runs the four latency tests, prints the largest latency of each, and fails when a record takes longer than 20,000 cycles or a test fails. ``make top-long`` prints the largest latency of each of the four initial-search tests and the four queued-search tests, which fail on the same target. Only the queued-search tests give the latency of four queued candidates.

In the search tests RES_PI is polled back to back from 4,000 input samples before the first cell of the period in which it is found. ``top_search_queue_15k`` to ``top_search_queue_240k`` poll RES_PI from the start. Their four cells have their PSS within about 4,500 cycles of each other, so the four windows are complete before the first record. With overlapping SSBs the detectors fail some candidates, and only at 240 kHz are all four cells reported.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Test
   * - every numerology tracked and reported, with two antennas
     - ``top_track_*``, ``top_latency_*``
   * - offsets of +0.25, −0.25, +1.25 and −1.25 subcarriers
     - ``top_track_15k``, ``top_track_120k``, ``top_track_240k``, ``top_track_30k``, and on search jobs ``top_search_15k`` to ``top_search_240k``
   * - SSB end in the first, middle and last quarter of a block
     - ``top_latency_*``
   * - four candidates queued
     - ``top_latency_*``
   * - a tracked entry that ends in a failure
     - ``top_track_15k``
   * - job ring wrap, empty and refilled; result ring full and drained
     - ``top_job_ring_wrap``, ``top_job_ring_empty``, ``top_result_ring_full``
   * - each malformed and each unsupported reason of the interface specification
     - ``top_job_ring_wrap``, ``top_unsupported_min``
   * - backpressure on AW, W, AR, B and R; SLVERR and DECERR on reads and writes
     - ``top_axi_stress``, ``top_err_*``
   * - a stream burst of 8 beats, and one of 64
     - ``top_track_15k``, ``top_beat_drop``
   * - abort in flight and with no job; ENABLE cleared with a prefetched job
     - ``top_abort_in_flight``, ``top_enable_clear``
   * - hard reset with a job active and one prefetched, access in the first cycle after it
     - ``top_reset_mid_job``, ``top_reset_min``, and the lone resets of ``top_reset_alone``
   * - each of the ten interrupt causes
     - all tests together, from the causes each test reports at its end

Not covered yet
---------------

Tracking with one antenna cannot run, because the reduced build also removes TRACK and no shipped build removes RX2 alone. Every burst period lasts at least 1.84 million cycles at the input rate, so tracking over several periods (review cases R5 and R6) and the power target run only in ``make top-long``. An initial search needs 1.84 million cycles, far too many for Icarus, so Icarus runs a neighbour search only. In ``top_search_hold`` the weakest entry, the last beam, is in flight when the stronger peak arrives. Review case R2 needs a queued dispatch whose window is older than every held window, because each drop of a held window frees a slot for the oldest queued dispatch. ``top_search_stale`` builds one from the order in which the manager queues the requests of one search block. A stale answer is not visible at the ports apart from the candidate that is not created, which a refusal would also leave out. A failed completion write kills every candidate, but at the ports none can be in flight then, because a job writes its completion only after all its candidates have ended and the next job starts only when JOB_CI advances. The ring's rule that a slot skipped by gaps never serves a block 2^24 blocks later needs 2^20 laps of the ring, which only the ring's own testbench reaches (phase gap laps). The duplicate check of a search job that reports more than 32 cells, up to CELLS_WANTED + 7, is not exercised at the top level.

Runs
----

Runs on the current sources
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below were made on clones of the current sources, on an eight-core machine that ran synthesis, layout and gate-level builds beside all of them but ``.ci/run``. ``.ci/run`` ran on a clean clone with an empty HOME and ``CI_JOBS=6``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Run
     - Result
     - Measured
   * - ``.ci/run``
     - passed
     - 6 steps passed and 0 failed, 147 tests passed and 0 failed, 17.1 minutes on an otherwise idle machine (lint 0.3, elab 4.5, formal 3.7, test 12.6, coverage 0.1 and mutants 4.6, the steps overlapping). Line coverage 99.0% (8,005 of 8,086), branch coverage 97.1% (2,985 of 3,073), every cover point hit. Mutants 26 killed, 0 survived, 2 waived and 2 equivalent
   * - ``make latency``
     - passed
     - worst record latency over 12 records per numerology 11,653, 10,201, 9,103 and 8,961 cycles at 15, 30, 120 and 240 kHz
   * - ``make top-long``
     - passed
     - all 21 tests, with three jobs. Initial search, two cells, 7,862, 6,624, 5,926 and 6,160 cycles at 15, 30, 120 and 240 kHz. Four queued candidates 10,341 (3 records, 48 candidates), 6,403 (2, 36), 9,650 (2, 15) and 13,224 cycles (4, 12). Tracking enables 2.21% (327,344 of 14,745,607 cycles) at 15 kHz and 0.17% (26,376 of 14,745,607) at 240 kHz. ``top_search_min_30k`` 102 candidates with 2 reported
   * - ``make perf-earliest``
     - passed
     - no late FFT window in 1,000 streams at 0 dB with two antennas or with one. 4 and 22 windows more than 6 samples ahead of the first path, 35 and 41 of 200 noiseless streams one sample ahead in the bit-accurate mode
   * - ``make perf-quant``
     - passed
     - 90% detection at −4.92 dB in the bit-accurate mode and −4.93 dB in the floating-point mode, a loss of 0.01 dB, with thresholds of 1,804, 1,735 and 829 and noise dispatching in 37.93% of the windows
   * - ``make perf-detect``
     - passed
     - correct N_ID in 1,078 of 1,078 reports (100.00%) with two antennas and 887 of 893 (99.33%) with one at −3 dB. Residual CFO 0.468% RMS (largest 1.72%) and 0.641% (largest 2.21%) at 0 dB
   * - ``make perf-rtl-exact``
     - passed
     - the chain testbench matched 88,652 fields of 74 candidates with no mismatch, and the top-level runs of 100 input streams matched 174 records and 63,936 soft bits with no mismatch

``make perf-rtl-exact`` took its thresholds from a calibration of the same model in the build folder of the ``make perf-quant`` run above.

Gated state
-----------

``dv/tb/ff_tb_bind_gated.sv`` is bound into ``ff_cell_search`` in the Verilator builds (Icarus has no ``bind``). For every clock gate of a datapath unit and for the RE buffer gate it asserts that the unit's registered outputs keep their value in the cycle after one in which its enable is low and ``test_mode_i`` is low, and it prints how many cycles each gate was closed. Outputs that a unit forms without a register from its inputs are left out. Every top-level Verilator test runs with it. On a copy of the RTL with the demodulator's enable forced low while its clock kept running, ``a_demod_gated`` fired.

Mutants
-------

``dv/mutants.tsv`` holds 30 one-line faults, deliberate test bugs that are never applied to the tree. ``scripts/mutants.py`` drew the lines with ``shuf`` across the units, each unit with a fixed share and half of them in control logic, and picked each fault from a fixed list of operators. ``make mutants`` first runs every named test on the unchanged RTL, then applies each row to a copy of ``rtl/`` and runs its test there. A fault is killed when the test fails by a check, an assertion or its cycle watchdog. A build error or a wall-clock time-out is no kill. ``make mutant-proofs`` runs the eqy proofs of ``dv/mutants/``.

Each copy is built in a work folder of its own, which holds the copy as ``rtl/`` and links to the rest of the tree. The generated C++ then names the same source paths as a build of the tree, so ccache serves the Verilator run-time objects. A unit testbench is compiled as one C++ file, so every copy compiles its own testbench again. Only the make target of the row's test is built. The variables below change how the target runs.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Variable
     - Default
     - Effect
   * - ``MUTANT_JOBS``
     - 1
     - copies built and run at once
   * - ``MUTANT_FLAGS``
     - empty
     - ``coverage`` builds the copies with the flags of the coverage builds, as CI does, to reuse the objects of its ``make test``
   * - ``MUTANT_BASELINE``
     - ``build/mutants/baseline.txt``
     - results of the unchanged tests. Pointed at the results of ``make test``, it takes them instead of running the named tests again.
   * - ``MUTANT_TIMEOUT``
     - 900
     - wall-clock limit of one test in seconds

``make mutants`` fails when a row survives that ``dv/mutants.tsv`` does not mark as waived or equivalent, when a row ends without a verdict (a build error or a time-out, for example), or when more than two rows are marked waived. m05 and m18 are the two waivers, both equivalent but not provable with eqy, for the reasons given in their rows. m22 and m28 are marked equivalent, and ``make mutant-proofs`` proves them so. The verdicts of the run on the current sources are given in Runs on the current sources.

In m15 a distance of exactly zero between the first expectation of a tracked cell and the setup bound (microarchitecture specification, Sequencer, Tracking schedule) goes through the restoring division instead of straight to period 0. ``test-seq`` has two cases at that boundary. The first holds the timebase while the cell is set up, so the distance is exactly zero, and checks that period 0 is chosen. m15 survives it. The second runs the timebase at two input samples per cycle and finds by bisection over HALF_FRAME the smallest value whose first period is period 0, which puts the expectation exactly on the bound, from four points of a ring block. With m15 one of these jobs completes with its only window skipped as late (SKIPPED 1), which a correct schedule never does at that bound, and ``test-seq`` fails on the counts of the completion record.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL together with the cover points above. It builds both top-level testbenches again under ``build/coverage`` with ``--coverage-line`` and ``--coverage-user``, and runs every top-level test that runs in Verilator with the case files and plusargs of ``make test``. It also runs the unit tests listed in ``dv/coverage.mk``, each of which reaches code that no top-level test reaches. The data of the passing tests is merged with ``verilator_coverage``, and ``build/coverage/report`` receives the summary, the merged data, an lcov file, annotated sources and the list of uncovered lines and arms.

The same data can come from ``make test``. ``make test-coverage`` runs ``make test`` with every Verilator testbench built for coverage and every Verilator test writing its data to ``build/coverage/data``. ``make coverage-report`` then merges the data of the tests that ``make coverage`` runs, taking their verdicts from the results file named by ``COVERAGE_RESULTS``, and applies the same checks. CI runs the two in that order (see Continuous integration).

The target fails when a test fails or writes no coverage data, when line or branch coverage is below 90%, when a module with procedural code has no coverage point, when an exclusion is malformed or covers no point, when code excluded as unreachable or elaboration-only was hit, or when a cover point is not hit.

Verilator places a line point on each procedural statement and a branch point on each arm of an ``if``, each case item and each side of a conditional operator. A line is covered when a point on it ran. An arm is counted once per source position, over all instances and both builds. Continuous assignments without a conditional operator and the functions of packages carry no point, and ``rtl/macros`` is left out. Verilator 5.052 loses the count of an arm that ends in a ``return`` statement, so such an arm and its lines appear as missed even when they ran. The report marks them and counts them as missed, which makes the figures a lower bound.

The cover points are ``cover property`` statements in ``dv/coverage_points.sv``, which is bound into ``ff_tb_top`` in the coverage builds only. Their counts are read from the merged data, because ``get_coverage()`` returns 0 in Verilator.

.. list-table:: Cover statements
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Observed as
   * - every numerology tracked and reported, with two antennas
     - a cell record of a tracking job becomes visible, for each SCS, in the default build
   * - offsets of ±0.25 and ±1.25 subcarriers
     - a cell record is built with a total CFO within 0.25 subcarrier of each offset
   * - SSB end in the first, middle and last quarter of a block
     - a cell record whose last SSB sample, from its fine timing, falls in samples 0 to 63, 96 to 159 or 192 to 255 of a ring block
   * - four candidates queued
     - four slots hold live candidates with complete windows
   * - a tracked entry that ends in a failure
     - a slot of a tracking job ends as a failure
   * - job ring wrap, empty and refilled, result ring full and drained
     - JOB_CI advances from the last entry, a job starts after JOB_EMPTY, RESULT_FULL is raised, and RESULT_WAIT clears
   * - each malformed and each unsupported reason
     - a descriptor is decoded with each reason of the interface specification, the unsupported reasons only on well-formed descriptors that the block rejects
   * - backpressure on AW, W, AR, B and R, SLVERR and DECERR
     - valid without ready on AW, W and AR, a write response owed while the memory withholds B, a gap inside a read burst, and each error response on R and B
   * - stream bursts of 8 and 64 beats
     - 8 and 64 back-to-back accepted beats
   * - abort in flight and with no job, ENABLE cleared with a prefetched job
     - ABORT with a live slot, ABORT with no job active, and ENABLE falling while a job is prefetched
   * - hard reset with a job active and one prefetched, access in the first cycle after it
     - the reset port falls one cycle after a job was active with another prefetched, and PSEL is high in the first cycle after the block's reset ends
   * - each of the ten interrupt causes
     - each cause event taken by IRQ_STATUS

In the ring's own sample count, which includes the ingress delay, the late SSB of ``top_latency_15k`` and ``top_latency_30k`` ends in the first quarter of the next block. Only the 120 and 240 kHz latency tests end an SSB in the last quarter.

``dv/coverage_exclusions.txt`` holds one exclusion per line, with the file and line range, a kind and the reason. Kind ``unreachable`` marks code the design cannot reach, such as the default arm of a full case. Kind ``elaboration`` marks a function that is called only for a localparam. Kind ``verification`` marks assertion-only or simulation-only code. Code of the first two kinds must show no hit.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 34 14 52

   * - Lines
     - Kind
     - Reason
   * - ``ff_dmrs_sss.sv`` 23 to 29
     - elaboration
     - the state tables of the two m-sequences are localparams
   * - ``ff_fft_twiddle.sv`` 32 to 44
     - elaboration
     - ``lane_factor`` sets a localparam of each lane
   * - ``ff_demod_read.sv`` 177
     - unreachable
     - a request fires only in the three request states that the case lists
   * - ``ff_meas.sv`` 486, ``ff_seq_track.sv`` 271, ``ff_seq_grid.sv`` 185
     - unreachable
     - default arm of a case that lists every state of its enum

Results
~~~~~~~

The last coverage data came from the test step of ``.ci/run`` on the current sources (see Runs on the current sources), which ran ``make test-coverage`` and then ``make coverage-report`` with six jobs. 147 tests of ``make test`` passed.

.. list-table::
   :header-rows: 1
   :widths: 28 14 34 24

   * - Measure
     - Target
     - Measured
     - Make target
   * - line coverage
     - 90%
     - 99.0% (8,005 of 8,086)
     - ``make coverage-report``
   * - branch coverage
     - 90%
     - 97.1% (2,985 of 3,073)
     - ``make coverage-report``
   * - cover points
     - every point of the test plan
     - every point
     - ``make coverage-report``

The target passed. ``c_malformed_window_length``, a neighbour job with WINDOW_LENGTH zero, is reached by ``top_malformed_window``.

Continuous integration
----------------------

``.ci/run`` checks a clean clone with an empty HOME. It looks for every tool it uses, installs gcc and ccache with apt-get when they are missing, creates a Python environment in ``build/venv`` from ``dv/requirements.txt``, and then runs the six steps below as one ``make ci`` with ``CI_JOBS`` jobs (by default as many as the machine has cores, from ``nproc``). A missing tool fails the run before the first step. The steps share the jobserver of that make, so a core that one step leaves idle is taken by another. Coverage and mutants start after the test step, because they read its results and reuse its objects, and the other steps start at once. Each step writes its output to ``build/ci/STEP.log`` and prints a line when it ends, and a failed step never stops the others. After the last step the logs are printed in the order of the table, then the verdict and wall time of every step, and the last line reads ``N passed, N failed`` over the six steps.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Step
     - Make goals
     - Checks
   * - lint
     - ``lint``
     - Verilator and slang on both builds
   * - elab
     - ``elab``
     - Yosys elaboration of both builds
   * - test
     - ``test-coverage``
     - ``make test``, in the coverage builds
   * - coverage
     - ``coverage-report``
     - the targets of ``make coverage``, from the data of the test step
   * - formal
     - ``formal``
     - every proof and assertion testbench
   * - mutants
     - ``mutants mutant-proofs``
     - every row of the mutant table and the eqy proofs, with the results of the test step as baseline

The test step is ``make test`` with the build flags, sources and plusargs that ``make coverage`` adds (``make test-coverage``). Its verdicts are those of ``make test``, because the same tests run on the same case files, plusargs and known failures, and only the builds carry the coverage counters and the cover points. Every Verilator test writes its data to ``build/coverage/data``. The coverage step merges the data of exactly the tests that ``make coverage`` runs, so its figures are those of ``make coverage``. ``make test`` and ``make coverage`` remain targets of their own.

A make called from another make joins the caller's jobserver. ``TEST_JOBS``, ``COVERAGE_JOBS`` and ``MUTANT_JOBS`` set the number of jobs only when their target runs without ``-j``.

Build flags
~~~~~~~~~~~

Every C++ compile of a Verilator build goes through ccache when it is installed. CI keeps the cache in ``build/ccache``, so a run starts with an empty cache and its times do not depend on an earlier run. Verilator marks the code that runs once at start, such as constructors, random initial values and the coverage tables, as slow, and every build compiles it at -O0. The top-level and formal testbenches compile the rest at -O1, because their tests run longer.

Unit testbenches compile all their C++ at -O0, because at -O1 gcc takes minutes on models that most unit tests run for only seconds. A unit testbench is also compiled as one C++ file (``VM_PARALLEL_BUILDS=0``), which parses the Verilator headers once and needs no precompiled header. The mutant copies are built with the flags of the test step, so ccache serves the Verilator run-time objects, but each copy compiles its own testbench again.

``make test`` starts ``test-seq-power`` and ``top_search_iverilog`` first, and ``make mutants`` starts the rows of ``test-seq`` and ``test-cand`` first, because they take longest and would otherwise be left to end the run alone.

Run times
~~~~~~~~~

CI is aimed at half an hour of wall time. The steps overlap, so their wall times add up to more than the total. The times of the run on the current sources are given in Runs on the current sources.
