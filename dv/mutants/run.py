#!/usr/bin/env python3
"""Run the mutant table"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROOFS = ROOT / "dv" / "mutants" / "equivalence"
WORK = ROOT / "build" / "mutants"
MAX_WAIVERS = 2
PROOF_SECONDS = 1200
TEST_SECONDS = 1800


def read_rows():
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_waivers():
    if not WAIVERS.exists():
        return {}
    waivers = {}
    for line in WAIVERS.read_text().splitlines()[1:]:
        if line.strip():
            mutant, reason = line.split("\t", 1)
            waivers[mutant] = reason
    return waivers


def apply(tree, row):
    """Replace the drawn line in a copy; None when the line is gone"""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    index = min(matches, key=lambda found: abs(found + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def prove(row, tree):
    """Run the mutant's equivalence proof, if it has one, between the tree and its copy"""
    script = PROOFS / f"{row['id']}.eqy"
    if not script.exists():
        return False
    work = WORK / f"{row['id']}-eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir()
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(tree)
    print(f"mutants: {row['id']} survived its test, running {script.relative_to(ROOT)}", flush=True)

    # An unfinished or failed proof leaves the mutant a survivor
    try:
        result = subprocess.run(["eqy", "-f", "-d", "proof", str(script)], cwd=work,
                                capture_output=True, text=True, timeout=PROOF_SECONDS)
    except (OSError, subprocess.TimeoutExpired) as error:
        (WORK / f"{row['id']}-eqy.log").write_text(f"{error}\n")
        return False
    (WORK / f"{row['id']}-eqy.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and (work / "proof" / "PASS").exists()


def run_one(row):
    """Apply one mutant to a copy and run its test"""
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git", "__pycache__",
                                                              ".pytest_cache"))
    line = apply(tree, row)
    if line is None:
        return row, "gone", ""
    env = dict(os.environ)
    env.pop("PMD_COVERAGE", None)
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                 row["test"]], cwd=tree, env=env, capture_output=True, text=True,
                                timeout=TEST_SECONDS)
    except subprocess.TimeoutExpired as error:
        (WORK / f"{row['id']}.log").write_text(f"{error}\n")
        shutil.rmtree(tree, ignore_errors=True)
        return row, "timed out", ""
    log = result.stdout + result.stderr
    (WORK / f"{row['id']}.log").write_text(log)
    # A failing cocotb test, an assertion or the cycle watchdog kills; a build error does not
    ran = "cocotb tests failed" in log or "stopped:" in log or "stopped early" in log
    if result.returncode == 0:
        outcome = "equivalent" if prove(row, tree) else "survived"
    elif ran:
        outcome = "killed"
    else:
        outcome = "no build"
    shutil.rmtree(tree, ignore_errors=True)
    return row, outcome, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", nargs="*", help="mutant IDs to run")
    args = parser.parse_args()

    if not TABLE.exists():
        print("mutants: FAIL, no mutant table")
        return 1
    rows = read_rows()
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    waivers = read_waivers()
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: FAIL, {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1

    # Run the mutants side by side
    WORK.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {len(rows)} mutants, {args.jobs} at a time")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, _ in pool.map(run_one, rows):
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['kind']} {outcome}",
                  flush=True)
            results.append((row, outcome))

    # Judge the survivors
    failed = []
    for row, outcome in results:
        if outcome in ("survived", "timed out") and row["id"] in waivers:
            print(f"mutants: {row['id']} {outcome}, waived: {waivers[row['id']]}")
        elif outcome in ("survived", "timed out"):
            failed.append(row["id"])
    counts = {name: sum(1 for _, outcome in results if outcome == name)
              for name in ("killed", "equivalent", "survived", "timed out", "no build", "gone")}
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in counts.items()))
    if failed:
        print(f"mutants: FAIL, survivors without a waiver: {' '.join(failed)}")
        return 1
    print("mutants: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
