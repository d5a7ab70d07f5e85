Design review
=============

The architecture was checked before design work by working concrete cases through it. Every
finding below was shown with a failing case and fixed in the architecture. The last column names the test or
run that covers the finding and whether it has run on the current RTL. The status of each covering test is kept
in doc/known_issues.rst.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - Back-to-back bursts with a 4-symbol guard, the first at +2 %, the second at -2 % and 6 dB weaker. With
       derotation ahead of a second matched filter, the first burst's last symbols were derotated and scaled
       for the second, and the second burst's start reset the single per-carrier contexts while the first
       still owed symbols.
     - serious
     - One matched filter ahead of the replay ring. Derotation and gain at the ring read, switching at the
       later burst's first sample. Each unit switches at the first sample that only the later burst needs.
     - Top-level back-to-back test (8PSK then QPSK, opposite offsets, 6 dB step). Not yet written.
   * - R2
     - A counter load of 1e5 while a found burst waits for its replay frame. The replay frame jumps past the
       trigger, the window never starts, the queue fills and commands stall for every carrier.
     - serious
     - Internal frame index that is never loaded. The software counter is index plus offset, applied at
       command intake and descriptor assembly.
     - Ingest unit bench (load forward and backward), top-level counter-load test (not yet written).
   * - R3
     - Commands for one carrier out of time order pass validation. The search waits on the first, the second
       window passes unsearched and the queue hangs.
     - serious
     - A window that starts before the end of the carrier's latest accepted window aborts at intake (ORDER). A
       window whose start has passed when the search reaches it aborts as LATE.
     - Burst control unit bench, formal window-to-descriptor proof.
   * - R4
     - Queue depth 8 at D = 1024. Shortest bursts keep more than 8 entries alive, later commands wait until
       their windows are late and all abort while ``tready`` blocks every carrier.
     - serious
     - Queue depth derived from D (D / 32 entries) and checked at elaboration.
     - Top-level streaming test of the shortest bursts on several carriers. Not yet written.
   * - R5
     - A wide window followed by an abutting narrow one hand their peaks to one estimator context within two
       visits while the estimates take 40 cycles, so the first burst gets the second burst's frequency.
     - serious
     - Fully pipelined estimator shared by all carriers. S and E for any preamble length are prefix sums of the
       same segment values, so one visit serves both windows.
     - Acquisition unit bench (abutting windows, 64 then 4 symbols wide, different lengths).
   * - R6
     - Slip decision on a single pilot symbol. 8PSK at SER 1e-2 with 1-symbol pilot blocks snaps falsely about
       once in 100 blocks and adds about 0.75 dB of loss.
     - serious
     - A slip is declared only when confirmed at two consecutive pilot blocks or averaged over at least two
       pilot symbols.
     - Carrier unit bench (pi/4 slip in 8PSK), implementation-loss run with 1-symbol pilots every 16 symbols,
       model figure of false slips per block.
   * - R7
     - No path back to burst control. Timing lock and ``tlast`` acceptance are seen only downstream, so the
       state machine times out or queue entries never retire and the block hangs.
     - serious
     - Burst state travels in band and each handoff is taken by the unit that holds its evidence. The retire
       interface carries outcome, status and ``tlast`` acceptance back to burst control.
     - Formal window-to-descriptor proof, top-level test with the descriptor sink stalled until every queue is
       full (not yet written).
   * - R8
     - Detection threshold from the wrong law. Under noise S / 8E follows Beta(K, L-K). The planned threshold
       found 59 % of 32-symbol bursts at 3 dB, and a design point of exactly 2e-6 fails the 2-in-1e6 check
       about a third of the time.
     - serious
     - eta_K from Beta(K, L-K) at a per-position false-alarm probability of at most 3e-7. Detection reported
       per preamble length, a figure below 99 % listed as a known issue.
     - Detection and false-alarm runs in the model and the RTL.
   * - R9
     - The capture-check figures were wrong. With 32 symbols at 3 dB even the bound rejects about 5 % of bursts
       at 2.0 % against the 2.25 % limit.
     - moderate
     - Fine frequency from a data-aided estimator over the derotated preamble. The 32-symbol, 3 dB corner is
       measured and reported.
     - Directed 2.0 % and 2.5 % offsets at 64 symbols, 10 dB and 3 dB, and the 32-symbol figure.
   * - R10
     - Arrival-time headroom. An early-minus-late estimator at +-T/2 reaches 0.0185 symbol RMS in floating
       point and leaves too little for loops, clock offset and fixed point. The replay budget left out the
       filter latency.
     - moderate
     - Data-aided maximum-likelihood estimator on the derivative of the matched-filter output, with the loop's
       clock-offset estimate. Replay budget recomputed.
     - Arrival-time run of 2,000 QPSK bursts at 10 dB, in the model and then the RTL.
   * - R11
     - Burst A of 4,096 symbols runs 2 symbols late when burst B, 4 symbols behind it, starts. Switching the
       single timing context to B loses A's last symbols and ``tlast``, A's descriptor never leaves and the
       command stream blocks. Finishing A instead loses a good B.
     - serious
     - B's in-band start always ends A. The output unit sends A's missing data symbols as erasures with its
       ``tlast`` before any symbol of B and sets the truncated bit in A's descriptor.
     - Output unit bench (truncated burst padding), top-level back-to-back test with a slow clock (not yet
       written).
   * - R12
     - At roll-off 0.20 and mu = 0 the cubic Lagrange derivative gives -0.08 per sample where the true slope is
       zero. Over random delays this bias alone is about 0.032 symbol RMS against the 0.02 target.
     - serious
     - The derivative comes from a separate fractional-delay differentiator of about eight points designed for
       the pulse bandwidth, its length chosen from the residual bias over all mu.
     - Model bias sweep over mu, timing unit bench, arrival-time run.
   * - R13
     - Idle slots carried zero samples. A carrier slower than the slot rate then showed the filter and the
       correlator four positions per symbol and every burst was missed with a gap flag.
     - serious
     - A carrier's filter, history, replay and loops advance only on its valid samples. Search positions and the
       replay delay are counted in those samples, and each sample keeps its frame index for windows and arrival
       times. Only a dropped (mismatched) beat becomes a zero sample with the gap flag.
     - Ingest and matched-filter unit benches (idle slots), top-level test at half rate (not yet written).
   * - R14
     - A counter load between two descriptors of bursts that arrived together shifts one arrival time by the
       loaded amount, because the offset is applied at descriptor assembly.
     - serious
     - The queue entry keeps the command's own start count. The arrival is that count plus the measured
       distance from the window's start on the internal index.
     - Output unit bench (descriptor arrival), top-level counter-load test (not yet written).
