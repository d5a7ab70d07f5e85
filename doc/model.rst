Reference model
===============

The reference model is a floating-point NumPy and SciPy description of
cannae-rx and of the signals it receives. It has two halves. The stimulus
generator builds bursts with known truth and interleaves carriers into the
slot stream. The receiver runs the same algorithm as the RTL, unit by unit,
on each carrier's valid samples. The model is written from the specification
and never from the RTL, so the testbench can take its expected values from it.

The model lives in ``dv/model``. The package ``cnrmodel`` holds the model and
``dv/model/measure`` holds one script per measured target. Scenarios that the
testbench replays are JSON files in ``dv/tests/cases``. Every command below
runs from ``dv/model``::

   python3 -m cnrmodel export ../tests/cases/one_qpsk_burst.json ../../build/model/one_qpsk_burst
   python3 -m cnrmodel eta
   python3 -m cnrmodel tables
   python3 measure/arrival_time.py [--full]

The default values of every gain, step and threshold are in
``cnrmodel/params.py``, each with its unit. They are the reset values of the
corresponding registers.

Signal conventions
------------------

A carrier's stream is complex baseband at 2 samples per nominal symbol, as
the channelizer delivers it. Time is counted in the carrier's valid samples.
The table lists the truth that the generator attaches to every burst.

.. list-table::
   :header-rows: 1

   * - quantity
     - definition
   * - arrival
     - pulse centre of preamble symbol 0 at the matched-filter input, in carrier samples
   * - arrival on the frame counter
     - frame of the carrier sample at or before the pulse centre, plus the fraction of a carrier sample
   * - frequency
     - fraction of the nominal symbol rate, cycles per sample = frequency / 2
   * - phase
     - carrier phase at the arrival instant
   * - clock offset
     - symbol period = 2 (1 + ppm 1e-6) samples, so positive ppm is a slower transmitter
   * - amplitude
     - constellation radius on the input scale (input LSBs) after the matched filter
   * - Es/N0
     - received symbol energy over N0, with any echo counted in the energy

For a carrier at the full frame rate the frame counter and the carrier's
sample count are the same. The transmit pulse is a root-raised cosine of unit
energy, truncated at 16 symbols either side, evaluated at each sample's exact
offset, so fractional delay and clock offset are exact. The carrier rotation is
applied to the sum of pulses. A half-symbol echo adds a copy delayed by half a
symbol period with a complex gain, and both paths are scaled together to unit
energy (the pulse overlap at T/2 is the raised cosine at half a symbol). Noise
is white complex Gaussian with N0 = 2 sigma^2 for a per-rail RMS of sigma. The
sum is rounded to 12-bit I and Q and saturated.

Burst symbols follow the command format: L BPSK preamble symbols, then the
data symbols with a block of P pilots after every ``spacing`` data symbols and
none after the last. Constellations have unit radius. QPSK is Gray coded as
((1 - 2 b0) + j (1 - 2 b1)) / sqrt 2 and 8PSK as exp(j pi k / 4) with the
Gray index of k.

The per-carrier preamble tables (bit set means -1) are drawn from a seeded
generator. Among 256 candidates per carrier whose aperiodic sidelobes stay
within 0.25 of the peak for the 32-, 64- and 128-symbol prefixes, the table
with the most timing information is kept. Negative lag-1 autocorrelation
increases the arrival estimator's gain, as explained under timing.

Slot stream
-----------

Slot s of frame f is carrier s on clock f N + s, where N is the number of
carriers. A carrier of rate p/q has a sample in frame f when (f p) mod q < p,
so slower carriers leave idle slots (tvalid low) spread evenly. An idle slot
does not insert a sample. The first line of every exported stream is a valid
beat in slot 0, so the slot counter aligns on clock 0 and frame 0 is the first
line. Two input faults can be injected. A dropped beat turns a valid slot into
an idle one, and the carrier loses that sample. A beat with a wrong slot index
is dropped by ingest, and the expected slot's carrier receives a zero sample
with the gap flag.

Receiver
--------

The receiver de-interleaves the slot stream as ingest does and processes each
carrier's valid samples.

Front end
~~~~~~~~~

The DC blocker subtracts a first-order estimate, updated after use as
dc += (x - dc) 2^-DC_SHIFT. The matched filter uses the 17 Q1.15 coefficients
that ``python3 -m cnrmodel tables`` prints, normalized to unit energy before
rounding. Its 16-bit output word is round(sum(coef x) / 2^13), four times the
input scale. A pulse centred on input sample t peaks at output sample t + 8.

Acquisition
~~~~~~~~~~~

The history holds the matched-filter word shifted right by ACQ_SHIFT,
rounded and saturated to 6-bit rails. The shift must keep the preamble's
amplitude below saturation, because the gain estimate is taken from the
history. For candidate m, C_k(m), S(m) and E(m) are the sums of the
architecture, and m passes when S(m) >= eta_K 8 E(m), with eta_K as the
16-bit register holds it. The search covers 2W candidates from the matched
filter output sample that corresponds to the window's first input sample.
The peak is the largest passing S, the runner-up the largest S more than two
samples from it. The estimates are:

- coarse frequency, the angle of sum C_{k+1} C_k* divided by 2 pi 16, on the
  16-bit cycles-per-sample grid;
- fractional timing, the vertex of the parabola through S at the peak and its
  neighbours, mapped through the odd polynomial c1 v + c3 v^3 + c5 v^5 of each
  roll-off (the vertex alone is biased by up to 0.07 sample because S follows a
  squared raised cosine), then rounded to 1/128 sample within +-0.5;
- gain, the mean segment magnitude divided by 8 and by the segment loss
  ``|sin(8 pi f) / (8 sin(pi f))|`` at the coarse frequency f in cycles per
  symbol;
- carrier phase at the peak, the angle of sum C_k exp(-j 2 pi f c_k) with c_k
  the segment centre, on the 16-bit grid.

Replay and timing
~~~~~~~~~~~~~~~~~

A found burst is launched 8 samples ahead of the peak candidate. The
derotator's phase starts at the estimated carrier phase minus 8 frequency
steps and advances by the 16-bit frequency word per sample, so the carrier loop
starts with a small phase error. The Q4.12 gain word is UNIT over the matched
filter radius, rounded. A version of the model without the start phase pulled
the carrier loop in from an arbitrary phase, which charged its integrator, and
a third of the QPSK bursts at 10 dB slipped.

The strobes are held on the acquisition's grid (nominal period, first strobe
at launch + 8 + fraction) over the whole preamble. The cubic Lagrange
interpolator forms the on-time and midpoint samples. The arrival estimator
accumulates A = sum s_k y(t_k) and B = sum s_k y'(t_k) over the preamble, with
y' from a separate 8-tap fractional-delay differentiator (see below). The
strobe offset is

::

   eps   = Re(B A*) / (|A|^2 kappa)
   kappa = g(0) + 2 sum_{n=1..8} g(n) R(n) / L

where R(n) is the preamble's autocorrelation at lag n and g(n) the slope of
the differentiator's output against strobe offset for a pulse n symbols away,
averaged over mu (printed by ``tables``). The neighbour terms matter: with the
lone-pulse gain g(0), a preamble with R(1) = 13 of 64 leaves a 34 % gain error,
and the estimator's noise variance is proportional to -1/kappa. At the end of the preamble the NCO
applies -eps once and the Gardner loop starts, with acquisition gains for
TIMING_ACQ_SYMBOLS symbols and tracking gains after that. Holding the strobes
keeps the Gardner loop's pattern jitter out of the estimator, whose gain is
exact only for a constant offset. The reported arrival is::

   arrival = mean(t_k) - eps - (L - 1) / 2 T - 8

in carrier samples at the matched-filter input, where T is the loop's mean
strobe period over the payload when at least CLOCK_MIN_SYMBOLS were tracked,
and 2 otherwise. A shorter payload gives a noisier period than ignoring the
offset, which costs at most 0.003 symbol at 100 ppm.

The timing lock detector asserts at the first preamble symbol k >= 7 for which
the last 8 strobes give ``|sum s y|^2 >= TIMING_LOCK_THRESH 8 sum |y|^2``. It must
assert by preamble symbol TIMING_LOCK_TIMEOUT, or the burst is missed with the
timing reason.

Equalizer and carrier
~~~~~~~~~~~~~~~~~~~~~

The feed-forward taps sit at half-symbol offsets -4 .. +3 around the strobe
and start as a unit centre tap. For symbol k the equalizer forms
r = sum w x, z = r exp(-j theta) - sum b d, and the decision d (the known value
for preamble and pilot symbols, the nearest point otherwise). LMS updates
w += mu e exp(j theta) x* and b -= mu e d_past* with e = d - z, from the
training state on. The centre tap's imaginary part is not updated, so the
equalizer cannot take over the carrier phase. The step is EQ_MU_TRAIN on the
preamble, EQ_MU_DD_FAST for the first EQ_DD_FAST_SYMBOLS payload symbols and
EQ_MU_DD after that, pilots included. The error power ``P += 2^-4 (|e|^2 - P)``
moves the state from training to tracking below EQ_TRAIN_THRESH. In the
payload adaptation freezes above EQ_FREEZE_ON and resumes below EQ_FREEZE_OFF.

The carrier loop uses e_phi = Im(z d*) and updates theta += omega + kp e_phi,
omega += ki e_phi. The lock metric M += 2^-4 (Re(z d*) - M) asserts lock above
CARRIER_LOCK_THRESH from preamble symbol CARRIER_LOCK_MIN on, which switches
the loop to tracking gains. At the end of the preamble:

1. the state must be tracking (else missed, timing or training reason);
2. the lock metric must be above its threshold (else missed, carrier);
3. ``|coarse + fine|`` must not exceed CAPTURE_LIMIT (else missed, frequency);
4. the angle of sum z s* over the second half of the preamble must be within
   pi/M (else missed, ambiguity).

The fine frequency is the linear regression of the preamble phase,
``L sum (k - kbar) Im(s_k y_k A*) / (2 pi |A|^2 sum (k - kbar)^2)`` cycles per
symbol, on the coarse-derotated strobes. It is added to the coarse estimate for
the descriptor and the capture check, and it is loaded into omega at the end of
the preamble. At the end of each pilot block the phase of sum z s* is rounded
to a multiple q of 2 pi / M. A slip is declared when the same non-zero q is
seen at two consecutive blocks, whatever P is. Then theta moves by q 2 pi / M
and the slip count increments. Averaging two pilot symbols of one block was
tried as the confirmation and gave 1.2e-3 false slips per block for 8PSK at
14 dB, so it is not used.

Detection threshold
-------------------

Under noise alone each ``|C_k|^2 / 8`` is the energy of one complex dimension out
of the L that make up E, so S / (8 E) follows the Beta(K, L - K) law.
eta_K = Beta.isf(3e-7, K, L - K), rounded up to the 16-bit register (0.16
fraction), so the per-position false-alarm probability p never exceeds 3e-7.
Over M = 10^6 positions the number of false detections is close to Poisson
with mean lambda = M p = 0.3, and::

   P(N > 2) = 1 - e^-lambda (1 + lambda + lambda^2 / 2) = 0.0036 < 0.5 %.

Neighbouring positions share samples, which groups false alarms into clusters
but does not raise the expected count. ``python3 -m cnrmodel eta`` prints the
table for K = 4 .. MAX_PREAMBLE / 8.

.. list-table::
   :header-rows: 1

   * - K
     - L
     - eta_K
     - register
   * - 4
     - 32
     - 0.538705
     - 0x89e9
   * - 5
     - 40
     - 0.490577
     - 0x7d97
   * - 6
     - 48
     - 0.454663
     - 0x7465
   * - 7
     - 56
     - 0.426707
     - 0x6d3d
   * - 8
     - 64
     - 0.404238
     - 0x677d
   * - 9
     - 72
     - 0.385721
     - 0x62bf
   * - 10
     - 80
     - 0.370154
     - 0x5ec3
   * - 11
     - 88
     - 0.356851
     - 0x5b5b
   * - 12
     - 96
     - 0.345327
     - 0x5868
   * - 13
     - 104
     - 0.335230
     - 0x55d2
   * - 14
     - 112
     - 0.326296
     - 0x5389
   * - 15
     - 120
     - 0.318324
     - 0x517e
   * - 16
     - 128
     - 0.311157
     - 0x4fa8

Arrival derivative
------------------

The derivative of the cubic Lagrange polynomial is biased on a band-limited
pulse. For a lone raised cosine with its peak at mu = 0 it gives -0.080 per
sample at roll-off 0.20, where the true slope is zero. Divided by the curvature
-0.84 per sample squared this is a timing bias that varies with mu.
``measure/derivative_bias.py`` evaluates it over mu. The differentiator that
replaces it is a Farrow structure on the 8 samples b-3 .. b+4, cubic in mu,
designed by weighted least squares of j omega over the raised-cosine band of
each roll-off. Its bias is set by the cubic in mu rather than by its length: 6
taps reach the same bias as 8, and 4 taps double it.

.. list-table::
   :header-rows: 1

   * - derivative
     - bias RMS over mu (0.20 / 0.25 / 0.35)
     - arrival RMS, QPSK 10 dB, 2,000 bursts (0.20 / 0.25 / 0.35)
   * - cubic Lagrange
     - 0.0319 / 0.0324 / 0.0338 symbol
     - 0.0404 / 0.0411 / 0.0426 symbol
   * - 8-tap differentiator
     - 0.00009 / 0.00009 / 0.00011 symbol
     - 0.0145 / 0.0142 / 0.0137 symbol

Vector export
-------------

A scenario file lists the carriers (roll-off, rate p/q, noise RMS per rail,
pilot pattern), the bursts (carrier, modulation, preamble, payload, pilots,
Es/N0, frequency, phase, ppm, echo, arrival, window, tag, seed), extra raw
commands with optional expected outcome, injected input faults, and optional
generated sets (``random_bursts``, ``noise_windows``). A burst's window starts
W samples before its arrival, so the truth sits in the middle of the 2W
candidates. Its command is presented ``command_lead`` frames (default 256)
before the window starts. The stream is extended past the last burst by the
replay depth and 256 frames, because replay advances on the carrier's own
samples. ``export`` writes these files.

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - samples.hex
     - one line per clock: ``V SS QQQ III`` (valid, slot, Q, I in hex, 12-bit two's complement)
   * - commands.hex
     - one line per command: ``CCCCCCCCCC WWWW...`` (10 hex digits of the clock to present it, 32 hex digits of the word)
   * - pre.hex
     - ``CC W HHHHHHHH``: carrier, word index, 32-bit preamble word, bit i of word w is symbol 32 w + i, set means -1
   * - carriers.txt
     - carrier, roll-off code, pilot pattern, rate p and q, active flag, and the acquisition shift
   * - expected_desc.txt
     - per window in command order: outcome, reason, tag, carrier, arrival (1/256 symbol, -1 when not found), frequency (cycles per sample 2^16), data count, truth arrival (1/256 symbol, ``-`` without a burst)
   * - expected_soft.txt
     - per found burst a line ``burst CARRIER TAG COUNT``, then one line per data symbol with 32 Re z and 32 Im z
   * - truth_symbols.txt
     - per burst with a truth, a line ``burst CARRIER TAG COUNT``, then the transmitted data symbols
   * - truth.json
     - per window: model and truth values (arrival, frequency, phase, amplitude, ppm), peak, runner-up and threshold, the acquisition words (coarse frequency, fraction, start phase, gain word), slips and gap

The soft values are unrounded and unsaturated. The testbench applies
sat8(round()) to them before it compares. Outcome and reason codes are the
numbers in ``rtl/cnr_defs.vh``.

Soft-symbol error bound
-----------------------

Soft values of the RTL must satisfy, on each rail of every data symbol,

::

   |soft_rtl - sat8(32 z_model)| <= 1 LSB

provided the RTL runs the same algorithm with the same decisions: every slicer
decision, lock and handoff equal to the model's, and the acquisition words
(peak, fraction, 16-bit frequency and phase, Q4.12 gain) equal. The model
quantizes those words exactly as the registers hold them, so they are equal
when the history is. The budget, with unit radius equal to 32 soft LSBs, is:

.. list-table::
   :header-rows: 1

   * - source
     - assumed width
     - contribution to 32 z (soft LSB)
   * - final rounding of 32 z
     - 8 bits
     - 0.5
   * - matched-filter word rounding
     - 16 bits, radius at least 256 LSB (gain at most 16)
     - 0.5/256 x 1.3 (interpolator) x 1.1 (equalizer) x 32 = 0.09
   * - derotator, interpolator and equalizer output rounding
     - 16 bits, UNIT = 4096
     - 3 x 0.5/4096 x 1.1 x 32 = 0.013
   * - carrier phase
     - 16 bits per cycle
     - pi/2^16 x 1.4 x 32 = 0.002
   * - equalizer taps and loop states
     - taps Q2.14, loop states at least as fine
     - 0.1 (random walk held by the loops)
   * - total
     -
     - 0.71, bounded by 1

The loop term is not a worst case but the spread measured by running the model
with those roundings applied (``measure/soft_bound.py``). A different decision
changes the decision-feedback, LMS and carrier updates, so after a differing
decision the bound no longer holds for that burst. At high Es/N0 decisions agree
on every burst. At the 8PSK operating point about one burst in fifteen has at
least one differing decision. Such bursts are compared statistically (error
count within the binomial spread) and not against the bound.

Measured results
----------------

All figures are from the model, measured against the generator's truth with
the ``--full`` sizes. Each script exits non-zero when its target is missed.

.. list-table::
   :header-rows: 1

   * - target
     - conditions
     - result
   * - arrival RMS <= 0.02 symbol
     - QPSK 10 dB, L = 64, 2,000 bursts, +-2 %, +-100 ppm, payload 32
     - 0.0145, 0.0142 and 0.0137 symbol at roll-off 0.20, 0.25 and 0.35 (MCRB 0.0152 to 0.0149), mean below 0.0002
   * - found >= 99 %
     - QPSK 3 dB, +-2 %, +-100 ppm, 2,000 bursts per length
     - L = 128 and 64: 100 %. L = 32: 93.0 % (known limit)
   * - false detections <= 2 per 10^6 positions
     - noise only, 10^7 positions per length, noise 64 and 24 LSB per rail
     - 0 to 8 per 10^7 (at most 0.8 per 10^6). Exceedances at the Beta law's 1e-3 point within 2.3 % of expectation
   * - implementation loss <= 0.5 dB
     - 2,048 symbols, +-2 %, +-100 ppm, -12 dB echo at T/2, roll-off 0.25, 400 bursts per point
     - QPSK at 1e-3: 0.34 dB, 0.36 dB with pilots. 8PSK at 1e-2: 0.47 dB, 0.47 dB with pilots
   * - capture limit, L = 64
     - 10 and 3 dB, +-2.0 % and +-2.5 %, 1,000 bursts per point
     - 2.0 %: all found. 2.5 %: all missed with the frequency reason but one burst at 3 dB (not detected). Frequency error 0.024 % RMS at 10 dB, 0.054 % at 3 dB
   * - capture limit, L = 32
     - 3 dB, 1,000 bursts per point
     - 2.0 %: 82 % and 79 % found, 4 to 5 % missed on frequency, the rest not detected. 2.5 %: 4 to 5 % found. Frequency error 0.15 to 0.19 % RMS
   * - false slips
     - implementation-loss points, pilots every 16, 50,800 blocks per case
     - none for QPSK (P = 1, 2) and 8PSK P = 2, 2.8e-4 per block for 8PSK P = 1
   * - pi/4 step in 8PSK
     - 16 dB, step at burst symbol 1,000, P = 1 and 2
     - one slip counted in every burst, SER after the snap equal to SER before
   * - soft-symbol bound
     - rounded datapath against float, 200 bursts per case
     - largest difference 0.57 soft LSB on bursts with equal decisions

Known limits
------------

- A 32-symbol preamble is found in 93.0 % of bursts at 3 dB with +-2 %
  of frequency offset, below the 99 % target. The coherent loss of 8-symbol
  segments at 2 % costs about 2 points against zero offset (96.0 % in 1,000
  bursts).
- With a 32-symbol preamble at 3 dB the frequency estimate is about 0.15 % RMS,
  so 4 to 5 % of bursts at 2.0 % are rejected by the capture check and 4 to 5 %
  at 2.5 % pass it.
- The 8PSK implementation loss of 0.47 dB leaves little margin. A second run
  with another seed measured SER 1.02e-2 at theory + 0.5 dB (slip run, P = 1).
- At 3 dB the payload of a found QPSK burst has a symbol error rate of about
  0.24 against 0.15 in theory. The residual frequency error after a 64-symbol
  preamble (0.054 % RMS) makes the decision-directed carrier loop slip.
- A half-symbol echo moves the estimated arrival towards the echo, because the
  estimator finds the peak of the received pulse (0.13 sample in
  ``eight_psk_pilots``). The arrival target is specified without echo.
