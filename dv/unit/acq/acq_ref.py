#!/usr/bin/env python3
"""Stimulus and NumPy reference for the acquisition unit testbench."""

import argparse
import json
import math
import sys

import numpy as np

N = 2048
RING = 20480
FS_OUT = 2048000.0
WORDS_PER_HZ = 2**32 / FS_OUT
CHIP_RATE = 1.023e6
L1 = 1575.42e6

# GPS C/A: G2 phase-select taps (stages) by PRN
G2_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7), 14: (7, 8), 15: (8, 9),
    16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9),
    23: (1, 3), 24: (4, 6), 25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6),
    30: (2, 7), 31: (3, 8), 32: (4, 9),
}
G1_POLY = 0x204
G2_POLY = 0x3A6


def parity(x):
    return bin(x).count("1") & 1


def code_config(prn):
    a, b = G2_TAPS[prn]
    return {
        "mode": 0,
        "g1_poly": G1_POLY,
        "g2_poly": G2_POLY,
        "g1_init": 0x3FF,
        "g2_init": 0x3FF,
        "g1_mask": 0x200,
        "g2_mask": (1 << (a - 1)) | (1 << (b - 1)),
    }


def code_chips(cfg, length=1023):
    """Chip bits 0..length-1 by the register convention of the interface."""
    g1, g2 = cfg["g1_init"], cfg["g2_init"]
    chips = []
    for _ in range(length):
        chips.append(parity(g1 & cfg["g1_mask"]) ^ parity(g2 & cfg["g2_mask"]))
        g1 = ((g1 << 1) | parity(g1 & cfg["g1_poly"])) & 0x3FF
        g2 = ((g2 << 1) | parity(g2 & cfg["g2_poly"])) & 0x3FF
    return np.array(chips, dtype=np.int64)


def replica(cfg):
    """2,048-sample replica, +1 for chip bit 0."""
    chips = code_chips(cfg)
    idx = (np.arange(N) * 1023) // N
    return 1 - 2 * chips[idx]


def sincos_table():
    i = np.arange(256)
    cos = np.array([round(127 * math.cos(2 * math.pi * (k + 0.5) / 256)) for k in i])
    sin = np.array([round(127 * math.sin(2 * math.pi * (k + 0.5) / 256)) for k in i])
    return cos.astype(np.int64), sin.astype(np.int64)


COS, SIN = sincos_table()


def rnd(a, n):
    if n == 0:
        return a
    return (a + (1 << (n - 1))) >> n


def front(samples_i, samples_q, start, if_word, rate, shift):
    """Front end from the restart at sample index start; returns outputs and
    the sample index of each output's first input sample."""
    theta = 0
    rho = 0
    acc_i = acc_q = 0
    out_i, out_q, first = [], [], []
    cur_first = start
    for k in range(start, len(samples_i)):
        ii, qq = int(samples_i[k]), int(samples_q[k])
        t = theta >> 24
        c, s = int(COS[t]), int(SIN[t])
        acc_i += ii * c + qq * s
        acc_q += qq * c - ii * s
        theta = (theta + if_word) & 0xFFFFFFFF
        if rho + rate >= 2**32:
            out_i.append(max(-128, min(127, rnd(acc_i, shift))))
            out_q.append(max(-128, min(127, rnd(acc_q, shift))))
            first.append(cur_first)
            cur_first = k + 1
            acc_i = acc_q = 0
        rho = (rho + rate) & 0xFFFFFFFF
    return np.array(out_i), np.array(out_q), np.array(first)


def rotate(si, sq, word, continuous_from=0):
    """Integer rotator of the specification for the given samples."""
    k = np.arange(len(si), dtype=np.int64) + continuous_from
    phase = (k * (word & 0xFFFFFFFF)) & 0xFFFFFFFF
    t = phase >> 24
    c, s = COS[t], SIN[t]
    return (si * c + sq * s) + 1j * (sq * c - si * s)


def bit_length(x):
    return int(x).bit_length()


def search_exponent(power):
    return min(11, max(-4, (bit_length(power) - 19) // 2))


def to_signed(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


# Stimulus


def generate(args):
    rng = np.random.default_rng(args.seed)
    fs = args.fs
    n_samples = int(fs * args.ms / 1000.0)
    n_samples -= n_samples % 8
    t = np.arange(n_samples) / fs
    noise_i = rng.normal(0.0, args.sigma, n_samples)
    noise_q = rng.normal(0.0, args.sigma, n_samples)
    x = noise_i + 1j * noise_q
    sats = []
    for sat in args.sat:
        prn, cn0, dopp, phase0, flip_ms = sat
        prn = int(prn)
        cfg = code_config(prn)
        chips = code_chips(cfg)
        amp = math.sqrt(10 ** (cn0 / 10.0) * 2 * args.sigma**2 / fs)
        rate = CHIP_RATE * (1 + dopp / L1)
        phi = phase0 + t * rate
        code = 1 - 2 * chips[np.floor(phi).astype(np.int64) % 1023]
        data = np.where((flip_ms >= 0) & (phi >= phase0 + (1023 - phase0 % 1023) + 1023 * flip_ms), -1, 1)
        carrier = np.exp(1j * (2 * math.pi * (args.if_hz + dopp) * t + 0.7))
        x = x + amp * code * data * carrier
        sats.append({"prn": prn, "cn0": cn0, "doppler": dopp, "phase0": phase0, "flip_ms": flip_ms})
    si = np.clip(np.round(x.real), -8, 7).astype(np.int64)
    sq = np.clip(np.round(x.imag), -8, 7).astype(np.int64)
    with open(args.out, "w") as fh:
        for b in range(n_samples // 8):
            word = 0
            for lane in range(8):
                k = 8 * b + lane
                word |= ((int(si[k]) & 0xF) | ((int(sq[k]) & 0xF) << 4)) << (8 * lane)
            fh.write("%016x\n" % word)
    meta = {
        "fs": fs,
        "if_hz": args.if_hz,
        "if_word": int(round(args.if_hz / fs * 2**32)) & 0xFFFFFFFF,
        "rate": int(round(FS_OUT * 2**32 / fs)),
        "blocks": n_samples // 8,
        "sats": sats,
    }
    with open(args.meta, "w") as fh:
        json.dump(meta, fh, indent=1)
    table = {}
    with open(args.table, "w") as fh:
        for item in args.codes.split(","):
            entry, prn = (int(v) for v in item.split(":"))
            cfg = code_config(prn)
            cfg["prn"] = prn
            table[entry] = cfg
            fh.write("%02x %08x %08x %08x %08x\n" % (
                entry, cfg["mode"], cfg["g1_poly"] | (cfg["g2_poly"] << 16),
                cfg["g1_init"] | (cfg["g2_init"] << 16), cfg["g1_mask"] | (cfg["g2_mask"] << 16)))
    with open(args.codes_json, "w") as fh:
        json.dump(table, fh, indent=1)
    with open(args.plusargs, "w") as fh:
        fh.write("+IF_WORD=%08x +RATE=%08x +BLOCKS=%d\n" % (meta["if_word"], meta["rate"], meta["blocks"]))
    return 0


# Check


def read_kv(path):
    values = {}
    with open(path) as fh:
        for line in fh:
            parts = line.split()
            if len(parts) == 2:
                values[parts[0]] = int(parts[1], 16)
    return values


def load_samples(path):
    words = [int(line, 16) for line in open(path) if line.strip()]
    si, sq = [], []
    for w in words:
        for lane in range(8):
            b = (w >> (8 * lane)) & 0xFF
            si.append(to_signed(b & 0xF, 4))
            sq.append(to_signed(b >> 4, 4))
    return np.array(si, dtype=np.int64), np.array(sq, dtype=np.int64)


class Checker:
    def __init__(self):
        self.failures = 0

    def expect(self, cond, what):
        print(("PASS " if cond else "FAIL ") + what)
        if not cond:
            self.failures += 1


def detection(peak, second, threshold):
    """Detection rule: PEAK > 0 and PEAK x 256 >= THRESHOLD x SECOND."""
    return int(peak > 0 and peak * 256 >= threshold * second)


def check_verdict(chk, w, args):
    """Detection bit, FINE bit and Doppler word of one result against the rule."""
    code = (w[0] >> 8) & 0x1F
    detected = (w[0] >> 1) & 1
    fine = (w[0] >> 2) & 1
    chk.expect(detected == detection(w[5], w[6], args.threshold),
               "code %d detection bit follows PEAK %d, SECOND %d" % (code, w[5], w[6]))
    chk.expect(fine == int(detected == 1 and args.fine == 1 and not args.no_fine),
               "code %d FINE bit follows detection and the request" % code)
    if not fine:
        word_b = (args.bin_start + ((w[0] >> 16) & 0x1F) * args.bin_step) & 0xFFFFFFFF
        chk.expect(w[4] == word_b and ((w[7] >> 16) & 0xFF) == 0, "code %d without the fine stage reports the bin word" % code)
    return detected


def verdicts(args):
    """Result verdicts alone, for runs without a NumPy correlation."""
    chk = Checker()
    results = [tuple(int(v, 16) for v in line.split()) for line in open(args.results) if line.strip()]
    chk.expect(len(results) == args.count, "%d results (expected %d)" % (len(results), args.count))
    for w in results:
        check_verdict(chk, w, args)
    print("RESULT: %s (%d failures)" % ("PASS" if chk.failures == 0 else "FAIL", chk.failures))
    return 0 if chk.failures == 0 else 1


def check(args):
    chk = Checker()
    meta = json.load(open(args.meta))
    regs = read_kv(args.regs)
    si, sq = load_samples(args.stim)

    # Snapshot from the design, as the ring held it
    snap = np.loadtxt(args.snap, dtype=np.int64, ndmin=2)
    dut_i, dut_q = snap[:, 0], snap[:, 1]
    chk.expect(len(dut_i) == RING, "snapshot holds %d samples" % len(dut_i))

    # Front end model from the reported ring start
    start = regs["SNAP_START"]
    ts = regs["SNAP_TS"]
    ref_i, ref_q, first = front(si, sq, start, meta["if_word"], meta["rate"], regs["FE_SHIFT"])
    pos = np.nonzero(first == ts)[0]
    chk.expect(len(pos) == 1, "T_s %d is the first sample of a model output" % ts)
    if len(pos) != 1:
        return 1
    j0 = int(pos[0])
    chk.expect(j0 % 512 == 0, "snapshot starts at output %d, a segment boundary" % j0)
    mi, mq = ref_i[j0:j0 + RING], ref_q[j0:j0 + RING]
    chk.expect(np.array_equal(mi, dut_i) and np.array_equal(mq, dut_q), "snapshot bit-exact to the front-end model")
    power = int(np.sum(mi * mi + mq * mq))
    chk.expect(power == regs["SNAP_POWER"], "snapshot power %d (design %d)" % (power, regs["SNAP_POWER"]))
    ef = search_exponent(power)
    chk.expect(ef == to_signed(regs["SNAP_EF"], 5), "search exponent %d" % ef)

    # Correlation of every searched bin against NumPy
    sums = {}
    for line in open(args.sums):
        code, b, idx, val = (int(v) for v in line.split())
        sums.setdefault((code, b), np.zeros(N, dtype=np.int64))[idx] = val
    results = [tuple(int(v, 16) for v in line.split()) for line in open(args.results) if line.strip()]
    table = json.load(open(args.codes))
    bin_start, bin_step, bins, k_ms = args.bin_start, args.bin_step, args.bins, args.noncoh
    worst_sqnr = 1e9
    for res in results:
        w = res
        code = (w[0] >> 8) & 0x1F
        tag = w[0] >> 24
        cfg = table[str(code)]
        rep = replica(cfg)
        rep_f = np.fft.fft(rep)
        ec = (w[7] >> 11) & 0x1F
        efr = to_signed((w[7] >> 24) & 0x1F, 5)
        chk.expect(efr == ef, "code %d reports the search exponent" % code)
        ideal_max = 16 * max(np.max(np.abs(rep_f.real)), np.max(np.abs(rep_f.imag)))
        chk.expect(abs(ec - bit_length(int(round(ideal_max)))) <= 1, "code %d exponent %d near bitlength(%.0f)" % (code, ec, ideal_max))
        scale = 2.0 ** (10 - 2 * (ef + ec))
        ref_peaks = []
        for b in range(bins):
            word = (bin_start + b * bin_step) & 0xFFFFFFFF
            acc = np.zeros(N)
            for m in range(k_ms):
                y = rotate(mi[N * m:N * (m + 1)], mq[N * m:N * (m + 1)], word)
                corr = np.fft.ifft(np.fft.fft(y) * np.conj(rep_f))
                acc += np.abs(corr) ** 2
            ref = acc * scale
            dut = sums.get((code, b))
            chk.expect(dut is not None, "sums of code %d bin %d captured" % (code, b))
            if dut is None:
                continue
            err = np.sum((dut - ref) ** 2)
            sqnr = 10 * math.log10(np.sum(ref ** 2) / max(err, 1e-30))
            worst_sqnr = min(worst_sqnr, sqnr)
            chk.expect(sqnr >= args.min_sqnr, "code %d bin %d sums vs NumPy: %.1f dB" % (code, b, sqnr))
            p = int(np.argmax(ref))
            d = np.abs((np.arange(N) - p + N // 2) % N - N // 2)
            ref_peaks.append((ref[p], b, p, np.max(ref[d > 2])))
        best = max(ref_peaks, key=lambda e: e[0])
        peak, second = w[5], w[6]
        tau = w[7] & 0x7FF
        rbin = (w[0] >> 16) & 0x1F
        chk.expect(rbin == best[1] and tau == best[2], "code %d best bin %d tau %d (NumPy %d %d)" % (code, rbin, tau, best[1], best[2]))
        chk.expect(abs(peak - best[0]) <= 0.02 * best[0] + 2, "code %d peak %d (NumPy %.0f)" % (code, peak, best[0]))
        chk.expect(abs(second - best[3]) <= 0.05 * best[3] + 2, "code %d second %d (NumPy %.0f)" % (code, second, best[3]))
        detected = check_verdict(chk, w, args)
        # Code phase at T_s
        q = (-tau) % N
        v = q * 1023
        chk.expect(((w[2] >> 16) & 0x3FF) == v // 2048 and w[3] == (v % 2048) << 21, "code %d chip and fraction at T_s" % code)
        chk.expect((w[1] | ((w[2] & 0xFFFF) << 32)) == ts, "code %d carries T_s" % code)
        sat = [s for s in meta["sats"] if s["prn"] == cfg.get("prn", -1)]
        if sat:
            s = sat[0]
            chk.expect(detected == 1, "PRN %d detected" % s["prn"])
            rate = CHIP_RATE * (1 + s["doppler"] / L1)
            true_phase = (s["phase0"] + ts / meta["fs"] * rate) % 1023
            got_phase = ((w[2] >> 16) & 0x3FF) + w[3] / 2**32
            diff = (got_phase - true_phase + 511.5) % 1023 - 511.5
            chk.expect(abs(diff) <= 0.75, "PRN %d code phase %.3f (true %.3f)" % (s["prn"], got_phase, true_phase))
            if (w[0] >> 2) & 1:
                kf = to_signed((w[7] >> 16) & 0xFF, 8)
                fine_ref = fine_bin(mi, mq, rep, tau, (bin_start + rbin * bin_step) & 0xFFFFFFFF, ef)
                chk.expect(abs(kf - fine_ref) <= 1, "PRN %d fine bin %d (NumPy %d)" % (s["prn"], kf, fine_ref))
                dopp_hz = to_signed(w[4], 32) / WORDS_PER_HZ
                chk.expect(abs(dopp_hz - s["doppler"]) <= 50, "PRN %d fine Doppler %.1f Hz (true %.1f)" % (s["prn"], dopp_hz, s["doppler"]))
                chk.expect(to_signed(w[4], 32) == to_signed(bin_start + rbin * bin_step + (kf << 15), 32), "PRN %d Doppler word" % s["prn"])
        else:
            chk.expect(detected == 0, "code %d (absent) not detected" % code)
        # Published sums are the best bin of the last code
        if res is results[-1] and args.published:
            pub = np.loadtxt(args.published, dtype=np.int64)
            chk.expect(np.array_equal(pub, sums[(code, rbin)]), "published sums equal the best bin's sums")
    print("worst SQNR %.1f dB" % worst_sqnr)
    print("cycles %d, ring wait %d" % (regs.get("CYCLES", 0), regs.get("RING_WAIT", 0)))
    print("RESULT: %s (%d failures)" % ("PASS" if chk.failures == 0 else "FAIL", chk.failures))
    return 0 if chk.failures == 0 else 1


def fine_bin(mi, mq, rep, tau, word, ef):
    y = rotate(mi, mq, word)
    n = np.arange(RING)
    z = y * rep[(n - tau) % N]
    d = z.reshape(80, 256).sum(axis=1)
    sh = ef + 7
    er = np.clip(np.array([rnd(int(v), sh) for v in d.real]), -32768, 32767)
    ei = np.clip(np.array([rnd(int(v), sh) for v in d.imag]), -32768, 32767)
    qr = np.clip(er * er - ei * ei, -524288, 524287)
    qi = np.clip(2 * er * ei, -524288, 524287)
    f = np.fft.fft(np.concatenate([qr + 1j * qi, np.zeros(176)]))
    k = int(np.argmax(np.abs(f) ** 2))
    return k - 256 if k >= 128 else k


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    sub = ap.add_subparsers(dest="cmd", required=True)
    g = sub.add_parser("gen")
    g.add_argument("--seed", type=int, default=1)
    g.add_argument("--fs", type=float, default=16e6)
    g.add_argument("--if-hz", type=float, default=1.25e6)
    g.add_argument("--ms", type=float, default=11.0)
    g.add_argument("--sigma", type=float, default=2.5)
    g.add_argument("--sat", type=float, nargs=5, action="append", default=[],
                   metavar=("PRN", "CN0", "DOPPLER", "PHASE", "FLIP_MS"))
    g.add_argument("--codes", default="0:1,1:5", help="table entry:PRN pairs")
    g.add_argument("--out", required=True)
    g.add_argument("--table", required=True)
    g.add_argument("--codes-json", required=True)
    g.add_argument("--meta", required=True)
    g.add_argument("--plusargs", required=True)
    c = sub.add_parser("check")
    for name in ("meta", "stim", "regs", "snap", "sums", "results", "codes"):
        c.add_argument("--" + name, required=True)
    c.add_argument("--published")
    c.add_argument("--bin-start", type=lambda v: int(v, 0), required=True)
    c.add_argument("--bin-step", type=lambda v: int(v, 0), required=True)
    c.add_argument("--bins", type=int, required=True)
    c.add_argument("--noncoh", type=int, required=True)
    c.add_argument("--min-sqnr", type=float, default=40.0)
    r = sub.add_parser("verdicts")
    r.add_argument("--results", required=True)
    r.add_argument("--count", type=int, required=True, help="results expected")
    r.add_argument("--bin-start", type=lambda v: int(v, 0), required=True)
    r.add_argument("--bin-step", type=lambda v: int(v, 0), required=True)
    for p in (c, r):
        p.add_argument("--threshold", type=lambda v: int(v, 0), default=0x1CD)
        p.add_argument("--fine", type=int, default=1, help="FINE of the request")
        p.add_argument("--no-fine", action="store_true", help="the build has no fine stage")
    args = ap.parse_args()
    return {"gen": generate, "check": check, "verdicts": verdicts}[args.cmd](args)


if __name__ == "__main__":
    sys.exit(main())
