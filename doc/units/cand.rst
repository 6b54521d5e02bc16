Candidate manager
=================

``ff_cand_mgr`` turns the lag powers of the PSS search into candidate requests for the sequencer. It keeps a running noise floor per N_ID2, reports the lags that pass the CFAR test and are local maxima, removes the echoes of stronger peaks with a dominance mask, and keeps three sorted lists of 16 entries, one per N_ID2. A peak merges into the entry at the same timing phase within the burst period, so a cell seen in several bursts builds up one entry. The lists rank entries by their accumulated power over the floor in a floating-point metric, which holds every level a cell can have over the floor. A peak that lifts an entry's metric above the dispatch threshold *arms* the entry, and the entry is requested once every peak that can merge into it within the same occurrence has been applied, at the timing and frequency hypothesis of the strongest of them. The outcome of every dispatch comes back by the entry's fixed tag.

The unit runs on its own gated clock. The lags are processed one per cycle, so a block (48 beats of 8 lags) takes 384 cycles plus a few cycles per region, against 1,536 cycles per block at 240 kHz.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Content
   * - ``ff_cand_mgr``
     - top level, dispatch queue and output register, outcome queue, counts, done and idle
   * - ``ff_cand_lag``
     - beat intake, lag pipeline, CFAR test, local maxima, bin selection, bin maxima, block phase
   * - ``ff_cand_floor``
     - noise floors, region thresholds and floor update
   * - ``ff_cand_mask``
     - block peak buffers, bin and survivor maxima, dominance test, peak metric and phase
   * - ``ff_cand_list``
     - the three lists, peak updates, outcomes, scans and requests
   * - ``ff_cand_pkg``
     - entry, peak and request types, states and constants

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 26 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, reset
     - gated clock of the unit, internal active-low reset
   * - ``job_i``
     - in
     - ``ff_job_par_t``
     - ``retry_budget`` (RETRY) of the active job
   * - ``ctrl_i``
     - in
     - ``ff_csr_ctrl_t``
     - SEARCH_CFAR, SEARCH_DISPATCH, SEARCH_DOMINANCE and SEARCH_MERGE
   * - ``cells_wanted_i``
     - in
     - ``logic [7:0]``
     - CELLS_WANTED of the active job, 0 for no early end
   * - ``period_i``
     - in
     - ``ff_sidx_t``
     - burst period in SSB-rate samples, from 16,384 to 2^24 − 1
   * - ``start_i``
     - in
     - pulse
     - a new job: empty the lists, discard a block still waiting for its dominance test and zero every count
   * - ``clear_i``
     - in
     - pulse
     - a new raster point: empty the lists, discard a block still waiting for its dominance test and count the pending retries as retired
   * - ``run_i``
     - in
     - level
     - process search blocks; low between blocks flushes the last block
   * - ``pss_valid_i``, ``pss_ready_o``, ``pss_i``
     - in, out, in
     - handshake, ``pss_t``
     - lag powers from the PSS search (``ff_pss_out_t``)
   * - ``dispatch_valid_o``, ``dispatch_ready_i``, ``dispatch_o``
     - out, in, out
     - handshake, ``dispatch_t``
     - candidate request to the sequencer (``ff_dispatch_t``)
   * - ``outcome_valid_i``, ``outcome_i``
     - in
     - pulse, ``outcome_t``
     - what became of a dispatch (``ff_outcome_t``), taken in any cycle
   * - ``done_o``
     - out
     - flop
     - CELLS_WANTED is not zero and that many cells have been reported
   * - ``retired_count_o``
     - out
     - ``logic [15:0]``
     - RETIRED of the completion: entries retired plus retries pending
   * - ``settled_o``
     - out
     - flop
     - no outcome is queued or being applied, and the counts are final
   * - ``idle_o``
     - out
     - flop
     - no work in progress, no outcome queued, nothing to dispatch

The module takes the types ``pss_t``, ``dispatch_t`` and ``outcome_t`` as parameters. ``dispatch_valid_o`` and ``dispatch_o`` are held until the transfer, except that ``start_i`` and ``clear_i`` withdraw the offer. No handshake is accepted while ``rst_ni`` is low, and ``pss_ready_o`` and ``dispatch_valid_o`` are low then. Outcomes have no ready and must not arrive during reset.

The sequencer must keep to these rules, which the assertions check:

- every dispatch it takes is answered by exactly one outcome with the same tag, and at most 16 outcomes are outstanding;
- ``start_i`` and ``clear_i`` are given only when every dispatch taken has been answered and ``settled_o`` is high, and never in a cycle in which a dispatch is taken;
- it reads ``retired_count_o`` for the completion only once ``settled_o`` is high after the job's last outcome;
- it takes no dispatch while ``done_o`` is high;
- once lowered, ``run_i`` stays low until ``idle_o`` is high.

An outcome is applied three to five cycles after it arrives, later if the list engine is busy, and ``done_o`` and the counts follow one cycle after that. A dispatch taken between a reported outcome and the rise of ``done_o`` is an ordinary candidate.

Normal operation
----------------

The PSS search sends, for every block, the 16 beats of N_ID2 0, then of N_ID2 1 and 2. The unit takes the whole block if ``run_i`` is high when the first beat of the block (N_ID2 0, group 0) arrives, and otherwise takes the 48 beats and discards them. A block is *contiguous* when its ``index`` is the ``index`` of the previously processed block plus 128 modulo 2^32 and no flush came in between.

For each region (one block and one N_ID2) the unit computes the CFAR and clip thresholds from the floor, passes the 128 lags through the CFAR test and the local-maximum test, keeps the strongest peak of each bin of 32 lags, and updates the floor from the region's clipped mean. The largest raised level of each bin, over all three N_ID2, is kept as the bin maximum.

A block's peaks are judged one block later, when the bins that may contain a stronger lag up to one symbol after them are known. At the end of every processed block the unit takes the peaks of the previous block through the dominance test in bin order, applies the survivors to the lists (N_ID2 0 to 2, bins 0 to 3), and then scans the lists for armed entries and retries that have become due. The list updates and the scan are applied in this order, and an entry that qualifies queues a request. Requests leave in queue order, one dispatch at a time.

When a block is not contiguous, or ``run_i`` is low between blocks, the last processed block is *flushed*: its peaks are judged with every later bin taken as empty and applied to the lists, and the bin history, the local-maximum state and the open bins are cleared. The flush ends with a scan that requests every armed entry and no retry. The floors and the block phase are kept.

Arithmetic
----------

This section defines every bit that reaches the lists. A lag power P with exponent E stands for P × 4^E (see the PSS search section). Integers are unsigned unless stated, ``>>`` is a shift right that drops bits, and sat32(v) = min(v, 2^32 − 1).

Level
~~~~~

The level of a power is a base-2 logarithm in Q8 with a linear fraction:

  λ(P, E) = 256 × (2E + n) + ((P × 2^(31 − n)) >> 23) mod 256, with n = ⌊log2 P⌋, and λ(0, E) = 0.

It is 16 bits wide and never decreases with the value it stands for. Levels are used for the bin maxima, the dominance test and the peak metric. Where two values with different exponents must be compared exactly (the local-maximum test across a region boundary), the unit compares P_a × 4^(E_a) with P_b × 4^(E_b) without rounding.

Noise floor
~~~~~~~~~~~

Each N_ID2 has a floor (F, E_F) standing for F × 4^(E_F), with F 32 bits, E_F 6 bits and a valid flag. ``start_i`` and ``clear_i`` make every floor invalid.

At the start of a region with block exponent E and a valid floor, with CFAR the value of SEARCH_CFAR:

  T = sat32(F × CFAR × 2^(2(E_F − E) − 8)), rounded toward zero

  C = sat32(F × 2^(2(E_F − E) + 1)), rounded toward zero

T is the CFAR threshold and C the clip level, both in units of 4^E. A lag passes the CFAR test when P > T. With an invalid floor no lag passes and C = 2^32 − 1.

At the end of the region, S = Σ min(P_l, C) over its 128 lags and M = S >> 7. With an invalid floor, the floor becomes (M, E) and valid, unless M = 0. With a valid floor, X = max(E_F, E) and

  F' = A(F, X − E_F), M' = A(M, X − E), N = F' − (F' >> 4) + (M' >> 4)

where A is the rounded alignment of the PSS search section (A(v, 0) = v, A(v, d) = ((v >> (2d − 1)) + 1) >> 1). If F' = 0 the floor lies under the resolution of the region's exponent, as in the regions of a cell more than about 50 dB above the noise, and it is kept unchanged; N is then never 0. A new or updated floor is normalized: with z the number of leading zeros of the 32-bit value and j = min(X, z >> 1) (X = E for a new floor), F ← value × 4^j and E_F ← X − j.

The clip at twice the floor keeps a strong cell from lifting the floor by more than 1/16 of the floor per block. For exponentially distributed lag powers the floor settles near 0.80 of the mean. On the PSS search output for noise alone it settles near 0.95 of the mean with one antenna and 0.99 with two, as computed with the reference model, and the CFAR threshold applies to that value.

Peaks
~~~~~

The lags of one N_ID2 form a sequence across the regions of contiguous blocks. Lag l is a peak when it passes the CFAR test, its value is greater than that of the lag before it and not less than that of the lag after it. A neighbour that does not exist (the first lag after start, clear or a flush, or the last lag at a flush) satisfies its comparison. The comparisons across a region boundary are exact over the two exponents.

Bin j of a region holds lags 32j to 32j + 31. Of the peaks in a bin only the strongest is kept (largest P, the lowest lag on a tie). The bin maxima B are given under Dominance.

Dominance
~~~~~~~~~

The mask works on raised levels. Lag l of a block with lag power P, exponent E and the clip loss D_l of its window (``clip_loss`` of the PSS search's output beat) has the raised level

  λ'(l) = min(λ(P, E) + R(D_l), 65,535), R(D) = 2 × (3,584 − λ(16,384 − D, 0))

16,384 − D is the amplitude that the ingress clamp kept of the window, in units of 1/128 sample: a sample of clip depth c adds 128 >> c, so an unclipped window keeps 16,384, whose level is 3,584, and has R = 0. R is twice the level of the amplitude lost, so it is a power ratio, and it runs from 0 to 3,584 (42 dB) for a window whose every sample has depth 7. 85 in Q8 is one decibel in base-2 logarithm (0.332), so 255 is 3 dB. The bin maximum B of a block's bin j is the largest λ' over the 32 lags of the bin in all three regions of the block, whether they pass the CFAR test or not.

The bins of the processed blocks are numbered in order, four per block, and each bin has a survivor maximum S. For a kept peak in bin q, S_before(q) is the largest S of bins q − 17 to q − 1, and W is the largest of S_before(q) and the bin maxima B of bins q to q + 4. Bins before the first block after start, clear or a flush, and bins after a flushed block, count as 0 in both. With DOM the value of SEARCH_DOMINANCE, the peak with raised level λ' survives when

  λ' + 85 × DOM ≥ W

A surviving peak adds its raised level to S of its bin only when it lies no more than 3 dB under the survivor maxima before it:

  λ' + 255 ≥ S_before(q)

S of a bin is the largest raised level of these peaks over the three N_ID2, and 0 where there is none. The peaks of a block are judged in bin order, so S of its earlier bins is known when its later bins are judged. The peaks of one bin do not depend on each other, because their own bin takes B and S_before(q) ends before it.

Every lag masks its own bin and the 4 bins before it through B, and a peak that adds to S also masks the 17 bins after it. That is 137 lags (one symbol) before to 548 lags (four symbols, the SSB) after it, rounded out to whole bins. A strong cell's own SSS and PBCH symbols correlate 7 to 10 dB under its PSS peak. Where they lie within SEARCH_DOMINANCE of it they survive and are listed and dispatched, but they lie more than 3 dB under the PSS in S_before(q), so they add nothing to S and the shadow of the cell ends with its SSB. A second cell within 3 dB of an earlier survivor adds to S and masks the 17 bins after itself.

The ingress scales a block with the exponent of the block before it, so a strong PSS that starts early in a block after noise saturates, the more deeply the higher the cell lies above the noise. Its peak falls, while the cell's later symbols, scaled with the exponent that the PSS set, keep their level and would come within 3 dB of it or above it. Where one cell dominates a window, every sample adds to its correlation peak in proportion to the amplitude that the clamp kept of it, so the peak falls as the kept amplitude 16,384 − D against 16,384, in power by R(D). The clip depth gives the kept share of each sample within a factor of two, and the raise restores the level of each lag by its own window, so the PSS is judged and casts its shadow near its unclipped level at every level of the cell above the noise, a second cell whose PSS saturates in the same block is raised alike, and a later symbol outside the saturated block is not raised. The peak metric below uses the level without the raise.

Metric, timing and phase
~~~~~~~~~~~~~~~~~~~~~~~~

A surviving peak at lag l of the block with search index I, hypothesis h and level λ_p, with λ_F the level of the floor that its region was tested against, carries:

- metric r: with μ = λ_p − λ_F + 2,048 (signed), k = μ >> 8 and f = μ mod 256, r = 0 for μ < 0 and otherwise r = ⌊(256 + f) × 2^(k − 8)⌋. This is the power over the floor in Q8.8, held in the metric format below;
- occurrence n0 = 2 × (I + l) − 27 modulo 2^32, the SSB-rate index of the PSS useful-part start;
- phase x = (φ + 2l − 27) modulo the period, where φ is the phase of the block;
- coarse CFO (h − 2) × 2,048 in units of 2^−12 subcarrier.

The first block processed after ``start_i`` or ``clear_i`` has phase 0. Every later processed block with index I' has phase (φ + 2 × ((I' − I) mod 2^32)) modulo the period, where I and φ belong to the previously processed block. The unit keeps this with a wrapping counter that adds at most 64 blocks (16,384 samples) per cycle and subtracts the period once when it is reached. A jump of k blocks therefore costs k / 64 cycles before the block is processed, and the period must be at least 16,384.

Metric format
~~~~~~~~~~~~~

Peak metrics and entry metrics are unsigned values v in units of 2^−8, the linear power ratio over the floor in Q8.8. Each is held as a 24-bit code {e, m} with an 8-bit exponent e and a 16-bit mantissa m, standing for m × 2^e. A value below 65,536 is held exactly, with e = 0 and m = v. A larger value keeps its 16 leading bits: e is the least exponent with ⌊v / 2^e⌋ < 65,536 and m = ⌊v / 2^e⌋, so that 32,768 ≤ m < 65,536. The codes are thus in the order of their values, and every comparison of metrics (the list order, the replacement of an entry, the dispatch threshold and the strongest peak of an occurrence) compares the 24-bit codes as unsigned integers. SEARCH_DISPATCH is compared as the code {0, SEARCH_DISPATCH}.

A peak metric r has the code {0, r} for k < 15 and {k − 15, (256 + f) × 128} for k ≥ 15. A level without the raise is at most 40,447, so k is at most 165 and the exponent of a peak metric at most 150.

The sum a ⊕ b of two metrics is their exact sum truncated to the format. With {e_L, m_L} the larger code and {e_S, m_S} the other, s = m_L + (m_S >> (e_L − e_S)), a 17-bit value. The sum is {e_L + 1, s >> 1} if s ≥ 65,536 and {e_L, s} otherwise. The truncation of the aligned addend and that of the carry give together the truncation of the exact sum. A sum whose exponent would pass 255 is held at the largest code {255, 65,535}; an entry's exponent exceeds 150 only by the base-2 logarithm of the number of peaks it has merged, so no job reaches that code. Below 65,536 the format is the plain Q8.8 integer, and a sum that stays below it is exact.

Lists
-----

Each list holds 16 entries in order of decreasing metric, the empty entries last. Entry fields:

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Width
     - Content
   * - ``state``
     - 3
     - empty, waiting, armed, busy, retry, confirmed or retired
   * - ``id``
     - 4
     - the entry's tag within its list; the tag is 16 × N_ID2 + ``id``
   * - ``metric``
     - 24
     - accumulated metric in the metric format
   * - ``phase``
     - 24
     - phase of the peak that created the entry
   * - ``peak``
     - 24
     - metric of the strongest peak of the current occurrence while waiting or armed, 0 after an outcome that returns the entry to waiting
   * - ``timing``
     - 32
     - occurrence of that peak, which the request takes (advanced by the period for a retry)
   * - ``hyp``
     - 3
     - hypothesis of that peak, which the request takes
   * - ``retries``
     - 4
     - retries taken from the budget
   * - ``exclude``, ``exclude_nid1``
     - 1, 9
     - the request is the retry with the first N_ID1 excluded

After ``start_i`` or ``clear_i`` the ids of list n are 0 to 15 in order and every entry is empty. An entry keeps its id when it moves, so the tags of a list are always a permutation of its 16 tags.

A state is *replaceable* when it is empty, waiting, retry, confirmed or retired. A retry entry has no outcome outstanding, so a stronger peak can take its place like that of any other entry without a candidate in flight. Armed means that the entry's metric has passed the dispatch threshold and the entry waits until every peak that can merge into it within the same occurrence has been applied. Busy means that a request is queued, offered or has been taken and not answered. Retry means waiting for the occurrence one burst period after the last request.

Peak update
~~~~~~~~~~~

A surviving peak of N_ID2 n with phase x, metric r, occurrence n0 and hypothesis h updates list n:

1. An entry that is not empty *matches* when its phase p gives d = \|x − p\| ≤ MERGE or period − d ≤ MERGE, with MERGE the value of SEARCH_MERGE. If entries match, the first of them in list order takes the peak: metric ← metric ⊕ r. If that entry is waiting or armed, and r > peak or (n0 − timing) mod 2^32 > 2 × MERGE, the peak becomes its strongest peak: timing n0, hyp h and peak r.
2. Otherwise let w be the last replaceable entry in list order. If w exists and is empty, or r > metric of w, the peak replaces it: state waiting, metric r, phase x, timing n0, hyp h, peak r, retries 0, exclude 0, id kept. If w was in state retry, its retry is abandoned and counted as retired, as at ``clear_i``. Otherwise the peak is dropped.
3. The updated entry moves ahead of every entry before it that is empty or has a lower metric. Entries with an equal metric stay ahead.
4. If the updated entry is waiting, its metric is greater than SEARCH_DISPATCH and ``done_o`` is low, it becomes armed. It keeps its timing, hyp and peak.

The peaks of one list arrive in the order of their occurrences, and a peak that merges into an entry lies within MERGE of its phase, so the peaks of one occurrence lie within 2 × MERGE samples of each other, and a later peak more than 2 × MERGE after the held one belongs to a later occurrence. The strongest peak of a waiting or armed entry is therefore the peak with the largest metric, the earliest on a tie, among its peaks of the current occurrence, whichever of them lifted the metric over the threshold. A peak of a cell's PSS at a wrong frequency hypothesis a few samples before or after the cell's own stronger peak, which the dominance margin lets through, gives the request neither its timing nor its hypothesis.

Scan
~~~~

After the list updates of a block end, with I the search index of the block just completed, Q = 2 × (I + 128) modulo 2^32. Lists 0 to 2 are scanned in list order. Every entry in state armed whose timing t satisfies Q − 2 × MERGE − 284 − t ≥ 0, and every entry in state retry whose timing t satisfies Q + 512 − t ≥ 0 (each as a signed 32-bit difference), becomes busy and queues a request with its metric, with retry 0 for an armed entry and retry 1 for a retry. A flush ends with a scan of its own after its list updates, in which every armed entry becomes busy and queues its request with retry 0, and no retry is requested. The scans are skipped while ``done_o`` is high.

A peak that can still merge into an armed entry within the same occurrence lies within MERGE of the entry's phase, and so no more than 2 × MERGE samples after the armed peak. The peaks that wait for their dominance test at the scan, those of block I, have occurrences of 2I − 27 = Q − 283 or later. An armed entry is therefore requested at the first block end at which every such peak has been applied, or at the flush that ends the sequence of blocks. With the reset MERGE of 15, an armed peak in lags 0 to 112 of its block is requested at the block end that applied it, and one in a later lag at the next block end. A retry is requested in the block that ends within 512 SSB-rate samples (two blocks) before its occurrence, or at the first block end after it.

Dispatch
~~~~~~~~

The requests wait in a queue of 48. While no dispatch is offered and ``done_o`` is low, the head of the queue is offered with these fields:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``tag``, ``nid2``
     - the entry's tag and its list
   * - ``coarse_timing``
     - the entry's timing
   * - ``coarse_cfo``
     - (hyp − 2) × 2,048
   * - ``metric``
     - the metric queued with the request, as its 24-bit code
   * - ``retry``
     - as queued
   * - ``exclude_valid``, ``exclude_nid1``
     - the entry's ``exclude`` and ``exclude_nid1``

Outcomes
~~~~~~~~

An outcome finds its entry by tag, which must be busy. With ``retries`` counted against RETRY (``job_i.retry_budget``):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - New state of the entry
   * - any, on a request with ``exclude`` set
     - confirmed, ``exclude`` cleared; a reported outcome counts a cell
   * - ``created`` = 0 (the ring found the window stale)
     - waiting, peak 0
   * - reported
     - confirmed, and a cell is counted; with ``second_valid`` and ``second_dominant`` set, retry instead, with timing + period, ``exclude`` set and ``exclude_nid1`` = ``nid1``
   * - frequency failure
     - waiting, peak 0
   * - identity or DMRS failure, ``retries`` < RETRY
     - retry, with timing + period and ``retries`` + 1
   * - identity or DMRS failure, ``retries`` = RETRY
     - retired, counted
   * - duplicate, dropped or aborted
     - waiting, peak 0

A waiting entry is dispatched again by its next peak above the threshold. Its peak is 0, so the first peak that merges into it takes the timing and hypothesis, even of the same occurrence, and the request then carries the strongest peak since the outcome (a peak metric of 0, which only SEARCH_CFAR 0 lets through, takes them only in a later occurrence). A confirmed or retired entry absorbs later peaks at its phase without a request, which keeps a reported cell from being reported again from the same timing. Armed, busy and retry entries also absorb peaks. Armed and busy entries are never replaced, and a retry entry is replaced only by a stronger peak of another phase that finds no other replaceable entry after it in its list. The retry with an excluded N_ID1 is taken once per entry.

Counts, done and idle
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Count
     - Width
     - Rule
   * - cells
     - 8
     - reported outcomes since ``start_i``, saturating
   * - retired
     - 16
     - entries retired since ``start_i``, plus the retry entries replaced by a peak and the pending retries at each ``clear_i``, saturating
   * - pending
     - 6
     - entries in state retry plus retry requests queued or offered and not yet taken

``retired_count_o`` = min(65,535, retired + pending), registered, so it is final one cycle after the last outcome of a job. ``done_o`` is high while CELLS_WANTED is not zero and cells ≥ CELLS_WANTED. While it is high no request is queued, no scan is made, armed entries stay armed and no new dispatch is offered. A dispatch already offered stays offered, and ``clear_i`` or ``start_i`` withdraw it.

``idle_o`` is high when no beat is held or in the lag pipeline, no region, block-end or flush work is left (a flush is due while ``run_i`` is low and a block waits), the list engine and the outcome queue are empty, and, unless ``done_o`` is high, no request is queued or offered. Entries in states armed, busy and retry do not keep the unit awake, because their outcomes, the blocks that make them due and the flush wake it.

Microarchitecture
-----------------

Lag pipeline
~~~~~~~~~~~~

``ff_cand_lag`` holds one beat and feeds its 8 lags into a pipeline one per cycle. At the first beat of a region it waits two cycles for ``ff_cand_floor`` to compute T and C (one 32 × 16 multiply, registered, then the shift and clamp). The pipeline has four stages:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - lane select, CFAR test, clip, and the kept amplitude 16,384 − D of the lag's window
   * - 2
     - key (leading-one detect and shift of the power, exponent 2E plus the bit length), region sum, and the raise R from the leading one and the next 8 bits of the kept amplitude
   * - 3
     - raised level λ' from the level read from the key and the raise
   * - 4
     - local-maximum test against the predecessor, strongest peak of the bin and bin maximum

The decision for a lag is taken when its successor arrives, so the last lag of a region waits in a per-N_ID2 tail register until the next region of that N_ID2, and the bin it closes (bin 3) is written into the previous block's peak buffer then. The tail comparison is exact, on the 40-bit keys. The tail register and the bin's running peak hold the key and the raised level of their lag, so a peak reaches the mask with its level (read from the key) and its raised level, whichever block its successor belongs to. The bin maxima take the raised level of every lag.

The floor update takes four cycles after a region ends and is finished long before the next region of the same N_ID2 starts 32 beats later.

At the first beat of a block the unit checks contiguity and, if the block is not contiguous and a block waits, asks ``ff_cand_mask`` for a flush and waits for it. It then advances the block phase, 64 blocks per cycle at most.

Dominance and peak buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ff_cand_mask`` holds two block buffers of 12 bin peaks (valid, lag, hypothesis, level, raised level), the floor level of each region, the block index and phase, the bin maxima B of the block under test and the next block (eight bins), and the survivor maxima S of the 17 bins before the block under test. At the end of a block the four new bin maxima are shifted in. The window of each bin of the block under test is formed from B and the stored S in two cycles: the 14 stored S common to the four windows in four groups together with each bin's own edge values, then the largest of the groups and the edge. The same groups and the stored S of the edge give the stored part of S_before(q) in the second cycle. Both still lack S of the block's own earlier bins.

The bins are then judged one after another, two cycles each. In the first cycle the raised levels of the three peaks of the bin, plus the dominance margin, are compared with the bin's window and with the survivor maxima of the block's earlier bins, which are held in three registers that read 0 until their bin is judged, and the result is kept as one survivor flag per peak. In the same cycle each raised level plus 255 is compared with the stored part of S_before(q) and with the same three registers. A survivor that passes this comparison offers its raised level, and one that fails offers level 0. The metric is formed from the level without the raise. In the second cycle the largest offered level of the bin is written into its register. After the last bin the four survivor maxima of the block are shifted into the stored S, or B and S are cleared after a flush. The survivors then leave in the order of N_ID2 and bin, two cycles each, with their metric, occurrence and phase, into an operation queue of 13 entries, followed by a scan token. The token carries Q, and a flag when it ends a flush. μ is registered in the first of the two cycles, and the metric code is formed in the second: (256 + f) shifted left by k and right by 8 for k < 15, and otherwise the exponent k − 15 with (256 + f) in the top nine bits of the mantissa. With no survivor the evaluation takes 11 cycles from the block end. The lag pipeline waits at every block end until the mask has evaluated the previous block and the list engine has taken its operations, because the next block reuses that buffer.

List engine
~~~~~~~~~~~

``ff_cand_list`` holds the three lists in flops and applies one operation at a time: an outcome from the outcome queue (first), a peak or a scan token from the operation queue. A peak update takes five cycles:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 1
     - the 16 phase comparisons of the list and the replaceable flags
   * - 2
     - the first matching or the last replaceable entry, registered with its fields
   * - 3
     - the new metric: the sum with the entry's metric (exponent comparison, alignment shift of up to 16 bits, 17-bit add and renormalization of the carry), or the replacement test, and for a waiting or armed entry the comparison of r with its peak and of the 32-bit difference n0 − timing with 2 × MERGE
   * - 4
     - the 16 metric code comparisons that give the new position, and the dispatch threshold that arms a waiting entry with the peak it holds
   * - 5
     - the write of the entry and the shift of the entries in between

The sum has its own cycle after the register of the chosen entry, so that it does not follow the priority choice and the 16-way entry multiplexer in the same cycle. The occurrence difference is formed in the same cycle from the registered entry, in parallel with the sum. When the replaced entry was in state retry, the engine flags this in the write cycle, and ``ff_cand_mgr`` moves one count from pending to retired in the next cycle. An outcome takes two cycles (the tag comparison, then the state change). The engine takes its next operation or outcome in the last cycle of a peak update or an outcome.

The scan takes one cycle per entry, in list order. When the engine takes a scan token it registers Q + 512 and Q − 2 × MERGE − 284, so that each entry needs only the two 32-bit differences with its timing. An entry that is due becomes busy, and its request is written into the request queue in the same cycle. The token that ends a flush requests every armed entry and no retry. Requests are queued by the scan alone. With at most 12 peaks per block the engine spends at most 60 cycles on peak updates and 48 cycles on the scan per block.

The dispatch output register in ``ff_cand_mgr`` is loaded from the request queue. It looks the entry up by tag in its list, which is safe while the engine runs because a busy entry's timing, hypothesis and exclusion never change. The timing and hypothesis of a waiting or armed entry do change, but such an entry has no request.

Budget
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Item
     - Cycles per block
   * - lag pipeline, 384 lags
     - 384
   * - region starts and ends, 3 regions
     - about 20
   * - window maxima and dominance test of 12 peaks
     - 11
   * - operations of the surviving peaks, two cycles each
     - at most 24
   * - list engine taking 12 peaks, before the next block starts
     - at most 60
   * - scan, overlapped with the next block
     - 48

With beats back to back and noise only, a block takes 430 cycles in the unit test (``make test-cand``, case budget), and the worst case with 12 surviving peaks is below 500, against 1,536 cycles per block at 240 kHz.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Array
     - Shape
     - Realization
   * - lists
     - 48 entries of 128 bits
     - flops with parallel compare
   * - block buffers
     - 2 × 12 × 43 bits
     - flops
   * - bin maxima
     - 8 × 16 bits
     - flops
   * - survivor maxima
     - (17 + 3) × 16 bits
     - flops
   * - request queue
     - 48 × 31 bits
     - ``ff_fifo``
   * - outcome queue
     - 16 × 30 bits
     - ``ff_fifo``
   * - operation queue
     - 13 × 87 bits
     - ``ff_fifo``

Assertions
----------

The RTL asserts that:

- every outcome finds a busy entry and arrives while a dispatch is outstanding
- the outcome, operation and request queues never overflow
- ``pss_i`` arrives in the order of N_ID2 and group and with a block-aligned index
- the tags of each list stay a permutation
- every list stays sorted by metric code with its empty entries last
- every metric code in the lists is normalized, and no entry that is not empty holds a peak above its metric
- only a replaceable entry is replaced
- followed by its tag, an armed entry leaves that state only to become busy, and a retry entry only to become busy or, when it is replaced, waiting or armed at a new phase with no retries and no exclusion
- no armed or busy entry changes its phase, and a busy entry keeps its timing, hypothesis and exclusion until its outcome, as does a retry entry, with its phase, until it is requested or replaced
- a retry is abandoned only while one is pending, and never in the cycle in which an entry is retired
- no request is queued and no dispatch is taken while ``done_o`` is high
- ``start_i`` and ``clear_i`` come only with no outcome outstanding
- the offered dispatch is held until taken
- every survivor flag belongs to a valid peak and is cleared when its operation leaves
- the survivor maximum of a bin is 0 until its peaks are judged
- a bin's survivor maximum takes the raised level of a surviving peak when that level is not below S_before(q), and never when it lies more than 3 dB under it
- no ``clip_loss`` of a beat exceeds 16,256 and no raise 3,584
- every raised level, in the lag pipeline and in the peaks written into the block buffers, lies 0 to 3,584 over its level

Limitations
-----------

- Requests leave in the order in which they were queued. A scan queues its requests in the order of the lists and of the entries within each list, which is the order of their metrics and not of their windows. A request whose window starts up to two blocks earlier than that of a request ahead of it can therefore find its window stale where slots are scarce. When every slot is busy for long, the oldest requests are offered first and may find their windows stale, while the same entries' later occurrences wait behind them. They are then dispatched on a later burst, which the level-sensitive rule guarantees.

- Of several peaks of one N_ID2 within one bin of 32 lags (64 SSB-rate samples) only the strongest is kept. Two cells of one N_ID2 closer than that form one entry, and the weaker one is found only by the retry with the first N_ID1 excluded, whose timing the SSS detector takes from that cell's own SSS.
- A weak cell within one symbol before or four symbols after the PSS of a surviving cell more than SEARCH_DOMINANCE stronger is never listed.
- A peak on a strong cell's own SSS or PBCH symbols that lies within SEARCH_DOMINANCE of its PSS peak survives and is dispatched as a candidate that fails.
- A surviving cell more than 3 dB under an earlier survivor within 17 bins masks no bin after its own. Its sidelobes and its own symbols past the earlier survivor's shadow, and weak cells there, are judged against that shadow and B alone.
- A retry entry is replaced by a stronger peak of another phase when its list holds no weaker replaceable entry, so a cell whose candidate failed then loses its retry and the metric it has accumulated. It is listed again by its next peak if its list has room.
- A duplicate outcome returns the entry to waiting, so an entry that keeps matching another entry's cell is dispatched once per burst period and ends as a duplicate each time.
- The search-rate index wraps at 2^32, and the SSB-rate timings wrap at 2^32 when the search-rate index crosses a multiple of 2^31. Contiguity, the phase step and every timing are taken modulo 2^32, so lists merge and retries fall due across both wraps. This holds while consecutive processed blocks are less than 2^32 search-rate samples apart and a retry's timing lies less than 2^31 samples from the scan's Q, which the period and the retry lead keep far inside. A jump of the search index by k blocks stalls the input for k / 64 cycles.

Verification
------------

``dv/unit/cand`` holds the vector script and the testbench. ``cand_vectors.py`` builds lag powers directly as ``ff_pss_out_t`` beats (exponential noise, cell peaks with their neighbouring lags, sidelobes, leakage into the other N_ID2 and the data symbols of the SSB), runs the candidate manager of the reference model (``ffmodel.cand``), checks the purpose of each directed case on the model, and writes every expected dispatch. The testbench plays the sequencer: it takes a dispatch while fewer than the case's slots are outstanding and ``done_o`` is low, sends the outcomes of the script, and compares every dispatch field by field and the counts at every check point. After an outcome it takes no dispatch until the unit has settled, which is where the model applies its takes. It also checks that ``idle_o`` is low in the cycle after any cycle with lag, mask or list work or an arriving outcome. Beats are sent back to back or with random gaps. Every beat carries the ``clip_loss`` of its 8 lags, the same in all three regions of a block. The script gives every search-rate sample a clip depth and sums the loss over the window of each lag with ``ffmodel.pss.lag_clip_loss``, the window reaching 127 samples past the lag into the next block. The losses are 0 outside the clipped cases.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content and extra checks
   * - two_cells
     - two N_ID2 1 cells 3 dB apart 3 lags apart (one entry) and two N_ID2 2 cells 20 lags apart (two entries); the first is reported with a dominant second N_ID1 and retried once with that N_ID1 excluded, then absorbs later peaks. The second N_ID2 2 cell lies in lag 114 of the first burst's last block but one, so it is armed at the last block end and requested at the flush of ``run_i`` low that follows
   * - dominance
     - a cell 45 dB above the floor, weak cells 30 dB below it two symbols after and half a symbol before it (masked) and eight symbols after it (dispatched)
   * - sidelobes
     - a strong cell with sidelobes at −12 dB, leakage at −12 dB into both other lists and data symbols at −20 dB: one dispatch, with the coarse CFO of its hypothesis, and none in the next burst
   * - slots
     - six cells and two slots; a candidate holds its slot for ten blocks and a window older than eight blocks is answered stale, so entries go stale and are dispatched again until all six are reported
   * - r4
     - 16 entries dispatched, 15 reported and the weakest kept in flight; a stronger cell in the next burst takes a replaceable entry, the entry in flight keeps its tag, and its late outcome confirms it. The confirmed entry that the stronger cell takes is not counted as retired
   * - stale
     - a dispatch answered stale, dispatched again on the next peak and then confirmed
   * - ssb_index_wrap, search_index_wrap
     - cells on both sides of the wrap of the SSB-rate index and of the search-rate index, and a retry whose occurrence lies across the wrap
   * - clear_waiting
     - a clear while the block holding a peak still waits for its dominance test, which discards the block
   * - retry_after_jump
     - a retry that falls due in the first block after a jump, with a new peak in the same block
   * - retries
     - identity and DMRS failures up to a budget of 2 and retirement, a frequency failure of a retry, and a retry pending at the job end; RETIRED is 2 before and after a clear and 0 after a start
   * - early
     - CELLS_WANTED 2 with one slot: ``done_o`` after two cells, no dispatch in the next burst
   * - budget
     - 24 contiguous blocks with beats back to back, at most 460 cycles per block
   * - reset
     - reset in the middle of a block, no handshake during reset, a start in the first cycle after it, and a fresh burst that matches
   * - random0 to random5
     - random thresholds, period, budget, slots, CELLS_WANTED, cells and outcomes over five bursts with random run gaps and a clear in the middle
   * - power_up
     - a reset in the middle of a block with no start after it, ``idle_o`` high for the 8 cycles after it, and a burst whose first peak is judged against an empty bin history
   * - ssb_span
     - SEARCH_DOMINANCE 8: a cell 45 dB above the floor at the start of a block with sidelobes at −12 dB, its SSS and PBCH symbols at −9 to −10 dB in all three N_ID2, and a cell 30 dB weaker of another N_ID2 1,500 SSB-rate samples after it. The two cells are dispatched, and neither the sidelobes (masked by the survivor maximum of an earlier bin of the same block) nor the own symbols are dispatched
   * - own_survivors
     - as ssb_span without the sidelobe check, with the own symbols at −7 to −8 dB, so that some of them survive and are dispatched (answered with an identity failure). The cell 30 dB weaker 1,500 SSB-rate samples after the strong PSS is dispatched
   * - second_strong
     - SEARCH_DOMINANCE 8: a cell 45 dB above the floor and a second cell of another N_ID2 2 dB under it 600 SSB-rate samples later, each with its own symbols at −7 to −8 dB, and two cells 30 dB under the first, 960 and 1,500 SSB-rate samples after the second. The cell at 960 samples lies past the first cell's 17 bins and is masked by the second, and the cell at 1,500 samples is dispatched
   * - clipped_0, clipped_window
     - SEARCH_DOMINANCE 8: a cell 45 dB above the floor at lag 24 of its block, its own symbols 2.5, 4.5 and 6 dB under it one, two and three symbols later, and a cell 30 dB weaker 20 bins after it, past the strong cell's 17 bins and within those of the first own symbol. In clipped_0 nothing is clipped, the own symbols are dispatched and the first adds to S and masks the weak cell. In clipped_window samples 24 to 127 of the block are clipped at depth 1, so the strong peak's window loses 6,656 (raise 416), the lags after it less, and the own symbols in later blocks nothing. Only the first own symbol survives, it adds nothing to S, and the weak cell is dispatched
   * - clipped_deep
     - SEARCH_DOMINANCE 6: as clipped_window with samples 24 to 127 clipped at depths 5, 6 and 7 in turn, so the strong window loses 13,068 (raise 1,220). The strong peak is set 1,220 levels (14.4 dB) under a cell 45 dB above the floor, and that cell's own symbols lie 7 to 8 dB under its unclipped level in all three N_ID2, above the clipped peak. A raise of 4 levels per clipped sample, at most 510, would let every own symbol survive and the first add to S. The raise masks them all, and only the strong cell and the weak cell 20 bins after it are dispatched
   * - clipped_pair
     - SEARCH_DOMINANCE 4: the clipping of clipped_window under a cell 22 dB above the floor with sidelobes at −12 dB, a second cell of equal power and another N_ID2 16 lags later whose window loses 5,632 (raise 352), the strong cell's own symbols 2.5 to 3.5 dB under it, and cells 14 dB above the floor 18 and 21 bins after it. The second cell survives and adds to S only through its own raise, so the weak cell at 18 bins, past the strong cell's 17 bins, is masked by the second cell. The two strong cells and the weak cell at 21 bins are dispatched
   * - clipped_bin
     - SEARCH_DOMINANCE 8: a cell 45 dB above the floor at lag 32 of its block with samples 32 to 127 clipped at depth 1, and a weaker cell of another N_ID2 in bin 0 of the block before. The strong peak lies one bin past the weak cell's window, and the lag before it, which rises to the peak and is no peak itself, lies in the window and loses 6,144 (raise 384). Its level is set to lie half its raise (192) under the weak cell's dominance margin, so the weak cell is masked by that lag's raised level in B alone
   * - clipped_16255, clipped_16256
     - a cell at lag 0 of its block whose window is clipped at depth 7 in every sample, except one sample at depth 6 in clipped_16255, so the window loses 16,255 or 16,256 (raise 3,580 or 3,584). Two peaks of other N_ID2 one and two symbols later, not raised, are placed exactly at and one level under the cell's raised level less the dominance margin. The first is dispatched with the cell, and the second is masked. In clipped_16255 the cell lies 45 dB above the floor and SEARCH_DOMINANCE is 42. In clipped_16256 the cell has the largest level of a beat (exponent 63, power 2^32 − 1, level 40,447, raised 44,031) and SEARCH_DOMINANCE is 255, so the raised level plus the margin is 65,706, and the placed peaks lie in regions of exponent 28
   * - floor_far
     - a cell 2^36 times the noise power at lag 24 of its block, with its own symbols at −7 to −8 dB in all three N_ID2, and a cell 30 dB above the floor of the same N_ID2 1,500 SSB-rate samples after it. The regions of the strong cell and its own symbols lie 13 or 14 exponents above the floor, so the floor aligns to 0 there and is kept unchanged. Both cells are dispatched. A model whose floor becomes invalid in that case takes its next floor from the region of the first own symbol and loses the weak cell, which the script checks
   * - random_clipped0 to random_clipped2
     - as random0 to random5, with a run of clipped samples in about 30% of the blocks, from a random first sample or the first to a random last sample or the last. Every sample of a run has a random depth from 1 to the largest depth of the run, which is drawn from 1 to 7
   * - ceiling
     - SEARCH_CFAR 0x1400, SEARCH_DOMINANCE 60, 16 slots and a budget of 1. List 0 receives a cell placed exactly 24.2 dB over the floor (level difference 2,058) and 15 cells from 30 to 60 dB over it, two per block with the later one stronger, and list 1 a cell 40 dB and one 50 dB over the floor 20 SSB-rate samples apart. In every block the later, stronger cell is dispatched first, and every metric lies above 65,535. The 24.2 dB cell ends with a frequency failure and is the last entry of list 0, whose other entries are in flight or wait for their retry. In the next burst a peak placed 36 dB over the floor (level difference 3,060) at a new phase replaces it and is dispatched with its tag, and a stronger peak at another phase is dropped while that entry is armed and the retries have been requested. A peak of list 1 10 samples from both of its entries merges into the stronger, confirmed one and is not dispatched
   * - strongest_bins, strongest_blocks, strongest_first, strongest_tie
     - a cell about 45 dB above the floor with a peak at hypothesis 4, 8.5 dB under its own peak at hypothesis 2 and 8 SSB-rate samples from it, both surviving the dominance test. In strongest_bins the weaker peak comes first in adjacent bins of one block, and in strongest_blocks it lies in lag 126 of one block and the own peak in lag 2 of the next. The weaker peak creates the entry with its timing, hypothesis and metric and arms it on its own, and the one dispatch carries the timing and hypothesis of the own peak and the sum of both metrics. In strongest_first the own peak comes first and is kept. In strongest_tie the two peaks have the same power, and the earlier one, at hypothesis 4, is kept
   * - armed_late, armed_merge200
     - SEARCH_DISPATCH 0x4000, with SEARCH_MERGE 15 or 200. Peaks of lists 1 and 2 lie in lags 112 and 113 of one block (55 and 56 with SEARCH_MERGE 200), and a peak of list 0 in lag 10 of the next. The first is requested at the first block end after its block (the second with SEARCH_MERGE 200), and the second one block end later, behind the peak of list 0. An entry of list 0 created under the threshold in one burst holds that burst's peak until it is armed in the next by a peak 14 samples before its phase (200 with SEARCH_MERGE 200), and its armed peak is replaced by a stronger one as far after its phase, which is applied at the block end at which the armed peak falls due. The request carries the later peak's timing and hypothesis and is made when that timing meets the scan
   * - armed_flush
     - a peak in lag 120 of the last block but one before ``run_i`` falls, before a jump of the search index and before a clear. Each entry is armed at the last block end. The flushes of ``run_i`` low and of the jump request it, and the clear drops it, after which the cell is dispatched in the next burst. RETIRED is 1 while the first entry is armed, from a pending retry of another cell
   * - armed_done
     - CELLS_WANTED 1: one cell reported, one answered with an identity failure and one armed at the block end before ``done_o`` rises. The armed entry is not requested at the later block ends, at the flush or in the next burst, where it takes the timing of its cell's next peak. RETIRED is 1 from the pending retry, and a new peak in the next burst leaves its entry waiting
   * - accumulate
     - one cell over eight bursts 14 to 60 dB above the floor, each burst with the cell's own peak and a peak at hypothesis 3 8 dB under it 8 SSB-rate samples earlier. The entry ends every burst but the last as waiting (frequency failure, duplicate, dropped or stale), so it is dispatched on every burst with its accumulated metric, whose exponent grows from 1 to 13. The script checks every sum against the exact sum truncated to the metric format, at least four sums that lose bits, an own peak that replaces the armed peak while the entry's metric lies above it, and an entry that starts every burst after the first with its peak cleared, so that the burst's first peak gives it its timing
   * - align
     - three entries created in one burst, answered with a frequency failure, and merged with one peak each in the next burst. A peak 20 dB above the floor merges into an entry 37 exponents above it and leaves the entry's metric unchanged, and a peak 21 exponents above an entry of 20 dB gives its own metric. A peak placed at exponent 15 and mantissa 32,768 (level difference 5,632) merges into an entry placed at mantissa 52,992 (level difference 1,950) and gives the code {15, 32,769}
   * - strongest_before_arming
     - SEARCH_DISPATCH 0x4000: a cell's own peak at hypothesis 2 placed 1,400 levels over the floor, and 8 SSB-rate samples after it, in the next bin of the same block, a peak at hypothesis 4 placed 1,200 levels over the floor. The own peak leaves its entry waiting under the threshold and holding that peak. The weaker peak lifts the metric over the threshold and arms the entry, which keeps the own peak, and the one dispatch carries the own peak's timing and hypothesis and the sum of both metrics
   * - later_occurrence
     - SEARCH_DISPATCH 0x4000 and SEARCH_MERGE 16. A peak placed 1,400 levels over the floor leaves its entry waiting in one burst. In the next burst a peak at hypothesis 4 placed 1,200 levels over the floor, 16 samples before the entry's phase, replaces the held peak although it is weaker, because it belongs to a later occurrence, and arms the entry. A peak placed 1,100 levels over the floor 16 samples after the phase lies exactly 2 × SEARCH_MERGE after it, belongs to the same occurrence and leaves the held peak. The request carries the timing and hypothesis of the later occurrence's first peak. The SSB-rate timing wraps at 2^32 between the two bursts
   * - retry_replaced
     - SEARCH_CFAR 0x1400, SEARCH_DOMINANCE 60, 8 slots and a budget of 1. List 2 receives 16 cells placed 23 to 26 dB over the floor, two per block in shuffled order of level. When all 16 are requested, 8 dispatches are taken and 8 requests queued, and the first three dispatches end with an identity failure. The list then holds 13 busy entries (8 in flight and 5 queued) and 3 retry entries, with entries in flight both stronger and weaker than the retries. Three blocks after the last of them a peak placed 37 dB over the floor at a new phase replaces the weakest retry entry, keeps the other two, and is dispatched with that entry's tag after the queued requests. RETIRED is 3 before and after the replacement, which moves one count from pending to retired
   * - peak_reset
     - cells of lists 0 and 1 about 30 dB over the floor in lags 126 and 125 of the last block before ``run_i`` falls. The flush requests both, and they are answered stale (list 0) and dropped (list 1), which leaves both entries waiting with peak 0. The blocks after the flush continue the occurrence with a peak about 25 dB over the floor 8 SSB-rate samples after each cell, at another hypothesis. Each of these weaker peaks gives its entry the timing and hypothesis of the next request

``make test-cand`` runs all cases in Verilator with random initial state and assertions on (about 1.85 million cycles, 73 s of simulation on a machine shared with other runs). ``make test-cand-icarus`` runs two_cells, r4, retries, search_index_wrap, reset, clipped_pair, clipped_deep, ceiling, strongest_bins, strongest_before_arming and retry_replaced in Icarus. Both pass on the sources described here. The faults of the RTL named below were put by hand into copies of sources older than the present peak update and outcome rules, and they have not been run against these. Four faults were each caught: the merge tolerance compared with < instead of ≤, the exclusion retry without ``second_dominant``, a floor weight of 1/8 instead of 1/16, and 84 instead of 85 per decibel. So were four faults of the dominance test: no comparison with the survivor maxima of the block's earlier bins, survivor maxima never shifted into the stored ones, survivor maxima taken over every kept peak, and a margin of 1 dB instead of 3 dB for adding a survivor to its bin's survivor maximum. Four faults of the raise were caught as well: bin maxima over the levels without the raise (clipped_bin fails), the metric formed from the raised level (clipped_pair), the 3 dB test on the level without the raise (clipped_pair), and the raise of lane 0 of a beat applied to all 8 of its lags (random_clipped0, because the directed cases put their clipped peaks in lane 0). So were a raise without the doubling (clipped_window), a fraction of the kept amplitude read one bit too low (clipped_16255), and a floor made invalid where F' = 0 (floor_far). The raised level is never held at 65,535 through the beat, because a level with an exponent of at most 63 is at most 40,447 and the raise at most 3,584, so no case tests that limit. clipped_16256 reaches the largest raised level, 44,031. No metric is held at the largest code {255, 65,535}, because a peak metric has an exponent of at most 150 and a job merges far fewer than 2^105 peaks into an entry, so no case tests that limit either. The largest exponent in the cases is 129, in clipped_16256. For the purpose checks the script keeps the model's list before and after every peak update. Each of these changes to a copy of the reference model makes the vector script fail: peak metrics or sums held at 65,535, a sum rounded instead of truncated, a request made as soon as an entry is armed, an armed peak kept on a larger peak or replaced on an equal one, an armed peak taken as the entry's metric, a scan lead of 283 instead of 284 or of one MERGE instead of two, no armed scan at a flush or a flush scan that also requests retries, a scan or arming while ``done_o`` is high, armed entries counted as pending or taken as replaceable, and a sum that shifts the smaller code by its exponent difference modulo 32 or modulo 16 or drops it at a difference of 15. So does each of these changes to the held peak and the replacement: a waiting entry that takes no peak after the one that created it, a later occurrence that does not replace a stronger held peak, a later occurrence taken at a distance of 2 × MERGE or more, or of more than one MERGE, or without the wrap at 2^32, a replacement that keeps the old timing, hypothesis and peak or sets the peak to 0, arming that takes the timing and hypothesis of the arming peak, a peak not cleared by a stale outcome or by the other outcomes that return an entry to waiting, retry entries that are not replaceable, a replaced retry entry not counted as retired, and every replacement of an entry that is not empty counted as retired. Each of the changes in these two lists also fails ``make test-model-cand``. Verilator lint with ``-Wall`` and slang accept the unit, and Yosys (``read_slang``, ``proc``, ``check``) reports no problem and no latch. The unit is instantiated in ``ff_cell_search``, where the top-level search tests exercise it.

Model interface
---------------

The candidate manager of the reference model (``ffmodel.cand``) offers:

.. code-block:: python

   model = CandModel(cfar, dispatch, dominance, merge, period, budget, cells_wanted)
   model.start()
   model.clear()
   model.block(index, regions, run=True, clip_loss=0)
   model.stop()
   model.take(slots)
   model.offer()
   model.take_one()
   model.outcome(tag, created, code, nid1=0, second_valid=0, second_nid1=0, second_dominant=0)

- ``regions``: three tuples ``(exp, power, hyp)``, one per N_ID2 in order, each with 128 powers and hypotheses. ``clip_loss`` holds the ``clip_loss`` sums of the block's 128 lags, or one sum for every lag.
- ``block`` with ``run`` false discards the block (after a flush if ``run_i`` was still high); ``stop`` is ``run_i`` low between blocks, which flushes.
- ``take(slots)`` moves requests from the queue to the taken list while fewer than ``slots`` dispatches are outstanding and ``done`` is low, in the way a sequencer with ``slots`` candidate slots would. The vector script calls it after every block and wherever the testbench settles.
- ``offer()`` returns the dispatch offered now, or None, and ``take_one()`` takes it, so a caller that models the sequencer can take dispatches one at a time.

The model keeps ``dispatched`` (every dispatch taken, as a dict of the fields of ``ff_dispatch_t``), ``done``, ``retired_count``, and the ``floor``, ``lists`` and ``peaks`` of the last block for debugging.
