#!/usr/bin/env python3
"""Write rtl/cnr_farrow_tables.vh, the pulse-shape constants of the timing and acquisition units.

The fractional-delay differentiator is a least-squares fit of j*omega over the
raised-cosine band of the widest roll-off (0.35), weighted by the spectrum of
the 0.35 pulse. The same table serves every roll-off.

The arrival estimator divides by its gain kappa = g(0) + 2 sum g(n) R(n) / L,
where g(n) is the slope of the differentiator output against strobe offset for
a pulse n symbols away (mean over mu) and R(n) the preamble autocorrelation.
Neither unit sees the roll-off, so g(n) is the mean over the three roll-offs.

The acquisition fraction maps the parabola vertex v through S at the peak and
its neighbours to the pulse offset with c1 v + c3 v^3 + c5 v^5. The polynomial
is one least-squares fit over the squared pulses of all three roll-offs.

Run with --report to print the differentiator bias, the spread of g(n) and
the residual of the fraction correction for each roll-off.
"""

import argparse
import pathlib

import numpy as np

SPS = 2
DIFF_TAPS = 8
DIFF_FIRST = -4          # first tap relative to the interval base sample
DIFF_ORDER = 3           # polynomial order in mu
DIFF_FRAC = 13           # coefficient word Q2.13
DESIGN_ALPHA = 0.35
ROLLOFFS = (0.20, 0.25, 0.35)
KAPPA_LAGS = 8
KAPPA_FRAC = 12          # g(n) as signed Q.12
FRAC_C1_FRAC = 13
FRAC_C3_FRAC = 13
FRAC_C5_FRAC = 12
RECIP_FRAC = 20          # 1/L as an unsigned Q0.20 word
MF_TAPS = 17
MF_FRAC = 15
MAX_SEGMENTS = 32


def rrc(t, alpha):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4.0 * alpha * t) - 1.0) < 1e-9
    rest = ~(zero | edge)
    out[zero] = 1.0 - alpha + 4.0 * alpha / np.pi
    out[edge] = (alpha / np.sqrt(2.0)) * ((1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * alpha))
                                          + (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * alpha)))
    tr = t[rest]
    out[rest] = ((np.sin(np.pi * tr * (1.0 - alpha)) + 4.0 * alpha * tr * np.cos(np.pi * tr * (1.0 + alpha)))
                 / (np.pi * tr * (1.0 - (4.0 * alpha * tr) ** 2)))
    return out


def matched_filter(alpha):
    taps = rrc((np.arange(MF_TAPS) - MF_TAPS // 2) / SPS, alpha)
    taps /= np.sqrt(np.sum(taps ** 2))
    return np.round(taps * (1 << MF_FRAC)) / (1 << MF_FRAC)


def pulse(t, alpha):
    """Transmit RRC through the quantized matched filter, t in samples, peak near 1."""
    out = np.zeros_like(np.asarray(t, dtype=float))
    for i, tap in enumerate(matched_filter(alpha)):
        out += tap * rrc((t - (i - MF_TAPS // 2)) / SPS, alpha) / np.sqrt(SPS)
    return out


def curvature(alpha):
    step = 1e-3
    v = pulse(np.array([-step, 0.0, step]), alpha)
    return (v[0] - 2.0 * v[1] + v[2]) / step ** 2 / v[1]


def lag_slopes(table, alpha, grid=32, step=1e-3):
    """g(0..KAPPA_LAGS) for one roll-off, mean over mu."""
    coef = table / float(1 << DIFF_FRAC)
    mus = (np.arange(grid) + 0.5) / grid
    weights = (mus[:, None] ** np.arange(DIFF_ORDER + 1)) @ coef
    offsets = np.arange(DIFF_TAPS) + DIFF_FIRST
    slopes = []
    for lag in range(KAPPA_LAGS + 1):
        x = offsets[None, :] - mus[:, None] + SPS * lag
        upper = np.sum(weights * pulse(x + step, alpha), axis=-1)
        lower = np.sum(weights * pulse(x - step, alpha), axis=-1)
        slopes.append(np.mean((upper - lower) / (2 * step)))
    return np.array(slopes)


def kappa_lags(table):
    return np.mean([lag_slopes(table, alpha) for alpha in ROLLOFFS], axis=0)


def vertex_curve(alpha, points=201):
    """(vertex, true offset) of the parabola through S over offsets -0.5 .. 0.5 sample."""
    offset = np.linspace(-0.5, 0.5, points)
    peak = pulse(np.array([0.0]), alpha)[0]
    shape = lambda t: (pulse(t, alpha) / peak) ** 2
    before, centre, after = shape(-1 - offset), shape(-offset), shape(1 - offset)
    vertex = 0.5 * (before - after) / (before - 2 * centre + after)
    return vertex, offset


def odd_polynomial(v):
    return np.stack([v, v ** 3, v ** 5], axis=-1)


def frac_correction():
    curves = [vertex_curve(alpha) for alpha in ROLLOFFS]
    vertex = np.concatenate([c[0] for c in curves])
    offset = np.concatenate([c[1] for c in curves])
    coefficients, *_ = np.linalg.lstsq(odd_polynomial(vertex), offset, rcond=None)
    return coefficients


def design_differentiator(grid=64, points=128, floor=0.02):
    band = np.pi * (1.0 + DESIGN_ALPHA) / SPS
    omega = np.linspace(0.0, band, points)
    f_sym = omega / np.pi
    edge = (1.0 - DESIGN_ALPHA) / 2.0
    weight = np.where(f_sym <= edge, 1.0, 0.5 * (1.0 + np.cos(np.pi / DESIGN_ALPHA * (f_sym - edge))))
    weight = np.sqrt(np.maximum(weight, floor))
    rows, rhs = [], []
    for mu in (np.arange(grid) + 0.5) / grid:
        powers = mu ** np.arange(DIFF_ORDER + 1)
        offsets = np.arange(DIFF_TAPS) + DIFF_FIRST - mu
        for part, target in ((np.cos, 0.0), (np.sin, 1.0)):
            basis = part(np.outer(omega, offsets))
            rows.append((weight[:, None, None] * basis[:, None, :] * powers[None, :, None]).reshape(points, -1))
            rhs.append(weight * omega * target)
    solution, *_ = np.linalg.lstsq(np.concatenate(rows), np.concatenate(rhs), rcond=None)
    return solution.reshape(DIFF_ORDER + 1, DIFF_TAPS)


def quantized_table():
    return np.round(design_differentiator() * (1 << DIFF_FRAC)).astype(np.int64)


def slope_bias(table, alpha, mus):
    coef = table / float(1 << DIFF_FRAC)
    offsets = np.arange(DIFF_TAPS) + DIFF_FIRST
    return np.array([np.sum((mu ** np.arange(DIFF_ORDER + 1)) @ coef * pulse(offsets - mu, alpha)) for mu in mus])


def lagrange_bias(alpha, mus):
    out = []
    for mu in mus:
        weights = np.array([-(3 * mu ** 2 - 6 * mu + 2) / 6, (3 * mu ** 2 - 4 * mu - 1) / 2,
                            -(3 * mu ** 2 - 2 * mu - 2) / 2, (3 * mu ** 2 - 1) / 6])
        out.append(np.sum(weights * pulse(np.arange(4) - 1 - mu, alpha)))
    return np.array(out)


def vh_text(table):
    lines = ["// generated by rtl/gen_farrow_tables.py, do not edit", "",
             "// every includer uses only part of these tables",
             "/* verilator lint_off UNUSEDPARAM */", ""]
    lines.append(f"localparam integer DIFF_TAPS = {DIFF_TAPS};")
    lines.append(f"localparam integer DIFF_ORDER = {DIFF_ORDER};")
    lines.append(f"localparam integer DIFF_FRAC = {DIFF_FRAC};")
    lines.append("")
    lines.append("// differentiator coefficient of power p and tap j at [16*(p*DIFF_TAPS+j) +: 16]")
    words = []
    for p in reversed(range(DIFF_ORDER + 1)):
        for j in reversed(range(DIFF_TAPS)):
            words.append(f"16'h{int(table[p, j]) & 0xFFFF:04X}")
    lines.append(f"localparam [16*DIFF_TAPS*(DIFF_ORDER+1)-1:0] DIFF_COEF = {{")
    for start in range(0, len(words), 8):
        tail = "," if start + 8 < len(words) else ""
        lines.append("    " + ", ".join(words[start:start + 8]) + tail)
    lines.append("};")
    lines.append("")
    lags = np.round(kappa_lags(table) * (1 << KAPPA_FRAC)).astype(np.int64)
    lines.append("// estimator slope g(n) for a pulse n symbols away, mean over the roll-offs, signed Q.12 at [16*n +: 16]")
    lines.append(f"localparam integer KAPPA_LAGS = {KAPPA_LAGS};")
    lines.append(f"localparam integer KAPPA_FRAC = {KAPPA_FRAC};")
    words = ", ".join(f"16'h{int(v) & 0xFFFF:04X}" for v in reversed(lags))
    lines.append(f"localparam [16*(KAPPA_LAGS+1)-1:0] KAPPA_LAG = {{{words}}};")
    lines.append("")
    c1, c3, c5 = frac_correction()
    lines.append("// acquisition vertex correction c1 v + c3 v^3 + c5 v^5, c1 and c3 in Q.13, c5 in Q.12")
    lines.append(f"localparam integer FRAC_C1 = {int(round(c1 * (1 << FRAC_C1_FRAC)))};")
    lines.append(f"localparam integer FRAC_C3 = {int(round(c3 * (1 << FRAC_C3_FRAC)))};")
    lines.append(f"localparam integer FRAC_C5 = {int(round(c5 * (1 << FRAC_C5_FRAC)))};")
    lines.append("")
    lines.append("// 1/L for L = 8*segments, unsigned Q0.20")
    lines.append(f"localparam integer RECIP_FRAC = {RECIP_FRAC};")
    lines.append("function automatic [15:0] recip_length(input [5:0] segments);")
    lines.append("  begin")
    lines.append("    case (segments)")
    for segments in range(4, MAX_SEGMENTS + 1):
        value = int(round((1 << RECIP_FRAC) / (8 * segments)))
        lines.append(f"      6'd{segments}: recip_length = 16'd{value};")
    lines.append("      default: recip_length = 16'd0;")
    lines.append("    endcase")
    lines.append("  end")
    lines.append("endfunction")
    lines.append("")
    lines.append("/* verilator lint_on UNUSEDPARAM */")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(pathlib.Path(__file__).with_name("cnr_farrow_tables.vh")))
    parser.add_argument("--report", action="store_true")
    args = parser.parse_args()
    table = quantized_table()
    pathlib.Path(args.out).write_text(vh_text(table))
    if args.report:
        mus = np.arange(256) / 256.0
        mean_lags = kappa_lags(table)
        coefficients = frac_correction()
        print("g(n), mean over roll-offs:", " ".join(f"{v:+.5f}" for v in mean_lags))
        print("fraction correction:", " ".join(f"{v:.6f}" for v in coefficients))
        for alpha in ROLLOFFS:
            own = lag_slopes(table, alpha)
            vertex, offset = vertex_curve(alpha)
            own_fit, *_ = np.linalg.lstsq(odd_polynomial(vertex), offset, rcond=None)
            residual = odd_polynomial(vertex) @ coefficients - offset
            print(f"roll-off {alpha:.2f}: g(n) " + " ".join(f"{v:+.5f}" for v in own)
                  + f"; fraction residual max {np.max(np.abs(residual)):.4f} sample, "
                  f"own fit {np.max(np.abs(odd_polynomial(vertex) @ own_fit - offset)):.4f}, "
                  f"vertex alone {np.max(np.abs(vertex - offset)):.4f}")
            bias = slope_bias(table, alpha, mus)
            lagrange = lagrange_bias(alpha, mus)
            kappa = curvature(alpha)
            print(f"roll-off {alpha:.2f}: curvature {kappa:.4f}/sample^2, "
                  f"differentiator bias max {np.max(np.abs(bias)):.5f} rms {np.sqrt(np.mean(bias ** 2)):.5f}, "
                  f"timing {np.max(np.abs(bias / kappa)) / SPS:.5f} symbol max; "
                  f"cubic Lagrange max {np.max(np.abs(lagrange)):.4f}, "
                  f"timing rms {np.sqrt(np.mean((lagrange / kappa) ** 2)) / SPS:.4f} symbol")


if __name__ == "__main__":
    main()
