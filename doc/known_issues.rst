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
       finds 70.8 % of the same bursts and 70.0 % of its own (``make test-model-detect-32``). 64- and 128-symbol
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
   * - 600 MHz at the slow corner (``make synth``)
     - The current RTL misses by 19 ps by the layout estimate of synthesis, on the product stage of the timing
       unit's differentiator (``u_timing/u_diff``). The first run, before the arrival estimator changes, met the
       clock with 2 ps to spare. Two attempts were made. Layout has not been run.
   * - Cover points (``make coverage``)
     - Line coverage of the RTL is 91.9 % and branch coverage 98.3 %, which meet 90 %. Five of the twelve
       cover points are never hit: a descriptor with the truncated bit, one with a slip count, a descriptor in
       the cycle after its burst's ``tlast`` beat, a register write and read to one address in one cycle, and a
       reset while soft symbols are offered. The top-level tests that fail end with a fatal error, after which
       the simulator writes no coverage data, so the back-to-back test adds no truncated descriptor.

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
   * - ``test-top-frequency_top``
     - At 3 dB and +2 % the RTL's fine frequency is 637 against the model's 697 (2^-16 cycles per sample,
       tolerance 8), and 20 soft values differ from the model by more than 1 LSB. The two fine-frequency
       estimators take different inputs: the RTL fits the loop phase plus the rotated centre sample, the model
       the loop phase plus the detector error.
   * - ``test-top-isolation_top``
     - Five soft values on carriers 17 and 22 differ from the model by 2 LSB. Carrier 13's outputs are
       bit-identical alone and with 31 busy neighbours, which is what the test compares.
   * - ``test-top-back_to_back_top``
     - Both back-to-back pairs are found with full counts and their ``tlast`` beats. The 4,096-symbol burst
       at 720 ppm (outside the specification's 100 ppm) reports frequency 156 against the model's 166
       (tolerance 8), and one of its soft values differs by 2 LSB.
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
   * - Place and route
     - ``make pnr`` and the netlist checks of a release are not built.
   * - Simulator runs of the tests
     - The top-level tests run in Verilator in CI. ``make sim-top`` runs them in the simulator but is not part
       of CI.
   * - Late window at the open search head
     - A window that ends late while it is the carrier's open search head still passes the evaluation head,
       which then reads a first-sample word that was not written for that window. No test shows a wrong
       descriptor from it.
   * - Soft buffer size
     - The output unit keeps a 64-entry ring of real symbols with their positions and a 32-entry list of burst
       ends per carrier, about 97 kbit at 32 carriers against 40 kbit in the architecture's estimate.
   * - Reads past the end of an array
     - The synthesis read check (``make elab``) warns of four indexed reads whose index can pass the end of
       the array: two gain tables in ``cnr_acq_est.v`` and the early context word and window padding in
       ``cnr_eq.v``. Simulation would give X there and a netlist any value. No test has shown a wrong result
       from them, and they are not yet clamped or sized to a power of two.
