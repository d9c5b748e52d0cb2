"""Fixed-point accuracy study"""

import argparse
import itertools
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

from pmd_model import ber, channel, constellation, fixed, llr_scale

REPOSITORY = Path(__file__).resolve().parents[2]
DEFAULT_OUTPUT = REPOSITORY / "build" / "accuracy" / "results.rst"
TARGET_BER = 1e-3
GAP_LIMIT_DB = 0.3

BUILDS = {"hs": 4, "cpe": 8}
MODULATIONS = ("qpsk", "16qam", "64qam")
CHANNELS = ("uncorrelated", "moderate", "high")
CHANNEL_LABELS = {"uncorrelated": "uncorrelated", "moderate": "5 degree", "high": "2 degree"}
DETECTORS = ("lmmse", "kbest")

# First SNR guess in dB, refined by a coarse search
BASE_SNR = {"qpsk": 10.0, "16qam": 17.0, "64qam": 23.0}
DETECTOR_OFFSET = {"lmmse": 4.0, "kbest": 0.0, "ml": 0.0}
CHANNEL_OFFSET = {"uncorrelated": 0.0, "moderate": 3.0, "high": 8.0}


def default_k(modulation):
    return 16 if modulation == "64qam" else 8


class FixedDetector:
    """The fixed-point model behind the float harness interface (H, y, sigma2, bits) -> LLRs."""

    def __init__(self, detector, k, build, gain, clip, input_scale):
        self.det_mode = fixed.DET_KBEST if detector == "kbest" else fixed.DET_LMMSE
        self.k = k
        self.build = build
        self.gain = gain
        self.clip = clip
        self.input_scale = input_scale
        self.counts = {"groups": 0, "input_sat": 0, "y_overflow": 0, "recip_sat": 0, "rank_deficient": 0}

    def quantize(self, values):
        return np.clip(np.rint(values * self.input_scale), -32768, 32767).astype(np.int64)

    def __call__(self, matrix, received, sigma2, bits):
        sigma = int(min(round(np.sqrt(sigma2) * self.input_scale * 16), (1 << 20) - 1))
        out = fixed.detect_batch(
            self.quantize(matrix.real),
            self.quantize(matrix.imag),
            self.quantize(received.real),
            self.quantize(received.imag),
            sigma,
            fixed.BITS.index(bits),
            k=self.k,
            det_mode=self.det_mode,
            gain=self.gain,
            clip=self.clip,
            build=self.build,
        )
        self.counts["groups"] += matrix.shape[0]
        for name in ("input_sat", "y_overflow", "recip_sat", "rank_deficient"):
            self.counts[name] += int(np.count_nonzero(out["flag_values"][name]))
        return out["llr"].astype(float)


class QuantizedInput:
    """A float detector fed the same 16-bit H, y and 20-bit sigma as the fixed-point model."""

    def __init__(self, detector, input_scale):
        self.detector = detector
        self.input_scale = input_scale

    def quantize(self, values):
        return np.clip(np.rint(values * self.input_scale), -32768, 32767) / self.input_scale

    def __call__(self, matrix, received, sigma2, bits):
        sigma = min(round(np.sqrt(sigma2) * self.input_scale * 16), (1 << 20) - 1) / 16 / self.input_scale
        return self.detector(
            self.quantize(matrix.real) + 1j * self.quantize(matrix.imag),
            self.quantize(received.real) + 1j * self.quantize(received.imag),
            sigma**2,
            bits,
        )


def paired_snr(detector, points, bits, model, nr, report, options):
    """SNR at the target BER from the given points, stepping outwards until they bracket it."""
    def measure(snr):
        return ber.ber_curve(detector, bits, model, nr, nr, [snr], report, **options)[0]

    measured = {snr: measure(snr) for snr in sorted(points)}
    for _ in range(20):
        if np.isfinite(ber.snr_at_ber(list(measured), list(measured.values()), TARGET_BER)):
            break
        low, high = min(measured), max(measured)
        step = low - 1.0 if measured[low] < TARGET_BER else high + 1.0
        measured[step] = measure(step)
    return ber.snr_at_ber(list(measured), list(measured.values()), TARGET_BER)


def llr_points(build, modulation, model, detector, k, operating, seed, report):
    """LLR scale at the operating point, rounded to 0.5 dB, and at the points above it."""
    if not np.isfinite(operating):
        report("LLR scale not measured, because the float model has no operating point")
        return [{"snr": float("nan"), "offset": 0.0, "measured": {"gains": {}}, "reasons": ["no operating point"]}]
    points = []
    for offset, gains in llr_scale.POINTS:
        snr = round(operating * 2.0) / 2.0 + offset
        measured = llr_scale.measure(build, modulation, model, detector, snr, seed, gains, k)
        reasons = llr_scale.failures(measured)
        report(f"LLR scale at {snr:.1f} dB: {llr_scale.summary(measured)}" + (", FAIL" if reasons else ""))
        points.append({"snr": snr, "offset": offset, "measured": measured, "reasons": reasons})
    return points


def run_case(case):
    """SNR at the target BER of the float and fixed models for one configuration."""
    build, modulation, model, detector, options = case
    nr = BUILDS[build]
    bits = constellation.MODULATIONS[modulation]
    k = options["k"] or default_k(modulation)
    label = f"{build} {modulation} {model} {detector}" + (f" K={k}" if detector == "kbest" else "")
    start = time.perf_counter()

    def report(line):
        print(f"[{label}] {line}", flush=True)

    point_options = {
        "seed": options["seed"],
        "rbs": 1,
        "errors": options["errors"],
        "groups": options["groups"],
        "max_bits": options["max_bits"],
        "batch": options["batch"],
    }
    coarse_options = dict(point_options, errors=max(20, options["errors"] // 4), groups=max(64, options["groups"] // 4))
    guess = BASE_SNR[modulation] + DETECTOR_OFFSET[detector] + CHANNEL_OFFSET[model] + (2.0 if nr == 8 else 0.0)
    float_detector = ber.make_detector(detector, k)
    if options["float_input"] == "quantized":
        float_detector = QuantizedInput(float_detector, options["input_scale"])

    # Find the operating point with the float model
    report(f"coarse search from {guess:.1f} dB")
    coarse, _ = ber.find_snr(float_detector, bits, model, nr, nr, guess, 2.0, TARGET_BER, None, **coarse_options)
    if not np.isfinite(coarse):
        report("coarse search found no crossing")
        result = {"case": case, "label": label, "k": k, "float": float("nan"), "fixed": float("nan"), "counts": {}}
        if detector != "ml" and options["llr"]:
            result["llr"] = llr_points(build, modulation, model, detector, k, coarse, options["seed"], report)
        return result
    begin = round(coarse * 2.0) / 2.0

    # Measure the float model, then the fixed model at the same points and draws
    report(f"float model from {begin:.1f} dB")
    float_snr, float_points = ber.find_snr(
        float_detector, bits, model, nr, nr, begin, 1.0, TARGET_BER, report, **point_options
    )
    result = {"case": case, "label": label, "k": k, "float": float_snr, "llr": []}
    if detector == "ml" or options["llr_only"]:
        result.update(fixed=float("nan"), counts={})
    else:
        fixed_detector = FixedDetector(detector, k, build, options["gain"], options["clip"], options["input_scale"])
        report("fixed model at the float model's points")
        result.update(fixed=paired_snr(fixed_detector, float_points, bits, model, nr, report, point_options))
        result["counts"] = fixed_detector.counts

    # Compare LLR magnitudes at the operating point and above it
    if detector != "ml" and options["llr"]:
        result["llr"] = llr_points(build, modulation, model, detector, k, float_snr, options["seed"], report)

    gap = result["fixed"] - result["float"]
    elapsed = time.perf_counter() - start
    report(f"float {result['float']:.2f} dB, fixed {result['fixed']:.2f} dB, gap {gap:+.2f} dB, {elapsed:.0f} s")
    return result


def cases(args):
    options = {
        "k": args.k,
        "seed": args.seed,
        "errors": args.errors,
        "groups": args.groups,
        "max_bits": args.max_bits,
        "batch": args.batch,
        "gain": args.gain,
        "clip": args.clip,
        "input_scale": args.input_scale,
        "float_input": args.float_input,
        "llr": args.llr,
        "llr_only": args.llr_only,
    }
    selected = []
    combinations = itertools.product(args.build, args.modulation, args.channel, args.detector)
    for build, modulation, model, detector in combinations:
        selected.append((build, modulation, model, detector, options))

    # Exhaustive ML alongside, for 4x4 QPSK and 16-QAM, on fewer groups because it is slow
    ml_options = dict(options, groups=min(args.groups, args.ml_groups))
    ml_modulations = ("qpsk",) if args.quick else ("qpsk", "16qam")
    if args.ml and not args.llr_only and "hs" in args.build:
        for modulation, model in itertools.product(args.modulation, args.channel):
            if modulation in ml_modulations:
                selected.append(("hs", modulation, model, "ml", ml_options))
    return selected


def table(rows, args, elapsed):
    """Results as a reStructuredText page."""
    header = ("Size", "Modulation", "Channel", "Detector", "Float (dB)", "Fixed (dB)", "Gap (dB)", "Within 0.3 dB")
    lines = []
    for result in rows:
        build, modulation, model, detector, _ = result["case"]
        name = {"lmmse": "LMMSE", "kbest": f"K-best K={result['k']}", "ml": "exhaustive ML"}[detector]
        gap = result["fixed"] - result["float"]
        if detector == "ml" or args.llr_only:
            verdict, fixed_text, gap_text = "", "", ""
        elif np.isfinite(gap):
            verdict = "yes" if gap <= GAP_LIMIT_DB else "no"
            fixed_text, gap_text = f"{result['fixed']:.2f}", f"{gap:+.2f}"
        else:
            verdict, fixed_text, gap_text = "not measured", f"{result['fixed']:.2f}", "n/a"
        size = f"{BUILDS[build]}x{BUILDS[build]}"
        float_text = f"{result['float']:.2f}"
        lines.append((size, modulation.upper(), CHANNEL_LABELS[model], name, float_text, fixed_text, gap_text, verdict))

    widths = [max(len(row[column]) for row in lines + [header]) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)

    def format_row(row):
        return "  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()

    subset = "the quick subset" if args.quick else "the selected configurations"
    if args.float_input == "quantized":
        inputs = f"Both models received the same 16-bit samples, {args.input_scale:g} per unit amplitude."
    else:
        inputs = f"The fixed-point model received 16-bit samples, {args.input_scale:g} per unit amplitude."
    options = " ".join(sys.argv[1:]) or "none"
    text = [
        "Accuracy results",
        "================",
        "",
        f"The table gives the SNR (Es/N0 per receive antenna) at uncoded BER {TARGET_BER:.0e} of the fixed-point",
        f"model and of the float64 max-log model, for {subset}. Each point ran until {args.errors} bit errors",
        f"and {args.groups} channel groups of one RB ({min(args.groups, args.ml_groups)} for ML), or {args.max_bits} bits.",
        f"{inputs} The output gain was {args.gain / 256:g} and the clip {args.clip}, and the seed {args.seed}.",
        f"The gap is fixed minus float, against a limit of {GAP_LIMIT_DB} dB. Options: {options}.",
        *(["The fixed-point BER was not run (--llr-only)."] if args.llr_only else []),
        f"Run time: {elapsed / 60:.0f} minutes.",
        "",
        rule,
        format_row(header),
        rule,
        *(format_row(row) for row in lines),
        rule,
        "",
    ]
    text += llr_table(rows, args)
    counts = [result for result in rows if result.get("counts")]
    if counts:
        text += [
            "Groups of the fixed-point runs with a flag set:",
            "",
        ]
        count_header = ("Configuration", "Groups", "INPUT_SAT", "Y_OVERFLOW", "RECIP_SAT", "RANK_DEFICIENT")
        count_rows = [
            (
                result["label"],
                str(result["counts"]["groups"]),
                str(result["counts"]["input_sat"]),
                str(result["counts"]["y_overflow"]),
                str(result["counts"]["recip_sat"]),
                str(result["counts"]["rank_deficient"]),
            )
            for result in counts
        ]
        widths = [max(len(row[column]) for row in count_rows + [count_header]) for column in range(len(count_header))]
        rule = "  ".join("=" * width for width in widths)
        text += [
            rule,
            "  ".join(cell.ljust(width) for cell, width in zip(count_header, widths)).rstrip(),
            rule,
            *("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in count_rows),
            rule,
            "",
        ]
    return "\n".join(text)


def llr_table(rows, args):
    """LLR scale results as a reStructuredText table."""
    if not args.llr:
        return []
    header = ("Size", "Modulation", "Channel", "Detector", "SNR (dB)", "Gain", "Ratios", "Median", "5 %", "95 %",
              "Signs differ", "Meets")  # fmt: skip
    lines = []
    for result in rows:
        build, modulation, model, detector, _ = result["case"]
        name = {"lmmse": "LMMSE", "kbest": f"K-best K={result['k']}"}.get(detector)
        size = f"{BUILDS[build]}x{BUILDS[build]}"
        for point in result.get("llr", []):
            if not point["measured"]["gains"]:
                lines.append((size, modulation.upper(), CHANNEL_LABELS[model], name) + ("n/a",) * 7 + ("no",))
            for gain, stats in point["measured"]["gains"].items():
                lines.append(
                    (
                        size,
                        modulation.upper(),
                        CHANNEL_LABELS[model],
                        name,
                        f"{point['snr']:.1f}",
                        f"{gain / 256:g}",
                        str(stats["count"]),
                        f"{stats['median']:.4f}",
                        f"{stats['low']:.3f}",
                        f"{stats['high']:.3f}",
                        f"{stats['reversed']} of {stats['decided']}",
                        "no" if llr_scale.check(stats) else "yes",
                    )
                )
    if not lines:
        return []
    widths = [max(len(row[column]) for row in lines + [header]) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)

    def format_row(row):
        return "  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()

    return [
        "LLR scale",
        "---------",
        "",
        "Each configuration was run again at its float operating point rounded to 0.5 dB and 6 dB above it,",
        f"on the seed {args.seed}, with the fixed-point model's output at clip {llr_scale.CLIP} against the float",
        "max-log LLRs times the gain. The ratio is fixed over float for the LLRs whose scaled float value lies",
        f"from {llr_scale.FLOOR_LSB:g} to {llr_scale.CEILING_LSB:.1f} LSBs, and its median must lie from "
        f"{llr_scale.SCALE_LOW:.4f} to {llr_scale.SCALE_HIGH:.4f}. At most {llr_scale.SIGN_LIMIT:g} of the LLRs",
        f"whose scaled float value is {llr_scale.FLOOR_LSB:g} LSBs or more may differ in sign. Each row needs",
        f"{llr_scale.MINIMUM_COUNT} ratios in at most {llr_scale.MAX_GROUPS} groups.",
        "",
        rule,
        format_row(header),
        rule,
        *(format_row(row) for row in lines),
        rule,
        "",
    ]


def main(arguments=None):
    parser = argparse.ArgumentParser(description="Uncoded BER of the fixed-point model against the float64 model")
    parser.add_argument("--quick", action="store_true", help="run a small subset with fewer groups")
    parser.add_argument("--build", nargs="+", choices=sorted(BUILDS), default=list(BUILDS))
    parser.add_argument("--modulation", nargs="+", choices=MODULATIONS, default=list(MODULATIONS))
    parser.add_argument("--channel", nargs="+", choices=CHANNELS, default=list(CHANNELS))
    parser.add_argument("--detector", nargs="+", choices=DETECTORS, default=list(DETECTORS))
    parser.add_argument("--no-ml", dest="ml", action="store_false", help="leave out the exhaustive ML rows")
    parser.add_argument("--k", type=int, help="K of the K-best runs (8, or 16 for 64-QAM, by default)")
    parser.add_argument("--errors", type=int, default=200)
    parser.add_argument("--groups", type=int, default=2048, help="least number of channel draws per point")
    parser.add_argument("--ml-groups", type=int, default=512, help="least number of channel draws per ML point")
    parser.add_argument("--max-bits", type=int, default=8_000_000)
    parser.add_argument("--batch", type=int, default=256, help="groups per model call")
    parser.add_argument("--gain", type=int, default=2048, help="output gain, 8 fraction bits")
    parser.add_argument("--clip", type=int, default=127)
    parser.add_argument("--input-scale", type=float, default=2048.0, help="ADC units per unit amplitude")
    parser.add_argument(
        "--float-input", choices=["quantized", "raw"], default="quantized", help="inputs of the float model"
    )
    parser.add_argument("--no-llr", dest="llr", action="store_false", help="leave out the LLR scale check")
    parser.add_argument(
        "--llr-only", action="store_true", help="search the float operating points and check the LLR scale only"
    )
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="parallel configurations, at most 2")
    parser.add_argument("--output", type=Path, default=DEFAULT_OUTPUT)
    args = parser.parse_args(arguments)

    # Run 4x4 QPSK and 16-QAM on two channels, with ML for QPSK only
    if args.quick:
        args.build = ["hs"]
        args.modulation = [name for name in args.modulation if name in ("qpsk", "16qam")]
        args.channel = [name for name in args.channel if name in ("uncorrelated", "high")]
        args.errors = min(args.errors, 100)
        args.groups = min(args.groups, 512)
    jobs = max(1, min(args.jobs, 2))

    selected = cases(args)
    print(f"accuracy: {len(selected)} configurations, {jobs} at a time", flush=True)
    start = time.perf_counter()
    if jobs == 1:
        rows = [run_case(case) for case in selected]
    else:
        with multiprocessing.Pool(jobs) as pool:
            rows = pool.map(run_case, selected, chunksize=1)
    elapsed = time.perf_counter() - start

    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(table(rows, args, elapsed))
    print(f"accuracy: results in {args.output}", flush=True)

    # Summarize the LLR scale
    llr_points = [(row["label"], point) for row in rows for point in row.get("llr", [])]
    for label, point in llr_points:
        for reason in point["reasons"]:
            print(f"accuracy: {label} at {point['snr']:.1f} dB, LLR scale {reason}", flush=True)
    llr_failed = sum(1 for _, point in llr_points if point["reasons"])
    if args.llr:
        print(f"accuracy: LLR scale met at {len(llr_points) - llr_failed} of {len(llr_points)} points", flush=True)
    if args.llr_only:
        return 1 if llr_failed or not llr_points else 0

    # Summarize against the target
    measured = [row for row in rows if row["case"][3] != "ml"]
    missing = [row["label"] for row in measured if not np.isfinite(row["fixed"] - row["float"])]
    gaps = {row["label"]: row["fixed"] - row["float"] for row in measured}
    above = [label for label, gap in gaps.items() if np.isfinite(gap) and gap > GAP_LIMIT_DB]
    for label in missing:
        print(f"accuracy: {label} not measured", flush=True)
    for label in above:
        print(f"accuracy: {label} above the {GAP_LIMIT_DB} dB limit", flush=True)
    within = len(measured) - len(missing) - len(above)
    print(f"accuracy: {within} of {len(measured)} within {GAP_LIMIT_DB} dB", flush=True)
    return 1 if missing or above or llr_failed else 0


if __name__ == "__main__":
    sys.exit(main())
