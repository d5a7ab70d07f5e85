Units
=====

Every unit is a fixed-latency pipeline that takes one slot record per clock. Per-carrier state is held in
``cnr_context_ram`` instances, each read at one stage and written at a later one. A read returns the carrier's
last write, including a write issued in the same cycle, and every read-modify-write span is checked against 16
cycles at elaboration. Each loop applies visit n's update at visit n+1. This document gives the algorithms and
the stage tables that the reference model and the RTL share.

Records between units
---------------------

Every field of a record other than valid is defined only when valid is high. While a timing record's valid is
low its control fields (count, symbol, select, kind, known value, preamble end, last, state, launch, abort, gap,
end, outcome, reason and lock) read zero. The preamble write port of the acquisition and timing units ignores
its carrier, word and data while the write enable is low, and a write to a word at or above MAX_PREAMBLE / 32
or a carrier at or above NUM_CARRIERS has no effect.

A launch record can also carry the last symbol or the end of the burst that it ends. Its symbol, end, outcome,
reason, lock and state then belong to the ending burst, whose state is training once its timing lock has
asserted, and the launched burst's state starts at its next record. A launch record that ends no burst, or that
also carries a flush, is in the timing state. A downstream unit therefore checks the ending burst's last
preamble symbol against that burst's own lock, also when the next launch comes one symbol after it. A timing
record that carries an abort has its last-symbol and preamble-end labels clear, and a preamble end is set only
on a record that sends its symbol.

The retire interface carries two kinds of report. A status report gives a burst's outcome, reason and status
fields. A tlast report (``ret_tlast`` high) names the burst by carrier and queue index alone, its outcome is
found, its reason none and every status field zero. A burst that sent data beats, found or aborted, is followed
by exactly one tlast report, and burst control holds its queue entry until then.

Ingest and matched filter
-------------------------

The DC blocker keeps a Q11.15 tracker per rail. Its output is sat12(x - floor((dc + 2^14) / 2^15)), and the
tracker is then updated by dc += floor((x 2^15 - dc) / 2^shift). A shift of 0 passes the sample through and
clears the tracker. A zero sample of a dropped beat enters the blocker like any other sample.

The matched filter is a 17-tap RRC at 2 samples per symbol with unit-energy coefficients in Q1.15. Its output
is round-half-up(sum c x / 2^13), four times the input scale, and its latency is 10 cycles. The record's frame
index is the frame of the input sample at the centre tap.

The derotator multiplies the replayed sample by gain / 4096 and by exp(-j 2 pi n f / 2^16), where f is the
burst's coarse frequency and n counts the carrier's replayed samples from the launch sample (n = 0). A unit
symbol at matched-filter amplitude A comes out at 4096 when the gain is round(2^24 / A).

The 16-bit phase is rounded to the nearest of 4,096 steps per cycle, whose sine and cosine come from quarter-wave
tables on the step edges (``rtl/gen_sincos_table.py``). The Q4.11 weight w = gain exp(-j theta) of the rounded
phase is then turned by the residual delta, the low 4 phase bits read as signed, to first order as w (1 - j delta).
A phase of zero is applied exactly, and any other phase to within delta^2 / 2 plus the rounding of 2 pi / 2^16
to 402 / 2^22, together under 6e-7 rad. Each weight component is rounded twice, once after the gain product and
once after the turn.

Acquisition
-----------

The history holds each rail at 10 bits: round-half-up after the programmable shift, saturated to +-511. The
unit registers the history shift and the matched-filter sample at its inputs and quantizes in the following
cycle, so the quantizer uses the shift of the sample's arrival cycle and the gain estimate sees a new shift
one clock later.

The rails are sized for the input level range of doc/interface.rst. At the reset shift of 5 a rail saturates
at a matched-filter word of 16,368, about twice the word at the pulse centre of a burst whose matched-filter
peak reaches the input's full scale (8,188). The samples between the pulse centres of such a burst also stay
below saturation (at most 463 on a rail in the model, roll-off 0.20, 24 LSB of noise). The weakest burst of the range, of radius 64 input LSB, spans 8 history LSB, and its gain
word is the largest that the Q4.12 word holds. Rails of 6 bits saturated 18 dB below full scale, and
stronger bursts then got two to four times too much gain. The reported peak, runner-up and threshold
saturate at 2^24 - 1, because S of a burst near full scale needs more bits than their fields hold. The
estimates are formed from the full sums.

The correlations, the threshold test and the peak search follow doc/interface.rst. The runner-up is the largest S
more than two candidates from the peak, passing or not. The gain is 2^24 / (2^shift sqrt((S - E) / (56 K)))
at the peak. The fractional timing is the parabola vertex v through the peak and its neighbours, corrected by
c1 v + c3 v^3 + c5 v^5 with c1 = 1.4738, c3 = -3.1371 and c5 = 5.1044 for every roll-off. The coarse frequency
is the angle of sum_k C_{k+1} C_k^* divided by 2 pi 16.

Candidates lie on the sample grid only. At L = 32 and 3 dB the sampling phase is the largest part of the
detector's loss, but candidates halfway between the two sample phases make false alarms more likely than the
Beta law from which the ETA table is computed, so they are not used. doc/known_issues.rst gives the bound and
the model's figures.

Both neighbours of the peak are evaluated at the window's own preamble length, even where they lie outside the
window. A peak on the first candidate takes the candidate before the window, and a peak on the last candidate
takes the candidate after it. The candidate before the window is evaluated in the carrier's previous sample
visit, which may belong to an abutting window of another length or to no window. The unit therefore keeps the
segment powers abs(C_k)^2 of each carrier's last sample and sums them at the new window's length when the
first candidate is evaluated. The candidate after the window is summed at the held length in the visit that
follows the last candidate.

Timing
------

The Farrow interpolator is a cubic Lagrange polynomial in mu on four samples. The derivative for the arrival
estimator comes from a separate 8-tap fractional-delay differentiator on samples base-4 to base+3, cubic in mu,
whose coefficients are generated by ``rtl/gen_farrow_tables.py``. Its residual slope bias is at most 0.00039
symbol over all mu.

A burst starts with seven interpolants before preamble symbol 0 (mid-points and symbols -3 to -1). The NCO step
is 1 + v samples per interpolant, where v = omega + Kp e, omega += Ki e, and e is the Gardner error of the last
symbol, applied per interpolant. The new omega saturates to -1/32 to 1/32 - 2^-28 samples per interpolant, and v,
which is formed from the new omega before that saturation, to -1/4 to 1/4 - 2^-28. A new step takes effect one
interpolant after its strobe. The loop runs on acquisition gains and takes its first update at preamble symbol 1,
so the error of symbol 0 is formed but not applied.

The lock test runs at preamble symbols 15, 31 and so on: it asserts when abs(sum a y)^2 >= TM_LOCK x 16 x sum
abs(y)^2 over the last 16 symbols, latches, and switches to the tracking gains at the next visit. If it has not
asserted within TM_TIMEOUT symbols, the burst ends missed (TIMING). With y in sample LSB, C = sum a y, E the sum
of floor((Re(y)^2 + Im(y)^2) / 2^10) over the block and W the TM_LOCK field (the threshold x 2^16), the test is
evaluated as floor(Re(C) / 32)^2 + floor(Im(C) / 32)^2 >= floor(W floor(E / 16) / 256) for every value that the
sample words allow.

The Gardner error e = Re(y(k - 1/2)^* (y(k - 1) - y(k))) / 2^s is formed on sample words. The product grows
with the square of the burst's amplitude, and the error shift s, which follows the coherent power of the
preamble, holds the gain of the loop within a factor of two of the register gains at every level. A burst
whose gain word is not exact (an estimate far off, or a gain word at its largest value) therefore keeps the
loop's bandwidth. The shift is measured on the sum C = sum a y of the current lock block over its n symbols so
far (n = 1, 2, 4, 8 or 16), in sample LSB, as

  Q = floor(Re(C) / n)^2 + floor(Im(C) / n)^2,

which is 2^24 at the unit radius. s is the position of Q's leading one less 24 where Q >= 2^24, 0 where
2^23 <= Q < 2^24, -1 where 2^22 <= Q < 2^23, and -2 below 2^22. The power P = Q / 2^24 then lies in
[1/2, 2) x 2^s for every P from 1/8 up to the input's full scale, and a burst with P in [1/2, 2) runs on the
register gains exactly. The sum is divided by n, not by the lock test's 32, because with a coarser word a
one-LSB difference in a single interpolant can select another shift for a burst near a threshold, and the
model and the RTL would then part. A launch sets s to 0. The shift is measured after preamble symbols 0, 1, 3
and 7 (n = 1, 2, 4 and 8) and at the end of every block of 16 preamble symbols up to and including the one on
which the lock asserts, and it holds from then to the end of the burst. Each visit's error uses the shift in
force before that visit. The early measurements bring a strong or weak burst to its shift before the acquisition gains
can pull the integrator far off, while later blocks of an unlocked burst correct a shift that noise set.

Each rail of the difference y(k - 1) - y(k) saturates to the range of a sample word, -8 to 8 - 2^-12 of the
unit radius, and the divided error, rounded down to 2^-12, saturates to the same range. With an ideal
raised-cosine pulse a noise-free burst at the unit radius keeps the error below 3.5 and each rail of the
difference below 3.1, at any timing offset and for every roll-off and modulation. The divided error is at
most twice the error at the unit radius, so the error limit acts only on noise peaks, and the rail limit also
on bursts above about 2.6 times the unit radius, whose Gardner products it caps.

The NCO keeps the position of the next interpolant, relative to the carrier's next input sample, in its
context. A visit forms at most two interpolants. When a symbol strobe and the midpoint after it fall in the
same input sample, the interpolant after the midpoint must take the symbol's update, which is written only at
the end of the visit. The context then holds the midpoint's position with a pending flag, and the next visit
adds its own step to it before it selects its strobes. A pending visit never forms two interpolants, because
the midpoint lies in the last quarter of its sample and the step differs from one sample by less than a
quarter.

The launch sample lies 7 samples before the burst's peak candidate, and the burst's first interpolant lies frac
samples after it. An interpolant at t samples after the launch sample is formed in the visit of sample floor(t)
+ 2, the newest of its four Farrow points. The first interpolant that the burst uses, the oldest in the
equalizer's window of preamble symbol 0, lies at least 1.5 samples after the launch sample, so its oldest Farrow
point is the launch sample at the earliest. Every unit therefore switches to the later burst at the launch
sample. A launch on a carrier ends the burst that is still running there. The ending burst keeps the strobes of
every visit up to and including the launch visit, and no later ones. The launch sample is already turned and
scaled for the later burst by the derotator, and it can enter the last interpolants of the ending burst as their
newest Farrow point. The equalizer and carrier units take the later burst from the launch record on. The last
symbol strobe that the ending burst receives is its last symbol, and its later data symbols leave as erasures
(doc/interface.rst).

The arrival estimator accumulates the coherent correlation C = sum a_k y(t_k) and the derivative correlation
D = sum a_k y'(t_k) over the preamble, and the curvature term kappa = g(0) + (2 / L) sum_{n=1..8} g(n) R(n),
where R(n) is the preamble's autocorrelation at lag n and g(n) the sampled second derivative of the raised-cosine
pulse (mean over the three roll-offs). The timing error is Re(C^* D) / (abs(C)^2 abs(kappa)), computed by a
non-restoring divider. The arrival is the mean of the preamble strobe positions t_k, each referred back to
symbol 0 at the nominal spacing of 2 samples per symbol, corrected by that error, so it is
mean_k (t_k - 2 k) plus the error, in samples. It is reported rounded to the nearest 1/128 sample (1/256
symbol).

The loop's clock-offset estimate is not used. A clock offset moves the mean strobe position by (L - 1) / 2
times the offset in symbols, at most 0.0032 symbol at L = 64 and 0.0064 at L = 128 for +-100 ppm. At the end of
a 64-symbol preamble the loop integrator omega_L has not settled, and the term (L - 1) omega_L that would remove
that drift adds more error than the drift itself.

========= ============================================================================================
Stage     Timing loop (read at stage 0, written at stage 13)
========= ============================================================================================
0         read the NCO, sample line, sequencer, loop, error shift and arrival contexts
1         NCO adds p + v and p + 2v, shift the sample line, read the preamble table
2         strobe select and next phase, write the NCO and line contexts
3         sequencer labels, Farrow coefficient sums, mu/6 and mu^2/2
4         write the sequencer context, mu^3/6
5 to 7    Farrow products, partial sums, final sum with saturation
8         symbol interpolant, Gardner difference, correlation sums
9         Gardner products, energy sum, block sum divided by n
10        Gardner error divided by 2^s, lock products, block power products
11        Kp e and Ki e, lock sum, block power
12        omega + Ki e and omega + Ki e + Kp e, lock compare, error shift from the block power, derivative
          output and sums
13        saturate, write the loop, error shift and arrival contexts
13 to 36  arrival tail: normalise, Re(C^* D) and abs(C)^2 abs(kappa), divide, round, pick the frame
========= ============================================================================================

The unit is split by pipeline section. Each context word is read, packed and unpacked inside the one module
that writes it back, through named field positions.

======================== ================================================================================
Module                   Content
======================== ================================================================================
``cnr_timing``           record pipeline, labels and flags, output record
``cnr_timing_line``      sample line context (written at stage 2) and the preamble table
``cnr_timing_nco``       interpolation NCO and its context
``cnr_timing_seq``       symbol sequencer and its context (written at stage 4)
``cnr_farrow``           cubic interpolator, stages 3 to 8
``cnr_timing_loop``      Gardner detector, loop filter, lock detector (``cnr_timing_lock``), loop context and
                         the error shift context
``cnr_timing_estimator`` preamble sums, differentiator (``cnr_timing_diff``, stages 2 to 12), arrival tail
                         (``cnr_timing_arrival``), arrival context
======================== ================================================================================

Equalizer
---------

The feed-forward filter has FF_TAPS taps at T/2 with its centre at index 2, and two decision-feedback taps.
Symbol k leaves at the strobe of symbol k+1, and the last symbol at the visit after its end record, with
zeros in its window in place of the interpolants that its burst did not produce. A burst that runs to its end
produces none after its last strobe, and a burst ended by a launch keeps those of the launch visit. A flush or
realignment that reaches the equalizer in the visit after the end record finds the last symbol already formed,
so that symbol still leaves with its end and the burst delivers all its data symbols. At a launch
the centre tap is 1 and every other tap 0, and the centre tap's imaginary part is never adapted. The carrier
rotation is applied to the feed-forward sum, the feedback is subtracted, and the slicer decides. The slicer,
which also gives the carrier unit's seed, pilot and ambiguity sectors, places its boundary lines at odd
multiples of pi/8 with the products of the rails and cos(pi/8) and sin(pi/8) held as 3784 / 4096 and
1567 / 4096, and a point whose product difference is exactly zero counts as lying on the non-negative side.
The LMS error e = reference - z (the known symbol on preamble and pilots, the decision on data) is rotated
back for the feed-forward update. The feed-forward step is 2^-LMS_MU, with the training shift on preamble symbols and the
decision-directed shift on every payload symbol, pilots included, and the feedback step is twice it. Pilots
keep the small step because a training step there lets the taps take up part of a carrier slip before the
carrier unit's pilot check has measured it (the carrier bench's slip cases at its own steps show this). The error power starts at 1 and is smoothed with 1/16.
Training ends on a preamble symbol whose smoothed error power, with that symbol's own error included, is
below TRAIN_THR. The last preamble symbol can end it too. Its error power is known only after the LMS stages,
so the equalizer passes its trained flag after each symbol's update to the carrier unit (``eqo_trained``),
whose end-of-preamble checks take the burst as tracking when that flag is set. In the payload the taps freeze
while the error power is above FREEZE_HI and resume below FREEZE_LO.

Carrier
-------

The rotation exp(-j theta) comes from a table of 257 entries per octant on the step edges, with theta rounded
to 2,048 steps per cycle, so a phase of zero and every seed sector are applied exactly. The phase detector gives
e = Im(z conj(d)) in radians, with d the known symbol on preamble and pilots and the
decision on data. The loop updates theta += f + kp e + ki e, then f += ki e. At the first preamble symbol the
error is taken before the seed, the phase is seeded with the 1/8-cycle sector of z a, and the update is added on
top of the seed. A lock metric L, which starts at 65535 / 2^16, is smoothed as L += (min(e^2, 65535 / 2^16) - L)
/ 8 and switches to the tracking gains the first time it falls below CR_LOCK. The start value is the largest that
L holds, so a larger squared error counts as that value. The burst moves from timing to training on the symbol
at which the timing lock asserts, and the equalizer's error power runs from the training state on. The fine
frequency of the preamble replaces the loop frequency at the first payload symbol.

Fine frequency
~~~~~~~~~~~~~~

The fine frequency is estimated from the equalizer's centre sample x_k of every preamble symbol k, taken ahead
of the feed-forward sum and the carrier rotation, so it depends neither on the carrier loop nor on the taps. The
equalizer passes that sample at stage 2 with the symbol's preamble and known-value labels and the launch. With
a_k the known symbol (+1 or -1), the products x_k a_k are summed over segments of 8 symbols::

   S_j = sum over i = 0..7 of x_(8j+i) a_(8j+i),   j = 0 .. J - 1,   J = L / 8

L comes from the command's segment count, so it is always a multiple of 8. The angle phi_j of each S_j is
formed by a vectoring CORDIC in units of 2^-18 cycle: a half turn when Re(S_j) < 0, then 12 iterations, each
turning the vector towards the real axis by atan(2^-i), i = 0 .. 11, with the shifted rails rounded down and the
angles rounded to the unit (``rtl/gen_carrier_tables.py``). The increments d_j = phi_j - phi_(j-1),
j = 1 .. J - 1, are wrapped to half a turn, and the fine frequency is the least-squares slope of the unwrapped
segment phases, written on the increments::

   fine = sum over j of j (J - j) d_j / (8 W(J))   cycles per symbol,   W(J) = J (J^2 - 1) / 6

The unit keeps two running sums per carrier, line += j d_j and slope += line, so that after each segment slope
equals the weighted sum of the segments so far, and no preamble length is needed before the end. The reported
word, in cycles per sample x 2^16, is ((slope >> s) m + 2^21) >> 22 with s the position of the leading one of
W(J) and m = round(2^(s + 16) / W(J)), tabulated for J = 4 to 32. The fixed-point estimate lies within one unit
of the same estimate in floating point on every burst of ``make model-fine-freq``, with 0.29 unit RMS, which is
the rounding of the word.

``make model-fine-freq`` measures the estimate against the generator's truth over QPSK bursts at Es/N0 3 dB
(2,000 per length, frequency uniform over +-2 % of the symbol rate, +-100 ppm, roll-off 0.25), beside the
Cramer-Rao bound of a data-aided estimate over L known symbols and the same estimate with 16-symbol segments.
Errors are in % of the symbol rate over the located bursts, coarse estimate included.

========= ======== ======== ============ ============ ============= =============
Preamble  Located  Bound    RMS, 8       Max, 8       RMS, 16       Max, 16
========= ======== ======== ============ ============ ============= =============
32        1,875    0.153 %  0.161 %      0.55 %       0.179 %       0.63 %
64        2,000    0.054 %  0.056 %      0.21 %       0.057 %       0.24 %
128       2,000    0.019 %  0.020 %      0.066 %      0.019 %       0.068 %
========= ======== ======== ============ ============ ============= =============

Segments of 16 symbols gain nothing at L = 128 and lose at 32 and 64, so the segments hold 8 symbols.

The same samples give the Es/N0 class of the capture guard. With the rails of x_k and of S_j taken to their top
bits by an arithmetic right shift of 6 (x'_k and S'_j), the unit sums over the preamble::

   E = sum over k of |x'_k|^2,   C = sum over j of |S'_j|^2,   s = C - E,   n = 8 E - C

s and n estimate 56 J times the signal and the noise power of a symbol, so s / n estimates Es/N0. The class q
is the number of i = 3 .. 14 for which 64 s >= T_i n, with T_i = round(64 x 10^(i / 10)) = 128, 161, 202, 255,
321, 404, 508, 640, 806, 1014, 1277 and 1608, so a class q of 1 or more holds estimates of q + 2 dB and up.
Like the fine word, E, C and q are formed at every segment close as though that segment were the last.

End-of-preamble checks
~~~~~~~~~~~~~~~~~~~~~~

At the last preamble symbol the burst needs, in order:

* the tracking state, reached at that symbol at the latest,
* carrier lock, which holds when the lock metric fell below CR_LOCK at any preamble symbol (the gear switch
  latches it),
* abs(coarse + fine) <= CAPTURE - G, and abs(coarse) <= CAPTURE as well when fewer than L / 2 preamble
  symbols lie from the first lock to the last preamble symbol, both counted (the lock came in the second half),
* the phase of sum z a, summed from the symbol at which the lock first asserts to the last preamble symbol,
  rounded to a multiple of 2 pi / M (M = 2, 4 or 8 for BPSK, QPSK and 8PSK), equal to zero.

The first failure gives the reason CARRIER, FREQUENCY or AMBIGUITY. The carrier lock flag of the descriptor is
the lock as it stands at the burst's last symbol, and with the class test q >= Q_HOLD of the last preamble
symbol, both taken before a launch on the same record clears the context. The class test is kept in the status
context from the last preamble symbol on and is clear before it.

The guard G and the hold class Q_HOLD of doc/interface.rst are tabulated for J = 4 to 32 by
``rtl/gen_carrier_tables.py``. Both take a burst of class q at e_q, a lower bound of its Es/N0 given the
class. The class is an estimate over the preamble and spreads widely at short preambles, so the lowest
estimate of a class, q + 2 dB, can lie well above the burst's Es/N0. By the distribution below, a burst at
10 dB and L = 32 reaches class 10, 2 dB above its Es/N0, with probability 0.02 and class 11 with probability
0.0012.

On ideal samples (x_k a_k = A plus complex white noise of variance N0, with no frequency residual or timing
error, both of which only lower the class) the test of threshold T_q reads 7/8 sum abs(S_j)^2 >= W (1 + T_q / 8),
with W = E - C / 8 the scatter of the samples about their segment means. sum abs(S_j)^2 / (4 N0) is noncentral
chi-square with 2 J degrees of freedom and noncentrality 16 J Es/N0, and W / (N0 / 2) is chi-square with
14 J degrees of freedom and independent of it, so a burst at Es/N0 e reaches class q or above with the
probability::

   P_L(q, e) = Pr(F >= (8 + T_q) / 8),  F noncentral F with 2 J and 14 J degrees of freedom
                                          and noncentrality 16 J 10^(e / 10)

e_q for q >= 1 is the Es/N0 at which P_L(q, e) = 10^-4, and never below 3 dB, the lowest Es/N0 at which the
requirements set a target. e_0 is 3 dB. At class 12 e_q lies 3.7 dB below the class's threshold at L = 32,
2.5 dB at L = 64 and 1.7 dB at L = 128. G takes e_q as it is::

   G = max(0, ceil(4 s_L(e_q) - (819.2 - 737)))
   s_L(e) = 1.05 sqrt(6 / ((2 pi)^2 10^(e / 10) L (L^2 - 1))) x 32768

s_L(e) is the Cramer-Rao bound of a frequency estimate over L known symbols at Es/N0 e in cycles per symbol,
widened by the spread of the fixed-point estimate over the bound (1.05, from the table above) and scaled to the
descriptor's units. 819.2 is 2.5 % of the symbol rate in those units and 737 the reset CAPTURE, so at the reset
CAPTURE a burst at 2.5 % lies at least 4 standard deviations of its estimate outside the limit at every
length and class, taken at e_q. The guard does not follow a CAPTURE written by software. It is zero from L = 64 on and in the high classes of
L = 40 to 56, and 9 or more at L = 32. The unit registers CAPTURE - G ahead of the compare, and the subtraction's
borrow, set when CAPTURE is below G, blocks the pass.

At L = 32 the preamble carries too little to separate 2.0 % from 2.5 % of the symbol rate at low Es/N0: at
3 dB the two offsets lie 164 units apart, 3.1 standard deviations of the estimate (52.5 units), so a limit
cannot both find nearly every burst at 2.0 % and miss nearly every burst at 2.5 %. At higher Es/N0 the
spread of the class costs as well, because the guard takes each class at the lowest Es/N0 that reaches it: at
L = 32 a class of 6 holds down to 3.7 dB, where it gives a limit of 625 units. The guard keeps 2.5 % missed
and takes the loss at 2.0 % (doc/known_issues.rst).

Q_HOLD(M, L) is the lowest class q at which the decision-directed loop is expected to hold the residual that
the estimate leaves::

   H'_M(e) >= 3 s_L(e),  e = min(14, floor(e_q))

H'_M(e) is the residual frequency, in the descriptor's units, at which 0.2 % of the payloads of modulation M at
Es/N0 e lose the phase, measured with ``make model-hold-tight`` (doc/model.rst) on the model of commit 02f4ed4
at the reset loop gains, with L = 64, 128 data symbols and 5,000 bursts a point. It counts every payload that
loses the phase, those that noise slips at zero residual included. It is given at whole dB and rises with e,
so e_q is taken down to the whole dB below it. Where more than 0.2 % of the payloads are lost at zero residual
there is no H' (none), and no class taken at that Es/N0 passes:

========== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====
e (dB)     3     4     5     6     7     8     9     10    11    12    13    14
========== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====
BPSK       112.3 126.4 140.2 151.5 165.4 176.0 186.1 193.8 200.4 206.2 211.0 215.9
QPSK       13.3  21.0  33.1  38.2  49.5  56.7  65.7  72.9  80.8  88.6  93.3  100.8
8PSK       none  none  none  none  0.6   4.3   9.4   11.6  15.6  20.9  25.3  30.3
========== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== ===== =====

A class for which no q up to 12 meets the test gives Q_HOLD = 13, and the flag is then never set. The table
holds for the reset values of CR_KP_TRK and CR_KI_TRK and does not follow other gains.

The same rule holds at every preamble length from 32 to MAX_PREAMBLE. It was chosen from the trade below
between misses and wrong sectors. ``make model-handoff`` runs each rule over the same 1,000 QPSK bursts per
point with 16 data symbols, frequency uniform over +-2 % of the symbol rate, +-100 ppm and roll-off 0.25. A
found burst counts as a wrong sector when the mean of z s^* over its first 16 data symbols (s the sent symbol)
lies more than pi / 4 from zero. The detector column counts windows without a passing candidate, and the
training column bursts that end in the timing or training state. E is the rule in force.

==== ======================= ============================= ===============
Rule Lock test               Ambiguity sum                 Sectors
==== ======================= ============================= ===============
A    last preamble symbol    from the first lock           1/8 cycle
B    any preamble symbol     from the first lock           1/8 cycle
C    any preamble symbol     symbols 1 to L - 1            1/8 cycle
D    last preamble symbol    from the first lock           2 pi / M
E    any preamble symbol     from the first lock           2 pi / M
F    none                    symbols L / 2 to L - 1        2 pi / M
==== ======================= ============================= ===============

===== ====== ========== ======== ======== ======== ======== ========= ========= ============
L     Es/N0  Rule       Found    Detector Training Carrier  Frequency Ambiguity Wrong sector
===== ====== ========== ======== ======== ======== ======== ========= ========= ============
32    3 dB   A          81.1 %   80       22       70       0         17        7
32    3 dB   B          84.3 %   80       22       20       1         34        8
32    3 dB   C          72.1 %   80       22       20       1         156       5
32    3 dB   D          82.8 %   80       22       70       0         0         7
32    3 dB   E          87.6 %   80       22       20       1         1         9
32    3 dB   F          89.4 %   80       22       0        1         3         9
32    10 dB  C          97.6 %   0        0        0        0         24        0
32    10 dB  others     100.0 %  0        0        0        0         0         0
64    3 dB   A, B       99.7 %   0        0        0        0         3         0
64    3 dB   C          94.9 %   0        0        0        0         51        0
64    3 dB   D, E, F    100.0 %  0        0        0        0         0         0
64    10 dB  all        100.0 %  0        0        0        0         0         0
128   3 dB   A          99.5 %   0        0        1        0         4         0
128   3 dB   B          99.6 %   0        0        0        0         4         0
128   3 dB   C          99.5 %   0        0        0        0         5         0
128   3 dB   D          99.8 %   0        0        1        0         1         0
128   3 dB   E          99.9 %   0        0        0        0         1         0
128   3 dB   F          100.0 %  0        0        0        0         0         0
128   10 dB  all        100.0 %  0        0        0        0         0         0
===== ====== ========== ======== ======== ======== ======== ========= ========= ============

Sectors of 2 pi / M (E against B) remove 33 of the 34 ambiguity misses at L = 32 and 3 dB for 1 more wrong
sector in 876 found bursts, because a residual below pi / M is pulled in by the payload's decisions and only a
larger one puts the payload in another sector. An 8PSK burst keeps 1/8-cycle sectors. Summing over the whole
preamble (C) costs 122 more misses at L = 32 and 48 more at L = 64, since the symbols before the loop has
settled pull the sum across a sector edge. Testing the lock at the last symbol (D against E) loses 48 bursts
at L = 32 for 2 fewer wrong sectors, since the lock metric crosses CR_LOCK in both directions at 3 dB. Dropping
the lock test (F) would find 18 more bursts at L = 32 with no more wrong sectors in this run, but the
specification asks for an explicit lock criterion at every handoff, so the latched lock stays. Lengths above
128 were not run and follow the rule of 128.

The coarse test after a late lock was measured with ``capture.py --cases 64:3 32:3 128:3 --spread --bursts
4000``, once with ``--rule coarse`` (the rule in force) and once with ``--rule plain`` (no coarse test), with
no guard (G = 0 at every length), on the same QPSK bursts at Es/N0 3 dB with 256 data symbols, +-100 ppm and
the preambles of all 32 carriers. The frequency error is that of the descriptor over the located bursts.

===== ====== ====================== ====================== ================ ================
L     Rule   Found at +2.0 / -2.0 % Found at +2.5 / -2.5 % RMS error        Max error
===== ====== ====================== ====================== ================ ================
32    coarse 77.78 / 78.08 %        157 / 173 of 4,000     0.160 to 0.164 % 0.57 to 0.69 %
32    plain  79.63 / 79.83 %        184 / 185 of 4,000     0.160 to 0.164 % 0.57 to 0.69 %
64    coarse 99.58 / 99.50 %        0 / 0 of 4,000         0.055 to 0.057 % 0.20 to 0.23 %
64    plain  99.60 / 99.53 %        0 / 0 of 4,000         0.055 to 0.057 % 0.20 to 0.23 %
128   both   99.80 / 99.72 %        0 / 0 of 4,000         0.019 to 0.020 % 0.065 to 0.088 %
===== ====== ====================== ====================== ================ ================

The coarse test costs one burst in 4,000 at each sign of 2.0 % at L = 64, with no burst found at 2.5 % either
way, and 1.8 % of the bursts at 2.0 % at L = 32, where it keeps 39 of 8,000 bursts at 2.5 % from being found.
At 10 dB both rules give the same outcome on every burst at every length.

At each pilot block the running sum of z p over the block is taken, and its phase is rounded to a multiple of
2 pi / M (M = 2, 4 or 8 for BPSK, QPSK and 8PSK). A slip is declared when that multiple is non-zero and the same
at two consecutive blocks, or when a block of at least two pilots gives a non-zero multiple. The phase is then
moved by that multiple, the slip count rises and the block history is cleared.

========= ============================================================================================
Stage     Equalizer and carrier loop (phase read at 0, written at 14)
========= ============================================================================================
0         record in, equalizer and phase contexts read
1         window select, pending-symbol logic, octant fold of the phase
2         feed-forward and feedback products, sine and cosine table, centre sample to the carrier unit
3         feed-forward partial sums, feedback sum, octant sign and swap
4         feed-forward sum y, rotation register
5         y exp(-j theta) products
6         z = rotated sum - feedback
7         slicer boundary products
8         slicer decision, record to the carrier unit
9         detector inputs, pilot and ambiguity sums
10        error select, sector products
11        kp e, ki e, e^2, sectors, slip test, seed
12        theta and f update, lock metric
13        snap, lock compare, ambiguity sum and lock count, pilot block history
14        context writes
========= ============================================================================================

========= ============================================================================================
Stage     Fine frequency and end of the preamble (segment context read at 1 and written at 3, slope
          context read at 15 and written at 19, status read at 21 and written at 23)
========= ============================================================================================
2         segment sum S_j + x_k a_k
3         segment context write, half turn of a closed sum
4 to 15   CORDIC iterations 0 to 11
16        increment d_j from the last segment's angle
17        j d_j
18        line and slope sums
19        slope context write, pre-shift by s, guard G from j and the class q, Q_HOLD from the
          modulation and j
20        product with m, rounding constant, limit CAPTURE - G, class test q >= Q_HOLD
21        fine word, capture compare
22        end-of-preamble decision, fine frequency to the loaded frequency and the class test to the
          status, clock flag from the lock and the class test
23        status and loaded frequency written, symbol record to the output unit
========= ============================================================================================

The Es/N0 class runs beside the arctangent. E and C are kept per carrier in a class context of 28 and 31
bits, which holds the largest sums of a 256-symbol preamble of full-scale samples. A launch clears the
segment, slope and class contexts at their writes, and the symbol of its own record is still counted for
the ending burst.

========= ============================================================================================
Stage     Es/N0 class (class context read at 4 and written at 6)
========= ============================================================================================
2         x'_k, zero on a record without a preamble symbol
3         squares of the rails of x'_k and of S'_j of the closed segment
4         terms abs(x'_k)^2 and abs(S'_j)^2, the second zero unless a segment closes
5         E and C with this record's terms
6         class context write, s = C - E and n = 8 E - C
7 to 9    64 s - T_i n for the 12 thresholds, over chunks of 11 bits of s and n from the lowest, each
          passing its sum divided by 2^11 and rounded down to the next
10        class q, the count of thresholds whose top chunk sum is not negative
11 to 19  q carried to the guard table and the class test
========= ============================================================================================

========= ============================================================================================
Stage     LMS loop (read at 0, written at 14)
========= ============================================================================================
9         e = reference - z
10        e exp(+j theta), abs(e)^2, feedback gradient products
11        back-rotated error, error power, feedback gradient sums
12        feed-forward gradient products, power smoothing, feedback taps
13        feed-forward taps, freeze and training decisions
14        write
========= ============================================================================================

Burst control
-------------

The accepted windows of a carrier sit in a window list in command order, walked by an open head and an
evaluation head. The open head opens its window at the carrier's first valid sample at or after the start and
writes that sample's number into the window's list position. A window whose start has passed before it became
the open head ends LATE, and its position is written with a late mark instead. The evaluation head tags one
candidate per valid sample, from 2 MAX_PREAMBLE - 1 samples after the first sample on, and passes a position
with the late mark in one visit without a candidate. Every position that the evaluation head reads therefore
holds a word written for its own window, which the bound checker of the queue asserts.

Only a record with a sample opens a window, ends it LATE or arms the open head. The matched filter gives a
record with a sample the frame of its centre-tap sample, eight samples of the carrier back, and a record
without one the live frame, which on a slow carrier can already lie past the start of a window that the next
valid sample still reaches in time.

The search part of a window's gap flag covers the samples from its first candidate to 2(L - 1) samples after
its last one. The burst's part is gathered in band and comes with the output unit's status report. Each list
position has a drop word, the sample number of the first drop at or after its window's first candidate. A
drop is written only to the oldest window opened since the drop before it, which the search context keeps as
the waiting position. A later window opened before that drop has no word of its own and takes, at its
evaluation, the word of the latest position before it that has one, which the context carries from one
evaluation to the next. The evaluation sets the flag when that word lies within the span. The carry is
dropped 2^11 samples after its drop, well after the last window that can use it has been evaluated.
The release logic reports the search part only for a window that has a status report or was missed at its
search, so a window that ends aborted without a launch reports the flag clear, like its other status fields.

A flush or realignment that takes a launched burst sends its abort in band on the carrier's next record with a
sample, as a launch is sent, because the replay lane advances only on those.

A flush or realignment marks every entry from the report pointer to the intake pointer as cut. The request
arrives one cycle after it takes effect, so a command taken in that cycle is left out of the count. An entry
whose found status report has come in and whose tlast report has not is kept instead, and it leaves with its
own outcome. A cut entry stays cut until its queue position is taken by a new command. The release logic reads a descriptor out only while descriptor assembly in the output unit is
empty, and that unit is ready only while it holds no descriptor. A descriptor that waits for the sink is
therefore the only one that has left its queue entry.

Output
------

Soft values are floor(32 z / 4096 + 1/2), saturated to -128..127. Each carrier has a 64-entry ring of real
symbols, each stored with its position in the carrier's beat stream. A data symbol that arrives while the ring
holds 64 symbols becomes an erasure, which takes no space, and any position without a stored symbol leaves as
an erasure. A per-carrier list of burst ends, QUEUE_DEPTH records deep (16 at 32 carriers), holds each end
position, so ``tlast`` and the retire report are exact however long the sink stalls.

The end list needs no more records than the carrier has queue entries in burst control. A burst gets an end
record only if it has a data symbol, or if it is found. Every queue entry waits for its window's ``tlast``
report, which the output unit sends after the ``tlast`` beat has left the port, and a flush or realignment
does not release the entry earlier. A window that never launched, and a burst flushed or missed before its
first data symbol, has no end record, and a descriptor that waits for the sink has left its entry only after
its own ``tlast`` report. The bound checker of the output unit asserts that no end record is written into a
full end list.

A window without a data symbol closes with a marker beat, which takes no position in the beat stream. The
arbiter keeps, per carrier, the queue index of the window on the stream, which moves on at every ``tlast``
beat, and one bit per queue entry that marks a window owed a marker. Burst control sets the bit for a window
that its demodulation head passes over without a launch (missed at the search, LATE, OVERLAP or rejected at
intake), and for every window from the demodulation head to the intake pointer when a flush or realignment
takes the carrier. The output unit sets it for a launched burst that ends or is flushed without a data
symbol. A carrier whose window on the stream is owed a marker sends the marker ahead of any stored beat.
Otherwise its beats belong to that window, because windows take positions in command order and each window
closes with one ``tlast``. The bound checker asserts that every end record met at the read side names the
window on the stream. A later window is launched only after burst control has passed the earlier ones, so a
marker bit is always set long before a later window's first symbol reaches the ring.

The tag of every beat comes from a table of one 16-bit word per queue entry, written when burst control takes
the command and read at the grant with the window on the stream as its index. Burst control holds each
descriptor until the window's ``tlast`` report, so the tag word of an entry is never rewritten while the
stream still needs it.

The full positions are counted in flops per carrier, and the RAMs keep only their low 12 bits. An end record
also keeps the carrier's ring write pointer after the last stored symbol of its burst. The arbiter compares
the ring head with its read position only while the ring read pointer differs from the pointer in the next end
record. The head then belongs to the burst being sent, less than 4,096 beats ahead of the read position, so
12 bits tell its position exactly. Both arrays hold two words per RAM line, and a write changes one word
under the write mask. The bound checker of the arbiter keeps the full positions beside the RAMs and checks
every beat against them.

============ ============ ========================================================== ===========
array        words        word                                                       bits
============ ============ ========================================================== ===========
ring         32 x 64      soft Q and I (16), position (12)                           57,344
end records  32 x 16      position (12), ring write pointer (7), abort (1), queue     12,800
                          index (5)
============ ============ ========================================================== ===========

The soft buffer is therefore 70,144 bits at the defaults (32 carriers, QUEUE_DEPTH 16), 2,192 bits per
carrier. This is the design figure. The positions are part of it because erasures take no buffer space. A sink
that takes one beat each time a carrier's ring has filled again leaves a run of erasures before each of the 64
stored symbols, with run lengths that the sink's timing sets (up to 4,032 in all within one burst), and
telling those runs apart takes at least 471 bits per carrier on top of the soft values.

Beside the buffer, the tag table holds 32 x 16 words of 16 bits (8,192 bits) with four words to a macro line,
and the marker bits and stream windows take 512 and 128 flops.
