#!/usr/bin/env python3
"""Writes the constant tables of the carrier unit as Verilog case bodies.

cnr_carrier_sincos_table.vh: cos and sin of k pi / 1024, k = 0..256, scaled to
4096, packed {cos, sin} in 32 bits. Entries sit on the step edges, so a phase
of zero or any multiple of pi / 4 rotates exactly.

cnr_carrier_atan_table.vh: atan(2^-i) in cycles * 2^18, rounded, for the
iterations i = 0..11 of the arctangent.

cnr_carrier_fine_table.vh: for the fine frequency over J segments, indexed by
j = J - 1, the pre-shift s and the 16-bit mantissa m such that
  ((sum >>> s) * m + 2^21) >>> 22 = sum / (64 W(J)),  W(J) = J (J^2 - 1) / 6,
which is the slope in cycles per sample * 2^16 when sum is the increment sum
weighted by j (J - j) in cycles * 2^18. s is the position of the leading one
of W(J). Entries below J = 4 are zero.

cnr_carrier_guard_table.vh: the guard G that the frequency test takes off
CAPTURE, indexed by {j, q} with j = J - 1 for L = 8 J and q the Es/N0 class,
in cycles per sample * 2^16:
  G = max(0, ceil(4 s_L(e_q) - (819.2 - 737))),
  s_L(e) = 1.05 sqrt(6 / ((2 pi)^2 10^(e / 10) L (L^2 - 1))) * 32768,
where s_L(e) is the Cramer-Rao bound of a frequency estimate over L known
symbols at Es/N0 e in cycles per symbol, widened by the fixed-point estimate's
measured spread of 1.05 and taken to cycles per sample * 2^16, 819.2 is 2.5 %
of the symbol rate and 737 the reset CAPTURE. Only non-zero entries are
written, and the case default gives zero.

e_q is the Es/N0 in dB that a burst of class q is taken at: 3 dB for q = 0,
and for q >= 1 the larger of 3 dB and the Es/N0 at which a burst reaches
class q with probability 1e-4. On ideal samples the class test of threshold
T_q reads 7 X >= Y (1 + T_q / 8), where X = sum |S_j|^2 / (4 N0) is noncentral
chi-square with 2 J degrees of freedom and noncentrality 16 J Es/N0, and
Y = W / (N0 / 2), W the scatter of the samples about their segment means, is
chi-square with 14 J degrees of freedom, so
  P(class >= q) = ncf.sf((8 + T_q) / 8, 2 J, 14 J, 16 J 10^(e / 10))
with scipy.stats.ncf, the noncentral F distribution. G takes e_q unrounded.

cnr_carrier_hold_table.vh: the hold class Q_HOLD, indexed by {M, j} with M the
modulation code, the lowest q for which H'_M(e) >= 3 s_L(e) at
e = min(14, floor(e_q)), or 13 when no class up to 12 passes. H'_M is the
residual at which 0.2 % of the payloads lose the phase, measured at whole dB
from 3 to 14. It rises with e, and an Es/N0 at which more than 0.2 % are lost
at zero residual has none, so no class taken there passes. Only non-zero
entries are written.
"""

import math
import os
import sys

from scipy import optimize, stats

UNIT = 4096
ANGLE_W = 18
ATAN_STEPS = 12
SEGMENTS_MIN = 4
SEGMENTS_MAX = 32
POST_SHIFT = 22
ESN0_MIN_DB = 3
CLASS_THRESHOLDS = (128, 161, 202, 255, 321, 404, 508, 640, 806, 1014, 1277, 1608)
CLASS_FALSE_RATE = 1e-4
CLASS_BRACKET_DB = (-20.0, 40.0)
SPREAD = 1.05
GUARD_SIGMAS = 4.0
GUARD_EDGE = 0.025 * 32768
CAPTURE_RESET = 737
GUARD_W = 8
CLASS_W = 4
CLASSES = 12
HOLD_SIGMAS = 3.0
MOD_W = 2
MODULATIONS = {"BPSK": 0, "QPSK": 1, "8PSK": 2}

# residual frequency in cycles per sample * 2^16 at which 0.2 % of the payloads lose the phase, at the
# reset CR_KP_TRK and CR_KI_TRK, by Es/N0 from 3 to 14 dB, as measured by make model-hold-tight
# (doc/model.rst); None where more than 0.2 % are lost at zero residual
HOLD_ESN0_DB = list(range(3, 15))
HOLD_RESIDUAL = {
    "BPSK": [112.3, 126.4, 140.2, 151.5, 165.4, 176.0, 186.1, 193.8, 200.4, 206.2, 211.0, 215.9],
    "QPSK": [13.3, 21.0, 33.1, 38.2, 49.5, 56.7, 65.7, 72.9, 80.8, 88.6, 93.3, 100.8],
    "8PSK": [None, None, None, None, 0.6, 4.3, 9.4, 11.6, 15.6, 20.9, 25.3, 30.3],
}


def sincos_lines():
    lines = []
    for k in range(257):
        angle = k * math.pi / 1024.0
        c = int(round(UNIT * math.cos(angle)))
        s = int(round(UNIT * math.sin(angle)))
        lines.append(f"  9'd{k}: sincos_word = {{16'sd{c}, 16'sd{s}}};")
    return lines


def atan_lines():
    lines = []
    for step in range(ATAN_STEPS):
        value = math.floor(math.atan(2.0 ** -step) / (2 * math.pi) * (1 << ANGLE_W) + 0.5)
        lines.append(f"  {step}: atan_step = {ANGLE_W}'d{value};")
    return lines


def fine_entry(segments):
    weight = segments * (segments * segments - 1) // 6
    shift = weight.bit_length() - 1
    mantissa = math.floor((1 << (shift + 16)) / weight + 0.5)
    assert mantissa < 1 << 16
    exact = (1 << 30) / (64 * weight)
    check = (((1 << 30) >> shift) * mantissa + (1 << (POST_SHIFT - 1))) >> POST_SHIFT
    assert abs(check - exact) <= exact * 2.0 ** -15 + 1
    return shift, mantissa


def fine_lines():
    lines = []
    for segments in range(SEGMENTS_MIN, SEGMENTS_MAX + 1):
        shift, mantissa = fine_entry(segments)
        lines.append(f"  6'd{segments - 1}: fine_word = {{4'd{shift}, 16'd{mantissa}}};")
    return lines


def spread(length, esn0_db):
    snr = 10.0 ** (esn0_db / 10)
    bound = math.sqrt(6.0 / ((2 * math.pi) ** 2 * snr * length * (length * length - 1)))
    return SPREAD * bound * 32768


def class_rate(esn0_db, segments, esn0_class):
    snr = 10.0 ** (esn0_db / 10)
    ratio = (8 + CLASS_THRESHOLDS[esn0_class - 1]) / 8
    return stats.ncf.sf(ratio, 2 * segments, 14 * segments, 16 * segments * snr)


def class_esn0(segments, esn0_class):
    if esn0_class == 0:
        return ESN0_MIN_DB
    target = math.log(CLASS_FALSE_RATE)
    lowest = optimize.brentq(lambda esn0_db: math.log(class_rate(esn0_db, segments, esn0_class)) - target,
                             *CLASS_BRACKET_DB, xtol=1e-9)
    return max(ESN0_MIN_DB, lowest)


def guard_entry(segments, esn0_class):
    limit = GUARD_SIGMAS * spread(8 * segments, class_esn0(segments, esn0_class)) - (GUARD_EDGE - CAPTURE_RESET)
    return max(0, math.ceil(limit))


def hold_entry(modulation, segments):
    for esn0_class in range(CLASSES + 1):
        esn0_db = min(HOLD_ESN0_DB[-1], math.floor(class_esn0(segments, esn0_class)))
        residual = HOLD_RESIDUAL[modulation][HOLD_ESN0_DB.index(esn0_db)]
        if residual is not None and residual >= HOLD_SIGMAS * spread(8 * segments, esn0_db):
            return esn0_class
    return CLASSES + 1


# the guard table of doc/interface.rst, by preamble length and class 0 to 12, zero from L = 64 on
GUARD_ROWS = {
    32: [128, 128, 128, 128, 128, 128, 112, 88, 67, 50, 34, 21, 9],
    40: [68, 68, 68, 68, 68, 67, 48, 33, 19, 7, 0, 0, 0],
    48: [33, 33, 33, 33, 33, 26, 13, 2, 0, 0, 0, 0, 0],
    56: [9, 9, 9, 9, 9, 1, 0, 0, 0, 0, 0, 0, 0],
}

# the Q_HOLD table of doc/interface.rst, as runs of (first preamble length, class) up to L = 256
HOLD_RUNS = {
    "BPSK": [(32, 8), (40, 6), (48, 0)],
    "QPSK": [(32, 12), (40, 11), (48, 10), (56, 8), (72, 7), (80, 6), (120, 5), (144, 4), (168, 0)],
    "8PSK": [(32, 13), (88, 12), (104, 11), (112, 10), (136, 9), (248, 8)],
}


def hold_row(modulation, length):
    return [value for first, value in HOLD_RUNS[modulation] if first <= length][-1]


def guard_lines():
    for length in range(32, 8 * SEGMENTS_MAX + 1, 8):
        row = [guard_entry(length // 8, esn0_class) for esn0_class in range(CLASSES + 1)]
        assert row == GUARD_ROWS.get(length, [0] * (CLASSES + 1)), length
    lines = []
    for segments in range(SEGMENTS_MIN, SEGMENTS_MAX + 1):
        for esn0_class in range(CLASSES + 1):
            value = guard_entry(segments, esn0_class)
            assert value < 1 << GUARD_W
            if value:
                lines.append(f"  {{6'd{segments - 1}, {CLASS_W}'d{esn0_class}}}: guard = {GUARD_W}'d{value};")
    return lines


def hold_lines():
    lines = []
    for modulation, code in MODULATIONS.items():
        for segments in range(SEGMENTS_MIN, SEGMENTS_MAX + 1):
            value = hold_entry(modulation, segments)
            assert value == hold_row(modulation, 8 * segments), (modulation, 8 * segments)
            assert value < 1 << CLASS_W
            if value:
                lines.append(f"  {{{MOD_W}'d{code}, 6'd{segments - 1}}}: hold_class = {CLASS_W}'d{value};")
    return lines


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(os.path.abspath(__file__))
    with open(os.path.join(out_dir, "cnr_carrier_sincos_table.vh"), "w") as f:
        f.write("// generated by gen_carrier_tables.py\n")
        f.write("\n".join(sincos_lines()) + "\n")
    with open(os.path.join(out_dir, "cnr_carrier_atan_table.vh"), "w") as f:
        f.write("// generated by gen_carrier_tables.py\n")
        f.write("\n".join(atan_lines()) + "\n")
    with open(os.path.join(out_dir, "cnr_carrier_fine_table.vh"), "w") as f:
        f.write("// generated by gen_carrier_tables.py\n")
        f.write("\n".join(fine_lines()) + "\n")
    with open(os.path.join(out_dir, "cnr_carrier_guard_table.vh"), "w") as f:
        f.write("// generated by gen_carrier_tables.py\n")
        f.write("\n".join(guard_lines()) + "\n")
    with open(os.path.join(out_dir, "cnr_carrier_hold_table.vh"), "w") as f:
        f.write("// generated by gen_carrier_tables.py\n")
        f.write("\n".join(hold_lines()) + "\n")

if __name__ == "__main__":
    main()
