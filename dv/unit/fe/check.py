import sys
from pathlib import Path

import numpy as np

TONE_START = 3000
FFT_LEN = 4096
TONE_BIN = 200
TARGET_DB = 45.0

run = Path(sys.argv[1])
w_path, z_path = run / "fe_w.txt", run / "fe_z.txt"
if not w_path.exists() or not z_path.exists():
    print("RESULT FAIL fe check: output files missing")
    sys.exit(1)

alpha, beta = {}, {}
for line in w_path.read_text().splitlines():
    if line.startswith("# alpha"):
        fields = line.split()
        chain = int(fields[2])
        alpha[chain] = float(fields[3]) + 1j * float(fields[4])
        beta[chain] = float(fields[6]) + 1j * float(fields[7])

w_data = np.loadtxt(w_path, comments="#", dtype=np.int64)
z_data = np.loadtxt(z_path, comments="#", dtype=np.int64)
failed = False

for chain in sorted(alpha):
    # image rejection of the output tone, Hann window
    rows = z_data[z_data[:, 0] == chain]
    rows = rows[np.argsort(rows[:, 1])]
    if len(rows) != FFT_LEN:
        print(f"RESULT FAIL fe chain {chain}: {len(rows)} output samples, expected {FFT_LEN}")
        failed = True
        continue
    z = rows[:, 2] + 1j * rows[:, 3]
    spectrum = np.fft.fft(z * np.hanning(FFT_LEN))
    wanted = np.abs(spectrum[TONE_BIN]) ** 2
    image = np.abs(spectrum[FFT_LEN - TONE_BIN]) ** 2
    irr_db = 10.0 * np.log10(wanted / max(image, 1e-30))

    # convergence from the applied coefficient and the known imbalance
    rows = w_data[w_data[:, 0] == chain]
    rows = rows[np.argsort(rows[:, 1])]
    w = (rows[:, 2] + 1j * rows[:, 3]) / 32768.0
    a, b = alpha[chain], beta[chain]
    irr_w = 20.0 * np.log10(np.abs(a + w * np.conj(b)) / np.maximum(np.abs(b + w * np.conj(a)), 1e-30))
    after = rows[:, 1] >= TONE_START
    below = np.nonzero(after & (irr_w < TARGET_DB))[0]
    if len(below) and below[-1] == len(rows) - 1:
        converge = None
    else:
        last_below = rows[below[-1], 1] if len(below) else TONE_START - 1
        converge = int(last_below + 1 - TONE_START)
    raw_db = 20.0 * np.log10(np.abs(a) / np.abs(b))

    print(f"MEASURE image_rejection_chain{chain} {irr_db:.1f} dB (uncorrected {raw_db:.1f} dB)")
    print(f"MEASURE converge_45dB_chain{chain} {converge} samples")
    if irr_db < TARGET_DB or converge is None:
        print(f"RESULT FAIL fe chain {chain}: image rejection {irr_db:.1f} dB, convergence {converge}")
        failed = True

# OFDM-like input: image rejection of the applied w against the known imbalance
GAUSS_LEAD = 2000
GAUSS_STEADY = 120000
gauss_path = run / "fe_gauss_w.txt"
if not gauss_path.exists():
    print("RESULT FAIL fe check: fe_gauss_w.txt missing")
    failed = True
else:
    g_data = np.loadtxt(gauss_path, comments="#", dtype=np.int64)
    for chain in sorted(alpha):
        rows = g_data[g_data[:, 0] == chain]
        rows = rows[np.argsort(rows[:, 1])]
        if len(rows) == 0 or rows[-1, 1] < GAUSS_STEADY:
            print(f"RESULT FAIL fe chain {chain}: OFDM-like run too short")
            failed = True
            continue
        w = (rows[:, 2] + 1j * rows[:, 3]) / 32768.0
        a, b = alpha[chain], beta[chain]
        irr_w = 20.0 * np.log10(np.abs(a + w * np.conj(b)) / np.maximum(np.abs(b + w * np.conj(a)), 1e-30))
        steady = irr_w[rows[:, 1] >= GAUSS_STEADY]
        steady_min = steady.min()
        steady_mean = -10.0 * np.log10(np.mean(10.0 ** (-steady / 10.0)))
        below = np.nonzero((rows[:, 1] >= GAUSS_LEAD) & (irr_w < TARGET_DB))[0]
        converge = int(rows[below[-1], 1] + 1 - GAUSS_LEAD) if len(below) else 0
        print(f"MEASURE ofdm_image_rejection_chain{chain} min {steady_min:.1f} dB mean {steady_mean:.1f} dB")
        print(f"MEASURE ofdm_converge_45dB_chain{chain} {converge} samples")
        if steady_min < TARGET_DB or below.size and below[-1] == len(rows) - 1:
            print(f"RESULT FAIL fe chain {chain}: OFDM-like image rejection {steady_min:.1f} dB")
            failed = True

if not alpha:
    print("RESULT FAIL fe check: no chains found")
    failed = True
if not failed:
    print("RESULT PASS fe image rejection above 45 dB on every chain, tone and OFDM-like")
sys.exit(1 if failed else 0)
