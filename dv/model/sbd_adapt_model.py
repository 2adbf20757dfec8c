"""Reference model of the Seablite-DPD adaptation engine.

Complex integers are held in complex128 arrays with integer parts, which is
exact for every value the engine forms (all below 2^53).
"""

import math
from fractions import Fraction

import numpy as np
import scipy.linalg

TABLES = 8
COLUMNS = 24
POINTS = 65

WINDOW = slice(8, 7688)
FIT_WINDOW = slice(8, 4104)
VERIFY_WINDOW = FIT_WINDOW
VERIFY_BEATS = 1454
SEGMENT = 256
XCORR_SAMPLES = 2048
LAG_MIN = -1
LAG_MAX = 257
MAX17 = (1 << 17) - 1
ACC_LIMIT = 1 << 49


def clamp18(v):
    return np.clip(v, -(1 << 17), MAX17)


def parts(x):
    """Integer real and imaginary parts of a complex integer array."""
    x = np.asarray(x)
    re = np.real(x)
    im = np.imag(x) if np.iscomplexobj(x) else np.zeros_like(re)
    if np.any(re != np.round(re)) or np.any(im != np.round(im)):
        raise ValueError("complex integer values expected")
    return np.round(re).astype(np.int64), np.round(im).astype(np.int64)


def cplx(re, im):
    return np.asarray(re, np.float64) + 1j * np.asarray(im, np.float64)


# Taps and the order rule

def tap_pairs(taps):
    """Data tap m_t and index tap l_t of every table of an ACT_TAPS word."""
    fields = [(taps >> (4 * t)) & 0xF for t in range(TABLES)]
    return [(f & 3, f >> 2) for f in fields]


def order_rule(taps):
    """Orders ([0, 1, 2] or [1, 2, 3]) and masked flag of every table of an ACT_TAPS word."""
    pairs = tap_pairs(taps)
    rule = []
    for t, (m, l) in enumerate(pairs):
        first = all(pairs[k][0] != m for k in range(t))
        masked = (m, l) in pairs[:t]
        rule.append(([0, 1, 2] if first else [1, 2, 3], masked))
    return rule


def masked_columns(taps):
    """Boolean (24,) flag of the columns of masked tables."""
    return np.repeat([masked for _, masked in order_rule(taps)], 3)


# Table generator

def _sqrt_rom(den):
    # round(sqrt(i / den) * 2^15) = (isqrt(4 N) + 1) >> 1 with N = i * 2^30 / den
    return np.array([(math.isqrt(4 * i * (1 << 30) // den) + 1) >> 1
                     for i in range(POINTS)], np.int64)


R64 = _sqrt_rom(64)
R128 = _sqrt_rom(128)


def index_amplitudes(shift):
    """Amplitudes a_i of the 65 table points for index shift s."""
    if shift % 2 == 0:
        return R64 >> (shift // 2)
    return R128 >> ((shift - 1) // 2)


def tablegen(coef, taps, shift, gain_limit):
    """Points G (8, 65) before the clamp, the clamp mask and the written gain and slope (8, 64)."""
    cI, cQ = parts(coef)
    a = index_amplitudes(shift)
    a2 = (a * a + (1 << 14)) >> 15
    a3 = (a2 * a + (1 << 14)) >> 15
    weight = np.stack([np.full(POINTS, 1 << 15, np.int64), a, a2, a3])

    G = np.zeros((TABLES, POINTS), complex)
    clamp = np.zeros((TABLES, POINTS), bool)
    gain = np.zeros((TABLES, POINTS), complex)
    limit2 = int(gain_limit) ** 2
    for t, (orders, masked) in enumerate(order_rule(taps)):
        if masked:
            continue
        w = weight[orders]
        GI = (cI[3 * t:3 * t + 3] @ w + (1 << 14)) >> 15
        GQ = (cQ[3 * t:3 * t + 3] @ w + (1 << 14)) >> 15
        G[t] = cplx(GI, GQ)
        big = GI * GI + GQ * GQ > limit2

        # clamped points in float, L G / |G| rounded to nearest
        mag = np.where(big, np.hypot(GI, GQ), 1.0)
        clamp[t] = big
        gain[t] = cplx(np.where(big, np.floor(gain_limit * GI / mag + 0.5), GI),
                       np.where(big, np.floor(gain_limit * GQ / mag + 0.5), GQ))

    return G, clamp, gain[:, :64], gain[:, 1:] - gain[:, :64]


# Alignment

def envelopes(z, y):
    """16-bit envelopes ez of the actuator output and ey of the feedback."""
    zI, zQ = parts(z)
    yI, yQ = parts(y)
    ez = np.minimum((zI * zI + zQ * zQ + (1 << 14)) >> 15, 65535)
    ey = np.minimum((yI * yI + yQ * yQ + (1 << 11)) >> 12, 65535)
    return ez, ey


def xcorr(ez, ey):
    """Exact R(d) for lags d = -1 .. 257 (index d + 1)."""
    ez = np.asarray(ez, np.int64)[:XCORR_SAMPLES]
    ey = np.asarray(ey, np.int64)
    if len(ez) < XCORR_SAMPLES or len(ey) < XCORR_SAMPLES + LAG_MAX:
        raise ValueError("capture too short for the correlation")
    pad = np.concatenate([[0], ey])
    return np.array([int(ez @ pad[d + 1:d + 1 + XCORR_SAMPLES])
                     for d in range(LAG_MIN, LAG_MAX + 1)], np.int64)


def peak_and_fraction(R, ratio):
    """Peak lag d*, signed fraction q (2^-16 units), D_int, mu and the fail flag."""
    R = [int(r) for r in R]
    k = max(range(len(R)), key=lambda i: (R[i], -i))
    d = k + LAG_MIN
    fail = 16 * 259 * R[k] < ratio * sum(R)
    if d in (LAG_MIN, LAG_MAX):
        return d, 0, d, 0, True

    r0, r1, r2 = R[k - 1], R[k], R[k + 1]
    num, den = r0 - r2, r0 - 2 * r1 + r2
    q = 0 if den == 0 else min(abs(num) * (1 << 15) // abs(den), 1 << 15)
    if num * den < 0:
        q = -q

    delay = (d << 16) + q
    d_int, mu = delay >> 16, delay & 0xFFFF
    fail = fail or not 0 <= d_int <= 255
    return d, q, d_int, mu, fail


def farrow_coefs(mu):
    """Farrow taps k = -1 .. 2 for fraction mu, in float and rounded to Q2.16."""
    t = Fraction(int(mu), 1 << 16)
    h = [-t * (t - 1) * (t - 2) / 6, (t + 1) * (t - 1) * (t - 2) / 2,
         -(t + 1) * t * (t - 2) / 2, (t + 1) * t * (t - 1) / 6]
    rounded = [math.floor(v * (1 << 16) + Fraction(1, 2)) for v in h]
    return np.array([float(v) for v in h]), np.array(rounded, np.int64)


def farrow(y, d_int, h):
    """Interpolated feedback y'(n) with two fractional bits, for every n of y.

    Samples outside the capture read as zero, so the last few outputs see the
    zeros past the end of y.
    """
    yI, yQ = parts(y)
    h = np.asarray(h, np.int64)
    n = len(yI)
    out = []
    for v in (yI, yQ):
        pad = np.concatenate([[0], v, np.zeros(d_int + 2, np.int64)])
        acc = sum(h[k + 1] * pad[1 + d_int + k:1 + d_int + k + n] for k in range(-1, 3))
        out.append(clamp18((acc + (1 << 13)) >> 14))
    return cplx(*out)


def gain_dc(z, y1, window=FIT_WINDOW):
    """Float64 least-squares gain G and DC d of y' = G z + d over the window."""
    zI, zQ = (p[window] for p in parts(z))
    yI, yQ = (p[window] for p in parts(y1))
    n = len(zI)

    # exact sums and numerators, then one division
    szI, szQ, syI, syQ = (int(v.sum()) for v in (zI, zQ, yI, yQ))
    szz = int((zI * zI + zQ * zQ).sum())
    szy_re = int((zI * yI + zQ * yQ).sum())
    szy_im = int((zI * yQ - zQ * yI).sum())
    num_re = n * szy_re - (szI * syI + szQ * syQ)
    num_im = n * szy_im - (szI * syQ - szQ * syI)
    det = n * szz - (szI * szI + szQ * szQ)
    G = complex(num_re / det, num_im / det)
    d = (complex(syI, syQ) - G * complex(szI, szQ)) / n
    return G, d


# Smallest |G| that passes the gain check
GAIN_MIN = 1 / 8


def gain_fails(G):
    """Gain check of the fit, a gain of zero included.

    The block tests the held Q2.16 value, so a fit within an LSB or two of
    the bound can go either way.
    """
    return abs(complex(G)) < GAIN_MIN


def reciprocal(G):
    """W and S with W 2^-S close to 1/G and the larger part of W in [2^15, 2^16)."""
    if gain_fails(G):
        raise ValueError(f"gain {G} fails the gain check and has no reciprocal")
    inv = 1 / complex(G)
    shift = 16 - math.frexp(max(abs(inv.real), abs(inv.imag)))[1]
    while True:
        W = inv * 2.0 ** shift
        W = complex(math.floor(W.real + 0.5), math.floor(W.imag + 0.5))
        if max(abs(W.real), abs(W.imag)) < 1 << 16:
            return W, shift
        shift -= 1


def reader(y1, d, W, S):
    """Aligned feedback clamp18(((y' - d) W + 2^(S-1)) >> S) with integer d, W and S."""
    yI, yQ = parts(y1)
    dI, dQ = parts(d)
    wI, wQ = parts(W)
    S = int(S)
    eI, eQ = yI - dI, yQ - dQ
    half = 1 << (S - 1) if S > 0 else 0
    re = (eI * wI - eQ * wQ + half) >> S
    im = (eI * wQ + eQ * wI + half) >> S
    return cplx(clamp18(re), clamp18(im))


def reader_float(z, y1, G=None, d=None):
    """Float reference of the reader, (y' - d) / G rounded, from the float fit unless given."""
    if G is None:
        G, d = gain_dc(z, y1)
    v = (np.asarray(y1, complex) - d) / G
    return cplx(clamp18(np.floor(v.real + 0.5)), clamp18(np.floor(v.imag + 0.5)))


# Correlation engine

def magnitudes(ytilde):
    """a, a2 and a3 of every aligned sample."""
    yI, yQ = parts(ytilde)
    a = np.array([math.isqrt(int(v)) for v in yI * yI + yQ * yQ], np.int64)
    a = np.minimum(a, MAX17)
    a2 = np.minimum((a * a + (1 << 14)) >> 15, MAX17)
    a3 = np.minimum((a2 * a + (1 << 14)) >> 15, MAX17)
    return a, a2, a3


def delay(v, k):
    return np.concatenate([np.zeros(k, v.dtype), v[:len(v) - k]])


def basis(ytilde, taps):
    """Basis u (N, 24) of the aligned feedback, masked columns zero."""
    yI, yQ = parts(ytilde)
    power = (None,) + magnitudes(ytilde)
    uI = np.zeros((len(yI), COLUMNS), np.int64)
    uQ = np.zeros((len(yI), COLUMNS), np.int64)
    for t, ((m, l), (orders, masked)) in enumerate(zip(tap_pairs(taps), order_rule(taps))):
        if masked:
            continue
        dI, dQ = delay(yI, m), delay(yQ, m)
        for j, p in enumerate(orders):
            if p == 0:
                uI[:, 3 * t + j], uQ[:, 3 * t + j] = dI, dQ
                continue
            w = delay(power[p], l)
            uI[:, 3 * t + j] = clamp18((dI * w + (1 << 14)) >> 15)
            uQ[:, 3 * t + j] = clamp18((dQ * w + (1 << 14)) >> 15)
    return cplx(uI, uQ)


def error(u, z, e_coef):
    """Error e(n) of the current coefficients for every sample."""
    uI, uQ = parts(u)
    cI, cQ = parts(e_coef)
    zI, zQ = parts(z)
    eI = clamp18((uI @ cI - uQ @ cQ - (zI << 14) + (1 << 13)) >> 14)
    eQ = clamp18((uI @ cQ + uQ @ cI - (zQ << 14) + (1 << 13)) >> 14)
    return cplx(eI, eQ)


def accumulate(u, z, e_coef, window=WINDOW, *, taps):
    """Exact Gram matrix A (24, 24), b (24,), Ee and Ez over the window, with masking."""
    masked = masked_columns(taps)
    u = np.where(masked, 0, np.asarray(u))
    e = error(u, z, e_coef)
    uI, uQ = (p[window] for p in parts(u))
    eI, eQ = (p[window] for p in parts(e))
    zI, zQ = (p[window] for p in parts(z))
    n = len(uI)

    A = cplx(uI.T @ uI + uQ.T @ uQ, uI.T @ uQ - uQ.T @ uI)
    b = cplx(uI.T @ eI + uQ.T @ eQ, uI.T @ eQ - uQ.T @ eI)
    A[masked, masked] = n << 30
    Ee = int((eI * eI + eQ * eQ).sum())
    Ez = int((zI * zI + zQ * zQ).sum())

    for v in (A.real, A.imag, b.real, b.imag, Ee, Ez):
        if np.any(np.abs(v) >= ACC_LIMIT):
            raise OverflowError("accumulator beyond 50 bits")
    return A, b, Ee, Ez


def verify_error(ytilde, x):
    """Verify sums E = sum |ytilde - x|^2 and X = sum |x|^2."""
    yI, yQ = parts(ytilde)
    xI, xQ = parts(x)
    return (int(((yI - xI) ** 2 + (yQ - xQ) ** 2).sum()),
            int((xI * xI + xQ * xQ).sum()))


def steadiness_sums(ytilde, x):
    """g_k = sum conj(x) (ytilde - x) and X_k = sum |x|^2 of every 256-sample segment."""
    yI, yQ = parts(ytilde)
    xI, xQ = parts(x)
    eI, eQ = yI - xI, yQ - xQ
    segments = len(xI) // SEGMENT
    g, X = [], []
    for k in range(segments):
        part = slice(k * SEGMENT, (k + 1) * SEGMENT)
        g.append((int((xI[part] * eI[part] + xQ[part] * eQ[part]).sum()),
                  int((xI[part] * eQ[part] - xQ[part] * eI[part]).sum())))
        X.append(int((xI[part] * xI[part] + xQ[part] * xQ[part]).sum()))
    return g, X


def unsteady(g, X, rho):
    """True when some segment has |g_k| > (rho / 2^16) X_k; rho zero turns the check off."""
    if rho == 0:
        return False
    return any((re * re + im * im) << 32 > (rho * x) ** 2 for (re, im), x in zip(g, X))


def steadiness_ratio(g, X):
    """Largest |g_k| / X_k of a capture, the rho at which it would just pass."""
    return max(math.hypot(re, im) / x for (re, im), x in zip(g, X))


# VERIFY_MARGIN and STEADY_RHO after reset, Q0.16
RST_VERIFY_MARGIN = 37888
RST_STEADY_RHO = 3264


def rollback(E_old, X_old, E_new, X_new, margin=RST_VERIFY_MARGIN):
    """True when the new tables are worse than the old ones by more than VERIFY_MARGIN."""
    return E_new * X_old * (1 << 16) > E_old * X_new * ((1 << 16) + margin)


# Solver references

def diagonal_scale(A):
    """Powers of two s_i that put every diagonal entry of S A S in [1, 4)."""
    diag = np.real(np.diag(A))
    if np.any(diag <= 0):
        raise ValueError("diagonal must be positive")
    _, e = np.frexp(diag)
    return np.ldexp(1.0, -((e - 1) // 2))


def solve_reference(A, b, loading):
    """Float64 solution of A dc = b, loaded by LOADING steps of 2^-15 on the scaled diagonal."""
    s = diagonal_scale(A)
    M = s[:, None] * np.asarray(A, complex) * s[None, :]
    M = M + loading * 2.0 ** -15 * np.eye(len(s))
    return s * scipy.linalg.solve(M, s * np.asarray(b, complex), assume_a="her")


# LOADING and REFINED_LOADING after reset, in mantissa steps of 2^-15
RST_LOADING = 8
RST_REFINED_LOADING = RST_LOADING

# Loaded products carry 15 more fraction bits than the correlator result
LOADED_FRAC = 15


def column_shifts(A):
    """Shifts h of the load unit, A_ii 2^(-2 h_i) in [1, 4)."""
    diag = np.real(np.diag(A))
    if np.any(diag <= 0):
        raise ValueError("diagonal must be positive")
    return np.array([(int(d).bit_length() - 1) // 2 for d in diag], np.int64)


def loaded_product(A, V, refined_loading, shifts):
    """Exact q = (A + lambda_r S^-2) V in units of 2^-15 as the refinement reads it.

    lambda_r S^-2 loads column i by REFINED_LOADING 2^(2 h_i - 15), which is
    the loading of the factor in the column-scaled coordinates.
    """
    rows = []
    for i in range(len(V)):
        acc = sum(complex_int(A[i, j]) * complex_int(V[j]) for j in range(len(V)))
        term = refined_loading * complex_int(V[i]) * (1 << (2 * int(shifts[i])))
        rows.append(_scale_int(acc, 1 << LOADED_FRAC) + term)
    return rows


def loaded_residual(A, b, V, frac, refined_loading, shifts):
    """Exact r0 = b 2^F - (A + lambda_r S^-2) V in units of 2^-15."""
    q = loaded_product(A, V, refined_loading, shifts)
    return [_scale_int(complex_int(b[i]), 1 << (frac + LOADED_FRAC)) - q[i] for i in range(len(V))]


def complex_int(value):
    """Gaussian integer of a complex value with integer parts, as a pair of Python ints."""
    value = complex(value)
    if value.real != round(value.real) or value.imag != round(value.imag):
        raise ValueError("complex integer expected")
    return GaussianInt(int(value.real), int(value.imag))


class GaussianInt(tuple):
    """Exact complex integer of any size."""

    def __new__(cls, re, im=0):
        return tuple.__new__(cls, (int(re), int(im)))

    re = property(lambda self: self[0])
    im = property(lambda self: self[1])

    def __add__(self, other):
        other = other if isinstance(other, GaussianInt) else GaussianInt(other)
        return GaussianInt(self[0] + other[0], self[1] + other[1])

    __radd__ = __add__

    def __sub__(self, other):
        other = other if isinstance(other, GaussianInt) else GaussianInt(other)
        return GaussianInt(self[0] - other[0], self[1] - other[1])

    def __mul__(self, other):
        if isinstance(other, GaussianInt):
            return GaussianInt(self[0] * other[0] - self[1] * other[1],
                               self[0] * other[1] + self[1] * other[0])
        return GaussianInt(self[0] * int(other), self[1] * int(other))

    __rmul__ = __mul__


def _scale_int(value, factor):
    return GaussianInt(value[0] * factor, value[1] * factor)


# Eighteen-bit factor

MANT_MAX = (1 << 17) - 1
MANT_MIN = -(1 << 17)
RSQRT_FRAC = 22
RSQRT_SEED_INDEX_W = 7
RSQRT_SEED_FRAC = 12
RECIP_DROP = 7
PIVOT_STEP = 1 << 15


def _rsqrt_seeds():
    size = 1 << RSQRT_SEED_INDEX_W
    seeds = {}
    for index in range(size // 4, size):
        low, high = math.sqrt(index / size), math.sqrt((index + 1) / size)
        seeds[index] = math.floor(2.0 / (low + high) * 2 ** RSQRT_SEED_FRAC + 0.5)
    return seeds


RSQRT_SEEDS = _rsqrt_seeds()


def rsqrt(x):
    """Mantissa y (Q2.22) and exponent e with y 2^-(22 + e) just below 1/sqrt(x), x below 2^34.

    Two Newton steps from the seed with the truncations of the pipeline, the
    last one with its constant 3 lowered by 8 LSB.
    """
    x = int(x)
    if x <= 0:
        return 0, 0
    pair = (x.bit_length() - 1) // 2
    normalised = (x << (32 - 2 * pair)) & ((1 << 34) - 1)
    mantissa = normalised >> 10
    y = RSQRT_SEEDS[mantissa >> 17] << (RSQRT_FRAC - RSQRT_SEED_FRAC)
    for three in (3 << RSQRT_FRAC, (3 << RSQRT_FRAC) - 8):
        square = (y * y >> RSQRT_FRAC) & ((1 << 25) - 1)
        scaled = (mantissa * square >> 24) & ((1 << 25) - 1)
        factor = (three - scaled) & ((1 << 24) - 1)
        y = (y * factor >> (RSQRT_FRAC + 1)) & ((1 << 24) - 1)
    return y, pair + 1


def _clamp_mantissa(value):
    return min(max(value, MANT_MIN), MANT_MAX)


def loaded_mantissas(A, loading):
    """Q2.15 mantissas of S A S with the diagonal loaded, as the load unit writes them.

    Returns a dict (row, column) -> (I, Q) of the upper triangle, or None when
    a diagonal entry is not positive.
    """
    diag = np.real(np.diag(A))
    if np.any(diag <= 0):
        return None
    shifts = column_shifts(A)
    size = len(shifts)
    mantissas = {}
    for row in range(size):
        for col in range(row, size):
            steer = int(shifts[row] + shifts[col])
            value = complex(A[row, col])
            pair = []
            for part in (value.real, value.imag):
                wide = min(max((int(part) << 16) >> steer, -(1 << 18)), (1 << 18) - 1)
                pair.append(_clamp_mantissa((wide + 1) >> 1))
            if row == col:
                pair = [min(pair[0] + int(loading), MANT_MAX), 0]
            mantissas[row, col] = tuple(pair)
    return mantissas


def factor(mantissas, size=COLUMNS):
    """Eighteen-bit Cholesky factor U (A = U^H U) of the loaded mantissas, row by row.

    Sums are exact in Q30. A pivot is divided out with the rounded 17-bit
    reciprocal square root, and every entry of U is rounded to Q2.15. Returns
    U as a dict (row, column) -> (I, Q), the pivots in Q30 and the row whose
    pivot is not positive (None when every pivot is positive).
    """
    upper = {}
    pivots = []
    for row in range(size):
        sums = {}
        for col in range(row, size):
            acc_i = mantissas[row, col][0] << 15
            acc_q = mantissas[row, col][1] << 15
            for k in range(row):
                a_i, a_q = upper[k, col]
                b_i, b_q = upper[k, row]
                acc_i -= a_i * b_i + a_q * b_q
                acc_q -= a_q * b_i - a_i * b_q
            sums[col] = (acc_i, acc_q)
        pivot = sums[row][0]
        pivots.append(pivot)
        if pivot <= 0:
            return upper, pivots, row
        y, exponent = rsqrt(pivot)
        recip = ((y + (1 << (RECIP_DROP - 1))) & ((1 << 24) - 1)) >> RECIP_DROP
        for col in range(row, size):
            acc_i, acc_q = sums[col]
            if col == row:
                acc_q = 0
            entry = []
            for part in (acc_i, acc_q):
                operand = _clamp_mantissa(part >> exponent)
                entry.append(_clamp_mantissa((operand * recip + (1 << 14)) >> 15))
            upper[row, col] = tuple(entry)
    return upper, pivots, None


def factor_margin(A, loading):
    """Smallest pivot of the 18-bit factor in mantissa steps, and the failing row or None.

    A diagonal entry of A that is not positive fails in row -1.
    """
    mantissas = loaded_mantissas(A, loading)
    if mantissas is None:
        return -math.inf, -1
    _, pivots, failed = factor(mantissas, len(A))
    return min(pivots) / PIVOT_STEP, failed


def rounded_eigenvalue(A, loading):
    """Smallest eigenvalue of the loaded 18-bit matrix in mantissa steps, in float64."""
    mantissas = loaded_mantissas(A, loading)
    if mantissas is None:
        return -math.inf
    size = len(A)
    M = np.zeros((size, size), complex)
    for (row, col), (re, im) in mantissas.items():
        M[row, col] = complex(re, im)
        M[col, row] = complex(re, -im)
    return float(np.linalg.eigvalsh(M)[0])


def refined_reference(A, b, refined_loading):
    """Float64 solution the refinement converges to, (A + lambda_r S^-2) dc = b."""
    return solve_reference(A, b, refined_loading)


def pending_coefs(coef, dc, mu):
    """c - (MU / 2^15) dc rounded to Q4.14 and saturated to 18 bits."""
    v = np.asarray(coef, complex) - mu / 2.0 ** 15 * np.asarray(dc) * 2.0 ** 14
    return cplx(clamp18(np.floor(v.real + 0.5)), clamp18(np.floor(v.imag + 0.5)))


def _integer_hermitian(A, scale):
    if scale is None:
        return A
    A = np.round(A.real * scale) + 1j * np.round(A.imag * scale)
    upper = np.triu(A, 1)
    return upper + upper.conj().T + np.diag(np.diag(A).real)


def cond_matrix(kappa, seed, scale=None):
    """Random Hermitian positive definite 24 x 24 matrix, eigenvalues from 1 down to 1/kappa."""
    rng = np.random.default_rng(seed)
    Q, R = np.linalg.qr(rng.standard_normal((COLUMNS, COLUMNS))
                        + 1j * rng.standard_normal((COLUMNS, COLUMNS)))
    Q = Q * (np.diag(R) / np.abs(np.diag(R)))
    lam = np.logspace(0, -np.log10(kappa), COLUMNS)
    A = (Q * lam) @ Q.conj().T
    return _integer_hermitian((A + A.conj().T) / 2, scale)


def review_matrix(scale=None):
    """Identity 24 x 24 with B = [[1, 1 - 2e-6], [1 - 2e-6, 1]] in the top left corner."""
    A = np.eye(COLUMNS, dtype=complex)
    A[0, 1] = A[1, 0] = 1 - 2e-6
    return _integer_hermitian(A, scale)
