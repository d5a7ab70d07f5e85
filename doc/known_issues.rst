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
     - 70.0 % of bursts found in the reference model against 99 %. Most misses fail the carrier lock or the
       capture check at the end of a 32-symbol preamble. 64- and 128-symbol preambles reach 99.7 % and 100 %.
   * - Capture limit at 3 dB (``make test-model-capture``)
     - At L = 64 and 3 dB, 0.5 % of bursts at +2.5 % and 2.5 % at -2.5 % are found instead of missed, because
       the fine frequency estimate from the loop's phase has 0.09 to 0.12 % RMS error there. At 10 dB every
       burst at 2.5 % is missed and every burst at 2.0 % found.
   * - Implementation loss of 8PSK without pilots (``make test-model-loss-8psk``)
     - SER 1.01e-2 at theory + 0.5 dB against 1e-2 in the reference model (with 1-symbol pilots every 16
       symbols: 9.8e-3, met). QPSK meets the target with and without pilots.
   * - 600 MHz at the slow corner (``make synth``)
     - The current RTL misses by 19 ps by the layout estimate of synthesis, on the product stage of the timing
       unit's differentiator (``u_timing/u_diff``). The first run, before the arrival estimator changes, met the
       clock with 2 ps to spare. Two attempts were made. The timing unit laid out alone meets the clock after
       routing (+102.7 ps at the slow corner, ``make pnr``).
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
   * - Layout of the output unit (``make pnr``)
     - The router leaves 412 violations, nearly all on M4 at the pins of 15 of the 24 ``fakeregfile_128x64``
       macros (soft ring and end records), so extraction refuses the layout and no routed slack is reported.
       Three layouts were made: 1,426 violations with the flow's macro placement and 2 um halos, 1,917 with
       5 um halos, and 412 with the macros set half an M5 track off their pins. Every other unit whose macros
       are of other shapes routes clean.
   * - Hold in the burst control unit (``make pnr``)
     - The unit routes with no violation and meets setup (+2.1 ps at WC), but misses hold by 134.7 ps at
       WC and 109.4 ps at BC, on paths from its input ports, whose minimum delay of 0 meets a hold
       requirement of 387 ps at WC behind the clock tree. The worst runs from ``counter_offset[23]`` to
       ``u_intake.i2_start_low_reg[24]``. Hold repair inserted 13,863 buffers and then stopped at its
       buffer limit and at the setup cost of fixes in rows that were already full. Two layouts were
       made. The first, before the macros were set off the M5 grid, left 3,624 router violations at its
       ``fakeregfile_128x64`` macros.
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
