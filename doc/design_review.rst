Design review
=============

The architecture was checked before design work by working concrete cases through it. Every
finding below was shown with a failing case and fixed in the architecture. The last column names the make
target that covers the finding. Whether it passes on the current RTL is kept in doc/known_issues.rst.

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
     - ``test-top-back_to_back_top`` (8PSK then QPSK, opposite offsets, 6 dB step, 4-symbol guard).
   * - R2
     - A counter load of 1e5 while a found burst waits for its replay frame. The replay frame jumps past the
       trigger, the window never starts, the queue fills and commands stall for every carrier.
     - serious
     - Internal frame index that is never loaded. The software counter is index plus offset, applied at
       command intake and descriptor assembly.
     - ``test-ingest`` (load forward and backward), ``test-top-counter_load_top``.
   * - R3
     - Commands for one carrier out of time order pass validation. The search waits on the first, the second
       window passes unsearched and the queue hangs.
     - serious
     - A window that starts before the end of the carrier's latest accepted window aborts at intake (ORDER). A
       window whose start has passed when the search reaches it aborts as LATE.
     - ``test-bc`` (order and late cases), ``test-top-commands_top``, ``formal-bc``.
   * - R4
     - Queue depth 8 at D = 1024. Shortest bursts keep more than 8 entries alive, later commands wait until
       their windows are late and all abort while ``tready`` blocks every carrier.
     - serious
     - Queue depth derived from D (D / 32 entries) and checked at elaboration.
     - ``test-bc`` (shortest bursts streaming on four carriers at leads of 8 and 480 frames). A top-level
       streaming test is not yet written.
   * - R5
     - A wide window followed by an abutting narrow one hand their peaks to one estimator context within two
       visits while the estimates take 40 cycles, so the first burst gets the second burst's frequency.
     - serious
     - Fully pipelined estimator shared by all carriers. S and E for any preamble length are prefix sums of the
       same segment values, so one visit serves both windows.
     - ``test-acq`` (abutting windows, 64 then 4 symbols wide, different lengths), ``test-bc``.
   * - R6
     - Slip decision on a single pilot symbol. 8PSK at SER 1e-2 with 1-symbol pilot blocks snaps falsely about
       once in 100 blocks and adds about 0.75 dB of loss.
     - serious
     - A slip is declared only when confirmed at two consecutive pilot blocks or averaged over at least two
       pilot symbols.
     - ``test-carrier`` (pi/4 slip in 8PSK with 1- and 2-symbol pilot blocks), ``test-model-loss-qpsk`` and
       ``test-model-loss-8psk`` (with 1-symbol pilots every 16 symbols), ``test-model-slips``.
   * - R7
     - No path back to burst control. Timing lock and ``tlast`` acceptance are seen only downstream, so the
       state machine times out or queue entries never retire and the block hangs.
     - serious
     - Burst state travels in band and each handoff is taken by the unit that holds its evidence. The retire
       interface carries outcome, status and ``tlast`` acceptance back to burst control.
     - ``formal-bc``, ``test-top-desc_stall_top`` (descriptor sink stalled until commands are held).
   * - R8
     - Detection threshold from the wrong law. Under noise S / 8E follows Beta(K, L-K). The planned threshold
       found 59 % of 32-symbol bursts at 3 dB, and a design point of exactly 2e-6 fails the 2-in-1e6 check
       about a third of the time.
     - serious
     - eta_K from Beta(K, L-K) at a per-position false-alarm probability of at most 3e-7. Detection reported
       per preamble length, a figure below 99 % listed as a known issue.
     - ``test-model-detect-32``, ``-64``, ``-128``, ``test-model-false-alarm``, and the RTL false-alarm run
       ``test-acq-false-alarm`` (outside CI).
   * - R9
     - The capture-check figures were wrong. With 32 symbols at 3 dB even the bound rejects about 5 % of bursts
       at 2.0 % against the 2.25 % limit.
     - moderate
     - Fine frequency from a data-aided estimator over the derotated preamble. The 32-symbol, 3 dB corner is
       measured and reported.
     - ``test-model-capture``, ``test-carrier`` (plus2, minus2, over), ``test-top-frequency_top``.
   * - R10
     - Arrival-time headroom. An early-minus-late estimator at +-T/2 reaches 0.0185 symbol RMS in floating
       point and leaves too little for loops, clock offset and fixed point. The replay budget left out the
       filter latency.
     - moderate
     - Data-aided maximum-likelihood estimator on the derivative of the matched-filter output, with the loop's
       clock-offset estimate. Replay budget recomputed.
     - ``test-model-arrival`` (model), ``test-timing`` (timing unit, its own stimulus). No top-level RTL run
       of 2,000 bursts yet.
   * - R11
     - Burst A of 4,096 symbols runs 2 symbols late when burst B, 4 symbols behind it, starts. Switching the
       single timing context to B loses A's last symbols and ``tlast``, A's descriptor never leaves and the
       command stream blocks. Finishing A instead loses a good B.
     - serious
     - B's in-band start always ends A. The output unit sends A's missing data symbols as erasures with its
       ``tlast`` before any symbol of B and sets the truncated bit in A's descriptor.
     - ``test-output`` (truncated padding), ``test-timing`` (control case), ``test-top-back_to_back_top``
       (a 4,096-symbol burst at 720 ppm cut by the next).
   * - R12
     - At roll-off 0.20 and mu = 0 the cubic Lagrange derivative gives -0.08 per sample where the true slope is
       zero. Over random delays this bias alone is about 0.032 symbol RMS against the 0.02 target.
     - serious
     - The derivative comes from a separate fractional-delay differentiator of about eight points designed for
       the pulse bandwidth, its length chosen from the residual bias over all mu.
     - ``test-model-bias``, ``test-timing`` (differentiator against its model), ``test-model-arrival``.
   * - R13
     - Idle slots carried zero samples. A carrier slower than the slot rate then showed the filter and the
       correlator four positions per symbol and every burst was missed with a gap flag.
     - serious
     - A carrier's filter, history, replay and loops advance only on its valid samples. Search positions and the
       replay delay are counted in those samples, and each sample keeps its frame index for windows and arrival
       times. Only a dropped (mismatched) beat becomes a zero sample with the gap flag.
     - ``test-ingest``, ``test-mf`` (sparse carriers against full-rate twins), ``test-acq`` (idle slots),
       ``test-top-idle_slots_top``.
   * - R14
     - A counter load between two descriptors of bursts that arrived together shifts one arrival time by the
       loaded amount, because the offset is applied at descriptor assembly.
     - serious
     - The queue entry keeps the command's own start count. The arrival is that count plus the measured
       distance from the window's start on the internal index.
     - ``test-output`` (descriptor arrival), ``test-top-counter_load_top``.
