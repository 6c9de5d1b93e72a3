#!/usr/bin/env python3
import sys

import numpy as np


def windows(path):
    head, xs, ys = None, [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "win":
                if head:
                    yield head, np.array(xs), np.array(ys)
                head, xs, ys = [int(v) for v in fields[1:]], [], []
            elif fields[0] == "x":
                xs.append(int(fields[1]) + 1j * int(fields[2]))
            else:
                ys.append(int(fields[1]) + 1j * int(fields[2]))
    if head:
        yield head, np.array(xs), np.array(ys)


def main():
    path, limit = sys.argv[1], float(sys.argv[2]) if len(sys.argv) > 2 else 70.0
    worst_tone = worst_noise = np.inf
    failures = 0
    for (m, lead, exponent, kind, sat), x, y in windows(path):
        ref = np.fft.fft(x)
        err = y * 2.0 ** exponent - ref
        sqnr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / max(np.sum(np.abs(err) ** 2), 1e-30))
        peak = np.max(np.abs(np.concatenate([x.real, x.imag])))
        full = peak >= 16384
        print(f"N={1 << m:3d} kind={kind} lead={lead:2d} exp={exponent:3d} sat={sat} peak={peak:6.0f} "
              f"SQNR={sqnr:6.2f} dB")
        if sat:
            failures += 1
        if full and kind == 4:
            worst_tone = min(worst_tone, sqnr)
        elif full:
            worst_noise = min(worst_noise, sqnr)
    print(f"MEASURE fft_sqnr_full_scale_tone {worst_tone:.2f} dB")
    print(f"MEASURE fft_sqnr_full_scale_noise {worst_noise:.2f} dB")
    if failures or not worst_tone >= limit:
        print(f"RESULT FAIL tone SQNR {worst_tone:.2f} dB against {limit} dB, {failures} windows saturated")
        return 1
    print("RESULT PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
