"""ACLR, CCDF/PAPR and EVM of 983.04 Msps complex records."""

import numpy as np
from scipy import signal

FS = 983.04e6
CARRIERS = (-50e6, 50e6)
OCCUPIED_BW = 98.28e6
CHANNEL_SPACING = 100e6
NPERSEG = 4096


def to_complex(x):
    """Complex samples from a complex array or from (..., 2) I/Q pairs."""
    x = np.asarray(x)
    if np.iscomplexobj(x):
        return x.reshape(-1)
    x = x.reshape(-1, 2).astype(float)
    return x[:, 0] + 1j * x[:, 1]


def psd(x, fs=FS, nperseg=NPERSEG):
    """Two-sided Welch PSD, frequencies ascending, in power per Hz."""
    x = to_complex(x)
    f, p = signal.welch(x, fs=fs, window="blackmanharris", nperseg=nperseg,
                        noverlap=nperseg // 2, detrend=False,
                        return_onesided=False, scaling="density")
    return np.fft.fftshift(f), np.fft.fftshift(p)


def band_power(f, p, centre, width):
    """Power in [centre - width/2, centre + width/2], from the bins whose centres fall inside."""
    df = f[1] - f[0]
    inside = np.abs(f - centre) <= width / 2
    return p[inside].sum() * df


def aclr(x, fs=FS, carriers=CARRIERS, bw=OCCUPIED_BW, spacing=CHANNEL_SPACING,
         nperseg=NPERSEG):
    """Lower and upper ACLR in dBc, each relative to the carrier next to it.

    The adjacent channels sit one channel spacing beyond the outer carriers
    and are integrated over the same occupied bandwidth as the carriers.
    """
    f, p = psd(x, fs, nperseg)
    low_carrier = band_power(f, p, min(carriers), bw)
    high_carrier = band_power(f, p, max(carriers), bw)
    low_adjacent = band_power(f, p, min(carriers) - spacing, bw)
    high_adjacent = band_power(f, p, max(carriers) + spacing, bw)
    return {
        "lower_dbc": 10 * np.log10(low_adjacent / low_carrier),
        "upper_dbc": 10 * np.log10(high_adjacent / high_carrier),
        "carrier_power": (low_carrier, high_carrier),
        "adjacent_power": (low_adjacent, high_adjacent),
    }


def ccdf(x, levels_db):
    """Probability that |x|^2 exceeds the mean power by each level in dB."""
    p = np.abs(to_complex(x)) ** 2
    ratio = p / p.mean()
    return np.array([(ratio > 10 ** (level / 10)).mean() for level in np.atleast_1d(levels_db)])


def papr(x, probability=1e-4):
    """PAPR in dB at the given CCDF probability, 0.01 % by default."""
    p = np.abs(to_complex(x)) ** 2
    return 10 * np.log10(np.quantile(p, 1 - probability) / p.mean())


def evm(reference, measured, fit_gain=True):
    """RMS EVM of measured against reference, as a ratio.

    With fit_gain the measured record is first scaled by the least-squares
    complex gain onto the reference, so a gain or phase offset is not
    counted as error.
    """
    ref = to_complex(reference)
    meas = to_complex(measured)
    if len(ref) != len(meas):
        raise ValueError("records differ in length")
    if fit_gain:
        meas = meas * (np.vdot(meas, ref) / np.vdot(meas, meas))
    return np.sqrt(np.sum(np.abs(meas - ref) ** 2) / np.sum(np.abs(ref) ** 2))


def db(ratio):
    return 20 * np.log10(ratio)
