Known issues
============

Each line names a missing feature, a failing test, a missed or unmeasured target or a weakness, with its reason. A test listed in ``dv/known_failures.txt`` runs in every ``make test`` and is reported as a known failure without failing the run.

Features not built yet
----------------------

- PSS search and candidate manager: not built yet. Initial and neighbour jobs are decoded and counted but complete with status unsupported, and the FFT engine's search port is tied off.
- Review cases 3, 5 and 7 and second-review case R4 concern the search path. Their rules are in the specification and their tests in the test plan, but they cannot run until the search path exists.

Tests and targets
-----------------

- Tracking over many burst periods (review cases R5 and R6 at the top level) and the 3% tracking power target have no top-level test in ``make test``. The stream must carry the job's real input rate, so one 20 ms period at 15 kHz takes 7.4 million cycles. The power figure so far comes from ``test-seq-power``, which uses stand-in units.
- Tracking with one antenna is tested only at unit level. The reduced build removes TRACK together with RX2, and no shipped build removes RX2 alone.
- The quantization loss, the N_ID accuracy at −3 dB and the residual CFO target are measured by ``make perf`` outside ``make test``, not by every CI run. Those measurements start at the capture ring, so the halfband chain and the PSS search are not in them.
- With one antenna the N_ID accuracy at −3 dB is 98.56% against the 99% target, at the 1% false-alarm thresholds (``make perf-detect``, which fails for this reason). Two antennas reach 100.00%.
- ``make coverage`` reaches 99.1% of lines and 98.0% of branches, but 2 of the 12 cover points of the test plan are not hit: no test sends a descriptor with NUM_CELLS 0 or RASTER_COUNT 0, and no descriptor read meets AR backpressure. Coverage is not yet part of CI, because the PSS search is in the file list without being instantiated.
- In ``top_latency_15k`` and ``top_latency_30k`` the SSB placed late in a block ends, after the ingress delay, in the first quarter of the next ring block, so only the 120 and 240 kHz latency tests exercise an SSB end late in a block.
- ``make test`` takes longer than the ten minutes aimed at on a 2-core machine. Most of the time goes to the Verilator builds of the unit testbenches and of the two top-level builds.

Design weaknesses
-----------------

- The capture ring answers a window as neither stale nor bad when it is opened behind the samples already received but ahead of the last written word, and then reports it complete without its samples having been written. The sequencer only opens windows ahead of the stream, so no test reaches it, and the formal harness assumes it away.
- The formal proof of the capture ring is bounded at depth 14, which never reaches a written window, so its window properties rest on the ring's testbench (``make formal``).

- The FFT engine never shifts a frame left, so small input frames lose precision (samples within ±40 give about 44 dB SNR). The demodulator must fill most of the 16 bits.
- The SSS detector takes 1,452 cycles per candidate, 48 cycles inside its budget of 1,500.
- Fine sync's earliest-path rule at the default fraction picked the 12-sample path of the three-path channel in one unit case, where the paths at 0 and 1 samples partly cancelled. The FFT window is then late for the first path.
- The AXI4 manager assumes that the memory system is reset together with the block. A hard reset of the block alone while responses are in flight leaves stray responses, which its assertions flag.
- The measurement key by timing phase in FR2 search jobs breaks when the 32-bit SSB-rate index wraps.
- The DMRS detector's soft bits at 0 dB show 13.6% sign errors against 11.1% with a known channel (``make eval-dmrs``).
