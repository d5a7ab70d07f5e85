import argparse
import sys

from common import np, verdict

from cnrmodel import interp

TARGET = 0.02


def bias_curve(alpha, method, taps=None, order=None):
    """Arrival bias in symbols against mu for a lone raised-cosine pulse."""
    mu = np.linspace(0.0, 1.0, 256, endpoint=False)
    curvature = interp.raised_cosine_curvature(alpha)
    if method == "lagrange":
        slope = interp.sample_pulse_derivative(alpha, mu, "lagrange")
    elif method == "shared":
        weights, first = interp.differentiator(mu)
        offsets = np.arange(weights.shape[-1]) + first
        t = (offsets[None, :] - mu[:, None]) / 2.0
        slope = np.sum(weights * interp.raised_cosine(t, alpha), axis=-1)
    else:
        table, first = interp.differentiator_table(alpha, taps, order)
        weights = (mu[:, None] ** np.arange(order + 1)) @ table
        offsets = np.arange(taps) + first
        t = (offsets[None, :] - mu[:, None]) / 2.0
        slope = np.sum(weights * interp.raised_cosine(t, alpha), axis=-1)
    return mu, slope, -slope / curvature / 2.0


def main():
    parser = argparse.ArgumentParser(description="arrival bias of the derivative against mu")
    parser.add_argument("--rolloff", type=float, nargs="*", default=[0.20, 0.25, 0.35])
    args = parser.parse_args()

    ok = True
    print("cubic Lagrange derivative (Farrow polynomial)")
    print("rolloff  slope at mu=0 (per sample)  bias RMS over mu (sym)  bias max (sym)")
    for alpha in args.rolloff:
        mu, slope, bias = bias_curve(alpha, "lagrange")
        print(f" {alpha:.2f}    {slope[0]:+.4f}                     {np.sqrt(np.mean(bias ** 2)):.4f}"
              f"                  {np.max(np.abs(bias)):.4f}")

    print("fractional-delay differentiator designed for each roll-off, cubic in mu")
    print("rolloff  taps  bias RMS over mu (sym)  bias max (sym)")
    for alpha in args.rolloff:
        for taps in (4, 6, 8, 10):
            _, _, bias = bias_curve(alpha, "differentiator", taps, 3)
            rms = np.sqrt(np.mean(bias ** 2))
            print(f" {alpha:.2f}    {taps:2d}    {rms:.6f}                {np.max(np.abs(bias)):.6f}")

    # the receiver's differentiator, one quantized table for every roll-off
    print("shared 8-tap differentiator (rtl/gen_farrow_tables.py)")
    print("rolloff  bias RMS over mu (sym)  bias max (sym)")
    for alpha in args.rolloff:
        _, _, bias = bias_curve(alpha, "shared")
        rms = np.sqrt(np.mean(bias ** 2))
        print(f" {alpha:.2f}    {rms:.6f}                {np.max(np.abs(bias)):.6f}")
        ok &= rms < 0.1 * TARGET
    return verdict(ok, "shared 8-tap differentiator bias below a tenth of the arrival target")


if __name__ == "__main__":
    sys.exit(main())
