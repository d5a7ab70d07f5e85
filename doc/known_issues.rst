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
     - The RTL finds 91.1 % of 1,000 bursts (Wilson interval 89.2 to 92.7 %) against 99 %, with the
       end-of-preamble rule of doc/units.rst. The reference model finds 92.0 % of the same bursts and 89.3 % of
       its own (``make test-model-detect-32``). 64- and 128-symbol preambles reach 99.7 % in the RTL. Before
       that rule the RTL found 72.2 % and 70.5 % in two runs. The misses are broken down below. The detector
       alone loses 4.7 % of the bursts, so no end-of-preamble rule can bring 32-symbol preambles to 99 % with
       the reset ETA table.
   * - Capture limit at 3 dB (``make targets-capture``)
     - At L = 64 and 3 dB the RTL finds every burst at +2.0 % and at -2.0 % and misses every burst at +-2.5 %
       with the frequency reason (200 bursts each), and the descriptor's frequency has 0.059 to 0.066 % RMS
       error against the 0.054 % of the architecture's budget. The found bursts at 2.0 % decode at SER 0.253
       and 0.239, above the 0.174 that theory allows 0.5 dB lower, which fails the decoding part of the
       check. At 10 dB every figure is met. With 32-symbol preambles, reported only, every burst at 2.0 % is
       found and every burst at 2.5 % missed at 10 dB, and at 3 dB 78.0 % and 75.5 % are found at +-2.0 % and
       5.5 % and 6.0 % at +-2.5 % (fine frequency 0.16 to 0.18 % RMS). Before the whole-preamble fit the RTL
       found 3.0 % of the 2.5 % bursts at L = 64 and 3 dB.
   * - Implementation loss of 8PSK without pilots (``make targets-loss-8psk``)
     - The RTL reaches SER 1.042e-2 (Wilson interval 1.031e-2 to 1.054e-2, 2,949,120 symbols, 1,440 bursts) at
       theory + 0.5 dB against 1e-2. With 1-symbol pilots every 16 symbols it reaches 1.016e-2 (interval
       0.997e-2 to 1.036e-2, 983,040 symbols), which the interval does not decide. On its own bursts the model
       reaches 1.01e-2 without pilots and 9.97e-3 with them (``make test-model-loss-8psk``). Before the
       end-of-preamble rule now in force the RTL reached 1.114e-2, with one burst of 1,440 that slipped by
       pi/4 early in its payload and kept the offset. QPSK meets the target in the RTL (SER 9.21e-4) and the
       model.

Detection misses by cause
-------------------------

Misses of ``make targets-detect`` at Es/N0 3 dB, 1,000 bursts per preamble length, in the RTL (from the
descriptor's reason) and in the reference model on the same bursts. A detector miss is a window without a
passing candidate (NO_PEAK).

====== ============= ======== ======== ======== ======== ======== ========= =====
L      Found         Detector Timing   Training Carrier  Capture  Ambiguity Total
====== ============= ======== ======== ======== ======== ======== ========= =====
32     RTL 91.1 %    47       0        24       15       2        1         89
32     model 92.0 %  50       0        10       18       2        0         80
64     RTL 99.7 %    0        0        0        0        0        3         3
64     model 99.8 %  0        0        0        0        0        2         2
128    RTL 99.7 %    0        0        0        0        0        3         3
128    model 99.7 %  0        0        0        0        0        3         3
====== ============= ======== ======== ======== ======== ======== ========= =====

At L = 32 the detector is now the largest cause, followed by the equalizer's training test, where the RTL
misses 14 more bursts than the model. The earlier rules (the lock at the last preamble symbol, the fit from
the first lock and 1/8-cycle ambiguity sectors) lost 152 bursts in the carrier lock, 35 in the capture check
and 19 in the ambiguity check on the same bursts. doc/units.rst gives the rule now in force and its measured
trade.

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
       allows 1 LSB, so its Q rail is 2 LSB beyond the bound. It is the last symbol delivered before the next
       burst cuts the burst, so it leaves with zeros in place of the interpolants after its strobe, while the
       model runs the burst uncut. The model with the zeroed window alone gives (18.4, 25.2), so the cut does
       not explain the whole difference.
   * - ``test-top-queue_min_lead_top``, ``test-top-queue_max_lead_top``
     - Shortest bursts (32-symbol preamble, 1 data symbol, 4-symbol guard) every 74 frames on four
       carriers: all 96 are found with their data symbol and ``tlast``, and 95 match the model. The last burst
       of carrier 16 (command 94) reports frequency -287 against the model's -239 (tolerance 8), and its soft
       value is (27, 31) against the model's (30.623, 29.036). Its carrier lock first asserts at preamble
       symbol 7 in the RTL and at symbol 11 in the model, where the RTL's lock metric is already lower after
       symbol 1 (53726 against 55875 in units of 2^-16), so the fine frequency is fitted over 25 symbols
       instead of 21. Both leads give the same result.
   * - ``test-top-isolation_c64_top``
     - Carrier 13's soft beats and descriptor are bit-identical alone and with all 63 neighbours busy. One
       soft value of a neighbour burst lies 2 LSB outside the bound: symbol 6 of command 95 (carrier 27) is
       (-20, -29) against the model's (-21.536, -28.355).
   * - ``test-targets-detect``
     - The reduced detection run (32 bursts per length) finds 90.6 % of 32-symbol preambles at 3 dB, as the
       model does on the same bursts, and every 64- and 128-symbol one. The full run's figures are above.
   * - ``test-targets-loss-8psk``
     - The reduced run's SER without pilots is 1.021e-2 over 49,152 symbols (Wilson interval 0.936e-2 to
       1.114e-2) against 1e-2, and the model's on the same bursts 9.95e-3. The run passes only when the
       interval shows the target met.
   * - ``test-targets-capture``
     - In the reduced run (4 bursts per point) at L = 64 and 3 dB every burst at +-2 % is found and every
       burst at +-2.5 % missed with the frequency reason, but the found bursts at +2 % decode at SER 0.43
       against 0.174 (the model 0.435 on the same bursts).

Missing features and weaknesses
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - CI time on two cores
     - ``.ci/run`` took 52 minutes on 8 cores and 213 minutes of processor time, so a 2-core machine needs at
       least about 107 minutes against the aim of 60. It was not run on two cores. Coverage reruns every bench
       with its own builds (19 minutes), the mutants 19 and ``make formal-bc-out`` 17.
   * - Model beside the RTL target runs
     - The full false-alarm, implementation-loss and capture runs (``make targets-false-alarm``,
       ``targets-loss-qpsk``, ``targets-loss-8psk``, ``targets-capture``) skip the reference model on their
       stimulus, because it takes about 0.2 s per window and 1.6 s per 2,048-symbol burst. Their model figures
       come from the reduced runs and from ``dv/model/measure``.
   * - SER intervals
     - The Wilson interval of a symbol error rate treats symbol errors as independent. A carrier slip makes
       every later error of its burst depend on it, so the true interval is wider than the one printed.
   * - Clock margin (``make synth``, ``make synth-units``)
     - The whole block meets 600 MHz at the slow corner with 23 ps to spare by the layout estimate of
       synthesis, on a feed-forward tap product of the equalizer (``u_eq/state_pipe[2][153]`` to
       ``u_eq/u_ffsum.ff_rr_reg[3][30]``). In the last ``make synth-units`` run, made on earlier RTL, nine
       of the ten units had less than 40 ps to spare, the acquisition and output units 0 ps. Each of those worst paths holds
       one multiply, one add or one select, and synthesis gives up slack for area on every path that meets
       the clock, so shorter logic does not raise the printed slack (doc/synthesis.rst). The wires of a unit
       layout can therefore take those paths past the clock. The unit layouts are listed under the layout
       entries below.
   * - Window-to-descriptor proof (``make formal-bc``, ``make formal-bc-out``)
     - Both proofs are bounded, at 4 carriers. Burst control alone reaches depth 16. Burst control with the
       output unit and free lanes between them reaches depth 17 with every input free, depth 30 with commands
       on one carrier and free lanes and sinks, and depth 52 with commands on one carrier, fair lanes and ready
       sinks. Depth 52 covers a found window from its command to its descriptor (first reached at step 48)
       but no second launch on that carrier, because the overlap rule puts the next peak at least
       2 (T - 1) + 8 samples after the previous one (72 frames, 288 cycles, at L = 32 and N = 1). k-induction
       at depth 6 fails its induction step on a state that reset cannot reach, and PDR was undecided after
       9 minutes 30 seconds (20 minutes with fair lanes). The window bound (96 cycles in the harness build) is
       checked only under random stimulus, where the longest time seen was 70 cycles. The same properties
       run as assertions under random stimulus and in every top-level test. The ``live`` task of ``dv/formal/bc``, which ``make
       formal-bc`` does not run, forces its descriptor sink ready only after a descriptor has waited two
       cycles. Burst control now releases a descriptor only while descriptor assembly is empty, so that task
       needs a sink that is ready within a bound by itself. It was not run.
   * - Layout of the output unit (``make pnr``)
     - The router leaves 412 violations, nearly all on M4 at the pins of 15 of the 24 ``fakeregfile_128x64``
       macros (soft ring and end records), so extraction refuses the layout and no routed slack is reported.
       Three layouts were made: 1,426 violations with the flow's macro placement and 2 um halos, 1,917 with
       5 um halos, and 412 with the macros set half an M5 track off their pins. Every other unit whose macros
       are of other shapes routes clean.
   * - Layout of the burst control unit (``make pnr``)
     - The input-port hold miss of the earlier layouts is gone. With the port clock of doc/synthesis.rst the
       worst input hold path has +48.4 ps at WC (``s_axis_cmd_tdata[91]`` to ``u_intake.i1_cmd_reg[91]``).
       The unit routes with no violation, is proved equivalent and meets setup at both corners (+2.0 ps at
       WC), but misses hold by 5.3 ps at BC from ``s_axis_cmd_tdata[4]`` to ``s_axis_cmd_tready``. The ready
       is a combinational function of the command's carrier field (``cnr_bc_intake``), so the path starts and
       ends on the port clock and must carry the whole width of its latency range (265 ps) as delay at the
       fast corner. Its clock tree also reached 414.8 ps at WC against the 330 ps late latency of that layout,
       so the range did not span it. The latencies of the unit are now set from that tree (85 to 420 ps),
       which widens what the path must carry to 335 ps, and the unit has not been laid out with them. Two
       layouts were made. The first was stopped at about 3,000 router violations, before the M3 pin rule.
   * - Port clock latency across corners (``make pnr``)
     - One set of constraints serves both corners, so the latency of the port clock is a range from the fast
       corner's earliest clock arrival to the slow corner's latest, and every check takes the worse end. An
       output port must then hold its data at the fast corner until the slow corner's latest arrival, and a
       path from an input port to an output port must carry the whole range as delay. This cost 10,978 hold
       buffers in burst control at clock tree synthesis and is behind every hold miss of the unit layouts.
       Constraints per corner would remove it, which one constraint file for both corners does not allow.
       The range of a unit that has not been laid out since its latencies were set is an estimate.
   * - Unit layouts on the RTL of commit 71e20bf (``make pnr``)
     - The ingest, carrier and timing units pass every check of ``pnr/check_layout.py``. Regs, mf, eq and
       acquisition route clean and are proved equivalent but miss hold at BC on an output port by 4.4 to
       13.9 ps (doc/synthesis.rst), and the acquisition unit also misses setup at WC on the input
       ``cfg_hist_shift`` through the history shift, by 15.6 ps in its first layout and 26.9 ps in its
       second. The latency range of the mf layout did not span its tree, and that of the first eq layout
       missed it by 5.2 ps at the early end while every slack was met. The replay unit was not laid out on
       this RTL, and ``make pnr-check`` fails on its missing reports and on those of the output unit.
       Units were given at most two layouts each.
   * - Simulator runs of the tests
     - The top-level tests run in Verilator in CI. ``make sim-top`` runs them in the simulator but is not part
       of CI.
   * - Soft buffer size
     - The output unit keeps a 64-entry ring of real symbols with their positions and a 32-entry list of burst
       ends per carrier, about 97 kbit at 32 carriers against 40 kbit in the architecture's estimate.
   * - Two windows ending in one clock
     - Windows of different carriers end in different slots, and burst control ends at most one
       window of a carrier per visit, so no test produces this case at the ports. The closest is
       in ``test-top-abutting_top``, where a 1-symbol window ends two visits after the 64-symbol
       window before it.
