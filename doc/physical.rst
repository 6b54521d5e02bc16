Physical design
===============

The block is synthesized with the stock OpenROAD flow scripts (ORFS, found through ``$FLOW_HOME``) on the ASAP7 PDK. Every run, whether of the whole block or of one unit, uses the same flow configuration ``syn/config.mk`` and the same constraints ``syn/constraint.sdc``. Synthesis reads the sources of ``rtl/ff_cell_search.f`` with the slang frontend and the define ``FF_ASAP7``, and leaves out ``rtl/macros``, whose models stand in for the macros in simulation only. A module missing from the file list is found by its name in ``rtl/``.

Every module instantiated by the top of a run is kept as a module of its own, and everything below it is flattened into it. The synthesis report therefore gives cells, area and slack per unit, and optimization does not cross a unit boundary. The clock gates and the reset synchronizer of the top are flattened into the top.

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - frontend
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, ``VERILOG_DEFINES = -D FF_ASAP7``
   * - mapping target
     - ``ABC_CLOCK_PERIOD_IN_PS = 2712``
   * - corners
     - ``CORNER = WC`` for synthesis and timing, ``CORNERS = WC BC`` for layout. Each corner reads its standard-cell Liberty files and the macro Liberty files.
   * - macros
     - the ten candidates of the RAM wrappers in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``GDS_ALLOW_EMPTY = fake.*``, ``MACRO_PLACE_HALO = 2 2``
   * - adder mapping
     - ``ADDER_MAP_FILE`` empty
   * - memories
     - mapped before the flow's memory check by ``syn/canonicalize.tcl`` (see below)
   * - floorplan
     - ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60``

``-noabc`` drops the generic ABC pass inside Yosys ``synth``. The flow maps the netlist to ASAP7 cells with its own ABC run afterwards, which takes the clock period as its target.

The define ``FF_ASAP7`` makes ``ff_clock_gate`` instantiate ``ICGx1_ASAP7_75t_R``. The platform lists ``ICG*`` as don't-use, which only stops the mapper from choosing the cell. Each run counts the ``ff_clock_gate`` instances read and the ``ICGx1_ASAP7_75t_R`` cells in the netlist, and the report fails if they differ.

Yosys turns the case statements of the generated tables (twiddles, arctangents and the like) into read-only memories, and slang turns small unpacked arrays of registers into memories with one read port per use. The flow refuses every memory above 4,096 bits, which is meant for writable arrays, so ``syn/canonicalize.tcl`` maps the tables to logic and the small arrays to flops before that check. The small arrays must be mapped early also because the check pass of Yosys spends hours on a memory with many wide read ports, such as a halfband delay line with 58 read ports of 1,008 bits. An array above 4,096 bits is left for the flow to refuse, since it belongs in a RAM wrapper.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Constraint
     - Value
     - Applies to
   * - clock ``clk_i``
     - 2,712.674 ps (368.64 MHz)
     - the clock port
   * - maximum input delay
     - 542.5 ps (20 %)
     - every other input, including ``rst_ni`` and ``test_mode_i``
   * - minimum input delay
     - 20 ps
     - every other input
   * - maximum output delay
     - 542.5 ps (20 %)
     - every output
   * - minimum output delay
     - −10 ps
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input except ``rst_ni``
   * - input transition
     - 50 ps
     - ``rst_ni``
   * - load
     - 2 fF
     - every output

A unit port meets a register of a neighbouring unit, so a fifth of the period is left outside the unit on either side, and a feed-through from an input to an output has the remaining three fifths. The minimum delays stand for the fast-corner clock-to-output of the driving register and the hold time of the receiving one. The reset reaches thousands of flops and gets its buffer tree only in layout. Driven by one ``BUFx2`` it would show a slew of tens of nanoseconds after synthesis (a candidate manager path from ``rst_ni`` had −21 ns of slack that way), so it is given the slew of a buffered net instead. The constraints contain no false path, multicycle path or case analysis.

Timing after synthesis
~~~~~~~~~~~~~~~~~~~~~~

OpenSTA times the synthesized netlist at the slow corner (``WC``) with an ideal clock and no wires, so its slack is an upper bound. Only data pins are checked. The reset net has no buffer tree before placement, so the recovery and removal checks of the asynchronous resets are left to the layout. Each first-level instance is a path group of its own (the flops of its unit), the flops of the top form one group, and the outputs another. A synthesis run fails on negative setup slack. Hold slack is reported but does not fail the run, because hold is repaired after clock tree synthesis.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - What it does
   * - ``make synth``
     - synthesizes ``ff_cell_search``, times the netlist and writes the report. It fails on an error of the flow, a lost clock gate, negative setup slack, or a line of the statistics or timing records that the report script cannot parse.
   * - ``make synth-UNIT``
     - the same for the module ``ff_UNIT`` alone (for example ``synth-pss_search``), with the module's own submodules kept
   * - ``make sta``, ``make sta-UNIT``
     - times a netlist already synthesized and writes its report again, for example after a change of the constraints
   * - ``make pnr``
     - runs ``pnr-UNIT`` for every unit in ``PNR_UNITS`` (``syn/syn.mk``), one after another
   * - ``make pnr-UNIT``
     - copies ``rtl/`` and ``syn/``, runs the whole flow on ``ff_UNIT`` and then the sign-off check, which fails on an unrouted net, a router DRC violation, or negative setup or hold slack at either corner with extracted parasitics. It refuses a unit above 40,000 cells after synthesis and ends with ``gate-UNIT`` on the synthesized netlist.
   * - ``make gate-UNIT``
     - simulates the synthesized netlist of ``ff_UNIT`` in Icarus with the platform cell models and the macro models. Every register starts unknown and data inputs stay unknown, and the test fails if a control output is unknown in any cycle after reset or if no transfer completes. The testbench is ``dv/gate/tb_gate_UNIT.sv``.

Each synthesis run writes its work folder to ``build/syn/ff_UNIT`` and its report to ``report.txt`` in that folder. ``scripts/syn_report.py`` writes the report from the flow's cell statistics, the Yosys logs and the timing records of ``syn/sta.tcl``. The full path reports are ``sta/setup.rpt`` and ``sta/hold.rpt``.

.. list-table:: Report sections
   :header-rows: 1
   :widths: 30 70

   * - Section
     - Content
   * - cells and area per unit
     - for every kept module and the top's own logic: cells, area, share of the area in flops, macro area, and the worst setup and hold slack of its flops. The last row holds the design totals and the worst slack of the whole netlist. The lines below give the output slack, the clock gate count and the run time and peak memory of Yosys.
   * - RAM macros
     - every macro by unit, with its count and area
   * - worst setup paths
     - the ten paths of least setup slack, at most one per endpoint, with start and end points

Results
-------

Every figure below was measured by the make target named in its table at the slow corner with an ideal clock and no wires. Areas are Liberty cell areas and include macros.

Whole block
~~~~~~~~~~~

``make synth`` does not complete yet. The block elaborates and passes the coarse passes of Yosys in about 50 minutes with a peak of 2.6 GB, which fits the machine, but the flow then refuses ``ff_fine_sync_power``. Its span energies (``lag_span_q``, 128 by 34 bits, 4,352 bits) are a register array above the 4,096-bit limit outside a RAM wrapper. The canonicalization step now stops on such an array in the first minutes of a run. Until the array moves behind ``ff_ram_1r1w``, the whole block has no cell count, area or slack from this flow, and the units below are the only ones synthesized from this tree.

Units
~~~~~

.. list-table:: Synthesis of single units (``make synth-UNIT``)
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Module
     - Cells
     - Area (µm²)
     - Macro area (µm²)
     - Setup slack (ps)
     - Hold slack (ps)
   * - ``ff_pss_search``
     - 222,133
     - 32,088.4
     - 2,293.2
     - 728.5
     - 15.0
   * - ``ff_cand_mgr``
     - 117,122
     - 14,468.4
     - 0
     - 732.3
     - 34.5

No setup path fails in these units. The worst setup path of the PSS search runs from the FFT output beat (``fft_out_beat_i``) into the squares of ``ff_pss_lag``, and that of the candidate manager from ``period_i`` into the block phase of ``ff_cand_lag``.

Area
~~~~

Small arrays in flops take most of the area. ``ff_ram_1r1w`` builds every array of at most 4,096 bits from flops. In ``ff_pss_search`` the eight spectrum banks (``g_spectrum``, 64 by 32 bits each) hold 16,640 of the unit's flops, and with their write enables and read multiplexers they make up most of the 12,141.6 µm² of its top level, about 1,500 µm² per bank. A ``fakeregfile_64x64`` macro holds the same bank in a footprint of 234 µm². The FFT engine has 16 banks of the same shape in its input and output frame buffers.

The wrapper should choose by footprint rather than by a fixed bit count. A macro should be taken when its area is below that of the flop array, which for ``ff_ram_1r1w`` is the case from about 512 bits (a ``fakeregfile_32x46`` holds 1,472 bits in 102 µm²). From the figures above, moving the eight spectrum banks and the 16 FFT frame buffer banks to ``fakeregfile_64x64`` would save an estimated 10,000 µm² in the PSS search and 20,000 µm² in the FFT engine. The FFT figure assumes that its banks cost what the spectrum banks cost, since the FFT engine has not been synthesized from this tree. The macros keep the wrapper's read timing, so no unit changes. The cost is 24 more macros to place, each with its halo, and the macro read path (clock to output of the register file) must be timed against the unit logic behind it.

The candidate list (``ff_cand_list``, 75,171 cells) holds its sorted entries as one wide register that every operation rewrites, and the check pass of Yosys takes about three minutes on it.

Layout
------

The whole block is far past 40,000 cells, the size to which a layout run is held here, so ``make pnr`` lays it out unit by unit from the same configuration and constraints. ``pnr-UNIT`` refuses a unit above 40,000 cells after synthesis. Of the units measured, the PSS search and the candidate manager are both above that size, so they must be split further (each of their kept submodules can be the top of a layout run) or shrink first, for example through the macro change above. The reduced build (define ``FF_BUILD_MIN``), which drops the second antenna, FR2 and tracking, runs through the same configuration with ``FF_FLIST=rtl/ff_cell_search_min.f`` on the make command line, and its units have not been measured yet.

Not run
-------

- ``make synth`` to completion, because of the register array in ``ff_fine_sync_power`` described above.
- ``make synth-UNIT`` for the units of the top level other than those in the table. A unit run takes 15 minutes or more on a shared machine, and the whole block is meant to be measured by ``make synth``.
- ``make pnr`` and ``make gate-UNIT``. No layout has been run, and no synthesized netlist has been simulated. The three gate-level testbenches (``dv/gate``) pass against the RTL in Icarus.
