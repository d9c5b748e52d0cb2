"""LLR scale against the float max-log models"""

import pytest

from pmd_model import llr_scale

SEED = 1

# SNR in dB at BER 1e-3 of the float models, rounded to 0.5 dB, as make accuracy finds it on seed 1
OPERATING_SNR = {
    ("hs", "qpsk", "uncorrelated", "lmmse"): 22.0,
    ("hs", "qpsk", "moderate", "lmmse"): 29.5,
    ("hs", "qpsk", "high", "lmmse"): 34.5,
    ("hs", "16qam", "uncorrelated", "lmmse"): 31.0,
    ("hs", "16qam", "moderate", "lmmse"): 38.0,
    ("hs", "16qam", "high", "lmmse"): 43.0,
    ("hs", "64qam", "uncorrelated", "lmmse"): 38.0,
    ("hs", "64qam", "moderate", "lmmse"): 45.0,
    ("hs", "64qam", "high", "lmmse"): 50.5,
    ("hs", "qpsk", "uncorrelated", "kbest"): 8.0,
    ("hs", "qpsk", "moderate", "kbest"): 11.0,
    ("hs", "qpsk", "high", "kbest"): 13.5,
    ("hs", "16qam", "uncorrelated", "kbest"): 16.5,
    ("hs", "16qam", "moderate", "kbest"): 20.0,
    ("hs", "16qam", "high", "kbest"): 22.5,
    ("hs", "64qam", "uncorrelated", "kbest"): 23.0,
    ("hs", "64qam", "moderate", "kbest"): 27.0,
    ("hs", "64qam", "high", "kbest"): 31.0,
    ("cpe", "qpsk", "uncorrelated", "lmmse"): 18.5,
    ("cpe", "qpsk", "moderate", "lmmse"): 26.5,
    ("cpe", "qpsk", "high", "lmmse"): 32.5,
    ("cpe", "16qam", "uncorrelated", "lmmse"): 29.5,
    ("cpe", "16qam", "moderate", "lmmse"): 37.5,
    ("cpe", "16qam", "high", "lmmse"): 43.5,
    ("cpe", "64qam", "uncorrelated", "lmmse"): 38.5,
    ("cpe", "64qam", "moderate", "lmmse"): 47.0,
    ("cpe", "64qam", "high", "lmmse"): 53.0,
    ("cpe", "qpsk", "uncorrelated", "kbest"): 3.0,
    ("cpe", "qpsk", "moderate", "kbest"): 6.5,
    ("cpe", "qpsk", "high", "kbest"): 9.0,
    ("cpe", "16qam", "uncorrelated", "kbest"): 11.0,
    ("cpe", "16qam", "moderate", "kbest"): 17.0,
    ("cpe", "16qam", "high", "kbest"): 21.5,
    ("cpe", "64qam", "uncorrelated", "kbest"): 17.5,
    ("cpe", "64qam", "moderate", "kbest"): 24.0,
    ("cpe", "64qam", "high", "kbest"): 29.5,
}

# Each build and detector meets every modulation and every channel once
SUBSET = (
    ("hs", "qpsk", "uncorrelated", "lmmse"),
    ("hs", "16qam", "moderate", "lmmse"),
    ("hs", "64qam", "high", "lmmse"),
    ("hs", "qpsk", "moderate", "kbest"),
    ("hs", "16qam", "high", "kbest"),
    ("hs", "64qam", "uncorrelated", "kbest"),
    ("cpe", "qpsk", "high", "lmmse"),
    ("cpe", "16qam", "uncorrelated", "lmmse"),
    ("cpe", "64qam", "moderate", "lmmse"),
    ("cpe", "qpsk", "high", "kbest"),
    ("cpe", "16qam", "moderate", "kbest"),
    ("cpe", "64qam", "uncorrelated", "kbest"),
)

SIGMA_E_ROUNDING = "sigma_e is a few units at this SNR, and its rounding sets the scale of every LLR of a group"

# Points of the full grid that miss the criterion, run whether or not they are in the subset
KNOWN_ISSUES = {
    ("hs", "64qam", "high", "lmmse", 6.0): SIGMA_E_ROUNDING,
    ("cpe", "64qam", "high", "lmmse", 6.0): SIGMA_E_ROUNDING,
}


def _points():
    selected = [(*configuration, offset) for configuration in SUBSET for offset, _ in llr_scale.POINTS]
    selected += [point for point in KNOWN_ISSUES if point not in selected]
    params = []
    for point in selected:
        build, modulation, channel, detector, offset = point
        snr = OPERATING_SNR[(build, modulation, channel, detector)] + offset
        marks = [pytest.mark.known_issue(reason=KNOWN_ISSUES[point])] if point in KNOWN_ISSUES else []
        params.append(pytest.param(*point, id=f"{build}-{modulation}-{channel}-{detector}-{snr:g}dB", marks=marks))
    return params


@pytest.mark.parametrize("build, modulation, channel, detector, offset", _points())
def test_llr_scale_matches_float(build, modulation, channel, detector, offset):
    """Fixed LLR magnitudes and signs against the float max-log LLRs times the gain."""
    snr = OPERATING_SNR[(build, modulation, channel, detector)] + offset
    gains = dict(llr_scale.POINTS)[offset]
    print(f"llr scale: {build} {modulation} {channel} {detector} at {snr:.1f} dB, seed {SEED}", flush=True)
    result = llr_scale.measure(build, modulation, channel, detector, snr, SEED, gains)
    print(f"llr scale: {llr_scale.summary(result)}", flush=True)
    reasons = llr_scale.failures(result)
    assert not reasons, "; ".join(reasons)
