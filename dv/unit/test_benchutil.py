# =============================================================================
# test_benchutil.py : results check against hand-written results files
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from benchutil import BenchError, check_results, run_case  # noqa: E402

PASSED = '<testcase name="{name}" classname="cases" time="0.1"/>'
FAILED = ('<testcase name="{name}" classname="cases" time="0.1">'
          '<failure message="AssertionError: value 3 != 4"/></testcase>')
ERRORED = ('<testcase name="{name}" classname="cases" time="0.1">'
           '<error message="SimFailure: simulator shut down"/></testcase>')
SKIPPED = ('<testcase name="{name}" classname="cases" time="0.1">'
           '<skipped message="not run"/></testcase>')


def results_file(folder, *cases):
    body = "".join(case for case in cases)
    path = folder / "results.xml"
    path.write_text(f'<testsuites><testsuite name="all" tests="{len(cases)}">{body}'
                    "</testsuite></testsuites>")
    return path


def test_passing_case(tmp_path):
    check_results(results_file(tmp_path, PASSED.format(name="one")), "one")


@pytest.mark.parametrize("cases, text", [
    ((), "nothing ran"),
    ((PASSED.format(name="other"),), "not among"),
    ((FAILED.format(name="one"),), "value 3 != 4"),
    ((ERRORED.format(name="one"),), "SimFailure"),
    ((SKIPPED.format(name="one"),), "skipped"),
    ((PASSED.format(name="one"), FAILED.format(name="two")), "two: failure"),
])
def test_bad_results(tmp_path, cases, text):
    with pytest.raises(BenchError, match=text):
        check_results(results_file(tmp_path, *cases), "one")


def test_missing_and_unparsable(tmp_path):
    with pytest.raises(BenchError, match="no results file"):
        check_results(tmp_path / "results.xml", "one")
    broken = tmp_path / "broken.xml"
    broken.write_text("<testsuites><testsuite>")
    with pytest.raises(BenchError, match="cannot be parsed"):
        check_results(broken, "one")


def test_simulator_error_fails_a_passing_case(tmp_path):
    with pytest.raises(BenchError, match="simulator: exit 134"):
        check_results(results_file(tmp_path, PASSED.format(name="one")), "one",
                      simulator_error="exit 134")


def test_expected_failure(tmp_path):
    log = tmp_path / "sim.log"
    log.write_text("%Error: pdm_rdret_checker.sv:23: Assertion failed in a_track_push_not_full\n")
    check_results(results_file(tmp_path, ERRORED.format(name="one")), "one",
                  expect="a_track_push_not_full", log=log)
    with pytest.raises(BenchError, match="was expected"):
        check_results(results_file(tmp_path, PASSED.format(name="one")), "one",
                      expect="a_track_push_not_full", log=log)
    log.write_text("%Error: another checker\n")
    with pytest.raises(BenchError, match="failed without"):
        check_results(results_file(tmp_path, ERRORED.format(name="one")), "one",
                      expect="a_track_push_not_full", log=log)


class CrashingRunner:
    def __init__(self, folder, cases, error):
        self.folder = folder
        self.cases = cases
        self.error = error

    def test(self, **options):
        if self.cases is not None:
            results_file(self.folder, *self.cases)
        raise self.error


def test_run_case_exits(tmp_path):
    passed = (PASSED.format(name="one"),)
    with pytest.raises(BenchError, match="Command failed"):
        run_case(CrashingRunner(tmp_path, passed, RuntimeError("Command failed with return code: 134")),
                 "one", tmp_path / "results.xml")
    with pytest.raises(BenchError, match="no results file"):
        run_case(CrashingRunner(tmp_path, None, SystemExit(1)), "one", tmp_path / "results.xml")
    with pytest.raises(BenchError, match="value 3 != 4"):
        run_case(CrashingRunner(tmp_path, (FAILED.format(name="one"),), SystemExit(1)),
                 "one", tmp_path / "results.xml")
    with pytest.raises(BenchError, match="runner exited with 1"):
        run_case(CrashingRunner(tmp_path, passed, SystemExit(1)), "one", tmp_path / "results.xml")
