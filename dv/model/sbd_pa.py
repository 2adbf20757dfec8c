"""Behavioural PA and observation receiver, the NumPy twins of tb_pa and tb_orx."""

import math
import os
from dataclasses import dataclass

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COEF_FILE = os.path.join(ROOT, "dv", "tests", "cases", "pa_coefs.txt")

FULL_SCALE = 32768.0
DRIVE_RMS_DBFS = -10.0
DRIVE_PAPR_DB = 7.5
PEAK_AMPLITUDE = 10 ** ((DRIVE_RMS_DBFS + DRIVE_PAPR_DB) / 20)
MAX_REACH = 7

ORX_FULL_SCALE = 8192.0
ORX_MIN_DELAY = 3
ORX_MAX_DELAY = 250
ORX_FIR_TAPS = 8
ORX_FIR_CENTRE = 3


# Coefficient table

def load_coefs(path=COEF_FILE):
    """Terms of the table as (order, tap, lag, re, im) in file order."""
    terms = []
    with open(path) as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            order, tap, lag, re, im = line.split()
            order, tap, lag = int(order), int(tap), int(lag)
            if order % 2 == 0 or order < 1 or tap < 0 or lag < 0 or tap + lag > MAX_REACH:
                raise ValueError(f"bad PA term: {line}")
            if order == 1 and lag != 0:
                raise ValueError(f"linear PA term with a lag: {line}")
            terms.append((order, tap, lag, float(re), float(im)))
    return terms


# Power amplifier

def _shift(v, k):
    """v(n - k) with zeros before the start."""
    out = np.zeros_like(v)
    out[k:] = v[:len(v) - k]
    return out


def pa(x, terms=None):
    """PA output for a complex sample stream x in full-scale units.

    Samples before x[0] are zero. Every product is formed in the same order
    as in tb_pa, so both give the same doubles.
    """
    if terms is None:
        terms = load_coefs()
    x = np.asarray(x, complex)
    xr = x.real.copy()
    xi = x.imag.copy()
    env = xr * xr + xi * xi
    yr = np.zeros(len(x))
    yi = np.zeros(len(x))
    for order, tap, lag, cr, ci in terms:
        sr = _shift(xr, tap)
        si = _shift(xi, tap)
        se = _shift(env, tap + lag)
        pw = np.ones(len(x))
        for _ in range((order - 1) // 2):
            pw = pw * se
        tr = sr * pw
        ti = si * pw
        yr = yr + (cr * tr - ci * ti)
        yi = yi + (cr * ti + ci * tr)
    return yr + 1j * yi


def beats_to_complex(iq):
    """(C, 3, 2) or (N, 2) Q1.15 integers to a complex stream in full-scale units."""
    iq = np.asarray(iq, np.int64).reshape(-1, 2)
    return iq[:, 0] / FULL_SCALE + 1j * (iq[:, 1] / FULL_SCALE)


def small_signal_gain(terms=None):
    if terms is None:
        terms = load_coefs()
    return sum(complex(re, im) for order, _, _, re, im in terms if order == 1)


def static_gain(amplitude, terms=None):
    """Steady-state complex gain for a constant input of the given amplitude."""
    x = np.full(16, amplitude, complex)
    return pa(x, terms)[-1] / amplitude


def compression_db(amplitude=PEAK_AMPLITUDE, terms=None):
    """Gain compression in dB at a constant input amplitude (positive means compressed)."""
    if terms is None:
        terms = load_coefs()
    return 20 * math.log10(abs(small_signal_gain(terms)) / abs(static_gain(amplitude, terms)))


# Observation receiver

@dataclass
class OrxParams:
    delay: int = 37
    frac: float = 0.35
    gain_db: float = -1.0
    phase_deg: float = 25.0
    dc_i: float = 12.0
    dc_q: float = -7.0
    noise_dbfs: float = -70.0
    seed: int = 1

    def plusargs(self):
        return [f"+orx_delay={self.delay}", f"+orx_frac={self.frac!r}",
                f"+orx_gain_db={self.gain_db!r}", f"+orx_phase_deg={self.phase_deg!r}",
                f"+orx_dc_i={self.dc_i!r}", f"+orx_dc_q={self.dc_q!r}",
                f"+orx_noise_dbfs={self.noise_dbfs!r}", f"+orx_seed={self.seed}"]


def orx_fir(frac):
    """Fractional-delay taps: Hann-like windowed sinc, centred on tap 3, unit DC gain."""
    taps = []
    for k in range(ORX_FIR_TAPS):
        t = float(k - ORX_FIR_CENTRE) - frac
        s = 1.0 if t == 0.0 else math.sin(math.pi * t) / (math.pi * t)
        c = math.cos(math.pi * t / 9.0)
        taps.append(s * (c * c))
    total = 0.0
    for h in taps:
        total = total + h
    return [h / total for h in taps]


def _xorshift32(state):
    state ^= (state << 13) & 0xFFFFFFFF
    state ^= state >> 17
    state ^= (state << 5) & 0xFFFFFFFF
    return state


def orx_noise(cycles, p):
    """(cycles, 3, 2) noise in full-scale units, lane 0 I first in every cycle."""
    sigma = math.sqrt(math.pow(10.0, p.noise_dbfs / 10.0) / 2.0)
    state = p.seed & 0xFFFFFFFF
    out = np.zeros(cycles * 6)
    for k in range(cycles * 6):
        acc = 0.0
        for _ in range(12):
            state = _xorshift32(state)
            acc = acc + state / 4294967296.0
        out[k] = sigma * (acc - 6.0)
    return out.reshape(cycles, 3, 2)


def orx(pa_out, pa_valid, sel, p=None):
    """Observation beats for every cycle after reset.

    pa_out: (C, 4, 3) complex PA outputs, pa_valid: (C, 4), sel: (C,) chain
    selected in that cycle. Returns (C, 3, 2) 14-bit codes and (C,) tvalid,
    without the register stage of tb_orx.
    """
    if p is None:
        p = OrxParams()
    if not ORX_MIN_DELAY <= p.delay <= ORX_MAX_DELAY:
        raise ValueError("ORX delay out of range")
    pa_out = np.asarray(pa_out, complex)
    cycles = len(pa_out)
    sel = np.asarray(sel, np.int64)
    rows = np.arange(cycles)
    stream = pa_out[rows, sel].reshape(-1)
    valid = np.repeat(np.asarray(pa_valid, bool)[rows, sel], 3)

    n = len(stream)
    pad = p.delay + ORX_FIR_TAPS
    sr = np.concatenate([np.zeros(pad), stream.real])
    si = np.concatenate([np.zeros(pad), stream.imag])
    idx = np.arange(n) + pad
    fi = np.zeros(n)
    fq = np.zeros(n)
    for k, h in enumerate(orx_fir(p.frac)):
        src = idx - p.delay + ORX_FIR_CENTRE - k
        fi = fi + h * sr[src]
        fq = fq + h * si[src]

    g = math.pow(10.0, p.gain_db / 20.0)
    angle = p.phase_deg * math.pi / 180.0
    gr = g * math.cos(angle)
    gi = g * math.sin(angle)
    noise = orx_noise(cycles, p).reshape(-1, 2)
    vi = ((gr * fi - gi * fq) + noise[:, 0]) * ORX_FULL_SCALE + p.dc_i
    vq = ((gr * fq + gi * fi) + noise[:, 1]) * ORX_FULL_SCALE + p.dc_q
    codes = np.stack([vi, vq], axis=-1)
    codes = np.clip(np.floor(np.clip(codes, -1e9, 1e9) + 0.5), -8192, 8191).astype(np.int64)

    vpad = np.concatenate([np.zeros(p.delay, bool), valid])
    svalid = vpad[np.arange(n)]
    tvalid = svalid.reshape(cycles, 3).all(axis=1)
    return codes.reshape(cycles, 3, 2), tvalid


def pack_obs(codes):
    """(3, 2) codes to the 96-bit observation beat, sign-extended 16-bit fields."""
    word = 0
    for lane in range(3):
        word |= (int(codes[lane][0]) & 0xFFFF) << (32 * lane)
        word |= (int(codes[lane][1]) & 0xFFFF) << (32 * lane + 16)
    return word


# Baseline without DPD

def cfr_drive(n=6 * 65536, seed=3, rms=0.32, window=2):
    """OFDM test signal through both CFR stages at the drive threshold, as (n, 2) Q1.15."""
    import sbd_model as sm
    import sbd_waveform as wf

    iq = wf.ofdm_2x100(n, rms=rms, seed=seed)
    blocks = n // 6
    threshold = int(round(PEAK_AMPLITUDE * FULL_SCALE))
    for _ in range(2):
        iq, _, _ = sm.cfr_stage(iq, np.ones(blocks, bool), np.full(blocks, threshold),
                                np.full(blocks, sm.GAIN_UNITY), np.full(blocks, window),
                                wf.cfr_pulse())
    return iq


def baseline(n=6 * 65536, seed=3):
    import sbd_aclr as sa

    iq = cfr_drive(n, seed)
    x = beats_to_complex(iq)
    y = pa(x)
    return {
        "drive_rms_dbfs": 10 * np.log10(np.mean(np.abs(x) ** 2)),
        "drive_papr_db": sa.papr(x),
        "compression_db": compression_db(),
        "input_aclr": sa.aclr(x),
        "output_aclr": sa.aclr(y),
        "output_papr_db": sa.papr(y),
    }


if __name__ == "__main__":
    result = baseline()
    print(f"drive RMS          {result['drive_rms_dbfs']:7.2f} dBFS")
    print(f"drive PAPR 0.01 %  {result['drive_papr_db']:7.2f} dB")
    print(f"compression        {result['compression_db']:7.2f} dB at {DRIVE_RMS_DBFS + DRIVE_PAPR_DB} dBFS")
    for name in ("input_aclr", "output_aclr"):
        r = result[name]
        print(f"{name:18s} {r['lower_dbc']:7.2f} / {r['upper_dbc']:7.2f} dBc (lower / upper)")
    print(f"PA output PAPR     {result['output_papr_db']:7.2f} dB")
