#!/usr/bin/env python3
"""Cover point check"""

import argparse
import csv
import pathlib
import sys
from collections import defaultdict

ROOT = pathlib.Path(__file__).resolve().parents[1]
LIST = ROOT / "dv" / "cover_points.csv"
COLUMNS = ["Checker", "Cover point", "Build", "Required", "Reason"]
# yes: must be hit here. no: cannot be reached here, so a hit fails. elsewhere: required
# in another build only. open: reachability not settled, reported on every run.
REQUIRED = ("yes", "no", "elsewhere", "open")
USER_PAGE = "v_user/"


class ListError(Exception):
    pass


def read_list(path):
    """Return {(checker, cover, build): (required, reason)} from the list."""
    points = {}
    with open(path, newline="") as handle:
        rows = list(csv.reader(handle))
    if not rows or rows[0] != COLUMNS:
        raise ListError(f"{path}: the first row must be {','.join(COLUMNS)}")
    for number, row in enumerate(rows[1:], start=2):
        if len(row) != len(COLUMNS):
            raise ListError(f"{path}:{number}: {len(row)} fields, expected {len(COLUMNS)}")
        checker, cover, build, required, reason = (field.strip() for field in row)
        if not checker or not cover or not build:
            raise ListError(f"{path}:{number}: checker, cover point and build must be given")
        if required not in REQUIRED:
            raise ListError(f"{path}:{number}: Required is '{required}', expected {', '.join(REQUIRED)}")
        if required != "yes" and not reason:
            raise ListError(f"{path}:{number}: {checker}.{cover} in {build} is not required and gives no reason")
        key = (checker, cover, build)
        if key in points:
            raise ListError(f"{path}:{number}: {checker}.{cover} in {build} is listed twice")
        points[key] = (required, reason)
    return points


def parse_key(key, where):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, separator, value = part.partition("\x02")
        if not separator:
            raise ListError(f"{where}: field '{part}' has no value")
        fields[name] = value
    return fields


def read_coverage(path):
    """Return {(checker, cover, build): hits} over the user points of a coverage file.

    The build is the top module of the simulation, the first name of the point's
    hierarchy, and the hits of every instance of a checker in that build are added.
    """
    hits = defaultdict(int)
    instances = defaultdict(set)
    with open(path, "rb") as handle:
        lines = handle.read().decode("utf-8", errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ListError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines, start=1):
        if line.startswith("#") or not line.strip():
            continue
        if not line.startswith("C '") or line.count("'") != 2:
            raise ListError(f"{path}:{number}: cannot parse '{line[:80]}'")
        _, key, count = line.split("'")
        try:
            count = int(count)
        except ValueError:
            raise ListError(f"{path}:{number}: count '{count.strip()}' is not a number") from None
        fields = parse_key(key, f"{path}:{number}")
        if fields.get("t") != "user":
            continue
        missing = [name for name in ("page", "o", "h") if not fields.get(name)]
        if missing:
            raise ListError(f"{path}:{number}: user point without {', '.join(missing)}")
        page = fields["page"]
        if not page.startswith(USER_PAGE):
            raise ListError(f"{path}:{number}: user point on page '{page}'")

        # Drop Verilator's parameter suffix from the module name
        checker = page[len(USER_PAGE) :].split("__", 1)[0]
        build = fields["h"].split(".", 1)[0]
        point = (checker, fields["o"], build)
        hits[point] += count
        instances[point].add((page, fields["h"]))
    return hits, instances


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", type=pathlib.Path, help="merged coverage file")
    parser.add_argument("--list", type=pathlib.Path, default=LIST, help="cover point list (CSV)")
    args = parser.parse_args()

    print(f"cover points: reading {args.list.name} and {args.coverage}", flush=True)
    try:
        listed = read_list(args.list)
        hits, instances = read_coverage(args.coverage)
    except (OSError, UnicodeDecodeError, ListError) as error:
        print(f"cover points: FAIL, {error}")
        return 1

    failures = []
    notes = []
    for point in sorted(set(hits) - set(listed)):
        failures.append("{}.{} in {} is not in the list".format(*point))
    for point, (required, reason) in sorted(listed.items()):
        name = "{}.{} in {}".format(*point)
        if point not in hits:
            failures.append(f"{name} is missing from the coverage data")
        elif required == "yes" and hits[point] == 0:
            failures.append(f"{name} was not hit")
        elif required == "no" and hits[point] > 0:
            failures.append(f"{name} is listed as unreachable but was hit {hits[point]} times")
        elif required == "open":
            notes.append(f"{name} is open and was hit {hits[point]} times: {reason}")
        if required == "elsewhere":
            others = [key for key, (other, _) in listed.items() if key[:2] == point[:2] and other == "yes"]
            if not others:
                failures.append(f"{name} is required elsewhere, but no build requires it")

    for build in sorted({build for _, _, build in listed}):
        rows = {point: required for point, (required, _) in listed.items() if point[2] == build}
        needed = [point for point, required in rows.items() if required == "yes"]
        reached = [point for point in needed if hits.get(point, 0) > 0]
        left_out = sum(1 for required in rows.values() if required == "no")
        elsewhere = sum(1 for required in rows.values() if required == "elsewhere")
        still_open = sum(1 for required in rows.values() if required == "open")
        print(
            f"cover points: {build}: {len(reached)} of {len(needed)} hit, {left_out} unreachable, "
            f"{elsewhere} required elsewhere, {still_open} open"
        )

    needed = [point for point, (required, _) in listed.items() if required == "yes"]
    reached = [point for point in needed if hits.get(point, 0) > 0]
    counts = {value: sum(1 for required, _ in listed.values() if required == value) for value in REQUIRED}
    instance_points = sum(len(paths) for paths in instances.values())
    print(
        f"cover points: {len(reached)} of {len(needed)} required points hit; {counts['no']} unreachable, "
        f"{counts['elsewhere']} required elsewhere and {counts['open']} open; {len(hits)} points by checker "
        f"and build, from {instance_points} checker instances in the data"
    )
    for note in notes:
        print(f"cover points: {note}")
    for failure in failures:
        print(f"cover points: {failure}")
    if failures:
        print(f"cover points: FAIL, {len(failures)} problems")
        return 1
    print("cover points: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
