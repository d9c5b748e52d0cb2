"""Kronecker-correlated Rayleigh channels"""

import functools

import numpy as np

# Link parameters of "Performance and ASIC Designs of the K-best LSD and
# LMMSE Detectors for LTE Downlink", section 3.1
BS_SPACING = 4.0
BS_MEAN_ANGLE = 20.0
MS_SPACING = 0.5
MS_MEAN_ANGLE = 67.5
MS_SPREAD = 35.0

# Channel models by name: BS azimuth spread in degrees, None when uncorrelated
MODELS = {"uncorrelated": None, "moderate": 5.0, "high": 2.0}

QUADRATURE_POINTS = 1 << 18


@functools.lru_cache(maxsize=None)
def _ula_correlation(size, spacing, mean_angle, spread):
    # Use a Laplacian PAS, as in the 3GPP spatial channel model link-level
    # parameters that these angles come from, truncated to mean +- 180 degrees.
    # The trapezoid weights are positive, so the result stays PSD to rounding,
    # and the mean angle is a grid point to keep the cusp exact.
    sigma = np.radians(spread)
    theta = np.radians(mean_angle) + np.linspace(-np.pi, np.pi, QUADRATURE_POINTS + 1)
    weight = np.exp(-np.sqrt(2.0) * np.abs(theta - np.radians(mean_angle)) / sigma)
    weight[[0, -1]] *= 0.5
    weight /= weight.sum()
    phase = 2.0 * np.pi * spacing * np.sin(theta)
    lags = np.arange(size)
    response = np.exp(1j * np.outer(lags, phase)) @ weight
    index = lags[:, None] - lags[None, :]
    correlation = np.where(index >= 0, response[np.abs(index)], np.conj(response[np.abs(index)]))
    correlation[lags, lags] = 1.0
    return correlation


def ula_correlation(size, spacing, mean_angle, spread):
    """C[m, n] = E[a_m conj(a_n)] for a ULA, spacing in wavelengths, angles in degrees from broadside."""
    return _ula_correlation(int(size), float(spacing), float(mean_angle), float(spread)).copy()


def transmit_correlation(nt, model):
    spread = MODELS[model] if isinstance(model, str) else model
    if spread is None:
        return np.eye(nt, dtype=complex)
    return ula_correlation(nt, BS_SPACING, BS_MEAN_ANGLE, spread)


def receive_correlation(nr, model):
    spread = MODELS[model] if isinstance(model, str) else model
    if spread is None:
        return np.eye(nr, dtype=complex)
    return ula_correlation(nr, MS_SPACING, MS_MEAN_ANGLE, MS_SPREAD)


def hermitian_root(matrix):
    values, vectors = np.linalg.eigh(matrix)
    return (vectors * np.sqrt(np.clip(values, 0.0, None))) @ vectors.conj().T


def draw_channels(rng, count, nr, nt, model):
    """Draw count channels (nr, nt), one per group, with cov(vec H) = C_TX kron C_RX.

    The transmit side uses the first nt antennas of the BS array.
    """
    receive_root = hermitian_root(receive_correlation(nr, model))
    transmit_root = hermitian_root(transmit_correlation(nt, model))
    white = (rng.standard_normal((count, nr, nt)) + 1j * rng.standard_normal((count, nr, nt))) / np.sqrt(2.0)

    # Apply the transmit root transposed so that C_TX[m, n] = E[h_im conj(h_in)]
    return receive_root @ white @ transmit_root.T


def noise_variance(snr_db):
    # SNR is Es/N0 per receive antenna, unit-energy symbols, E|h_ij|^2 = 1, N0 = sigma^2
    return 10.0 ** (-np.asarray(snr_db, dtype=float) / 10.0)


def draw_noise(rng, shape, sigma2):
    """Circular complex Gaussian noise of variance sigma2 per sample."""
    scale = np.sqrt(sigma2 / 2.0)
    return scale * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
