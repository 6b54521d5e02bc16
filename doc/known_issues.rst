Known issues
============

Each line names a missing feature, a failing test, a missed or unmeasured target or a weakness, with its reason. A test listed in ``dv/known_failures.txt`` runs in every ``make test`` or ``make top-long`` and is reported as a known failure without failing the run.

Failing tests
-------------

- ``top_search_err_completion`` fails. After the failed completion write of the first neighbour job, with the second job prefetched, the first STATUS read that shows FATAL (16 cycles after the memory answered SLVERR) also shows PREFETCHED, and the next read, a few cycles later, shows FATAL and IDLE alone. The interface specification (Errors) gives STATUS after the failed write as FATAL 1 with PREFETCHED 0, and the test holds every read that shows FATAL to that. In ``top_track_err_completion`` and ``top_err_completion`` the first read with FATAL is already clean.
- ``top_search_min_30k`` (``make top-long``) fails. In the reduced build the assertion ``a_no_open_on_waiting_read`` of ``ff_cell_search`` fires in cycle 1,255,371 of the initial search over two raster points, because a window is opened on the slot of a ring read that is still waiting. The test passed on the RTL before that assertion was added, when its job had CELLS_WANTED 0.
- ``top_search_same_nid2_far`` (review case 3, first paths 20 samples apart, at the reset values) fails on its first cell record, whose SECOND_METRIC differs from the reference model, because the model does not yet have the cancellation of the SSS detector and the own-SSS test of the DMRS detector (microarchitecture specification, SSS detector, Cancellation and Second metric, and DMRS detector, Own SSS and coherent test). With these rules the retry with N_ID1 77 excluded finds N_ID 42 with an SSS metric of 5,834 and a DMRS metric of 3,583 against THR_DMRS (1,792), at a timing one sample ahead of its first path. The RTL run gave those records against a bit-accurate model of the rules kept outside the repository (45 candidates, both cells reported, 41 failed and 2 duplicates), with the assertion ``a_no_open_on_waiting_read`` of ``ff_cell_search`` changed as described under Design weaknesses. That model was written from the specification by the same hand as the RTL, so the run is no independent check.
- ``top_search_same_nid2_near`` (review case 3, first paths 6 samples apart, at the reset values) fails on its first cell record for the same reason. With the rules the first candidate reports the second N_ID1 14 with a metric of 5,608 after the cancellation (1,764 on the shared products), the retry finds N_ID 42 with an SSS metric of 4,177 and a DMRS metric of 5,938, and the RTL run against the model outside the repository passed (4 candidates, both cells reported, 2 failed).
- ``top_search_two_cells`` and every search test of ``make test`` whose job reports a cell (for example ``top_search_neighbour``) fail on SECOND_METRIC and SECOND_VALID of their cell records until the reference model has the second metric of the SSS detector section. ``top_search_two_cells`` and ``top_search_neighbour`` passed against the model outside the repository. The other search tests of ``make test`` were not run.

Checks outside CI
-----------------

- CI runs lint, elab, the tests in the coverage builds, the coverage report of that run, formal and the mutants, with the steps sharing the cores. On two cores of a shared machine ``.ci/run`` took 45.3 minutes, against the half hour aimed at, before the ten abort and bus-error tests of the top level were added. Its 84 minutes of CPU time keep it above 42 minutes on two cores, and most of that time goes to test runs, proofs and elaboration.
- ``make mutants``: m05 and m18 are waived as equivalent but not provable with eqy, which uses the two waivers allowed, and m22 and m28 are proved equivalent (``make mutant-proofs``). Every other row is killed.
- ``make test`` took 20.7 minutes with two jobs on two cores of a shared machine, whose load was 15 to 22 on its eight cores, before the same ten tests were added. That is above the ten minutes aimed at. It used 33.3 minutes of CPU time, 13.5 of them in builds and 18.9 in test runs (8.3 in Icarus), so on two cores it cannot end below about 17 minutes. Before the unit testbenches were built as one C++ file and slow model code at -O0, a run on the same cores at a load of 10 to 13 took 24.5 minutes and 37.3 minutes of CPU time, 18.3 of them in builds.
- The initial-search tests at every numerology, review cases 3, 5 and R4 at the top level, the queued-search latency tests, the drift test and the power tests need whole burst periods and run in ``make top-long``, not in ``make test``. ``make test`` runs neighbour, dominance, stale-window (review case R2), malformed-window, abort, enable-clear, index-wrap and gating tests of search jobs, one of them in Icarus.
- ``make synth`` has run from start to end only on the sources before the last changes of the sequencer, fine sync, the PSS search and the FFT engine. The whole-block figures (``make sta``, +293.4 ps) link the netlists of those four units from single ``make synth-UNIT`` runs on the current sources with the other netlists of that run. The timing run gives the driver of the units' reset pins no delay and a 50 ps transition, because the reset has no buffer tree before layout.
- The RAM wrappers choose flops or macros from an estimate of 0.73 µm² per bit in flops, taken from the PSS search's spectrum banks, and keep every array below 1,024 bits in flops. Fine sync's eight lag power banks (16 × 34 bits) therefore stay in flops, although a macro with its halo is estimated 187 µm² smaller for each. The choice changes arrays of the PSS search and the FFT engine only, both synthesized again (``make synth-pss_search``, ``make synth-fft``), and no layout has placed the 30 macros it adds.
- The synthesis report takes each unit's macro area from the flow's cell statistics, which print some areas with three significant digits, so the macro area of a unit can be a few µm² off (4,617.7 µm² reported for the PSS search against 4,622.3 µm² from the Liberty areas).
- The units are laid out one by one with the block's port constraints, whose minimum delays count from the ideal clock edge. After clock tree synthesis every input of a unit therefore needs hold buffers worth the unit's own insertion delay (151 ps at the slow corner in the stream interface, about 330 ps in the RE buffer and 380 ps in the capture ring), which the flow inserts by the thousand (402 in the stream interface of 844 cells, 5,791 in the RE buffer, 5,626 in the capture ring). The constraints would need the clock latency at the ports, for example through a virtual clock, which only the architecture owner can change.
- ``make pnr`` has not run to the end. Only the stream interface has passed its layout (``make pnr-stream_in``). The RE buffer and the capture ring stopped when detailed placement could not place hold buffers behind a row of macros. With the wider legalization range both got through clock tree synthesis and global routing, but their detailed routing, the register file's routing and the layouts of the result DMA and the CORDIC had not finished.

Targets
-------

- Search latency with four candidates queued is measured by ``top_search_queue_15k`` to ``top_search_queue_240k`` (``make top-long``). At 15, 30 and 120 kHz the overlapping SSBs of the four cells leave 3, 2 and 2 of them reported, so there the queue is shown by the candidates created and by the four windows being complete before the first record.
- Tracking with one antenna is tested only at unit level. The reduced build removes TRACK together with RX2, and no shipped build removes RX2 alone.
- No single setting serves every search case. At the reset SEARCH_DOMINANCE of 8 dB the SSS and PBCH symbols of clean strong cells still pass the dominance mask now and then, and their candidates fail (18 of 20 in ``top_search_dominance``, 100 of 102 in ``top_search_min_30k`` in the model). Where several strong cells have SSBs that overlap within about one SSB, the model finds the outcome dependent on cycle timing at 8 dB, so ``top_search_queue_120k``, ``top_search_queue_240k``, ``top_search_stale``, ``top_search_hold`` and ``top_search_hold_restart`` (16 beams of one cell back to back) take firmware's setting for overlapping SSBs, SEARCH_DOMINANCE 5 dB (interface specification, Search settings), and ``top_search_err_younger`` takes 3 dB so that only its cells' own candidates meet the failed write. The setting for overlapping cells does not find the weaker of two cells of one N_ID2 3 dB apart. With the cancellation of the SSS detector the second metric of review case 3 lies 3.1 dB (``top_search_two_cells``), 3.3 dB (``top_search_same_nid2_far``) and 4.6 dB (``top_search_same_nid2_near``) below the best metric, against 7.4 to 9.6 dB on the shared products, and the retries reach DMRS metrics of 4,616, 3,583 and 5,938. These figures come from the model of the rules outside the repository, since the reference model does not have the rules yet.

Design weaknesses
-----------------

- The FFT engine raises a small frame only as far as its input exponent allows, so samples within ±8 at exponent 0 leave it at 30.4 dB SNR.
- With a weak PSS and one antenna, a span of noise ahead of the first path can reach fine sync's threshold, and the fine timing then lies up to H samples early (22 of 1,000 windows more than 6 samples ahead of the first path at 0 dB with one antenna, 4 with two, in both model modes, ``make perf-earliest``). The floor E >> 4 is only twice the mean span energy of noise alone, which the noise of one antenna reaches more often than that of two, and a higher floor leaves faded first paths late. Such a timing used to carry the CP term with it. In the one report at 0 dB that was 46.96% of the subcarrier spacing off (trial 1553), the CP windows held noise, fine sync was 0.33 subcarrier off, and the DMRS detector's residual CFO, whose range is about ±0.23 subcarrier, wrapped it further. Two wrong N_ID at −3 dB came from such timings as well. The CP term is now taken at the peak lag, which gives 0.640% RMS and at most 2.21% with one antenna (``make perf-detect``). The FFT window of such a report still starts early, by up to 22 samples in ``make perf-earliest``, past the cyclic prefix of 18.
- With one antenna, 6 of 893 reports at −3 dB carry a wrong N_ID (99.33% in ``make perf-detect``, trials 202, 1173, 1539, 1631, 1926 and 1949). Their fine timing lies within one sample of the first path and their fine-sync CFO within 0.08 subcarrier, so the errors are those of the SSS detector at that SNR and not of fine sync.
- The SSS detector chooses the second N_ID1 on the products weighted by the shared PSS channel estimate and forms only its metric after the cancellation, so the weaker of two cells of one N_ID2 is retried only when it ranks second there. In trials of the rules outside the make targets, with random three-path channels, 20 dB SNR and a 3 dB pair, it ranked second in about half to 90% of the trials, depending on the offsets in timing and frequency between the cells, while a full search after the cancellation would have found it in 97 to 100%. That search would take another 21 passes of the correlator and does not fit the budget of 1,500 cycles.
- The retry with an excluded N_ID1 is demodulated at the timing and frequency of the shared PSS. A weaker cell at another frequency keeps its intercarrier interference, so its DMRS test and soft bits are weaker than those of a cell demodulated on its own, and the residual CFO of its record, whose range is about ±0.23 subcarrier, wraps when the two cells lie further apart. In ``top_search_same_nid2_far`` the cells are 0.35 subcarrier apart. Demodulating the retry at the cell timing and a frequency of the cell's own would need the sequencer and the demodulator.
- ``test-sss`` and ``test-dmrs`` take the fields that the cancellation and the own-SSS test change from the reference model once it has them (``sss_cancel``, and the argument ``exclude_nid1`` of ``dmrs_detect``). Until then they check those fields as directed by the specification: the retry reports the weaker cell and passes, the second metric of an N_ID1 without a cell stays below THR_SSS and that of the weaker cell of a noiseless pair passes it, and a measured candidate finds its cell's i_SSB or fails when the cell is absent. The metrics, CFO, powers and soft bits of those results are then not compared, which the vector logs count (49 fields of ``test-sss``, 4 cases of ``test-dmrs``).
- The assertion ``a_no_open_on_waiting_read`` of ``ff_cell_search`` fired for port 1 in ``top_search_two_cells`` and ``top_search_same_nid2_far``, in a cycle after which only port 0 (fine sync) had waited, when a window was opened on the slot that port 1's idle request still named. A probe showed the generate-local ``waiting`` of port 1 low in the cycles before. Verilator 5.052 appears to take the antecedent of that ``|=>`` from the other port. The assertion held in both tests when written with a registered antecedent and no implication, which is how the runs above were made.
- Fine sync's span rule gives a fine timing one sample early on some clean single paths in the bit-accurate mode (35 of 200 noiseless streams with two antennas and 41 of 200 with one in ``make perf-earliest``, none in the floating-point mode). These streams are silent before the SSB, so the ingress gives the first SSB block the exponent of a silent block, and on average about 100 of the 256 PSS samples clip at the 10-bit mantissa (about 145 in the early streams). The clipping raises the span energy one lag ahead of the path above half the peak, where a lone path leaves it at about 0.47 of the peak in the floating-point mode. With noise at 30 dB per RE the same one-antenna streams gave 1 early timing of 200 in a model run outside the make targets. The FFT window stays inside the cyclic prefix.
- In the retry with an excluded N_ID1 only the reported timing comes from the weaker cell's own SSS. The demodulator, the DMRS detector and the measurements still work at the fine timing and on the PSS channel estimate of the shared peak, which the stronger cell dominates. The weaker cell's SSS and DMRS metrics are therefore low (SSS 2,264 and DMRS 1,362 for a cell 3 dB weaker 20 samples behind the stronger one on the three-path channel), and they fall below the reset thresholds in both three-path cases of review case 3.
- Only the retry takes the cell timing. When the weaker cell's SSS beats the stronger one's in the first candidate of a shared entry, that candidate reports the weaker cell at the fine timing of the stronger PSS, and the retry reports the stronger cell.
- The cell timing searches 64 SSB-rate samples on either side of the fine timing. Two cells of one entry lie within one bin of 64 samples unless SEARCH_MERGE is above 64, which merges peaks of different bins that lie farther apart.
- In probes of ``top_search_two_cells`` run outside the make targets, the weaker cell was not reported, by the model and the RTL alike, with a three-path channel in place of the single path (one seed, 6 and 20 samples apart) and with the single path 40 samples apart. With three paths it was the second N_ID1 of the first candidate, 9.2 dB below the first, outside the SEARCH_DOMINANCE of 8 dB, so no retry was made. At 40 samples it was not the second N_ID1.
- A search candidate that matches the N_ID and timing phase of an earlier candidate still in flight past the SSS detector ends as a duplicate, even when that earlier candidate later fails. Its entry is dispatched again at its next peak, so the cell is found one period later, or not at all when the raster point has no further period.
- The model checks a search candidate for duplicates against the 32 cells its job reported last, while the block holds every cell the job reports, up to CELLS_WANTED + 7. A model run of a job that reports more than 32 cells can therefore expect a record that the block ends as a duplicate. No case reports that many.
- The capture ring keeps its 32-bit compares exact only for windows opened within 2^30 SSB-rate samples of the current index (timebase >> D). It has no SSB-rate view of the timebase and does not check that rule, which the sequencer's windows keep by a wide margin.
- The capture ring files a sample under the DEC_STAGES of the job in force when the sample arrives. Samples that the ingress still delivered after the next job's parameters were loaded would be taken for samples of the new decimation. The sequencer specification does not say that a job starts only after the ingress is idle, and this was not checked.
- The SSS detector takes 1,452 cycles per candidate, 48 cycles inside its budget of 1,500. Its timing stage takes up to 1,145 cycles for the retry with an excluded N_ID1 in ``test-sss``, inside its own budget of 1,500, and delays that retry's record, and records queued behind it, by up to that much.
- The AXI4 manager assumes that the memory system is reset together with the block. A hard reset of the block alone while responses are in flight leaves stray responses, which its assertions flag.
- The DMRS detector's soft bits at 0 dB show 13.6% sign errors against 11.1% with a known channel (``make eval-dmrs``).
- The reference model brackets outcomes that depend on cycle timing at three points (five with an abort or a failed cell-record write) and refuses a case where they differ. That is not a proof that a case is independent of timing. It refuses an abort close to the completion decision of a tracking job, so ``top_track_abort_decision`` checks those aborts by rule. It also refuses an abort in a job that meets a failed write, and an aborted tracking job that skips a window.
- The model times the candidates of an aborted tracking job with the bounds it uses for search candidates (Reference model, Block model), which are its own estimates and not figures of the specification.
- Where a killed candidate may have updated the measurement table before the kill, the model masks RSRP, RSSI, SINR and MEAS_COUNT of later records that the update would change, so those fields go unchecked there.
