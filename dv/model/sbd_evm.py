"""EVM of NR carriers on their demodulated subcarriers."""

import numpy as np

from sbd_aclr import to_complex

FS = 983.04e6
NFFT = 32768
SUBCARRIERS = 3276
SMOOTHING = 19


def demodulate(x, centre, windows, fs=FS):
    """(3276, symbols) subcarriers of the carrier at centre, one FFT per window start."""
    x = to_complex(x)
    if len(windows) == 0:
        raise ValueError("no whole symbol in the record")
    n = np.arange(NFFT)
    first = NFFT // 2 - SUBCARRIERS // 2
    grid = np.empty((SUBCARRIERS, len(windows)), complex)
    for s, start in enumerate(windows):
        segment = x[start:start + NFFT]
        if len(segment) < NFFT:
            raise ValueError(f"window at {start} runs past the record")
        segment = segment * np.exp(-2j * np.pi * centre / fs * (start + n))
        grid[:, s] = np.fft.fftshift(np.fft.fft(segment))[first:first + SUBCARRIERS]
    return grid


def equaliser(reference, measured, width=SMOOTHING):
    """Per-subcarrier gain of measured over reference.

    The least-squares ratio is taken over all symbols and over the width
    subcarriers around each one, fewer at the band edges, as the 3GPP EVM
    equaliser averages over the measurement interval and then over 19
    subcarriers in frequency.
    """
    kernel = np.ones(width)
    cross = np.convolve(np.sum(measured * np.conj(reference), axis=1), kernel, "same")
    power = np.convolve(np.sum(np.abs(reference) ** 2, axis=1), kernel, "same")
    return cross / power


def grid_evm(reference, measured, width=SMOOTHING):
    """RMS EVM of equalised measured subcarriers against the reference ones, as a ratio."""
    gain = equaliser(reference, measured, width)
    error = measured / gain[:, None] - reference
    return np.sqrt(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference) ** 2))


def nr_evm(reference, measured, carriers, fs=FS):
    """EVM of every carrier of measured against reference, as ratios.

    carriers lists (centre in Hz, FFT window starts) per carrier. Both
    records are demodulated at the same windows, so reference can be the
    block input and the result is the EVM that the block adds.
    """
    return [grid_evm(demodulate(reference, centre, windows, fs),
                     demodulate(measured, centre, windows, fs))
            for centre, windows in carriers]
