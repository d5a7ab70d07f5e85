import math

import numpy as np

# build
NUM_CARRIERS = 32
MAX_PREAMBLE = 128
MAX_WINDOW = 64
FF_TAPS = 8
DFE_TAPS = 2
MAX_PAYLOAD = 4096
SPS = 2
REPLAY_DEPTH = 512               # frames

# matched filter
MF_TAPS = 17
MF_DELAY = 8                     # samples, centre tap
MF_COEF_FRAC = 15                # coefficient word Q1.15
MF_OUT_SHIFT = 13                # output = sum(coef * x) >> 13, i.e. 4x input scale
ROLLOFFS = (0.20, 0.25, 0.35)    # register codes 0, 1, 2

# word widths
IN_W = 12
MF_W = 16
UNIT = 4096                      # unit constellation radius on sample words
PHASE_W = 16                     # cycles * 2^16
GAIN_FRAC = 12                   # gain word Q4.12
SOFT_W = 8
SOFT_SCALE = 32
ARRIVAL_FRAC_W = 7               # 1/128 sample = 1/256 symbol
ACQ_FRAC_W = 8                   # acquisition fraction, signed, 1/128 sample
ETA_W = 16                       # eta_K as an unsigned 0.16 fraction
METRIC_W = 24                    # descriptor peak, runner-up and threshold, saturated

LAUNCH_LEAD = 7                  # samples ahead of the peak candidate

# ingest
DC_SHIFT = 12                    # dc += (x - dc) * 2^-DC_SHIFT per valid sample

# acquisition
SEGMENT = 8                      # symbols per segment
ACQ_W = 10                       # history rail width, signed
ACQ_SHIFT = 5                    # MF word >> ACQ_SHIFT, then saturate to ACQ_W
ETA_PFA = 3e-7                   # per-position false-alarm probability

# timing loop: Gardner error at unit radius, gains per symbol (the registers hold
# them per interpolant, half of these), kp in samples per unit error and ki in
# samples per symbol per unit error
TIMING_KP_ACQ = 2 * 1311 / 2 ** 16
TIMING_KI_ACQ = 2 * 1594 / 2 ** 24
TIMING_KP_TRK = 2 * 328 / 2 ** 16
TIMING_KI_TRK = 2 * 210 / 2 ** 24
TIMING_LOCK_THRESH = 32768 / 2 ** 16   # |sum a y|^2 / (16 sum |y|^2), last 16 preamble symbols
TIMING_LOCK_SPAN = 16                  # lock test at preamble symbols 15, 31, ...
TIMING_LOCK_TIMEOUT = 48               # symbols
TIMING_PRE_INTERPOLANTS = 7            # before preamble symbol 0

# arrival estimator
DIFF_TAPS = 8                    # fractional-delay differentiator length, samples
DIFF_ORDER = 3                   # polynomial order of its Farrow form in mu

# equalizer
FF_CENTRE = 2                    # centre tap, counted from the newest interpolant
EQ_MU_TRAIN = 2.0 ** -7          # LMS step on known symbols, per unit radius^2
EQ_MU_DD = 2.0 ** -9             # LMS step on decisions
EQ_MU_DFE_SCALE = 2.0            # feedback step relative to the feed-forward step
EQ_POWER_SHIFT = 4               # error power smoothing 2^-4 per symbol, from 1
EQ_TRAIN_THRESH = 16384 / 2 ** 14   # error power, unit radius^2, training to tracking
EQ_FREEZE_ON = 19661 / 2 ** 14      # error power above which the payload freezes
EQ_FREEZE_OFF = 16384 / 2 ** 14     # error power below which it resumes

# carrier loop: phase error Im(z d*) in rad at unit radius, gains in rad per rad
# (the registers hold them in cycles per rad)
CARRIER_KP_ACQ = 2 * math.pi * 417 / 2 ** 16
CARRIER_KI_ACQ = 2 * math.pi * 1335 / 2 ** 24
CARRIER_KP_TRK = 2 * math.pi * 313 / 2 ** 16
CARRIER_KI_TRK = 2 * math.pi * 801 / 2 ** 24
CARRIER_LOCK_SHIFT = 3           # lock metric smoothing 2^-3 per symbol
CARRIER_LOCK_START = 65535 / 2 ** 16   # lock metric at the launch, rad^2, the largest it holds
CARRIER_LOCK_THRESH = 26214 / 2 ** 16   # smoothed squared phase error, rad^2
FINE_SEGMENT = 8                 # preamble symbols per segment of the fine frequency estimate
FINE_ANGLE_W = 18                # segment angles, cycles * 2^18
FINE_CORDIC_STEPS = 12           # arctangent iterations
FINE_POST_SHIFT = 22             # final shift of the scaled slope
CAPTURE_LIMIT = 2 * 737 / 2 ** 16   # |coarse + fine| limit, fraction of symbol rate (2.25 %)

# guard G taken off the capture limit, cycles per sample * 2^16, by preamble length and Es/N0
# class q = 0 .. 12, and none from L = 64 on
CAPTURE_GUARD = {
    32: (128, 128, 128, 128, 128, 128, 112, 88, 67, 50, 34, 21, 9),
    40: (68, 68, 68, 68, 68, 67, 48, 33, 19, 7, 0, 0, 0),
    48: (33, 33, 33, 33, 33, 26, 13, 2, 0, 0, 0, 0, 0),
    56: (9, 9, 9, 9, 9, 1, 0, 0, 0, 0, 0, 0, 0),
}

# lowest class Q_HOLD at which the descriptor's clock flag may be set, by modulation, as
# (first preamble length, class) steps that hold up to the next step; 13 is never set
HOLD_CLASS = {
    "bpsk": ((32, 8), (40, 6), (48, 0)),
    "qpsk": ((32, 12), (40, 11), (48, 10), (56, 8), (72, 7), (80, 6), (120, 5), (144, 4), (168, 0)),
    "8psk": ((32, 13), (88, 12), (104, 11), (112, 10), (136, 9), (248, 8)),
}

# Es/N0 class: rails taken to their top bits by this shift, and the thresholds on 64 s / n,
# round(64 x 10^(i / 10)) for i = 3 .. 14
CLASS_SHIFT = 6
CLASS_THRESHOLDS = (128, 161, 202, 255, 321, 404, 508, 640, 806, 1014, 1277, 1608)


def eta_code(eta):
    return min((1 << ETA_W) - 1, int(math.ceil(eta * (1 << ETA_W))))


def capture_guard(preamble, esn0_class):
    """G as a fraction of the symbol rate, on the scale of CAPTURE_LIMIT, for each class."""
    esn0_class = np.asarray(esn0_class)
    if preamble not in CAPTURE_GUARD:
        return np.zeros(esn0_class.shape)
    return SPS * np.asarray(CAPTURE_GUARD[preamble])[esn0_class] / 2 ** PHASE_W


def hold_class(modulation, preamble):
    """Q_HOLD of a modulation and preamble length."""
    steps = HOLD_CLASS[modulation]
    return [value for first, value in steps if first <= preamble][-1]
