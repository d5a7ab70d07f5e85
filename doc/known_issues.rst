Known issues
============

Every failing test, missed target and missing feature is listed here with its reason. A failing test named in
``dv/known_failures.txt`` still runs in ``make test`` or ``make signoff`` and is reported, but does not fail the
run. The figures name the make target that measured them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Status
   * - Detection of 32-symbol preambles at 3 dB (``make targets-detect``)
     - The RTL finds 72.2 % of 1,000 bursts (Wilson interval 69.3 to 74.9 %) against 99 %. The reference model
       finds 70.8 % of the same bursts (before the carrier lock metric was capped as the RTL caps it) and 76.0 % of its own (``make test-model-detect-32``). 64- and 128-symbol
       preambles reach 99.5 % and 99.6 % in the RTL. A second run on other bursts (``--seed 202``) gave 70.5 %,
       99.3 % and 99.8 %. The misses are broken down below.
   * - Capture limit at 3 dB (``make targets-capture``)
     - At L = 64 and 3 dB the RTL finds 99.0 % of bursts at +2.0 % and 98.0 % at -2.0 % (200 each), and 3.0 %
       of bursts at +2.5 % and at -2.5 %, which it then misdecodes (SER 0.78 to 0.81). The descriptor's
       frequency has 0.11 to 0.13 % RMS error there against the 0.054 % in the architecture's budget. The
       found bursts at 2.0 % have an SER of 0.31 and 0.33 against 0.174 (theory 0.5 dB lower), because 30 to
       37 % of them lose the carrier in the payload. The model on the same bursts finds 98.5 % and 97.5 % at
       2.0 %, with SER 0.28 and 0.30, and 1.0 % and 1.5 % at 2.5 %, so the RTL finds twice as many bursts
       beyond the limit, as its fine frequency estimate differs from the model's (see
       ``test-top-frequency_top``). At 10 dB every figure is met in both. With 32-symbol preambles, reported
       only, the RTL finds 99.0 % at 2.0 % and 4.0 % at 2.5 % at 10 dB, and about half at 2.0 % at 3 dB. Two
       runs of the same bursts, the second with the model, gave the same RTL figures.
   * - Implementation loss of 8PSK without pilots (``make targets-loss-8psk``)
     - The RTL reaches SER 1.114e-2 (Wilson interval 1.103e-2 to 1.126e-2, 2,949,120 symbols) at theory + 0.5
       dB against 1e-2. One burst of 1,440 slips by pi/4 early in its payload and keeps the offset, which
       pilots would have caught. Without it the SER is 1.048e-2. On 480 other bursts that the model also ran
       (``dv/targets/run_targets.py loss-8psk --size 20``), the model has 1.027e-2 and the RTL 1.049e-2, 0.46
       errors more per burst (standard error 0.11), and neither slips. In a 144-burst run one burst slipped
       by pi/4 in the RTL only. So the model misses the target on these bursts too, and the RTL adds about
       2 % more errors and rare slips. With 1-symbol pilots every 16 symbols the RTL reaches 1.017e-2 (Wilson
       interval 0.998e-2 to 1.037e-2, undecided), and the RTL and the model agree on the same bursts (1.028e-2
       and 1.033e-2). On its own bursts the model reaches 1.01e-2 without pilots and 9.8e-3 with them
       (``make test-model-loss-8psk``). QPSK meets the target in the RTL and the model.

Detection misses by cause
-------------------------

Misses of ``make targets-detect`` at Es/N0 3 dB, 1,000 bursts per preamble length, in the RTL (from the
descriptor's reason) and in the reference model on the same bursts. A detector miss is a window without a
passing candidate (NO_PEAK). No burst was found more than one sample from its true arrival.

====== ============= ======== ======== ======== ======== ======== ========= =====
L      Found         Detector Timing   Training Carrier  Capture  Ambiguity Total
====== ============= ======== ======== ======== ======== ======== ========= =====
32     RTL 72.2 %    47       0        25       152      35       19        278
32     model 70.8 %  50       0        10       199      25       8         292
64     RTL 99.5 %    0        0        0        0        0        5         5
64     model 99.6 %  0        0        0        0        0        4         4
128    RTL 99.6 %    0        0        0        0        0        4         4
128    model 99.6 %  0        0        0        0        0        4         4
====== ============= ======== ======== ======== ======== ======== ========= =====

At L = 32 the RTL and the model miss 225 bursts in common, 183 of them for the same cause. The threshold for
K = 4 alone loses 4.7 % of the bursts, more than the 1 % that the target allows, so no lock criterion can
bring 32-symbol preambles to 99 % with the reset ETA table. The carrier lock test at the end of the preamble
is the largest cause, 15 % of bursts in the RTL and 20 % in the model, followed by the capture check, the
equalizer's training test and the ambiguity check. At 64 and 128 symbols the only misses are ambiguity
failures, in both. The second run shows the same order at L = 32 (detector 51, training 38, carrier 143,
capture 42, ambiguity 21), and at 64 and 128 symbols a few training and carrier failures besides. Criteria
set per preamble length would therefore recover most of the 32-symbol misses
but not reach the target.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``test-top-back_to_back_top``
     - Both back-to-back pairs are found with full counts, their ``tlast`` beats and the model's frequencies.
       One soft value of the 4,096-symbol burst at 720 ppm (outside the specification's 100 ppm) lies outside
       the bound: symbol 4092 is (16, 26) against the model's (17.270, 22.930), whose rounded value (17, 23)
       allows 1 LSB, so its Q rail is 2 LSB beyond the bound. It is the last symbol delivered before the next
       burst cuts the burst, so it leaves with zeros in place of the interpolants after its strobe, while the
       model runs the burst uncut. The model with the zeroed window alone gives (18.4, 25.2), so the cut does
       not explain the whole difference.
   * - ``test-top-framing_top``
     - Wrong slot indices, idle slots, both counter loads and the realign give the required
       descriptors, gap flags and drop count. After the realign, the sample counter reads one
       more than the frame count (4312 against 4311), although the stream kept its alignment,
       and burst 902, commanded after the realign, reports arrival 627261 against 627135 in the
       model and 627136 in the truth (1/256 symbol), one frame late.
   * - ``test-top-realign_meeting_top``
     - Windows 2002, 2003, 2101 and 2102 end missed while the descriptor sink is stalled and
       wait behind 2001 for release. A flush of their carrier and a realign do not change them,
       and they are sent missed (NO_PEAK) instead of aborted with the reason of the later
       request. The window searched at the realign ends REALIGN as required, and so does burst
       2201, whose soft symbols were all sent before the realign. Bursts 302 and 2104, commanded
       after the realign, report arrivals one frame late, as in ``test-top-framing_top``.
   * - ``test-top-flush_meeting_top``
     - Burst 502, accepted in the apply cycle of a flush of carrier 5, is flushed (aborted FLUSH
       with no soft symbols) instead of found. Burst 1401, whose last symbol has waited in the
       stalled soft buffer for about 70 frames at the flush of carrier 14, sends all 40 beats
       with ``tlast`` but reports aborted FLUSH instead of found. Window 601, accepted the cycle
       before the flush, ends FLUSH as required. Note that doc/interface.rst gives two outcomes
       for burst 1401: the row on a burst's last symbol says it ends found, while the row on a
       window with an outcome ends every window not yet released aborted. The test follows the
       row that names the case.
   * - ``test-top-queue_min_lead_top``, ``test-top-queue_max_lead_top``
     - Shortest bursts (32-symbol preamble, 1 data symbol, 4-symbol guard) every 74 frames on four
       carriers: 92 of 96 end missed with reason TIMING, where the model finds all 96. Only the last burst
       of each carrier, which no burst follows, is found. With a 7-symbol guard, or with 20 data symbols and
       a 4-symbol guard, all 16 bursts of a shorter stream are found, so the miss needs both the one data
       symbol and the 4-symbol guard. The lead is not the cause: at 17 frames the queues hold about nine
       windows, at 900 frames they fill and hold the command stream as specified, and both runs miss the
       same bursts. With 32-symbol preambles the found bursts also show frequencies up to 44 LSB from the
       model's.
   * - ``test-top-clock_offset_top``
     - The +100 ppm burst, whose symbols 249 and 250 lie three samples apart, passes every check. The
       -100 ppm burst, whose symbols 250 and 251 lie one sample apart, keeps its 600 symbols, its ``tlast``
       and its arrival, but reports frequency -304 against the model's -289 (tolerance 8), and 68 of its
       soft values differ by 2 or 3 LSB from the first symbol on, as the frequency difference predicts.
   * - ``test-top-slip_8psk_top``
     - The pi/4 steps on carriers 7 and 8 are each counted as one slip, as the slip rule and the model
       give. One soft value of carrier 7, the eighth data symbol after the pilot block that undoes the slip,
       is -19 against the model's -17.46 in I.
   * - ``test-top-truncated_top``
     - The 2,000-symbol burst at 1,000 ppm ends with 3 erasures, its ``tlast`` and the truncated bit, and
       the later burst is found. The earlier burst reports frequency 158 against the model's 168 (tolerance
       8), as the 720 ppm burst of ``test-top-back_to_back_top`` does.
   * - ``test-top-sweep_c16_top``, ``-c64``, ``-p64``, ``-p256``, ``-f4``, ``-f6``
     - In every build each burst is found with its exact count, ``tlast`` and arrival, and the 256-symbol
       preamble of the MAX_PREAMBLE 256 build passes in full. The first burst of carrier 5 (QPSK at
       +1.7 %, the earlier of the back-to-back pair) reports frequency 557 against the model's 542 to 546
       (tolerance 8). The default build gives 557 for the same scenario, so the difference does not come
       from the build. In the MAX_PREAMBLE 64 build, whose preamble tables differ, the 8PSK burst also
       reports 325 against 311 and 42 of its soft values differ by 2 LSB.
   * - ``test-top-isolation_c64_top``
     - Carrier 13's soft beats and descriptor are bit-identical alone and with all 63 neighbours busy. 34
       soft values on 7 of the 126 neighbour bursts differ from the model by 2 or 3 LSB.
   * - ``test-targets-detect``
     - The reduced detection run (32 bursts per length) finds 75.0 % of 32-symbol preambles, and 96.9 % of
       128-symbol ones, where one burst fails the ambiguity check. The full run's figures are above.
   * - ``test-targets-loss-8psk``
     - The reduced run's SER without pilots is 1.013e-2 over 49,152 symbols against 1e-2 (model on the same
       bursts: 9.97e-3).
   * - ``test-targets-capture``
     - In the reduced run (4 bursts per point) at L = 64 and 3 dB, 3 of 4 bursts at +2 % are found, the found
       bursts at 2 % are decoded at SER 0.31 and 0.59 against 0.174, and 1 of 4 at +2.5 % is found.

Missing features and weaknesses
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - Model beside the RTL target runs
     - The full false-alarm, implementation-loss and capture runs (``make targets-false-alarm``,
       ``targets-loss-qpsk``, ``targets-loss-8psk``, ``targets-capture``) skip the reference model on their
       stimulus, because it takes about 0.2 s per window and 1.6 s per 2,048-symbol burst. Their model figures
       come from the reduced runs and from ``dv/model/measure``.
   * - SER intervals
     - The Wilson interval of a symbol error rate treats symbol errors as independent. A carrier slip makes
       every later error of its burst depend on it, so the true interval is wider than the one printed.
   * - Window-to-descriptor proof (``make formal-bc``)
     - Bounded model checking reaches depth 16, 13 cycles after reset at 4 carriers, which covers intake,
       validation and early flushes but no launched burst. The unbounded proof did not finish within 20
       minutes. The same properties run as assertions under random stimulus (6 seeds of 400,000 cycles) and in
       every simulation of burst control.
   * - Clock margin (``make synth``, ``make synth-units``)
     - The whole block meets 600 MHz at the slow corner with 63 ps to spare by the layout estimate of
       synthesis, on the timing unit's Gardner error times Ki. Units synthesized alone have less: the timing
       unit 4 ps, the output unit 1 ps, and the acquisition unit misses by 9 ps in its frequency estimator.
       Layout has not been run, so no routed slack exists.
   * - Place and route
     - ``make pnr`` and the netlist checks of a release are not built.
   * - Simulator runs of the tests
     - The top-level tests run in Verilator in CI. ``make sim-top`` runs them in the simulator but is not part
       of CI.
   * - Soft buffer size
     - The output unit keeps a 64-entry ring of real symbols with their positions and a 32-entry list of burst
       ends per carrier, about 97 kbit at 32 carriers against 40 kbit in the architecture's estimate.
   * - Carrier lock at the end of the preamble
     - The handoff check of the RTL takes the carrier lock as it stands at the last preamble symbol, the
       reference model as latched at the first lock. At 3 dB the lock metric crosses CR_LOCK back and forth,
       so a burst that locked once but not at its last preamble symbol is missed (CARRIER) by the RTL and
       found by the model. No test holds such a burst, and the documents do not yet say which rule holds.
   * - Carrier lock flag of a burst ended by the next launch
     - When the next burst's launch shares the end record of the burst before it, the carrier loop clears its
       context for the launch before the lock flag is taken, so by the RTL that burst's descriptor reports the
       loop unlocked. The testbench does not compare the flag with the model.
   * - Two windows ending in one clock
     - Windows of different carriers end in different slots, and burst control ends at most one
       window of a carrier per visit, so no test produces this case at the ports. The closest is
       in ``test-top-abutting_top``, where a 1-symbol window ends two visits after the 64-symbol
       window before it.
