"""Float64 detector references"""

import numpy as np
import scipy.linalg

from . import constellation


def extended_channel(channel, sigma, bits):
    """MMSE-extended channel on the integer lattice, [H ; sigma I] / sqrt(Es)."""
    nt = channel.shape[-1]
    extension = sigma * np.eye(nt)
    return constellation.unit_scale(bits) * np.vstack([channel, extension])


def sorted_order(matrix):
    """Column order of minimum residual norm first, ties to the lowest index."""
    residual = np.array(matrix, dtype=complex)
    columns = residual.shape[1]
    norms = np.sum(np.abs(residual) ** 2, axis=0)
    remaining = list(range(columns))
    order = []
    for _ in range(columns):
        pick = min(remaining, key=lambda column: (norms[column], column))
        order.append(pick)
        remaining.remove(pick)

        # Project the chosen direction out of the other columns
        length = np.sqrt(norms[pick])
        if length == 0.0 or not remaining:
            continue
        direction = residual[:, pick] / length
        rest = residual[:, remaining]
        rest -= np.outer(direction, direction.conj() @ rest)
        residual[:, remaining] = rest
        norms[remaining] = np.sum(np.abs(rest) ** 2, axis=0)
    return np.array(order)


def sorted_qr(channel, sigma, bits, extended=True):
    """Sorted QRD of the lattice extended channel.

    Returns Q of shape (NR + NT, NT), R of shape (NT, NT) with a real,
    non-negative diagonal, and order, where column j of R is layer order[j].
    With extended False the sigma rows are zero, so R is that of plain SQRD.
    """
    matrix = extended_channel(channel, sigma if extended else 0.0, bits)
    order = sorted_order(matrix)
    q_matrix, r_matrix = scipy.linalg.qr(matrix[:, order], mode="economic")

    # Rotate each column of Q so that diag(R) is real and non-negative
    diagonal = np.diag(r_matrix)
    magnitude = np.abs(diagonal)
    phase = np.where(magnitude > 0.0, diagonal / np.where(magnitude > 0.0, magnitude, 1.0), 1.0)
    q_matrix = q_matrix * phase[None, :]
    r_matrix = phase.conj()[:, None] * r_matrix
    r_matrix[np.diag_indices_from(r_matrix)] = magnitude
    return q_matrix, r_matrix, order


def real_matrix(matrix):
    """Real-valued form with interleaved ordering (Re, Im per complex entry)."""
    matrix = np.asarray(matrix)
    shape = matrix.shape[:-2] + (2 * matrix.shape[-2], 2 * matrix.shape[-1])
    out = np.empty(shape)
    out[..., 0::2, 0::2] = matrix.real
    out[..., 0::2, 1::2] = -matrix.imag
    out[..., 1::2, 0::2] = matrix.imag
    out[..., 1::2, 1::2] = matrix.real
    return out


def real_vector(vector):
    vector = np.asarray(vector)
    out = np.empty(vector.shape[:-1] + (2 * vector.shape[-1],))
    out[..., 0::2] = vector.real
    out[..., 1::2] = vector.imag
    return out


def kbest_search(r_real, z_real, bits, k):
    """Breadth-first K-best search on a real upper-triangular model.

    r_real has shape (N, L, L), z_real (N, L). The search starts at row L - 1,
    which in the interleaved order is the imaginary axis of the last layer.
    Each parent's children are taken in Schnorr-Euchner order (distance, then
    the lower level), at most min(K, Mr) of them. When a level has more than
    K candidates, the survivors are the K smallest keys (PED, parent rank,
    SE rank), kept in key order. Otherwise every candidate survives in
    (parent rank, SE rank) order. Returns level indices (N, P, L) and PEDs (N, P).
    """
    levels = constellation.axis_levels(bits).astype(float)
    size = len(levels)
    count, depth = z_real.shape
    children = min(k, size)

    index = np.zeros((count, 1, depth), dtype=np.int64)
    symbol = np.zeros((count, 1, depth))
    ped = np.zeros((count, 1))
    rows = np.arange(count)[:, None]
    for row in range(depth - 1, -1, -1):
        # Cancel decided symbols and measure each child
        interference = np.einsum("nl,npl->np", r_real[:, row, row + 1 :], symbol[:, :, row + 1 :])
        residual = z_real[:, row, None] - interference
        pivot = r_real[:, row, row][:, None, None]
        distance = (residual[:, :, None] - pivot * levels) ** 2

        # Enumerate children in Schnorr-Euchner order
        rank = np.argsort(distance, axis=-1, kind="stable")[:, :, :children]
        child_ped = ped[:, :, None] + np.take_along_axis(distance, rank, axis=-1)
        parents = child_ped.shape[1]
        flat_ped = child_ped.reshape(count, parents * children)
        flat_level = rank.reshape(count, parents * children)

        # Keep the K smallest keys
        if parents * children > k:
            keep = np.argsort(flat_ped, axis=-1, kind="stable")[:, :k]
        else:
            keep = np.broadcast_to(np.arange(parents * children), (count, parents * children))
        parent = keep // children
        index = index[rows, parent]
        symbol = symbol[rows, parent]
        index[:, :, row] = flat_level[rows, keep]
        symbol[:, :, row] = levels[index[:, :, row]]
        ped = flat_ped[rows, keep]
    return index, ped


def max_log(distance_zero, distance_one, scale, clip):
    """LLR = (d1 - d0) * scale, clipped, and +-clip where a hypothesis is missing."""
    scale = np.asarray(scale, dtype=float)
    both = np.isfinite(distance_zero) & np.isfinite(distance_one)
    with np.errstate(invalid="ignore"):
        difference = np.where(both, distance_one - distance_zero, 0.0)
        llr = difference * scale
    llr = np.where(difference == 0.0, 0.0, llr)
    llr = np.clip(llr, -clip, clip)
    llr = np.where(~np.isfinite(distance_one) & np.isfinite(distance_zero), clip, llr)
    llr = np.where(~np.isfinite(distance_zero) & np.isfinite(distance_one), -clip, llr)
    return llr


def list_llr(index, ped, bits, scale, clip=np.inf, axis_label=None, bit_map=None):
    """Max-log LLRs over a candidate list; index (N, P, 2 NT), ped (N, P)."""
    table = constellation.symbol_bit_table(bits, axis_label, bit_map)
    labels = table[index[..., 0::2], index[..., 1::2]]
    distance = ped[:, :, None, None]
    distance_zero = np.where(labels == 0, distance, np.inf).min(axis=1)
    distance_one = np.where(labels == 1, distance, np.inf).min(axis=1)
    return max_log(distance_zero, distance_one, scale, clip)


def _groups(channel, received):
    channel = np.asarray(channel)
    received = np.asarray(received)
    if channel.ndim == 2:
        return channel[None], received[None], True
    return channel, received, False


def kbest_llr(channel, received, sigma2, bits, k, clip=np.inf, axis_label=None, bit_map=None, extended=True):
    """K-best list max-log LLRs, shape (G, N, NT, bits) in original layer order.

    channel is (G, NR, NT) or (NR, NT), received (G, N, NR) or (N, NR). PEDs
    are in units of y squared, so the LLR is (d1 - d0) / sigma^2.
    """
    channel, received, single = _groups(channel, received)
    groups, count, nr = received.shape
    nt = channel.shape[-1]
    sigma = np.sqrt(sigma2)

    # Decompose every group and rotate its REs
    r_real = np.empty((groups, 2 * nt, 2 * nt))
    z_real = np.empty((groups, count, 2 * nt))
    orders = np.empty((groups, nt), dtype=np.int64)
    for group in range(groups):
        q_matrix, r_matrix, order = sorted_qr(channel[group], sigma, bits, extended)
        r_real[group] = real_matrix(r_matrix)
        z_real[group] = real_vector(received[group] @ q_matrix[:nr].conj())
        orders[group] = order

    # Search all REs at once
    index, ped = kbest_search(
        np.repeat(r_real, count, axis=0),
        z_real.reshape(groups * count, 2 * nt),
        bits,
        k,
    )
    with np.errstate(divide="ignore"):
        scale = np.divide(1.0, np.float64(sigma2))
    llr = list_llr(index, ped, bits, scale, clip, axis_label, bit_map).reshape(groups, count, nt, bits)

    # Restore the original layer order
    out = np.empty_like(llr)
    out[np.arange(groups)[:, None], :, orders] = llr.transpose(0, 2, 1, 3)
    return out[0] if single else out


def candidate_symbols(nt, bits, axis_label=None, bit_map=None):
    """Every transmit vector at unit energy, shape (NT, M**NT).

    Bit b of layer k is bit k * bits + b of the candidate number.
    """
    size = 1 << bits
    points = constellation.bits_to_symbols(constellation.all_bit_patterns(bits), bits, axis_label, bit_map, unit=True)
    number = np.arange(size**nt)
    digits = (number[None, :] >> (bits * np.arange(nt))[:, None]) & (size - 1)
    return points[digits]


def ml_llr(channel, received, sigma2, bits, clip=np.inf, axis_label=None, bit_map=None, extended=False):
    """Exhaustive max-log LLRs, shape (G, N, NT, bits).

    The metric is |y - H x|^2, plus sigma^2 |x|^2 when extended is set, which
    is the metric of the MMSE-extended model that the tree search uses.
    """
    channel, received, single = _groups(channel, received)
    groups, count, _ = received.shape
    nt = channel.shape[-1]
    size = 1 << bits
    candidates = candidate_symbols(nt, bits, axis_label, bit_map)
    prior = sigma2 * np.sum(np.abs(candidates) ** 2, axis=0) if extended else 0.0
    with np.errstate(divide="ignore"):
        scale = np.divide(1.0, np.float64(sigma2))

    labels = constellation.all_bit_patterns(bits)
    out = np.empty((groups, count, nt, bits))
    for group in range(groups):
        # Expand |y - H x|^2 so the candidate products run as one matrix multiply
        image = channel[group] @ candidates
        vectors = received[group]
        metric = (
            np.sum(np.abs(vectors) ** 2, axis=1)[:, None]
            - 2.0 * np.real(vectors.conj() @ image)
            + np.sum(np.abs(image) ** 2, axis=0)[None, :]
            + prior
        )

        # Find the best candidate per symbol value of each layer, then per bit
        for layer in range(nt):
            split = metric.reshape(count, size ** (nt - 1 - layer), size, size**layer)
            per_symbol = split.min(axis=(1, 3))
            for bit in range(bits):
                distance_zero = per_symbol[:, labels[:, bit] == 0].min(axis=1)
                distance_one = per_symbol[:, labels[:, bit] == 1].min(axis=1)
                out[group, :, layer, bit] = max_log(distance_zero, distance_one, scale, clip)
    return out[0] if single else out


def lmmse_filter(channel, sigma2):
    """W = (H^H H + sigma^2 I)^-1 H^H, bias beta_k = [W H]_kk and rho_k = beta / (1 - beta)."""
    nt = channel.shape[-1]
    gram = channel.conj().T @ channel + sigma2 * np.eye(nt)
    weights = np.linalg.solve(gram, channel.conj().T)
    beta = np.real(np.diag(weights @ channel))
    with np.errstate(divide="ignore"):
        rho = beta / (1.0 - beta)
    return weights, beta, rho


def lmmse_llr(channel, received, sigma2, bits, clip=np.inf, axis_label=None, bit_map=None):
    """Approximate per-axis max-log LLRs of the unbiased LMMSE estimate, shape (G, N, NT, bits)."""
    channel, received, single = _groups(channel, received)
    groups, count, _ = received.shape
    nt = channel.shape[-1]
    _, bit_map = constellation.resolve_tables(bits, axis_label, bit_map)
    levels = constellation.axis_levels(bits).astype(float)
    per_level = constellation.level_bits(bits, axis_label)
    energy = constellation.symbol_energy(bits)

    out = np.empty((groups, count, nt, bits))
    for group in range(groups):
        weights, beta, rho = lmmse_filter(channel[group], sigma2)

        # Remove the bias and move to lattice units. A layer with no energy has
        # beta of zero, so its estimate is held at zero to give zero LLRs.
        gain = np.where(beta > 0.0, 1.0 / np.where(beta > 0.0, beta, 1.0), 0.0)
        estimate = (received[group] @ weights.T) * gain / constellation.unit_scale(bits)
        axes = np.stack([estimate.real, estimate.imag], axis=-1)
        distance = (axes[..., None] - levels) ** 2

        # Find the nearest level per axis bit value
        zero = np.stack([np.where(per_level[:, bit] == 0, distance, np.inf).min(axis=-1) for bit in range(bits // 2)], -1)
        one = np.stack([np.where(per_level[:, bit] == 1, distance, np.inf).min(axis=-1) for bit in range(bits // 2)], -1)
        axis_llr = max_log(zero, one, (rho / energy)[None, :, None, None], clip)
        out[group] = axis_llr[:, :, bit_map // 4, bit_map % 4]
    return out[0] if single else out
