#!/usr/bin/env python3
"""C/N0 loss of the testbench's 4-bit ADC with a CW or a pulse train at its input."""

import argparse
import math

import numpy as np

# ADC of the IF synthesis: round to nearest, clip to -8..7, so the output steps by one
# at the 15 thresholds -7.5 to 6.5
THRESHOLDS = np.arange(-8, 7) + 0.5
LEVELS = np.arange(-8, 8)
SIGMA = 2.0
PHASES = 4096

_erf = np.vectorize(math.erf)


def cdf(x):
    return 0.5 * (1.0 + _erf(x / math.sqrt(2.0)))


def pdf(x):
    return np.exp(-0.5 * x * x) / math.sqrt(2.0 * math.pi)


def moments(mean, sigma):
    """Mean, mean square and slope of the ADC output for a Gaussian input of each mean."""
    mean = np.asarray(mean, dtype=np.float64)[:, None]
    above = cdf((mean - THRESHOLDS[None, :]) / sigma)
    first = -8.0 + above.sum(axis=1)
    # P(out >= k) for k = -7..7, so P(out = k) by differences
    ge = np.concatenate([np.ones((mean.shape[0], 1)), above, np.zeros((mean.shape[0], 1))], axis=1)
    prob = ge[:, :-1] - ge[:, 1:]
    square = (prob * LEVELS[None, :] ** 2).sum(axis=1)
    slope = (pdf((mean - THRESHOLDS[None, :]) / sigma) / sigma).sum(axis=1)
    return first, square, slope


def tone(amplitude, sigma):
    """Averages over the phase of a tone of this amplitude in noise of this sigma.

    Returns the mean slope (signal gain), the mean output power, the mean power of the
    noise part (output variance about its mean for each phase) and the power of the
    tone's fundamental in the output, all per part (I or Q).
    """
    theta = 2.0 * math.pi * np.arange(PHASES) / PHASES
    first, square, slope = moments(amplitude * np.cos(theta), sigma)
    fundamental = 2.0 * np.mean(first * np.cos(theta))
    return {
        "gain": np.mean(slope),
        "power": np.mean(square),
        "noise": np.mean(square - first * first),
        "fundamental": 0.5 * fundamental * fundamental,
    }


def two_tones(amplitude, sigma, phases=512):
    """As tone() for two tones of one amplitude at unrelated frequencies; the
    fundamental is the sum over both tones."""
    theta = 2.0 * math.pi * np.arange(phases) / phases
    one, two = np.meshgrid(theta, theta)
    first, square, slope = moments((amplitude * (np.cos(one) + np.cos(two))).ravel(), sigma)
    fundamental = 2.0 * np.mean(first * np.cos(one.ravel()))
    return {
        "gain": np.mean(slope),
        "power": np.mean(square),
        "noise": np.mean(square - first * first),
        "fundamental": fundamental * fundamental,
    }


def loss_db(gain, sigma, noise):
    return -10.0 * math.log10(gain * gain * sigma * sigma / noise)


def cw_row(jnr_db, tones=1):
    jnr = 10.0 ** (jnr_db / 10.0)
    # The AGC holds noise plus every CW at SIGMA per part
    sigma_n = SIGMA / math.sqrt(1.0 + tones * jnr)
    amplitude = sigma_n * math.sqrt(2.0 * jnr)
    t = tone(amplitude, sigma_n) if tones == 1 else two_tones(amplitude, sigma_n)
    return {
        "sigma": sigma_n,
        "adc": loss_db(t["gain"], sigma_n, t["noise"]),
        "off": loss_db(t["gain"], sigma_n, t["power"]),
        "ideal": loss_db(t["gain"], sigma_n, t["power"] - t["fundamental"]),
    }


def pulse_row(jnr_db, duty, blanked):
    """Pulses of this duty; the ideal blanker zeroes the fraction 'blanked' of samples."""
    jnr = 10.0 ** (jnr_db / 10.0)
    quiet = tone(0.0, SIGMA)
    loud = tone(SIGMA * math.sqrt(2.0 * jnr), SIGMA)
    gain = (1.0 - duty) * quiet["gain"] + duty * loud["gain"]
    noise = (1.0 - duty) * quiet["noise"] + duty * loud["noise"]
    power = (1.0 - duty) * quiet["power"] + duty * loud["power"]
    keep = 1.0 - blanked
    return {
        "sigma": SIGMA,
        "adc": loss_db(gain, SIGMA, noise),
        "off": loss_db(gain, SIGMA, power),
        "ideal": loss_db(keep * quiet["gain"], SIGMA, keep * quiet["power"]),
    }


def mean_abs(sigma):
    """Mean |out| per part for zero-mean Gaussian noise of this sigma."""
    below = cdf(THRESHOLDS / sigma)
    prob = np.diff(np.concatenate([[0.0], below, [1.0]]))
    return float(np.sum(np.abs(LEVELS) * prob))


def requantizer_loss(target):
    """Loss of a 4-bit requantization of Gaussian noise set to a mean |out| per part."""
    low, high = 0.3, 8.0
    for _ in range(60):
        middle = 0.5 * (low + high)
        if mean_abs(middle) < target:
            low = middle
        else:
            high = middle
    t = tone(0.0, low)
    return low, loss_db(t["gain"], low, t["power"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--duty", type=float, default=0.10)
    parser.add_argument("--period", type=float, default=8000.0, help="pulse period in samples")
    parser.add_argument("--guard", type=float, default=20.0, help="PRE + POST in samples")
    args = parser.parse_args()

    blanked = args.duty + args.guard / args.period
    rows = [("none", None, cw_row(-300.0))]
    rows.append(("two CWs", 12.0, cw_row(12.0, 2)))
    for jnr_db in (12.0, 15.0, 20.0):
        rows.append(("CW", jnr_db, cw_row(jnr_db)))
    rows.append(("pulses", 30.0, pulse_row(30.0, args.duty, blanked)))

    print(f"{'interference':<13}{'JNR dB':>8}{'sigma_n':>9}{'ADC alone':>11}{'off':>9}{'ideal':>9}")
    for kind, jnr_db, row in rows:
        label = "-" if jnr_db is None else f"{jnr_db:.0f}"
        print(f"{kind:<13}{label:>8}{row['sigma']:>9.3f}{row['adc']:>11.2f}{row['off']:>9.2f}"
              f"{row['ideal']:>9.2f}")
    print(f"pulses blanked fraction {blanked:.4f} (duty {args.duty}, guard {args.guard:.0f} of "
          f"{args.period:.0f} samples)")
    for a16 in (56, 80):
        sigma, loss = requantizer_loss(a16 / 32.0)
        print(f"requantizer at A16 = {a16}: sigma {sigma:.3f}, loss {loss:.2f} dB")


if __name__ == "__main__":
    main()
