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
corresponding registers in doc/registers.rst, written in the register
encodings and converted to the model's units (timing gains per symbol, carrier
gains in radians per radian).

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
with the gap flag. A found or missed window reports gap when such a sample
lies between its first candidate and 2(L - 1) samples after its last, or in
the footprint of its launched burst, as doc/interface.rst defines them. A
window rejected at intake reports it clear.

Receiver
--------

The receiver de-interleaves the slot stream as ingest does and processes each
carrier's valid samples.

Front end
~~~~~~~~~

The DC blocker is the integer one of doc/units.rst: a Q11.15 tracker per
rail, the output sat12(x - floor((dc + 2^14) / 2^15)) taken before the update
dc += floor((x 2^15 - dc) / 2^DC_SHIFT). The model keeps these integer words
because the rounding of the tracker is a slowly varying offset of up to half an
input LSB, which moves the history and the samples of a whole burst together.
The matched filter uses the 17 Q1.15 coefficients
that ``python3 -m cnrmodel tables`` prints, normalized to unit energy before
rounding. Its 16-bit output word is floor(sum(coef x) / 2^13 + 1/2), four times the
input scale. A pulse centred on input sample t peaks at output sample t + 8.

Acquisition
~~~~~~~~~~~

The history holds the matched-filter word shifted right by ACQ_SHIFT,
rounded half up and saturated to 10-bit rails (ACQ_W). At the reset shift the
rails hold the preamble of every burst up to a matched-filter peak at the
input's full scale, because the gain estimate is taken from the history. For
candidate m, C_k(m), S(m) and E(m) are the sums of the
architecture, and m passes when S(m) >= eta_K 8 E(m), with eta_K as the
16-bit register holds it. The search covers 2W candidates from the matched
filter output sample that corresponds to the window's first input sample.
The peak is the largest passing S, the runner-up the largest S more than two
samples from it. The estimates are:

- coarse frequency, the angle of sum C_{k+1} C_k* divided by 2 pi 16, on the
  16-bit cycles-per-sample grid;
- fractional timing, the vertex v of the parabola through S at the peak and
  its neighbours, mapped through c1 v + c3 v^3 + c5 v^5 and rounded to 1/128
  sample within +-0.5. One polynomial serves every roll-off (c1 = 1.4738,
  c3 = -3.1371, c5 = 5.1044, a least-squares fit over the squared pulses of the
  three roll-offs). The model takes the coefficients from
  ``rtl/gen_farrow_tables.py`` as the RTL holds them;
- gain, from the preamble amplitude sqrt((S - E) / (56 K)) at the peak. Under
  noise alone S and E both grow by 8 K times the noise power, so the difference
  leaves the signal term 56 K A^2. The Q4.12 gain word is
  2^24 / (2^shift sqrt((S - E) / (56 K))), rounded, at most 65,535.

The model keeps S, E and the threshold unsaturated. Its exported peak,
runner-up and threshold saturate at 2^24 - 1 (METRIC_W) as the descriptor
fields do.

The carrier phase at the peak is still computed and exported, but the replay
does not use it.

Replay and timing
~~~~~~~~~~~~~~~~~

A found burst is launched 7 samples ahead of the peak candidate. The
derotator starts at phase 0 on the launch sample and advances by the 16-bit
coarse frequency word per sample. The gain word scales the samples to unit
radius.

When the next launch on the carrier comes before a burst has formed all its
interpolants, the burst ends there as doc/units.rst specifies. The model forms
only the interpolants whose newest Farrow point lies at or before the next
launch sample, puts that sample in the burst's stream as the next burst's
derotator gives it (phase 0 and the next burst's gain), and sends the last
symbol strobe it formed with zeros in place of the missing interpolants. Its
later data symbols are exported as zero, and the testbench expects erasures
there.

The interpolator is a cubic Lagrange polynomial. The NCO starts 7 samples before
preamble symbol 0's strobe (launch + 7 + fraction) and places seven interpolants
before it, the midpoints and symbols -3 to -1, one sample apart. Each
interpolant then advances by 1 + v samples. At every symbol from preamble symbol
1 on, the Gardner error e = Re(y(k - 1/2)* (y(k - 1) - y(k))) updates the loop
as omega += Ki e and v = omega + Kp e (omega saturated to +-1/32 of a sample,
and v, taken before that saturation, to +-1/4), with Kp and Ki half of the
per-symbol gains in ``params.py`` (the registers hold them per interpolant). The
interpolant right after a strobe is already placed when that symbol's update is
written, so the new step takes effect one interpolant later. The Gardner error
of symbol 0 is formed but not applied. The error is divided by 2^s, the
burst's error shift, which starts at 0 and is taken from the sum of the current
lock block with the word roundings of doc/units.rst, after preamble symbols 0,
1, 3 and 7 and at every block end up to the one on which the lock asserts.
Each rail of the difference y(k - 1) - y(k), and then the divided error,
saturate to the range of a sample word (-8 to 8 - 2^-12 of the unit radius), as
in the RTL.

The lock test runs at preamble symbols 15, 31 and so on. It asserts when
``|sum a y|^2 >= TIMING_LOCK_THRESH 16 sum |y|^2`` over the last 16 symbols,
latches, and switches the loop to the tracking gains from the next symbol on.
If it has not asserted by symbol TIMING_LOCK_TIMEOUT, the burst is missed with
the timing reason.

The arrival estimator accumulates C = sum a_k y(t_k) and D = sum a_k y'(t_k)
over the preamble at the loop's strobes, with y' from the 8-tap
fractional-delay differentiator on samples b-4 to b+3 (see below). The strobe
offset is

::

   eps   = Re(C* D) / (|C|^2 |kappa|)
   kappa = g(0) + 2 sum_{n=1..8} g(n) R(n) / L

where R(n) is the preamble's autocorrelation at lag n and g(n) the slope of
the differentiator's output against strobe offset for a pulse n symbols away,
averaged over mu and over the three roll-offs (the table of
``rtl/gen_farrow_tables.py``). The neighbour terms matter: with the lone-pulse
gain g(0), a preamble with R(1) = 13 of 64 leaves a 34 % gain error. The
estimate refers to the strobes as a whole. Each strobe is referred back to
symbol 0 at the nominal spacing of 2 samples per symbol, and the loop's
clock-offset estimate is not used, so the reported arrival is::

   arrival = mean_k (t_k - 2 k) + eps - 8

in carrier samples at the matched-filter input, with the mean over the
preamble symbols k = 0 to L - 1 and t_k measured from the launch sample. The
model forms it in floating point, and the descriptor's value is rounded to the
nearest 1/128 sample (1/256 symbol), halves upwards.

Equalizer and carrier
~~~~~~~~~~~~~~~~~~~~~

The feed-forward taps sit at T/2. Counted from the newest interpolant, the
centre tap is index 2, so symbol k is equalized from the interpolants k + 1 down
to k - 2.5 and leaves at the strobe of symbol k + 1. The last symbol of a burst
leaves after its end record, with zero in place of the interpolants after its
own strobe. At the launch the centre tap is 1 and every other tap 0. For
symbol k the equalizer forms r = sum w x, z = r exp(-j theta) - sum b d, and the
decision d (the known value for preamble and pilot symbols, the nearest point
otherwise). LMS updates w += mu e exp(j theta) x* and b -= 2 mu e d_past*
with e = d - z. The centre tap's imaginary part is not updated, so the equalizer
cannot take over the carrier phase. The step mu is EQ_MU_TRAIN (2^-7) on known
symbols and EQ_MU_DD (2^-9) on data. The burst state moves from timing to
training at the timing lock symbol itself. Adaptation and the error power
``P += 2^-4 (|e|^2 - P)``, which starts at 1, run from the training state on. The
state moves from training to tracking on a preamble symbol with P below
EQ_TRAIN_THRESH. In the payload (data and pilots) adaptation freezes above
EQ_FREEZE_ON and resumes below EQ_FREEZE_OFF.

The carrier loop uses e = Im(z d*) in radians and updates f += ki e, then
theta += f + kp e, on every symbol. At preamble symbol 0, whose z is taken at
theta = 0, theta is first set to the 1/8-cycle sector of z a and the update is
then added. The lock metric ``M += 2^-3 (min(e^2, 65535 / 2^16) - M)`` starts
at 65535 / 2^16, the largest value it holds, and latches lock the first time
it falls below CARRIER_LOCK_THRESH, which switches the gains from the next
symbol on. The fine frequency comes from the centre samples x_k of the
preamble symbols before the feed-forward sum and the rotation, independent of
the loop and the taps. The sums S_j of x_k a_k over segments of 8 symbols
(``Settings.fine_segment``) give the increments d_j = arg(S_j S_(j-1)^*),
and the fine frequency is sum_j j (J - j) d_j / (8 W(J)) cycles per symbol
with J = L / 8 and W(J) = J (J^2 - 1) / 6, the least-squares slope of the
unwrapped segment phases. The float model takes the angles exactly. With
``Settings.fixed_point`` the model forms the RTL's word on sample words: the
CORDIC angles in 2^-18 cycle, the weighted sum in integers and its scaling
and rounding to 2^-16 cycle per sample (doc/units.rst, fine frequency). It
replaces f for the first payload symbol, and coarse plus fine is reported.
At the end of the preamble:

1. the state must be tracking (else missed, timing or training reason);
2. the lock must have latched at some preamble symbol (else missed, carrier);
3. ``|coarse + fine|`` must not exceed CAPTURE_LIMIT less the guard G of the
   preamble length and the preamble's Es/N0 class (else missed, frequency). When
   the lock latched in the second half of the preamble, that is when
   2 (L - lock symbol) < L, ``|coarse|`` must not exceed CAPTURE_LIMIT either,
   without the guard (``Settings.late_lock_coarse``);
4. the phase of sum z a over the preamble symbols from the lock symbol on,
   rounded to a multiple of 2 pi / M, must be 0 (else missed, ambiguity).

CAPTURE_LIMIT is the reset CAPTURE, 2 x 737 / 2^16 of the symbol rate. The
class q is formed in both modes from the centre sample words that the
fixed-point fine estimate takes (UNIT = 4096, saturated to 16 bits), with
every rail of x_k and of the segment sums S_j (the products with the known
signs) shifted right by 6 bits, rounding down. E is the sum of ``|x'_k|^2`` over
the preamble, C the sum of ``|S'_j|^2``, s = C - E and n = 8 E - C, and q counts
the thresholds T_i of doc/units.rst (``CLASS_THRESHOLDS``) for which
64 s >= T_i n. All of it is integer arithmetic, so the class equals the RTL's
wherever the centre words are equal. The table ``CAPTURE_GUARD`` in
``params.py`` holds G of doc/interface.rst by preamble length and class in the
descriptor's units, none from L = 64 on, and the test takes 2 G / 2^16 off the
limit, so a limit below the guard passes no burst. In fixed point coarse and
fine frequency lie on the descriptor's grid and the test is exact, a frequency
word equal to CAPTURE - G included. The result holds s, n and q
(``Result.esn0``). ``Settings.capture_guard`` set to false tests every length
against CAPTURE_LIMIT alone, for comparison.

The descriptor's clock flag (``Result.carrier_lock``) is the lock at the
burst's last symbol, latched and with the metric below CARRIER_LOCK_THRESH
after that symbol's update, together with the class test q >= Q_HOLD of the
last preamble symbol (``Result.hold``). The table ``HOLD_CLASS`` in
``params.py`` holds Q_HOLD of doc/interface.rst by modulation and preamble
length. The last symbol (``Result.last``) is the last strobe of a found burst,
which the next launch on the carrier can bring forward, the timeout symbol of
a burst missed in timing before its last preamble symbol, and the last
preamble symbol of every other missed burst. A burst whose last symbol comes
before its last preamble symbol has no class and reports the flag clear. The
flag never changes the outcome. ``Settings.hold_rule`` set to false takes the
lock alone, for comparison.

The descriptor's tlock is the timing lock, which latches. A burst that times
out reports it clear, and every later handoff as not reached, although the
model's loops run on past the timeout symbol. The model runs the payload of a
missed burst as well, which gives the clock flag and the slip count that each
launched burst would report if found and if missed at its last preamble
symbol, and the frozen flag of a missed burst is zero. A window rejected at
intake, and one to which the scenario file gives the aborted outcome, is never
launched and reports tlock, clock, frozen and slips as zero. Flushes are not
modelled, so a test states a flushed window's outcome and whether its burst
was cut or had ended first. The testbench expects those fields zero for a cut
burst and takes them from the burst as found for one that had sent all its
symbols and ``tlast`` before the flush.

At the end of each pilot block the phase of the block's sum z p is rounded to
a multiple of 2 pi / M, with M = 2, 4 and 8 for BPSK, QPSK and 8PSK. A slip is
declared when the same non-zero multiple is seen at two consecutive blocks, or
when a block of at least two pilots gives a non-zero multiple. Then theta moves
by that multiple of 2 pi / M, the slip count increments and the block history
is cleared. The seed keeps its 1/8-cycle sectors for every modulation.

Every one of these decisions is the RTL slicer's (doc/units.rst, equalizer),
with the four sectors centred on the axes for QPSK. The float model slices its
own values. With ``Settings.fixed_point`` it slices the words that the RTL
slices: the data decision is taken on the saturated z word, the seed sector on
the one-symbol sum z a shifted right by one bit, and the pilot and ambiguity
sectors on the top 16 bits of the 18-bit block sum and of the 24-bit ambiguity
sum.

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
replaces it is a Farrow structure on the 8 samples b-4 .. b+3, cubic in mu,
designed by weighted least squares of j omega over the raised-cosine band of
roll-off 0.35 and used for every roll-off, with Q2.13 coefficients from
``rtl/gen_farrow_tables.py``. Designs for each roll-off alone show that the
bias is set by the cubic in mu rather than by the length: 6 taps reach the same
bias as 8, and 4 taps double it.

.. list-table::
   :header-rows: 1

   * - derivative
     - bias RMS over mu (0.20 / 0.25 / 0.35)
     - bias max over mu (0.20 / 0.25 / 0.35)
   * - cubic Lagrange
     - 0.0319 / 0.0324 / 0.0338 symbol
     - 0.0473 / 0.0480 / 0.0498 symbol
   * - shared 8-tap differentiator
     - 0.000091 / 0.000097 / 0.000119 symbol
     - 0.00036 / 0.00040 / 0.00039 symbol

Vector export
-------------

A scenario file lists the carriers (roll-off, rate p/q, noise RMS per rail,
pilot pattern), the bursts (carrier, modulation, preamble, payload, pilots,
Es/N0, frequency, phase, ppm, echo, arrival, window, tag, seed, and an optional
carrier phase step ``phase_jump`` as burst symbol and radians), extra raw
commands with optional expected outcome, injected input faults, the frames in
which the testbench resets the block (``resets``), and optional generated sets
(``random_bursts``, whose arrivals spread over ``jitter`` frames, 8 by default,
and ``noise_windows``). Reset clears the DC blocker and the matched filter, so
the model starts both afresh on each carrier at its first sample after a reset
frame. A burst's window starts
W samples before its arrival, so the truth sits in the middle of the 2W
candidates. Its command is presented ``command_lead`` frames (default 256)
before the window starts. The stream is extended past the last burst by the
replay depth and 256 frames, because replay advances on the carrier's own
samples. The options ``--num-carriers``, ``--max-preamble`` and ``--ff-taps``
give the build, which sets the slot count, the preamble table length, the
replay depth and the equalizer length. ``export`` writes these files.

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
   * - expected_stream.txt
     - per window in command order: ``CARRIER TAG KIND BEATS``, how the window ends on the soft stream (``data`` with the commanded count for a found burst, ``marker`` with one no-data beat for any other window, ``none`` for a carrier out of range, which has no stream)
   * - expected_states.txt
     - per window in command order: ``window TAG CARRIER LAUNCHED T R C S N``, with the burst symbols of the timing lock (T), the end of training (R) and the carrier lock (C), -1 where not reached, the seed's 1/8-cycle sector (S) and the N data decisions that follow as digits, 64 to a line (position k of the angle k pi/4)
   * - truth_symbols.txt
     - per burst with a truth, a line ``burst CARRIER TAG COUNT``, then the transmitted data symbols
   * - truth.json
     - per window: model and truth values (arrival, frequency, phase, amplitude, ppm, echo level or null), peak, runner-up and threshold, the acquisition words (coarse frequency, fraction, start phase, gain word), slips, gap, and the ``tlock``, ``clock`` and ``frozen`` flags. A launched burst adds its class (``esn0_class``), ``q_hold``, its last strobe, the clock flag and lock metric as found (``clock_found``, ``lock_metric_found``) and as missed at its last preamble symbol (``clock_missed``, ``lock_metric_missed``), the lock without the class test at its own end and at both others (``lock``, ``lock_found``, ``lock_missed``), the slip count as found (``slips_found``), and the class margin with the bounds of the RTL's margin in dB (``hold_margin``, ``hold_low``, ``hold_high``, null where Q_HOLD sets no threshold)

The soft values are unrounded and unsaturated. The testbench applies
sat8(round()) to them before it compares. Outcome and reason codes are the
numbers in ``rtl/cnr_defs.vh``.

Soft-symbol error bound
-----------------------

Soft values of the RTL must satisfy, on each rail of every data symbol,

::

   |soft_rtl - sat8(32 z_model)| <= 1 LSB

provided the RTL runs the same algorithm with the same decisions: every slicer
decision, lock, sector and handoff equal to the model's, and the acquisition
words (peak, fraction, 16-bit frequency, Q4.12 gain) equal. The model
quantizes those words exactly as the registers hold them, and it forms the
DC blocker, matched-filter and history words as the RTL does, so the history
and the acquisition words are equal. Its slicer places the boundary lines at
odd multiples of pi/8 as the RTL does, with cos(pi/8) and sin(pi/8) held as
3784 / 4096 and 1567 / 4096 (up to 0.09 mrad from the exact angles) and a
product difference of zero on the non-negative side, so equal words give equal
decisions and sectors. Because the timing loop now runs over the preamble, its
strobes depend on rounded samples too, and because the carrier phase is seeded
from a sector of the first preamble symbol, a seed in a different sector is a
differing decision. The budget, with unit radius equal to 32 soft LSBs, is:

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
   * - derotator phase
     - 16 bits per cycle, 4,096 table steps and a first-order turn by the residual
     - 6e-7 rad x 1.3 x 1.1 x 32 = 0.00003
   * - derotator weight rounding
     - Q4.11, rounded twice per component, gain at least 1/2 (radius at most 8,192 LSB)
     - 1.41 x 2^-11 / 0.5 x 1.3 x 1.1 x 32 = 0.06
   * - carrier phase
     - 16 bits per cycle
     - pi/2^16 x 1.4 x 32 = 0.002
   * - timing NCO position
     - 16 fraction bits per sample (assumed)
     - 2^-17 x 1.3 (largest pulse slope per sample) x 1.1 x 32 = 0.0003
   * - equalizer taps and loop states
     - taps Q2.14, loop states at least as fine
     - 0.1 (random walk held by the loops)
   * - total
     -
     - 0.77, bounded by 1

The loop term is not a worst case but the spread measured by running the model
with those roundings applied (``measure/soft_bound.py``), which covers the
timing, equalizer and carrier loops of the specified algorithm together. A different decision
changes the decision-feedback, LMS and carrier updates, so after a differing
decision the bound no longer holds for that burst. At high Es/N0 decisions agree
on every burst. At the 8PSK operating point about one burst in fifteen has at
least one differing decision.

A slicer decision of a data symbol that differs from the model's, where the
model's own soft value 32 z lies within the soft bound of the boundary of the
RTL's decision region, is an explained difference. Every top-level test prints
each such burst and symbol, holds that symbol itself to the bound (its z is formed
before its decision), compares the burst's later data symbols by decision
agreement instead of by the bound, and fails when fewer than 99 % of those later
decisions agree with the model's. The distance is taken to the decision region
of the modulation's constellation (a wedge of half-width pi / M), so that a value
near the origin is near every region.

The top-level testbench also compares every burst's launch, timing lock, end of
training, carrier lock, seed sector and slicer decisions with the values in
``expected_states.txt``. Every other soft value or descriptor field outside its
tolerance fails, a differing decision farther from its boundary or a differing
lock included, and its message names the differing decision or states that no
differing decision explains it.

Class margin
------------

The clock flag takes the class test q >= Q_HOLD of the last preamble symbol,
which is the test 64 s >= T n with T the threshold that a class of Q_HOLD
passes (T_(Q_HOLD + 2) of doc/units.rst). The model exports its margin,
10 log10(64 s / (T n)) in dB, for every launched burst whose Q_HOLD lies
between 1 and 12 and whose s and n are positive. The class is formed in integers from the centre sample
words, but the model rounds its own float samples to those words, and the
RTL's words differ from them by the roundings of the datapath. A class close
to the threshold can therefore differ by one between the RTL and the model
while every decision agrees, and the clock flag with it.

On each rail the RTL's word differs from the model's unrounded sample by the
terms below, taken together as a normal difference (g is the gain word over
4096 and P the mean power of the burst's centre words in LSB^2). The
matched-filter word and the derotator pass the interpolator, whose squared
coefficients sum to at most 1.

.. list-table::
   :header-rows: 1

   * - source
     - variance (word LSB^2)
   * - matched-filter word rounding
     - g^2 / 12
   * - derotator output rounding
     - 1 / 12
   * - derotator weights, Q4.11 and rounded twice per component
     - P 2^-21 / (12 g^2)
   * - interpolator output rounding
     - 1 / 12
   * - strobe position
     - (4e-4 x 0.94)^2 P / 2

The strobe term is not a rounding of the sample itself. The timing loop on
sample words places its preamble strobes apart from those of the float loop by 0.9 to 1.8 x 10^-4 sample RMS at the default level and by
3.4 x 10^-4 at the largest gain word (run below), and 4 x 10^-4 is taken. A
signal of roll-off 0.35 has an RMS slope of 0.94 rad per sample.

The class takes every rail of x_k and S_j shifted right by 6 bits, so a
difference of a few LSB moves a rail x'_k or S'_j by one step where the word
crosses a multiple of 64 and leaves it unchanged otherwise. The model knows
how far each of its unrounded rails lies from those steps, so each rail
changes abs(x'_k)^2 or abs(S'_j)^2 by one of three values with known
probabilities, with sqrt(8) times the deviation for the segment sums. The
test value 64 s - T n = (64 + T) C - (64 + 8 T) E changes by the sum of these
terms, taken as independent. A normal approximation of that sum fails in its
tail, because at L = 32 a few steps of S'_j, each of about one standard
deviation, make up most of it. With the sum's own mean and deviation, and the
strobe term at 2 x 10^-4, one of 47,918 bursts of the run below lay 6.2
standard deviations out. A Chernoff bound, minimized over 400 exponents,
gives instead the change below which and the change above which the sum
falls, each with a probability under 10^-6 (``CLASS_TAIL``).
``hold_low`` and ``hold_high`` are the margins with the test value moved by
these bounds, taken as a change of 64 s. Their signs are those of the moved
test, and near the threshold they bound the margin of the RTL's words.

``make model-hold-margin`` (``measure/hold_margin.py``, outside CI) checks
the bounds against the model on the RTL's sample words
(``Settings.fixed_point``), which forms the matched-filter, derotator and
interpolator words and runs the timing loop on them, on the same bursts. It
runs each modulation and preamble length of ``HOLD_CLASS`` whose Q_HOLD sets a
threshold, at the Es/N0 of that threshold (Q_HOLD + 2 dB), 3,000 bursts a
point with the frequency uniform over +-2 %, +-100 ppm, roll-off 0.25 and the
preambles of all 32 carriers, and QPSK with L = 64 at radii of 64 and 1,000
input LSB besides. The rounded model does not round the derotator weights, so
the check covers that term only as part of the bound. The script fails when
a change lies outside its bounds. Changes and bounds are given over 64 s in
dB, the change of the margin near the threshold. The strobe column is the RMS
difference of the preamble strobes in samples, and the bound is the mean
half-width of the bounds. None of the 47,918 bursts lies outside its bounds.

========== ===== ====== ======= ========= ========= ========= =========
Modulation L     Es/N0  Radius  Strobe    Change    Change    Bound
                                RMS       RMS       max       mean
========== ===== ====== ======= ========= ========= ========= =========
BPSK       32    4 dB   default 1.52e-4   0.0160    0.0566    0.0759
QPSK       32    9 dB   default 9.21e-5   0.0346    0.1545    0.1751
QPSK       40    7 dB   default 1.01e-4   0.0215    0.0848    0.1057
QPSK       48    6 dB   default 1.24e-4   0.0168    0.0704    0.0831
QPSK       64    5 dB   default 1.46e-4   0.0127    0.0565    0.0627
QPSK       72    4 dB   default 1.75e-4   0.0109    0.0417    0.0521
8PSK       40    13 dB  default 9.44e-5   0.0770    0.3731    0.3737
8PSK       56    12 dB  default 9.90e-5   0.0509    0.2407    0.2574
8PSK       64    11 dB  default 1.03e-4   0.0391    0.1745    0.1945
8PSK       72    10 dB  default 1.02e-4   0.0294    0.1081    0.1495
8PSK       88    9 dB   default 1.08e-4   0.0215    0.0931    0.1098
8PSK       112   8 dB   default 1.11e-4   0.0158    0.0586    0.0801
8PSK       120   7 dB   default 1.15e-4   0.0124    0.0516    0.0635
8PSK       128   6 dB   default 1.29e-4   0.0102    0.0393    0.0523
QPSK       64    5 dB   64      3.36e-4   0.0202    0.0712    0.0971
QPSK       64    5 dB   1000    3.90e-5   0.0064    0.0359    0.0514
========== ===== ====== ======= ========= ========= ========= =========

A burst whose two timing loops take another Gardner error shift or lock
symbol is left out, because that is a decision rather than a rounding. Two
such bursts at BPSK, L = 32 and 4 dB, had strobes 0.045 and 0.056 sample
apart and class margins 0.08 and 0.22 dB apart. 51 of the 47,969 launched
bursts of the run took other timing decisions, and 44 in a run with
``--seed 997``, which also left none of its 47,918 other bursts outside their
bounds. The testbench does not probe the error shift, so a differing clock
flag of such a burst fails as one that no decision explains.

The testbench takes a differing clock flag as explained where the model's
lock without the class test holds at the end in question and the bounds of
the RTL's margin include zero (dv/tb/README.rst).

Measured results
----------------

All figures are from the model, measured against the generator's truth. The
arrival figures use the ``--full`` size and the others the default size of
each script, given in the conditions. Each script exits non-zero when its
target is missed. Where a row names a make target, its figures are the output
of that target. The rows of ``make test-model-detect-32``,
``test-model-capture`` and ``test-model-strong``, the targets that use the
guard, were run on the models of commits 2f69eb0 and 5308e80 with the same
output, and every other row but the soft-symbol bound on that of commit
9d58810. The clock flag counts of the implementation-loss rows are from the
model of commit 8f32918, whose SER figures are the same.

.. list-table::
   :header-rows: 1

   * - target
     - conditions
     - result
   * - arrival RMS <= 0.02 symbol
     - QPSK 10 dB, L = 64, 2,000 bursts, +-2 %, +-100 ppm, payload 32
     - 0.0144, 0.0142 and 0.0138 symbol at roll-off 0.20, 0.25 and 0.35 (MCRB 0.0152 to 0.0149), mean +0.0003 to +0.0012
   * - found >= 99 %
     - ``make test-model-detect-32``, ``-64`` and ``-128``. QPSK 3 dB, +-2 %, +-100 ppm, 300 bursts per length, each with the preamble of a carrier drawn evenly over the 32
     - L = 128: 99.7 %. L = 64: 99.3 %. L = 32: 84.3 % (missed)
   * - false detections <= 2 per 10^6 positions
     - ``make test-model-false-alarm``. Noise only, 10^6 positions per length, noise 64 and 24 LSB per rail
     - one at L = 32 on 24 LSB of noise, none in the other five cases. Exceedances at the Beta law's 1e-3 point 924 to 1,069 per 1,000 expected. With 6-bit rails the model gave the same figures but 1,003 exceedances at L = 32 on 64 LSB of noise, one more
   * - implementation loss <= 0.5 dB, QPSK SER 1e-3
     - ``make test-model-loss-qpsk``. 2,048 symbols, +-2 %, +-100 ppm, -12 dB echo at T/2, roll-off 0.25, 40 bursts per point, without pilots and with 1 pilot every 16 symbols
     - at theory + 0.5 dB (10.85 dB): SER 7.08e-4 without pilots, 7.69e-4 with pilots, no false slip, clock flag on 12 and 10 of the 40 bursts (payload hold, below)
   * - implementation loss <= 0.5 dB, 8PSK SER 1e-2
     - ``make test-model-loss-8psk``, conditions as for QPSK
     - at theory + 0.5 dB (14.05 dB): SER 9.17e-3 without pilots, 9.14e-3 with pilots, no false slip, clock flag on none of the bursts (Q_HOLD is 13 at L = 64)
   * - capture limit, L = 64
     - ``make test-model-capture``. 10 and 3 dB, +-2.0 % and +-2.5 %, 200 bursts per point
     - 10 dB: all found at 2.0 % with the clock flag and all missed by frequency at 2.5 %. 3 dB: all found at +2.0 and -2.0 %, 11.5 and 8.0 % of them decoding as noise (SER above 0.4), none of those and 1.0 and 2.0 % of all with the clock flag, none found and 99.0 and 99.5 % missed by frequency at 2.5 % (the rest in training and at the detector). Frequency error 0.023 to 0.025 % RMS at 10 dB, 0.054 to 0.059 % at 3 dB
   * - capture limit, L = 32
     - ``make test-model-capture``. 10 and 3 dB, 200 bursts per point, CAPTURE - G of 2.04 to 2.25 % at 10 dB and 1.86 to 2.04 % at 3 dB over the located bursts
     - 10 dB: 100 and 98.0 % found at 2.0 % (reported), at SER 2.52e-3 and 2.79e-3, 81 and 83 % of them with the clock flag, none found and all missed by frequency at 2.5 %. 3 dB: 20.5 and 15.0 % found at 2.0 % (reported), at SER 0.663 and 0.700, 80 and 90 % of them decoding as noise and none with the clock flag, none found at 2.5 %, and 75.0 and 68.0 % missed by frequency (reported, the rest at the detector, in training and in the carrier lock). Frequency error 0.068 to 0.073 % RMS at 10 dB, 0.16 to 0.29 % at 3 dB (the larger with a burst located a segment off)
   * - false slips <= SER / 10 per block
     - ``make test-model-slips``. Implementation-loss points, pilots every 16, 5,080 blocks per case
     - QPSK: none (P = 1 and P = 2, SER 6.7e-4 and 8.5e-4). 8PSK: none (P = 1), 3.9e-4 per block (P = 2)
   * - pi/4 step in 8PSK
     - ``make test-model-slips``. 16 dB, step at burst symbol 1,000, P = 1 and 2
     - one slip counted in every burst. SER 1.25e-3 before and 1.12e-3 after the snap (P = 1), 9.6e-4 and 7.2e-4 (P = 2)
   * - found >= 99 % and arrival RMS <= 0.02 symbol over the input level range
     - ``make test-model-strong``. QPSK on 24 LSB of noise per rail at 10, 14, 20, 26 and 32 dB and at 35.6 dB, where the matched-filter peak reaches the input's full scale (radius 2,045 LSB), L = 32, 64 and 128, 100 bursts per point, +-2 %, +-100 ppm, roll-off 0.25
     - every burst found at every point. Arrival RMS 0.0177, 0.0142 and 0.0092 symbol at 10 dB (L = 32, 64 and 128), falling to 0.0029 to 0.0042 from 26 dB up. The gain word is 1.05 to 1.09 times the generator's (median) at every level, at most 1.28 times on one burst
   * - soft-symbol bound
     - ``make test-model-bound``, rounded datapath against float
     - largest difference 0.57 soft LSB on bursts with equal decisions

Capture limit
~~~~~~~~~~~~~

The capture check was run at every preamble length from 32 to 64 and at 128,
with the registers at their reset values, QPSK bursts of 256 data symbols, the
frequency at exactly +-2.0 and +-2.5 % of the symbol rate, +-100 ppm of clock
offset, roll-off 0.25 and the preambles of all 32 carriers.
``make model-capture-limit`` (outside CI) runs
``capture.py --cases L:dB --spread --bursts N`` for each row, with 4,000
bursts a point at L = 32 to 56 at 3 dB and at L = 32 at 10 dB and 2,000
elsewhere, then the four runs of the further bursts and the run at offsets
uniform over +-2 % below. The figures were measured by those commands on the
models of commits 2f69eb0 and 5308e80, with the same output, each run on its
own, because the runs at L = 32, 48 and 56 and 3 dB find bursts at 2.5 %
(below), exit non-zero, and stop make at the first of them. Each pair gives
the positive and the negative offset. CAPTURE - G is the range of the limit
over the located bursts of the four offsets, and the frequency error the RMS
of coarse plus fine against the truth over the same bursts.

=== ===== ============== =============== ================= ========= =============== ================
L   Es/N0 CAPTURE - G    Found at        SER of found      Found at  Missed by       Frequency error
                         +-2.0 %         at +-2.0 %        +-2.5 %   frequency at    RMS
                                                                     +-2.5 %
=== ===== ============== =============== ================= ========= =============== ================
32  3 dB  1.86 to 2.09 % 18.17 / 19.30 % 0.686 / 0.685     1 / 0     75.15 / 74.88 % 0.160 to 0.164 %
40  3 dB  2.04 to 2.21 % 63.65 / 65.02 % 0.326 / 0.329     0 / 0     92.85 / 92.75 % 0.113 to 0.116 %
48  3 dB  2.15 to 2.25 % 95.07 / 95.30 % 0.285 / 0.283     1 / 0     98.28 / 98.65 % 0.085 to 0.088 %
56  3 dB  2.22 to 2.25 % 99.55 / 99.25 % 0.261 / 0.261     1 / 0     99.32 / 99.40 % 0.067 to 0.068 %
64  3 dB  2.25 %         99.60 / 99.30 % 0.234 / 0.230     0 / 0     99.80 / 99.55 % 0.055 to 0.057 %
128 3 dB  2.25 %         99.55 / 99.70 % 0.183 / 0.183     0 / 0     100 / 100 %     0.019 to 0.020 %
32  10 dB 1.99 to 2.25 % 98.98 / 99.12 % 3.06e-3 / 2.66e-3 0 / 0     100 / 100 %     0.070 to 0.072 %
40  10 dB 2.17 to 2.25 % 100 / 100 %     2.32e-3 / 2.37e-3 0 / 0     100 / 100 %     0.050 to 0.051 %
48  10 dB 2.25 %         100 / 100 %     2.12e-3 / 2.09e-3 0 / 0     100 / 100 %     0.037 to 0.038 %
56  10 dB 2.25 %         100 / 100 %     2.05e-3 / 2.10e-3 0 / 0     100 / 100 %     0.029 to 0.030 %
64  10 dB 2.25 %         100 / 100 %     2.03e-3 / 2.05e-3 0 / 0     100 / 100 %     0.024 to 0.025 %
128 10 dB 2.25 %         100 / 100 %     1.92e-3 / 2.02e-3 0 / 0     100 / 100 %     0.008 to 0.009 %
32  20 dB 2.25 %         100 / 100 %     0 / 0             0 / 0     100 / 100 %     0.022 to 0.023 %
40  20 dB 2.25 %         100 / 100 %     0 / 0             0 / 0     100 / 100 %     0.016 %
=== ===== ============== =============== ================= ========= =============== ================

Found counts at +-2.5 % are bursts, out of 4,000 per offset at L = 32 to 56 at
3 dB and L = 32 at 10 dB and out of 2,000 elsewhere. At L = 32, 48 and 56 and
3 dB the guard lets one burst at +2.5 % through at each length. Their
estimates are 1.983 % (class 3), 2.158 % (class 2) and 2.210 % (class 0), and
with the one of the further runs below they err towards zero by 3.1 to 4.3
times the RMS error at their length. Every one of them decodes as noise (SER
0.74 to 0.88) with the clock flag clear. The bursts at +-2.5 % that are not
missed by frequency are missed before the frequency test, most of them at the
detector (899 of 4,000 at each offset at L = 32 and 3 dB, 224 and 231 at
L = 40). At L = 32 and 3 dB, 87.4 and 86.5 % of the bursts found at 2.0 % decode as
noise (SER above 0.4), none with the clock flag. At 10 dB, 41 and 35 of the 4,000
bursts at +2.0 and -2.0 % at L = 32 are missed by frequency, the clock flag is
set on 81.5 and 81.6 % of the found bursts (Q_HOLD 7 at L = 32 in the table of
those models), and 2 of the 3,959 found at +2.0 % decode as noise with the
clock flag set. At 20 dB the
guard is zero.

A further 20,000 bursts at L = 32 and 3 dB, 10,000 at each of +2.5 and -2.5 %,
were run in four parts (``--cases 32:3 --offsets 2.5 -2.5 --spread --bursts
2500`` with ``--seed`` 1001 to 1004). One burst at +2.5 % (seed 1003) and none
at -2.5 % was found. Its estimate is 2.003 % at class 4, and it decodes as
noise (SER 0.742) with the clock flag clear. 14,914 were missed by frequency
and the rest before the frequency test. With the table's runs, 2 of 28,000
bursts at +-2.5 % are found at L = 32 and 3 dB, both at +2.5 %.

The last run of ``make model-capture-limit`` (``capture.py --cases 32:3 40:3
48:3 56:3 64:3 128:3 --uniform 2 --payload 128 --spread --bursts 4000``) draws
the offset of each burst uniformly over +-2 % and sends 128 data symbols. A
found burst decodes as noise when its SER against the sent symbols exceeds 0.4.
The lock alone is the clock flag without the class test (the same command with
``--no-hold``), and the last column the found share of ``capture.py --cases
32:3 40:3 48:3 56:3 64:3 --uniform 2 --payload 128 --spread --bursts 4000
--no-guard``, which draws the same bursts.

=== ======== ========= ======== =========== ============ ========== ========== ==========
L   Found    Missed by SER of   Decoding as Of those,    Clock flag Lock alone Found
             frequency found    noise       clock flag                         without
                                                                               the guard
=== ======== ========= ======== =========== ============ ========== ========== ==========
32  84.75 %  6.53 %    0.357    33.01 %     0 of 1,119   0          99.79 %    91.10 %
40  96.83 %  0.85 %    0.295    21.28 %     0 of 824     0          99.95 %    97.68 %
48  99.28 %  0.13 %    0.254    13.22 %     0 of 525     0.05 %     99.95 %    99.40 %
56  99.48 %  0         0.227    7.49 %      0 of 298     0.03 %     100 %      99.48 %
64  99.52 %  0         0.211    4.67 %      1 of 186     0.45 %     100 %      99.52 %
128 99.78 %  0         0.185    0.45 %      18 of 18     100 %      100 %      not run
=== ======== ========= ======== =========== ============ ========== ========== ==========

Shares of bursts decoding as noise and with the clock flag are of the found
bursts. With the lock alone nearly every found burst has the flag (1,118 of
the 1,119 that decode as noise at L = 32). With the class test the flag is set
on no burst at L = 32 and 40 at 3 dB and on fewer than 1 % from L = 48 to 64,
because the Q_HOLD table of those models asks for a class estimate of 6 dB and
more at L = 48 and 56 and 5 dB at 64. At L = 128 it is set on every found burst,
including the 18 that decode as noise. Those have slipped with a good
frequency estimate, which the hold rule does not cover.

Loss budget
~~~~~~~~~~~

``dv/model/measure/loss_budget.py`` (``make model-loss-budget``, outside CI)
runs one set of bursts through the receiver several times. Each run replaces one loop's output with the generator's truth:
the strobe positions (timing), the carrier phase of the equalized main path
(carrier), the residual frequency loaded at the end of the preamble in place of
the fine estimate (frequency), or fixed taps that minimize the squared error over the
whole burst with the true phase and the true symbols in the feedback line
(equalizer). The rounded run uses the RTL's sample words, taps and phase
rounding. A loss is the burst's Es/N0 less the Es/N0 at which theory gives the
measured SER.

The table gives the SER and loss at theory + 0.5 dB, 400 bursts of 2,048
symbols per figure with the conditions of ``make test-model-loss-qpsk``,
without pilots (``loss_budget.py --modulation 8psk --bursts 400``, likewise
for QPSK), with the earlier steps (a decision-directed step of 2^-8 and a
feedback step of half of it, ``--set eq_mu_dd=0.00390625 eq_mu_dfe_scale=0.5``)
and with the steps in force (a decision-directed step of 2^-9 and a feedback
step of twice it).

=============== =================== =================== =================== ===================
Case            8PSK, earlier steps 8PSK                QPSK, earlier steps QPSK
=============== =================== =================== =================== ===================
model           9.97e-3 (0.50 dB)   9.44e-3 (0.43 dB)   8.57e-4 (0.39 dB)   7.74e-4 (0.31 dB)
rounded         9.98e-3 (0.50 dB)   9.44e-3 (0.43 dB)   8.58e-4 (0.39 dB)   7.74e-4 (0.31 dB)
ideal timing    1.002e-2 (0.50 dB)  9.56e-3 (0.45 dB)   8.18e-4 (0.35 dB)   7.48e-4 (0.29 dB)
ideal carrier   9.29e-3 (0.41 dB)   8.79e-3 (0.35 dB)   7.91e-4 (0.33 dB)   7.25e-4 (0.27 dB)
true frequency  not run             9.30e-3 (0.42 dB)   8.45e-4 (0.38 dB)   7.63e-4 (0.30 dB)
ideal taps      8.38e-3 (0.30 dB)   8.38e-3 (0.30 dB)   6.69e-4 (0.21 dB)   6.69e-4 (0.21 dB)
all three ideal 7.48e-3 (0.17 dB)   7.48e-3 (0.17 dB)   5.79e-4 (0.11 dB)   5.79e-4 (0.11 dB)
=============== =================== =================== =================== ===================

The equalizer is the largest part of the 8PSK loss (0.20 dB with the earlier
steps), then the carrier loop (0.09 dB). With the steps in force they cost 0.13
and 0.08 dB, and 0.17 dB remains with all three ideal. Timing costs
nothing measurable at 8PSK (0.04 dB at QPSK), and the rounding of the
datapath changes the SER by at most 0.2 % (two further sets of 400 bursts). The fixed taps do not depend on
the steps, so their rows are the same. Other pairs of steps were run on the
same 400 8PSK bursts. The feedback step matters most, and a smaller
feed-forward step adds a little. The pair 2^-10 and 2^-8 gave 1 % fewer errors
than the pair in force, within the spread of the run. The table was not run again
when the pair was put in force.

The pair in force was first built into the RTL and the model and taken out
again, because one payload symbol of the 3 dB burst on carrier 12 of ``make
test-top-frequency_top`` lay 0.055 soft LSB from a decision boundary in the
model, the RTL decided it the other way, and with the larger feedback step the
differing decision moved the following soft values by 2 to 7 LSB. Such a
decision is now an explained difference (soft-symbol error bound, above), and on
the current RTL and model that test has no differing decision. The full RTL runs
with the pair give SER 9.947e-3 for 8PSK (``make targets-loss-8psk``, interval
9.834e-3 to 1.006e-2, which does not decide the target) and 8.435e-4 for QPSK
(``make targets-loss-qpsk``, interval 7.927e-4 to 8.975e-4), against 1.043e-2
and 9.23e-4 with the earlier steps.

========================== ========== ==========
Steps (feed-forward, DFE)  8PSK SER   loss
========================== ========== ==========
2^-8, 2^-9 (earlier)       9.97e-3    0.50 dB
2^-8, 2^-8                 9.82e-3    0.48 dB
2^-8, 2^-7                 9.80e-3    0.48 dB
2^-9, 2^-9                 9.64e-3    0.46 dB
2^-9, 2^-8 (in force)      9.44e-3    0.43 dB
2^-9, 2^-7                 9.46e-3    0.44 dB
2^-9, 2^-6                 9.68e-3    0.46 dB
2^-10, 2^-8                9.34e-3    0.42 dB
========================== ========== ==========

Decoding at 3 dB
~~~~~~~~~~~~~~~~

The capture check's decoding rule asks the found bursts at 3 dB (QPSK,
L = 64, 256 data symbols, no echo) for SER at most 0.174, the theory at
2.5 dB. The same bursts, noise and data run at each frequency offset
(``loss_budget.py --modulation qpsk --esn0 3 --freq 0 0.01 -0.01 0.02 -0.02
--echo 0 --payload 256 --bursts 400 --seed 51``). A burst counts as slipped
when more than half of its last 64 symbols are wrong.

====== ============ ======= ======= ======= ======= ========== ===========
Offset Model        Rounded Ideal   Ideal   Ideal   True       True
       (slipped)            timing  carrier taps    frequency  frequency
                                                    (slipped)  + 0.054 %
====== ============ ======= ======= ======= ======= ========== ===========
0      0.233 (44)   0.233   0.229   0.166   0.214   0.177 (1)  0.219
+1 %   0.232 (43)   0.231   0.227   0.166   0.221   0.175 (0)  0.214
-1 %   0.248 (48)   0.248   0.251   0.168   0.232   0.179 (0)  0.214
+2 %   0.240 (44)   0.240   0.233   0.168   0.228   0.181 (2)  0.223
-2 %   0.236 (47)   0.235   0.226   0.169   0.214   0.180 (1)  0.215
====== ============ ======= ======= ======= ======= ========== ===========

Fixed least-squares taps lower the SER by 0.011 to 0.022 at 3 dB, far from
the rule, and a few bursts (2 to 6 of 400) then fail the handoff checks.

The SER does not grow with the offset, so nothing in the front end or the
coarse derotation degrades at 2 %. The loss is in the carrier loop. With the
true residual frequency loaded at the end of the preamble the slips vanish and
the SER is 0.175 to 0.181. With the true frequency plus a Gaussian error of
0.054 % RMS, the bound for a 64-symbol preamble at 3 dB, it is 0.214 to 0.223
(``--cases frequency --frequency-error 0.054``). The fine estimate has
0.054 to 0.059 % RMS error at 3 dB (capture results above). The residual
frequency error therefore makes the payload loop slip by a quarter cycle
before its integrator pulls the frequency in. Other tracking gains (kp of
0.03, 0.045, 0.06 and 0.09 with ki of 3e-4, 6e-4 and 1e-3 rad per rad, on the
same 400 bursts at 0 and 2 %, ``--set carrier_kp_trk=... carrier_ki_trk=...``)
brought the SER to 0.219 at best at 0 % and 0.220 at 2 %, both with kp 0.06
and ki 6e-4. A payload loop fed by any estimate from a 64-symbol preamble
therefore stays above the rule.

Payload hold
~~~~~~~~~~~~

``make model-hold`` (``measure/hold.py``, outside CI) measures H_M(e), the
residual frequency at which 2 % of the payloads of modulation M at Es/N0 e
lose the phase, at the reset loop gains. Each point
runs 600 bursts with L = 64, 128 data symbols, the frequency uniform over
+-2 %, +-100 ppm, roll-off 0.25 and the preambles of all 32 carriers. The
frequency loaded at the first payload symbol is the true residual (as in the
loss budget) plus Delta with a random sign per burst, in place of the fine
estimate. Delta runs from 0 in steps of 5 units (cycles per sample x 2^16)
until more than half of the found bursts fail. A found burst fails when its
data SER against the sent symbols exceeds (p + 1 - 1/M) / 2, with p the SER
of M-PSK at e (exact for BPSK and QPSK, 2 Q(sqrt(2 Es/N0) sin(pi/8)) for
8PSK). H is the linear interpolation of the first 2 % crossing between grid
points. A point that already loses more than the share at Delta = 0 has no H.
It is printed as none and listed after the table. At a loss share of 0.2 %,
that of H' in doc/units.rst, the script prints its table beside that of
doc/units.rst. It fails when a point has no crossing within its grid or, at
that share, when the table of doc/units.rst cannot be read, but not on a
difference or a point without H. ``--bursts``, ``--modulation`` and ``--esn0`` shorten a run, and the points
run in ``--jobs`` processes (8 by default). The window search of a point is
made once and kept for every Delta, since it does not depend on the loaded
frequency. The full run took about 3 minutes with ``--jobs 3``.

On the models of commits 9d58810 and 02f4ed4 it gives the same figures, in
units:

====== ======= ======= =======
e (dB) BPSK    QPSK    8PSK
====== ======= ======= =======
3      126.6   28.7    7.4
4      138.9   35.9    7.8
5      149.4   41.7    12.7
6      162.2   49.5    11.6
7      175.0   60.2    10.4
8      183.3   65.3    15.2
9      193.3   75.4    16.4
10     200.5   81.6    18.8
11     207.0   90.0    21.8
12     215.1   95.0    26.5
13     220.0   100.2   28.8
14     224.1   107.0   35.5
====== ======= ======= =======

At 600 bursts a point, 2 % is 12 bursts, so the crossing moves by a few units
from one set of bursts to another, and the 8PSK column, whose grid steps are
as wide as H itself, is not monotonic. The model takes Q_HOLD from the table
of doc/interface.rst and does not derive it from these figures.

``make model-hold-tight`` (outside CI) runs the same measurement at a loss
share of 0.2 % (``--loss-share 0.002``) with 5,000 bursts a point, so that
the crossing rests on about 10 lost bursts. Each point's grid ends once more
than 2 % are lost (``--stop 0.02``), and the three modulations run in three
processes. Its figures are H' of doc/units.rst, against which the script
compares them. The full run took about 20 minutes on a shared
machine. On the model of commit 02f4ed4 it gives, in units:

====== ======= ======= =======
e (dB) BPSK    QPSK    8PSK
====== ======= ======= =======
3      112.3   13.3    none
4      126.4   21.0    none
5      140.2   33.1    none
6      151.5   38.2    none
7      165.4   49.5    0.6
8      176.0   56.7    4.3
9      186.1   65.7    9.4
10     193.8   72.9    11.6
11     200.4   80.8    15.6
12     206.2   88.6    20.9
13     211.0   93.3    25.3
14     215.9   100.8   30.3
====== ======= ======= =======

Between 4,969 and 5,000 bursts a point were found. At 3 to 6 dB, 8PSK loses
55, 32, 23 and 20 of its found bursts (1.11 % to 0.40 %) with Delta = 0, so
these points have no H. At 7 and 8 dB it loses 9 and 4 bursts at Delta = 0
and 17 and 11 at 5 units, so H lies inside the first grid step. At every
other point the grid point below the crossing loses 0 to 9 bursts and the one
above 11 to 82.

The clock flag at the implementation-loss points was counted with 256 data
symbols and 2,000 bursts per point, the conditions of ``make
test-model-loss-qpsk`` and ``-8psk`` otherwise (``impl_loss.py --modulation
8psk qpsk --pilots off --payload 256 --bursts 2000``). On the model of commit
8f32918 it is set on 648 of the 2,000 QPSK bursts at 10.85 dB (32.4 %), where
Q_HOLD is 8, and on none of the 8PSK bursts at 14.05 dB, where Q_HOLD is 13.
Without the echo (``--echo 0``) it is set on 1,684 of the QPSK bursts
(84.2 %) and on no 8PSK burst. The class is formed from the centre samples
ahead of the equalizer, so the -12 dB echo at T/2 counts as noise in it.

Known limits
------------

- A 32-symbol preamble is found in 84.3 % of bursts at 3 dB with +-2 % of
  frequency offset (``make test-model-detect-32``). Of the 47 misses in 300
  bursts, 12 have no peak, 5 fail the training, 5 the carrier lock and 25 the
  frequency test. Over 4,000 bursts with 128 data symbols 84.75 % are found,
  and 91.10 % without the guard (capture limit, above). A 40-symbol preamble
  is found in 96.83 % of the same bursts.
- CAPTURE - G lies below 2.0 % of the symbol rate (655.36 units) at L = 32 for
  classes 0 to 3 (609 to 652 units), so at 3 dB about four fifths of the
  bursts at +-2.0 % are missed at L = 32, and about 1 % are missed at 10 dB
  (capture limit, above).
- At L = 32, 48 and 56 and 3 dB the guard lets a few bursts at +2.5 % through:
  2 of 28,000 at L = 32 and 1 of 8,000 at each of L = 48 and 56, none at
  -2.5 %, and none of 8,000 at L = 40 (capture limit, above). They decode as
  noise with the clock flag clear. The 200 bursts per point of ``make
  test-model-capture`` find none.
- At 3 dB and L = 32 to 48, more than 1 % of the bursts at +-2.5 % are missed
  at the detector, in timing, in training or in the carrier lock before the
  frequency test, so ``make test-model-capture`` checks the 99 % missed by
  frequency at L = 64 only.
- At L = 32 and 10 dB, 2 of the 3,959 bursts found at +2.0 % decode as noise
  with the clock flag set (capture limit, above).
- Decoding at 3 dB stays above the capture check's SER rule (0.174) at every
  offset, 0.232 to 0.248 at L = 64. The loss budget above bounds it.
- At 3 dB the class test clears the clock flag of nearly every QPSK burst with
  a preamble of 64 symbols or fewer, and at the 8PSK implementation-loss point
  it clears the flag of 22 % of the bursts, whose class the echo lowers
  (payload hold, above).
- Found bursts that slip with a good frequency estimate keep the clock flag: 18
  of the 3,991 found QPSK bursts at L = 128 and 3 dB decode as noise with the
  flag set (capture limit, above).
- A half-symbol echo moves the estimated arrival towards the echo, because the
  estimator finds the peak of the received pulse. The arrival target is
  specified without echo.
