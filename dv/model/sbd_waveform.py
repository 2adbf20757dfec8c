"""Stimulus for Seablite-DPD: NR-like OFDM, CFR pulse, tables and APB sequences."""

import numpy as np
from scipy import signal
from py3gpp.configs.nrCarrierConfig import nrCarrierConfig
from py3gpp.nrOFDMModulate import nrOFDMModulate
from py3gpp.nrSymbolModulate import nrSymbolModulate

import sbd_model as sm

FS = 983_040_000
SCS_KHZ = 30
NRB = 273
BITS_PER_SYMBOL = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8}
CARRIER_OFFSET = 50e6
CHANNEL_CUTOFF = 49.6e6
FILTER_CLIP = 0.95


# Waveforms

def nr_carrier(n, seed, modulation="256qam"):
    """One 100 MHz NR carrier at baseband, complex, at least n samples."""
    return nr_carrier_symbols(n, seed, modulation)[0]


def nr_carrier_symbols(n, seed, modulation="256qam"):
    """nr_carrier with the symbols that lie whole inside the record.

    Returns the samples, the first sample of the FFT window of every whole
    symbol (the end of its cyclic prefix) and the (3276, symbols) grid that
    those symbols carry.
    """
    rng = np.random.default_rng(seed)
    carrier = nrCarrierConfig(NSizeGrid=NRB, SubcarrierSpacing=SCS_KHZ)
    symbol_len = FS // (SCS_KHZ * 1000) + 2304
    nsym = n // symbol_len + 2
    nsc = 12 * NRB
    bits = rng.integers(0, 2, nsc * nsym * BITS_PER_SYMBOL[modulation])
    grid = nrSymbolModulate(bits, modulation).reshape(nsc, nsym)
    wave, info = nrOFDMModulate(carrier, grid, SampleRate=FS)
    start = int(rng.integers(0, len(wave) - n))

    lengths = np.asarray(info["SymbolLengths"], np.int64)
    first = np.concatenate([[0], np.cumsum(lengths)[:-1]]) - start
    whole = (first >= 0) & (first + lengths <= n)
    windows = first[whole] + np.asarray(info["CyclicPrefixLengths"], np.int64)[whole]
    return wave[start:start + n], windows, grid[:, whole]


def channel_filter(taps=2049):
    """Band-pass FIR over both carriers, a Kaiser low-pass shifted to -50 and +50 MHz."""
    lowpass = signal.firwin(taps, CHANNEL_CUTOFF, window=("kaiser", 8.0), fs=FS)
    k = np.arange(taps) - taps // 2
    return lowpass * 2 * np.cos(2 * np.pi * CARRIER_OFFSET / FS * k)


def circular_filter(x, h):
    """Zero-phase circular convolution of x with the odd-length FIR h."""
    kernel = np.zeros(len(x), complex)
    kernel[:len(h)] = h
    kernel = np.roll(kernel, -(len(h) // 2))
    return np.fft.ifft(np.fft.fft(x) * np.fft.fft(kernel))


def ofdm_2x100(n, rms=0.18, seed=1, modulation="256qam", filtered=False):
    """Two 100 MHz carriers at -50 and +50 MHz, as (n, 2) int I/Q in Q1.15.

    rms is the RMS amplitude relative to full scale. Samples beyond full
    scale are clipped. With filtered, the record passes the channel filter,
    then one clip-and-filter pass limits the magnitude before the final
    rounding, so that the box clip at full scale hardly ever acts.
    """
    return ofdm_2x100_symbols(n, rms, seed, modulation, filtered)[0]


def ofdm_2x100_symbols(n, rms=0.18, seed=1, modulation="256qam", filtered=False):
    """ofdm_2x100 with, per carrier, its centre, FFT window starts and grid.

    The carriers are listed as (centre in Hz, windows, grid) from
    nr_carrier_symbols, lower carrier first.
    """
    t = np.arange(n)
    wave = np.zeros(n, complex)
    carriers = []
    for k, f in enumerate((-CARRIER_OFFSET, CARRIER_OFFSET)):
        samples, windows, grid = nr_carrier_symbols(n, seed * 2 + k, modulation)
        wave += samples * np.exp(2j * np.pi * f / FS * t)
        carriers.append((f, windows, grid))

    # Circular filtering also removes the jump between the end and the start,
    # so a filtered record can be played in a loop
    if filtered:
        h = channel_filter()
        wave = circular_filter(wave, h)
        wave *= rms * 32768 / np.sqrt(np.mean(np.abs(wave) ** 2))
        limit = FILTER_CLIP * 32767
        mag = np.abs(wave)
        wave = np.where(mag > limit, wave * limit / np.maximum(mag, 1.0), wave)
        wave = circular_filter(wave, h)

    wave *= rms * 32768 / np.sqrt(np.mean(np.abs(wave) ** 2))
    iq = np.stack([wave.real, wave.imag], axis=-1)
    return np.clip(np.round(iq), -32768, 32767).astype(np.int64), carriers


def to_beats(iq):
    """(3m, 2) samples to (m, 3, 2) beats, lane 0 earliest."""
    iq = np.asarray(iq, np.int64)
    return iq[:len(iq) // 3 * 3].reshape(-1, 3, 2)


def papr_db(iq):
    p = sm.power(iq).astype(float)
    return 10 * np.log10(p.max() / p.mean())


def cfr_pulse(bandwidth=100e6, taps=128, peak=32767):
    """Windowed-sinc low-pass CFR pulse with tap 64 on the peak, (128, 2) int."""
    n = np.arange(taps) - sm.PEAK_TAP
    h = np.sinc(2 * bandwidth / FS * n) * np.cos(np.pi * n / (2 * sm.PEAK_TAP + 2)) ** 2
    h = np.round(h / h[sm.PEAK_TAP] * peak).astype(np.int64)
    return np.stack([h, np.zeros_like(h)], axis=-1)


def carrier_pulse(passband=93e6, stopband=107e6, stop_weight=1.0, peak=32767):
    """Least-squares low-pass CFR pulse over both carriers, (128, 2) int.

    The pulse is flat to passband and low from stopband, with the stopband
    error weighted by stop_weight. It is 127 taps long and symmetric about
    tap 64, so tap 0 is zero.
    """
    h = signal.firls(sm.TAPS - 1, [0, passband, stopband, FS / 2], [1, 1, 0, 0],
                     weight=[1, stop_weight], fs=FS)
    h = np.concatenate([[0.0], h])
    h = np.round(h / h[sm.PEAK_TAP] * peak).astype(np.int64)
    return np.stack([h, np.zeros_like(h)], axis=-1)


def random_iq(rng, shape, amplitude=32767):
    """Uniform random I/Q up to amplitude, shape (..., 2)."""
    return rng.integers(-amplitude, amplitude + 1, tuple(shape) + (2,))


def random_valid(rng, n, chains=4, mean_on=400, mean_off=60):
    """TDD-like tvalid: alternating on and off bursts per chain."""
    out = np.zeros((n, chains), bool)
    for k in range(chains):
        pos, on = 0, bool(rng.integers(0, 2))
        while pos < n:
            length = int(rng.geometric(1 / (mean_on if on else mean_off)))
            out[pos:pos + length, k] = on
            pos += length
            on = not on
    return out


# Actuator tables, (8, 64, 2) gains and slopes in Q2.14

def table_from_points(points):
    """Gains G_0..G_63 and slopes D_i = G_(i+1) - G_i from 65 points per table."""
    points = np.asarray(points, np.int64)
    return points[:, :64].copy(), points[:, 1:] - points[:, :64]


def identity_tables():
    points = np.zeros((8, 65, 2), np.int64)
    points[0, :, 0] = 16384
    return table_from_points(points)


def smooth_tables(rng, strength=0.08):
    """Random low-order polynomial gains, table 0 near 1.0 and the rest small."""
    r = np.linspace(0, 1, 65)
    points = np.zeros((8, 65, 2))
    for t in range(8):
        coef = rng.normal(0, strength, (3, 2)) / (1 if t == 0 else 4)
        for order in range(3):
            points[t] += coef[order] * r[:, None] ** (order + 1)
    points[0, :, 0] += 1.0
    points = np.clip(np.round(points * 16384), -32768, 32767)
    return table_from_points(points)


# APB sequences, one command every `step` cycles from `cycle`

def pack_iq(i, q):
    return (int(i) & 0xFFFF) | ((int(q) & 0xFFFF) << 16)


def pulse_cmds(chain, h, cycle, step=2):
    cmds = [("W", cycle, sm.REG_PULSE_ADDR, chain << 12)]
    for k in range(sm.TAPS):
        cmds.append(("W", cycle + step * (k + 1), sm.REG_PULSE_DATA, pack_iq(*h[k])))
    return cmds


def table_cmds(chain, gains, slopes, cycle, step=2, tables=range(8)):
    cmds = []
    for t in tables:
        cmds.append(("W", cycle, sm.REG_TBL_ADDR, (chain << 12) | (t << 6)))
        cycle += step
        for e in range(64):
            cmds.append(("W", cycle, sm.REG_TBL_GAIN, pack_iq(*gains[t, e])))
            cmds.append(("W", cycle + step, sm.REG_TBL_SLOPE, pack_iq(*slopes[t, e])))
            cycle += 2 * step
    return cmds


def commit_cmds(chain, beat, lane, cycle, step=2):
    return [("W", cycle, sm.chain_addr(chain, sm.REG_COMMIT_BEAT), beat & sm.MAX32),
            ("W", cycle + step, sm.chain_addr(chain, sm.REG_COMMIT), lane)]


def end_cycle(cmds, step=2):
    """First cycle free for a command after cmds."""
    return cmds[-1][1] + step if cmds else 2
