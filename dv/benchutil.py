# =============================================================================
# benchutil.py : cocotb run and results check of every bench
# =============================================================================

import fcntl
import os
import re
import xml.etree.ElementTree as ElementTree
from pathlib import Path
from typing import NamedTuple

import cocotb_tools.runner
from cocotb_tools.runner import Verilator

LOG_TAIL = 40

# Every model is built with line, branch and cover-point counters. Each run
# writes coverage.dat into its own test folder, which make coverage merges.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


class BenchError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Results file
# -----------------------------------------------------------------------------
class KnownFailure(NamedTuple):
    """A case known to fail. It passes in CI only while its failure matches
    pattern, and reason is its entry in the known-issues list."""

    pattern: str
    reason: str


def read_results(results):
    """Every test case of a cocotb results file as (name, problems)."""
    path = Path(results)
    if not path.is_file():
        raise BenchError(f"no results file {path}")
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        raise BenchError(f"results file {path} cannot be parsed: {error}") from None
    cases = []
    for testcase in root.iter("testcase"):
        problems = []
        for child in testcase:
            if child.tag in ("failure", "error"):
                problems.append(f"{child.tag}: {child.get('message', '')}".rstrip(": "))
            elif child.tag == "skipped":
                problems.append(f"skipped: {child.get('message', '')}".rstrip(": "))
        cases.append((testcase.get("name", ""), problems))
    return cases


def log_tail(log):
    if log is None or not Path(log).is_file():
        return ""
    lines = Path(log).read_text(errors="replace").splitlines()
    return "\n".join(lines[-LOG_TAIL:])


def check_results(results, name, simulator_error=None, expect=None, log=None):
    """Raise BenchError unless the named test ran and every case passed.

    With expect, a regular expression, the run must instead have failed and
    the pattern must appear in a failure message or in the simulator log.
    """
    try:
        cases = read_results(results)
    except BenchError as error:
        detail = f" ({simulator_error})" if simulator_error else ""
        raise BenchError(f"{name}: {error}{detail}\n{log_tail(log)}") from None

    if not cases:
        raise BenchError(f"{name}: the results file holds no test case, nothing ran")
    names = [case for case, _ in cases]
    if name not in names:
        raise BenchError(f"{name}: not among the test cases that ran {names}")

    problems = [f"{case}: {text}" for case, found in cases for text in found]
    if simulator_error:
        problems.append(f"simulator: {simulator_error}")

    # Expected failure
    if expect is not None:
        if not problems:
            raise BenchError(f"{name}: passed, but a failure matching {expect!r} was expected")
        text = "\n".join(problems)
        if log is not None and Path(log).is_file():
            text += "\n" + Path(log).read_text(errors="replace")
        if not re.search(expect, text):
            raise BenchError(f"{name}: failed without {expect!r}\n" + "\n".join(problems) +
                             f"\n{log_tail(log)}")
        return

    if problems:
        raise BenchError("\n".join(problems) + (f"\n{log_tail(log)}" if log else ""))


# -----------------------------------------------------------------------------
# Model build
# -----------------------------------------------------------------------------
class BenchVerilator(Verilator):
    """Verilator runner of the benches.

    The stock runner marks every variable public and writable, which keeps
    Verilator from optimizing across them and makes a model several times
    slower. Unless a bench asks for every variable, its model shows only its
    ports and the signals that a Verilator control file among its sources
    marks public. A model already built in this test run is reused as it is.
    """

    def __init__(self, public=False):
        super().__init__()
        self.public = public
        self.reuse = False

    def _build_command(self):
        if self.reuse:
            return []
        commands = super()._build_command()
        if not self.public:
            for command in commands:
                while "--public-flat-rw" in command:
                    command.remove("--public-flat-rw")
        return commands


def build_once(simulator, build_dir, jobs=None, **options):
    """Build a model once per test run, whichever worker asks first.

    Workers share the build folder, so the build runs under a lock, and a
    stamp with the run's identity lets the other workers use it as it is.
    jobs, when given, sets the compile jobs of this build alone.
    """
    folder = Path(build_dir)
    folder.mkdir(parents=True, exist_ok=True)
    run_id = os.environ.get("PYTEST_XDIST_TESTRUNUID") or f"pid {os.getpid()}"
    stamp = folder / ".built"
    with open(folder / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        simulator.reuse = stamp.is_file() and stamp.read_text() == run_id
        if not simulator.reuse and stamp.exists():
            stamp.unlink()
        default_jobs = cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs or default_jobs
        try:
            simulator.build(build_dir=folder, always=True, **options)
        finally:
            cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = default_jobs
        stamp.write_text(run_id)
    return simulator


# -----------------------------------------------------------------------------
# One cocotb test
# -----------------------------------------------------------------------------
def run_case(runner, name, results, expect=None, log=None, **options):
    """Run one cocotb test through a cocotb runner and check its results.

    The runner leaves by SystemExit when a case fails and by RuntimeError when
    the simulator exits with an error, so both are caught here and judged
    from the results file together with the exit status.
    """
    results = Path(results)
    results.parent.mkdir(parents=True, exist_ok=True)
    if results.exists():
        results.unlink()
    simulator_error = None
    try:
        runner.test(testcase=name, results_xml=str(results.resolve()), log_file=log,
                    **options)
    except SystemExit as stop:
        if stop.code not in (0, None):
            simulator_error = f"runner exited with {stop.code}"
    except RuntimeError as error:
        simulator_error = str(error)

    # A failed case already explains the exit, so it is reported by itself
    if simulator_error and simulator_error.startswith("runner exited with 1"):
        try:
            if any(found for _, found in read_results(results)):
                simulator_error = None
        except BenchError:
            pass
    check_results(results, name, simulator_error, expect, log)
    return results


def read_file_list(path, root):
    """Sources and include folders of a Verilator-style file list, each
    line relative to the checkout at root."""
    assert path.is_file(), f"missing file list {path}"
    sources = []
    includes = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            includes.append(root / line[len("+incdir+"):])
        else:
            sources.append(root / line)
    missing = [str(source) for source in sources if not source.exists()]
    assert not missing, f"missing sources: {missing}"
    return sources, includes
