Design review
=============

The architecture was checked before design work by working concrete cases through it. Every
finding below was shown with a failing case and fixed in the architecture. The last column names the make
target that covers the finding. Whether it passes on the current RTL is kept in doc/known_issues.rst.

Rows R15 to R22 review the detection bound, the halfway candidates, the equalizer steps and the decoding at
the capture limit, as doc/units.rst, doc/model.rst and doc/known_issues.rst record them. They were found by
recomputing the documents' figures, and their Fix column gives the correction made or the reason for none.
A row whose severity is "none" records a claim that held under the checks it names.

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
       ``test-top-guard_top`` and ``test-top-guard_longest_top`` (the longest bursts at +-100 ppm, each
       followed by a burst 4 guard symbols later, every data symbol kept).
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
     - Data-aided maximum-likelihood estimator on the derivative of the matched-filter output. The strobes are
       referred to symbol 0 at the nominal spacing, because the loop's clock-offset estimate has not settled
       at the end of a 64-symbol preamble. Replay budget recomputed.
     - ``test-model-arrival`` (model), ``test-timing`` (timing unit, its own stimulus), ``make
       targets-arrival`` (2,000 bursts on the RTL, outside CI).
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
   * - R15
     - The detection bound at L = 32 sent only the preamble of carrier 5. Run on every carrier's preamble
       (2,000 bursts each), the specified statistic passes 91.3 to 96.5 % per carrier and 94.6 % over all 32
       in floating point (95.0 % with the 6-bit history), carrier 5 being the second lowest at 92.5 %. The
       bound's 93 % therefore lay below the RTL detector's own 95.3 % on the bursts of ``make
       targets-detect``. The pass rate follows the preamble's lag-1 autocorrelation within the segments
       (correlation 0.68 over the carriers), which off the pulse peak adds to or takes from S.
     - moderate
     - ``--carrier`` option in ``detection_bound.py``. doc/known_issues.rst gives the spread over the
       carriers and lists the single preamble of the model's detection scripts as a weakness. The
       conclusion that 99 % is out of reach at the reset eta_4 stands.
     - ``detection_bound.py --bursts 2000 --carrier`` 0 to 31 (last two cases), outside CI.
   * - R16
     - doc/known_issues.rst said that the statistic cannot find 99 % of 32-symbol bursts even with every
       candidate at the pulse peak, but that case measured 99.03 % (interval 98.88 to 99.16 %).
     - minor
     - Text corrected. The peak placement reaches about 99 % and leaves nothing for the checks after the
       detector.
     - ``make model-detect-bound``.
   * - R17
     - The rise in false alarms with halfway candidates, 20 to 25 % at the Beta law's 1e-4 and 1e-5 points,
       was stated against the law but is against the sample candidates (1,127 against 933 and 102 against
       85 at L = 32). Against the law, the halfway form at L = 32 gave 1,127 per 1,000 expected at 1e-4 and
       102 per 100 at 1e-5, so at the length of the missed target the data do not show it above the law at
       1e-5. The 3.6e-7 at the reset eta_4 is an extrapolation of the 20 % rise.
     - minor
     - Text corrected to give both comparisons. The figures are those recorded in doc/known_issues.rst and
       were not run again.
     - ``false_alarm.py --tail --positions 10000000 --preambles 32 64 --noise 64``, with and without
       ``--halfway``.
   * - R18
     - Halfway candidates were rejected because they raise false alarms at the reset eta_K, but they were
       not measured with an ETA table computed for the rise. With eta_K from the Beta law at 2.5e-7
       (eta_4 = 0.54198) the model finds 93.25 % of the 2,000 bursts at L = 32 with halfway candidates,
       against 93.75 % at the reset eta_4 and 89.50 % for the sample grid in force. The bound's last
       floating-point case gives 97.72 % against 98.01 % at the reset eta_4, and 92.15 % for the sample
       grid at the larger eta_4.
     - moderate
     - None in the design, whose choice this is. Listed in doc/known_issues.rst as a weakness. The
       false-alarm rate of halfway candidates at the larger table is not measured, and 32-symbol preambles
       stay below 99 % either way.
     - ``detection.py --bursts 2000 --preambles 32 --halfway`` and ``detection_bound.py`` with the model's
       ETA table replaced in the process, outside CI.
   * - R19
     - The bound on lock criteria scaled by the measured SNR, at most 0.4 % of the bursts, counts only the
       missed bursts whose payload decodes. The detection figure does not ask for decoding, so by that
       figure such criteria could add at most the 62 bursts of 2,000 (3.1 %) missed in training or carrier
       lock.
     - minor
     - Text adds the 3.1 %. The model's 32-symbol detection stays below 93 % with it, so the conclusion
       stands.
     - ``make model-handoff-split``.
   * - R20
     - The equalizer steps were chosen on the 400 bursts of ``loss_budget.py`` at seed 23, whose first 40 are
       the bursts of ``make test-model-loss-8psk`` (768 errors, SER 9.375e-3, in both). On independent
       bursts the gain held. At seeds 1001 and 1002 (400 bursts each) 8PSK reaches SER 9.553e-3 and
       9.446e-3 (0.45 and 0.43 dB) with the tried steps (2^-9 and twice it), against 9.977e-3 and 9.984e-3
       (0.50 dB) with the steps in force, and QPSK 8.20e-4 against 8.90e-4 at seed 1001. The model with the RTL's roundings
       differs from the model by 0.06 and 0.19 % in SER at those seeds. The reduced RTL run gave 477 errors
       against the model's 464 on the same 24 bursts (SER 9.705e-3 and 9.440e-3, as recorded). Its 46 soft
       values outside the bound all follow a slicer decision that differs from the model's in their burst,
       and its other 12 mismatches are arrival times against the truth in bursts with the -12 dB echo,
       which the arrival target excludes.
     - minor
     - None from the review. doc/known_issues.rst gives the rounding difference as at most 0.2 %. The tried
       steps were later taken out of the RTL and the model, because they fail ``test-top-frequency_top``
       (doc/model.rst), and put back once the testbench treated a decision within the soft bound of its
       boundary as an explained difference.
     - ``loss_budget.py --modulation 8psk --bursts 400 --seed 1001 --cases model rounded``, likewise with
       ``--set eq_mu_dd=0.001953125 eq_mu_dfe_scale=2`` and for QPSK, outside CI.
       ``make test-targets-loss-8psk``.
   * - R21
     - The 8PSK status in doc/known_issues.rst ended with the placeholder ``REDUCED_QPSK`` where the reduced
       RTL QPSK figure belongs.
     - minor
     - Replaced by the figure of README.rst (SER 7.32e-4 over 49,152 symbols). The paragraph was written
       anew when the tried equalizer steps were taken out, and the placeholder is gone with it.
     - ``make test-targets-loss-qpsk``.
   * - R22
     - Checked that no payload loop of the present form fed by a fine frequency from a 64-symbol preamble
       meets the decoding rule at 3 dB. The 0.054 % used is the Cramer-Rao bound for 64 known symbols at
       Es/N0 3 dB (5.39e-4 cycles per symbol). At seed 51 and +2 % the model gives SER 0.2565 and the true
       frequency plus that error 0.2205, as recorded. At seeds 52 and 53 (0 and +2 %, 400 bursts each) the
       model gives 0.240 to 0.256 and the true frequency plus the error 0.212 to 0.221. The true frequency
       alone gives 0.174 to 0.179, already at the rule. The tracking gains were scanned with the equalizer
       steps in force only.
     - none
     - None. The claim held for the loop in force and the gains scanned.
     - ``loss_budget.py --modulation qpsk --esn0 3 --freq 0.02 0 --echo 0 --payload 256 --bursts 400 --seed
       52 --cases model frequency --frequency-error 0.054``, outside CI.

LDPC decoder bank
-----------------

The decoder bank's plan was checked in the same way before its design work, against the requirements, the
plan and the demodulator's soft-symbol interface, with cases in ordinary operation, at limits and errors,
and against the budgets. Every row was fixed in the plan, and doc/ldpc_interface.rst and
doc/ldpc_decoder.rst carry the fixes. The last column names the test or run that must cover the row. Until
that test exists, doc/known_issues.rst lists it as not built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - L1
     - A burst whose tag differs from the head command closed queued commands one by one. After a reset of
       the decoder alone in mid-burst, with commands 21 to 23 issued again, the rest of burst 20 closed all
       three as not received and bursts 21 to 23 became orphans.
     - serious
     - A beat whose tag differs from the head, or that finds the queue empty, belongs to an orphan burst,
       which leaves the queue untouched. Commands close only on their own burst's tlast or no-data marker.
     - Top-level decoder test with an orphan burst between queued commands, and a reset of the decoder
       alone in mid-burst with the commands issued again. Every later burst decodes with its own command.
   * - L2
     - The demodulator sent nothing for a missed window, so its decode command stayed queued. Sixteen empty
       windows on one carrier filled its queue, ``s_axis_cmd`` stalled for every carrier, and a last missed
       window never got its status.
     - serious
     - Every window of the demodulator ends in exactly one tlast on the soft stream. A window without data
       symbols sends one no-data marker beat with its tag, and the intake closes the head command on it.
     - Demodulator top-level tests: every window yields one tlast in command order (found, missed, late,
       rejected, flushed). Decoder test: long runs of no-data markers on one carrier while other carriers
       decode. Proof that every command yields its status beats once its tlast has arrived.
   * - L3
     - Status made at the intake broke per-carrier order. A QPSK burst of 3 codewords flushed at symbol
       1,500 closed codewords 1 and 2 while codeword 0 still waited up to 49,152 cycles for an engine, so
       their status overtook it, or the intake would have held the stream for about 27,000 cycles against
       the 4,096 that the demodulator's buffers absorb.
     - serious
     - Closures (not received, aborted, orphan, rejected) enter the ready queue as zero-work entries, are
       dispatched in their carrier's order without an engine, and are expanded by the output.
     - Decoder test with an abort and a truncation while earlier codewords of the burst wait in a full
       ready queue. Proof of per-carrier status order.
   * - L4
     - Runs of lifting size 24 and 48 are not full when carriers in step use different rates. At Z = 24,
       8PSK, with rates split 9, 9, 7 and 7 over 32 carriers, 10 runs are needed in a 12,288-cycle fill,
       15,360 cycles per engine at 3,072 a run, and the stream is held past the 64-symbol buffers from the
       third fill on.
     - serious
     - Budget counted in runs, at most 32 / G + 3 per fill. With two engines a run takes at most 2,234
       cycles, 186 an iteration at 12 iterations. If the engine cannot reach it for every code, the default
       becomes three engines.
     - Throughput test with four rates mixed across the carriers in step at Z = 24, 48 and 96. The engine
       bench's table of cycles per iteration per code against 186.
   * - L5
     - Waiting only for the previous layer's writes loses updates. With a 6-cycle pipeline and row weight 7,
       layer l + 2 starts reading while layer l still writes, reads a column that l writes 2 cycles later,
       and writes the stale value back.
     - serious
     - A scoreboard of pending writes per block column, checked on every read, covers every layer in
       flight. The layer FIFO holds two layers plus the pipeline.
     - Engine bench on every code against the bit-exact model, including a code table ordered to provoke
       hazards two layers apart. Checker assertion that no column is read with a write pending.
   * - L6
     - The tag was checked only at a burst's first beat. A reset of the demodulator alone in mid-burst,
       without a tlast, let the next burst, of another modulation, be demapped and packed into the open
       codewords.
     - moderate
     - Every beat's tag is compared. A tag change without a tlast closes the open burst as truncated before
       the new beat is taken.
     - Decoder test with a burst cut without a tlast, followed by a burst of another modulation and tag on
       the same carrier.
   * - L7
     - Data before status on two streams can deadlock a sink that waits for the status before it takes the
       data.
     - minor
     - Status first, then the data packet. A codeword's status beat never waits on the data sink, and the
       interface states that a data sink may wait on status but not the reverse.
     - Decoder test with a sink that takes data only after the codeword's status.
