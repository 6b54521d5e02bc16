Common cells
============

Every unit builds its storage, clock gating, reset release and stream buffering from a small set of shared cells. The RAM wrappers decide whether an array is held in flops or in ASAP7 macros, the clock gate is the one place where a gating cell is instantiated, and the reset synchronizer is the one place where the reset is released to the clock. The FIFO and the skid buffer carry valid and ready handshakes with registered outputs. None of these cells has a build option.

RAM wrappers
------------

``ff_ram_1p`` is a single-port RAM and ``ff_ram_1r1w`` has one read port and one write port. Both take ``Depth`` and ``Width`` as parameters, and the address width is ``$clog2(Depth)``. Neither has a reset port, because a RAM holds only data.

.. list-table:: ``ff_ram_1p`` ports
   :header-rows: 1
   :widths: 20 8 72

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - clock
   * - ``req_i``
     - in
     - access in this cycle
   * - ``we_i``
     - in
     - the access is a write (with ``req_i``), otherwise a read
   * - ``addr_i``
     - in
     - word address, below ``Depth``
   * - ``wdata_i``
     - in
     - write data
   * - ``rdata_o``
     - out
     - read data

.. list-table:: ``ff_ram_1r1w`` ports
   :header-rows: 1
   :widths: 20 8 72

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - clock
   * - ``we_i``, ``waddr_i``, ``wdata_i``
     - in
     - write strobe, address and data
   * - ``re_i``, ``raddr_i``
     - in
     - read strobe and address
   * - ``rdata_o``
     - out
     - read data

Read data appears in the cycle after the read request and is held until the next read, whatever writes happen in between. Before the first read ``rdata_o`` is undefined. In ``ff_ram_1r1w`` a read and a write of the same address in one cycle return the old word, and the new word can be read from the next cycle on. The flop implementation and the macro models behave the same way, so a unit sees no difference whichever the wrapper chooses. An address at or beyond ``Depth`` is an error, and an assertion reports it when ``Depth`` is not a power of two.

Macro mapping
~~~~~~~~~~~~~

Each wrapper chooses between flops and one kind of ASAP7 macro by estimated footprint. The macro tables and the choice are functions of ``ff_ram_pkg``, which ``ff_ram_1p`` calls for its single-port RAMs and ``ff_ram_1r1w`` for its register files.

For every candidate of its kind, the wrapper counts the tiles it needs (``ceil(Depth / macro depth)`` rows times ``ceil(Width / macro width)`` columns) and multiplies the count by the candidate's footprint with its placement halo. That footprint is the LEF size widened by 2 µm on each side, the halo the flow keeps free around every macro. The candidate with the smallest total wins. On equal totals the candidate with fewer tiles wins, and on a further tie the earlier entry of the table below.

With bits = ``Depth`` × ``Width``, the array is then built

- from the chosen macro above 4,096 bits (``FlopMaxBits``), because the flow refuses inferred memories above that size,
- from flops below 1,024 bits (``MacroMinBits``),
- otherwise from the chosen macro when its total footprint is below the flop estimate of 0.73 µm² per bit, and from flops when it is not.

The flop estimate comes from the PSS search's spectrum banks, which took about 1,500 µm² each for 64 × 32 bits in flops, write enables and read multiplexers included (Physical design, Small arrays). The floor keeps small register arrays in flops. A macro would save at most about 540 µm² there and would add a block to place, with its halo, among the unit's logic.

A capture ring bank (256 by 160) therefore takes five ``fakeram7_256x32`` (2,843 µm² with halos, against 3,278 µm² for one ``fakeram7_256x256``), and a spectrum bank of the PSS search (64 by 32) takes one ``fakeregfile_64x64`` (396 µm², against 419 µm² for two ``fakeregfile_32x46`` and about 1,495 µm² in flops).

.. list-table:: Macro candidates (size from the platform LEF)
   :header-rows: 1
   :widths: 14 24 10 10 20 22

   * - Wrapper
     - Macro
     - Depth
     - Width
     - Size (µm)
     - Footprint with halo (µm²)
   * - ``ff_ram_1p``
     - ``fakeram7_256x256``
     - 256
     - 256
     - 33.25 × 84.00
     - 3,278.00
   * - ``ff_ram_1p``
     - ``fakeram7_2048x39``
     - 2,048
     - 39
     - 20.33 × 166.60
     - 4,150.69
   * - ``ff_ram_1p``
     - ``fakeram7_128x64``
     - 128
     - 64
     - 16.72 × 21.60
     - 530.43
   * - ``ff_ram_1p``
     - ``fakeram7_256x32``
     - 256
     - 32
     - 8.36 × 42.00
     - 568.56
   * - ``ff_ram_1p``
     - ``fakeram7_256x34``
     - 256
     - 34
     - 8.93 × 42.00
     - 594.78
   * - ``ff_ram_1p``
     - ``fakeram_256x128``
     - 256
     - 128
     - 16.72 × 84.00
     - 1,823.36
   * - ``ff_ram_1p``
     - ``fakeram_256x64``
     - 256
     - 64
     - 16.72 × 42.00
     - 953.12
   * - ``ff_ram_1r1w``
     - ``fakeregfile_128x64``
     - 128
     - 64
     - 8.36 × 33.60
     - 464.73
   * - ``ff_ram_1r1w``
     - ``fakeregfile_64x64``
     - 64
     - 64
     - 8.36 × 28.00
     - 395.52
   * - ``ff_ram_1r1w``
     - ``fakeregfile_32x46``
     - 32
     - 46
     - 6.08 × 16.80
     - 209.66

The candidates are the macros of the flow configuration (Physical design, Flow settings). Other macros of the platform, such as ``fakeram7_64x256``, are not candidates. Tiles of one row share the row's chip enable (``ce_in``, or ``wen_in`` and ``ren_in``), which decodes the address bits above the macro address. Columns take consecutive slices of the data, and unused bits of the last column are written as zero. The register files have their ``wmask_in`` tied to all ones, since no unit writes partial words. The ``rclk`` and ``wclk`` pins both take ``clk_i``.

.. list-table:: Mapping of the arrays in the design
   :header-rows: 1
   :widths: 18 20 22 10 30

   * - Array
     - Unit
     - Shape
     - Count
     - Realization
   * - capture ring bank
     - capture ring
     - 256 × 160, one port
     - 4 (2 without RX2)
     - 5 × ``fakeram7_256x32``
   * - RE buffer
     - RE buffer
     - 256 × 256, one port
     - 3
     - 1 × ``fakeram7_256x256``
   * - sample ring
     - PSS search
     - 64 × 320 (64 × 160 without RX2)
     - 1
     - 5 × ``fakeregfile_64x64`` (3 without RX2)
   * - best buffer
     - PSS search
     - 48 × 280
     - 1
     - 5 × ``fakeregfile_64x64``
   * - spectrum bank
     - PSS search
     - 64 × 32 (32 × 32 without RX2)
     - 8
     - 1 × ``fakeregfile_64x64`` (1 × ``fakeregfile_32x46`` without RX2)
   * - antenna buffer
     - PSS search, RX2 only
     - 16 × 256
     - 1
     - 6 × ``fakeregfile_32x46``
   * - frame buffer bank
     - FFT engine, input and output
     - 64 × 32
     - 16
     - 1 × ``fakeregfile_64x64``
   * - lag power bank
     - fine sync
     - 16 × 34
     - 8
     - flops, below the floor

The macros do not keep their output after a cycle without a read, as the platform's own model shows. The macro implementation therefore remembers whether the previous cycle was a read and which row it addressed, and keeps a copy of ``rdata_o`` in a hold register that drives the output after every other cycle. Both wrappers take these three registers and the row multiplexer from ``ff_ram_readout``. The registers have no reset because they only steer read data, which is undefined until the first read.

Macro models
~~~~~~~~~~~~

``rtl/macros`` holds behavioural models of the macros the wrappers use, with the module and pin names of the platform (``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out`` for the RAMs, and ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``, ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out`` for the register files). All pins are active high. The models are for simulation only. Synthesis leaves out this folder and takes the macros from their Liberty and LEF files.

After every cycle without a read, including a write cycle, the models drive an unknown value on the read output. In Icarus this is X, and in Verilator with ``--x-assign unique`` it is a random value, so a wrapper that relied on a held macro output would fail its test. The register file model writes through ``wmask_in`` and returns the old word on a read of the address written in the same cycle.

Clock gate
----------

``ff_clock_gate`` is the only gating cell in the design. The sequencer drives one per datapath unit, and the FFT engine uses it for its stages and lanes.

.. list-table:: ``ff_clock_gate`` ports
   :header-rows: 1
   :widths: 20 8 72

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - free-running clock
   * - ``en_i``
     - in
     - enable, from a flop on ``clk_i``
   * - ``test_mode_i``
     - in
     - forces the gate open
   * - ``clk_o``
     - out
     - gated clock

The enable (or ``test_mode_i``) is captured by a latch that is transparent while ``clk_i`` is low, and ``clk_o`` is ``clk_i`` ANDed with the latch. An enable asserted in cycle *n* therefore lets through the rising edge that ends cycle *n*, and a change of ``en_i`` while ``clk_i`` is high has no effect until the clock falls. ``clk_o`` has no glitches and no edges of its own.

The define ``FF_ASAP7`` selects the implementation. The synthesis flow sets it, and the wrapper then instantiates ``ICGx1_ASAP7_75t_R`` (``CLK`` from ``clk_i``, ``ENA`` from ``en_i``, ``SE`` from ``test_mode_i``, ``GCLK`` to ``clk_o``), a positive-edge integrated clock gate with the same latch-and-AND function. Without the define the latch model is compiled, which is what every simulation and the elaboration check use. The platform lists ``ICG*`` as don't-use, which keeps synthesis from inferring these cells but not from keeping an instance. This path has been read with slang but not yet run through synthesis.

The simulation model is race-free in both simulators because ``clk_o`` is a continuous assignment. Its rising edge is evaluated in the same active region as the edge of ``clk_i``, ahead of every nonblocking update, so a flop on ``clk_o`` samples the same values as a flop on ``clk_i`` in that time step. Driving ``clk_o`` from a procedural block with a nonblocking assignment moves the gated edge behind the updates of the free clock domain. A model changed that way failed the unit test in Icarus, where every free-to-gated transfer shifted by one cycle, and passed in Verilator, so the test runs in both simulators.

Reset synchronizer
------------------

``ff_reset_sync`` asserts its output as soon as ``rst_ni`` falls and releases it on the second rising edge of ``clk_i`` after ``rst_ni`` rises, through two flops with asynchronous reset. With ``test_mode_i`` high the output follows ``rst_ni`` directly so that scan controls the reset.

.. list-table:: ``ff_reset_sync`` ports
   :header-rows: 1
   :widths: 20 8 72

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - clock
   * - ``rst_ni``
     - in
     - asynchronous reset, active low
   * - ``test_mode_i``
     - in
     - bypass for scan
   * - ``rst_no``
     - out
     - reset with synchronous release, active low

FIFO
----

``ff_fifo`` is a first-in first-out queue with a type parameter ``T`` for its entries and a ``Depth`` of one or more, which need not be a power of two. The entries are flops, so ``Depth`` × ``$bits(T)`` must not exceed 4,096 bits, and elaboration stops with an error above that. A deeper queue belongs in a RAM wrapper.

.. list-table:: ``ff_fifo`` ports
   :header-rows: 1
   :widths: 20 8 72

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, asynchronous reset
   * - ``flush_i``
     - in
     - empties the queue at the next clock edge
   * - ``in_valid_i``, ``in_ready_o``, ``in_data_i``
     - in, out, in
     - write side, a transfer when valid and ready are both high
   * - ``out_valid_o``, ``out_ready_i``, ``out_data_o``
     - out, in, out
     - read side, oldest entry first
   * - ``count_o``
     - out
     - number of entries, ``$clog2(Depth + 1)`` bits

``in_ready_o`` and ``out_valid_o`` are registered and depend only on the number of entries, so there is no combinational path from one side to the other. A full queue accepts a new entry in the cycle after a read frees a place, and an empty queue presents an entry in the cycle after it was written. With both sides active the queue moves one entry per cycle. ``out_data_o`` is a multiplexer on the entry flops and stays stable while ``out_valid_o`` is high and ``out_ready_i`` low.

``flush_i`` discards every entry, including one written in the same cycle, and leaves the queue empty and ready after the clock edge. A read handshake in the flush cycle has no further effect. During reset both ``in_ready_o`` and ``out_valid_o`` are low, and ``in_ready_o`` rises at the first clock edge after the reset is released, so no transfer is accepted before then.

Skid buffer
-----------

``ff_skid`` is a two-entry buffer with a type parameter ``T`` that registers a handshake in both directions at full throughput. It has the same write and read ports as ``ff_fifo`` without ``flush_i`` and ``count_o``. The output register holds the word being offered. A word that arrives while the output stalls is parked in a second register, and ``in_ready_o``, which is registered, falls for as long as that register is full. One word per cycle passes when ``out_ready_i`` stays high. As in the FIFO, ``in_ready_o`` and ``out_valid_o`` are low during reset and ``in_ready_o`` rises at the first clock edge after release.

Assertions
----------

Each cell ends with concurrent assertions. ``ff_fifo``, ``ff_skid`` and ``ff_ram_1p`` write each property as one Boolean expression, because the formal proofs read them with Yosys. ``ff_ram_1r1w`` and ``ff_reset_sync`` write theirs as implications, which Icarus cannot parse, so its builds leave them out (``__ICARUS__``). Verilator checks every property in every test, and Icarus checks none (``-gsupported-assertions``).

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Cell
     - Assertion
     - Property
   * - RAM wrappers
     - ``a_addr_range``, ``a_waddr_range``, ``a_raddr_range``
     - an access address is below ``Depth``
   * - ``ff_reset_sync``
     - ``a_assert_follows``
     - the output is low whenever the input is low
   * - ``ff_reset_sync``
     - ``a_release_delayed``
     - outside test mode, a high output implies the input was high two edges earlier
   * - ``ff_fifo``
     - ``a_no_push_full``, ``a_no_pop_empty``
     - no write transfer when full, no read transfer when empty
   * - ``ff_fifo``
     - ``a_count_range``, ``a_valid_matches_count``
     - the count stays within ``Depth``, and the output is valid exactly when the count is not zero
   * - ``ff_fifo``, ``ff_skid``
     - ``a_out_valid_kept``, ``a_out_data_kept``
     - a stalled output stays valid and unchanged (a flush ends a stall)
   * - ``ff_skid``
     - ``a_ready_only_empty``, ``a_skid_implies_out``
     - no ready while the spare register is full, and the spare register is used only behind a full output register

Verification
------------

The unit tests are in ``dv/unit/common`` and run through ``make test-common`` (Verilator) and ``make test-common-icarus``. Each testbench prints one final ``TEST PASSED`` or ``TEST FAILED`` line and has a cycle watchdog. All four pass in Verilator and in Icarus in ``.ci/run`` on the current sources (Verification, Runs on the current sources).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``test-common-ram``
     - eleven ``ff_ram_1p`` and eleven ``ff_ram_1r1w`` shapes, flops and every mapped macro, the shapes of the design, arrays on either side of the floor, with 2,000 cycles of random reads and writes against a reference array, read data held across idle and write cycles, same-address read and write in the register files, and the mapping of each shape against the rule above
   * - ``test-common-fifo``
     - ``ff_fifo`` at depths 1, 2, 4, 5 and 16 (one with a struct type) and ``ff_skid`` with two types, each with random valid and ready in balanced, filling, draining and streaming phases, random flushes, and an asynchronous reset in mid-traffic followed by a write attempt in the first cycle after it, compared against a queue model every cycle
   * - ``test-common-gate``
     - a free-clock flop feeding a gated flop and a gated register behind a module port, returned to a free-clock flop, under a steady, a random and a closed enable with test mode, compared every cycle with the same path modelled in the free domain, plus a second gate whose enable changes only while the clock is high, with every gated edge checked to coincide with a free edge
   * - ``test-common-reset``
     - immediate assertion, release on exactly the second edge for 40 pulses of random length and phase (some shorter than a cycle), and the test-mode bypass
