Known issues
============

Each line names a missing feature, a failing test, a missed or unmeasured target or a weakness, with its reason. A test listed in ``dv/known_failures.txt`` runs in every ``make test`` or ``make top-long`` and is reported as a known failure without failing the run.

Failing tests
-------------

No test is listed as a known failure.

Checks outside CI
-----------------

- CI runs lint, elab, the tests in the coverage builds, the coverage report of that run, formal and the mutants. On two cores of a shared machine it took about 57 minutes, against the half hour aimed at. The test step alone took 27 minutes there.
- ``make mutants``: m05 and m18 are waived as equivalent but not provable with eqy, which uses the two waivers allowed, and m22 and m28 are proved equivalent (``make mutant-proofs``). Every other row is killed.
- ``make test`` took 15.7 minutes with two jobs on a shared machine before the unit testbenches were compiled at -O0 and ccache was put in front of the builds, above the ten minutes aimed at. It has not been timed alone since. Most of the time goes to the Verilator builds of the unit testbenches and of the three top-level builds.
- The initial-search tests at every numerology, review cases 3, 5 and R4 at the top level, the queued-search latency tests, the drift test and the power tests need whole burst periods and run in ``make top-long``, not in ``make test``. ``make test`` runs neighbour, dominance, stale-window (review case R2), malformed-window, abort, enable-clear, index-wrap and gating tests of search jobs, one of them in Icarus.
- ``make synth`` now builds the whole block from one run per unit, a run of the top with its units as black boxes and one timing run of the linked netlists, but it has not run from start to end (estimated at two and a half hours with ``-j2``, most of it in ABC). ``make sta`` on the linked netlists gives −526.5 ps, all in the DMRS detector, and +899.8 ps on the worst path between units. Five of the linked netlists (FFT engine, demodulator, ingress, SSS detector and DMRS detector) come from earlier runs. The timing run gives the driver of the units' reset pins no delay and a 50 ps transition, because the reset has no buffer tree before layout.
- The DMRS detector fails setup at the slow corner on its own (``make synth-dmrs``): −526.5 ps from ``best_hyp_q`` into its CORDIC, −101.2 ps from the pilot correlations into ``corr_shift_q`` and −71.0 ps from ``best_hyp_q`` through the Gold-sequence multiplexer into the channel estimator. All three paths have been changed in the RTL since that run (a registered CORDIC input, a two-stage width search and a channel sweep on the first Gold generator pair), and the unit has not been timed again, because its next run stopped when the build disk ran full.
- Small arrays below 4,096 bits are built from flops by the RAM wrappers, and they dominate the area (the PSS search's spectrum banks take about 1,500 µm² each against 234 µm² for a ``fakeregfile_64x64``).
- The units are laid out one by one with the block's port constraints, whose minimum delays count from the ideal clock edge. After clock tree synthesis every input of a unit therefore needs hold buffers worth the unit's own insertion delay (151 ps at the slow corner in the stream interface, about 330 ps in the RE buffer and 380 ps in the capture ring), which the flow inserts by the thousand (402 in the stream interface of 844 cells, 5,791 in the RE buffer, 5,626 in the capture ring). The constraints would need the clock latency at the ports, for example through a virtual clock, which only the architecture owner can change.
- ``make pnr`` has not run to the end. Only the stream interface has passed its layout (``make pnr-stream_in``). The RE buffer and the capture ring stopped when detailed placement could not place hold buffers behind a row of macros, and the RE buffer has not been run again with the wider legalization range. The capture ring's resumed flow, the register file's routing and the layouts of the result DMA and the CORDIC had not finished. ``make gate-dma`` and ``make gate-cordic`` have not been run on a netlist.

Targets
-------

- Search latency with four candidates queued is measured by ``top_search_queue_15k`` to ``top_search_queue_240k`` (``make top-long``). At 15, 30 and 120 kHz the overlapping SSBs of the four cells leave 3, 2 and 2 of them reported, so there the queue is shown by the candidates created and by the four windows being complete before the first record.
- Tracking with one antenna is tested only at unit level. The reduced build removes TRACK together with RX2, and no shipped build removes RX2 alone.
- At the reset SEARCH_DOMINANCE of 10 dB, a strong cell's own SSS and PBCH symbols correlate 9 to 10 dB below its PSS peak and pass the dominance mask, so a search creates many candidates that fail (67 of 69 in ``top_search_min_30k``). The search tests set 5 dB. Review case 3 (a cell 3 dB weaker with the same N_ID2) needs a ratio of about 7 dB or more, and at the top level it passes only with THR_SSS 0x0800, THR_DMRS 0x0700 and a ratio of 8 dB.

Design weaknesses
-----------------

- The FFT engine raises a small frame only as far as its input exponent allows, so samples within ±8 at exponent 0 leave it at 30.4 dB SNR.
- With one antenna at 0 dB the residual CFO of a few reports is far off (largest 46.96% of the subcarrier spacing, RMS 1.329% against 0.642% with the earlier floor), and 8 of 893 reports at −3 dB carry a wrong N_ID (99.10%, against the 99% target). Both figures got worse with the floor E >> 4, which also gives more early windows with one antenna, and the streams behind the largest errors have not been traced (``make perf-detect``).
- Fine sync's span rule gives a fine timing one sample early on some clean single paths in the bit-accurate mode (35 of 200 noiseless streams with two antennas and 41 of 200 with one in ``make perf-earliest``, none in the floating-point mode). The FFT window stays inside the cyclic prefix.
- After an exclusion retry the record of the weaker of two same-N_ID2 cells carries the stronger cell's timing, because fine sync locks on the stronger PSS (20 samples off in a model case).
- A search candidate that matches the N_ID and timing phase of an earlier candidate still in flight past the SSS detector ends as a duplicate, even when that earlier candidate later fails. Its entry is dispatched again at its next peak, so the cell is found one period later, or not at all when the raster point has no further period.
- Only the last 32 reported cells of a job are kept for the duplicate check.
- After the ingress has been stopped for more than 2^31 samples, the first window opened before the first new sample is answered stale in about half of the cases, because the ring has no live index until that sample arrives. A stop of exactly a multiple of 2^32 samples (within 4,096) cannot be seen in the 32-bit index.
- A measurement entry last updated more than 2^30 samples earlier (17 seconds at 240 kHz) can miss its match, or rarely match a wrong entry, because only two timing bits are stored. Entries are not keyed by subcarrier spacing, so a later job with another numerology can match an old entry by chance.
- A capture ring slot keeps its block while gaps skip that block, and only a restart empties the slot table. If gaps skipped the same slot in 2^20 laps of the ring in a row, a window opened after such a gap on the block 2^24 blocks later would be served the old samples. The ring's formal proof keeps its watched word modulo its 10-bit index, so it cannot show this case.
- The SSS detector takes 1,452 cycles per candidate, 48 cycles inside its budget of 1,500.
- The AXI4 manager assumes that the memory system is reset together with the block. A hard reset of the block alone while responses are in flight leaves stray responses, which its assertions flag.
- The DMRS detector's soft bits at 0 dB show 13.6% sign errors against 11.1% with a known channel (``make eval-dmrs``).
- The reference model brackets outcomes that depend on cycle timing at three points (five with an abort or a failed cell-record write) and refuses a case where they differ. That is not a proof that a case is independent of timing. It refuses an abort close to the completion decision of a tracking job, so ``top_track_abort_decision`` checks those aborts by rule. It also refuses an abort in a job that meets a failed write, and an aborted tracking job that skips a window.
- The model times the candidates of an aborted tracking job with the bounds it uses for search candidates (Reference model, Block model), which are its own estimates and not figures of the specification.
- Where a killed candidate may have updated the measurement table before the kill, the model masks RSRP, RSSI, SINR and MEAS_COUNT of later records that the update would change, so those fields go unchecked there.
- The interface specification does not say whether STATUS.ACTIVE and STATUS.IDLE change after a failed completion write, so the model and ``top_search_err_completion`` check STATUS.FATAL alone.
