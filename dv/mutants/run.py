#!/usr/bin/env python3
"""Run the mutant table"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from xml.etree import ElementTree

from draw import TableError, locate, read_table

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROOFS = ROOT / "dv" / "mutants" / "equivalence"
CONTROLS = PROOFS / "controls.tsv"
WORK = ROOT / "build" / "mutants"
ROWS_REQUIRED = 30
MAX_WAIVERS = 2
MAX_JOBS = 6
TEST_SECONDS = 900
PROOF_SECONDS = 1800
PROOF_JOBS = 4
SLOW_TESTS = ("dv/tests/unit/test_kbest.py", "dv/tests/unit/test_qrd.py")

# Simulator output of an SVA assertion or checker $error that fired
ASSERTION_LINE = re.compile(r"^(?:\[\d+\] )?%(?:Error|Fatal): (\S+?):(\d+): Assertion failed in (\S+?):?(?:\s|$)",
                            re.MULTILINE)

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def apply(tree, row, old, new):
    """Replace the row's line in a copy; None when the old text is not on it"""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, dict(row, old=old))
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    return index + 1


def copy_tree(name):
    tree = WORK / name
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git", "__pycache__",
                                                              ".pytest_cache"))
    return tree


def descendants(pid):
    """Process IDs below pid, from the parent links in /proc"""
    children = {}
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    found, pending = [], [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def run_limited(command, cwd, seconds, log):
    """Run a command; None when the wall-clock limit stopped it"""
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT,
                                   env=test_environment())
        try:
            process.wait(timeout=seconds)
        except subprocess.TimeoutExpired:
            # Stop the whole tree, because eqy and cocotb start their own process groups
            for pid in [process.pid] + descendants(process.pid):
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            process.wait()
            output.write(f"\nrun.py: stopped after the {seconds} s limit\n")
            return None
    return process.returncode


def test_environment():
    env = dict(os.environ)
    env.pop("PMD_COVERAGE", None)
    env.pop("PMD_BUILD_ONLY", None)
    env.pop("PYTEST_ADDOPTS", None)

    # Keep the error limit of one, so that the first assertion stops the model
    env.pop("PMD_RAM_RESET_MONITOR", None)

    # Share the compiler cache of the main tree between the copies
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    return env


def collect(test_file):
    """Node IDs of a test file, handset functional tests first

    A mutant is killed as soon as one test fails, so the handset build runs
    first. The CPE build and the checker probes run only for a survivor
    that has neither a proof nor a waiver.
    """
    result = subprocess.run([sys.executable, "-m", "pytest", "--collect-only", "-q", "-o", "addopts=",
                             "-p", "no:cacheprovider", test_file], cwd=ROOT, capture_output=True,
                            text=True, env=test_environment())
    nodes = [line.strip() for line in result.stdout.splitlines() if "::" in line]
    if result.returncode != 0 or not nodes:
        raise RuntimeError(f"cannot collect {test_file}:\n{result.stdout}{result.stderr}")
    first, rest = [], []
    for node in nodes:
        name, _, parameters = node.partition("[")
        later = "checker" in name.split("::")[-1] or re.search(r"\bcpe\b", parameters)
        (rest if later else first).append(node)
    return first, rest


def classify(message, output):
    """Outcome of one failed test from its pytest message and captured output

    Only the test's own check, the cycle watchdog, an assertion reported by
    the simulator or a checker probe that did not raise kills. A crash on a
    signal, a build error and any other failure do not.
    """
    assertion = ASSERTION_LINE.search(output)
    if "DID NOT RAISE" in message:
        return "killed", "checker probe did not fire"
    if assertion:
        return "killed", f"assertion {assertion.group(3)} ({assertion.group(1)}:{assertion.group(2)})"
    if "cocotb tests failed:" in message:
        return "killed", "cocotb test failed"
    if "crashed on signal" in message:
        return "crashed", re.search(r"crashed on signal (\S+)", message).group(0)
    if re.search(r"build of \S+ failed|failed earlier in this session", message):
        return "no build", message.splitlines()[0][:200]
    return "unexplained", message.splitlines()[0][:200] if message else "no message"


def failed_test(report):
    """Node ID, message and captured output of the failed test of a JUnit report"""
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is None:
            continue
        path = case.get("file") or case.get("classname", "").replace(".", "/") + ".py"
        node = f"{path}::{case.get('name')}"
        output = "".join(part.text or "" for part in case.iter("system-out"))
        return node, problem.get("message") or "", output
    return None


def run_tests(tree, row, nodes, stage, attempt=1):
    """Run test nodes on the mutated copy, up to the first failure

    Returns the outcome (passed, killed, crashed, no build, unexplained or
    timed out), the node ID of the failed test and a detail.
    """
    name = f"{row['id']}-{stage.split()[0].lower()}" + (f"-{attempt}" if attempt > 1 else "")
    log, report = WORK / f"{name}.log", WORK / f"{name}.xml"
    report.unlink(missing_ok=True)
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-o", "addopts=", "-p", "no:cacheprovider",
               f"--junitxml={report}", "-o", "junit_logging=system-out", *nodes]
    code = run_limited(command, tree, TEST_SECONDS, log)
    if code is None:
        return "timed out", None, f"{stage} tests"
    if code == 0:
        return "passed", None, f"{stage} tests"

    # Judge the failed test by its own message and output
    failed = failed_test(report) if report.exists() else None
    if failed is None:
        return "unexplained", None, f"pytest exit {code} with no failed test, see {log.name}"
    node, message, output = failed
    outcome, detail = classify(message, output)
    return outcome, node, f"{node.split('::')[-1]}: {detail}"


def run_past_crashes(tree, row, nodes, stage):
    """Run test nodes, going on after each test that crashes the simulator

    A crash is no kill, so the nodes after it still run. A row whose tests
    only crash ends as crashed.
    """
    crashes = []
    while True:
        outcome, node, detail = run_tests(tree, row, nodes, stage, attempt=len(crashes) + 1)
        if outcome != "crashed":
            break
        crashes.append(detail)
        if node not in nodes:
            return "unexplained", f"crashed test {node} is not among the nodes run"
        nodes = nodes[nodes.index(node) + 1:]
        if not nodes:
            outcome = "passed"
            break
    if crashes and outcome == "passed":
        return "crashed", "; ".join(crashes)
    if crashes:
        return outcome, f"{detail}, after {'; '.join(crashes)}"
    return outcome, detail


def prove(row, tree, name):
    """Run the row's eqy proof between the tree and a changed copy

    Returns PASS, FAIL with a counterexample, timed out, or the reason for
    any other result.
    """
    work = WORK / f"{name}-eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(tree)
    script = PROOFS / f"{row['id']}.eqy"
    log = WORK / f"{name}-eqy.log"
    code = run_limited(["eqy", "-f", "-j", str(PROOF_JOBS), "-d", "proof", str(script)], work,
                       PROOF_SECONDS, log)
    if code is None:
        return "timed out"
    if "partitions not equivalent" in log.read_text(errors="replace"):
        return "FAIL"
    if code != 0 or not (work / "proof" / "PASS").exists():
        return f"no result (eqy exit {code})"

    # Accept sby results only, because the sat strategy passed a non-equivalent control
    for partition in sorted((work / "proof" / "strategies").iterdir()):
        strategies = sorted(path.name for path in partition.iterdir() if path.is_dir())
        if strategies != ["sby"]:
            return f"partition {partition.name} ran {', '.join(strategies)}"
    return "PASS"


def prove_with_control(row, tree, controls):
    """Prove the mutant equivalent, and show a counterexample for its control

    The control is another edit of the same unit that does change its
    outputs. A proof that passes the control as well tells nothing, so the
    control must end in a counterexample. Both run at once.
    """
    if row["id"] not in controls:
        return "unproved", f"no control in {CONTROLS.relative_to(ROOT)}"
    control = copy_tree(f"{row['id']}-control")
    line, old, new = controls[row["id"]]
    if apply(control, dict(row, line=line), old, new) is None:
        return "unproved", f"the control's old text is not on line {line}"
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        mutant_run = pool.submit(prove, row, tree, row["id"])
        control_run = pool.submit(prove, row, control, f"{row['id']}-control")
        result, control_result = mutant_run.result(), control_run.result()
    shutil.rmtree(control, ignore_errors=True)
    detail = f"proof {result}, control {control_result}"
    if "timed out" in (result, control_result):
        return "timed out", detail
    if result == "PASS" and control_result == "FAIL":
        return "proved", detail
    return "unproved", detail


def run_row(row, plans, controls, waived):
    """Apply one mutant to a copy, run its tests, then its proof if it survives"""
    start = time.monotonic()
    try:
        outcome, detail = judge_row(row, plans, controls, waived)
    except Exception as error:
        outcome, detail = "error", f"{type(error).__name__}: {error}"
    return row, outcome, detail, time.monotonic() - start


def judge_row(row, plans, controls, waived):
    tree = copy_tree(row["id"])
    if apply(tree, row, row["old"], row["new"]) is None:
        return "misplaced", f"old text is not on line {row['line']}"
    first, rest = plans[row["test"]]
    has_proof = (PROOFS / f"{row['id']}.eqy").exists()

    # A proof or a waiver decides a handset survivor, so its other tests are skipped
    outcome, detail = run_past_crashes(tree, row, first, "handset")
    if outcome in ("passed", "crashed") and rest and not has_proof and not waived:
        crashes = detail if outcome == "crashed" else None
        outcome, detail = run_past_crashes(tree, row, rest, "CPE and probe")
        if crashes and outcome == "passed":
            outcome, detail = "crashed", crashes
        elif crashes:
            detail = f"{detail}, after {crashes}"
    if outcome == "passed" and has_proof:
        outcome, detail = prove_with_control(row, tree, controls)
    elif outcome == "passed":
        outcome = "survived"
    shutil.rmtree(tree, ignore_errors=True)
    return outcome, detail


def read_waivers():
    return {row["id"]: row["reason"] for row in read_table(WAIVERS)}


def read_controls():
    return {row["id"]: (row["line"], row["old"], row["new"]) for row in read_table(CONTROLS)}


def misplaced_rows(rows, controls):
    """Rows and controls whose old text is not on their stated line"""
    found = []
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).exists() else []
        if locate(lines, row) is None:
            found.append(f"{row['id']} {row['file']}:{row['line']}")
        if row["id"] in controls:
            line, old, _ = controls[row["id"]]
            if locate(lines, dict(row, line=line, old=old)) is None:
                found.append(f"{row['id']} control {row['file']}:{line}")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=min(MAX_JOBS, os.cpu_count() or 1),
                        help=f"mutants run side by side (default: the CPU count, at most {MAX_JOBS})")
    parser.add_argument("--only", nargs="+", help="mutant IDs to run")
    parser.add_argument("--check", action="store_true",
                        help="check that each row's and control's old text is on its stated line, "
                        "and run nothing")
    args = parser.parse_args()

    try:
        rows, waivers, controls = read_table(TABLE), read_waivers(), read_controls()
    except TableError as error:
        print(f"mutants: FAIL, {error}")
        return 1
    failed = []
    if len(waivers) > MAX_WAIVERS:
        failed.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    if len(rows) < ROWS_REQUIRED:
        failed.append(f"{len(rows)} rows, {ROWS_REQUIRED} required")
    if args.only:
        unknown = sorted(set(args.only) - {row["id"] for row in rows})
        if unknown:
            print(f"mutants: FAIL, not in the table: {' '.join(unknown)}")
            return 1
        rows = [row for row in rows if row["id"] in args.only]

    # Check the stated lines only
    if args.check:
        misplaced = misplaced_rows(rows, controls)
        for entry in misplaced:
            say(f"mutants: FAIL, old text not on its line: {entry}")
        if misplaced:
            return 1
        say(f"mutants: PASS, the old text of {len(rows)} rows and their controls is on its line")
        return 0

    # Collect each test file once, on the unchanged tree
    plans = {}
    for test_file in sorted({row["test"] for row in rows}):
        plans[test_file] = collect(test_file)

    # Run the mutants side by side
    WORK.mkdir(parents=True, exist_ok=True)
    say(f"mutants: {len(rows)} mutants, {args.jobs} at a time, {TEST_SECONDS} s test limit, "
        f"{PROOF_SECONDS} s proof limit")
    say(f"{'id':<4} {'file':<28} {'kind':<8} {'outcome':<10} {'time':>6}  detail")
    started = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the rows that end in a proof or a waiver first, because they take longest,
        # then those of the slowest benches, so that none of them is left to the end
        ordered = sorted(rows, key=lambda row: (not ((PROOFS / f"{row['id']}.eqy").exists()
                                                      or row["id"] in waivers),
                                                 row["test"] not in SLOW_TESTS))
        futures = [pool.submit(run_row, row, plans, controls, row["id"] in waivers)
                   for row in ordered]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, detail, seconds = future.result()
            results.append((row, outcome, detail))
            place = f"{pathlib.Path(row['file']).name}:{row['line']}"
            say(f"{row['id']:<4} {place:<28} {row['kind']:<8} "
                f"{outcome:<10} {seconds:5.0f}s  {detail}")

    # Judge the outcomes
    for row, outcome, detail in sorted(results, key=lambda result: result[0]["id"]):
        waived = row["id"] in waivers
        if outcome in ("killed", "proved"):
            if waived:
                failed.append(f"{row['id']} is {outcome} but still waived")
        elif outcome in ("survived", "unproved", "crashed") and waived:
            say(f"mutants: {row['id']} {outcome}, waived: {waivers[row['id']]}")
        else:
            failed.append(f"{row['id']} {outcome} ({detail})")
    counts = {}
    for _, outcome, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    say("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
        + f", {time.monotonic() - started:.0f} s")
    if failed:
        for reason in failed:
            say(f"mutants: FAIL, {reason}")
        return 1
    say("mutants: PASS" + (f", {len(rows)} rows run" if args.only else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
