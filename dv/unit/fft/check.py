#!/usr/bin/env python3
import math
import sys
from pathlib import Path

import numpy as np

SQNR_TARGET_DB = 70.0
TONE_KINDS = {0: "tone_fs", 1: "offbin_fs", 2: "tone_m30db", 3: "offbin_m30db"}
NOISE_KINDS = {4: "noise_fs", 5: "noise_m30db"}
LIMIT = 9
FRAC = 14


def twiddle_table():
    table = np.zeros((512, 2), dtype=np.int64)
    for i in range(512):
        quadrant, r = divmod(i, 128)
        re = math.floor(16384 * math.cos(2 * math.pi * r / 512) + 0.5)
        im = -math.floor(16384 * math.sin(2 * math.pi * r / 512) + 0.5)
        for _ in range(quadrant):
            re, im = im, -re
        table[i] = (re, im)
    return table


TWIDDLE = twiddle_table()


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def model(x_re, x_im, m, lead):
    """Bit-exact transform of one chain's window, following the datapath document step by step."""
    n_pts = 1 << m
    z_re = np.clip(x_re.astype(np.int64) << lead, -32768, 32767)
    z_im = np.clip(x_im.astype(np.int64) << lead, -32768, 32767)
    energy = int(np.sum(z_re * z_re + z_im * z_im))
    bits = 0 if energy == 0 else energy.bit_length() + m
    shift = max(0, (bits + 1) // 2 - 15)
    pos = np.arange(n_pts)
    for d in range(m - 1, -1, -1):
        half = 1 << d
        a_re, b_re = z_re.reshape(-1, 2, half)[:, 0, :], z_re.reshape(-1, 2, half)[:, 1, :]
        a_im, b_im = z_im.reshape(-1, 2, half)[:, 0, :], z_im.reshape(-1, 2, half)[:, 1, :]
        z_re = np.concatenate([a_re + b_re, a_re - b_re], axis=1).reshape(-1)
        z_im = np.concatenate([a_im + b_im, a_im - b_im], axis=1).reshape(-1)
        if d % 2 == 1:
            rot = ((pos >> d) & 1) & ((pos >> (d - 1)) & 1) == 1
            z_re, z_im = np.where(rot, z_im, z_re), np.where(rot, -z_re, z_im)
        elif d >= 2:
            offset = pos & (half - 1)
            if d == m - 1:
                index = offset * ((pos >> d) & 1) << (LIMIT - 1 - d)
            else:
                index = offset * (((pos >> (d + 1)) & 1) + 2 * ((pos >> d) & 1)) << (LIMIT - 2 - d)
            w_re, w_im = TWIDDLE[index, 0], TWIDDLE[index, 1]
            z_re, z_im = (round_shift(z_re * w_re - z_im * w_im, FRAC),
                          round_shift(z_re * w_im + z_im * w_re, FRAC))
    y_re = np.clip(round_shift(z_re, shift), -32768, 32767)
    y_im = np.clip(round_shift(z_im, shift), -32768, 32767)
    tone = np.array([int(format(p, f"0{m}b")[::-1], 2) for p in range(n_pts)])
    out_re = np.zeros(n_pts, dtype=np.int64)
    out_im = np.zeros(n_pts, dtype=np.int64)
    out_re[tone] = y_re
    out_im[tone] = y_im
    return out_re, out_im, shift - lead, energy, shift


def main():
    run = Path(sys.argv[1])
    failures = []
    blocks = {}
    aborted = set()
    for line in (run / "fft_blocks.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "abort":
            aborted.add(int(fields[1]))
            continue
        s, c, m, kind, lead, lead_error = map(int, fields)
        blocks[(s, c)] = dict(m=m, kind=kind, lead=lead, lead_error=lead_error)
    samples = np.loadtxt(run / "fft_in.txt", dtype=np.int64, ndmin=2)
    tones = np.loadtxt(run / "fft_out.txt", dtype=np.int64, ndmin=2)

    inputs = {}
    for key in blocks:
        inputs[key] = samples[(samples[:, 0] == key[0]) & (samples[:, 1] == key[1])]
    outputs = {}
    order = np.lexsort((tones[:, 2], tones[:, 1], tones[:, 0]))
    tones = tones[order]
    keys, starts = np.unique(tones[:, :2], axis=0, return_index=True)
    bounds = list(starts) + [len(tones)]
    for i, key in enumerate(map(tuple, keys)):
        outputs[key] = tones[bounds[i]:bounds[i + 1]]

    sqnr = {}
    mismatches = 0
    checked = 0
    for key, info in sorted(blocks.items()):
        s, c = key
        if s in aborted:
            continue
        n_pts = 1 << info["m"]
        x = inputs[key]
        y = outputs.get(key)
        if y is None or len(y) != n_pts or not np.array_equal(y[:, 2], np.arange(n_pts)):
            failures.append(f"symbol {s} chain {c}: incomplete output")
            continue
        if len(x) != n_pts or not np.array_equal(x[:, 2], np.arange(n_pts)):
            failures.append(f"symbol {s} chain {c}: incomplete input dump")
            continue
        exps = set(y[:, 5].tolist())
        if len(exps) != 1:
            failures.append(f"symbol {s} chain {c}: exponent varies within the chain")
            continue
        exp = exps.pop()

        # bit-exact rules
        m_re, m_im, m_exp, energy, shift = model(x[:, 3], x[:, 4], info["m"], info["lead"])
        checked += 1
        if m_exp != exp or not np.array_equal(m_re, y[:, 3]) or not np.array_equal(m_im, y[:, 4]):
            mismatches += 1
            if mismatches <= 5:
                bad = int(np.sum((m_re != y[:, 3]) | (m_im != y[:, 4])))
                failures.append(f"symbol {s} chain {c} N={n_pts}: {bad} tones differ from the bit-exact rules"
                                f" (exp {exp}, rules give {m_exp})")
        if info["lead_error"]:
            continue

        # exponent range: mean output power within a factor of four below full scale
        if shift > 0:
            power = n_pts * energy
            if not (1 << (2 * shift + 28)) <= power < (1 << (2 * shift + 30)):
                failures.append(f"symbol {s} chain {c}: output power outside the exponent's range")

        # NumPy reference
        ref = np.fft.fft(x[:, 3] + 1j * x[:, 4])
        dut = (y[:, 3] + 1j * y[:, 4]) * 2.0 ** exp
        noise = np.sum(np.abs(dut - ref) ** 2)
        value = 10 * np.log10(np.sum(np.abs(ref) ** 2) / noise) if noise > 0 else 200.0
        sqnr.setdefault((info["kind"], n_pts), []).append(value)

    sizes = sorted({n for (_, n) in sqnr})
    for n_pts in sizes:
        for kind, name in {**TONE_KINDS, **NOISE_KINDS}.items():
            values = sqnr.get((kind, n_pts))
            if not values:
                failures.append(f"no {name} block at N={n_pts}")
                continue
            worst = min(values)
            target = f" (target {SQNR_TARGET_DB:.0f} dB)" if kind in TONE_KINDS else ""
            print(f"MEASURE sqnr_{name}_n{n_pts} {worst:.1f} dB min over {len(values)} chains{target}")
            if kind in TONE_KINDS and worst < SQNR_TARGET_DB:
                failures.append(f"{name} at N={n_pts}: SQNR {worst:.1f} dB below {SQNR_TARGET_DB:.0f} dB")
    print(f"MEASURE bit_exact_chains {checked - mismatches} of {checked}")
    if checked == 0:
        failures.append("no block checked")
    if failures:
        for failure in failures:
            print(f"RESULT FAIL check {failure}")
        sys.exit(1)
    print(f"RESULT PASS check {checked} chains against NumPy and the bit-exact rules")


if __name__ == "__main__":
    main()
