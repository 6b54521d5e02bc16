Known issues
============

Each line names a missing feature, a failing test, a missed or unmeasured target or a weakness, with its reason. A test listed in ``dv/known_failures.txt`` runs in every ``make test`` or ``make top-long`` and is reported as a known failure without failing the run.

Failing tests
-------------

- ``gate-ring`` fails on the netlist of the current capture ring (``make synth-pnr-ring``, 36,755 cells): ``win_complete_o[0]`` is unknown in the first cycle after reset. The window bounds of ``ff_ring_windows`` (``first_q``, ``last_q``, ``span_q``) are not reset, and in the netlist the completion of slot 0 is not masked by its open flag where a gate-level simulation can see it, so the unknown bound of the closed slot reaches the output. With any known value in those bounds the same test passes, and it passed on the ring before its expiry change. Resetting the window bounds would remove it.

Checks outside CI
-----------------

- CI runs lint, elab, the tests in the coverage builds, the coverage report of that run, formal and the mutants, with the steps sharing the cores. On two cores of a shared machine ``.ci/run`` took 45.3 minutes, against the half hour aimed at, before the ten abort and bus-error tests of the top level were added. Its 84 minutes of CPU time keep it above 42 minutes on two cores, and most of that time goes to test runs, proofs and elaboration.
- ``make mutants``: m05 and m18 are waived as equivalent but not provable with eqy, which uses the two waivers allowed, and m22 and m28 are proved equivalent (``make mutant-proofs``). Every other row is killed.
- ``make test`` took 20.7 minutes with two jobs on two cores of a shared machine, whose load was 15 to 22 on its eight cores, before the same ten tests were added. That is above the ten minutes aimed at. It used 33.3 minutes of CPU time, 13.5 of them in builds and 18.9 in test runs (8.3 in Icarus), so on two cores it cannot end below about 17 minutes. Before the unit testbenches were built as one C++ file and slow model code at -O0, a run on the same cores at a load of 10 to 13 took 24.5 minutes and 37.3 minutes of CPU time, 18.3 of them in builds.
- The initial-search tests at every numerology, review cases 3, 5 and R4 at the top level, the queued-search latency tests, the drift test and the power tests need whole burst periods and run in ``make top-long``, not in ``make test``. ``make test`` runs neighbour, dominance, stale-window (review case R2), malformed-window, abort, enable-clear, index-wrap and gating tests of search jobs, one of them in Icarus.
- ``make synth`` has run from start to end only on the sources before the last changes of the sequencer, fine sync, the PSS search and the FFT engine. The whole-block figures (``make sta``, +293.4 ps) link the netlists of those four units from single ``make synth-UNIT`` runs on the current sources with the other netlists of that run. The timing run gives the driver of the units' reset pins no delay and a 50 ps transition, because the reset has no buffer tree before layout.
- The RAM wrappers choose flops or macros from an estimate of 0.73 µm² per bit in flops, taken from the PSS search's spectrum banks, and keep every array below 1,024 bits in flops. Fine sync's eight lag power banks (16 × 34 bits) therefore stay in flops, although a macro with its halo is estimated 187 µm² smaller for each. The choice changes arrays of the PSS search and the FFT engine only, both synthesized again (``make synth-pss_search``, ``make synth-fft``), and no layout has placed the 30 macros it adds.
- The synthesis report takes each unit's macro area from the flow's cell statistics, which print some areas with three significant digits, so the macro area of a unit can be a few µm² off (4,617.7 µm² reported for the PSS search against 4,622.3 µm² from the Liberty areas).
- The ports of a layout are timed against a virtual neighbour clock of one latency (150 ps) at both corners, while the units' own trees are about half as deep at the fast corner (152/78 ps in the stream interface, 235/154 ps in the result DMA, 352/247 ps in the RE buffer). No single figure fits every unit, so the layouts carry hold buffers for a skew the block's own tree would not have: on the inputs of units deeper than the figure, and on the outputs of units shallower than it. A latency per corner would remove most of them, which only the architecture owner can change.
- ``make pnr`` has not run to the end, and no entry has passed its layout with the current constraints at the time of writing. Each entry was started as the machine allowed, at most two layouts at a time while the whole-block synthesis ran.
- Six large units have no layout, because the part that holds the unit's worst path is past 40,000 cells with the smallest parameters it takes (``make synth-pnr-ENTRY``): the FFT engine's twiddle multipliers of the third stage (``ff_fft_twiddle``, 43,813 cells), the PSS search's lag power stage (``ff_pss_lag``, 45,346 cells with one antenna), fine sync's correlator (``ff_fine_sync_corr``, 57,566 cells with one antenna), the demodulator's RE extraction (``ff_demod_extract``, 90,716 cells), the DMRS detector's channel estimate (``ff_dmrs_chan``, 62,234 cells) and the measurement unit, whose top level holds 61,149 of its 62,460 cells. Laying them out would need a larger limit or parameters for their lanes or lags, which only the architecture owner can decide.
- The sequencer, the ingress, the candidate manager and the SSS detector are laid out only by the submodule that holds their worst path (``seq_track``, ``ingress_nco``, ``cand_lag``, ``sss_prod``). Their other submodules and their own top levels have no layout.

Targets
-------

- Search latency with four candidates queued is measured by ``top_search_queue_15k`` to ``top_search_queue_240k`` (``make top-long``). At 15, 30 and 120 kHz the overlapping SSBs of the four cells leave 3, 2 and 2 of them reported, so there the queue is shown by the candidates created and by the four windows being complete before the first record.
- Tracking with one antenna is tested only at unit level. The reduced build removes TRACK together with RX2, and no shipped build removes RX2 alone.
- At the reset SEARCH_DOMINANCE of 10 dB, a strong cell's own SSS and PBCH symbols correlate 9 to 10 dB below its PSS peak and pass the dominance mask, so a search creates many candidates that fail (67 of 69 in ``top_search_min_30k``). The search tests set 5 dB. Review case 3 (a cell 3 dB weaker with the same N_ID2) needs a ratio of about 7 dB or more, and at the top level it passes only with THR_SSS 0x0800, THR_DMRS 0x0700 and a ratio of 8 dB.

Design weaknesses
-----------------

- The FFT engine raises a small frame only as far as its input exponent allows, so samples within ±8 at exponent 0 leave it at 30.4 dB SNR.
- With a weak PSS and one antenna, a span of noise ahead of the first path can reach fine sync's threshold, and the fine timing then lies up to H samples early (22 of 1,000 windows more than 6 samples ahead of the first path at 0 dB with one antenna, 4 with two, in both model modes, ``make perf-earliest``). The floor E >> 4 is only twice the mean span energy of noise alone, which the noise of one antenna reaches more often than that of two, and a higher floor leaves faded first paths late. Such a timing used to carry the CP term with it. In the one report at 0 dB that was 46.96% of the subcarrier spacing off (trial 1553), the CP windows held noise, fine sync was 0.33 subcarrier off, and the DMRS detector's residual CFO, whose range is about ±0.23 subcarrier, wrapped it further. Two wrong N_ID at −3 dB came from such timings as well. The CP term is now taken at the peak lag, which gives 0.640% RMS and at most 2.21% with one antenna (``make perf-detect``). The FFT window of such a report still starts early, by up to 22 samples in ``make perf-earliest``, past the cyclic prefix of 18.
- With one antenna, 6 of 893 reports at −3 dB carry a wrong N_ID (99.33% in ``make perf-detect``, trials 202, 1173, 1539, 1631, 1926 and 1949). Their fine timing lies within one sample of the first path and their fine-sync CFO within 0.08 subcarrier, so the errors are those of the SSS detector at that SNR and not of fine sync.
- Fine sync's span rule gives a fine timing one sample early on some clean single paths in the bit-accurate mode (35 of 200 noiseless streams with two antennas and 41 of 200 with one in ``make perf-earliest``, none in the floating-point mode). These streams are silent before the SSB, so the ingress gives the first SSB block the exponent of a silent block, and on average about 100 of the 256 PSS samples clip at the 10-bit mantissa (about 145 in the early streams). The clipping raises the span energy one lag ahead of the path above half the peak, where a lone path leaves it at about 0.47 of the peak in the floating-point mode. With noise at 30 dB per RE the same one-antenna streams gave 1 early timing of 200 in a model run outside the make targets. The FFT window stays inside the cyclic prefix.
- After an exclusion retry the record of the weaker of two same-N_ID2 cells carries the stronger cell's timing (20 samples off in the model case of ``test-model-search``). Both cells send the same PSS, the retry keeps the coarse timing of the shared peak, and the weaker PSS, 20 samples later, lies outside the half range of 16, so fine sync cannot find it. A timing for the identified cell would have to come from its SSS, after the SSS detector.
- A search candidate that matches the N_ID and timing phase of an earlier candidate still in flight past the SSS detector ends as a duplicate, even when that earlier candidate later fails. Its entry is dispatched again at its next peak, so the cell is found one period later, or not at all when the raster point has no further period.
- Only the last 32 reported cells of a job are kept for the duplicate check.
- The capture ring keeps its 32-bit compares exact only for windows opened within 2^30 SSB-rate samples of the current index (timebase >> D). It has no SSB-rate view of the timebase and does not check that rule, which the sequencer's windows keep by a wide margin.
- The capture ring files a sample under the DEC_STAGES of the job in force when the sample arrives. Samples that the ingress still delivered after the next job's parameters were loaded would be taken for samples of the new decimation. The sequencer specification does not say that a job starts only after the ingress is idle, and this was not checked.
- The SSS detector takes 1,452 cycles per candidate, 48 cycles inside its budget of 1,500.
- The sequencer's tracking engine drives the SSB table index (``ssb_index_o``) from the cell indices, which are not reset and are loaded only by a tracking job, so the index is unknown in simulation from reset until the first tracking job. The register file returns the table entry of that index, which the engine reads only after a job start, so no decision depends on it (``make gate-seq_track`` checks the index only after the start).
- The AXI4 manager assumes that the memory system is reset together with the block. A hard reset of the block alone while responses are in flight leaves stray responses, which its assertions flag.
- The DMRS detector's soft bits at 0 dB show 13.6% sign errors against 11.1% with a known channel (``make eval-dmrs``).
- The reference model brackets outcomes that depend on cycle timing at three points (five with an abort or a failed cell-record write) and refuses a case where they differ. That is not a proof that a case is independent of timing. It refuses an abort close to the completion decision of a tracking job, so ``top_track_abort_decision`` checks those aborts by rule. It also refuses an abort in a job that meets a failed write, and an aborted tracking job that skips a window.
- The model times the candidates of an aborted tracking job with the bounds it uses for search candidates (Reference model, Block model), which are its own estimates and not figures of the specification.
- Where a killed candidate may have updated the measurement table before the kill, the model masks RSRP, RSSI, SINR and MEAS_COUNT of later records that the update would change, so those fields go unchecked there.
- The interface specification does not say whether STATUS.ACTIVE and STATUS.IDLE change after a failed completion write, so the model and ``top_search_err_completion`` check STATUS.FATAL alone.
