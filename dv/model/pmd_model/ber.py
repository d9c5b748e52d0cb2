"""Uncoded BER harness"""

import argparse
import time

import numpy as np

from . import channel, constellation, reference

RES_PER_RB = 12


def make_detector(name, k=None, clip=np.inf):
    """Detector callable (H, y, sigma2, bits) -> LLRs (G, N, NT, bits)."""
    if name == "lmmse":
        return lambda matrix, received, sigma2, bits: reference.lmmse_llr(matrix, received, sigma2, bits, clip)
    if name == "kbest":
        return lambda matrix, received, sigma2, bits: reference.kbest_llr(matrix, received, sigma2, bits, k, clip)
    if name == "ml":
        return lambda matrix, received, sigma2, bits: reference.ml_llr(matrix, received, sigma2, bits, clip)
    raise ValueError(f"unknown detector {name}")


def draw_batch(rng, groups, res, nr, nt, bits, model, sigma2):
    """Channels (G, NR, NT) held over each group, bits (G, N, NT, bits) and REs (G, N, NR).

    Only the noise scale depends on sigma2, so every SNR point of a seed
    shares its channels, bits and noise directions, which smooths a curve.
    """
    matrix = channel.draw_channels(rng, groups, nr, nt, model)
    data = rng.integers(0, 2, size=(groups, res, nt, bits))
    symbols = constellation.bits_to_symbols(data, bits, unit=True)
    received = np.einsum("grt,gnt->gnr", matrix, symbols)
    noise = channel.draw_noise(rng, received.shape, 1.0)
    return matrix, data, received + np.sqrt(sigma2) * noise


def ber_point(
    detector, bits, model, nr, nt, snr_db, seed=1, rbs=1, errors=100, groups=1024, max_bits=4_000_000, batch=64
):
    """Run batches until both errors and groups are reached, or max_bits. Returns (BER, errors, bits).

    Errors cluster in faded groups, so the group count sets the variance as
    much as the error count does. Set errors to zero to give every detector
    exactly the same draws when two of them are compared.
    """
    rng = np.random.default_rng(seed)
    sigma2 = float(channel.noise_variance(snr_db))
    counted = 0
    total = 0
    drawn = 0
    while (counted < errors or drawn < groups) and total < max_bits:
        matrix, data, received = draw_batch(rng, batch, rbs * RES_PER_RB, nr, nt, bits, model, sigma2)
        llr = detector(matrix, received, sigma2, bits)
        decided = (llr < 0.0).astype(data.dtype)
        counted += int(np.count_nonzero(decided != data))
        total += data.size
        drawn += batch
    return counted / total, counted, total


def ber_curve(detector, bits, model, nr, nt, snr_list, report=None, **options):
    """BER at every SNR in snr_list."""
    result = []
    for snr_db in snr_list:
        start = time.perf_counter()
        ber, counted, total = ber_point(detector, bits, model, nr, nt, snr_db, **options)
        if report:
            report(f"snr {snr_db:6.2f} dB  ber {ber:.3e}  errors {counted:6d}  bits {total:9d}  {time.perf_counter() - start:6.1f} s")
        result.append(ber)
    return np.array(result)


def snr_at_ber(snr_list, ber_list, target=1e-3):
    """SNR where log10(BER) crosses target, by linear interpolation between the tightest bracket."""
    snr = np.asarray(snr_list, dtype=float)
    ber = np.asarray(ber_list, dtype=float)
    order = np.argsort(snr)
    snr, ber = snr[order], ber[order]
    above = [index for index in range(len(snr)) if ber[index] >= target]
    below = [index for index in range(len(snr)) if 0.0 < ber[index] < target]
    pairs = [(low, high) for low in above for high in below if snr[low] < snr[high]]
    if not pairs:
        return float("nan")
    low, high = min(pairs, key=lambda pair: snr[pair[1]] - snr[pair[0]])
    slope = (np.log10(ber[high]) - np.log10(ber[low])) / (snr[high] - snr[low])
    return float(snr[low] + (np.log10(target) - np.log10(ber[low])) / slope)


def find_snr(detector, bits, model, nr, nt, start_db, step_db=1.0, target=1e-3, report=None, limit=40, **options):
    """Step from start_db until BER brackets target, add one point at the estimate, interpolate."""
    points = {}

    def measure(snr_db):
        snr_db = round(float(snr_db), 3)
        if snr_db not in points:
            points[snr_db] = ber_curve(detector, bits, model, nr, nt, [snr_db], report, **options)[0]
        return points[snr_db]

    snr_db = start_db
    direction = 1.0 if measure(snr_db) >= target else -1.0
    for _ in range(limit):
        snr_db += direction * step_db
        value = measure(snr_db)
        if (direction > 0.0 and 0.0 < value < target) or (direction < 0.0 and value >= target):
            break
    else:
        return float("nan"), points

    estimate = snr_at_ber(list(points), list(points.values()), target)
    if np.isfinite(estimate):
        measure(estimate)
        estimate = snr_at_ber(list(points), list(points.values()), target)
    return estimate, points


def gap_db(first, second, bits, model, nr, nt, start_db, **options):
    """SNR at the target BER of first minus that of second, with common draws."""
    first_snr, _ = find_snr(first, bits, model, nr, nt, start_db, **options)
    second_snr, _ = find_snr(second, bits, model, nr, nt, start_db, **options)
    return first_snr - second_snr


def main(arguments=None):
    parser = argparse.ArgumentParser(description="Uncoded BER of a float reference detector")
    parser.add_argument("--detector", choices=["lmmse", "kbest", "ml"], default="kbest")
    parser.add_argument("--k", type=int, default=8)
    parser.add_argument("--modulation", choices=sorted(constellation.MODULATIONS), default="16qam")
    parser.add_argument("--channel", choices=sorted(channel.MODELS), default="uncorrelated")
    parser.add_argument("--nr", type=int, default=4)
    parser.add_argument("--nt", type=int, default=4)
    parser.add_argument("--rbs", type=int, default=1)
    parser.add_argument("--snr", type=float, nargs="*", help="fixed SNR points in dB")
    parser.add_argument("--start", type=float, default=15.0, help="first SNR of the search in dB")
    parser.add_argument("--step", type=float, default=1.0)
    parser.add_argument("--target", type=float, default=1e-3)
    parser.add_argument("--errors", type=int, default=100)
    parser.add_argument("--groups", type=int, default=1024, help="least number of channel draws per point")
    parser.add_argument("--max-bits", type=int, default=4_000_000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(arguments)

    bits = constellation.MODULATIONS[args.modulation]
    detector = make_detector(args.detector, args.k)
    label = f"{args.detector}" + (f" K={args.k}" if args.detector == "kbest" else "")
    print(f"{label}, {args.modulation}, {args.nr}x{args.nt}, {args.channel}, seed {args.seed}", flush=True)
    options = {"seed": args.seed, "rbs": args.rbs, "errors": args.errors, "groups": args.groups, "max_bits": args.max_bits}

    def report(line):
        print(line, flush=True)

    if args.snr:
        curve = ber_curve(detector, bits, args.channel, args.nr, args.nt, args.snr, report, **options)
        snr_db = snr_at_ber(args.snr, curve, args.target)
    else:
        snr_db, _ = find_snr(
            detector, bits, args.channel, args.nr, args.nt, args.start, args.step, args.target, report, **options
        )
    if np.isfinite(snr_db):
        print(f"snr at ber {args.target:.0e}: {snr_db:.2f} dB", flush=True)
    else:
        print(f"snr at ber {args.target:.0e}: not bracketed by the points run", flush=True)


if __name__ == "__main__":
    main()
