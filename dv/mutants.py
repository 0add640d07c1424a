# =============================================================================
# mutants.py : shared runner of deliberate test bugs
# =============================================================================
"""A mutant is a deliberate test bug applied to a copy of the tree under the
build folder, never to the product. It is killed when its unit suite fails on
it through an assertion, a testbench check or the cycle watchdog. A build
error or a mutant whose old text is not found once is no kill. Where a suite
holds cases pinned as known failures, the verdict is taken case by case."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]


def first_failure(out):
    """Names the failing tests and the first assertion or testbench check."""
    failed = [line.split("[")[1].split("]")[0] for line in out.splitlines()
              if line.startswith("FAILED") and "[" in line]
    cause = ""
    for line in out.splitlines():
        match = re.search(r"Assertion failed in \S*\.(\w+):", line) or re.search(r"'(a_\w+)'", line)
        if match:
            cause = match.group(1)
            break
        if (line.startswith("E  ") or "ERROR    cocotb" in line) and "cycle" in line:
            cause = "testbench: " + line.split("cycle", 1)[1].split(":", 1)[-1].strip()[:60]
            break
        if "watchdog" in line:
            cause = "cycle watchdog"
            break
    return ", ".join(failed) + (f" ({cause})" if cause else "")


def classify(out, returncode):
    if "ERROR at setup" in out or "ERROR collecting" in out:
        return "build error", ""
    if returncode == 0:
        return "survived", ""
    return "killed", first_failure(out)


def run_mutant(mutant, work, parts, command, env_extra):
    """Copies the parts of the tree into work, applies the mutant there and
    runs the command in it."""
    name, path, old, new, _ = mutant
    if work.exists():
        shutil.rmtree(work)
    for part in parts:
        shutil.copytree(ROOT / part, work / part)
    shutil.copy2(ROOT / "dv" / "benchutil.py", work / "dv" / "benchutil.py")
    target = work / path
    text = target.read_text()
    if text.count(old) != 1:
        return name, "not applied", ""
    target.write_text(text.replace(old, new))
    env = dict(os.environ, **env_extra)
    proc = subprocess.run(command, cwd=work, env=env, capture_output=True, text=True,
                          timeout=3600)
    out = proc.stdout + proc.stderr
    (work / "pytest.log").write_text(out)
    return (name,) + classify(out, proc.returncode)


# -----------------------------------------------------------------------------
# Copies, content search and pytest outcomes
# -----------------------------------------------------------------------------
COPY_IGNORE = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results.xml")


def copy_tree(work, parts):
    """A fresh copy of the named files and folders of the tree in work."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in parts:
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, work / part, ignore=COPY_IGNORE)
        else:
            (work / part).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, work / part)


def apply_by_content(work, files, old, new):
    """Replaces old by new in the one file of files (paths relative to work)
    that holds it. Returns that file, or None unless old occurs exactly once
    across all of them.

    Runs of white space match any run of white space, so the text still
    applies after it is moved into another module or aligned again."""
    pattern = re.compile(r"\s+".join(re.escape(word) for word in old.split()))
    found = []
    for path in files:
        text = (work / path).read_text()
        found += [(path, text, match) for match in pattern.finditer(text)]
    if len(found) != 1:
        return None
    path, text, match = found[0]
    (work / path).write_text(text[:match.start()] + new.strip() + text[match.end():])
    return path


def run_command(work, command, env_extra, timeout):
    """Runs command in work with the PDM_ settings of this process removed,
    so that the copy builds and runs on its own. Returns the exit status, or
    None after a wall-clock time-out, and the output."""
    env = {key: value for key, value in os.environ.items() if not key.startswith("PDM_")}
    env.update(env_extra)
    try:
        proc = subprocess.run(command, cwd=work, env=env, capture_output=True, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired as stop:
        out = (stop.stdout or b"").decode(errors="replace") if isinstance(stop.stdout, bytes) \
            else (stop.stdout or "")
        return None, out
    return proc.returncode, proc.stdout + proc.stderr


def pytest_counts(out):
    """Counts of the last pytest summary line, or None without one."""
    lines = [line for line in out.splitlines()
             if re.search(r"\b(passed|failed|error|errors|no tests ran)\b", line)
             and re.search(r"\bin [0-9.]+s\b", line)]
    if not lines:
        return None
    counts = {}
    for number, word in re.findall(r"(\d+) (passed|failed|errors?|skipped|xfailed|xpassed|"
                                   r"deselected|warnings?)", lines[-1]):
        counts[word.rstrip("s") if word.startswith(("error", "warning")) else word] = \
            int(number)
    return counts


def run_failure(out, returncode):
    """time-out or build error of a pytest run, or None when its cases can be
    judged. A run without a summary, with an error or with an exit status
    other than passed or failed is a build error."""
    if returncode is None:
        return "time-out"
    counts = pytest_counts(out)
    if counts is None or counts.get("error") or "ERROR at setup" in out \
            or "ERROR collecting" in out or returncode not in (0, 1):
        return "build error"
    return None


# -----------------------------------------------------------------------------
# Verdict from the outcome of every case
# -----------------------------------------------------------------------------
# Text of the bench check that a pinned case did not fail
PIN_PASSED = re.compile(r"passed, but a failure matching .* was expected")


def node_case(node):
    """The case name that case_outcomes gives a pytest node id with its
    classname."""
    parts = node.split("::")
    module = parts[0].removesuffix(".py").replace("/", ".")
    return ".".join([module] + parts[1:-1]) + "::" + parts[-1]


def case_outcomes(junit, classname=False):
    """(case, outcome, message) of every case of a pytest JUnit file, with
    outcome passed, failed, error, xfailed or skipped, or None without it.
    With classname the case is named as node_case names it."""
    if not junit.is_file():
        return None
    try:
        root = ElementTree.parse(junit).getroot()
    except ElementTree.ParseError:
        return None
    cases = []
    for case in root.iter("testcase"):
        outcome, message = "passed", ""
        for child in case:
            if child.tag in ("failure", "error"):
                outcome, message = ("failed" if child.tag == "failure" else "error",
                                    child.get("message", "") or (child.text or ""))
                break
            if child.tag == "skipped":
                outcome = "xfailed" if child.get("type") == "pytest.xfail" else "skipped"
                message = child.get("message", "")
        name = case.get("name", "")
        if classname:
            name = f"{case.get('classname', '')}::{name}"
        cases.append((name, outcome, message))
    return cases


def judge_cases(cases, pinned, required=()):
    """killed, survived or build error, and the cases that decide it.

    A case that fails kills the mutant, unless it is pinned as a known
    failure and failed only because it passed. A pinned case that fails as
    pinned (xfailed) or passes catches nothing. Every pinned and required
    case must have run, and none may end in an error, a skip or an xfail
    that is not pinned."""
    if not cases:
        return "build error", "no case outcomes"
    pinned = set(pinned)
    names = {name for name, _, _ in cases}
    missing = sorted((pinned | set(required)) - names)
    broken = [name for name, outcome, _ in cases if outcome in ("error", "skipped")]
    if missing or broken:
        return "build error", ", ".join(broken + [f"{name} not run" for name in missing])
    unexpected = [name for name, outcome, _ in cases
                  if outcome == "xfailed" and name not in pinned]
    if unexpected:
        return "build error", ", ".join(f"{name} xfailed unpinned" for name in unexpected)

    kills, pins_passed = [], []
    for name, outcome, message in cases:
        if outcome != "failed":
            continue
        if name in pinned and PIN_PASSED.search(message):
            pins_passed.append(name)
        else:
            first = message.strip().splitlines()[0] if message.strip() else ""
            first = re.sub(r"^\S*BenchError: \S+: (failure: )?", "", first)[:60]
            kills.append(f"{name} ({first})" if first else name)
    note = f"; pinned cases passed: {', '.join(pins_passed)}" if pins_passed else ""
    if kills:
        return "killed", ", ".join(kills[:3]) + (f" and {len(kills) - 3} more"
                                                 if len(kills) > 3 else "") + note
    return "survived", note.lstrip("; ")


def main(mutants, run_one, default_out, jobs=2):
    """Runs the chosen mutants, prints their table and fails unless every one
    is killed. run_one(mutant, work, tests) returns (name, result, tests)."""
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=jobs)
    parser.add_argument("--only", default="")
    parser.add_argument("--tests", default="")
    parser.add_argument("--out", default=default_out)
    parser.add_argument("--table", action="store_true", help="summarize existing logs only")
    args = parser.parse_args()
    jobs_root = Path(args.out).resolve()
    jobs_root.mkdir(parents=True, exist_ok=True)
    chosen = [m for m in mutants if not args.only or m[0] in args.only.split(",")]
    if args.table:
        results = []
        for mutant in chosen:
            log = jobs_root / mutant[0] / "pytest.log"
            if log.exists():
                out = log.read_text()
                returncode = 0 if " passed" in out and "failed" not in out else 1
                results.append((mutant[0],) + classify(out, returncode))
            else:
                results.append((mutant[0], "not run", ""))
    else:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(
                lambda m: run_one(m, jobs_root / m[0], args.tests), chosen))
    print("| Deliberate test bug | Effect | Result | Failing tests |")
    print("|---|---|---|---|")
    for (name, _, _, _, effect), (_, result, failed) in zip(chosen, results):
        print(f"| {name} | {effect} | {result} | {failed} |")
    return 0 if all(r[1] == "killed" for r in results) else 1


if __name__ == "__main__":
    sys.exit("run the run_mutants.py of a unit bench")
