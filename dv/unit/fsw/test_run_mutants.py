# =============================================================================
# test_run_mutants.py : verdicts of the bug runners on set outcomes
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parents[1], HERE.parents[1] / "mutants"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import mutants  # noqa: E402
import release  # noqa: E402
import run_mutants  # noqa: E402

# Set pins, because the bench may have none pinned at a time
PIN = "test_fsw_dq_rules[test_pinned_first]"
OTHER_PINS = ["test_fsw_dq_rules[test_pinned_second]"]


@pytest.fixture(autouse=True)
def pins(monkeypatch):
    monkeypatch.setattr(run_mutants, "PINNED", {PIN, *OTHER_PINS})


def case(name, body=""):
    return f'<testcase classname="test_fsw" name="{name}" time="1.0">{body}</testcase>'


def failed(message):
    return f'<failure message="{message}">trace</failure>'


XFAIL = '<skipped type="pytest.xfail" message="pinned" />'
PIN_PASSED = failed("benchutil.BenchError: x: passed, but a failure matching 'y' was expected")
PIN_OTHER = failed("benchutil.BenchError: x: failed without 'y'")
UNPINNED = "test_fsw[test_switch_random]"


def judged(tmp_path, *cases):
    path = tmp_path / "cases.xml"
    pins = "".join(case(name, XFAIL) for name in OTHER_PINS)
    path.write_text(f'<testsuites><testsuite name="pytest">{"".join(cases)}{pins}'
                    "</testsuite></testsuites>")
    return run_mutants.judge(run_mutants.case_outcomes(path))


def test_pin_not_run(tmp_path):
    path = tmp_path / "cases.xml"
    path.write_text(f'<testsuites><testsuite name="pytest">{case(UNPINNED)}{case(PIN, XFAIL)}'
                    "</testsuite></testsuites>")
    result, deciding = run_mutants.judge(run_mutants.case_outcomes(path))
    assert result == "build error" and OTHER_PINS[0] in deciding


@pytest.mark.parametrize("cases, result", [
    ((case(UNPINNED), case(PIN, XFAIL)), "survived"),
    ((case(UNPINNED), case(PIN, PIN_PASSED)), "survived"),
    ((case(UNPINNED, failed("cycle 3: late")), case(PIN, XFAIL)), "killed"),
    ((case(UNPINNED, failed("cycle 3: late")), case(PIN, PIN_PASSED)), "killed"),
    ((case(UNPINNED), case(PIN, PIN_OTHER)), "killed"),
    ((case(UNPINNED, '<error message="setup" />'), case(PIN, XFAIL)), "build error"),
    ((case(UNPINNED, XFAIL), case(PIN, XFAIL)), "build error"),
    ((case(UNPINNED),), "build error"),
])
def test_verdict(tmp_path, cases, result):
    assert judged(tmp_path, *cases)[0] == result


def test_pin_passed_named(tmp_path):
    result, deciding = judged(tmp_path, case(UNPINNED), case(PIN, PIN_PASSED))
    assert result == "survived" and PIN in deciding


def test_no_outcomes(tmp_path):
    assert run_mutants.judge(run_mutants.case_outcomes(tmp_path / "none.xml"))[0] == \
        "build error"
    (tmp_path / "bad.xml").write_text("<testsuites><testsuite")
    assert run_mutants.judge(run_mutants.case_outcomes(tmp_path / "bad.xml"))[0] == \
        "build error"


# -----------------------------------------------------------------------------
# Release table: pins read from the unmodified run
# -----------------------------------------------------------------------------
NAMED = "dv/unit/fsw/test_fsw.py::test_fsw_dq_rules[pinned_rule]"
PLAIN = "dv/unit/fsw/test_fsw.py::test_fsw[test_switch_random]"
ROW = {"name": "no_such_mutant", "tests": f"{NAMED} {PLAIN}", "waiver": "-"}


def release_cases(tmp_path, named_body, plain_body=""):
    path = tmp_path / "cases.xml"
    cases = "".join(
        f'<testcase classname="dv.unit.fsw.test_fsw" name="{test.split("::")[1]}">'
        f"{body}</testcase>" for test, body in ((NAMED, named_body), (PLAIN, plain_body)))
    path.write_text(f'<testsuites><testsuite name="pytest">{cases}</testsuite></testsuites>')
    return mutants.case_outcomes(path, classname=True)


def test_node_case(tmp_path):
    names = [name for name, _, _ in release_cases(tmp_path, "")]
    assert names == [mutants.node_case(NAMED), mutants.node_case(PLAIN)]


@pytest.mark.parametrize("named, plain, result", [
    (XFAIL, "", ("passed", True)),
    ("", "", ("passed", False)),
    (PIN_PASSED, "", ("failed", False)),
    (XFAIL, failed("cycle 3: late"), ("failed", True)),
])
def test_release_baseline(tmp_path, named, plain, result):
    outcome, pinned = release.baseline_outcome(ROW["tests"].split(),
                                               release_cases(tmp_path, named, plain))
    assert (outcome, mutants.node_case(NAMED) in pinned) == result


@pytest.mark.parametrize("named, plain, result", [
    (XFAIL, "", "survived"),
    (PIN_PASSED, "", "survived"),
    (PIN_OTHER, "", "killed"),
    (XFAIL, failed("cycle 3: late"), "killed"),
    ('<error message="setup" />', "", "build error"),
])
def test_release_verdict_pinned(tmp_path, named, plain, result):
    (tmp_path / "pytest.log").write_text("")
    cases = release_cases(tmp_path, named, plain)
    pinned = {mutants.node_case(NAMED)}
    assert release.verdict(ROW, cases, pinned, tmp_path)[0] == result


def test_release_verdict_unpinned(tmp_path):
    (tmp_path / "pytest.log").write_text("")
    cases = release_cases(tmp_path, failed("cycle 3: late"))
    assert release.verdict(ROW, cases, set(), tmp_path)[0] == "killed"
    cases = release_cases(tmp_path, XFAIL)
    assert release.verdict(ROW, cases, set(), tmp_path)[0] == "build error"


def test_release_named_case_missing(tmp_path):
    (tmp_path / "pytest.log").write_text("")
    cases = release_cases(tmp_path, "")[1:]
    assert release.verdict(ROW, cases, set(), tmp_path)[0] == "build error"


@pytest.mark.parametrize("out, status, result", [
    ("E   ERROR at setup of test_fsw\n1 error in 3.0s", 1, "build error"),
    ("no summary", 1, "build error"),
    ("1 failed, 1 xfailed in 3.0s", 1, None),
    ("1 passed, 1 xfailed in 3.0s", 0, None),
    ("1 passed in 3.0s", 2, "build error"),
    ("", None, "time-out"),
])
def test_run_failure(out, status, result):
    assert mutants.run_failure(out, status) == result
