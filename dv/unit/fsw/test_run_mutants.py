# =============================================================================
# test_run_mutants.py : verdict of the sequencer bug runner on set outcomes
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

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
