Known issues
============

Every failing test, missed target and missing feature is listed here with its reason. A failing test named in
``dv/known_failures.txt`` still runs in ``make test`` or ``make signoff`` and is reported. Its entry there names
the failing check lines of its output, and its failure is excused only when the test ran to its end with
exactly those lines failing. The figures name the make target that measured them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Status
   * - Detection of 32-symbol preambles at 3 dB (``make targets-detect`` on commit a12ce48)
     - The RTL finds 85.8 % of 1,000 bursts (83.50 to 87.83 %), with 52 misses at the detector, 13 in
       training, 17 in the carrier lock and 60 at the capture check, and the model 85.7 % of the same bursts.
       64- and 128-symbol preambles reach 100 % and 99.6 %. With offsets uniform over +-2 % and 128 data
       symbols the decoding screen finds 84.52 % of 6,144 bursts (83.60 to 85.40 %), 397 of the misses at the
       capture check (``make targets-capture-decode``, a12ce48). The two requirements that meet here cannot both
       hold at L = 32 and 3 dB: the preamble's estimate spreads by 52.5 units, so 2.0 % and 2.5 % of the symbol
       rate (655 and 819 units) lie 3.1 standard deviations apart, and a limit that keeps bursts at 2.5 %
       missed at four standard deviations (609 units, the guard of a class at 3 dB) turns away bursts near the
       edge of +-2 %. The guard keeps the 2.5 % rule (doc/units.rst, End-of-preamble checks). This figure is
       therefore below 99 % and below the 92.4 % that the RTL of commit b9b4439 reached with no guard, when
       about one burst in 25 at 2.5 % was found. The detector alone passes about 95 % of these bursts at the
       reset eta_4 (Detection bound at L = 32, below).
   * - Detection of 40-symbol preambles at 3 dB (``make targets-capture-decode SCREEN_PREAMBLE=40`` on commit
       a12ce48)
     - With offsets uniform over +-2 % and 128 data symbols the RTL finds 96.78 % of 6,144 bursts at L = 40
       (96.31 to 97.19 %), with 70 misses at the capture check, 57 in training, 45 at the detector, 17 in the
       carrier lock and 9 in timing or ambiguity. The guard of a class at 3 dB is 68 units there (limit 669),
       four standard deviations of the 37.6-unit estimate inside 2.5 %. From L = 48 on every length reaches
       99 % (``SCREEN_PREAMBLE=48``: 99.27 % of 6,144; ``mixed``: 99.17 to 100 % at each length from 48 to
       128, 434 to 498 bursts a length). The detection figure of the requirements is measured at L = 32, 64
       and 128 (``make targets-detect``).
   * - Decoding at the capture limit, 3 dB (``make targets-capture`` on commit 722c04a)
     - The capture check's rule that every burst at +-2.5 % is missed holds. On the RTL of commit 722c04a the
       screen at the requirements' corner (QPSK, L = 64, N = 128, 3 dB, all 32 carriers, +-100 ppm) finds none
       of 15,360 bursts at each sign of 2.5 % and misses 15,317 and 15,315 with the frequency reason, the rest
       in timing, training or the detector (``make targets-capture-beyond``), and finds 99.48 and 99.58 % of
       3,072 bursts at +2.0 and -2.0 % (``make targets-capture-limit``). The guard is zero at L = 64, so these
       outcomes are those of the present RTL as well. The descriptor's frequency has 0.056 % RMS error there
       against the 0.054 % of the architecture's budget. The decoding part of the check fails: the found
       bursts at 2.0 % decode at SER 0.214 and 0.213 in that screen, and 0.240 and 0.225 in ``make
       targets-capture`` (200 bursts a point), above the 0.174 that theory allows 0.5 dB lower, because about
       5 % of them lose the phase in the payload (Decoding at 3 dB with short preambles, below). With the true
       frequency loaded at the end of the preamble the model's SER is 0.175 to 0.181. No setting of the
       tracking gains reached the rule (best 0.219). At 10 dB every figure is met.
   * - Capture at +-2.0 % with short preambles (``make targets-capture-limit SCREEN_PREAMBLE=32
       SCREEN_LEVEL=10`` on commit a12ce48)
     - The requirements ask for bursts at the +-2 % capture limit to be found and at 2.5 % to be missed, and
       name no preamble length. Below L = 48 the two cannot both hold. At 3 dB the estimate spreads too far
       (Detection of 32-symbol preambles, above). At higher Es/N0 the guard must assume the lowest Es/N0 that
       the preamble's class admits, because at L = 32 the class of a burst at 3.7 dB reaches 6 with probability
       1e-4 and the class of a 10 dB burst lies as low as 6 and 7. At L = 32 and 10 dB the RTL finds 1,515 and
       1,557 of 3,072 bursts at +2.0 and -2.0 % (49.3 and 50.7 %), every other one missed with the frequency
       reason, against the 99 % that the screen asks at 10 dB, and ``test-top-capture_limit_l32_10db_top``
       fails on four such bursts (Failing tests). The guard lets no burst at 2.5 % through: none found of
       30,720 at each of L = 32 at 5, 7 and 10 dB and L = 40 at 7 dB (interval 0 to 1.20e-4 each, ``make
       targets-capture-beyond`` with ``SCREEN_PREAMBLE`` 32 or 40 and ``SCREEN_LEVEL`` 5, 7 or 10, 7 dB at
       L = 32 on commit a12ce48, the others on the RTL of commit faf1304, whose guard is the present one).
       Exactly 2.0 % at L = 40 to 56 was not run on this RTL.
   * - Decoding at 3 dB with short preambles (``make targets-capture-decode`` with ``SCREEN_PREAMBLE`` 32, 40
       and ``mixed``, commit a12ce48)
     - Found bursts inside +-2 % do not all decode at short preambles and 3 dB. The payload's decision-directed
       loop holds a residual frequency of about 28 units in 98 % of QPSK payloads at 3 dB (``make
       model-hold``), while the preamble's estimate errs by 52.5 units RMS at L = 32. No gain schedule or
       soft-decision detector tried in the model held much more without noise-driven slips. With offsets
       uniform over +-2 % the RTL finds 5,193 of 6,144 bursts at L = 32 and 3 dB, and 1,775 of them (34 %)
       decode at an SER above 0.4 (the noise alone gives about 0.2), 1,229 of 5,946 at L = 40 (21 %). With
       every length drawn in turn the share is 35 % at L = 32, 21 % at 40, 11 % at 48, 8.4 % at 56 and 3.6 %
       at 64. None of these bursts has the clock flag set, so the descriptor does not vouch for their data:
       at 3 dB no QPSK burst of any length reaches Q_HOLD in these screens.
   * - Implementation loss of 8PSK without pilots (``make targets-loss-8psk`` on commit 45d6b18)
     - On the RTL of commit 45d6b18 the RTL reaches SER 9.889e-3 (9.776e-3 to 1.000e-2, 2,949,120 symbols),
       still undecided and the best figure after two attempts, and 9.648e-3 with 1-symbol pilots. On the RTL
       of release 1.1 (commit 8625b9f) it reached 9.918e-3 (9.805e-3 to 1.003e-2). On commit b9b4439: the RTL reaches SER 9.947e-3 (Wilson interval 9.834e-3 to 1.006e-2,
       2,949,120 symbols, 1,440 bursts) at theory + 0.5 dB against 1e-2, which the interval does not decide,
       so the full run fails as undecided. With 1-symbol pilots every 16 symbols it reaches 9.724e-3 (interval
       9.532e-3 to 9.920e-3, 983,040 symbols), below the target. Commit ffb0655 gave the same figures. The
       same run with the model on (``run_targets.py --full --model on loss-8psk`` on commit 84a6c60, the RTL of
       b9b4439, 24 minutes) gives the model 9.804e-3 on the same bursts, whose interval (9.69e-3 to
       9.92e-3) lies below the target, and 9.559e-3 with pilots, so the RTL makes 1.5 % more errors than the
       model. Its comparison with the model found 684 explained differences, 3 bursts whose later decisions
       agree at 95.2 to 98.8 %, and 2 soft values 2 LSB from the model's with no differing decision. On the
       24 bursts of the reduced run (``make test-targets-loss-8psk``) the RTL reaches 9.786e-3 and the model
       9.460e-3. On bursts of its own the model reaches 9.27e-3 (``make test-model-loss-8psk``, 40 bursts) and
       9.41e-3, 0.43 dB (interval 9.20e-3 to 9.62e-3, 400 bursts, the loss script of ``make model-full``). The
       second attempt is the decision-directed step of 2^-9 with the feedback step at twice it, which took the
       model from SER 9.97e-3 to 9.44e-3 on 400 bursts (doc/model.rst, loss budget). The first attempt, the
       same steps, was taken out because ``test-top-frequency_top`` failed on a decision 0.055 soft LSB from its
       boundary. The testbench now treats such a decision as an explained difference (doc/model.rst,
       soft-symbol error bound), and on the current RTL and model that test has no differing decision. With
       the earlier steps (2^-8, feedback step half of it) the RTL reached 1.043e-2 (interval 1.032e-2 to
       1.055e-2) on commit eddac5e. QPSK meets the target in the RTL and the model. The model's loss budget
       (``make model-loss-budget``) puts 0.13 dB of the 8PSK loss in the equalizer and 0.08 dB in the carrier
       loop with the present steps, and 0.17 dB remains with timing, carrier and taps ideal.

Detection misses by cause
-------------------------

Misses of ``make targets-detect`` on commit b9b4439 at Es/N0 3 dB, 1,000 bursts per preamble length, in the
RTL (from the descriptor's reason) and in the reference model on the same bursts. A detector miss is a window
without a passing candidate (NO_PEAK).

====== ============= ======== ======== ======== ======== ======== ========= =====
L      Found         Detector Timing   Training Carrier  Capture  Ambiguity Total
====== ============= ======== ======== ======== ======== ======== ========= =====
32     RTL 92.4 %    47       0        10       17       2        0         76
32     model 92.3 %  47       0        10       18       2        0         77
64     RTL 99.8 %    0        0        0        0        0        2         2
64     model 99.8 %  0        0        0        0        0        2         2
128    RTL 99.7 %    0        0        0        0        0        3         3
128    model 99.7 %  0        0        0        0        0        3         3
====== ============= ======== ======== ======== ======== ======== ========= =====

At L = 32 the detector is the largest cause, followed by the carrier lock and the equalizer's training test.
The RTL and the model now differ on one burst (software tag 2171), which the RTL finds and the model misses
in the carrier lock, whose lock symbols differ. On commit eddac5e, and on commit ffb0655 with the present
equalizer steps, the RTL missed 23 bursts in training where the model missed 10. The equalizer decided the
end-of-preamble tracking check when it emitted the last preamble symbol, before that symbol's own error power
was known, while doc/units.rst and the model let the last preamble symbol end training. The 13 bursts that
differed had their training end at symbol 31 in the model, 12 of them after a timing lock at symbol 31, so
that symbol was their only chance. The carrier unit now takes the check, with the equalizer's trained flag
after the symbol's update. ``test-top-training_end_top`` replays the 13 bursts, and the case ``lastlock`` of
``make test-carrier`` runs a 20 dB burst whose equalizer receives its last preamble symbol as the first in
the training state, which the earlier RTL missed with reason TRAINING. The earlier rules (the lock at the last preamble symbol, the fit from
the first lock and 1/8-cycle ambiguity sectors) lost 152 bursts in the carrier lock, 35 in the capture check
and 19 in the ambiguity check on the same bursts. doc/units.rst gives the rule now in force and its measured
trade.

Detection bound at L = 32
-------------------------

``make model-detect-bound`` evaluates the specified test S >= eta_4 8 E with the reset eta_4 (0.53871) on
20,000 QPSK bursts per case at Es/N0 3 dB and roll-off 0.25, with the same bursts and noise in every case.
Each burst sends the preamble of its carrier, and the carriers share the bursts evenly. A
burst counts as detected when a candidate within one sample of its true position passes, so the window search
and the estimators play no part. The conditions are switched on separately: the sampling phase (arrival
uniform over a sample, against the pulse peak on a sample), the frequency offset (uniform over +-2 % of the
symbol rate, with +-100 ppm) and the signal energy in E (E of the received samples, against E of the noise
samples alone with the same S). Under noise alone both forms of E are equal, so every case has the same
false-alarm point. The last column adds candidates halfway between the two sample phases (``--halfway``).
Intervals are Wilson 95 % intervals.

======================================= ======================== ========================
Case                                    Sample candidates        With halfway candidates
======================================= ======================== ========================
ideal                                   100 % (99.98 to 100)     100 % (99.98 to 100)
sampling phase                          100 % (99.98 to 100)     100 % (99.98 to 100)
frequency                               100 % (99.98 to 100)     100 % (99.98 to 100)
signal energy in E                      99.76 % (99.68 to 99.82) 99.76 % (99.68 to 99.82)
sampling phase and frequency            100 % (99.98 to 100)     100 % (99.98 to 100)
energy in E and sampling phase          97.44 % (97.21 to 97.65) 99.37 % (99.25 to 99.47)
energy in E and frequency               99.19 % (99.06 to 99.31) 99.19 % (99.06 to 99.31)
all three, floating point               94.83 % (94.51 to 95.12) 98.37 % (98.18 to 98.53)
all three, 6-bit history                95.06 % (94.76 to 95.36) 98.43 % (98.25 to 98.60)
======================================= ======================== ========================

No condition alone costs more than 0.24 %, and the sampling phase and the frequency offset cost nothing while
E holds the noise only. The loss arises through E. At the peak S / (8 E) tends to (A^2 + N0 / 8) / (A^2 + N0),
which is 0.71 at 3 dB against eta_4 = 0.539, and the part of the signal that S loses to an off-peak sample or
to the phase turn inside a segment stays in E. With the signal in E, the sampling phase costs 2.6 points, the
frequency offset 0.8 and the two together 5.2, so the sampling phase is the largest part. Sampled at the pulse
peak, the statistic still reaches only 99.19 % (99.06 to 99.31 %) over +-2 %. No placement of the candidates
can therefore take the detector alone above about 99 % at the reset eta_4, and the misses after the detector
come on top.

The pass rate depends on the preamble. With ``detection_bound.py --bursts 2000 --carrier`` 0 to 31, which
sends one carrier's preamble, the specified statistic passes 91.3 to 96.5 % per carrier, 94.6 % over all
64,000 bursts in floating point and 95.0 % with the 6-bit history. Carrier 5, the second lowest, passes
92.80 % and 93.28 % in the last two cases with ``--carrier 5`` at 20,000 bursts. Off the pulse peak a
symbol's neighbours leak into S with the sign of the preamble's lag-1 autocorrelation, and the preambles are
chosen for negative lag-1 autocorrelation (arrival gain), so the three preambles with the most negative sum
within the segments (-14) pass 92.4 % on average and the two with the least negative (-4) pass 95.8 %. The
RTL's detector passes 95.3 % of the 1,000 bursts of ``make targets-detect``, which use the preambles of all
32 carriers, and the model 95.3 % of the same bursts.

Misses after the detector
~~~~~~~~~~~~~~~~~~~~~~~~~

``make model-handoff-split`` runs 2,000 bursts of the detection figure (QPSK, L = 32, 3 dB, 16 data symbols,
preambles of all 32 carriers) through the model and sorts the located bursts by outcome, by the Es/N0 that
acquisition measures at the peak (A^2 against E / L - A^2) and by whether the payload decodes. A burst decodes when its payload SER is at
most 0.174, the QPSK SER of theory at 2.5 dB that the capture figure uses, which with 16 data symbols means at
most 2 errors. The payload runs through the same loops whatever the handoff checks decide, so a missed burst
has the SER it would have had if it had been let through. Each cell gives decoding bursts over bursts.

========== ====== ====== ===== ======= ======= ======= ======= ======= =======
Outcome    Bursts Decode SER   < 1 dB  1-2 dB  2-3 dB  3-4 dB  4-5 dB  >= 5 dB
========== ====== ====== ===== ======= ======= ======= ======= ======= =======
found      1813   640    0.215 150/423 177/498 170/498 101/277 34/96   8/21
training   33     3      0.498 0/10    2/11    0/6     1/4     0/2     0/0
carrier    37     9      0.277 4/17    2/10    1/5     2/4     0/1     0/0
frequency  5      2      0.275 1/3     0/0     0/1     1/1     0/0     0/0
ambiguity  2      0      0.469 0/1     0/0     0/1     0/0     0/0     0/0
========== ====== ====== ===== ======= ======= ======= ======= ======= =======

The bursts missed in training or carrier lock decode at SER 0.498 and 0.277, against 0.215 for the found
bursts, and 12 of 70 meet the rule against 35 % of the found bursts. Their measured Es/N0 lies lower (27 of
70 below 1 dB against 23 % of the found bursts), but the found bursts spread over the same range, from below
1 dB to above 5 dB, because at L = 32 the estimate has a spread of several dB. A lock criterion scaled by that
estimate cannot tell the two groups apart, and it could recover at most the 12 decoding bursts (0.6 % of the
bursts), so it was not pursued. The detection figure itself does not ask the payload to decode, so by that
figure such a criterion could add at most the 70 bursts missed in training or carrier lock (3.5 %), which
still leaves 32-symbol preambles at 94.2 % in the model (1,883 of these 2,000 bursts).

Candidates halfway between the sample phases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model's search option ``halfway_candidates`` adds, between candidates m and m + 1, a point whose samples
are the means of the two sample phases, tested with the same eta_K. A passing halfway point lets the
neighbour with the larger S pass, so the peak, its neighbours and the estimators stay on the sample grid.
It is aimed at the sampling phase, the largest part above, and the model measured it with ``--halfway`` on
the detection, false-alarm and handoff scripts.

========================================= ======================== ========================
Model figure                              Sample candidates        With halfway candidates
========================================= ======================== ========================
found at L = 32 / 64 / 128, 300 bursts    93.3 / 100 / 100 %       95.3 / 100 / 100 %
passing at L = 32, 2,000 bursts           95.00 %                  98.30 %
found at L = 32, 2,000 bursts             91.75 % (90.5 to 92.9)   94.85 % (93.8 to 95.7)
no peak / training / carrier, L = 32      100 / 30 / 26            34 / 33 / 26
timing / frequency / ambiguity, L = 32    1 / 5 / 3                1 / 6 / 3
found bursts that decode, L = 32          640 of 1,813             660 of 1,873
law's 1e-3 point, 10^6 positions          940 to 1,058 per 1,000   1,133 to 1,196 per 1,000
1e-4 / 1e-5 / 1e-6 / eta_4, 10^7, L = 32  933 / 85 / 5 / 0         1,127 / 102 / 6 / 0
1e-4 / 1e-5 / 1e-6 / eta_8, 10^7, L = 64  1,036 / 93 / 10 / 5      1,242 / 116 / 13 / 5
========================================= ======================== ========================

The first row is ``make test-model-detect-32``, ``-64`` and ``-128`` and the next four are ``detection.py
--bursts 2000 --preambles 32``, each with and without ``--halfway``. The decoding row is ``make
model-handoff-split`` with the rule above, and ``handoff_split.py --halfway``. These rows send the preambles
of all 32 carriers. The false-alarm rows are ``make test-model-false-alarm`` (both noise levels, every
length) and ``false_alarm.py --tail --positions 10000000 --preambles 32 64 --noise 64``,
which gives the exceedances at the Beta law's 1e-4, 1e-5 and 1e-6 points and at the reset eta_K.

The halfway points recover most of the sampling-phase loss, and the bursts they add decode nearly as often as
the others (20 of 60 against 35 %), but 32-symbol preambles stay at 94.85 % in the model, well short of 99 %. They also make false alarms
more likely than the sample candidates alone, by 20 to 25 % at the Beta(K, 7K) law's 1e-4 and 1e-5 points
(1,127 against 933 and 102 against 85 at L = 32, 1,242 against 1,036 and 116 against 93 at L = 64). Against
the law itself, from which the ETA table is computed, the halfway form gave 1,133 to 1,196 exceedances per
1,000 expected at its 1e-3 point, 1,127 and 1,242 per 1,000 at its 1e-4 point and 102 and 116 per 100 at
its 1e-5 point, at L = 32 and 64. At the reset eta_K the 10^7 positions hold too few exceedances to decide
(0 at L = 32 and 5 at L = 64 in both forms). A rise of 20 % on the law's 3e-7 would give about 3.6e-7, above
the design point of 3e-7, and keeping 3e-7 would need larger eta_K than the reset values. The false-alarm
point is fixed, so the RTL keeps its candidates on the sample grid.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``test-targets-detect``
     - The reduced detection run (32 bursts per length) fails the L = 32 check, as the model does on the same
       bursts, and finds every 64- and 128-symbol burst. The full run's figures are above.
   * - ``test-top-training_end_top``
     - The 13 bursts of the full detection run (QPSK, L = 32, 3 dB) that the model trains on their last
       preamble symbol, written by ``dv/targets/extract_case.py`` with every earlier burst of their carriers
       (443 bursts on 11 carriers). The RTL gives each of the 13, and every other burst, the model's outcome.
       11 of the bursts end missed with the frequency reason. The test fails on 19
       arrivals that lie 17 to 33/256 symbol from the truth against the bench's tolerance of 16, where the
       model's lie as far from the truth and the RTL's within 4/256 of the model's, and on one burst (command
       49, carrier 16) that the RTL seeds in another carrier sector than the model, which gives 15 soft values
       outside the bound. The scoreboard counts 34 failures.
   * - ``test-targets-capture``
     - In the reduced run (4 bursts per point) at L = 64 and 3 dB every burst at +-2 % is found and every
       burst at +-2.5 % missed with the frequency reason, but the found bursts decode at SER 0.354 at +2 % and
       0.309 at -2 % against 0.174 (the model 0.331 and 0.317 on the same bursts), which fails the two SER
       checks at 3 dB. Decoding at the capture limit, above, gives the cause.
   * - ``test-top-capture_limit_l32_10db_top``
     - Four QPSK bursts at +-2.0 % with L = 32 at 10 dB, which the test expects found, estimate 666 to 702
       units at Es/N0 classes 6 and 7, above the limits of 625 and 649 that the guard leaves at those
       classes, so the RTL and the model both miss them with the frequency reason (8 mismatches, 4 of them
       unexplained by a differing decision). Capture at +-2.0 % with short preambles, above, gives the cause.
   * - ``test-model-detect-32``
     - The model finds 84.3 % of 300 bursts with 32-symbol preambles at 3 dB, over the preambles of all 32
       carriers, against 99 %. Detection of 32-symbol preambles, above, gives the cause.
   * - ``test-model-bound``
     - One 8PSK burst at 14 dB with the echo differs by up to 2.33 soft LSB between the float and the rounded
       model, over the 1.0 LSB bound, and not every burst of that case takes the same decisions in both
       (0.967 in the same-decisions column). The other three cases stay within 0.59 LSB. The differing lock
       or sector decisions behind this were not traced.

Missing features and weaknesses
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - Decoder bank: chain test
     - The chain test that connects ``cnr_rx`` to ``cnr_ldpc`` and checks decoded bits against the generator's
       information bits is not built.
   * - Decoder bank: RTL against the model at the operating points
     - ``make ldpc-targets`` (the RTL against the bit-exact model on 1,000 codewords of every code, with the
       throughput and latency runs) exists but was not run. Its Eb/N0 is the top of the model's range for each
       rate, not a measured point of FER 10^-3.
   * - Mutant proofs under input rules
     - Rows M84, M100 and M101 are proved equivalent by SymbiYosys miters at 4 carriers that assume input
       rules of the carrier unit (record spacing, labels only after a record, a launch before a preamble
       symbol since reset). The rules are concurrent assertions in the carrier checkers and hold in every
       bench and top-level test, but no proof shows that the units ahead obey them. M100's and M101's miters
       compare the class sums of the records that the status stage uses, not every port, and M100's step
       from those sums to the unit's ports is argued from the RTL text (dv/mutants/README.rst). M72 is proved
       for the standard reading of an out-of-range index, which Verilator cuts to one bit.
   * - Mutant rows that leave on width warnings
     - Rows M43, M47, M87, M96, M99 and M102 widen a replication and left the table because the benches'
       ``-Wall`` stops on the width warnings, so their copies do not build. Their faults were not run with the
       warnings allowed, so whether they would survive is unknown.
   * - Decoder bank: coverage
     - ``make coverage`` reports the lines and branches of every file under ``rtl/``, the decoder's with the
       demodulator's, and gives no separate figure for the decoder's RTL. The decoder's cover points
       (``dv/tb_ldpc/tb_ldpc_cover.sv``) are not in the coverage report.
   * - Decoder bank: proofs
     - The bank's proofs are bounded (dv/formal/ldpc_bank/README.rst gives the depths), and they end before a
       slot returns or a codeword is decoded, so slot return and the dispatch bound are checked in simulation
       only. An unbounded attempt with PDR was undecided after 12 minutes. The engine's shifter check is a
       bounded run of depth 3, which covers every input because the output depends only on the inputs of two
       cycles before. The bank's and the engine's concurrent assertions ran in Verilator, not in the
       simulator of the team's flow.
   * - Decoder bank: memories
     - The engine's check message RAM (73.7 kbit) and layer queue (56 kbit) are larger than the architecture's
       estimates of about 40 and 17 kbit (doc/ldpc_units.rst). Neither the engine nor the whole decoder was
       laid out.
   * - Decoder bank: MAX_ITER in the model
     - The model applies a new MAX_ITER to codewords completed after the write, where the specification and
       the RTL sample it when a run is dispatched. The bench writes MAX_ITER only while STATUS reads idle, so
       the tests cannot see the difference, and a test that changed it in mid-traffic would disagree.
   * - Decoder bank: status behind data
     - A codeword's status beat never waits on the data sink, but a later codeword's status beat can wait until
       an earlier codeword's data packet has been taken (doc/ldpc_interface.rst). A status sink that also
       holds the data sink's progress therefore stalls the status port.
   * - Model beside the RTL target runs
     - The full false-alarm, implementation-loss and capture runs (``make targets-false-alarm``,
       ``targets-loss-qpsk``, ``targets-loss-8psk``, ``targets-capture``) skip the reference model on their
       stimulus, because it takes about 0.2 s per window and 1.6 s per 2,048-symbol burst. Their model figures
       come from the reduced runs and from ``dv/model/measure``.
   * - SER intervals
     - The Wilson interval of a symbol error rate treats symbol errors as independent. A carrier slip makes
       every later error of its burst depend on it, so the true interval is wider than the one printed.
   * - Clock margin (``make synth``)
     - The whole block meets 600 MHz with +18 ps by the layout estimate of synthesis on the RTL of commit
       a12ce48, which times every path, the reset included, with the worst path in the equalizer's
       feed-forward sum. The margin is thin, and it moves with changes anywhere in the block, because synthesis
       gives up slack for area on every path that meets the clock (doc/synthesis.rst). The wires of a unit
       layout can take such paths past the clock, but every unit layout meets setup at WC, by +48.4 ps at
       least (carrier, commit a12ce48).
   * - Window-to-descriptor proof (``make formal-bc``, ``make formal-bc-out``)
     - Both proofs are bounded, at 4 carriers. Burst control alone reaches depth 16. Burst control with the
       output unit and free lanes between them reaches depth 17 with every input free, depth 30 with commands
       on one carrier and free lanes and sinks, and depth 56 with commands on one carrier, fair lanes and
       ready sinks. Depth 56 covers a found window from its command to its descriptor (first reached at step
       52) but no second launch on that carrier. Without a flush the overlap rule puts the next peak at least
       2 (T - 1) + 9 samples after the previous one (73 frames, 292 cycles, at L = 32 and N = 1). A flush
       clears that history, but the ``next`` task of ``dv/formal/bc_out`` found no second launch on one
       carrier after a flush up to step 61 of a bounded run, past the depth of 56 to which properties hold. An
       unbounded proof with commands on one carrier was attempted by k-induction at depth 6 with strengthening
       invariants, which tie the checkers' shadows and windows to burst control's queue occupancy, range queue
       and release register and to the descriptor held in the output unit. The base case passes and the
       induction step fails on p_rel_stream from a state that reset cannot reach: burst control releases a
       descriptor of carrier 2 with count 4,096 that does not match the oldest closed soft stream the window
       checker holds for that carrier. Excluding it needs invariants between each queue entry's status word,
       the symbols still held in the output unit's soft ring and end list, and the checker's closed streams,
       which no checker states. PDR was undecided after 9 minutes 30 seconds (20 minutes with fair lanes),
       before these invariants were added. The window bound (96 cycles in the harness build) is checked only
       under random stimulus, where the longest time seen in the last ``make formal-bc-out`` was 85 cycles. The reach, next,
       prove, pdr and live tasks were not run again with the markers. The same properties and invariants
       run as assertions under random stimulus and in every top-level test. The ``live`` task of
       ``dv/formal/bc``, which ``make formal-bc`` does not run, has a descriptor sink that is ready at least
       every third cycle. With the invariants it was stopped undecided after 38 minutes at PDR frame 34, with 9
       of its 21 assertions proved, f_no_extra, f_no_overflow and the queue occupancy invariant among them, and
       the age bound f_within_bound still open.
   * - Unit layouts (``make pnr``)
     - Each unit passes every check of ``pnr/check_layout.py`` on the RTL that it has now: the carrier unit on
       that of commit a12ce48, the timing unit on 722c04a, the acq and eq units on 8d1c0bf and the other six
       on the RTL of release 1.1 (commit 98a93d7). The ten were not laid out together in one tree, so ``make
       pnr-check``, which needs the reports of every unit, has not been run over this set (doc/synthesis.rst).
   * - Port budgets at a register of the unit
     - Each unit is laid out alone, with its port delays taken against the clock at one of its own registers,
       which stands for the register of the neighbouring unit. The clock tree of the whole block, and the skew
       between the trees of two units, is not laid out, so a port path between units is timed on the
       assumption that the far register sees the clock as the reference register does.
   * - CI time on two cores
     - ``.ci/run`` on a clean clone of commit 67fa83a, run on two cores of an 8-core machine with nothing else
       running, passed in 115 minutes against the 80 allowed on two cores: lint 2.4 minutes, ``make test``
       56.6 minutes (111 minutes of processor time) and ``make signoff`` 55.4 minutes (110 minutes). The
       largest shares are the top-level tests of the demodulator (46 minutes of processor time) and their
       nine bench builds (19), the decoder's top-level tests and engine bench (27), the mutant table (51.5,
       now every row of both blocks), the window proof of burst control with the output unit (30, on one
       core) and the decoder bank's proofs (26). No check was taken out to shorten the run. The window proof
       reached only step 53 of its 56 within 1,800 s in two earlier runs on a loaded machine, so ``make
       signoff`` allows 3,600 s a target; it took 1,910 s in this run.
   * - Coverage of the capture guard and hold tables
     - The generated guard table (``rtl/cnr_carrier_guard_table.vh``) holds 37 entries, at L = 32 to 56, and
       the hold table (``rtl/cnr_carrier_hold_table.vh``) 48, of which the 8PSK entries above L = 128 are
       reached by no test at the default MAX_PREAMBLE of 128. The last ``make coverage`` (99.3 % of lines and
       98.8 % of branches) was made on commit 6a0180c, whose tables were the earlier ones.
   * - Clock flag and the preamble's class
     - Q_HOLD and the guard are tabulated for the reset values of CR_KP_TRK, CR_KI_TRK and CAPTURE and do not
       follow values written by software (doc/units.rst). The class is formed from the equalizer's centre
       samples ahead of the feed-forward sum, so an echo lowers it, and so do timing and gain errors: at L = 32
       and 10 dB the class of a burst lies as low as 6, where ideal samples give 8. Q_HOLD asks for a class
       whose 1e-4 lower Es/N0 bound lets the loop hold three standard deviations of the estimate at a loss of
       0.2 % of payloads (``make model-hold-tight``), so the flag is set on few bursts below about 10 dB: none
       of the QPSK bursts of the decoding screens at 3 dB, 1 of 6,037 found bursts at L = 32 and 10 dB, and
       no 8PSK burst below L = 88, where Q_HOLD is 13. H' rests on 5,000 bursts a point, and entries next to a class boundary rest on
       that measurement's noise: BPSK at L = 40, QPSK at L = 112 and 168 and 8PSK at L = 104, 128 and 240 lie
       within half a unit of the test. A burst with a longer payload than the 128 symbols of that measurement
       has more time to slip, and the flag does not follow the payload length.
   * - A class decision at its threshold
     - The Es/N0 class is compared with its thresholds on words that differ from the model's floating-point
       samples by their rounding, so a burst whose class lies at a threshold can take another class, and with
       it another clock flag, in the RTL than in the model. The bench
       counts such a clock flag as an explained difference only within the rounding bounds that the model
       exports (doc/model.rst, Class margin), and a burst whose timing loop takes another error shift or lock
       symbol than the model's falls outside them.
   * - Late-lock coarse test in the carrier bench
     - The carrier bench's vector generator does not model the coarse test after a late carrier lock
       (doc/units.rst, End-of-preamble checks). Every case keeps the magnitude of its coarse word within
       CAPTURE, where that test cannot decide the outcome, so the bench does not exercise it.
   * - Simulator runs of the tests
     - The top-level tests run in Verilator in CI. ``make sim-top`` runs them in the simulator but is not part
       of CI.
   * - Two windows ending in one clock
     - Windows of different carriers end in different slots, and burst control ends at most one
       window of a carrier per visit, so no test produces this case at the ports. The closest is
       in ``test-top-abutting_top``, where a 1-symbol window ends two visits after the 64-symbol
       window before it.
   * - Decisions that differ from the model's
     - The top-level tests compare each burst's lock symbols, seed sector and slicer decisions with the
       model's and name a differing decision in every mismatch. A slicer decision whose model soft value lies
       within the soft bound of the boundary is an explained difference, after which the burst is held to
       99 % decision agreement instead of the bound (doc/model.rst). A differing lock, seed or training end is
       not, and the soft values after it still fail against the bound. Training ends one symbol apart in
       burst 96 of ``test-top-training_end_top`` (symbol 17 in the RTL, 18 in the model), which was not
       investigated further. The carrier lock of 3 of the 127 bursts of
       ``test-top-isolation_c64_top`` asserts one symbol apart in the RTL and the model, and those bursts still
       meet the soft bound.
       The bench does not compare the acquisition words. In ``make targets-arrival`` on commit eddac5e the
       RTL's fraction for stimulus command 1513 (carrier 15) is 4/128 and the model's 5/128, with the same
       peak sum of 305,247, so that burst's strobes start 0.0078 sample before the model's. The same run on
       commit ad429e2 finds 8 soft values outside the bound against the model, all in three bursts with a
       differing decision (stimulus command 247 with its carrier lock and seed sector, and commands 1301 and
       1651 with one slicer decision each), and none that no differing decision explains.
   * - Clock offset in the arrival
     - The arrival refers the preamble strobes back to symbol 0 at the nominal spacing and leaves the timing
       loop's clock-offset estimate out (doc/units.rst), so a clock offset moves it by (L - 1) / 2 times the
       offset in symbols, at most 0.0032 symbol at L = 64 and 0.0064 at L = 128 for +-100 ppm. The loop's
       integrator does not follow the clock offset by the end of a 64-symbol preamble, and a term
       (L - 1) omega_L taken from it gave the model 0.0147, 0.0146 and 0.0143 symbol RMS at the three
       roll-offs, with a mean of +0.0022 to +0.0029. Without it,
       ``make targets-arrival`` on commit ad429e2 gives 0.01417 symbol RMS over 2,000 bursts (interval
       0.01375 to 0.01463) with a mean of +0.00141, where the model gives 0.01413 on the same bursts. The
       model's own bursts give 0.0144, 0.0142 and 0.0138 (``arrival_time.py --full``, 2,000 bursts per
       roll-off).
   * - Rotation phase resolution
     - The carrier rotation takes theta rounded to 2,048 steps per cycle, where the soft-symbol budget of
       doc/model.rst assumes 16 bits per cycle. Its term is then pi / 2^11 x 1.4 x 32 = 0.07 soft LSB instead
       of 0.002, and the budget's total 0.83 instead of 0.77, still within the 1 LSB bound. The derotator
       follows the 16-bit phase to within 6e-7 rad. On the six bursts of ``test-top-seed_edge_top``, with the
       6-bit history, the RTL's first preamble symbol lay between 0.48 mrad below and 0.33 mrad above the
       model's, from the matched-filter and sample word roundings, and the burst closest to a seed sector
       edge lay 0.48 mrad above it in the model and 0.22 mrad above it in the RTL. A burst closer to the edge
       than these roundings can still be seeded in the other sector, which the bound counts as a differing
       decision. The 10-bit history changed the acquisition words of these bursts, which fill the 6-bit
       history, and moved the burst on carrier 25 to 0.27 mrad from its edge, where the RTL seeded it in the
       other sector. The launch 7 samples ahead of the peak turns every burst by one step of its coarse
       frequency, which took that burst away from its edge, and the test passes again with its stimulus
       unchanged. The slicer boundaries of the seed sector and of every decision are now the RTL's products of
       cos(pi/8) and sin(pi/8) at 3784 and 1567 in the model too, which made ``test-top-isolation_top`` and
       ``test-top-isolation_c64_top`` pass after the launch change had put a burst 0.040 mrad past an edge.
       Other bursts at an edge can still be seeded in the other sector, as in ``test-top-training_end_top``.
   * - Halfway candidates with a larger ETA table
     - The halfway candidates were measured only at the reset eta_K. With eta_K from the Beta law at 2.5e-7,
       which would absorb a 20 % rise in false alarms (eta_4 = 0.54198), the model finds 93.25 % of the
       2,000 bursts of ``detection.py --bursts 2000 --preambles 32 --halfway --carrier 5`` against 93.75 % at
       the reset eta_4 and 89.50 % on the sample grid, and the detection bound's last floating-point case
       passes 97.72 % against 98.01 % (20,000 bursts, ``--carrier 5``). These runs sent the preamble of
       carrier 5 only, the scripts' earlier default, and the two with the larger table replaced the model's
       ETA table in the script's process. They were not repeated over all carriers. On the current model the
       same 2,000 bursts at the reset eta_4 give 93.90 % with halfway candidates and 89.60 % on the sample
       grid. The false-alarm rate of halfway candidates at that table was not measured.
   * - Alignment to a beat outside the slot range
     - The interface does not say whether a valid beat whose ``tuser`` is NUM_CARRIERS or more can be the beat
       that the block aligns to after reset or a realignment, nor the clock in which STATUS[0] changes. No
       top-level test sends such a beat first. The top-level bench fails a STATUS read that would depend on
       either (an undecided read), and the ingest bench leaves the flag unchecked until the next request after
       such a beat and for two clocks after each request and aligning beat.
