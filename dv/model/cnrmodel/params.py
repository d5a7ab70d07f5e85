import math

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

LAUNCH_LEAD = 8                  # samples ahead of the peak candidate

# ingest
DC_SHIFT = 12                    # dc += (x - dc) * 2^-DC_SHIFT per valid sample

# acquisition
SEGMENT = 8                      # symbols per segment
ACQ_W = 6                        # history rail width, signed
ACQ_SHIFT = 5                    # MF word >> ACQ_SHIFT, then saturate to ACQ_W
ETA_PFA = 3e-7                   # per-position false-alarm probability

# timing loop: Gardner error at unit radius, kp in samples per unit error,
# ki in samples per symbol per unit error
TIMING_KP_ACQ = 0.040
TIMING_KI_ACQ = 1.9e-4
TIMING_KP_TRK = 0.010
TIMING_KI_TRK = 2.5e-5
TIMING_ACQ_SYMBOLS = 24          # payload symbols on acquisition gains
CLOCK_MIN_SYMBOLS = 512          # tracked symbols before the mean period corrects arrival
TIMING_LOCK_THRESH = 0.50        # |sum s y|^2 / (8 sum |y|^2), last 8 preamble symbols
TIMING_LOCK_TIMEOUT = 48         # preamble symbol by which timing lock must assert

# arrival estimator
DIFF_TAPS = 8                    # fractional-delay differentiator length, samples
DIFF_ORDER = 3                   # polynomial order of its Farrow form in mu

# equalizer
EQ_MU_TRAIN = 0.010              # LMS step on known symbols, per unit radius^2
EQ_MU_DD_FAST = 0.006            # LMS step on decisions, first payload symbols
EQ_DD_FAST_SYMBOLS = 256         # payload symbols on the fast step
EQ_MU_DD = 0.003                 # LMS step on decisions after that
EQ_MU_DFE_SCALE = 1.0            # DFE step relative to the feed-forward step
EQ_POWER_SHIFT = 4               # error power smoothing 2^-4 per symbol
EQ_TRAIN_THRESH = 1.00           # error power, unit radius^2, training to tracking
EQ_FREEZE_ON = 1.20              # error power above which adaptation freezes
EQ_FREEZE_OFF = 1.00             # error power below which it resumes

# carrier loop: phase error Im(z d*) at unit radius, kp in rad per unit
# error, ki in rad per symbol per unit error
CARRIER_KP_ACQ = 0.040
CARRIER_KI_ACQ = 0.0005
CARRIER_KP_TRK = 0.030
CARRIER_KI_TRK = 0.0003
CARRIER_LOCK_SHIFT = 4           # lock metric smoothing 2^-4 per symbol
CARRIER_LOCK_THRESH = 0.40       # smoothed Re(z d*), unit radius
CARRIER_LOCK_MIN = 16            # symbols on acquisition gains at least
CAPTURE_LIMIT = 0.0225           # |coarse + fine| limit, fraction of symbol rate


def eta_code(eta):
    return min((1 << ETA_W) - 1, int(math.ceil(eta * (1 << ETA_W))))
