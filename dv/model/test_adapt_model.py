"""Self-checks of the adaptation model against properties stated in the specification."""

import math
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbd_adapt_model as am  # noqa: E402

CAPTURE = 8193


def cround(v):
    return np.floor(v.real + 0.5) + 1j * np.floor(v.imag + 0.5)


def tones(t, seed=1, count=64, band=0.05):
    """Band-limited complex waveform of unit rms at real times t."""
    rng = np.random.default_rng(seed)
    f = rng.uniform(-band, band, count)
    phase = rng.uniform(0, 2 * np.pi, count)
    return np.exp(1j * (2 * np.pi * np.outer(t, f) + phase)).sum(axis=1) / np.sqrt(count)


def capture(delay, gain=0.21 * np.exp(0.4j), dc=30 - 20j, seed=1):
    """Actuator output z and 14-bit feedback y = gain z(n - delay) + dc."""
    n = np.arange(CAPTURE)
    z = cround(7000 * tones(n, seed))
    y = cround(7000 * gain * tones(n - delay, seed) + dc)
    return z, y


def random_ytilde(n, seed, rms=9000):
    rng = np.random.default_rng(seed)
    v = rms / np.sqrt(2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    return cround(np.clip(v.real, -60000, 60000) + 1j * np.clip(v.imag, -60000, 60000))


def taps_word(pairs):
    return sum((m | (l << 2)) << (4 * t) for t, (m, l) in enumerate(pairs))


# Order rule

def test_order_rule_reset_taps():
    rule = am.order_rule(0x76543210)
    assert [r[0] for r in rule] == [[0, 1, 2]] * 4 + [[1, 2, 3]] * 4
    assert not any(r[1] for r in rule)


def test_order_rule_repeats_and_shared_tap():
    # table 5 repeats table 1, tables 2, 4, 6 share data tap 2
    pairs = [(0, 0), (1, 0), (2, 0), (3, 3), (2, 1), (1, 0), (2, 2), (3, 0)]
    rule = am.order_rule(taps_word(pairs))
    assert [r[1] for r in rule] == [False] * 5 + [True, False, False]
    assert [r[0][0] for r in rule] == [0, 0, 0, 0, 1, 1, 1, 1]
    assert am.tap_pairs(taps_word(pairs)) == pairs


def test_order_rule_all_on_one_pair():
    rule = am.order_rule(0)
    assert rule[0] == ([0, 1, 2], False)
    assert all(r == ([1, 2, 3], True) for r in rule[1:])


# Table generator

def test_sqrt_rom():
    assert am.R64[64] == 32768 and am.R64[16] == 16384
    assert am.R128[64] == 23170 and am.R128[32] == 16384
    for i in range(65):
        assert am.R64[i] == round(math.sqrt(i / 64) * 32768)
        assert am.R128[i] == round(math.sqrt(i / 128) * 32768)


@pytest.mark.parametrize("shift", range(8))
def test_identity_table(shift):
    coef = np.zeros(24, complex)
    coef[0] = 16384
    G, clamp, gain, slope = am.tablegen(coef, 0x76543210, shift, 30000)
    assert np.all(G[0] == 16384) and np.all(G[1:] == 0)
    assert np.all(gain[0] == 16384) and np.all(gain[1:] == 0)
    assert np.all(slope == 0) and not clamp.any()
    assert gain.shape == (8, 64) and G.shape == (8, 65)


@pytest.mark.parametrize("shift", range(8))
def test_table_points_follow_shift(shift):
    rng = np.random.default_rng(shift)
    coef = cround(rng.uniform(-16384, 16384, 24) + 1j * rng.uniform(-16384, 16384, 24))
    G, clamp, gain, slope = am.tablegen(coef, 0x76543210, shift, 1 << 20)
    assert not clamp.any()

    # float polynomial at amplitude sqrt(i 2^(-6-s)) of full scale
    amp = np.sqrt(np.arange(65) * 2.0 ** (-6 - shift))
    for t in range(8):
        orders = [0, 1, 2] if t < 4 else [1, 2, 3]
        want = sum(coef[3 * t + j] * amp ** p for j, p in enumerate(orders))
        assert np.max(np.abs(G[t] - want)) < 3, (t, shift)
    assert np.array_equal(gain, G[:, :64])
    assert np.array_equal(slope, G[:, 1:] - G[:, :64])


@pytest.mark.parametrize("shift, entry", [(0, 1), (3, 37), (6, 64), (7, 50)])
def test_table_entry_exact(shift, entry):
    rng = np.random.default_rng(entry)
    coef = cround(rng.uniform(-90000, 90000, 24) + 1j * rng.uniform(-90000, 90000, 24))
    G = am.tablegen(coef, 0x76543210, shift, 1 << 20)[0]

    den = 64 if shift % 2 == 0 else 128
    a = round(math.sqrt(entry / den) * 32768) >> (shift // 2)
    a2 = (a * a + 16384) >> 15
    a3 = (a2 * a + 16384) >> 15
    for t in range(8):
        w = [32768, a, a2] if t < 4 else [a, a2, a3]
        for part in (np.real, np.imag):
            S = sum(int(part(coef[3 * t + j])) * w[j] for j in range(3))
            assert part(G[t, entry]) == (S + 16384) >> 15


def test_clamp_and_masked_table():
    # tables 0 and 1 grow with power, table 7 repeats table 0 and is masked
    pairs = [(0, 0), (0, 1), (1, 0), (2, 0), (3, 0), (1, 1), (2, 1), (0, 0)]
    coef = np.zeros(24, complex)
    coef[0], coef[2] = 16384, 40000 - 30000j
    coef[3], coef[4] = 9000 + 4000j, 20000
    coef[21:24] = 5000 + 5000j
    limit = 20000
    G, clamp, gain, slope = am.tablegen(coef, taps_word(pairs), 0, limit)

    assert np.array_equal(clamp, np.abs(G) > limit)
    assert clamp[0].any() and not clamp[0, 0] and clamp[1].any()
    full = np.concatenate([gain, gain[:, -1:] + slope[:, -1:]], axis=1)
    assert np.all(np.abs(full) <= limit + 1)
    assert np.all(np.abs(np.angle(full[clamp] / G[clamp])) < 2e-4)
    assert np.array_equal(full[~clamp], G[~clamp])
    assert np.array_equal(slope, full[:, 1:] - full[:, :64])
    assert np.all(G[7] == 0) and np.all(gain[7] == 0) and np.all(slope[7] == 0)


# Alignment

def test_xcorr_matches_definition():
    rng = np.random.default_rng(5)
    ez = rng.integers(0, 65536, 2048)
    ey = rng.integers(0, 65536, 2400)
    R = am.xcorr(ez, ey)
    assert len(R) == 259
    for d in (-1, 0, 1, 128, 256, 257):
        want = sum(int(ez[n]) * int(ey[n + d]) for n in range(2048) if n + d >= 0)
        assert R[d + 1] == want


def test_envelope_rounding_and_saturation():
    ez, ey = am.envelopes([16384, -32768 - 32768j, 128, 127], [8191 - 8192j, 46j, 45, 0])
    assert list(ez) == [8192, 65535, 1, 0]
    assert list(ey) == [32764, 1, 0, 0]


def test_peak_fraction_hand_cases():
    R = np.full(259, 1000)
    R[101:104] = (8000, 10000, 9000)
    assert am.peak_and_fraction(R, 20) == (101, 10922, 101, 10922, False)

    R[101:104] = (9000, 10000, 8000)
    assert am.peak_and_fraction(R, 20) == (101, -10922, 100, 65536 - 10922, False)

    # equal neighbour gives exactly half a sample, a tie picks the smaller lag
    R[101:104] = (8000, 10000, 10000)
    assert am.peak_and_fraction(R, 20) == (101, 32768, 101, 32768, False)

    # a peak at lag 0 leaning towards lag -1 gives D_int = -1
    R = np.full(259, 1000)
    R[0:3] = (1500, 2000, 1000)
    assert am.peak_and_fraction(R, 16) == (0, -10922, -1, 65536 - 10922, True)


def test_peak_fails_at_edges_and_low_ratio():
    R = np.full(259, 1000)
    R[0] = 5000
    assert am.peak_and_fraction(R, 16)[4]
    R = np.full(259, 1000)
    R[258] = 5000
    assert am.peak_and_fraction(R, 16)[4]

    # 16 * 259 * 1000 equals 37 * 112000, so this peak just passes
    R = np.full(259, 430)
    R[:61] += 1
    R[50] = 1000
    assert R.sum() == 112000
    assert not am.peak_and_fraction(R, 37)[4]
    R[:2] += 1
    assert am.peak_and_fraction(R, 37)[4]


@pytest.mark.parametrize("delay", [0.25, 17, 100.3, 254.7, 255, 255.5])
def test_alignment_finds_delay(delay):
    z, y = capture(delay)
    R = am.xcorr(*am.envelopes(z, y))
    d, q, d_int, mu, fail = am.peak_and_fraction(R, 20)
    assert not fail
    assert abs(d_int + mu / 65536 - delay) < 0.05
    if delay == 255.5:
        assert d_int == 255


@pytest.mark.parametrize("delay", [256.7, 300])
def test_alignment_fails_beyond_range(delay):
    z, y = capture(delay)
    assert am.peak_and_fraction(am.xcorr(*am.envelopes(z, y)), 20)[4]


@pytest.mark.parametrize("mu", [0, 1, 16384, 32768, 45000, 65535])
def test_farrow_interpolates_cubics(mu):
    h_float, h = am.farrow_coefs(mu)
    assert abs(h.sum() - 65536) <= 2
    assert np.all(np.abs(h - h_float * 65536) <= 0.5)
    if mu == 0:
        assert list(h) == [0, 65536, 0, 0]

    # Lagrange over four points is exact for cubics, and y' has two fractional bits
    def poly(t):
        return 0.002 * (t - 40) ** 3 - 0.5 * (t - 30) ** 2 + 3 * t - 700

    n = np.arange(80)
    y = cround(poly(n) + 1j * poly(80 - n))
    y1 = am.farrow(y, 7, h)
    t = n[1:60] + 7 + mu / 65536
    want = 4 * (poly(t) + 1j * poly(80 - t))
    assert np.max(np.abs(y1[1:60].real - want.real)) <= 3
    assert np.max(np.abs(y1[1:60].imag - want.imag)) <= 3
    if mu == 0:
        assert np.array_equal(y1[:73], 4 * y[7:])


def test_farrow_exact_sum_and_edges():
    rng = np.random.default_rng(12)
    y = rng.integers(-8192, 8192, 40) + 1j * rng.integers(-8192, 8192, 40)
    h = [-5001, 40003, 31117, -623]
    d_int = 3
    y1 = am.farrow(y, d_int, h)
    assert len(y1) == 40
    for n in (0, 1, 20, 35, 36, 37, 38, 39):
        for part in (np.real, np.imag):
            acc = 0
            for k in range(-1, 3):
                m = n + d_int + k
                acc += h[k + 1] * (int(part(y[m])) if 0 <= m < 40 else 0)
            assert part(y1[n]) == (acc + 8192) >> 14, (n, part)

    # exact halves round up, also for negative sums
    assert am.farrow([1, -1], 0, [0, 8192, 0, 0])[:2].tolist() == [1, 0]
    assert am.farrow([3, -3], 0, [0, 8192, 0, 0])[:2].tolist() == [2, -1]

    # the 18-bit result saturates
    big = [(1 << 17) - 1] * 4
    assert am.farrow([8191 - 8192j] * 4, 0, big)[1] == 131071 - 131072j


def test_reciprocal_range_and_accuracy():
    for G in (0.84 * np.exp(0.4j), 4.0, -0.25j, 1.99 - 1.99j, 0.3 + 1e-5j, 3.0 + 2.9999j):
        W, S = am.reciprocal(G)
        big = max(abs(W.real), abs(W.imag))
        assert 1 << 15 <= big < 1 << 16, (G, W, S)
        assert abs(W * 2.0 ** -S - 1 / G) <= 2 ** -16 * abs(1 / G)


def test_gain_check_and_shift_range():
    assert am.gain_fails(0) and am.gain_fails(0.1249) and am.gain_fails(2 ** -16 * (1 + 1j))
    assert not am.gain_fails(0.125) and not am.gain_fails(-0.125j)
    with pytest.raises(ValueError):
        am.reciprocal(0)
    with pytest.raises(ValueError):
        am.reciprocal(-1.26e-5 + 1.12e-5j)

    # S from 12 at the bound to 17 at the largest held gain
    largest = ((1 << 17) - 1) / (1 << 16)
    cases = {12: (0.125, -0.125j), 17: (largest * (1 + 1j), -largest - largest * 1j)}
    for shift, gains in cases.items():
        for G in gains:
            assert am.reciprocal(G)[1] == shift, G


def test_reader_exact_formula():
    y1 = np.array([1000 + 0j, -1000 + 300j, 131071 - 131072j, 7 + 7j, 0])
    d = -3 + 5j
    W, S = 40000 - 20001j, 17
    got = am.reader(y1, d, W, S)
    for n in range(len(y1)):
        eI, eQ = int(y1[n].real) + 3, int(y1[n].imag) - 5
        re = (eI * 40000 + eQ * 20001 + (1 << 16)) >> 17
        im = (eQ * 40000 - eI * 20001 + (1 << 16)) >> 17
        re, im = (max(-(1 << 17), min((1 << 17) - 1, v)) for v in (re, im))
        assert got[n] == re + 1j * im, n
    assert am.reader([100000 - 100000j], 0, 65535, 15)[0] == 131071 - 131072j

    # rounding half up on both signs and no offset at S = 0
    assert am.reader([3, -3, -1], 0, 1, 1).tolist() == [2, -1, 0]
    assert am.reader([3 - 2j], 1j, 2 + 1j, 0)[0] == (3 - 3j) * (2 + 1j)
    with pytest.raises(ValueError):
        am.reader([3], 0.5, 1, 1)


def test_aligned_reader_recovers_z():
    delay = 131.4
    z, y = capture(delay)
    R = am.xcorr(*am.envelopes(z, y))
    _, _, d_int, mu, fail = am.peak_and_fraction(R, 20)
    assert not fail
    y1 = am.farrow(y, d_int, am.farrow_coefs(mu)[1])
    G, d = am.gain_dc(z, y1)
    assert abs(G - 0.84 * np.exp(0.4j)) < 4e-3
    assert abs(d - 4 * (30 - 20j)) < 8

    yt = am.reader_float(z, y1)
    err = yt[8:7688] - z[8:7688]
    assert np.sqrt(np.mean(np.abs(err) ** 2)) < 0.02 * 7000
    assert np.array_equal(yt, am.reader_float(z, y1, G, d))

    # integer d, W and S give the float reader within the rounding of d and W
    W, S = am.reciprocal(G)
    exact = am.reader(y1, cround(d), W, S)
    assert np.max(np.abs(exact - yt)) <= 2
    assert np.mean(exact != yt) < 0.5


# Correlation engine

def test_basis_against_scalar_rules():
    yt = random_ytilde(64, 11, rms=40000)
    yt[[9, 38, 60]] = [131071 - 131072j, -100000 + 90000j, 70000 + 70000j]
    pairs = [(0, 0), (1, 0), (2, 0), (3, 0), (0, 1), (1, 2), (2, 3), (3, 3)]
    u = am.basis(yt, taps_word(pairs))
    assert u.shape == (64, 24)

    def clamp(v):
        return max(-(1 << 17), min((1 << 17) - 1, v))

    def mags(k):
        re, im = int(yt[k].real), int(yt[k].imag)
        a = min(math.isqrt(re * re + im * im), (1 << 17) - 1)
        a2 = min((a * a + (1 << 14)) >> 15, (1 << 17) - 1)
        a3 = min((a2 * a + (1 << 14)) >> 15, (1 << 17) - 1)
        return [None, a, a2, a3]

    for n in (3, 10, 40, 63):
        for t, (m, l) in enumerate(pairs):
            orders = [0, 1, 2] if t < 4 else [1, 2, 3]
            for j, p in enumerate(orders):
                re, im = int(yt[n - m].real), int(yt[n - m].imag)
                if p:
                    w = mags(n - l)[p]
                    re = clamp((re * w + (1 << 14)) >> 15)
                    im = clamp((im * w + (1 << 14)) >> 15)
                assert u[n, 3 * t + j] == re + 1j * im, (n, t, p)


def test_accumulators_against_definition():
    taps = 0x76543210
    rng = np.random.default_rng(3)
    yt = random_ytilde(48, 3)
    z = cround(6000 * (rng.standard_normal(48) + 1j * rng.standard_normal(48)))
    coef = cround(rng.uniform(-20000, 20000, 24) + 1j * rng.uniform(-20000, 20000, 24))
    u = am.basis(yt, taps)
    window = slice(8, 40)
    A, b, Ee, Ez = am.accumulate(u, z, coef, window, taps=taps)

    ui = [[(int(v.real), int(v.imag)) for v in row] for row in u]
    c = [(int(v.real), int(v.imag)) for v in coef]
    e = []
    for n in range(48):
        sI = sum(ui[n][j][0] * c[j][0] - ui[n][j][1] * c[j][1] for j in range(24))
        sQ = sum(ui[n][j][0] * c[j][1] + ui[n][j][1] * c[j][0] for j in range(24))
        eI = (sI - int(z[n].real) * 16384 + 8192) >> 14
        eQ = (sQ - int(z[n].imag) * 16384 + 8192) >> 14
        e.append((max(-(1 << 17), min((1 << 17) - 1, eI)),
                  max(-(1 << 17), min((1 << 17) - 1, eQ))))

    def cdot(x, y):
        return (sum(p[0] * q[0] + p[1] * q[1] for p, q in zip(x, y)),
                sum(p[0] * q[1] - p[1] * q[0] for p, q in zip(x, y)))

    rows = range(8, 40)
    for i in range(24):
        for j in range(i, 24):
            assert A[i, j] == complex(*cdot([ui[n][i] for n in rows], [ui[n][j] for n in rows]))
        assert b[i] == complex(*cdot([ui[n][i] for n in rows], [e[n] for n in rows]))
    assert Ee == sum(e[n][0] ** 2 + e[n][1] ** 2 for n in rows)
    assert Ez == sum(int(z[n].real) ** 2 + int(z[n].imag) ** 2 for n in rows)
    assert any(abs(v[0]) > 1000 for v in e)


def gram(taps, seed, n=7696):
    yt = random_ytilde(n, seed)
    z = cround(0.9 * yt)
    coef = np.zeros(24, complex)
    coef[0] = 16384
    u = am.basis(yt, taps)
    return u, z, coef, am.accumulate(u, z, coef, taps=taps)


def normalised_eigs(A):
    s = 1 / np.sqrt(np.real(np.diag(A)))
    return np.linalg.eigvalsh(s[:, None] * A * s[None, :])


@pytest.mark.parametrize("taps", [0x76543210, 0xD951C840, 0x3210BA98])
def test_order_rule_gives_regular_gram(taps):
    u, _, _, (A, _, _, _) = gram(taps, 21)
    assert not am.masked_columns(taps).any()
    assert normalised_eigs(A).min() > 1e-4

    # every table at orders 0 to 2 repeats the order-0 column of its data tap
    naive = []
    yt = random_ytilde(7696, 21)
    mag = np.abs(yt)
    for m, l in am.tap_pairs(taps):
        ym, al = np.roll(yt, m), np.roll(mag, l)
        naive += [ym, ym * al / 32768, ym * al ** 2 / 32768 ** 2]
    U = np.array(naive).T[8:7688]
    assert normalised_eigs(U.conj().T @ U).min() < 1e-10


def test_gram_is_hermitian_and_order_free():
    taps = 0xD951C840
    u, z, coef, (A, b, Ee, Ez) = gram(taps, 4)
    assert np.array_equal(A, A.conj().T)
    assert np.all(np.diag(A).imag == 0) and np.all(np.diag(A).real > 0)
    assert Ee > 0 and Ez > 0

    perm = np.arange(len(z))
    perm[8:7688] = 8 + np.random.default_rng(9).permutation(7680)
    A2, b2, Ee2, Ez2 = am.accumulate(u[perm], z[perm], coef, taps=taps)
    assert np.array_equal(A, A2) and np.array_equal(b, b2)
    assert (Ee, Ez) == (Ee2, Ez2)


def test_masked_rows_are_unit_diagonal():
    # table 5 repeats table 1
    taps = 0x76143210
    u, z, coef, (A, b, Ee, Ez) = gram(taps, 8)
    cols = np.arange(15, 18)
    assert list(np.nonzero(am.masked_columns(taps))[0]) == list(cols)
    assert np.all(u[:, cols] == 0)
    for c in cols:
        assert A[c, c] == 7680 * 2 ** 30
        assert np.count_nonzero(A[c]) == 1 and np.count_nonzero(A[:, c]) == 1
        assert b[c] == 0
    assert np.count_nonzero(b) == 21
    assert normalised_eigs(A).min() > 1e-4

    # columns of a masked table take no part, whatever they hold
    u2 = u.copy()
    u2[:, cols] = u[:, 3:6]
    coef[15:18] = 16384
    A2, b2, Ee2, Ez2 = am.accumulate(u2, z, coef, taps=taps)
    assert np.array_equal(A, A2) and np.array_equal(b, b2) and (Ee, Ez) == (Ee2, Ez2)


def test_verify_sums_and_rollback():
    x = np.array([100 + 0j, -3 + 4j, 0])
    yt = np.array([101 + 1j, -3 + 4j, 2j])
    assert am.verify_error(yt, x) == (6, 10025)
    assert not am.rollback(100, 1000, 105, 1000, 3277)
    assert am.rollback(100, 1000, 106, 1000, 3277)
    assert am.rollback(100, 1000, 101, 1000, 0)
    assert not am.rollback(100, 1000, 100, 1000, 0)


def test_steadiness_rule():
    # x = 1000 everywhere, feedback 3 % high in segment 5 and exact elsewhere:
    # g_5 = 256 * 1000 * 30 and X_5 = 256 * 1000^2, so |g_5| / X_5 = 0.03
    x = np.full(4096, 1000 + 0j)
    yt = x.copy()
    yt[5 * 256:6 * 256] = 1030
    g, X = am.steadiness_sums(yt, x)
    assert len(g) == 16 and X == [256 * 10 ** 6] * 16
    assert g[5] == (256 * 30000, 0) and all(v == (0, 0) for k, v in enumerate(g) if k != 5)
    edge = 0.03 * 2 ** 16
    assert am.unsteady(g, X, math.floor(edge))
    assert not am.unsteady(g, X, math.ceil(edge))
    assert not am.unsteady(g, X, 0)
    # The imaginary part counts too: a quarter turn of 3 % in segment 0
    yt = x.copy()
    yt[:256] = 1000 + 30j
    g, X = am.steadiness_sums(yt, x)
    assert g[0] == (0, 256 * 30000)
    assert am.unsteady(g, X, 1966) and not am.unsteady(g, X, 1967)


# Solver references

@pytest.mark.parametrize("kappa", [1e2, 1e4, 1e6])
def test_cond_matrix_spectrum_and_solve(kappa):
    A = am.cond_matrix(kappa, 5)
    assert np.allclose(A, A.conj().T)
    lam = np.linalg.eigvalsh(A)
    assert lam.min() > 0
    assert abs(lam.max() / lam.min() / kappa - 1) < 1e-6
    assert not np.allclose(A, am.cond_matrix(kappa, 6))

    x = np.random.default_rng(2).standard_normal(24) + 0j
    got = am.solve_reference(A, A @ x, 0)
    assert np.linalg.norm(got - x) / np.linalg.norm(x) < kappa * 1e-13


def test_integer_cond_matrix():
    A = am.cond_matrix(1e4, 3, scale=2.0 ** 40)
    assert np.array_equal(A, A.conj().T)
    assert np.all(A.real == np.round(A.real)) and np.all(A.imag == np.round(A.imag))
    lam = np.linalg.eigvalsh(A)
    assert abs(lam.max() / lam.min() / 1e4 - 1) < 1e-3


def test_review_matrix_and_loading():
    A = am.review_matrix()
    assert np.linalg.cond(A) == pytest.approx(1e6, rel=1e-3)
    b = np.zeros(24, complex)
    b[0], b[1], b[5] = 1, -1, 3
    x = am.solve_reference(A, b, 0)
    assert np.allclose(x[:2], [1 / 2e-6 / 1, -1 / 2e-6], rtol=1e-6)
    assert x[5] == pytest.approx(3)

    # unit diagonal needs no scaling, so 4 steps load it by 4 * 2^-15
    lam = 4 * 2.0 ** -15
    xl = am.solve_reference(A, b, 4)
    assert xl[0] == pytest.approx(1 / (2e-6 + lam), rel=1e-9)
    assert xl[5] == pytest.approx(3 / (1 + lam), rel=1e-12)


def test_pending_coefficients():
    c = np.array([16384 + 0j, 131000, -5 + 7j])
    dc = np.array([0.5 + 0.25j, -1.0, 0])
    got = am.pending_coefs(c, dc, 16384)
    assert list(got) == [16384 - 4096 - 2048j, 131071, -5 + 7j]


# Eighteen-bit factor

@pytest.mark.parametrize("x", [1, 5, 4095, 1 << 20, 12345678, 3 << 30, (1 << 34) - 1])
def test_rsqrt_just_below(x):
    y, exponent = am.rsqrt(x)
    value = y * 2.0 ** -(am.RSQRT_FRAC + exponent) * math.sqrt(x)
    assert 1 - 2.0 ** -18 < value <= 1


def scaled_system(kappa, seed):
    """Integer Gram-like matrix with uneven column powers."""
    rng = np.random.default_rng(seed)
    d = 2.0 ** -rng.integers(0, 7, am.COLUMNS)
    M = am.cond_matrix(kappa, seed) * 2.0 ** 44
    return am._integer_hermitian(d[:, None] * M * d[None, :], 1)


def test_loaded_mantissas_round_the_scaled_matrix():
    A = scaled_system(1e4, 3)
    s = am.diagonal_scale(A)
    want = cround((s[:, None] * A * s[None, :]) * 2.0 ** 15)
    got = am.loaded_mantissas(A, 8)
    for (row, col), (re, im) in got.items():
        loading = 8 if row == col else 0
        assert complex(re, im) == want[row, col] + loading


@pytest.mark.parametrize("kappa", [1e2, 1e6])
def test_factor_reproduces_the_loaded_matrix(kappa):
    """U^H U within a few mantissa steps of the loaded matrix in every entry."""
    mantissas = am.loaded_mantissas(scaled_system(kappa, 4), 8)
    upper, pivots, failed = am.factor(mantissas)
    assert failed is None and min(pivots) > 0
    M = np.zeros((am.COLUMNS, am.COLUMNS), complex)
    U = np.zeros_like(M)
    for (row, col), (re, im) in mantissas.items():
        M[row, col], M[col, row] = complex(re, im), complex(re, -im)
    for (row, col), (re, im) in upper.items():
        U[row, col] = complex(re, im)
    assert np.max(np.abs(U.conj().T @ U * 2.0 ** -15 - M)) < 8


def test_factor_fails_on_an_indefinite_matrix_and_loading_mends_it():
    A = np.diag(np.full(am.COLUMNS, float(1 << 40))).astype(complex)
    A[0, 1] = A[1, 0] = (1 << 40) * (1 + 2.0 ** -12)
    assert am.factor_margin(A, 2)[1] == 1
    assert am.rounded_eigenvalue(A, 2) < 0
    assert am.factor_margin(A, 1 << 6)[1] is None
