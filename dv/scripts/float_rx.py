#!/usr/bin/env python3
import argparse
import math
import os
import sys
import tempfile

import numpy as np

FS = 20e6
STF_S = np.array([0, -1 - 1j, -1 - 1j, 1 + 1j, 1 + 1j, 1 + 1j, 1 + 1j, 0,
                  0, 0, 1 + 1j, -1 - 1j, 1 + 1j, -1 - 1j, -1 - 1j, 1 + 1j])
UNIT = np.array([1, -1, 1j, -1j])
NULL, DATA, PILOT = 0, 1, 2
BITS = {0: 1, 1: 2, 2: 4, 3: 6, 4: 8}


class Burst:
    def __init__(self):
        self.taps = {}
        self.alpha = {}
        self.beta = {}
        self.dc = {}
        self.noise_var = {}
        self.tx = {}
        self.cfo_hz = None
        self.txscale = None
        self.backoff = None
        self.img_cfo_limit = 0xFC00
        self.lms_mu = 4
        self.lms_leak = 8
        self.smooth = 2
        self.loop_kp = 2
        self.loop_ki = 6
        self.drift_shift = 3
        self.loop_en = 1
        self.dc_shift = None
        self.iq_mu = 4
        self.scene_first = None
        self.scene = None


def read_dump(path):
    burst = Burst()
    tmap = []
    rx = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            key, values = fields[0], fields[1:]
            if key == "rx":
                rx.append([float(v) for v in values])
            elif key == "tmap":
                tmap.append([int(v) for v in values])
            elif key == "tx":
                burst.tx[(int(values[0]), int(values[1]))] = float(values[2]) + 1j * float(values[3])
            elif key == "tap":
                burst.taps.setdefault(int(values[0]), {})[int(values[1])] = float(values[2]) + 1j * float(values[3])
            elif key in ("alpha", "beta", "dc"):
                getattr(burst, key)[int(values[0])] = float(values[1]) + 1j * float(values[2])
            elif key == "noise_var":
                burst.noise_var[int(values[0])] = float(values[1])
            elif key in ("cfo_hz", "txscale"):
                setattr(burst, key, float(values[0]))
            else:
                setattr(burst, key, int(values[0]))
    burst.n = 1 << burst.fft_log2
    burst.chains = [c for c in range(4) if burst.chain_mask >> c & 1]
    burst.kind = np.zeros(burst.n, int)
    burst.pilot = np.zeros(burst.n, complex)
    burst.ltf = np.zeros(burst.n, complex)
    for k, kind, pilot, ltf in tmap:
        if k < burst.n:
            burst.kind[k], burst.pilot[k], burst.ltf[k] = kind, UNIT[pilot], UNIT[ltf]
    samples = np.array(rx)
    length = int(samples[:, 0].max()) + 1
    burst.rx = np.zeros((4, length), complex)
    burst.rx[samples[:, 1].astype(int), samples[:, 0].astype(int)] = samples[:, 2] + 1j * samples[:, 3]
    if burst.backoff is None:
        burst.backoff = burst.cp // 4
    return burst


# CONSTELLATION
def axis_levels(bits):
    return np.arange(-(1 << bits) + 1, 1 << bits, 2)


def constellation(mod):
    if mod == 0:
        return np.array([-1.0, 1.0]) + 0j
    levels = axis_levels(BITS[mod] // 2)
    points = (levels[:, None] + 1j * levels[None, :]).ravel()
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def evm_db(est, ref):
    return 10 * np.log10(np.sum(np.abs(est - ref) ** 2) / np.sum(np.abs(ref) ** 2))


def decide(est, mod):
    points = constellation(mod)
    return points[np.argmin(np.abs(est[:, None] - points[None, :]), axis=1)]


# TIME BASE
def stf_len(burst):
    return 16 * burst.stf_reps


def window(signal, burst, symbol):
    begin = burst.start + stf_len(burst) + symbol * (burst.n + burst.cp) + burst.cp - burst.backoff
    return np.fft.fft(signal[..., begin:begin + burst.n], axis=-1)


def cover(burst):
    sign = np.ones(burst.n)
    sign[burst.n // 2 + 1:] = -1
    return sign


def training(burst, t):
    values = np.where(burst.kind != NULL, burst.ltf, 0)
    return values * (cover(burst) ** t)


# FLOATING-POINT REFERENCE RECEIVER
class SceneFront:
    """fe in floating point over the whole input from reset: DC tracker, signal gate, the
    corrector's moments averaged over 2^18 gated samples and its coefficient loop."""

    def __init__(self, path, dc_shift, iq_mu):
        table = np.loadtxt(path, ndmin=2)
        self.codes = table[:, 1::2] + 1j * table[:, 2::2]
        count, chains = self.codes.shape
        self.dc = np.empty_like(self.codes)
        self.w = np.empty_like(self.codes)
        step = 2.0 ** -dc_shift
        mu = 2.0 ** -(iq_mu + 8)
        for idx in range(chains):
            dc, pw, floor, power, m2, w = 0j, 0.0, 2.0 ** 26, 0.0, 0j, 0j
            for i, code in enumerate(self.codes[:, idx]):
                self.dc[i, idx] = dc
                self.w[i, idx] = w
                y = code - dc
                pw += (abs(y) ** 2 - pw) / 16
                gate = pw > 8 * floor

                # The tracker steps on quiet samples only, so it keeps the DC of the noise
                # between bursts and never follows a burst.
                if not gate:
                    dc += (code - dc) * step
                if pw < floor:
                    floor -= (floor - pw) / 64
                else:
                    floor += (min(pw, 4 * floor) - floor) / 65536
                floor = max(floor, 4.0)

                # coefficient loop towards w = -M2 / (2P)
                if power > 0:
                    norm = math.ldexp(1.0, math.frexp(power)[1])
                    w -= mu * (m2 / norm + 2 * w * power / norm)
                if gate:
                    power += (abs(y) ** 2 - power) * 2.0 ** -18
                    m2 += (y * y - m2) * 2.0 ** -18

    def corrected(self, first, length, freeze):
        """Samples first to first + length - 1, with the DC and w as they were at sample freeze."""
        out = []
        for idx in range(self.codes.shape[1]):
            y = self.codes[first:first + length, idx] - self.dc[max(freeze - 64, 0), idx]
            out.append(y + self.w[freeze, idx] * np.conj(y))
        return np.array(out)


SCENES = {}


def scene_front(path, dc_shift, iq_mu):
    if path not in SCENES:
        SCENES[path] = SceneFront(path, dc_shift, iq_mu)
    return SCENES[path]


def blind_iq(rx, span):
    """Time-domain corrector from the second moments over the data, z = r - w conj(r)."""
    power = np.mean(np.abs(rx[span]) ** 2)
    rho = np.mean(rx[span] * rx[span]) / power
    w = rho / (1 + np.sqrt(1 - np.abs(rho) ** 2))
    return rx - w * np.conj(rx)


def estimate_cfo(signal, burst):
    stf = signal[:, burst.start + 32:burst.start + stf_len(burst)]
    lagged = signal[:, burst.start + 16:burst.start + stf_len(burst) - 16]
    coarse = np.angle(np.sum(stf * np.conj(lagged))) / (2 * np.pi * 16)
    times = np.arange(signal.shape[1])
    turned = signal * np.exp(-2j * np.pi * coarse * times)
    # sync leaves out the prefix pairs that a path up to cp/4 behind the first can spoil
    last_path = max((lag for taps in burst.taps.values() for lag, tap in taps.items() if abs(tap) > 0),
                    default=0)
    skip = min(max(last_path, burst.cp // 4), burst.cp - 4)
    corr = 0
    for t in range(burst.n_train):
        head = burst.start + stf_len(burst) + t * (burst.n + burst.cp)
        corr += np.sum(turned[:, head + burst.n + skip:head + burst.n + burst.cp]
                       * np.conj(turned[:, head + skip:head + burst.cp]))
    return coarse, coarse + np.angle(corr) / (2 * np.pi * burst.n)


def row_ls(obs, design):
    """LS of one row of the pair model over the training symbols."""
    if design.shape[0] < 2:
        live = np.flatnonzero(design[0])
        out = np.zeros(2, complex)
        out[live[0]] = obs[0] / design[0, live[0]]
        return out
    solution, *_ = np.linalg.lstsq(design, obs, rcond=None)
    return solution


def train(signal, burst, true_cfo):
    """CFO, noise and per-pair coefficients from the preamble of a corrected signal."""
    n = burst.n
    coarse, cfo = estimate_cfo(signal, burst)
    if true_cfo:
        cfo = burst.cfo_hz / FS
    signal = signal * np.exp(-2j * np.pi * cfo * np.arange(signal.shape[1]))
    train_y = [window(signal, burst, t) for t in range(burst.n_train)]
    train_x = [training(burst, t) for t in range(burst.n_train)]

    # noise from the null tones of the training symbols
    nulls = burst.kind == NULL
    noise = np.mean([np.mean(np.abs(y[:, nulls]) ** 2, axis=1) for y in train_y], axis=0)

    # image rotation after the derotator, per symbol
    period = n + burst.cp
    theta = 4 * np.pi * cfo * period * np.arange(burst.n_train + burst.n_sym)

    # image columns off as est decides it, from the conditioning of the training LS system
    steps = np.arange(burst.n_train, 0, -1)
    covers = np.where(np.arange(burst.n_train) % 2 == 0, 1.0, -1.0)
    total = np.sum(covers * np.exp(1j * 4 * np.pi * cfo * period * steps))
    det = burst.n_train ** 2 - abs(total) ** 2
    det_zero = burst.n_train ** 2 - burst.n_train % 2
    image_off = burst.n_train < 2 or det < burst.img_cfo_limit / 65536.0 * det_zero

    # per-pair 2x2 LS per chain, image columns turned by theta, null tones left out
    coef, ls = {}, {}
    for k in range(n // 2 + 1):
        mirror = (n - k) % n
        if burst.kind[k] == NULL and burst.kind[mirror] == NULL:
            continue
        for idx in range(len(burst.chains)):
            if k in (0, n // 2):
                a = np.mean([y[idx, k] / x[k] for y, x in zip(train_y, train_x)])
                coef[(k, idx)] = np.array([[a, 0], [0, np.conj(a)]])
                continue
            low = burst.kind[k] != NULL
            high = burst.kind[mirror] != NULL
            upper = np.array([[x[k] if low else 0, np.exp(-1j * theta[t]) * np.conj(x[mirror]) if high else 0]
                              for t, x in enumerate(train_x)])
            lower = np.array([[np.exp(1j * theta[t]) * x[k] if low else 0, np.conj(x[mirror]) if high else 0]
                              for t, x in enumerate(train_x)])
            if burst.n_train < 2:
                upper[:, 1] = 0
                lower[:, 0] = 0
            ls[(k, idx)] = np.array([row_ls(np.array([y[idx, k] for y in train_y]), upper),
                                     row_ls(np.array([np.conj(y[idx, mirror]) for y in train_y]), lower)])

    # image ratio from moments summed over neighbouring pairs, as est smooths it
    rho = {}
    for idx in range(len(burst.chains)):
        num = np.zeros(n // 2, complex)
        den = np.zeros(n // 2)
        for p in range(1, n // 2):
            if (p, idx) not in ls:
                continue
            (a11, a12), (a21, a22) = ls[(p, idx)]
            num[p] = a12 * np.conj(a22) + np.conj(a21) * a11
            den[p] = abs(a22) ** 2 + abs(a11) ** 2
        for p in range(1, n // 2):
            lo, hi = max(1, p - burst.smooth), min(n // 2 - 1, p + burst.smooth)
            total = np.sum(den[lo:hi + 1])
            rho[(p, idx)] = np.sum(num[lo:hi + 1]) / total if total > 0 else 0

    for (k, idx), ((a11, a12), (a21, a22)) in ls.items():
        mirror = (n - k) % n
        if image_off or burst.n_train < 2:
            # wanted-only rows, each tone from its own training values
            a11 = np.mean([y[idx, k] / x[k] for y, x in zip(train_y, train_x)]) if burst.kind[k] != NULL else 0
            a22 = np.mean([np.conj(y[idx, mirror] / x[mirror]) for y, x in zip(train_y, train_x)]) \
                if burst.kind[mirror] != NULL else 0
            coef[(k, idx)] = np.array([[a11, 0], [0, a22]])
            continue
        ratio = rho[(k, idx)]
        coef[(k, idx)] = np.array([[a11, ratio * a22], [np.conj(ratio) * a11, a22]])

    return signal, cfo, coarse, noise, theta, coef, image_off


def solve(coef, noise, entries, chains, unbias):
    """W = G^-1 A^H / sigma^2 per entry and chain at symbol 0, G = sum A^H A / sigma^2 + I.

    A later symbol turns the image terms of A by its rotation, which turns those of W the same
    way, so W is kept in the frame of symbol 0.
    """
    weights = {}
    for k in entries:
        gram = np.eye(2, dtype=complex)
        for idx in range(chains):
            gram += coef[(k, idx)].conj().T @ coef[(k, idx)] / noise[idx]
        inverse = np.linalg.inv(gram)
        gain = np.ones(2)
        if unbias:
            gain = np.real(np.diag(inverse @ (gram - np.eye(2))))
            gain = np.where(gain > 1e-9, gain, np.inf)
        for idx in range(chains):
            weights[(k, idx)] = (inverse @ coef[(k, idx)].conj().T / noise[idx]) / gain[:, None]
    return weights


def float_rx(burst, unbias=True, true_cfo=False):
    n = burst.n
    if burst.scene is not None:
        # fe's own front end over the input since reset, w frozen at the burst's start
        length = burst.rx.shape[1]
        signal = burst.scene.corrected(burst.scene_first, length, burst.scene_first + burst.start)
    else:
        signal = burst.rx[burst.chains].copy()
        head = max(burst.start - 8, 0)
        if head >= 64:
            signal -= signal[:, :head].mean(axis=1, keepdims=True)

        # blind moments over everything but the preamble, which is not a proper signal
        span = np.ones(signal.shape[1], bool)
        span[burst.start:burst.start + stf_len(burst) + burst.n_train * (n + burst.cp)] = False
        signal = np.array([blind_iq(chain, span) for chain in signal])
    signal, cfo, coarse, noise, theta, coef, image_off = train(signal, burst, true_cfo)

    est_all, ref_all, dd_all = [], [], []
    pilots = np.flatnonzero(burst.kind == PILOT)
    data = np.flatnonzero(burst.kind == DATA)
    signed = np.where(np.arange(n) > n // 2, np.arange(n) - n, np.arange(n))
    period = n + burst.cp
    entries = [k for k in range(n // 2 + 1)
               if burst.kind[k] != NULL or burst.kind[(n - k) % n] != NULL]
    weights = solve(coef, noise, entries, len(burst.chains), unbias)
    mu = 2.0 ** -burst.lms_mu if burst.lms_mu else 0.0
    leak = 2.0 ** -(burst.lms_mu + burst.lms_leak) if burst.lms_mu and burst.lms_leak else 0.0

    # CARRIER LOOP AND DRIFT FILTER STATE
    loop_phase = np.zeros(burst.n_sym + 8)
    loop_trim = 0.0
    tau, rate = 0.0, 0.0
    for s in range(burst.n_sym):
        y = window(signal, burst, burst.n_train + s) * np.exp(-1j * loop_phase[s])
        turn = np.exp(1j * (theta[burst.n_train + s] + 2 * loop_phase[s]))
        outer = np.array([1, turn])
        frame = outer[:, None] * np.conj(outer)[None, :]

        # JOINT SOLVE WITH THE WEIGHTS OF THIS SYMBOL
        out = np.zeros(n, complex)
        obs = {}
        for k in entries:
            mirror = (n - k) % n
            b = np.array([[y[idx, k], np.conj(y[idx, mirror])] for idx in range(len(burst.chains))])
            xhat = sum(weights[(k, idx)] * frame @ b[idx] for idx in range(len(burst.chains)))
            obs[k] = b
            out[k] = xhat[0]
            if k not in (0, n // 2):
                out[mirror] = np.conj(xhat[1])

        # PILOT PHASE AND DRIFT RAMP
        phase, ramp = 0.0, 0.0
        if len(pilots):
            pred = tau + rate
            predicted = -2 * np.pi * pred / n
            angles = np.angle(out[pilots] * np.conj(burst.pilot[pilots]) * np.exp(-1j * predicted * signed[pilots]))
            angles = angles[0] + np.angle(np.exp(1j * (angles - angles[0])))
            if len(pilots) > 1:
                slope, phase = np.polyfit(signed[pilots], angles, 1)
                measured = -(slope + predicted) * n / (2 * np.pi)
                error = measured - pred
                tau = pred + error * 2.0 ** -burst.drift_shift
                rate = rate + error * 2.0 ** -(2 * burst.drift_shift + 1)
            else:
                phase = angles[0]
                tau = pred
            ramp = -2 * np.pi * tau / n
        rotation = np.exp(-1j * (phase + ramp * signed))
        out = out * rotation

        # The loop's phase step and trim reach the derotator four symbols later.
        if burst.loop_en:
            later = np.arange(s + 4, len(loop_phase))
            trim = phase * 2.0 ** -burst.loop_ki / n
            loop_phase[later] += phase * 2.0 ** -burst.loop_kp + \
                trim * ((later - s - 4) * period + burst.cp + n // 2)

        # LMS FROM DATA SYMBOL 1 ON
        if mu and s >= 1:
            target = np.zeros(n, complex)
            target[data] = decide(out[data], burst.mod)
            target[pilots] = burst.pilot[pilots]
            error = (target - out) * np.conj(rotation)
            for k in entries:
                if k in (0, n // 2):
                    continue
                mirror = (n - k) % n
                e = np.array([error[k] if burst.kind[k] != NULL else 0,
                              np.conj(error[mirror]) if burst.kind[mirror] != NULL else 0])
                b = obs[k]
                scale = np.max(np.abs(np.concatenate([b.real.ravel(), b.imag.ravel()])))
                power = 4.0 ** np.floor(np.log2(scale) + 1) if scale > 0 else 1.0
                for idx in range(len(burst.chains)):
                    grad = mu * np.outer(e, np.conj(b[idx])) / power
                    if image_off:
                        grad[0, 1] = grad[1, 0] = 0
                    weights[(k, idx)] = weights[(k, idx)] * (1 - leak) + grad * np.conj(frame)

        est_all.append(out[data])
        dd_all.append(decide(out[data], burst.mod))
        if burst.tx:
            ref_all.append(np.array([burst.tx[(s, k)] for k in data]))
    est = np.concatenate(est_all)
    result = {"cfo_hz": cfo * FS, "residual": (cfo - coarse) * 2 ** 24,
              "evm_dd_db": evm_db(est, np.concatenate(dd_all))}
    if ref_all:
        result["evm_db"] = evm_db(est, np.concatenate(ref_all))
    return result


# IDEAL-IQ, PERFECT-CHANNEL RECEIVER
def ideal_rx(burst):
    n = burst.n
    chains = burst.chains
    signal = burst.rx[chains].copy()
    for idx, c in enumerate(chains):
        signal[idx] -= burst.dc.get(c, 0)
        alpha, beta = burst.alpha.get(c, 1), burst.beta.get(c, 0)
        signal[idx] = (np.conj(alpha) * signal[idx] - beta * np.conj(signal[idx])) / (abs(alpha) ** 2 - abs(beta) ** 2)
    signal = signal * np.exp(-2j * np.pi * burst.cfo_hz / FS * np.arange(signal.shape[1]))
    tones = np.arange(n)
    resp = np.zeros((len(chains), n), complex)
    for idx, c in enumerate(chains):
        for lag, tap in burst.taps[c].items():
            resp[idx] += tap * np.exp(-2j * np.pi * tones * (lag + burst.backoff) / n)
    resp *= burst.txscale
    noise = np.array([burst.noise_var[c] * n for c in chains])
    data = np.flatnonzero(burst.kind == DATA)
    est_all, ref_all = [], []
    for s in range(burst.n_sym):
        y = window(signal, burst, burst.n_train + s)
        num = np.sum(np.conj(resp) * y / noise[:, None], axis=0)
        den = np.sum(np.abs(resp) ** 2 / noise[:, None], axis=0)
        est_all.append(num[data] / den[data])
        ref_all.append(np.array([burst.tx[(s, k)] for k in data]))
    return {"evm_db": evm_db(np.concatenate(est_all), np.concatenate(ref_all))}


# SELF-TEST BURSTS
def synth_burst(rng, fft_log2, cp, chains, mod, n_train, n_sym, snr_db, cfo_hz, imbalance):
    burst = Burst()
    burst.fft_log2, burst.cp, burst.mod = fft_log2, cp, mod
    burst.n_train, burst.n_sym, burst.stf_reps = n_train, n_sym, 10
    burst.chain_mask = (1 << chains) - 1
    burst.chains = list(range(chains))
    n = burst.n = 1 << fft_log2
    burst.backoff = cp // 4
    burst.kind = np.full(n, DATA)
    guard = n // 8
    signed = np.where(np.arange(n) > n // 2, np.arange(n) - n, np.arange(n))
    burst.kind[np.abs(signed) > n // 2 - guard] = NULL
    burst.kind[0] = NULL
    burst.kind[np.abs(signed) % 8 == 4] = PILOT
    burst.kind[np.abs(signed) > n // 2 - guard] = NULL
    burst.pilot = UNIT[rng.integers(0, 2, n)]
    burst.ltf = UNIT[rng.integers(0, 4, n)]
    used = np.sum(burst.kind != NULL)
    burst.txscale = 400.0 * n / np.sqrt(used)
    points = constellation(mod)

    stf = np.fft.ifft(STF_S)
    stf /= np.sqrt(np.mean(np.abs(stf) ** 2))
    pieces = [np.tile(stf, burst.stf_reps) * burst.txscale / n * np.sqrt(used)]
    for t in range(n_train):
        body = np.fft.ifft(training(burst, t)) * burst.txscale
        pieces.append(np.concatenate([body[-cp:], body]))
    for s in range(n_sym):
        freq = np.where(burst.kind == PILOT, burst.pilot, 0).astype(complex)
        for k in np.flatnonzero(burst.kind == DATA):
            freq[k] = points[rng.integers(len(points))]
            burst.tx[(s, k)] = freq[k]
        body = np.fft.ifft(freq) * burst.txscale
        pieces.append(np.concatenate([body[-cp:], body]))
    lead = 4000
    tx = np.concatenate([np.zeros(lead), np.concatenate(pieces), np.zeros(64)])
    burst.start = lead
    burst.cfo_hz = cfo_hz
    power = np.mean(np.abs(np.concatenate(pieces[1:])) ** 2)
    burst.rx = np.zeros((4, len(tx)), complex)
    for c in range(chains):
        taps = (rng.normal(size=4) + 1j * rng.normal(size=4)) * np.sqrt([0.5, 0.25, 0.15, 0.1] / np.float64(2))
        burst.taps[c] = dict(enumerate(taps))
        faded = np.convolve(tx, taps)[:len(tx)]
        faded = faded * np.exp(2j * np.pi * cfo_hz / FS * np.arange(len(tx)))
        amp, phase = (10 ** (imbalance[0] / 20), np.radians(imbalance[1])) if imbalance else (1.0, 0.0)
        amp, phase = (amp, phase) if c % 2 == 0 else (1 / amp, -phase)
        alpha = (1 + amp * np.exp(-1j * phase)) / 2
        beta = (1 - amp * np.exp(1j * phase)) / 2
        burst.alpha[c], burst.beta[c] = alpha, beta
        var = power * 10 ** (-snr_db / 10)
        burst.noise_var[c] = var
        noise = np.sqrt(var / 2) * (rng.normal(size=len(tx)) + 1j * rng.normal(size=len(tx)))
        burst.rx[c] = alpha * (faded + noise) + beta * np.conj(faded + noise)
        burst.rx[c] = np.round(burst.rx[c].real) + 1j * np.round(burst.rx[c].imag)
    return burst


def write_dump(burst, path):
    codes = {1: 0, -1: 1, 1j: 2, -1j: 3}
    with open(path, "w") as handle:
        for key in ("fft_log2", "cp", "chain_mask", "stf_reps", "backoff", "mod", "n_train", "n_sym", "start"):
            handle.write(f"{key} {getattr(burst, key)}\n")
        handle.write(f"cfo_hz {burst.cfo_hz}\ntxscale {burst.txscale}\n")
        for k in range(burst.n):
            handle.write(f"tmap {k} {burst.kind[k]} {codes[complex(burst.pilot[k])]} {codes[complex(burst.ltf[k])]}\n")
        for c in burst.chains:
            for key in ("alpha", "beta"):
                value = getattr(burst, key)[c]
                handle.write(f"{key} {c} {float(value.real)!r} {float(value.imag)!r}\n")
            handle.write(f"noise_var {c} {float(burst.noise_var[c])!r}\n")
            for lag, tap in burst.taps[c].items():
                handle.write(f"tap {c} {lag} {float(tap.real)!r} {float(tap.imag)!r}\n")
        for (s, k), value in burst.tx.items():
            handle.write(f"tx {s} {k} {float(value.real)!r} {float(value.imag)!r}\n")
        for i in range(burst.rx.shape[1]):
            for c in burst.chains:
                handle.write(f"rx {i} {c} {burst.rx[c, i].real:.0f} {burst.rx[c, i].imag:.0f}\n")


def selftest():
    rng = np.random.default_rng(5)
    failures = 0
    cases = [(6, 16, 1, 2, 2, 20, 30.0, 0.0, None),
             (6, 16, 2, 3, 2, 20, 25.0, 100e3, (1.0, 2.0)),
             (7, 16, 4, 3, 2, 12, 20.0, -200e3, (1.0, 2.0)),
             (9, 32, 4, 4, 4, 4, 35.0, 150e3, (1.0, 2.0))]
    for fft_log2, cp, chains, mod, n_train, n_sym, snr, cfo, imb in cases:
        burst = synth_burst(rng, fft_log2, cp, chains, mod, n_train, n_sym, snr, cfo, imb)
        ref = float_rx(burst)
        ideal = ideal_rx(burst)
        gap = ref["evm_db"] - ideal["evm_db"]
        ok = abs(ref["cfo_hz"] - cfo) < 3e3 and -0.3 <= gap < 6.0 and ideal["evm_db"] < -snr + 3
        failures += not ok
        print(f"N={1 << fft_log2} C={chains} mod={mod} snr={snr} cfo={cfo:.0f}: float {ref['evm_db']:.2f} dB"
              f" (dd {ref['evm_dd_db']:.2f}), ideal {ideal['evm_db']:.2f} dB, cfo est {ref['cfo_hz']:.0f} Hz"
              f" {'ok' if ok else 'BAD'}")
    # the same burst through the dump file
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "burst.txt")
        write_dump(burst, path)
        again = read_dump(path)
        same = abs(float_rx(again)["evm_db"] - ref["evm_db"]) < 0.01 and \
            abs(ideal_rx(again)["evm_db"] - ideal["evm_db"]) < 0.01
        failures += not same
        print(f"dump round trip {'ok' if same else 'BAD'}")
    print("RESULT PASS" if failures == 0 else f"RESULT FAIL {failures} self-test bursts out of range")
    return failures == 0


# DESIGN AGAINST REFERENCE, FRAME BY FRAME
MOD_NAMES = {0: "BPSK", 1: "QPSK", 2: "16-QAM", 3: "64-QAM", 4: "256-QAM"}


def read_frames(folder):
    frames = []
    with open(os.path.join(folder, "frames.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            name, tag, status, evm, mod, snr, cfo, mask, design_inc, offset = fields[:10]
            frames.append({"path": os.path.join(folder, name), "tag": int(tag), "status": status,
                           "evm": int(evm), "mod": int(mod), "snr": float(snr), "cfo": float(cfo),
                           "chains": bin(int(mask)).count("1"),
                           "design_cfo": int(design_inc) * FS / (1 << 24), "offset": int(offset),
                           "aided": float(fields[10]) if len(fields) > 10 else None})
    return frames


def compare_frames(folder, limit_db):
    """The design's EVM of every frame against the reference's on the same dump.

    Two figures are compared: the record's decision-directed EVM with the reference's own, and
    the data-aided EVM of the design's equalized tones with the reference's. The decision-directed
    figure reads low on a faded tone whose decisions are wrong, so it flatters the worse receiver,
    and the data-aided one is the judge of record. Both receivers keep the MMSE bias. A frame
    fails when the design is more than limit_db worse in either figure.
    """
    try:
        frames = read_frames(folder)
    except (OSError, ValueError) as error:
        print(f"RESULT FAIL frames.txt not read: {error}")
        return False
    if not frames:
        print("RESULT FAIL no frames in frames.txt")
        return False
    failures = 0
    worst = {"dd": None, "aided": None}
    worst_cfo = None
    groups = {}
    for frame in frames:
        label = (f"tag {frame['tag']}, {MOD_NAMES[frame['mod']]}, {frame['chains']} chains, "
                 f"{frame['snr']:.0f} dB, {frame['cfo'] / 1e3:.0f} kHz")
        if frame["status"] != "ST_DONE":
            print(f"RESULT FAIL {label}: record {frame['status']}, no EVM")
            failures += 1
            continue
        burst = read_dump(frame["path"])
        if burst.scene_first is not None:
            scene_path = os.path.join(folder, "scene.txt")
            if not os.path.exists(scene_path):
                print(f"RESULT FAIL {scene_path} is missing")
                return False
            burst.scene = scene_front(scene_path, burst.dc_shift, burst.iq_mu)
        ref = float_rx(burst, unbias=False)
        ideal = ideal_rx(burst)
        design_db = 10 * np.log10(max(frame["evm"], 1) / 65536)
        gaps = {"dd": design_db - ref["evm_dd_db"]}
        text = f"gap {gaps['dd']:.2f} dB decision-directed"
        if frame["aided"] is not None:
            gaps["aided"] = frame["aided"] - ref["evm_db"]
            text = (f"data-aided {frame['aided']:.2f} dB against {ref['evm_db']:.2f} dB, gap "
                    f"{gaps['aided']:.2f} dB; decision-directed {design_db:.2f} dB against "
                    f"{ref['evm_dd_db']:.2f} dB, gap {gaps['dd']:.2f} dB")
        print(f"MEASURE evm_tag{frame['tag']} {text} ({label}; ideal {ideal['evm_db']:.2f} dB)")
        cfo_error = frame["design_cfo"] - frame["cfo"]
        print(f"evm_float: tag {frame['tag']} CFO {frame['design_cfo']:.0f} Hz in the record "
              f"(error {cfo_error:.0f} Hz), {ref['cfo_hz']:.0f} Hz in the reference "
              f"(error {ref['cfo_hz'] - frame['cfo']:.0f} Hz, fine residual {ref['residual']:.0f} NCO units), "
              f"timing point {frame['offset']} "
              f"samples from the body, reference {-burst.backoff}")
        for kind, gap in gaps.items():
            if worst[kind] is None or gap > worst[kind]:
                worst[kind] = gap
        key = (frame["mod"], frame["snr"], frame["cfo"])
        groups.setdefault(key, []).append(gaps.get("aided", gaps["dd"]))
        if worst_cfo is None or abs(cfo_error) > abs(worst_cfo[0]):
            worst_cfo = (cfo_error, frame["tag"])
        if max(gaps.values()) > limit_db:
            failures += 1
        elif min(gaps.values()) < -limit_db:
            print(f"evm_float: tag {frame['tag']} is more than {limit_db:.1f} dB better than the reference")
    if len(groups) > 1:
        for (mod, snr, cfo), values in sorted(groups.items()):
            print(f"evm_float: {MOD_NAMES[mod]}, {snr:.0f} dB, {cfo / 1e3:.0f} kHz: gap "
                  f"{np.mean(values):.2f} dB mean, {max(values):.2f} dB worst of {len(values)}")
    if worst["aided"] is not None:
        print(f"MEASURE evm_gap_aided_worst {worst['aided']:.2f} dB (design minus reference, data-aided, "
              f"limit {limit_db:.1f} dB, {len(frames)} frames)")
    if worst["dd"] is not None:
        print(f"MEASURE evm_gap_worst {worst['dd']:.2f} dB (design minus reference, decision-directed, "
              f"limit {limit_db:.1f} dB, {len(frames)} frames)")
    if worst_cfo is not None:
        print(f"MEASURE cfo_error_worst {worst_cfo[0]:.0f} Hz (record against the true CFO, "
              f"tag {worst_cfo[1]})")
    if failures:
        print(f"RESULT FAIL {failures} of {len(frames)} frames more than {limit_db:.1f} dB worse than the reference")
        return False
    print("RESULT PASS")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", nargs="?")
    parser.add_argument("--selftest", action="store_true")
    parser.add_argument("--frames", metavar="FOLDER", help="compare every frame listed in FOLDER/frames.txt")
    parser.add_argument("--design-evm", type=int, help="EVM field of the DONE record, u0.16")
    parser.add_argument("--limit-db", type=float, default=1.0)
    parser.add_argument("--true-cfo", action="store_true", help="derotate by the dumped CFO")
    parser.add_argument("--biased", action="store_true", help="keep the MMSE bias in the float receiver")
    args = parser.parse_args()
    if args.selftest:
        return 0 if selftest() else 1
    if args.frames:
        return 0 if compare_frames(args.frames, args.limit_db) else 1
    if not args.dump:
        parser.error("a dump file is needed")
    burst = read_dump(args.dump)
    ref = float_rx(burst, unbias=not args.biased, true_cfo=args.true_cfo)
    print(f"MEASURE float_evm {ref.get('evm_db', ref['evm_dd_db']):.2f} dB")
    print(f"MEASURE float_evm_dd {ref['evm_dd_db']:.2f} dB")
    print(f"MEASURE float_cfo {ref['cfo_hz']:.0f} Hz")
    if burst.taps and burst.txscale and burst.cfo_hz is not None and burst.tx:
        print(f"MEASURE ideal_evm {ideal_rx(burst)['evm_db']:.2f} dB")
    if args.design_evm is None:
        return 0

    # the record's EVM is decision-directed, so it is compared with the same figure
    design_db = 10 * np.log10(max(args.design_evm, 1) / 65536)
    gap = design_db - ref["evm_dd_db"]
    print(f"MEASURE design_evm {design_db:.2f} dB")
    print(f"MEASURE design_minus_float_evm {gap:.2f} dB")
    if abs(gap) <= args.limit_db:
        print("RESULT PASS")
        return 0
    print(f"RESULT FAIL design EVM {design_db:.2f} dB against float reference {ref['evm_dd_db']:.2f} dB")
    return 1


if __name__ == "__main__":
    sys.exit(main())
