Known issues
============

Each line names a failing test, a missed or unmeasured target, a missing check or a weakness, with its reason. The lines are sorted by kind: a case that can give wrong data or a hang, a missing check, or a weakness of a figure. A test listed in ``dv/known_failures.txt`` runs in every ``make test`` or ``make top-long`` and is reported as a known failure without failing the run.

Failing tests
-------------

No test is listed in ``dv/known_failures.txt``.

No gate-level test run on the current sources fails.

Cases that can give wrong data or a hang
----------------------------------------

No case is known in which the RTL gives wrong data or hangs. The whole-block netlist of ``make synth`` passes the one top-level test that is run on it (``make top_track_240k_gate``).

Missing checks
--------------

- The channel estimate of the DMRS detector keeps the SSS and PSS words it holds from one candidate to the next, so after a kill in its channel sweep the first group of the next candidate's cells takes words of the killed one. Those cells feed only pilots outside the PSS and SSS band, so the estimate is not affected, and ``test-dmrs`` checks a candidate after such a kill against the model. The top-level abort tests reach the DMRS detector only in the SSS part of its pilot sweep (``top_track_abort_dmrs``), and its other sweeps are killed only in ``test-dmrs``.
- ``top_search_duplicate`` (eight clean cells at 240 kHz) creates no duplicate candidate, because each entry is requested once per occurrence from its strongest peak, and ``top_search_duplicate_meas_240k`` is the one test in ``make test`` whose model run ends a candidate as a duplicate. The case of an earlier candidate that fails after a later one has matched it is tested only in the sequencer's testbench (``test-seq``, deferred duplicates). Draws with about 46 candidates per window, and draws in which a deferred candidate's own DMRS failure can come before or after the earlier record, are refused by the model as dependent on cycle timing.
- In 16 of about 450 runs of that geometry on the earlier RTL (seeds 46, 57, 1534 and 1560 among them), the model predicted another SLOT than the RTL wrote, with every other field equal. The model does not mask SLOT.
- The overload tests of the default build show a clean window only in a second tracking job, after the ingress has stopped and restarted. Recovery within one ingress run is shown by the two neighbour jobs of the reduced build (``top_overload_neighbour_min_d4`` and ``_d5``), whose search interval runs about 118,000 cycles past the burst.
- ``make top_track_240k_gate_iverilog`` runs the tracking test on the whole-block netlist in Icarus, four-state, but at the rate of ``make gate-top`` (a few cycles per second) its 86,000 cycles take hours, and it has not been run to its end. ``make top_track_240k_gate`` runs the same test in Verilator with two-state cell models, and passes.
- ``make mutants``: m05 and m18 are waived as equivalent but not provable with eqy, which uses the two waivers allowed, and m22 and m28 are proved equivalent (``make mutant-proofs``). Every other row is killed.
- The initial-search tests at every numerology, review cases 3 (apart from its two one-period cases), 5 and R4 at the top level, the queued-search latency tests, the drift test and the power tests need whole burst periods and run in ``make top-long``, not in ``make test``. ``make test`` runs neighbour, dominance, stale-window (review case R2), malformed-window, abort, enable-clear, index-wrap and gating tests of search jobs, one of them in Icarus.
- The timing run of ``make synth`` gives the driver of the units' reset pins no delay and a 50 ps transition, because the reset has no buffer tree before layout. The layouts time the buffered reset, recovery and removal included.
- ``make pnr`` has not been run as one target. Each of its ten entries ran with ``make pnr-ENTRY`` and passed its sign-off and its gate-level test, ``cand_lag`` on the current sources and the other nine on the release sources, whose logic is unchanged in them. The capture ring needs four router threads to fit in memory beside other layouts.
- Six large units have no layout, because the part that holds the unit's worst path is past 40,000 cells with the smallest parameters it takes (``make synth-pnr-ENTRY``): the FFT engine's twiddle multipliers of the third stage (``ff_fft_twiddle``, 43,813 cells), the PSS search's lag power stage (``ff_pss_lag``, 45,346 cells with one antenna), fine sync's correlator (``ff_fine_sync_corr``, 57,566 cells with one antenna), the demodulator's RE extraction (``ff_demod_extract``, 90,716 cells), the DMRS detector's channel estimate (``ff_dmrs_chan``, 62,234 cells) and the measurement unit, whose top level holds 73,303 of its 74,614 cells. Laying them out would need a larger limit or parameters for their lanes or lags, which only the architecture owner can decide.
- The sequencer, the ingress, the candidate manager and the SSS detector are laid out only by the submodule that holds their worst path (``seq_track``, ``ingress_nco``, ``cand_lag``, ``sss_prod``). Their other submodules and their own top levels have no layout.
- Verilator 5.052 samples a net declared inside a generate loop too late when it forms the antecedent of ``|=>``, so the held-input checks of the FFT input buffer fired on correct handshakes while such a net carried their stall condition. A small testbench showed the same with two clients, and the same net declared at module scope was sampled correctly. The input buffer therefore forms its stall flags at module scope, and so does the check of ``ff_cell_search`` that no window opens on the slot of a waiting ring read, which fired on correct traffic in ``top_search_min_30k`` while its wait flag was a generate-block net. A search of every RTL file for properties inside a generate block whose antecedent names a net declared in that block, run with a short script outside the make targets, found no other case. Antecedents that index module-scope nets by a genvar were not shown to be safe in general.
- ``make power`` takes its activity from RTL simulation, carried over to the netlist by register name, and OpenSTA propagates it through the combinational cells as if their inputs were independent, without glitches. The netlist is that of synthesis, with no wires and no clock tree, so switching power counts pin capacitance only and there is no clock tree power. The mapping takes a register cell to hold the inverse of its register only when the reset of a register reset to one reaches the ``RESETN`` pin of the cell, or that of a register reset to zero reaches ``SETN``, as read from the pin names. The high time of any other cell that holds the inverse would be taken the wrong way round, which moves the propagated activity and the state-dependent leakage but not the toggle count of the register.
- ``make gate-top`` and ``make top_track_240k_gate`` do not simulate the platform cell models as module instances, because neither simulator has the memory for 2.0 million of them. ``make gate-top`` inlines the function part of each platform model and leaves out its timing checks, and ``make top_track_240k_gate`` runs two-state models written from the Liberty functions.
- Tracking with one antenna is tested only at unit level. The reduced build removes TRACK together with RX2, and no shipped build removes RX2 alone.
- The AXI4 manager needs the memory system to be reset with the block, or the block to be reset only while STATUS.IDLE reads 1 (interface specification, Abort, enable and reset). The block does not check that rule. A hard reset of the block alone while responses are in flight leaves stray responses, which only the manager's assertions flag, in simulation.
- The reference model brackets outcomes that depend on cycle timing at three points (five with an abort or a failed cell-record write) and refuses a case where they differ. That is not a proof that a case is independent of timing. It refuses an abort close to the completion decision of a tracking job, so ``top_track_abort_decision`` checks those aborts by rule. It also refuses an abort in a job that meets a failed write, and an aborted tracking job that skips a window. It refuses the initial job of ``top_search_raster_behind_240k``, where the SSB of the first point's cell, seen 12 subcarriers off at the second point, makes 41 to 69 candidates depending on the bound, so that test checks its records by rule and not against the model.
- In a neighbour window at 240 kHz with about 30 candidates, run outside the make targets, the RTL ended a candidate as dropped about 25,000 cycles after the SSB, one lap of the capture ring, where the model ends none at any of its timing bounds. Either a candidate waits longer in the RTL than the model's bounds allow, or the slots are served in another order than the model assumes. It has not been traced, so the bounds are not known to hold in windows that crowded. In ``top_search_raster_behind_240k`` the RTL likewise ends about 40 candidates as dropped whose windows the model answers stale.
- The model times the candidates of an aborted tracking job with the bounds it uses for search candidates (Reference model, Block model), which are its own estimates and not figures of the specification.
- Where a killed candidate may have updated the measurement table before the kill, the model masks RSRP, RSSI, SINR and MEAS_COUNT of later records that the update would change, so those fields go unchecked there.

Weaknesses of figure
--------------------

- After an input FIFO overflow the ingress drops every beat until the FIFO has drained (interface specification, Sample stream), so up to 8, 10 and 14 beats after a burst are dropped at D of 0, 1 and 2 to 6. This keeps the whole FIFO depth for later bursts, where stopping the drops earlier would leave beats standing in the FIFO for the rest of the run at the job's rate.
- The search settings are not calibrated for cells that send data next to their SSBs (interface specification, Search settings). In probes run outside the make targets, a cell at 20 dB with QPSK on all 240 subcarriers at the SSB's power in the four symbols before and two after its SSB gave about 40 candidates per period from the data symbols in a neighbour job of one period, the cell was missed in 2 of 8 jobs in the default build, and the reduced build reported a cell that the stream does not hold.
- In ``make power`` the units that are never gated dominate tracking: over the 20 ms period the sequencer (4.15 mW), the result DMA (1.30 mW) and the register file (0.47 mW) take 5.9 of the 6.4 mW of internal power, because their flops are clocked in every cycle. The macros' leakage (8.1 mW) comes from the Liberty files of the platform's stand-in RAMs, which are not those of a real memory compiler. Only 9.3% of the nets carry simulated activity, and OpenSTA propagates the rest.
- Every search candidate that passes THR_SSS takes the cell timing of the SSS detector (microarchitecture specification, SSS detector, Cell timing), and no rule holds that timing to the timing tolerance of the reported cell. Only model runs do. In 200 model runs of the geometry of ``top_search_same_nid2_far`` over one period, each with its own draw of the channel and the noise, none of the 203 records lay outside the tolerance of its own first path. The runs are seeds 1 to 200 of ``dv/py/tests/sweep_same_nid2.py``, run outside the make targets. Under the earlier rule, which measured only the retry, a candidate with SECOND_VALID set and a fine lag at an end of the half range, the same script found 2 records outside in 404 runs with N_ID 42 4 to 8 dB below N_ID 231. The runs were seeds 1 to 40 with its first path 15 samples ahead at 4, 5, 6, 7 and 8 dB and 16 samples ahead at 4 and 6 dB, where the model refused one run as dependent on cycle timing, and seeds 1 to 25 at 4 dB with the path 18, 22, 26 and 30 samples ahead and 12 samples behind. The two records lay 15 samples ahead of their first path (5 dB and 15 samples, seed 29) and 16 samples ahead (4 dB and 16 samples, seed 15). ``top_search_same_nid2_early_weak`` is the second draw. With every passing candidate measured, seeds 1 to 40 of those two geometries left none of their 77 records outside.
- In draw 1711 of the geometry of ``top_search_duplicate`` (eight clean cells at 20 dB, run outside the make targets) a record of N_ID 677 was written, a cell that the stream does not hold, and the model predicts the same record.
- In one of those model runs (seed 7 of ``dv/py/tests/sweep_same_nid2.py`` with ``--power-db 4 --delay 12``) a candidate of N_ID2 2, 150 samples after the SSB of the pair, passed with an SSS metric of 2,139 and a DMRS metric of 1,856 and was reported as N_ID 959, a cell that the stream does not hold. That is the same with both rules of the cell timing. The case was not run on the RTL, where the testbench's check of every record against an SSB of the stream would fail it.
- CI runs lint, elab, the tests in the coverage builds, the coverage report of that run, formal and the mutants, with the steps sharing the cores, by default as many jobs as the machine has cores. On a clean clone with an empty HOME, ``.ci/run`` took 17.1 minutes with ``CI_JOBS=6`` on an otherwise idle eight-core machine. It has not been timed on two cores with the current tests, against the half hour aimed at.
- ``make test`` took 24.5 minutes with two jobs on two cores of an otherwise idle eight-core machine (pinned with ``taskset``, with an empty compiler cache), with 147 tests passed. That is above the ten minutes aimed at.
- The PSS search carries the 256 3-bit ``clip`` fields of a frame with the block through its queue, its issuer and the clip queue and region registers of ``ff_pss_window_loss``, about 8,600 flops, where a store of four blocks in the collector and two copies on the result side would do.
- The RAM wrappers choose flops or macros from an estimate of 0.73 µm² per bit in flops, taken from the PSS search's spectrum banks, and keep every array below 1,024 bits in flops. Fine sync's eight lag power banks (16 × 34 bits) therefore stay in flops, although a macro with its halo is estimated 187 µm² smaller for each. The choice changes arrays of the PSS search and the FFT engine only, both synthesized again (``make synth-pss_search``, ``make synth-fft``), and no layout has placed the 30 macros it adds.
- The synthesis report takes each unit's macro area from the flow's cell statistics, which print some areas with three significant digits, so the macro area of a unit can be a few µm² off (4,617.7 µm² reported for the PSS search against 4,622.3 µm² from the Liberty areas).
- The ports of a layout are timed against a virtual neighbour clock of one latency (150 ps) at both corners, while the units' own trees are about half as deep at the fast corner (152/78 ps in the stream interface, 235/154 ps in the result DMA, 352/247 ps in the RE buffer). No single figure fits every unit, so the layouts carry hold buffers for a skew the block's own tree would not have: on the inputs of units deeper than the figure, and on the outputs of units shallower than it. A latency per corner would remove most of them, which only the architecture owner can change.
- Search latency with four candidates queued is measured by ``top_search_queue_15k`` to ``top_search_queue_240k`` (``make top-long``). At 15, 30 and 120 kHz the overlapping SSBs of the four cells leave 3, 2 and 2 of them reported, so there the queue is shown by the candidates created and by the four windows being complete before the first record.
- No single setting serves every search case. At the reset SEARCH_DOMINANCE of 8 dB the SSS and PBCH symbols of clean strong cells still pass the dominance mask now and then, and their candidates fail (2 of 4 in ``top_search_dominance``, 100 of 102 in ``top_search_min_30k`` in the model). Where several strong cells have SSBs that overlap within about one SSB, the model finds the outcome dependent on cycle timing at 8 dB, so ``top_search_queue_120k``, ``top_search_queue_240k``, ``top_search_stale``, ``top_search_hold`` and ``top_search_hold_restart`` (16 beams of one cell back to back) take firmware's setting for overlapping SSBs, SEARCH_DOMINANCE 5 dB (interface specification, Search settings), and ``top_search_err_younger`` takes 3 dB so that only its cells' own candidates meet the failed write. With the second metric measured on the products with the stronger cell's SSS cancelled, the weaker cell's second metric lies 3.1, 3.3 and 4.6 dB below the best metric in ``top_search_two_cells``, ``top_search_same_nid2_far`` and ``top_search_same_nid2_near``, against 7.4 to 9.6 dB on the shared products, and its retries reach DMRS metrics of 4,616, 3,583 and 5,938. In model runs of these three cases at 5 dB, outside the make targets, both cells were reported.
- A strong cell's own symbols can be reported as a cell that the stream does not hold. In one model draw of the geometry of ``top_search_clipped_wrong_hyp_240k`` with another noise seed and a longer stream, run outside the make targets, a peak of N_ID2 0 inside the SSB of the cell 46 dB above the noise was dispatched at −0.5 subcarrier, passed THR_SSS with 2,675 and THR_DMRS, and was reported as N_ID 240. The reset thresholds are set against noise alone and do not exclude such a candidate.
- The FFT engine raises a small frame only as far as its input exponent allows, so samples within ±8 at exponent 0 leave it at 30.4 dB SNR.
- With a weak PSS and one antenna, a span of noise ahead of the first path can reach fine sync's threshold, and the fine timing then lies up to H samples early (22 of 1,000 windows more than 6 samples ahead of the first path at 0 dB with one antenna, 4 with two, in both model modes, ``make perf-earliest``). The floor E >> 4 is only twice the mean span energy of noise alone, which the noise of one antenna reaches more often than that of two, and a higher floor leaves faded first paths late. Such a timing used to carry the CP term with it. In the one report at 0 dB that was 46.96% of the subcarrier spacing off (trial 1553), the CP windows held noise, fine sync was 0.33 subcarrier off, and the DMRS detector's residual CFO, whose range is about ±0.23 subcarrier, wrapped it further. Two wrong N_ID at −3 dB came from such timings as well. The CP term is now taken at the peak lag, which gives 0.641% RMS and at most 2.21% with one antenna (``make perf-detect``). The FFT window of such a report still starts early, by up to 22 samples in ``make perf-earliest``, past the cyclic prefix of 18.
- With one antenna, 6 of 893 reports at −3 dB carry a wrong N_ID (99.33% in ``make perf-detect``, trials 202, 1173, 1539, 1631, 1926 and 1949). Their fine timing lies within one sample of the first path and their fine-sync CFO within 0.08 subcarrier, so the errors are those of the SSS detector at that SNR and not of fine sync.
- The SSS detector chooses the second N_ID1 on the products weighted by the shared PSS channel estimate and forms only its metric after the cancellation, so the weaker of two cells of one N_ID2 is retried only when it ranks second there. In trials of the rules outside the make targets, with random three-path channels, 20 dB SNR and a 3 dB pair, it ranked second in about half to 90% of the trials, depending on the offsets in timing and frequency between the cells, while a full search after the cancellation would have found it in 97 to 100%. That search would take another 21 passes of the correlator and does not fit the budget of 1,500 cycles.
- Fine sync's span rule gives a fine timing one sample early on some clean single paths in the bit-accurate mode (35 of 200 noiseless streams with two antennas and 41 of 200 with one in ``make perf-earliest``, none in the floating-point mode). These streams are silent before the SSB, so the ingress gives the first SSB block the exponent of a silent block, and on average about 100 of the 256 PSS samples clip at the 10-bit mantissa (about 145 in the early streams). The clipping raises the span energy one lag ahead of the path above half the peak, where a lone path leaves it at about 0.47 of the peak in the floating-point mode. With noise at 30 dB per RE the same one-antenna streams gave 1 early timing of 200 in a model run outside the make targets. The FFT window stays inside the cyclic prefix.
- The retry with an excluded N_ID1 is demodulated at the fine timing and CFO of the shared peak, which the stronger cell dominates. Its SSS and DMRS metrics are measured with the stronger cell's SSS cancelled, and the DMRS detector takes the weaker cell's channel from its own SSS, so N_ID 42 of ``top_search_same_nid2_far`` reaches an SSS metric of 5,834 and a DMRS metric of 3,583 (2,264 and 1,362 before), above the reset thresholds. A weaker cell at another frequency keeps its intercarrier interference, and the residual CFO of its record, whose range is about ±0.23 subcarrier, wraps when the two cells lie further apart (0.35 subcarrier in ``top_search_same_nid2_far``). Its PBCH also shares its resource elements with the stronger cell's, 3 dB above it, and in model probes of such a pair without noise, run outside the make targets, 20 to 30% of its soft bits had the wrong sign. Demodulating the retry at the cell timing and at a frequency of the cell's own would need the sequencer and the demodulator.
- A lone cell is measured like every other search candidate, so its record takes the cell timing of its own SSS and not its fine timing. In 100 model runs of a lone cell on the three-path channel over one period at 20 dB and 100 at 0 dB (seeds 1 to 100 of ``dv/py/tests/sweep_same_nid2.py`` with ``--lone``, run outside the make targets), none of the 100 and 93 records lay outside the timing tolerance of the first path, and every record lay at the first path or one sample ahead of it. The other 7 runs at 0 dB reported no cell.
- The cell timing searches 64 SSB-rate samples on either side of the fine timing. Two cells of one entry lie within one bin of 64 samples unless SEARCH_MERGE is above 64, which merges peaks of different bins that lie farther apart.
- In model probes of ``top_search_two_cells`` run outside the make targets, both cells were reported with the three-path channel in place of the single path (6 and 20 samples apart). With the single path 40 samples apart the weaker cell was not reported. It ranked second in the first candidate, but its second metric (1,537) stayed below THR_SSS, so no retry was made. These probes were not run on the RTL.
- The SSS detector takes 1,467 cycles per candidate in ``test-sss``, 33 cycles inside its budget of 1,500. Every passing search candidate is then measured. Its timing stage starts at the decision and takes up to 1,145 cycles in ``test-sss``, inside its own budget of 1,500 (1,242 cycles were seen in a unit probe, run outside the make targets, with a measured search candidate ahead of a killed one), and its result leaves up to 1,145 cycles after the correlator's end, which delays its record, and records queued behind it, by up to that much. The DMRS detector frees the buffer of that retry after 1,454 cycles in ``test-dmrs``, 46 cycles inside its budget.
- The DMRS detector's soft bits at 0 dB show 13.6% sign errors against 11.1% with a known channel (``make eval-dmrs``).
