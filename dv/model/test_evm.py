"""Checks of the NR subcarrier EVM on records with known answers."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbd_aclr as sa  # noqa: E402
import sbd_evm as se  # noqa: E402
import sbd_waveform as wf  # noqa: E402

N = 3 * 35072


def two_carriers(seed, n=N):
    """Float two-carrier record and its (centre, windows) list, without rounding."""
    t = np.arange(n)
    x = np.zeros(n, complex)
    carriers = []
    for k, centre in enumerate((-wf.CARRIER_OFFSET, wf.CARRIER_OFFSET)):
        samples, windows, grid = wf.nr_carrier_symbols(n, seed + k)
        x += samples * np.exp(2j * np.pi * centre / wf.FS * t)
        carriers.append((centre, windows, grid))
    return x, carriers


def test_windows_recover_the_grid():
    x, carriers = two_carriers(5)
    for centre, windows, grid in carriers:
        assert len(windows) >= 2
        lone = wf.nr_carrier_symbols(N, 5 if centre < 0 else 6)[0]
        lone = lone * np.exp(2j * np.pi * centre / wf.FS * np.arange(N))
        got = se.demodulate(lone, centre, windows)
        assert np.max(np.abs(got - grid)) < 1e-9
        assert se.grid_evm(grid, got) < 1e-9


def test_white_noise_counts_its_share_of_the_band():
    rng = np.random.default_rng(3)
    x, carriers = two_carriers(7)
    carrier_power = np.mean(np.abs(x) ** 2) / 2
    noise_power = carrier_power * 0.02 ** 2 * se.NFFT / se.SUBCARRIERS
    noise = rng.normal(0, np.sqrt(noise_power / 2), (N, 2)) @ np.array([1, 1j])
    y = (x + noise) * 0.8 * np.exp(0.4j)
    for evm in se.nr_evm(x, y, [(c, w) for c, w, _ in carriers]):
        assert abs(evm / 0.02 - 1) < 0.03


def test_linear_distortion_is_equalised():
    x, carriers = two_carriers(9)
    y = np.convolve(x, [1.0, 0.2j, -0.1])[:N]
    assert sa.evm(x, y) > 0.1
    for evm in se.nr_evm(x, y, [(c, w) for c, w, _ in carriers]):
        assert evm < 1e-3


def test_adjacent_channel_power_is_not_counted():
    x, carriers = two_carriers(11)
    tone = np.sqrt(np.mean(np.abs(x) ** 2) * 0.01) * np.exp(2j * np.pi * 150e6 / wf.FS * np.arange(N))
    y = x + tone
    assert abs(sa.evm(x, y) - 0.1) < 0.01
    for evm in se.nr_evm(x, y, [(c, w) for c, w, _ in carriers]):
        assert evm < 1e-3


def test_one_symbol_is_not_fitted_away():
    rng = np.random.default_rng(13)
    x, carriers = two_carriers(15)
    noise = rng.normal(0, 0.03 * np.sqrt(np.mean(np.abs(x) ** 2) / 2), (N, 2)) @ np.array([1, 1j])
    windows = [(c, w[:1]) for c, w, _ in carriers]
    full = se.nr_evm(x, x + noise, [(c, w) for c, w, _ in carriers])
    single = se.nr_evm(x, x + noise, windows)
    for one, many in zip(single, full):
        assert one > 0.9 * many
