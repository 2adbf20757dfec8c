"""Checks of the ACLR, CCDF/PAPR and EVM measurements on signals with known answers."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbd_aclr as sa  # noqa: E402
import sbd_waveform as wf  # noqa: E402

N = 1 << 18


def two_band_noise(rng, n=N, power=0.1):
    """Circular complex Gaussian noise, flat over both occupied carrier bands.

    Returns the samples and the spectrum mask on the FFT grid.
    """
    f = np.fft.fftfreq(n, 1 / sa.FS)
    mask = np.zeros(n, bool)
    for centre in sa.CARRIERS:
        mask |= np.abs(f - centre) <= sa.OCCUPIED_BW / 2
    spectrum = np.where(mask, rng.normal(size=n) + 1j * rng.normal(size=n), 0)
    x = np.fft.ifft(spectrum)
    return x * np.sqrt(power / np.mean(np.abs(x) ** 2)), mask


def tone(n, freq, power):
    return np.sqrt(power) * np.exp(2j * np.pi * freq / sa.FS * np.arange(n))


def test_tones_in_adjacent_channels():
    rng = np.random.default_rng(1)
    x, _ = two_band_noise(rng)
    carrier = 0.05
    x = x + tone(N, -163e6, carrier * 10 ** -3.0) + tone(N, 141e6, carrier * 10 ** -4.5)
    result = sa.aclr(x)
    assert abs(result["lower_dbc"] + 30.0) < 0.15
    assert abs(result["upper_dbc"] + 45.0) < 0.15


def test_clean_bands_leave_no_adjacent_power():
    rng = np.random.default_rng(2)
    x, _ = two_band_noise(rng)
    result = sa.aclr(x)
    assert result["lower_dbc"] < -80 and result["upper_dbc"] < -80
    assert abs(sum(result["carrier_power"]) - 0.1) < 0.005


def test_memoryless_cubic_matches_gaussian_theory():
    # For circular Gaussian x with autocorrelation R, y = x + a x|x|^2 has
    # R_y = |1 + 2 a R(0)|^2 R + 2 |a|^2 |R|^2 R, so the adjacent power is known.
    rng = np.random.default_rng(3)
    power = 0.1
    a = -0.6 + 0.25j
    x, mask = two_band_noise(rng, power=power)
    y = x + a * x * np.abs(x) ** 2

    s = mask / mask.sum() * power
    r = np.fft.ifft(s) * N
    s_y = np.real(np.fft.fft(abs(1 + 2 * a * power) ** 2 * r + 2 * abs(a) ** 2 * np.abs(r) ** 2 * r)) / N
    f = np.fft.fftfreq(N, 1 / sa.FS)
    expect = {}
    for name, centre in (("lower", min(sa.CARRIERS)), ("upper", max(sa.CARRIERS))):
        side = 1 if centre > 0 else -1
        carrier = s_y[np.abs(f - centre) <= sa.OCCUPIED_BW / 2].sum()
        adjacent = s_y[np.abs(f - centre - side * sa.CHANNEL_SPACING) <= sa.OCCUPIED_BW / 2].sum()
        expect[name] = 10 * np.log10(adjacent / carrier)

    result = sa.aclr(y)
    assert -45 < expect["upper"] < -20
    assert abs(result["lower_dbc"] - expect["lower"]) < 0.3
    assert abs(result["upper_dbc"] - expect["upper"]) < 0.3


def test_ofdm_with_tone():
    iq = wf.ofdm_2x100(3 * 65536, rms=0.2, seed=4)
    x = sa.to_complex(iq) / 32768
    clean = sa.aclr(x)
    assert clean["lower_dbc"] < -35 and clean["upper_dbc"] < -35
    power = clean["carrier_power"][1]
    result = sa.aclr(x + tone(len(x), 155e6, power * 10 ** -2.5))
    expect = 10 * np.log10(10 ** -2.5 + 10 ** (clean["upper_dbc"] / 10))
    assert abs(result["upper_dbc"] - expect) < 0.1
    assert abs(result["lower_dbc"] - clean["lower_dbc"]) < 0.1


def test_papr_and_ccdf():
    rng = np.random.default_rng(5)
    g = rng.normal(size=1 << 21) + 1j * rng.normal(size=1 << 21)
    # |x|^2 of complex Gaussian is exponential, so P(|x|^2 > t mean) = exp(-t)
    assert abs(sa.papr(g) - 10 * np.log10(np.log(1e4))) < 0.15
    levels = np.array([3.0, 6.0, 8.0])
    assert np.allclose(sa.ccdf(g, levels), np.exp(-10 ** (levels / 10)), rtol=0.05)
    assert abs(sa.papr(tone(10000, 10e6, 0.3))) < 1e-9


def test_evm():
    rng = np.random.default_rng(6)
    ref = rng.normal(size=50000) + 1j * rng.normal(size=50000)
    err = 0.03 * (rng.normal(size=50000) + 1j * rng.normal(size=50000))
    gain = 0.7 * np.exp(0.4j)
    assert abs(sa.evm(ref, gain * (ref + err)) - 0.03) < 0.001
    assert abs(sa.evm(ref, ref + err, fit_gain=False) - 0.03) < 0.001
    assert sa.evm(ref, gain * ref, fit_gain=False) > 0.3
    iq = np.stack([ref.real, ref.imag], axis=-1)
    assert sa.evm(iq, ref) < 1e-12
