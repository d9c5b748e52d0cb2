"""LLR slope against the float max-log models at unit gain"""

import numpy as np
import pytest

from pmd_model import channel, constellation, fixed, reference

INPUT_SCALE = 2048
GROUPS = 24
RES = 12
GAIN = 256
CLIP = 127
K = 8

# Operating points where most LLRs of the configuration stay inside the clip
CONFIGURATIONS = [
    ("lmmse", 0, 12.0),
    ("lmmse", 1, 28.0),
    ("lmmse", 2, 26.0),
    ("kbest", 0, 10.0),
    ("kbest", 1, 20.0),
    ("kbest", 2, 24.0),
]


def _draw(rng, bits, snr_db):
    nr = nt = 4
    sigma2 = float(channel.noise_variance(snr_db))
    matrices = channel.draw_channels(rng, GROUPS, nr, nt, "uncorrelated")
    words = rng.integers(0, 2, (GROUPS, RES, nt, bits))
    symbols = constellation.bits_to_symbols(words, bits, unit=True)
    received = np.einsum("grt,gnt->gnr", matrices, symbols) + channel.draw_noise(rng, (GROUPS, RES, nr), sigma2)
    return matrices, received, sigma2


def _quantize(values):
    return np.clip(np.rint(values * INPUT_SCALE), -32768, 32767).astype(np.int64)


@pytest.mark.parametrize(
    "detector, modulation, snr_db",
    CONFIGURATIONS,
    ids=[f"{detector}-{('qpsk', '16qam', '64qam')[modulation]}" for detector, modulation, _ in CONFIGURATIONS],
)
def test_llr_scale_matches_float(detector, modulation, snr_db):
    """Unsaturated LLRs of both detectors follow the float max-log LLRs with slope one (DR3)."""
    rng = np.random.default_rng(11)
    bits = fixed.BITS[modulation]
    matrices, received, sigma2 = _draw(rng, bits, snr_db)
    sigma_field = int(round(np.sqrt(sigma2) * INPUT_SCALE * 16))

    # Give both models the same quantized samples
    h = _quantize(matrices.real) + 1j * _quantize(matrices.imag)
    y = _quantize(received.real) + 1j * _quantize(received.imag)
    float_sigma2 = (sigma_field / 16 / INPUT_SCALE) ** 2
    if detector == "lmmse":
        expected = reference.lmmse_llr(h / INPUT_SCALE, y / INPUT_SCALE, float_sigma2, bits)
        det_mode = fixed.DET_LMMSE
    else:
        expected = reference.kbest_llr(h / INPUT_SCALE, y / INPUT_SCALE, float_sigma2, bits, K)
        det_mode = fixed.DET_KBEST

    fixed_llr = np.empty_like(expected)
    for group in range(GROUPS):
        out = fixed.detect_group(
            h[group].real.astype(np.int64), h[group].imag.astype(np.int64),
            y[group].real.astype(np.int64), y[group].imag.astype(np.int64),
            sigma_field, modulation, k=K, det_mode=det_mode, gain=GAIN, clip=CLIP,
        )  # fmt: skip
        fixed_llr[group] = out["llr"].reshape(RES, 4, bits)

    # Compare where neither side is clipped and the value is well above one LSB
    usable = (np.abs(fixed_llr) < CLIP) & (np.abs(expected) < CLIP - 1) & (np.abs(expected) > 4)
    assert usable.sum() > 500, f"only {usable.sum()} usable LLRs"
    x, f = expected[usable], fixed_llr[usable]
    slope = float(np.dot(f, x) / np.dot(x, x))
    agree = float(np.mean(np.sign(f) == np.sign(x)))
    print(f"{detector}, {bits} bits, {snr_db:.0f} dB: {usable.sum()} LLRs, slope {slope:.4f}, sign agreement {agree:.4f}")
    assert abs(slope - 1.0) < 0.05, f"{detector} LLR scale {slope:.4f} against the float model"
    assert agree > 0.99, f"{detector} LLR signs agree on only {agree:.4f}"
