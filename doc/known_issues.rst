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
     - 76.0 % of bursts found in the reference model against 99 %. Of the 72 misses in 300 bursts, 23 fail the
       carrier lock and 12 the capture check at the end of the 32-symbol preamble, and 19 have no peak. 64- and
       128-symbol preambles both reach 99.7 %.
   * - Capture limit at 3 dB (``make test-model-capture``)
     - At L = 64 and 3 dB, 0.5 % of bursts at +2.5 % and 2.5 % at -2.5 % are found instead of missed, because
       the fine frequency estimate has 0.080 to 0.105 % RMS error there. It fits the loop phase plus the detector
       error over the preamble symbols from the carrier lock on, not over the whole preamble. At 10 dB every
       burst at 2.5 % is missed and every burst at 2.0 % found.
   * - Implementation loss of 8PSK without pilots (``make test-model-loss-8psk``)
     - SER 1.01e-2 at theory + 0.5 dB against 1e-2 in the reference model (with 1-symbol pilots every 16
       symbols: 9.8e-3, met). QPSK meets the target with and without pilots.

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
   * - ``test-top-abutting_top``
     - The directed abutting windows on carrier 2 (64 then 4 symbols wide, preambles of 32 and 64
       symbols) match the model in arrival, frequency and soft symbols. On carrier 3 the second
       burst (128-symbol preamble, 1-symbol window after a 64-symbol one) peaks on its window's
       first candidate. The RTL reports fractional timing 0 there against the model's 45/128, so
       its arrival is 5/256 symbol off the model's (tolerance 4) and 18 soft values differ by
       2 LSB. ``test-top-window_edge_top`` shows the same fault without an abutting window.
   * - ``test-top-window_edge_top``
     - A peak on the first candidate of a window gets fractional timing 0 in the RTL, while the
       model takes the parabola through the candidate before the window (carriers 3 and 4, model
       45/128 for both). A peak on the last candidate, whose neighbour after the window is
       evaluated, matches the model (carrier 5).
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
       every simulation of burst control. Burst control now reads a descriptor out only while the release
       sink is ready, but the sink of the liveness task in dv/formal/bc is forced ready only after a
       descriptor has waited two cycles, so that task can hold every descriptor back and break its age
       bound. It needs a sink that is ready within a bound by itself, and it was not run.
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
