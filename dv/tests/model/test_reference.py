"""Float reference self-checks"""

import sys
from pathlib import Path

import numpy as np
import pytest
from scipy import integrate

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from pmd_model import ber, channel, constellation, reference  # noqa: E402

BITS = (2, 4, 6)


def received_group(rng, nr, nt, bits, snr_db, res=12, model="uncorrelated", groups=1):
    sigma2 = float(channel.noise_variance(snr_db))
    matrix, data, received = ber.draw_batch(rng, groups, res, nr, nt, bits, model, sigma2)
    return matrix, data, received, sigma2


# Constellations and labels


@pytest.mark.parametrize("bits", BITS)
def test_default_tables_match_38211(bits):
    assert constellation.check_tables(bits)


def test_check_tables_rejects_wrong_labels():
    assert not constellation.check_tables(4, axis_label=[3, 1, 2, 0])
    assert not constellation.check_tables(4, bit_map=[0, 1, 4, 5])
    assert not constellation.check_tables(6, axis_label=[7, 3, 1, 5, 4, 0, 6, 2])
    assert not constellation.check_tables(2, axis_label=[0, 0])


def test_38211_formulas_at_listed_points():
    # Write a few points of 38.211 section 5.1 out by hand
    root2, root10, root42 = np.sqrt(2.0), np.sqrt(10.0), np.sqrt(42.0)
    cases = [
        (2, [0, 0], (1 + 1j) / root2),
        (2, [1, 0], (-1 + 1j) / root2),
        (2, [0, 1], (1 - 1j) / root2),
        (4, [0, 0, 0, 0], (1 + 1j) / root10),
        (4, [1, 1, 1, 1], (-3 - 3j) / root10),
        (4, [0, 1, 0, 1], (1 - 3j) / root10),
        (4, [1, 0, 0, 1], (-1 + 3j) / root10),
        (6, [0, 0, 0, 0, 0, 0], (3 + 3j) / root42),
        (6, [1, 0, 1, 0, 1, 0], (-7 + 3j) / root42),
        (6, [0, 1, 0, 1, 1, 0], (1 - 5j) / root42),
        (6, [0, 1, 0, 0, 1, 1], (1 - 1j) / root42),
        (6, [0, 0, 1, 1, 0, 1], (5 + 7j) / root42),
    ]
    for bits, pattern, expected in cases:
        assert constellation.standard_symbols(np.array(pattern), bits) == pytest.approx(expected, abs=1e-12)
        lattice = constellation.bits_to_symbols(np.array(pattern), bits)
        assert lattice * constellation.unit_scale(bits) == pytest.approx(expected, abs=1e-12)


@pytest.mark.parametrize("bits", BITS)
def test_mapping_round_trip_and_energy(bits):
    patterns = constellation.all_bit_patterns(bits)
    lattice = constellation.bits_to_symbols(patterns, bits)
    assert np.mean(np.abs(lattice) ** 2) == pytest.approx(constellation.symbol_energy(bits))
    assert np.mean(np.abs(constellation.bits_to_symbols(patterns, bits, unit=True)) ** 2) == pytest.approx(1.0)
    assert np.array_equal(constellation.symbols_to_bits(lattice, bits), patterns)

    # Slice points moved by less than one level
    rng = np.random.default_rng(3)
    offset = rng.uniform(-0.99, 0.99, lattice.shape) + 1j * rng.uniform(-0.99, 0.99, lattice.shape)
    assert np.array_equal(constellation.symbols_to_bits(lattice + offset, bits), patterns)


@pytest.mark.parametrize("bits", BITS)
def test_axis_labels_are_gray(bits):
    labels = constellation.AXIS_LABEL[bits]
    steps = [bin(int(a) ^ int(b)).count("1") for a, b in zip(labels[:-1], labels[1:])]
    assert steps == [1] * (len(labels) - 1)


def test_table_words():
    assert constellation.table_words(2) == (0x01, 0x40)
    assert constellation.table_words(4) == (0x2013, 0x5140)
    assert constellation.table_words(6) == (0x62045137, 0x625140)


# Channels


@pytest.mark.parametrize("model", ["moderate", "high"])
@pytest.mark.parametrize("size", [4, 8])
def test_correlation_matrices(model, size):
    for matrix in (channel.transmit_correlation(size, model), channel.receive_correlation(size, model)):
        assert np.allclose(matrix, matrix.conj().T, atol=0.0)
        assert np.allclose(np.diag(matrix), 1.0, atol=1e-12)
        assert np.linalg.eigvalsh(matrix).min() > -1e-12
        assert np.abs(matrix - np.eye(size)).max() > 0.05


def test_uncorrelated_is_identity():
    assert np.array_equal(channel.transmit_correlation(4, "uncorrelated"), np.eye(4))
    assert np.array_equal(channel.receive_correlation(8, "uncorrelated"), np.eye(8))


def test_correlation_against_adaptive_quadrature():
    # Integrate the Laplacian PAS a second way for the link parameters
    size = 8
    cases = (
        (channel.transmit_correlation(size, "high"), 2.0, 20.0, 4.0),
        (channel.transmit_correlation(size, "moderate"), 5.0, 20.0, 4.0),
        (channel.receive_correlation(size, "high"), 35.0, 67.5, 0.5),
        (channel.receive_correlation(size, "moderate"), 35.0, 67.5, 0.5),
    )
    for matrix, spread, mean, spacing in cases:
        sigma, centre = np.radians(spread), np.radians(mean)

        def density(theta):
            return np.exp(-np.sqrt(2.0) * abs(theta - centre) / sigma)

        bounds = (centre - np.pi, centre + np.pi)
        norm = integrate.quad(density, *bounds, points=[centre], limit=4000)[0]
        for lag in (1, size - 1):
            phase = 2.0 * np.pi * spacing * lag
            real = integrate.quad(lambda t: density(t) * np.cos(phase * np.sin(t)), *bounds, points=[centre], limit=4000)[0]
            imag = integrate.quad(lambda t: density(t) * np.sin(phase * np.sin(t)), *bounds, points=[centre], limit=4000)[0]
            assert abs(matrix[lag, 0] - (real + 1j * imag) / norm) < 1e-6


def test_higher_spread_means_lower_correlation():
    high = channel.transmit_correlation(4, "high")
    moderate = channel.transmit_correlation(4, "moderate")
    assert abs(high[0, 1]) > abs(moderate[0, 1]) > 0.1


@pytest.mark.parametrize("nr,nt,model", [(4, 4, "high"), (8, 8, "moderate"), (4, 2, "high"), (8, 8, "uncorrelated")])
def test_sample_covariance_matches_kronecker(nr, nt, model):
    rng = np.random.default_rng(11)
    draws = 40000
    matrix = channel.draw_channels(rng, draws, nr, nt, model)
    vectors = matrix.transpose(0, 2, 1).reshape(draws, nr * nt)
    sample = vectors.T @ vectors.conj() / draws
    expected = np.kron(channel.transmit_correlation(nt, model), channel.receive_correlation(nr, model))
    assert np.abs(sample - expected).max() < 0.04


def test_channel_draws_are_seeded():
    first = channel.draw_channels(np.random.default_rng(5), 3, 4, 4, "high")
    second = channel.draw_channels(np.random.default_rng(5), 3, 4, 4, "high")
    assert np.array_equal(first, second)


def test_noise_variance_follows_snr():
    rng = np.random.default_rng(2)
    sigma2 = float(channel.noise_variance(13.0))
    assert sigma2 == pytest.approx(10.0 ** -1.3)
    noise = channel.draw_noise(rng, (200000,), sigma2)
    assert np.mean(np.abs(noise) ** 2) == pytest.approx(sigma2, rel=0.02)
    assert abs(np.mean(noise.real**2) - np.mean(noise.imag**2)) < 0.02 * sigma2


# Sorted QRD


@pytest.mark.parametrize("nr,nt,model", [(4, 4, "uncorrelated"), (4, 4, "high"), (8, 8, "moderate"), (4, 2, "high")])
@pytest.mark.parametrize("bits", BITS)
def test_sorted_qr_factors(nr, nt, model, bits):
    rng = np.random.default_rng(21)
    for matrix in channel.draw_channels(rng, 20, nr, nt, model):
        sigma = np.sqrt(float(channel.noise_variance(rng.uniform(0.0, 30.0))))
        q_matrix, r_matrix, order = reference.sorted_qr(matrix, sigma, bits)
        extended = reference.extended_channel(matrix, sigma, bits)
        assert sorted(order) == list(range(nt))
        assert np.abs(q_matrix.conj().T @ q_matrix - np.eye(nt)).max() < 1e-10
        assert np.abs(q_matrix @ r_matrix - extended[:, order]).max() < 1e-10
        assert np.abs(np.tril(r_matrix, -1)).max() == 0.0
        assert np.all(np.diag(r_matrix).imag == 0.0) and np.all(np.diag(r_matrix).real >= 0.0)

        # Check that each pivot is the smallest residual norm left
        for step in range(nt):
            residual = np.sum(np.abs(r_matrix[step:, step:]) ** 2, axis=0)
            assert residual[0] <= residual.min() * (1.0 + 1e-9)


def test_sorted_qr_ties_go_to_lowest_layer():
    rng = np.random.default_rng(4)
    matrix = channel.draw_channels(rng, 1, 4, 4, "uncorrelated")[0]
    matrix[:, 3] = 0.2 * matrix[:, 0]
    matrix[:, 1] = matrix[:, 3]
    _, _, order = reference.sorted_qr(matrix, 0.1, 4)
    assert order[0] == 1


def test_singular_channel_is_rescued_by_extension():
    rng = np.random.default_rng(6)
    matrix = channel.draw_channels(rng, 1, 4, 4, "uncorrelated")[0]
    matrix[:, 2] = matrix[:, 0]
    _, r_plain, _ = reference.sorted_qr(matrix, 0.0, 4)
    _, r_extended, _ = reference.sorted_qr(matrix, 0.1, 4)
    assert np.diag(r_plain).real.min() < 1e-12
    assert np.diag(r_extended).real.min() > 0.1 * 0.1 / np.sqrt(10.0)


def test_real_model_keeps_two_by_two_diagonal_blocks():
    rng = np.random.default_rng(8)
    matrix = channel.draw_channels(rng, 1, 4, 4, "high")[0]
    q_matrix, r_matrix, _ = reference.sorted_qr(matrix, 0.3, 4)
    real = reference.real_matrix(r_matrix)
    assert np.abs(np.tril(real, -1)).max() == 0.0
    assert np.array_equal(real[0::2, 0::2].diagonal(), real[1::2, 1::2].diagonal())

    # Compare the real product with the complex one
    vector = rng.standard_normal(4) + 1j * rng.standard_normal(4)
    assert np.allclose(real @ reference.real_vector(vector), reference.real_vector(r_matrix @ vector))


# K-best and exhaustive ML


def slow_kbest(r_real, z_real, bits, k):
    # Loop over every parent and child with the key (PED, parent rank, SE rank)
    levels = constellation.axis_levels(bits)
    depth = len(z_real)
    survivors = [(0.0, ())]
    for row in range(depth - 1, -1, -1):
        expanded = []
        for parent_rank, (ped, path) in enumerate(survivors):
            decided = {depth - 1 - position: levels[level] for position, level in enumerate(path)}
            residual = z_real[row] - sum(r_real[row, column] * decided[column] for column in range(row + 1, depth))
            distance = [(residual - r_real[row, row] * level) ** 2 for level in levels]
            ranked = sorted(range(len(levels)), key=lambda level: (distance[level], level))[: min(k, len(levels))]
            for se_rank, level in enumerate(ranked):
                expanded.append((ped + distance[level], parent_rank, se_rank, path + (level,)))
        if len(expanded) > k:
            expanded = sorted(expanded, key=lambda entry: entry[:3])[:k]
        survivors = [(entry[0], entry[3]) for entry in expanded]
    return survivors


def compare_with_slow(r_real, z_real, bits, k):
    index, ped = reference.kbest_search(r_real[None], z_real[None], bits, k)
    expected = slow_kbest(r_real, z_real, bits, k)
    assert index.shape[1] == len(expected)
    for position, (expected_ped, path) in enumerate(expected):
        assert tuple(index[0, position, ::-1]) == path
        assert ped[0, position] == pytest.approx(expected_ped, rel=1e-12, abs=1e-12)


@pytest.mark.parametrize(
    "bits,nr,nt,k", [(2, 4, 4, 3), (2, 4, 4, 8), (4, 4, 3, 5), (4, 4, 4, 16), (6, 4, 2, 16), (6, 4, 2, 4), (4, 8, 8, 16)]
)
def test_kbest_survivors_match_loop_model(bits, nr, nt, k):
    rng = np.random.default_rng(30 + k)
    for _ in range(10):
        matrix, _, received, sigma2 = received_group(rng, nr, nt, bits, 12.0, res=1)
        q_matrix, r_matrix, _ = reference.sorted_qr(matrix[0], np.sqrt(sigma2), bits)
        z_complex = received[0, 0] @ q_matrix[:nr].conj()
        compare_with_slow(reference.real_matrix(r_matrix), reference.real_vector(z_complex), bits, k)


@pytest.mark.parametrize("bits,k", [(2, 2), (2, 8), (4, 4), (4, 16), (6, 16)])
def test_kbest_tie_order_on_identical_peds(bits, k):
    # Give every child of every parent the same PED on each level
    depth = 8
    compare_with_slow(np.eye(depth), np.zeros(depth), bits, k)


def test_kbest_level_without_sort_keeps_parent_order():
    # Row 1 holds exactly K candidates out of PED order, and row 0 then has
    # a PED tie that only the parent rank decides. All values are dyadic.
    z_real = np.array([0.25, 0.75, 0.5])
    index, ped = reference.kbest_search(np.eye(3)[None], z_real[None], 2, 4)
    compare_with_slow(np.eye(3), z_real, 2, 4)
    survivors = {tuple(int(level) for level in path) for path in index[0, :, ::-1]}
    assert (1, 0, 1) in survivors and (0, 1, 0) not in survivors
    assert np.all(np.isfinite(ped))


@pytest.mark.parametrize(
    "bits,nr,nt,groups,res",
    [(2, 4, 4, 3, 8), (4, 2, 2, 3, 8), (4, 4, 3, 2, 6), (6, 3, 2, 2, 6), (4, 4, 4, 1, 3), (2, 8, 4, 2, 4), (2, 8, 8, 1, 2)],
)
@pytest.mark.parametrize("extended", [True, False])
def test_full_kbest_equals_exhaustive(bits, nr, nt, groups, res, extended):
    rng = np.random.default_rng(40 + bits + nt)
    for snr_db, model in ((5.0, "uncorrelated"), (15.0, "high")):
        matrix, _, received, sigma2 = received_group(rng, nr, nt, bits, snr_db, res, model, groups)
        full = (1 << bits) ** nt
        tree = reference.kbest_llr(matrix, received, sigma2, bits, full, extended=extended)
        exhaustive = reference.ml_llr(matrix, received, sigma2, bits, extended=extended)
        assert np.all(np.isfinite(tree))
        np.testing.assert_allclose(tree, exhaustive, rtol=1e-9, atol=1e-9)
        assert np.array_equal(tree < 0.0, exhaustive < 0.0)


def test_ml_uses_plain_metric_by_default():
    rng = np.random.default_rng(9)
    matrix, _, received, sigma2 = received_group(rng, 4, 4, 4, 8.0, res=6)
    plain = reference.ml_llr(matrix, received, sigma2, 4)
    extended = reference.ml_llr(matrix, received, sigma2, 4, extended=True)
    assert np.abs(plain - extended).max() > 1e-3


@pytest.mark.parametrize("bits,k", [(2, 4), (4, 8), (6, 16)])
def test_kbest_llr_sign_follows_best_candidate(bits, k):
    rng = np.random.default_rng(50 + k)
    matrix, _, received, sigma2 = received_group(rng, 4, 4, bits, 14.0, res=24, model="moderate")
    q_matrix, r_matrix, order = reference.sorted_qr(matrix[0], np.sqrt(sigma2), bits)
    z_real = reference.real_vector(received[0] @ q_matrix[:4].conj())
    index, ped = reference.kbest_search(np.repeat(reference.real_matrix(r_matrix)[None], 24, axis=0), z_real, bits, k)
    best = index[np.arange(24), np.argmin(ped, axis=1)]
    table = constellation.symbol_bit_table(bits)
    best_bits = table[best[:, 0::2], best[:, 1::2]]

    llr = reference.kbest_llr(matrix, received, sigma2, bits, k, clip=50.0)[0]
    llr_sorted = llr[:, order, :]
    decided = llr_sorted != 0.0
    assert np.all((llr_sorted[decided] < 0.0) == (best_bits[decided] == 1))
    assert np.abs(llr).max() <= 50.0


def test_missing_counter_hypothesis_is_clipped():
    rng = np.random.default_rng(12)
    matrix, data, received, sigma2 = received_group(rng, 4, 4, 4, 30.0, res=12)
    llr = reference.kbest_llr(matrix, received, sigma2, 4, 1, clip=20.0)
    assert np.all(np.abs(llr) == 20.0)
    assert np.mean((llr < 0.0) == (data == 1)) > 0.9


def test_sigma_zero_gives_bounded_llrs():
    rng = np.random.default_rng(13)
    matrix, _, received, _ = received_group(rng, 4, 4, 2, 20.0, res=12)
    for llr in (
        reference.kbest_llr(matrix, received, 0.0, 2, 8, clip=16.0),
        reference.lmmse_llr(matrix, received, 0.0, 2, clip=16.0),
    ):
        assert np.all(np.isfinite(llr)) and np.abs(llr).max() <= 16.0


# LMMSE


@pytest.mark.parametrize("nr,nt,model", [(4, 4, "uncorrelated"), (4, 4, "high"), (8, 8, "moderate"), (4, 2, "high")])
def test_lmmse_bias_and_filter(nr, nt, model):
    rng = np.random.default_rng(60)
    bits = 4
    for matrix in channel.draw_channels(rng, 10, nr, nt, model):
        sigma2 = float(channel.noise_variance(rng.uniform(0.0, 30.0)))
        weights, beta, rho = reference.lmmse_filter(matrix, sigma2)
        assert np.all((beta > 0.0) & (beta < 1.0))
        direct = 1.0 - sigma2 * np.real(np.diag(np.linalg.inv(matrix.conj().T @ matrix + sigma2 * np.eye(nt))))
        np.testing.assert_allclose(beta, direct, rtol=1e-10)
        np.testing.assert_allclose(rho, beta / (1.0 - beta), rtol=1e-12)

        # Rebuild the filter from the sorted QRD of the lattice model
        q_matrix, r_matrix, order = reference.sorted_qr(matrix, np.sqrt(sigma2), bits)
        inverse = np.linalg.inv(r_matrix)
        sigma_e2 = sigma2 * constellation.unit_scale(bits) ** 2
        np.testing.assert_allclose(1.0 - sigma_e2 * np.sum(np.abs(inverse) ** 2, axis=1), beta[order], rtol=1e-9)
        lattice_filter = inverse @ q_matrix[:nr].conj().T
        np.testing.assert_allclose(lattice_filter * constellation.unit_scale(bits), weights[order], atol=1e-10)


@pytest.mark.parametrize("bits", BITS)
def test_lmmse_llr_against_complex_search(bits):
    rng = np.random.default_rng(70 + bits)
    matrix, _, received, sigma2 = received_group(rng, 4, 4, bits, 18.0, res=16, model="moderate")
    llr = reference.lmmse_llr(matrix, received, sigma2, bits)[0]

    # Search the whole unit-energy constellation from the 38.211 formulas
    weights, beta, rho = reference.lmmse_filter(matrix[0], sigma2)
    estimate = (received[0] @ weights.T) / beta
    patterns = constellation.all_bit_patterns(bits)
    points = constellation.standard_symbols(patterns, bits)
    distance = np.abs(estimate[..., None] - points) ** 2
    for bit in range(bits):
        zero = np.where(patterns[:, bit] == 0, distance, np.inf).min(axis=-1)
        one = np.where(patterns[:, bit] == 1, distance, np.inf).min(axis=-1)
        np.testing.assert_allclose(llr[..., bit], rho * (one - zero), rtol=1e-9, atol=1e-9)


def test_lmmse_zero_energy_layer_gives_zero_llrs():
    rng = np.random.default_rng(14)
    matrix, _, received, sigma2 = received_group(rng, 4, 4, 4, 15.0, res=12)
    matrix[0, :, 2] = 0.0
    llr = reference.lmmse_llr(matrix, received, sigma2, 4, clip=32.0)[0]
    assert np.all(np.isfinite(llr))
    assert np.all(llr[:, 2, :] == 0.0)
    assert np.abs(llr[:, [0, 1, 3], :]).max() > 1.0


def test_custom_labels_follow_tables():
    # Swap the two axes and invert the sign bit, then map and detect with those tables
    rng = np.random.default_rng(15)
    axis_label = 1 - constellation.AXIS_LABEL[2]
    bit_map = np.array([4, 0])
    matrix, _, _, sigma2 = received_group(rng, 4, 2, 2, 25.0, res=64)
    data = rng.integers(0, 2, (1, 64, 2, 2))
    symbols = constellation.bits_to_symbols(data, 2, axis_label, bit_map, unit=True)
    received = np.einsum("grt,gnt->gnr", matrix, symbols) + channel.draw_noise(rng, (1, 64, 4), sigma2)
    for llr in (
        reference.kbest_llr(matrix, received, sigma2, 2, 4, axis_label=axis_label, bit_map=bit_map),
        reference.lmmse_llr(matrix, received, sigma2, 2, axis_label=axis_label, bit_map=bit_map),
        reference.ml_llr(matrix, received, sigma2, 2, axis_label=axis_label, bit_map=bit_map),
    ):
        assert np.mean((llr < 0.0) == (data == 1)) > 0.99


# BER harness


def test_snr_interpolation():
    snr = np.array([10.0, 20.0, 30.0, 40.0])
    assert ber.snr_at_ber(snr, 10.0 ** (-snr / 10.0)) == pytest.approx(30.0)
    assert ber.snr_at_ber([10.0, 12.0], [1e-2, 1e-4]) == pytest.approx(11.0)
    assert np.isnan(ber.snr_at_ber([10.0, 12.0], [1e-2, 2e-3]))


def test_ml_beats_lmmse_on_correlated_channel():
    lmmse = ber.make_detector("lmmse")
    ml = ber.make_detector("ml")
    options = {"seed": 3, "errors": 0, "groups": 192}
    lmmse_ber, lmmse_errors, _ = ber.ber_point(lmmse, 2, "high", 4, 4, 20.0, **options)
    ml_ber, _, _ = ber.ber_point(ml, 2, "high", 4, 4, 20.0, **options)
    print(f"4x4 QPSK, 2 degrees, 20 dB: LMMSE {lmmse_ber:.2e}, ML {ml_ber:.2e}")
    assert lmmse_errors > 20
    assert ml_ber < 0.2 * lmmse_ber


def test_kbest_approaches_ml_with_larger_list():
    options = {"seed": 4, "errors": 0, "groups": 96}
    results = {}
    for name, k in (("kbest", 1), ("kbest", 16), ("ml", None)):
        results[(name, k)] = ber.ber_point(ber.make_detector(name, k), 4, "moderate", 4, 4, 18.0, **options)[0]
    print(f"4x4 16-QAM, 5 degrees, 18 dB: {results}")
    assert results[("kbest", 16)] < results[("kbest", 1)]
    assert results[("ml", None)] <= results[("kbest", 16)] * 1.2


def test_gap_uses_common_draws():
    options = {"errors": 0, "groups": 256, "seed": 5, "step_db": 2.0}
    lmmse = ber.make_detector("lmmse")
    same = ber.gap_db(lmmse, ber.make_detector("lmmse"), 2, "uncorrelated", 4, 4, 20.0, **options)
    wide = ber.gap_db(lmmse, ber.make_detector("kbest", 8), 2, "uncorrelated", 4, 4, 14.0, **options)
    print(f"4x4 QPSK, uncorrelated: LMMSE to K=8 gap {wide:.2f} dB")
    assert same == 0.0
    assert wide > 8.0
