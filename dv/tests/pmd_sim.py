"""Verilator build and cocotb run helper."""

import fcntl
import hashlib
import json
import os
import re
import shutil
import signal
import sys
import zlib
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_runner

REPO_ROOT = Path(__file__).resolve().parents[2]
SIM_ROOT = REPO_ROOT / "build" / "sim"
LINT_WAIVERS = REPO_ROOT / "rtl" / "lint_waivers.vlt"

# Every build finds the headers of rtl/, because a test names only .sv files
RTL_INCLUDE_DIR = REPO_ROOT / "rtl"

# The simulator imports test modules through this process's sys.path
for _directory in (Path(__file__).resolve().parent, REPO_ROOT / "dv" / "model"):
    if str(_directory) not in sys.path:
        sys.path.insert(0, str(_directory))

# Keep the C++ build within the shared machine's budget.
BUILD_JOBS = 2
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# Compile through ccache where it is installed, so that the Verilator runtime,
# the same in every model, is compiled once per set of flags. The cache is in
# the build folder of the tree that runs the tests, unless CCACHE_DIR names one.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(REPO_ROOT / "build" / "ccache"))

# Statements in one generated C++ function at most
SPLIT_STATEMENTS = 2000

# Build the models and run no simulation, for the build pass of make test
BUILD_ONLY = os.environ.get("PMD_BUILD_ONLY") == "1"

# Count the use of every pmd_ram_1r1w in reset, for runs across seeds. The
# monitor is built into a model of its own, and the checkers print every error
# and run on, so that each instance is counted to the end of the run.
RAM_RESET_MONITOR = os.environ.get("PMD_RAM_RESET_MONITOR") == "1"
RAM_RESET_SOURCES = ["dv/sva/pmd_ram_reset_monitor.sv", "dv/sva/pmd_ram_reset_bind.sv"]
RAM_RESET_ERROR_LIMIT = 1000000

# Every RTL build of a top binds the checkers of this list, and a missing list fails
# the build. Gate-level runs leave them out, because they bind to RTL signals that a
# netlist does not keep, and make gate says so by setting PMD_WITHOUT_CHECKERS=1.
CHECKER_LIST = "dv/sva/pmd_sva.f"
WITHOUT_CHECKERS = os.environ.get("PMD_WITHOUT_CHECKERS") == "1"

# Gate-level builds: the ASAP7 cell models, which ship with the flow, and the
# testbench's own signals made public in place of every net of the netlist
GATE_CELL_MODELS = "$FLOW_HOME/platforms/asap7/verilog/stdcell"
GATE_CONTROL = REPO_ROOT / "dv" / "tests" / "gate" / "pmd_gate.vlt"
GATE_SEQUENTIAL_CELLS = REPO_ROOT / "dv" / "tests" / "gate" / "pmd_gate_cells.sv"


class KnownShortfall(AssertionError):
    """The one shortfall that a known_issue mark names, raised only by the check of that
    figure once every other check of the case has passed. Any other failure of a marked
    case fails the run."""


# Warnings switched off in simulation builds, mapped to their reasons. Lint
# runs -Wall on its own, so only warnings that are on by default count here.
SIMULATION_WAIVERS = {}


def _resolve(path, base):
    path = Path(os.path.expandvars(str(path)))
    return path if path.is_absolute() else (base / path)


def read_file_list(list_path):
    """Return (sources, include_dirs, defines) named by a .f file list.

    Paths are relative to the repository root. A line holds one path, an
    +incdir+ or +define+ option, or a nested -f list. Text after // is a
    comment.
    """
    list_path = _resolve(list_path, REPO_ROOT)
    sources, includes, defines = [], [], {}
    for number, raw in enumerate(list_path.read_text().splitlines(), start=1):
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            for directory in line[len("+incdir+"):].split("+"):
                if directory:
                    includes.append(_resolve(directory, REPO_ROOT))
        elif line.startswith("+define+"):
            for item in line[len("+define+"):].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value if value else 1
        elif line.startswith("-f ") or line.startswith("-F "):
            nested = read_file_list(line[3:].strip())
            sources += nested[0]
            includes += nested[1]
            defines.update(nested[2])
        elif line.startswith(("-", "+")):
            raise ValueError(f"{list_path}:{number}: unsupported option '{line}'")
        else:
            sources.append(_resolve(line, REPO_ROOT))
    return sources, includes, defines


def _expand_sources(entries):
    sources, includes, defines = [], [], {}
    for entry in entries:
        path = _resolve(entry, REPO_ROOT)
        if path.suffix == ".f":
            nested = read_file_list(path)
            sources += nested[0]
            includes += nested[1]
            defines.update(nested[2])
        else:
            sources.append(path)
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        raise FileNotFoundError("missing sources: " + ", ".join(missing))
    unique = list(dict.fromkeys(sources))
    return unique, list(dict.fromkeys(includes)), defines


class GateVerilator(cocotb_tools.runner.Verilator):
    """The cocotb Verilator runner without --public-flat-rw, which would keep every net
    of a netlist and make the build far larger."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def gate_sources(netlist):
    """The netlist, the ASAP7 combinational cell models, the sequential cells of
    dv/tests/gate and the project's macro models."""
    netlist = Path(netlist).resolve()
    if not netlist.is_file():
        raise FileNotFoundError(f"no netlist at {netlist}; run make synth first or set GATE_NETLIST")
    cells = _resolve(GATE_CELL_MODELS, REPO_ROOT)
    models = sorted(cells.glob("asap7sc7p5t_*.v"))
    if not models:
        raise FileNotFoundError(f"no ASAP7 cell models in {cells}; FLOW_HOME must point to the flow")

    # Take the flops, latches and clock gate from the project's file instead of the SEQ library
    models = [model for model in models if "_SEQ_" not in model.name] + [GATE_SEQUENTIAL_CELLS]
    return [GATE_CONTROL, netlist, *models, "dv/macros/pmd_macros.f"]


def checker_sources():
    """Return the checker list of an RTL build of a top; run() refuses PMD_WITHOUT_CHECKERS=1 there."""
    if not (REPO_ROOT / CHECKER_LIST).is_file():
        raise FileNotFoundError(f"{CHECKER_LIST} is missing; an RTL build of a top must bind every checker")
    return [CHECKER_LIST]


def default_seed(build_name):
    """Return the fixed seed of a build, or PMD_SEED when it is set."""
    if os.environ.get("PMD_SEED"):
        return int(os.environ["PMD_SEED"])
    return (zlib.crc32(build_name.encode()) & 0x7FFFFFFF) | 1


def _simulator_end(code):
    """How the simulator process ended, as a clause; None for status 0

    A negative status is the signal that stopped the process, because the
    runner starts the model itself and not through a shell.
    """
    if code == 0:
        return None
    if code < 0:
        try:
            name = signal.Signals(-code).name
        except ValueError:
            name = f"signal {-code}"
        return f"crashed on signal {name}"
    return f"exited with status {code}"


def _read_results(results_file, end):
    """Count the cocotb tests of a results file

    Returns the test count, the skipped count, the tests that failed their own
    check, the tests that the simulator ended and the tests that failed only on
    a KnownShortfall. cocotb reports the second kind as SimFailure, for example
    after an assertion stops the model.
    """
    if not results_file.is_file():
        raise AssertionError(
            f"no cocotb results in {results_file}; the simulator {end or 'exited with status 0'}"
        )
    tests = skipped = 0
    failures, ended, shortfalls = [], [], []
    for suite in ElementTree.parse(results_file).getroot().iter("testsuite"):
        for case in suite.iter("testcase"):
            tests += 1
            if case.find("skipped") is not None:
                skipped += 1
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            if problem is None:
                continue
            kind = problem.get("type")
            if kind == "SimFailure":
                ended.append(case.get("name"))
            elif kind == KnownShortfall.__name__:
                shortfalls.append((case.get("name"), problem.get("message")))
            else:
                failures.append(case.get("name"))
    return tests, skipped, failures, ended, shortfalls


def _run_name(testcase):
    """Name of one simulation run, unique within its build in one test session

    Runs of one build can go side by side on several workers, so each writes
    its own results and coverage files, named after the pytest test and the
    cocotb cases it runs.
    """
    cases = testcase if isinstance(testcase, (list, tuple)) else [testcase or "all"]
    current = os.environ.get("PYTEST_CURRENT_TEST", "")
    test = current.split("::")[-1].split("[")[0].split(" ")[0]
    run_name = "-".join([test] * bool(test) + [str(case) for case in cases])
    run_name = "".join(char if char.isalnum() or char in "-_" else "_" for char in run_name)

    # Keep the file name within the file system's 255-byte limit, because Verilator
    # cannot write a longer one and then hangs at the end of the run
    if len(run_name) > 80:
        digest = hashlib.sha1(run_name.encode()).hexdigest()[:12]
        run_name = f"{run_name[:60]}-{digest}"
    return run_name


def _build_once(runner, build, gate):
    """Build under a lock on the build folder, once per test session

    Workers of one session that need the same build wait for the first one,
    then run the model it made. A second configuration under the same build
    name in one session fails, because its build would replace the model while
    other workers run it. With PMD_BUILD_ONLY=1 the test is skipped after the
    build, and also at once when another worker holds the lock.
    """
    build_dir = build["build_dir"]
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    config = json.dumps({"gate": gate, **build}, default=str, sort_keys=True)
    session = os.environ.get("PYTEST_XDIST_TESTRUNUID")
    stamp = build_dir / "pmd_build.json"
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        if BUILD_ONLY:
            try:
                fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                pytest.skip(f"build only, {build_dir.name} is being built by another worker")
        else:
            fcntl.flock(lock, fcntl.LOCK_EX)
        built = json.loads(stamp.read_text()) if stamp.is_file() else {}
        if session and built.get("session") == session:
            if built.get("config") != config:
                raise RuntimeError(f"build {build_dir.name} is asked for with two configurations in one session")
            if built.get("failed"):
                raise RuntimeError(f"build {build_dir.name} failed earlier in this session, see its first test")
            print(f"pmd_sim: {build['hdl_toplevel']} already built in {build_dir} in this session", flush=True)

            # Give the runner its settings for the test run, with no build command
            runner._build_command = lambda: []
            runner.build(**build)
            return
        stamp.unlink(missing_ok=True)
        print(f"pmd_sim: building {build['hdl_toplevel']} in {build_dir}", flush=True)
        try:
            runner.build(**build)
        except (RuntimeError, SystemExit) as error:
            stamp.write_text(json.dumps({"session": session, "config": config, "failed": True}))
            raise RuntimeError(f"build of {build['hdl_toplevel']} failed: {error}") from error
        except BaseException:
            stamp.write_text(json.dumps({"session": session, "config": config, "failed": True}))
            raise
        stamp.write_text(json.dumps({"session": session, "config": config}))

        # Delete the precompiled headers, because they take 5 GB over the models of
        # one full run and nothing reads them once the model is linked
        for header in build_dir.glob("*.gch"):
            header.unlink()


def run(
    toplevel,
    sources,
    test_module,
    build_name=None,
    parameters=None,
    defines=None,
    includes=(),
    plusargs=(),
    testcase=None,
    seed=None,
    waves=False,
    extra_env=None,
    gate=False,
    build_args=(),
):
    """Build toplevel with Verilator and run the cocotb tests of test_module.

    sources holds .sv files and .f file lists, relative to the repository root.
    build_args are added to the usual Verilator options. gate marks a netlist
    build, in which only the testbench signals are public.
    The build goes to build/sim/<build_name>. Raises when a cocotb test fails,
    when the simulator ends a test or exits with a status other than 0, or when
    no test ran. The message leads with the first of these that applies, and a
    crash names its signal. KnownShortfall is raised only when every failure is
    that of a requested test on its known shortfall.
    """
    parameters = dict(parameters or {})
    build_name = build_name or toplevel

    # Take the checkers out of netlist builds only, and only by the switch of make gate
    if gate and not WITHOUT_CHECKERS:
        raise RuntimeError("a gate-level run leaves the checkers out only with PMD_WITHOUT_CHECKERS=1")
    if WITHOUT_CHECKERS and not gate:
        raise RuntimeError("PMD_WITHOUT_CHECKERS=1 is for gate-level runs; an RTL build binds every checker")
    if gate:
        print("pmd_sim: gate-level run, the checkers are left out (PMD_WITHOUT_CHECKERS=1)", flush=True)

    # Take the seed before the monitor renames the build, so that both models use it
    seed = default_seed(build_name) if seed is None else seed

    # Add the RAM reset monitor
    monitor = RAM_RESET_MONITOR and not gate
    if monitor:
        sources = [*sources, *RAM_RESET_SOURCES]
        build_name = f"{build_name}_reset_monitor"
    build_dir = SIM_ROOT / build_name
    coverage = os.environ.get("PMD_COVERAGE") == "1"

    source_files, include_dirs, list_defines = _expand_sources(sources)
    list_defines.update(defines or {})
    include_dirs += [_resolve(directory, REPO_ROOT) for directory in includes]
    if RTL_INCLUDE_DIR not in include_dirs:
        include_dirs.append(RTL_INCLUDE_DIR)
    if LINT_WAIVERS.is_file():
        source_files.insert(0, LINT_WAIVERS)

    extra_args = list(build_args)
    # Split long generated functions, because gcc takes minutes over the single
    # sampling and input functions of a top-level model that has its checkers
    build_args = [
        "-j",
        str(BUILD_JOBS),
        "--output-split-cfuncs",
        str(SPLIT_STATEMENTS),
        "--assert",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
    ]
    build_args += [f"-Wno-{code}" for code in SIMULATION_WAIVERS]
    build_args += extra_args
    if coverage:
        build_args += ["--coverage-line", "--coverage-user"]

    run_plusargs = [
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
    ]
    if monitor:
        run_plusargs.append(f"+verilator+error+limit+{RAM_RESET_ERROR_LIMIT}")
    run_name = _run_name(testcase)
    if coverage:
        run_plusargs.append(f"+verilator+coverage+file+{build_dir / f'coverage_{run_name}.dat'}")
    run_plusargs += list(plusargs)

    runner = GateVerilator() if gate else get_runner("verilator")
    build = dict(
        sources=source_files,
        includes=include_dirs,
        defines=list_defines,
        parameters=parameters,
        build_args=build_args,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=waves,
    )
    _build_once(runner, build, gate)
    if BUILD_ONLY:
        pytest.skip(f"build only, {build_dir.name} built")

    print(f"pmd_sim: running {test_module} on {toplevel}, seed {seed}", flush=True)
    results_file = build_dir / f"results_{run_name}.xml"
    if results_file.exists():
        results_file.unlink()
    # Hand the simulator an absolute path to the test module
    module_file = test_module.replace(".", "/") + ".py"
    module_dirs = [Path(entry).resolve() for entry in sys.path if (Path(entry) / module_file).is_file()]
    if not module_dirs:
        raise FileNotFoundError(f"test module {test_module} is not on sys.path")
    if str(module_dirs[0]) not in sys.path:
        sys.path.insert(0, str(module_dirs[0]))
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            testcase=testcase,
            seed=seed,
            plusargs=run_plusargs,
            extra_env=dict(extra_env or {}),
            waves=waves,
            build_dir=build_dir,
            results_xml=str(results_file),
        )
        end = runner_exit = None
    except SystemExit as stop:
        # The runner exits after failed tests of a model that ended with status 0
        end, runner_exit = None, stop.code
    except RuntimeError as error:
        runner_exit = None
        status = re.fullmatch(r"Command failed with return code: (-?\d+)", str(error))
        if status is None:
            raise AssertionError(f"simulation of {toplevel} stopped, and the runner gave no status: {error}") from error
        end = _simulator_end(int(status.group(1)))

    tests, skipped, failures, ended, shortfalls = _read_results(results_file, end)

    # Count a shortfall of a test not asked for by name as a failure. The runner also
    # runs every test whose name ends in a requested one, and COCOTB_TEST_FILTER
    # replaces the list.
    requested = set()
    if testcase is not None:
        requested = set(testcase.split(",") if isinstance(testcase, str) else testcase)
    failures += [name for name, _ in shortfalls if name not in requested]
    shortfalls = [(name, message) for name, message in shortfalls if name in requested]
    print(
        f"pmd_sim: {toplevel}: {tests} cocotb tests, {len(failures) + len(ended) + len(shortfalls)} failed, "
        f"{len(shortfalls)} of them on a known shortfall, {skipped} skipped"
        + (f", the simulator {end}" if end else ""),
        flush=True,
    )
    if failures:
        raise AssertionError(f"cocotb tests failed: {', '.join(failures + ended)}")
    if ended:
        raise AssertionError(
            f"simulation of {toplevel} ended early in cocotb tests {', '.join(ended)}; "
            f"the simulator {end or 'exited with status 0'}"
        )
    if end is not None:
        raise AssertionError(f"simulation of {toplevel} stopped after its cocotb tests; the simulator {end}")
    # The runner exits with status 1 after a failed test, so a known shortfall comes first
    if shortfalls and runner_exit in (None, 1):
        raise KnownShortfall("; ".join(f"{name}: {message}" for name, message in shortfalls))
    if runner_exit is not None:
        outcome = "failed only on a known shortfall" if shortfalls else "passed"
        raise AssertionError(
            f"the cocotb runner exited with status {runner_exit} after the tests of {toplevel} {outcome}"
        )
    if tests - skipped == 0:
        raise AssertionError(f"no cocotb test ran in {test_module}")
    return results_file
