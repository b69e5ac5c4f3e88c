#!/usr/bin/env python3
"""Check one acquisition result against a NumPy circular correlation of the same snapshot."""

import sys

import numpy as np

FRAME = 2048
ERROR_DB = 40.0
PEAK_TOL = 0.02
# Where the reference itself is within twice the peak tolerance, either answer stands
CLEAR = 2 * PEAK_TOL


def read_case(path):
    values = {}
    with open(path) as handle:
        lines = iter(handle.read().splitlines())
        for line in lines:
            key, value = line.split()
            if key == "snapshot":
                count = int(value)
                pairs = np.array([next(lines).split() for _ in range(count)], dtype=np.int64)
                values["i"], values["q"] = pairs[:, 0], pairs[:, 1]
            elif key == "sums":
                count = int(value)
                values["sums"] = np.array([int(next(lines)) for _ in range(count)], dtype=np.float64)
            else:
                values[key] = int(value)
    return values


def parity(x):
    return bin(x).count("1") & 1


def code_chips(mode, poly, init, taps):
    length = 511 if mode else 1023
    g1, g2 = init & 0x3FF, (init >> 16) & 0x3FF
    if mode:
        g1 &= 0x1FF
    chips = []
    for _ in range(length):
        bit = parity(g1 & taps & 0x3FF)
        if not mode:
            bit ^= parity(g2 & (taps >> 16) & 0x3FF)
        chips.append(bit)
        feedback = parity(g1 & poly & 0x3FF)
        g1 = (((g1 & 0xFF) << 1) | feedback) if mode else (((g1 & 0x1FF) << 1) | feedback)
        if not mode:
            feedback = parity(g2 & (poly >> 16) & 0x3FF)
            g2 = ((g2 & 0x1FF) << 1) | feedback
    return np.array(chips), length


def signed(value, bits):
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def main():
    case = read_case(sys.argv[1])
    failures = []

    def check(name, ok, detail):
        print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
        if not ok:
            failures.append(name)

    chips, length = code_chips(case["mode"], case["poly"], case["init"], case["taps"])
    replica = 1 - 2 * chips[(np.arange(FRAME) * length) // FRAME]
    angle = 2 * np.pi * (np.arange(256) + 0.5) / 256
    cos_table = np.rint(127 * np.cos(angle)).astype(np.int64)
    sin_table = np.rint(127 * np.sin(angle)).astype(np.int64)

    words = [case[f"w{k}"] for k in range(8)]
    dut_bin = (words[0] >> 16) & 0x1F
    dut_detected = (words[0] >> 1) & 1
    dut_chip = (words[2] >> 16) & 0x3FF
    dut_peak, dut_second = words[5], words[6]
    dut_tau = words[7] & 0x7FF
    dut_ec = (words[7] >> 11) & 0x1F
    dut_ef = signed((words[7] >> 24) & 0x1F, 5)

    # Exponents
    power = int(np.sum(case["i"] ** 2 + case["q"] ** 2))
    check("snapshot power", power == case["power"], f"NumPy {power}, block {case['power']}")
    e_f = min(11, max(-4, (power.bit_length() - 19) // 2))
    check("search exponent", e_f == dut_ef, f"NumPy {e_f}, block {dut_ef}")
    spectrum = 16 * np.fft.fft(replica)
    largest = min(32767.0, max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag))))
    allowed = {int(round(largest * f)).bit_length() for f in (0.99, 1.0, 1.01)}
    check("code exponent", dut_ec in allowed, f"NumPy {sorted(allowed)}, block {dut_ec}")

    # Reference sums of every bin on the block's scale
    exponent = dut_ef + dut_ec
    scale = 2.0 ** (10 - 2 * exponent)
    code_spectrum = np.conj(np.fft.fft(replica))
    k = np.arange(FRAME, dtype=np.int64)
    reference = []
    for b in range(case["bins"]):
        word = (case["bin_start"] + b * case["bin_step"]) % (1 << 32)
        index = ((k * word) % (1 << 32)) >> 24
        c, s = cos_table[index], sin_table[index]
        total = np.zeros(FRAME)
        for m in range(case["noncoh"]):
            i = case["i"][m * FRAME:(m + 1) * FRAME]
            q = case["q"][m * FRAME:(m + 1) * FRAME]
            y = (i * c + q * s) + 1j * (q * c - i * s)
            corr = np.fft.ifft(np.fft.fft(y) * code_spectrum)
            total += np.abs(corr) ** 2
        reference.append(np.minimum(total * scale, 2.0 ** 32 - 1))
    reference = np.array(reference)
    peaks = reference.max(axis=1)
    best = int(np.argmax(peaks))
    others = np.delete(peaks, best)
    best_margin = (peaks[best] - others.max()) / peaks[best] if len(others) else 1.0

    # Best bin and published sums
    if best_margin > CLEAR:
        check("best bin", dut_bin == best, f"NumPy {best}, block {dut_bin}")
    else:
        ok = peaks[dut_bin] >= (1 - CLEAR) * peaks[best]
        check("best bin", ok, f"NumPy {best} (no clear winner), block {dut_bin}")
    info = case["corr_info"]
    check("published sums belong to the result", (info & 1) and ((info >> 16) & 0x1F) == dut_bin,
          f"CORR_INFO 0x{info:08x}, result bin {dut_bin}")
    ref = reference[dut_bin]
    sums = case["sums"]
    error = np.sum((sums - ref) ** 2)
    error_db = 10 * np.log10(np.sum(ref ** 2) / error) if error > 0 else 999.0
    check("error energy", error_db >= ERROR_DB, f"{error_db:.1f} dB below the reference, limit {ERROR_DB:.0f} dB")
    peak_error = abs(sums.max() - ref.max()) / ref.max()
    check("published peak", peak_error <= PEAK_TOL, f"{100 * peak_error:.2f} % from NumPy, limit 2 %")

    # Peak, second peak and detection
    tau = int(np.argmax(ref))
    margin = (ref[tau] - np.max(np.delete(ref, tau))) / ref[tau]
    if margin > CLEAR:
        check("peak index", dut_tau == tau, f"NumPy {tau}, block {dut_tau}")
    else:
        check("peak index", ref[dut_tau] >= (1 - CLEAR) * ref[tau],
              f"NumPy {tau} (no clear peak), block {dut_tau}")
    distance = np.minimum(np.abs(k - tau), FRAME - np.abs(k - tau))
    second = ref[distance > 2].max()
    check("PEAK", abs(dut_peak - ref[tau]) <= PEAK_TOL * ref[tau], f"NumPy {ref[tau]:.0f}, block {dut_peak}")
    check("SECOND", abs(dut_second - second) <= PEAK_TOL * ref[tau], f"NumPy {second:.0f}, block {dut_second}")
    rule = dut_peak > 0 and dut_peak * 256 >= case["threshold"] * dut_second
    check("detection rule on the block's peaks", dut_detected == rule, f"DETECTED {dut_detected}")
    ratio = ref[tau] * 256 / max(second, 1e-9) / case["threshold"]
    if abs(ratio - 1) > CLEAR:
        check("detection", dut_detected == (ratio >= 1), f"NumPy ratio {ratio:.3f} of the threshold")
    v = ((FRAME - dut_tau) % FRAME) * length
    check("code phase", dut_chip == v // FRAME and words[3] == (v % FRAME) << 21,
          f"chip {dut_chip} fraction 0x{words[3]:08x}")

    print(f"{'FAIL' if failures else 'PASS'} NumPy circular correlation, {len(failures)} failed checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
