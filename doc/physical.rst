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
   * - virtual clock ``clk_neighbour``
     - same period, 150 ps source latency
     - the clock of every input and output delay below
   * - ideal latency of ``clk_i``
     - 150 ps
     - synthesis and placement, before the clock is propagated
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

A unit port meets a register of a neighbouring unit, so a fifth of the period is left outside the unit on either side, and a feed-through from an input to an output has the remaining three fifths. The minimum delays stand for the fast-corner clock-to-output of the driving register and the hold time of the receiving one. The port delays count from the clock of that neighbouring register, which arrives after the insertion delay of its own unit's tree. That delay is given as the source latency of the virtual clock ``clk_neighbour``, one figure for every unit and both corners. Before clock tree synthesis ``clk_i`` carries the same figure as ideal latency, so synthesis sees the same budgets as without it. The figure and its reason are given with the layout (Port timing in layout). The reset reaches thousands of flops and gets its buffer tree only in layout. Driven by one ``BUFx2`` it would show a slew of tens of nanoseconds after synthesis (a candidate manager path from ``rst_ni`` would have −21 ns of slack), so it is given the slew of a buffered net instead. The constraints contain no false path, multicycle path or case analysis.

Timing after synthesis
~~~~~~~~~~~~~~~~~~~~~~

OpenSTA times the synthesized netlist at the slow corner (``WC``) with an ideal clock and no wires, so its slack is an upper bound. Only data pins are checked. The reset net has no buffer tree before placement, so the recovery and removal checks of the asynchronous resets are left to the layout. Each first-level instance is a path group of its own (the flops of its unit), the flops of the top form one group, and the outputs another. A synthesis run fails on negative setup slack. Hold slack is reported but does not fail the run, because hold is repaired after clock tree synthesis.

Whole-block synthesis
---------------------

The whole block is not synthesized in one run, because ABC maps the kept units of a run one after another and a single run of ``ff_cell_search`` would spend hours in mapping. ``make synth`` builds it from runs that can share the machine:

1. every unit of the top level in a run of its own (``synth-UNIT``), each with its own report,
2. the top level with every unit as a black box (``synth-top``), which leaves the clock gates, the reset synchronizer and the wiring of the top,
3. one OpenSTA run that reads the netlist of the top and those of the units, links them as ``ff_cell_search`` and times the whole block with ``syn/constraint.sdc`` at the slow corner.

Every run uses the same configuration and constraints. In the top-level run, ``syn/canonicalize.tcl`` elaborates the whole design and then turns every unit named in ``FF_BLACKBOX_UNITS`` into an empty black box. The black box is renamed from the name slang derives from the instance path (``ff_fft$ff_cell_search.u_fft``) to the unit's own module name (``ff_fft``), which is the top module of the unit run. The flow's ``SYNTH_BLACKBOXES`` is not used, because slang refuses a black box with type parameters. A black-box unit must be instantiated exactly once, and the top must pass it its default parameters, since the unit run elaborates those. Every unit of the top level meets both conditions. The top-level run stops at the netlist, because the flow's next step loads it into OpenROAD, which refuses the black boxes.

The timing run refuses a module defined in two netlists, since OpenSTA would keep the later one without a message. It then links with black boxes disabled and fails on any message of the link, such as a missing module, a port of the top that a unit netlist lacks, or a port of another width. A unit netlist older than the top is caught this way. A path between units is timed from flop to flop through both units and the wiring of the top, so the port budgets of the constraints apply only at the ports of the block. A path through a port of any unit is a crossing path, and the report lists the worst of them with the unit at either end.

In a unit run the reset is a port with the 50 ps transition of a buffered net. Linked with the top, it becomes one net from the reset synchronizer to the ``rst_ni`` pin of every unit, on the order of ten thousand flop pins on one inverter, which gives a delay of tens of nanoseconds (−82 ns of slack from ``test_mode_i`` through the reset into the stream interface's ``s_axis_rsp_o``). ``syn/sta.tcl`` therefore gives the cell driving the ``rst_ni`` pins of the units no delay and a transition of 50 ps, as the constraints give ``rst_ni``, and the report names that cell. The paths up to the cell's input are timed as usual. The buffer tree of the net is built in layout.

``make synth`` fails when a unit run fails (a unit fails on its own negative setup slack, as in ``synth-UNIT``), when the top-level run fails, when a module is missing or differs at link, when a line of a unit's or the block's records cannot be parsed, and on negative setup slack of the whole block. It is meant to be run as ``make -j2 synth``. The unit runs are started longest first (``SYN_LONG_UNITS`` in ``syn/syn.mk``), so that the two jobs end close together.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - What it does
   * - ``make synth``
     - synthesizes the whole block from the unit runs and the top-level run, times it as one design and writes the report (see the whole block above). It fails on an error of the flow, a lost clock gate, a module missing at link, negative setup slack, or a line of the statistics or timing records that the report script cannot parse.
   * - ``make synth-top``
     - synthesizes ``ff_cell_search`` with every unit of the top level as a black box
   * - ``make synth-UNIT``
     - the same for the module ``ff_UNIT`` alone (for example ``synth-pss_search``), with the module's own submodules kept
   * - ``make synth-units``
     - runs ``synth-UNIT`` for every unit of the top level. The runs are independent, so ``make -j2 -k synth-units`` runs two at a time and finishes the others when one fails.
   * - ``make sta``, ``make sta-UNIT``
     - times netlists already synthesized and writes the report again, for example after a change of the constraints. ``make sta`` links the netlists of the top-level run and of every unit as ``make synth`` does.
   * - ``make synth-pnr-ENTRY``
     - synthesizes the layout entry ``ENTRY`` (module ``ff_ENTRY`` with the overrides of ``PNR_PARAMS.ENTRY``) as its layout run does, into ``build/syn/pnr-ENTRY``
   * - ``make pnr``
     - runs ``pnr-ENTRY`` for every entry in ``PNR_ENTRIES`` (``syn/syn.mk``), one after another
   * - ``make pnr-ENTRY``
     - copies ``rtl/`` and ``syn/``, runs the whole flow on the entry and then the sign-off check, which fails on an unrouted net, a router DRC violation, or negative setup or hold slack at either corner with extracted parasitics. It refuses an entry above 40,000 cells after synthesis and ends with ``gate-ENTRY`` on the netlist the run synthesized.
   * - ``make gate-ENTRY``
     - simulates the netlist of ``ff_ENTRY`` in Icarus with the platform cell models and the macro models (the synthesized netlist of ``synth-ENTRY``, or the one named by ``GATE_NETLIST``). Every register starts unknown and data inputs stay unknown, and the test fails if a control output is unknown in any cycle after reset or if no transfer completes. The testbench is ``dv/gate/tb_gate_ENTRY.sv``.
   * - ``make gate-top``
     - simulates the linked netlists of ``make synth`` in Icarus from unknown state (see Whole block at gate level). The test fails if a control output of the block is unknown in any cycle after reset, if the ID register does not read back known, or if no input beat is taken. The testbench is ``dv/gate/tb_gate_top.sv``.
   * - ``make top_track_240k_gate``
     - runs the top-level test ``top_track_240k`` on the linked netlists in Verilator, with the records checked against the reference model as in the RTL test
   * - ``make power``
     - simulates the power scenarios on the RTL with SAIF tracing, carries the activity over to the linked netlists of ``make synth`` and reports internal, switching and leakage power per unit with OpenSTA (see Power). It fails when a simulation reports an error or no window, when OpenSTA finds fewer pins than the mapping wrote, or on a record the report script cannot parse.

Each synthesis run writes its work folder to ``build/syn/ff_UNIT`` and its report to ``report.txt`` in that folder. The top-level run and the report of the whole block are in ``build/syn/ff_cell_search``. ``scripts/syn_report.py`` writes the report from the flow's cell statistics, the Yosys logs and the timing records of ``syn/sta.tcl``. The full path reports are ``sta/setup.rpt`` and ``sta/hold.rpt``.

.. list-table:: Report sections
   :header-rows: 1
   :widths: 30 70

   * - Section
     - Content
   * - cells and area per unit
     - for every kept module and the top's own logic: cells, area, share of the area in flops, macro area, and the worst setup and hold slack of its flops. The last row holds the design totals and the worst slack of the whole netlist. The lines below give the output slack, the clock gate count and the run time and peak memory of Yosys. In the report of the whole block, a unit's row holds its whole unit run, the top level row holds the top's own cells without the black boxes, and the run time is the sum over all runs.
   * - RAM macros
     - every macro by unit, with its count and area
   * - worst setup paths
     - the ten paths of least setup slack, at most one per endpoint, with start and end points
   * - worst paths through unit ports
     - whole block only. The ten crossing paths of least setup slack and the one of least hold slack, each with the instance it starts and ends in (``port`` for a port of the block, ``top level`` for a flop of the top), and the worst of them that runs from one unit to another. The timing run lists the ten worst per path group, so a path between units can be missing from the table only if ten crossing paths into the same group are worse.

Results
-------

Every figure below was measured by the make target named in its table at the slow corner with an ideal clock and no wires. Areas are Liberty cell areas and include macros.

Whole block
~~~~~~~~~~~

The whole block was built from the runs that ``make synth`` makes, one ``make synth-UNIT`` per unit and ``make synth-top``, and then timed by ``make sta``. Every unit run synthesized the current sources of its unit. The block meets the clock at the slow corner with +340.8 ps of setup slack.

.. list-table:: Whole block (``make synth``)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - cells
     - 2,104,533 (90 of them in the top level)
   * - area
     - 296,408.8 µm², of which 23,417.4 µm² in macros
   * - worst setup slack
     - 340.8 ps, in fine sync's correlator (``u_fine_sync/half_q[1]`` to ``u_fine_sync/u_corr/part1_im_q[3][31]``)
   * - worst hold slack
     - 33.3 ps, from ``apb_req_i[36]`` into the register file
   * - worst setup path between two units
     - 503.2 ps, from ``u_stream_in/timebase_o[32]`` to ``u_ring/u_windows/bad_q[0]``
   * - worst hold path between two units
     - 61.3 ps, from the demodulator into the RE buffer
   * - clock gates
     - 25 in RTL, 25 in the netlists
   * - RAM macros
     - 16 ``fakeregfile_64x64`` in the FFT engine, 18 ``fakeregfile_64x64`` and 6 ``fakeregfile_32x46`` in the PSS search, 20 ``fakeram7_256x32`` in the capture ring, 3 ``fakeram7_256x256`` in the RE buffer

The timing run takes about 3 to 8 minutes in 6.1 GB, ``make synth-seq`` about 2 minutes and ``make synth-top`` under a minute. The Yosys time of all unit runs is 15,144 s with up to four runs and other work sharing an eight-core machine, the longest being fine sync (3,364 s), the DMRS detector (3,143 s) and the candidate manager (1,985 s).

Units
~~~~~

A unit run uses the default parameters of the module, which are those the top level passes. Every unit meets the clock at the slow corner on its own. The capture ring has the least slack, from its timebase input to the flags of bad windows in ``ff_ring_windows``, where the input takes a fifth of the period as its port budget. Of the datapath units fine sync has the least, in its correlator.

.. list-table:: Synthesis of single units (``make synth-UNIT``)
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Module
     - Cells
     - Area (µm²)
     - Macro area (µm²)
     - Setup slack (ps)
     - Hold slack (ps)
   * - ``ff_stream_in``
     - 844
     - 136.8
     - 0
     - 1,583.0
     - 51.3
   * - ``ff_csr``
     - 13,145
     - 1,697.1
     - 0
     - 1,184.3
     - 33.3
   * - ``ff_seq``
     - 65,133
     - 9,089.2
     - 0
     - 1,105.0
     - 5.3
   * - ``ff_ingress``
     - 218,604
     - 29,233.6
     - 0
     - 765.2
     - 39.7
   * - ``ff_ring``
     - 36,707
     - 11,505.9
     - 6,879.7
     - 211.6
     - 17.9
   * - ``ff_fft``
     - 196,907
     - 29,623.9
     - 3,660.0
     - 1,036.1
     - 35.5
   * - ``ff_pss_search``
     - 154,648
     - 25,458.0
     - 4,617.7
     - 716.3
     - 8.1
   * - ``ff_cand_mgr``
     - 150,385
     - 18,646.6
     - 0
     - 803.6
     - 34.5
   * - ``ff_fine_sync``
     - 351,347
     - 43,738.4
     - 0
     - 340.8
     - 34.5
   * - ``ff_demod``
     - 216,387
     - 26,843.6
     - 0
     - 854.2
     - 5.9
   * - ``ff_rebuf``
     - 4,567
     - 9,031.3
     - 8,260.0
     - 1,873.1
     - 10.1
   * - ``ff_sss``
     - 219,582
     - 28,266.0
     - 0
     - 704.0
     - 33.1
   * - ``ff_dmrs``
     - 386,370
     - 51,092.8
     - 0
     - 725.7
     - 47.4
   * - ``ff_meas``
     - 73,410
     - 9,699.4
     - 0
     - 1,072.8
     - 59.4
   * - ``ff_dma``
     - 16,407
     - 2,334.3
     - 0
     - 1,158.8
     - 21.2

.. list-table:: Worst setup path of each unit (``make synth-UNIT``)
   :header-rows: 1
   :widths: 16 14 12 29 29

   * - Module
     - Group
     - Slack (ps)
     - Start point
     - End point
   * - ``ff_stream_in``
     - ``outputs``
     - 1,583.0
     - ``rst_ni``
     - ``s_axis_rsp_o``
   * - ``ff_csr``
     - ``outputs``
     - 1,184.3
     - ``ssb_index_i[0]``
     - ``ssb_offset_o[12]``
   * - ``ff_seq``
     - ``ff_seq``
     - 1,105.0
     - ``u_slots/win_open_o[65]$_DFFE_PN0P_/QN``
     - ``g_track.u_track.skipped_o[2]$_DFFE_PN0P_/D``
   * - ``ff_ingress``
     - ``u_nco``
     - 765.2
     - ``job_i[26]``
     - ``u_nco/phase_low_q[13]$_DFF_P_/D``
   * - ``ff_ring``
     - ``u_windows``
     - 211.6
     - ``timebase_i[32]``
     - ``u_windows/bad_q[0]$_DFFE_PN0P_/D``
   * - ``ff_fft``
     - ``ff_fft``
     - 1,036.1
     - ``g_stage[2].u_stage.g_twiddle.u_twiddle.g_lane[1].g_mult.twiddle_q[13]$_SDFF_PP0_/Q``
     - ``g_stage[2].u_stage.g_twiddle.u_twiddle.g_lane[6].g_mult.rr_q[29]$_DFF_P_/D``
   * - ``ff_pss_search``
     - ``u_result``
     - 716.3
     - ``fft_out_beat_i[114]``
     - ``u_result/u_lag.square_im_q[125]$_DFFE_PP_/D``
   * - ``ff_cand_mgr``
     - ``u_lag``
     - 803.6
     - ``ctrl_i[34]``
     - ``u_lag/u_floor.product_q[39]$_DFFE_PN0P_/D``
   * - ``ff_fine_sync``
     - ``u_corr``
     - 340.8
     - ``half_q[1]$_DFFE_PN0P_/QN``
     - ``u_corr/part1_im_q[3][31]$_DFF_P_/D``
   * - ``ff_demod``
     - ``u_extract``
     - 854.2
     - ``u_extract/shift3_q[0]$_DFF_P_/Q``
     - ``u_extract/r_im_q[4][10]$_SDFF_PP0_/D``
   * - ``ff_rebuf``
     - ``ff_rebuf``
     - 1,873.1
     - ``wr_valid_i``
     - ``g_buffer[0].u_ram.g_macros.g_row[0].g_col[0].g_256x256.u_macro/addr_in[7]``
   * - ``ff_sss``
     - ``u_resid``
     - 704.0
     - ``cand_q[252]$_DFFE_PP_/Q``
     - ``u_resid/u_main_seq.x1_q[3]$_DFFE_PP_/D``
   * - ``ff_dmrs``
     - ``u_own``
     - 725.7
     - ``cand_q[305]$_DFFE_PP_/Q``
     - ``u_own/u_excluded_seq.x1_q[5]$_DFFE_PP_/D``
   * - ``ff_meas``
     - ``ff_meas``
     - 1,072.8
     - ``job_i[58]``
     - ``high_q[15]$_DFF_P_/D``
   * - ``ff_dma``
     - ``outputs``
     - 1,158.8
     - ``kill_i[0]``
     - ``end_o[5]``


.. list-table:: RAM macros of single units (``make synth-UNIT``)
   :header-rows: 1
   :widths: 22 30 16 16

   * - Module
     - Macro
     - Count
     - Area (µm²)
   * - ``ff_ring``
     - ``fakeram7_256x32``
     - 20
     - 6,879.7
   * - ``ff_fft``
     - ``fakeregfile_64x64``
     - 16
     - 3,660.0
   * - ``ff_pss_search``
     - ``fakeregfile_32x46``
     - 6
     - 494.5
   * - ``ff_pss_search``
     - ``fakeregfile_64x64``
     - 18
     - 4,123.2
   * - ``ff_rebuf``
     - ``fakeram7_256x256``
     - 3
     - 8,260.0

Three structures of the DMRS detector keep its longest paths within the period without adding latency:

- The CORDIC vector input is registered in the cycle before the vector state. The path from the best hypothesis through the drift mux, the drift sum, the width search and the shift would otherwise end in the first CORDIC stage.
- The magnitudes of the 16 correlation components are merged with an OR into one register, and the detection shift is formed from its leading one in the last pilot drain cycle, so no path runs from the pilot correlations through the width search of all hypotheses. The correlations are final several cycles before that cycle, which the assertion ``a_corr_settled`` checks.
- The channel sweep loads the x2 states of the selected hypothesis into the first pair of Gold generators, so the channel estimate takes its sequence bits without a hypothesis mux in front of its first stage.

Small arrays
~~~~~~~~~~~~

The RAM wrappers choose flops or macros by estimated footprint, with 0.73 µm² per bit in flops (Common cells, Macro mapping). The estimate is taken from a 64 × 32 spectrum bank of the PSS search built from flops, which takes about 1,500 µm² with its write enables and read multiplexers. Of the arrays of at most 4,096 bits, only those below are built from macros, in either build. The last column gives the Liberty area of the macros less the flop estimate, without the wrapper's hold register of ``Width`` flops that comes with every macro array.

.. list-table:: Arrays of at most 4,096 bits in macros
   :header-rows: 1
   :widths: 16 28 12 24 20

   * - Unit
     - Instance
     - Depth × width
     - Macros
     - Macro area less flop estimate (µm²)
   * - ``ff_fft``
     - ``u_in.g_bank[0..7].u_ram``
     - 64 × 32
     - 1 × ``fakeregfile_64x64`` each
     - −1,266 each, −10,125 in all
   * - ``ff_fft``
     - ``u_out.g_bank[0..7].u_ram``
     - 64 × 32
     - 1 × ``fakeregfile_64x64`` each
     - −1,266 each, −10,125 in all
   * - ``ff_pss_search``
     - ``g_spectrum[0..7].u_bank``
     - 64 × 32
     - 1 × ``fakeregfile_64x64`` each
     - −1,266 each, −10,125 in all
   * - ``ff_pss_search``
     - ``u_result.u_lag.g_store.u_antenna``
     - 16 × 256
     - 6 × ``fakeregfile_32x46``
     - −2,496
   * - ``ff_pss_search``, reduced build
     - ``g_spectrum[0..7].u_bank``
     - 32 × 32
     - 1 × ``fakeregfile_32x46`` each
     - −665 each, −5,321 in all

The estimate totals −20,250 µm² for the FFT engine and −12,621 µm² for the PSS search. The reduced build has no antenna buffer and has not been synthesized. The lag power banks of fine sync (eight of 16 × 34 bits) are below the floor of 1,024 bits and are built from flops. The PSS search has 24 macros and the FFT engine 16, and each macro needs its halo in the floorplan.

A macro array has the same read timing at the wrapper's ports as a flop array. Read data appears in the cycle after the read and is held until the next read, and a read and a write of one address in one cycle return the old word. In the netlist, however, the read data of a macro array leaves the register file 218 ps after the clock at the slow corner (Liberty of ``fakeregfile_64x64`` and ``fakeregfile_32x46``) and passes the wrapper's row and hold multiplexers, where a flop array starts from a flop.

In the PSS search the worst path through a read port of a spectrum bank has 2,188.0 ps of slack, into the issuer's bin registers (``u_issue/bin2_q``), and the worst from the antenna buffer has 2,109.0 ps, into ``u_lag.stored3_q``. In the FFT engine the worst from an input buffer bank has 2,084.5 ps, into the input side's output register (``u_in/data_o``), and the worst from an output buffer bank has 2,281.1 ps, into the output FIFO. These figures come from a separate OpenSTA run on the netlists of ``make synth-pss_search`` and ``make synth-fft`` on sources before the release, with the libraries and constraints of each target, that reports the worst path through the ``rdata_out`` pins of each array's macros. No make target runs it.

The report takes the macro area of each unit from the cell statistics of the flow, which print some areas with three significant digits. The eight spectrum macros appear there as 1.83E+03 µm², so the report gives 4,617.7 µm² of macros for the PSS search, while the Liberty areas of its 24 macros add up to 4,622.3 µm². For the FFT engine the report gives 3,660.0 µm² and the Liberty areas 3,669.2 µm².

The candidate list (``ff_cand_list``, 98,748 cells) holds its sorted entries of 128 bits as one wide register that every operation rewrites. Its worst path, from the phase compare into the match flags, has +946.3 ps, and the unit's worst path stays in the lag stage at +803.6 ps.

Layout
------

The whole block is far past 40,000 cells, the size to which a layout run is held here, so ``make pnr`` lays it out entry by entry from the same configuration and constraints. An entry is either a unit below that size, laid out whole with its default parameters, or the submodule of a larger unit that holds the unit's worst setup path after synthesis. Entry ``ENTRY`` lays out the module ``ff_ENTRY`` (``make pnr-ENTRY``). ``PNR_PARAMS.ENTRY`` in ``syn/syn.mk`` gives the overrides of that module's parameters as name and value pairs, which the flow hands to slang as ``-G`` options (``VERILOG_TOP_PARAMS``). ``pnr-ENTRY`` refuses an entry above 40,000 cells after synthesis.

A layout run takes the stock flow from floorplan to the final database with ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60`` and the macro halo above. The only addition is ``syn/pnr_repair.tcl`` (see Port timing in layout). The sign-off check (``syn/pnr_check.tcl``) loads the final database, reads the extracted parasitics and sets the clock propagated. It writes ``signoff.txt`` in the entry's report folder, and fails on a signal net without wires, a router DRC violation, or negative setup or hold slack at either corner. The slack includes the recovery and removal checks of the asynchronous resets. Cells and cell area leave out fillers, tap cells and decaps.

Layout entries
~~~~~~~~~~~~~~

A submodule laid out alone keeps the parameters its unit passes it, which are its defaults. A path that reaches the submodule from elsewhere in its unit starts at a port of the submodule in its layout and gets the port budget of the constraints.

.. list-table:: Layout entries (``PNR_ENTRIES``)
   :header-rows: 1
   :widths: 14 15 27 32 12

   * - Entry
     - Unit
     - Module and parameters
     - Worst setup path of the unit held by the entry
     - Cells after synthesis
   * - ``stream_in``
     - stream interface
     - ``ff_stream_in``
     - whole unit
     - 844
   * - ``dma``
     - result DMA
     - ``ff_dma``
     - whole unit
     - 16,335
   * - ``csr``
     - register file
     - ``ff_csr``
     - whole unit
     - 12,951
   * - ``cordic``
     - CORDIC
     - ``ff_cordic``
     - whole unit
     - 17,929
   * - ``rebuf``
     - RE buffer
     - ``ff_rebuf``
     - whole unit
     - 4,567
   * - ``ring``
     - capture ring
     - ``ff_ring``
     - whole unit
     - 36,755
   * - ``seq_track``
     - sequencer
     - ``ff_seq_track`` (``g_track.u_track``)
     - ``timebase_i`` to ``time_low_q`` of the tracking engine
     - 18,808
   * - ``ingress_nco``
     - ingress
     - ``ff_ingress_nco`` (``u_nco``), ``NumAnt`` 2
     - NCO step of the job to ``phase_low_q``
     - 20,271
   * - ``cand_lag``
     - candidate manager
     - ``ff_cand_lag`` (``u_lag``)
     - ``ctrl_i`` (SEARCH_CFAR) to the CFAR product of ``ff_cand_floor``
     - 17,384
   * - ``sss_prod``
     - SSS detector
     - ``ff_sss_prod`` (``u_prod``), ``TagW`` 1
     - ``cur_pair_q`` to ``prod_q``
     - 37,370

The cells after synthesis are those of ``make synth-pnr-ENTRY`` on the current sources.

No large unit comes below 40,000 cells through its own parameters. Four were synthesized with the options that keep every kind of path and remove the most, with ``make synth-pnr-UNIT`` and ``PNR_PARAMS.UNIT`` given on the command line:

.. list-table:: Large units with their own parameters set smaller (``make synth-pnr-UNIT``)
   :header-rows: 1
   :widths: 22 38 20 20

   * - Unit
     - ``Cfg``
     - Cells
     - Cells at full size
   * - ``ff_seq``
     - 5 (RX2 and TRACK)
     - 65,938
     - 65,133
   * - ``ff_meas``
     - 3 (FR2 and TRACK)
     - 74,614
     - 73,410
   * - ``ff_sss``
     - 3
     - 98,922
     - 99,172
   * - ``ff_pss_search``
     - 3
     - 145,889
     - 154,648

The ingress, fine sync, the demodulator and the DMRS detector were not synthesized whole with one antenna, since each is more than twice the limit at full size and one antenna at most halves a datapath. The FFT engine's ``NumClients`` sets only its input and output multiplexers, and the candidate manager has no value parameter. The sequencer's tracking engine sits in a generate block of its top level, so it is laid out as the module it instantiates.

Six large units cannot be laid out under these rules, because the part that holds the worst path is past 40,000 cells with the smallest parameters it takes:

.. list-table:: Large units without a layout entry
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Part holding the worst path
     - Cells (``make synth-pnr-ENTRY``)
   * - FFT engine
     - ``ff_fft_twiddle`` (``g_stage[2].u_stage.g_twiddle.u_twiddle``), ``Stage`` 2, no other parameter
     - 43,813, and 55,077 for its stage (``ff_fft_stage``)
   * - PSS search
     - ``ff_pss_lag`` (``u_result.u_lag``)
     - 51,729 with ``Cfg`` 7, 45,346 with ``Cfg`` 3, and 63,855 for the result stage with ``Cfg`` 3
   * - fine sync
     - ``ff_fine_sync_corr`` (``u_corr``)
     - 108,412 with ``NumAnt`` 2, 57,566 with ``NumAnt`` 1
   * - demodulator
     - ``ff_demod_extract`` (``u_extract``)
     - 90,716 with ``NumAnt`` 2, whose antenna count sets only the PSS sums
   * - DMRS detector
     - ``ff_dmrs_chan`` (``u_chan``), no parameter
     - 62,234
   * - measurement unit
     - the top level of ``ff_meas``, whose only submodule ``ff_meas_log`` has 1,311 cells
     - 74,614 with ``Cfg`` 3

Port timing in layout
~~~~~~~~~~~~~~~~~~~~~

After clock tree synthesis every flop and macro of an entry sees the insertion delay of its own tree, while the port delays count from the clock of the virtual neighbour, which arrives 150 ps after the edge at both corners. An input path therefore has a hold margin of about 150 ps plus its own delay less the entry's insertion delay, and an output path one of the entry's insertion delay plus its own delay less 150 ps. Input hold is tightest at the slow corner, where the trees are deepest, and output hold at the fast corner, where they are shortest. The flow makes up a shortfall with hold buffers, which are fastest at the fast corner, so a shortfall at the outputs takes the most buffers.

The insertion delays below are from clock tree synthesis on placements of these entries from sources before the release, timed with placement parasitics in an OpenROAD session that no make target runs.

.. list-table:: Clock insertion delay after clock tree synthesis
   :header-rows: 1
   :widths: 28 36 36

   * - Entry
     - Slow corner (ps)
     - Fast corner (ps)
   * - ``stream_in``
     - 139 to 152
     - 71 to 78
   * - ``dma``
     - 199 to 235
     - 127 to 154
   * - ``rebuf``
     - 255 (macros) to 352
     - 149 (macros) to 247

No single figure fits every tree at both corners. The stream interface needs no hold buffer at its ports for a figure between about 100 and 120 ps, the result DMA for one between about 180 and 185 ps, and the RE buffer has no such range (its inputs need 295 ps and its outputs allow 250 ps). A figure of 330 ps would need thousands of hold buffers in the result DMA (16,319 on its outputs, one per cell of the unit) and in the RE buffer, and more than one per instance in the stream interface. The figure is therefore 150 ps, the fast-corner delay of the result DMA's tree. At that figure the stream interface's outputs are short by up to 27 ps at the fast corner, the result DMA's inputs by up to 30 ps at the slow corner, and the inputs of a larger entry by its slow-corner depth less about 170 ps.

``syn/pnr_repair.tcl`` changes the two repairs after clock tree synthesis. It raises the resizer's limit on inserted buffers from 20 % to 100 % of the instance count, because the short paths at the ports of a small entry such as the stream interface need more hold buffers than the default allows. It repairs hold to a margin of 40 ps, because detailed routing takes some of the margin back. With 25 ps, three outputs of the result DMA (``desc_o[631]``, ``desc_o[636]``, ``desc_word0_ok_o``), whose fast-corner tree is 92 ps deep against the neighbour's 150 ps, end 2.7 ps short of hold at the fast corner.

The file also widens the legalization range of detailed placement to 2,000 µm across and 400 µm up and down. Hold buffers on an input are placed at its pin on the die edge, and where macros line that edge the nearest free row lies a whole macro height away (42 µm for a ``fakeram7_256x32``), past the default search of 100 rows. Synthesis does not read the file, so ``synth-UNIT`` gives the same netlist.

Layout results
~~~~~~~~~~~~~~

Every figure below is measured by ``make pnr-ENTRY`` with extracted parasitics and a propagated clock. The ``cand_lag`` entry ran on the sources before the floating-point metric of the candidate lists, and ``make synth-pnr-cand_lag`` gives the same netlist on that tree and on the current sources, apart from the source attributes. The other nine ran on the release sources, where ``make synth-pnr-ENTRY`` gave the same netlist as on that tree for each of them, and their modules have not changed since. The changes of the candidate manager lie in its list engine, mask and top level, which have no entry. Cells after layout include the clock tree, hold and repair buffers and tie cells, and area includes macros. Each entry took between 16 and 130 minutes, the ``cand_lag`` entry 50 minutes.

.. list-table:: Layout results (``make pnr-ENTRY``)
   :header-rows: 1
   :widths: 12 9 10 10 10 10 10 10 19

   * - Entry
     - Cells
     - Area (µm²)
     - Die (µm)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Sign-off and gate level
   * - ``stream_in``
     - 2,331
     - 246.2
     - 22.5
     - 1,493.8
     - 48.8
     - 1,557.7
     - 14.0
     - pass with the 25 ps hold margin, ``gate-stream_in`` pass
   * - ``rebuf``
     - 7,683
     - 9,437.7
     - 155.3
     - 1,482.8
     - 77.1
     - 1,779.1
     - 50.6
     - pass with the 25 ps hold margin, ``gate-rebuf`` pass
   * - ``csr``
     - 15,082
     - 1,839.4
     - 69.1
     - 727.7
     - 53.2
     - 1,169.0
     - 1.1
     - pass with the 25 ps hold margin, ``gate-csr`` pass
   * - ``cordic``
     - 17,304
     - 2,452.1
     - 82.1
     - 1,383.9
     - 61.5
     - 1,746.2
     - 0.3
     - pass with the 25 ps hold margin, ``gate-cordic`` pass
   * - ``seq_track``
     - 21,128
     - 2,843.0
     - 85.1
     - 959.9
     - 73.6
     - 1,432.4
     - 15.7
     - pass, ``gate-seq_track`` pass
   * - ``ingress_nco``
     - 21,016
     - 2,686.0
     - 84.5
     - 660.1
     - 74.0
     - 1,413.5
     - 18.8
     - pass, ``gate-ingress_nco`` pass
   * - ``cand_lag``
     - 20,355
     - 2,450.3
     - 78.8
     - 538.1
     - 78.4
     - 1,438.1
     - 13.3
     - pass, ``gate-cand_lag`` pass
   * - ``dma``
     - 21,384
     - 2,760.2
     - 80.4
     - 1,029.7
     - 70.7
     - 1,357.3
     - 11.5
     - pass, ``gate-dma`` pass
   * - ``ring``
     - 41,558
     - 12,116.0
     - 174.6
     - 106.0
     - 84.1
     - 1,180.7
     - 38.3
     - pass, ``gate-ring`` pass. It ran with four router threads (``NUM_CORES=4``) in 2 hours 10 minutes, with a peak of about 15.5 GB in detailed routing
   * - ``sss_prod``
     - 37,178
     - 4,990.0
     - 115.0
     - 495.8
     - 79.0
     - 1,644.3
     - 9.9
     - pass, ``gate-sss_prod`` pass

Every die is square, and its side is given. Every run routed every net with no router DRC violation.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate-ENTRY`` compiles a synthesized netlist with the platform's standard-cell models and the macro models in Icarus. Every flop starts unknown and data inputs stay unknown, and a layout run tests the netlist it synthesized. The final netlist is not simulated, because the cell models have no delays and flops at different depths of its clock tree would race. Every testbench below except that of the FFT engine belongs to an entry. The FFT engine's test ran on the netlist of ``make synth-fft`` on sources before the release and was not run again on the release sources. The testbenches of the stream interface, the RE buffer, the register file, the result DMA and the four submodule entries also pass against the RTL in Icarus.

.. list-table:: Gate-level tests (``make gate-ENTRY``)
   :header-rows: 1
   :widths: 16 44 40

   * - Module
     - Test
     - Netlist and result
   * - ``ff_stream_in``
     - 200 cycles of input beats with a gap every third cycle, every control output known, the beat count and the timebase
     - netlist of ``make pnr-stream_in`` on the release sources, pass
   * - ``ff_rebuf``
     - 16 words written to each of the three buffers and read back on both read ports, every read compared
     - netlist of ``make pnr-rebuf`` on the release sources, pass
   * - ``ff_csr``
     - reads of ID and of JOB_BASE_LO after a write, with the status inputs at zero, every control output known
     - netlist of ``make pnr-csr`` on the release sources, pass
   * - ``ff_fft``
     - three frames of unknown samples, every control output known for 600 cycles, every beat out
     - netlist of ``make synth-fft``, given with ``GATE_NETLIST``, pass
   * - ``ff_ring``
     - one window of 1,400 samples, eight words read back, every control output known
     - netlist of ``make pnr-ring`` on the release sources, pass. The window bounds are reset, since they would otherwise make the completion of slot 0 unknown in the first cycle after reset
   * - ``ff_dma``
     - two descriptor fetches from a memory model that returns zero words, every control output known
     - netlist of ``make pnr-dma`` on the release sources, pass
   * - ``ff_cordic``
     - rotations and vectoring with unknown data, every control output known
     - netlist of ``make pnr-cordic`` on the release sources, pass
   * - ``ff_seq_track``
     - a tracking job of one cell and one period, the window request, its answer and the candidate end, every control output and the SSB table index known from reset
     - netlist of ``make pnr-seq_track`` on the release sources, pass
   * - ``ff_ingress_nco``
     - 134 samples with a gap every third cycle, every control output known, every sample out in order
     - netlist of ``make pnr-ingress_nco`` on the release sources, pass
   * - ``ff_cand_lag``
     - six blocks of 48 beats with unknown powers and hypotheses, every control output known, block writes and events out
     - netlist of ``make pnr-cand_lag``, whose logic is that of the current sources, pass
   * - ``ff_sss_prod``
     - 16 groups of four words, every control output known, four pairs per group in order with their tags
     - netlist of ``make pnr-sss_prod`` on the release sources, pass

The term shift of ``ff_seq_grid`` is reset, although the period division writes it in its first step before it reads it and the RTL reads it only in the division. Synthesis merges its decode with the operand selection of the grid's shared adder. In a simulation from unknown state an unreset shift would therefore reach the sum in every step, although for any known value of the shift the sum does not depend on it outside the division. The sum would latch an unknown threshold, and the unknown would spread through the grid's step and the engine state to every cell and turn ``create_valid_o``, ``done_o`` and ``skipped_o`` unknown about 15 cycles after the job start. Such an unknown is a property of the simulation and not of the hardware.

Whole block at gate level
-------------------------

``make gate-top`` and ``make top_track_240k_gate`` simulate the netlist of the top-level run linked with the netlists of every unit run, the design that ``make sta`` times. Neither simulator can take the platform models as 2.0 million module instances. Compiling the result DMA (16,335 cells) takes Icarus about 23 kB per cell instance with the timing checks of the models (``-gspecify``), over 40 GB for the whole block, and Verilator about 18 kB per instance even with one-line models of the cells. ``scripts/inline_cells.py`` therefore writes a copy of each netlist in which every standard-cell instance is replaced by the body of its model, with the cell's local nets renamed per instance and its pins replaced by the nets they connect to. Macro instances and the unit modules are left as they are.

For ``make gate-top`` the bodies are those of the platform models, primitives and table primitives unchanged, without the timing part of each model (``// Timing`` to ``endmodule``). The timing checks of the flops drive the delayed copies of data and clock (``delayed_D``, ``delayed_CLK``), which stand for the pins themselves in the inlined copy. The platform files are still read for their table primitives. Inlined, the result DMA compiles in 5 kB per cell and runs in 1.5 kB per cell, and its gate-level test passes as it does on the original netlist.

``make top_track_240k_gate`` runs the top-level testbench with the define ``FF_TB_NETLIST``, under which ``ff_tb_top`` instantiates ``ff_cell_search`` without parameters, because a netlist has none. The bind files are left out, since they reach into RTL internals. Verilator has two states, so this test does not repeat the check from unknown state. ``scripts/gen_cell_models.py`` models every cell from its Liberty file, a combinational output from its ``function``, a flop or latch from its ``ff`` or ``latch`` group and a clock gate as a latch open while the clock is low. These models are inlined in the same way, which brings Verilator to about 8 kB per cell on the result DMA.

Verilator parses every source file it is given before it elaborates, and its hierarchical mode (``--hierarchical``) passes the whole file list to the run of each block, so each of those runs would parse all the netlists in about 10 GB. Each unit is therefore verilated on its own, from its inlined netlist and the macro models, into a library (``--lib-create``), and the testbench is built over the inlined netlist of the top level, the SystemVerilog wrapper that Verilator writes for each library and the compiled libraries. A lock lets one Verilator process run at a time, also under ``make -j``. The C++ of each unit is compiled with ``GATE_JOBS`` jobs (2 by default) at ``GATE_OPT_FAST`` (``-O0`` by default). On the library of the capture ring, outside the make targets, ``-O1`` takes 2.3 times as long to compile and evaluates 6 times faster. For one run of the case the compile time dominates, so ``-O0`` is the default.

The wrapper of a unit calls its library through DPI. A change of a data input evaluates the unit at once and returns its outputs, so a path from an input to an output settles in the same cycle, also when it runs through several units. A change of an input that the unit uses as a clock (its clock, its asynchronous reset and, in the FFT engine, the inputs that reach its clock gates) evaluates the flops and latches of the unit. The process that does this also reads every data input, which makes Verilator schedule it before any logic that changes those inputs after the clock edge, so each unit samples its inputs as they were before the edge. The clock gates of the top level drive the clock inputs of the units and are evaluated as in a flat build. Because one call returns every output of a unit from all of its data inputs, Verilator sees a loop wherever an output of a unit reaches a data input of the same unit through the top level, reports it (``UNOPTFLAT``) and settles it by iteration. On a small design with gated clocks and paths from inputs to outputs through two units, which no make target builds, this gives the same outputs in every cycle as a flat build.

A unit named in ``GATE_RTL_UNITS`` is linked from its RTL in place of its netlist, to find the unit behind a failure. Such a run has its own build folder and test name, for example ``make top_track_240k_gate_rtl_fine_sync GATE_RTL_UNITS=fine_sync``, and is never a result on the whole-block netlist.

The build of ``make top_track_240k_gate`` on the netlists of the current sources took about 60 minutes from an empty build folder on an eight-core machine shared with other runs. The table gives the steps of a build of the same kind on the netlists of the release sources, whose peak of 3.1 GB for the whole process tree was reached while Verilator read the DMRS detector. The inline step writes about 2.03 million standard-cell instances.

.. list-table:: Build steps of ``make top_track_240k_gate``
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Time
     - Verilator memory
     - C++ written
   * - cell models and inlined netlists
     - 1 min 23 s
     -
     -
   * - DMRS detector (386,370 cells)
     - 10 min 34 s
     - 3.0 GB
     - 183 MB
   * - fine sync (349,509 cells)
     - 8 min 49 s
     - 2.6 GB
     - 177 MB
   * - demodulator (216,387 cells)
     - 6 min 2 s
     - 1.6 GB
     - 117 MB
   * - ingress (218,384 cells)
     - 4 min 51 s
     - 1.7 GB
     - 97 MB
   * - SSS detector (220,221 cells)
     - 4 min 28 s
     - 1.7 GB
     - 95 MB
   * - FFT engine (196,891 cells)
     - 5 min 26 s
     - 1.5 GB
     - 98 MB
   * - the other nine units
     - 10 min 9 s
     - 1.0 GB or less
     - 51 MB or less
   * - testbench over the top level and the libraries
     - 36 s
     - 0.2 GB
     -

The test passes on the netlists of the current sources. Its three cell records, the completion and the final registers match the model, and it ends at 234 us of simulated time, as the RTL test ``make top_track_240k`` does, after 272 s on a machine shared with other runs.

``make gate-top`` passed on the netlists of the current sources: from unknown state every control output of the block was known in every cycle after reset, the ID register read back 0x46464353 and 400 input beats were taken within 402 cycles after reset.

Power
-----

``make power`` estimates the power of the whole block with OpenSTA ``report_power`` on the linked netlists of ``make synth``. The switching activity of every register, clock gate output, macro read port and input port comes from an RTL simulation, and OpenSTA propagates it through the combinational cells.

Scenarios
~~~~~~~~~

.. list-table:: Power scenarios
   :header-rows: 1
   :widths: 18 30 52

   * - Scenario
     - Case and test
     - Window
   * - search
     - ``search_two_cells_30k``, ``top_search_timing``
     - from the first datapath enable after reset to the end of the test, which passes after both cells are reported and the job completes
   * - tracking period
     - ``power_15k``, ``top_power``
     - the first period that the test measures, from its write to ACTIVE_CYCLES, 7,372,800 cycles (20 ms at 368.64 MHz)
   * - tracking burst
     - ``power_15k``, ``top_power``
     - the same period from its first to its last cycle with a datapath enable

Activity
~~~~~~~~

The RTL testbench is built with SAIF tracing (Verilator ``--trace-saif --trace-underscore``). The module ``dv/power/ff_tb_power_window.sv``, bound into ``ff_tb_top`` for this build only, starts the dump at the first clock edge of the window and ends the simulation at its last, because Verilator writes a SAIF file only when the simulation ends and does not stop a SAIF dump on ``$dumpoff``. The burst window is found in the period run and simulated again on its own. The clock of the testbench (2,713 ps) differs from the constraint by 0.01 %.

``scripts/power_saif.py`` carries the RTL activity over to pins of the netlist:

- A register cell is named after its register by Yosys (``u_corr/part1_re_q[2][31]$_DFF_P_``), and its output pin takes the toggle count and high time of that RTL bit. A ``QN`` output takes the inverted high time. Two naming rules differ between the tools. Verilator numbers the bits of every vector from zero, where the netlist keeps the declared low bit (``addr_q[39:7]``), which the script reads from the elaborated design of each synthesis run (``1_1_yosys_canonicalize.rtlil``). An unpacked array reaches the netlist either word by word through the memory mapping of ``syn/canonicalize.tcl`` (``name[word][bit]``) or as one vector with the first element in the high bits (``name[bit]``).
- The output of each clock gate takes the activity of the gated clock of the RTL wrapper (``clk_o`` of ``ff_clock_gate``). A unit whose gate is closed then has neither clock nor data activity, and its power is its leakage.
- The read data pins of each macro take the activity of the ports of its simulation model.
- The input ports of the block take the activity of the ports of ``u_dut``.

OpenSTA cannot read a SAIF name that holds ``/``, so the script writes one ``INSTANCE`` per leaf cell. The names of the flattened units hold no ``/``. The count of pins that ``read_saif`` reports must equal the count written, or the report fails. Every other net gets its activity from OpenSTA's propagation through the cell functions, which treats the inputs of a cell as independent and does not model glitches.

The typical Liberty files are read (``TC_NLDM_LIB_FILES`` of the platform, RVT standard cells at TT, 0.7 V, 25 °C) with the Liberty files of the macros, which have one corner only. The netlist is that of synthesis, which has no wires and no clock tree. Switching power therefore covers pin capacitance only, and clock power is the internal power of the clock pins of flops, clock gates and macros on an ideal clock. The requirements set no power budget beyond the 3 % of cycles with a datapath enable in tracking, so none is checked.

The report is written to ``build/power/report.txt``. Per scenario it gives the window, the cycles with a datapath enable, the registers matched by name, the share of nets with simulated activity, the activity of every clock gate output, and internal, switching and leakage power per unit, per cell group and in total.

Power results
~~~~~~~~~~~~~

``make power`` ran on the netlists of the current sources (Whole block), and its simulations ran on the same sources. The simulations match 194,624 of the 194,655 register bits of the netlist by name, and the carried-over activity covers 198,840 of 2,108,662 nets (9.4%). OpenSTA propagates the rest.

.. list-table:: Power of the whole block at the typical corner (``make power``)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Scenario
     - Internal (mW)
     - Switching (mW)
     - Leakage (mW)
     - Total (mW)
   * - initial search at 30 kHz, two cells, 2,317,799 cycles (6.29 ms), datapath enables in 19.03% of them
     - 11.71
     - 2.26
     - 8.44
     - 22.41
   * - tracking at 15 kHz with one SSB, one 20 ms period, datapath enables in 2.22% of it
     - 6.38
     - 0.47
     - 8.49
     - 15.33
   * - the same period from its first to its last datapath enable, 163,672 cycles (0.44 ms)
     - 11.15
     - 2.32
     - 8.48
     - 21.95

.. list-table:: Power per unit in mW, total of internal, switching and leakage (``make power``)
   :header-rows: 1
   :widths: 28 24 24 24

   * - Unit
     - Search
     - Tracking period
     - Tracking burst
   * - ``u_stream_in``
     - 0.08
     - 0.08
     - 0.08
   * - ``u_csr``
     - 0.49
     - 0.49
     - 0.50
   * - ``u_seq``
     - 4.17
     - 4.19
     - 4.19
   * - ``u_ingress``
     - 0.84
     - 0.30
     - 1.60
   * - ``u_ring``
     - 3.02
     - 2.62
     - 3.45
   * - ``u_fft``
     - 4.62
     - 2.18
     - 2.61
   * - ``u_pss_search``
     - 5.39
     - 3.21
     - 3.60
   * - ``u_cand_mgr``
     - 0.18
     - 0.16
     - 0.16
   * - ``u_fine_sync``
     - 0.70
     - 0.09
     - 1.05
   * - ``u_demod``
     - 0.40
     - 0.07
     - 0.62
   * - ``u_rebuf``
     - 0.43
     - 0.39
     - 0.47
   * - ``u_sss``
     - 0.34
     - 0.06
     - 0.42
   * - ``u_dmrs``
     - 0.29
     - 0.12
     - 1.77
   * - ``u_meas``
     - 0.01
     - 0.01
     - 0.01
   * - ``u_dma``
     - 1.29
     - 1.31
     - 1.31
   * - top level
     - 0.13
     - 0.05
     - 0.13

Macros account for 8.12 mW of leakage in every scenario, from the Liberty files of the platform's stand-in RAMs. The units that are never gated (the sequencer, the result DMA, the register file and the stream interface) keep their internal power while the datapath is idle.

Not run
-------

- Synthesis of the reduced build.
- ``make top_track_240k_gate_iverilog`` to its end.
- ``make pnr`` from start to end. Each entry was run with its own ``make pnr-ENTRY``.
