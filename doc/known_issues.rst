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
   * - Detection of 32-symbol preambles at 3 dB (``make test-model-detect-32``)
     - 89.3 % of bursts found in the reference model against 99 %. Of the 32 misses in 300 bursts, 19 have no
       peak, 9 end in training, 3 fail the carrier lock and 1 the capture check at the end of the 32-symbol
       preamble. Over 1,000 bursts (``make model-handoff``) the detector alone loses 7.2 % and the timing and
       training tests 2.4 %, so no end-of-preamble rule can bring 32-symbol preambles to 99 % with the reset
       ETA table. 64- and 128-symbol preambles are all found in 300 bursts each.
   * - Capture limit at 3 dB (``make test-model-capture``)
     - At L = 64 and 3 dB (200 bursts per point), 1 burst at -2.5 % is found instead of missed (SER 0.71), and
       at +2.5 % 3 bursts are missed for another reason than frequency (no peak, training and ambiguity). At
       2.0 % one burst of each sign is missed, at +2.0 % in training and at -2.0 % by the capture check. The
       fine frequency is fitted over the whole preamble and has 0.064 to 0.076 % RMS error there, against the
       0.054 % that the architecture's budget expects at the bound. At 10 dB every burst at 2.5 % is missed
       and every burst at 2.0 % found.
   * - Implementation loss of 8PSK without pilots (``make test-model-loss-8psk``)
     - SER 1.01e-2 at theory + 0.5 dB against 1e-2 in the reference model (with 1-symbol pilots every 16
       symbols: 9.8e-3, met). QPSK meets the target with and without pilots.
   * - Cover points (``make coverage``)
     - Line coverage of the RTL is 91.9 % and branch coverage 98.3 %, which meet 90 %. Five of the twelve
       cover points are never hit: a descriptor with the truncated bit, one with a slip count, a descriptor in
       the cycle after its burst's ``tlast`` beat, a register write and read to one address in one cycle, and a
       reset while soft symbols are offered. The top-level tests that fail end with a fatal error, after which
       the simulator writes no coverage data, so the back-to-back test adds no truncated descriptor.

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
       the bound: symbol 4092 is (16, 26) against the model's (17.264, 22.944), whose rounded value (17, 23)
       allows 1 LSB, so its Q rail is 2 LSB beyond the bound.

Missing features and weaknesses
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - Top-level RTL runs of the targets
     - The arrival time over 2,000 bursts, detection per preamble length, the false-alarm count and the
       implementation loss are measured in the reference model. In the RTL, the timing unit bench measures the
       arrival time with its own stimulus and the acquisition unit bench counts false detections. No
       top-level RTL run of these targets exists yet.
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
   * - Reads past the end of an array
     - The synthesis read check (``make elab``) warns of two indexed reads whose index can pass the end of
       the array: the early context word and window padding in ``cnr_eq.v``. Simulation would give X there
       and a netlist any value. No test has shown a wrong result from them, and they are not yet clamped or
       sized to a power of two.
