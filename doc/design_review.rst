Design review
=============

The architecture was reviewed before design work, independently of its design and from the requirements and the architecture alone. The review worked concrete cases through the architecture and reported only faults that it could show. A second review of the architecture later added the cases R1 to R6. Two faults of release 1.0 seen at the ports added R7 and R8, and the review of their fix added R9 and R10. Each row gives the failing case, its severity, the fix taken (or the reason for none) and the test or run that covers it. A test that does not pass yet is listed with the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 35 9 29 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 15 kHz a block lasts 24,576 cycles. A candidate issued only when the last block of its window is full can wait 24,480 cycles after the SSB ends, which with the ingress delay exceeds the 20,000-cycle latency target. 30 kHz also fails.
     - serious
     - A window carries its last sample index, and the candidate is issued as soon as the ring's write index (in 8-sample words) passes it.
     - ``top_latency_15k``, ``top_latency_30k``, ``top_latency_120k`` and ``top_latency_240k``, with four candidates queued, and on search jobs ``top_search_queue_15k`` to ``top_search_queue_240k`` (four overlapping cells whose windows are complete before the first record is visible, in ``make top-long``)
   * - 2
     - A window opened before its samples arrive is judged by per-position counts of the older blocks that still occupy those positions. The candidate is dropped as an overrun, or under the other reading the future window is unprotected and stale samples are served.
     - serious
     - The count of the block about to be overwritten is the number of open windows whose absolute range covers that block, from eight parallel range compares.
     - ``test-ring`` (phases window ahead and wrap), and every tracking test, whose windows are opened ahead of their samples
   * - 3
     - Two cells with the same N_ID2, 3 dB apart at nearly the same timing, give one peak and one list entry. With only the best N_ID1 reported, the entry is confirmed and the weaker cell is never reported.
     - serious
     - The SSS detector reports its best two N_ID1. When the second passes the threshold within the dominance ratio, the entry is retried once with the first N_ID1 excluded. Fine sync can hold the other cell's paths, in the retry and in the first candidate of the entry, so the SSS detector takes the timing of every passing search candidate from the first path of the reported cell's own SSS.
     - ``test-sss`` (two cells 3 dB apart with and without the exclusion, the second metric with the stronger cell's SSS cancelled, and the cell timing of the weaker cell from 64 samples ahead of the fine timing to 64 after it), ``test-dmrs`` (the weaker cell's retry with its own-SSS channel and coherent test), ``test-cand`` (case two_cells), ``test-pss`` (case two cells), ``test-model-detect`` and ``test-model-dmrs`` (the cancellation, the second metric and the coherent test against the rules worked out by hand), ``test-model-search`` (the weaker cell's timing from its own SSS), and in ``make top-long`` at the reset values ``top_search_two_cells`` (two cells 12 samples apart, no channel), ``top_search_same_nid2_far`` and ``top_search_same_nid2_near`` (first paths 20 and 6 samples apart on the three-path channel), each record held to the timing tolerance of its own first path. In ``make test``, ``top_search_same_nid2_weak_first`` and ``top_search_same_nid2_half_range`` (two other draws of the channel over one period) and ``top_search_same_nid2_early_weak`` (the weaker cell 4 dB down and 16 samples ahead, holding fine sync inside its range with its second metric below THR_SSS) hold their records to the same tolerance
   * - 4
     - A soft reset with job A active and job B prefetched writes no completion for A and can lose B.
     - serious
     - There is no soft reset. Abort writes an aborted completion, clearing ENABLE stops fetching, and JOB_CI advances only when a completion has been written, so a prefetch lost to a hard reset is fetched again.
     - ``top_reset_mid_job`` and ``top_reset_min`` with an APB access in the first cycle after every reset, ``top_reset_alone``, ``top_track_err_completion`` and ``top_search_err_completion`` (the stopped engine discards its prefetched job, which is fetched again after the hard reset), ``top_abort_in_flight``, ``test-seq``
   * - 5
     - An entry crosses the dispatch threshold while all 8 slots are busy. With dispatch on the crossing only, it is never dispatched in a later burst.
     - serious
     - Dispatch is level-sensitive on every occurrence while the entry is above the threshold, and pending retries take a slot only a lead time before their occurrence.
     - ``test-cand`` (case slots), and ``top_search_hold`` (a full result ring holds every slot, and cells above the threshold in period 0 are reported only in later periods, in ``make top-long``)
   * - 6
     - With retries the completion counts do not add up, and retries pending at the job end are in no count.
     - serious
     - Counts are per candidate, every failure end is counted, and pending retries are counted with the retired entries.
     - the top-level scoreboard checks created = reported + failed + duplicate + dropped + aborted on every completion; ``test-seq``, and the unbounded proof of the count balance ``formal-slots-counts`` in ``make formal``
   * - 7
     - A CFAR threshold over the noise floor alone lets a strong cell's sidelobes and leakage into the other N_ID2 lists fill all three lists, so a weak neighbour is never admitted and a sidelobe is reported with wrong timing.
     - serious
     - A dominance mask over the stronger peak's SSB span with a programmable ratio, a merge tolerance covering the channel's delay span, and the duplicate match within one symbol. Every lag enters the mask at a level raised by the amplitude that the ingress clamp took from its own window, so a PSS that the ingress saturates keeps its own SSS and PBCH peaks masked and its shadow within its SSB at every level of the cell above the noise, and a noise floor that lies under the resolution of a strong region is kept.
     - ``test-cand`` (cases dominance, sidelobes, ssb_span, own_survivors and second_strong), ``top_search_dominance`` (a cell 30 dB above a weak cell of another N_ID2, every record checked against a real SSB of the stream), ``top_search_weak_after_strong_min_30k`` and ``top_search_weak_after_strong_240k`` (a weak cell 1,500 SSB-rate samples after a cell 30 dB stronger), ``top_search_weak_beside_strong_240k`` and ``top_search_weak_beside_strong_min_30k`` (the same with the strong PSS 24 to 62 samples into an ingress block after noise, so that the ingress saturates it, beside jobs of the weak cell alone, the second in ``make top-long``), ``top_search_clipped_strong_240k`` and ``top_search_clipped_strong_min_30k`` (the strong cell 40 and 46 dB above the noise with its PSS 22 to 66 samples into an ingress block, the second in ``make top-long``), and ``test-cand`` (cases clipped, the raised levels of lags whose windows hold clipped samples, and the floor under a strong region)
   * - 8
     - In FR2 search only the 3 LSBs of the SSB index are known, so two beams of one cell whose indices differ in the MSBs share one measurement entry and its RSRP is wrong by up to 12 dB.
     - moderate
     - In FR2 search jobs the measurement key is N_ID with the timing phase in the burst period. Tracking and L_max of 4 or 8 use the full index.
     - ``test-meas`` (two beams at 120 kHz whose indices differ in the MSBs, and SSBs across the wrap of the sample index), and ``top_meas_key_age`` (one cell at two numerologies and after a timebase jump past the age limit, each starting its own average)
   * - 9
     - Tracking at 15 kHz with a 6-block window and two warm-up blocks uses 2.87% of cycles, leaving almost no margin to 3%.
     - moderate
     - The ingress runs from one block before the window's first block to the window's last sample, about 2.2%.
     - ``top_power`` (two 20 ms periods at 15 kHz, 2.21%) and ``top_power_240k`` (0.17%) in ``make top-long``, ``top_gating_240k`` (one 5 ms period) in ``make test``, and ``test-seq-power`` with stand-in units
   * - 10
     - The ring slack at 240 kHz is about 15,400 cycles, not 17,700. Holding windows until candidates end leaves no margin for 8 queued candidates.
     - moderate
     - Windows are released after the demodulator's last read.
     - ``top_track_240k_eight`` with 8 candidates from back-to-back SSBs and no overrun
   * - 11
     - A dropped input beat before a window is opened leaves a gap in a block that a later window covers.
     - minor
     - Each ring block has a bad flag, checked when its window completes, which ends the candidate as dropped.
     - ``test-ring`` (phase bad block), ``test-ingress`` (dropped beats and bad flags), ``top_beat_drop``, and ``top_overload_track_d1``, ``_d2``, ``top_overload_neighbour_min_d4`` and ``_d5`` (a 40-beat burst at the job's rate, with the job completing and the next window clean)
   * - R1
     - An NR transmitter restarts the carrier phase at every symbol, so after a continuous-phase shift to DC the SSB symbols carry a phase step that depends on the absolute SSB frequency. On most raster points coherent SSS and DMRS detection fail and the residual CFO is biased.
     - serious
     - The descriptor carries the per-symbol phase step (SYMBOL_PHASE, with a per-raster-point increment in initial jobs), and the demodulator removes it. The waveform generator builds SSBs with the standard's per-symbol phase.
     - ``test-demod`` and ``test-fine-sync`` (carrier phase on and off), ``top_ffwave_selfcheck`` (the generator's per-symbol phase), and the top-level tracking tests, whose waveforms carry the per-symbol phase
   * - R2
     - A candidate dispatched long after its peak opens a window on samples already overwritten, and, because overrun is checked only when a block is about to be overwritten, it is served newer samples.
     - serious
     - The ring checks a window's first block when it is opened and answers stale if that block has been or is being overwritten. No candidate is created, and a tracking occurrence is counted as skipped.
     - ``test-ring`` (phases stale, including an open in the cycle of the overwrite, behind the stream, first sample after reset and index wrap), and ``top_search_stale``, in which a held result ring keeps every slot busy while the first block of a queued dispatch's window is overwritten. The manager queues the requests of one search block by N_ID2, so a request can wait behind others whose windows start later than its own
   * - R3
     - After the ingress has been stopped for a multiple of 16 blocks, the block number derived from the write index names an older block than the one stored at that ring position, so a held window is overwritten without a drop.
     - serious
     - Each ring position stores the absolute block number it holds, and the overwrite check compares the open windows with that number.
     - ``test-ring`` (phases stop for 5 blocks, stop for 300 blocks and index wrap), where a stop of 16 blocks or more restarts the ring, and ``top_ring_stop`` (the timebase moved on by 2^32 − 16,384 input samples while the ingress is stopped, after which a tracking window lies on exactly the 32-bit indices of the last one)
   * - R4
     - A new peak may replace a list entry whose candidate is in flight. The outcome of that candidate is then applied to the new cell, which is never searched.
     - serious
     - Entries in flight are excluded from replacement, and outcomes return by a fixed entry tag that does not change when the list is sorted. An entry awaiting a retry has no outcome outstanding and can be replaced by a stronger peak (R7).
     - ``test-cand`` (case r4), and ``top_search_hold`` (the stronger cell meets a full list whose weakest entry, the last beam, is in flight, and no cell in flight loses its entry)
   * - R5
     - In tracking the sample clock drifts with the oscillator, up to 6 samples per 20 ms period at 240 kHz, so windows opened at the descriptor's timing lose the SSB after a few periods.
     - serious
     - Each tracked cell keeps its own timing and drift, updated from every reported fine timing.
     - ``test-seq`` (one cell over 11 periods reaching both drift limits), and ``top_drift_240k`` (two cells over four periods on a sample clock drifting by −6 input samples per period, in ``make top-long``)
   * - R6
     - The duplicate rule ends every tracking candidate after the first, so averaged measurements are never reported.
     - moderate
     - The duplicate rule applies to search jobs only, and every reported tracking candidate writes a record with the running average of its cell and SSB index.
     - ``top_track_15k`` to ``top_track_240k`` (one record per reported candidate), ``test-seq`` (one cell over 11 periods), and ``top_drift_240k`` (a record with the running average in every period, in ``make top-long``)
   * - R7
     - A clean cell's PSS peak lies more than 24 dB over the floor, where the entry metric saturated at 65,535. In an initial job whose second raster point sees the SSB of the first point's cell 12 subcarriers off, that SSB fills the N_ID2 list of the second cell with saturated entries in flight or awaiting a retry, and the second cell's peak, 11 dB stronger, is dropped because it is not greater than the saturated metric of the one replaceable entry.
     - serious
     - Metrics are floating-point codes that rank every level a cell can have over the floor, and an entry that awaits a retry can be replaced by a stronger peak, its retry counting as retired.
     - ``test-cand`` (cases ceiling and retry_replaced), ``test-model-cand``, and ``top_search_raster_behind_240k`` (the initial job over two raster points, checked by rule because the model finds its candidate counts dependent on cycle timing, in ``make top-long``)
   * - R8
     - The ingress clips a strong cell's PSS, and a peak of its N_ID2 at a wrong frequency hypothesis 8 samples ahead of the cell's own peak passes the dominance margin. The entry is dispatched at once from that peak, the cell's own stronger peak merges into the busy entry, the candidate fails the SSS test and the cell is not reported in that period.
     - serious
     - An entry whose metric passes the dispatch threshold is armed and requested only when every peak that can merge into it in the same occurrence has been applied, at the timing and hypothesis of the strongest of them.
     - ``test-cand`` (cases strongest_bins, strongest_blocks, strongest_first, strongest_tie, armed_late, armed_merge200, armed_flush and armed_done), and ``top_search_clipped_wrong_hyp_240k`` (the strong cell 46 dB above the noise with its PSS 40 samples into an ingress block)
   * - R9
     - In the fix of R8 the entry kept only the peaks from the one that armed it. A cell's own peak that came first while the entry was still under the threshold was forgotten, and a weaker peak at another hypothesis that lifted the metric over the threshold took the request.
     - moderate
     - A waiting entry keeps the strongest peak of its current occurrence as well, and the request takes it whichever peak armed the entry.
     - ``test-cand`` (cases strongest_before_arming, later_occurrence and peak_reset) and ``test-model-cand``
   * - R10
     - A scan queues its requests in the order of the lists and of the entries within each list, not in the order of their windows, so a request whose window is older by up to two blocks can be offered after a younger one and find its window stale where slots are scarce.
     - minor
     - None. The order is kept and given as a limitation of the candidate manager, because the window is lost only where every slot is busy for most of the ring's 16 blocks.
     - the Limitations of the candidate manager in the microarchitecture specification
