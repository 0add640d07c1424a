#!/usr/bin/env python3
# =============================================================================
# release.py : runner of the release mutant table
# =============================================================================
"""Every mutant of table.tsv is a deliberate test bug. It is applied to its
own copy of the tree under the build folder, never to the product, and run
against the tests named in its row. The old text is found by content in the
file of its row and must occur there exactly once. A text that is not found
is an error of the table and fails the run. A named case pinned as a known
failure is judged by its outcome: it kills the mutant when it fails in
another way than its pin."""

import argparse
import os
import re
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

import draw  # noqa: E402
import mutants  # noqa: E402

TABLE = HERE / "table.tsv"
DRAWS = [HERE / name for _, _, _, _, name in draw.DRAWS.values()]
PROOFS = HERE / "proofs"
COLUMNS = ["name", "unit", "kind", "drawn", "file", "old", "new", "tests", "waiver", "result"]
MAX_WAIVED = 2
TIMEOUT = 900

# The copy holds everything a bench or proof reads.
PARTS = ("rtl", "dv", "pytest.ini")

# Outcomes that pass, and every outcome in the order of the counts
PASSING = ("killed", "proved", "waived")
OUTCOMES = ("killed", "survived", "proved", "waived", "not applied", "build error", "time-out",
            "baseline failed")


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def unescape(text):
    return re.sub(r"\\(.)", lambda m: {"n": "\n", "t": "\t", "\\": "\\"}[m.group(1)], text)


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t").replace("\n", "\\n")


def read_table(path=TABLE):
    """Rows of the table. Lines of # before the header are its notes."""
    lines = path.read_text().splitlines()
    notes = [line for line in lines if line.startswith("#")]
    lines = [line for line in lines if not line.startswith("#")]
    header = lines[0].split("\t")
    if header != COLUMNS:
        sys.exit(f"{path}: columns {header}, expected {COLUMNS}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, fields))
        row["old"] = unescape(row["old"])
        row["new"] = unescape(row["new"])
        rows.append(row)
    return rows, notes


def write_table(rows, notes, path=TABLE):
    out = notes + ["\t".join(COLUMNS)]
    for row in rows:
        fields = dict(row, old=escape(row["old"]), new=escape(row["new"]))
        out.append("\t".join(fields[column] for column in COLUMNS))
    path.write_text("\n".join(out) + "\n")


def check_table(rows):
    """Problems of the table against the draw and the waiver limit."""
    drawn = {}
    problems = []
    for path in DRAWS:
        for line in path.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            unit, kind, place, _ = line.split("\t", 3)
            if place in drawn:
                problems.append(f"{place} is drawn twice")
            drawn[place] = (unit, kind)
    places = [row["drawn"] for row in rows]
    if sorted(places) != sorted(drawn):
        problems.append("the drawn lines of the table differ from the draws")
    for row in rows:
        if drawn.get(row["drawn"]) != (row["unit"], row["kind"]):
            problems.append(f"{row['name']}: unit or kind differs from its draw")
        if row["old"] == row["new"]:
            problems.append(f"{row['name']}: new text equals old text")
        if row["tests"] in ("", "-"):
            problems.append(f"{row['name']}: no test named")
        found = occurrences(ROOT, row["file"], row["old"])
        if found != 1:
            problems.append(f"{row['name']}: old text found {found} times in {row['file']}, "
                            f"expected once: {row['old']!r}")
    waived = [row["name"] for row in rows if row["waiver"] not in ("", "-")]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} mutants waived, at most {MAX_WAIVED}: {waived}")
    return problems


def text_pattern(old):
    return re.compile(r"\s+".join(re.escape(word) for word in old.split()))


def occurrences(work, path, old):
    target = work / path
    if not target.is_file():
        return 0
    return len(text_pattern(old).findall(target.read_text()))


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def pytest_command(tests, junit):
    return [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
            f"--junitxml={junit}"] + tests.split()


def bench_of(test):
    """The unit bench folder of a pytest node id."""
    return Path(test.split("::")[0]).parent.name


def run_tests(work, tests):
    """Runs the named tests in work. Returns a time-out or a build error and
    no cases, or None and the outcome of every case."""
    junit = work / "cases.xml"
    status, out = mutants.run_command(work, pytest_command(" ".join(tests), junit),
                                      {"PDM_BUILD_DIR": str(work / "build")}, TIMEOUT)
    (work / "pytest.log").write_text(out)
    failure = mutants.run_failure(out, status)
    cases = None if failure else mutants.case_outcomes(junit, classname=True)
    if not failure and cases is None:
        failure = "build error"
    return failure, cases


def baseline_outcome(tests, cases):
    """passed when every named test ran and passed or failed as pinned, or
    failed, and the cases that failed as pinned."""
    outcomes = {name: outcome for name, outcome, _ in cases}
    pinned = {name for name, outcome in outcomes.items() if outcome == "xfailed"}
    ran = set(outcomes) == {mutants.node_case(test) for test in tests}
    if ran and set(outcomes.values()) <= {"passed", "xfailed"}:
        return "passed", pinned
    return "failed", pinned


def run_baseline(bench, tests, work):
    """The named tests of one bench on an unmodified copy."""
    start = time.time()
    mutants.copy_tree(work, PARTS)
    failure, cases = run_tests(work, tests)
    outcome, pinned = (failure, set()) if failure else baseline_outcome(tests, cases)
    return bench, outcome, pinned, time.time() - start


def run_mutant(row, work):
    """One mutant on its own copy. Returns not applied, a time-out or a build
    error with its detail, or None and the outcome of every case."""
    start = time.time()
    mutants.copy_tree(work, PARTS)
    if mutants.apply_by_content(work, [row["file"]], row["old"], row["new"]) is None:
        found = occurrences(work, row["file"], row["old"])
        return "not applied", f"old text found {found} times in {row['file']}", None, \
            time.time() - start
    failure, cases = run_tests(work, row["tests"].split())
    return failure, "", cases, time.time() - start


def verdict(row, cases, pinned, work):
    """killed or survived by the outcome of every named case, with the cases
    pinned on the unmodified tree, then the proof or waiver of a survivor."""
    start = time.time()
    required = [mutants.node_case(test) for test in row["tests"].split()]
    outcome, detail = mutants.judge_cases(cases, pinned, required)
    detail = re.sub(r"[\w.]+::", "", detail)
    if outcome == "killed":
        cause = first_assertion(work / "pytest.log")
        detail += f" ({cause})" if cause else ""
    elif outcome == "survived":
        proof = PROOFS / f"{row['name']}.eqy"
        if proof.is_file():
            outcome, detail = run_proof(row, work, proof)
        elif row["waiver"] not in ("", "-"):
            outcome, detail = "waived", row["waiver"]
    return outcome, detail, time.time() - start


def first_assertion(log):
    """The first assertion that failed in a run's log, or an empty text."""
    for line in log.read_text(errors="replace").splitlines():
        match = re.search(r"Assertion failed in \S*\.(\w+):", line)
        if match:
            return match.group(1)
    return ""


def run_proof(row, work, proof):
    """Equivalence of the mutated copy with the product by eqy. Only a
    finished run that reports every partition equivalent is a proof."""
    config = proof.read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(work))
    script = work / "proof.eqy"
    script.write_text(config)
    status, out = mutants.run_command(work, ["eqy", "-f", "-d", str(work / "eqy"), str(script)],
                                      {"TMPDIR": "/tmp"}, TIMEOUT)
    (work / "eqy.log").write_text(out)
    if status == 0 and "Successfully proved designs equivalent" in out:
        return "proved", f"eqy {proof.name}"
    return "survived", f"eqy {proof.name} did not prove equivalence"


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def report(rows, results, baselines, elapsed):
    print("Release mutants: deliberate test bugs, each applied to a copy of the tree")
    print()
    print(f"{'Mutant':28} {'Unit':8} {'Kind':8} {'Result':16} {'Time':>6}  Detail")
    for row in rows:
        outcome, detail, seconds = results[row["name"]]
        print(f"{row['name']:28} {row['unit']:8} {row['kind']:8} {outcome:16} "
              f"{seconds:5.0f}s  {detail}")
    print()
    for bench, outcome, _, seconds in baselines:
        print(f"Unmodified {bench:8} bench {outcome:16} {seconds:5.0f}s")
    print()
    counts = {outcome: 0 for outcome in OUTCOMES}
    for outcome, _, _ in results.values():
        counts[outcome] += 1
    print(", ".join(f"{outcome} {count}" for outcome, count in counts.items()))
    print(f"{len(rows)} mutants in {elapsed:.0f} s")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="", help="comma-separated mutant names")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--record", action="store_true",
                        help="write the results into the result column of table.tsv")
    args = parser.parse_args()

    rows, notes = read_table()
    problems = check_table(rows)
    for problem in problems:
        print(f"ERROR table: {problem}", file=sys.stderr)
    chosen = [row for row in rows if not args.only or row["name"] in args.only.split(",")]
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Every named test runs once unmodified beside the mutants, one copy per bench
    bench_tests = {}
    for row in chosen:
        for test in row["tests"].split():
            tests = bench_tests.setdefault(bench_of(test), [])
            if test not in tests:
                tests.append(test)

    # The scheduler bench builds longest, so its runs start first
    def cost(bench):
        return 0 if bench == "sched" else 1

    order = sorted(chosen, key=lambda row: cost(bench_of(row["tests"].split()[0])))
    bench_tests = dict(sorted(bench_tests.items(), key=lambda item: cost(item[0])))

    start = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline_jobs = [pool.submit(run_baseline, bench, tests, out / f"baseline_{bench}")
                         for bench, tests in bench_tests.items()]
        mutant_jobs = {row["name"]: pool.submit(run_mutant, row, out / row["name"])
                       for row in order}
        baselines = [job.result() for job in baseline_jobs]
        runs = {name: job.result() for name, job in mutant_jobs.items()}

        # Verdicts once the pinned cases of the unmodified tree are known
        pinned = set().union(*(found for _, _, found, _ in baselines))
        results = {}
        verdicts = {}
        for row in order:
            failure, detail, cases, seconds = runs[row["name"]]
            if failure:
                results[row["name"]] = (failure, detail, seconds)
            else:
                verdicts[row["name"]] = pool.submit(verdict, row, cases, pinned,
                                                    out / row["name"])
        for name, job in verdicts.items():
            outcome, detail, seconds = job.result()
            results[name] = (outcome, detail, runs[name][3] + seconds)
    elapsed = time.time() - start

    # A kill on a bench whose tests fail unmodified shows nothing
    failed_benches = {bench for bench, outcome, _, _ in baselines if outcome != "passed"}
    for row in chosen:
        benches = {bench_of(test) for test in row["tests"].split()}
        if benches & failed_benches and results[row["name"]][0] == "killed":
            results[row["name"]] = ("baseline failed",) + results[row["name"]][1:]

    counts = report(chosen, results, baselines, elapsed)
    if args.record:
        for row in rows:
            if row["name"] in results:
                row["result"] = results[row["name"]][0]
        write_table(rows, notes)
    failing = sum(count for outcome, count in counts.items() if outcome not in PASSING)
    for problem in problems:
        print(f"ERROR table: {problem}")
    if failing or problems or failed_benches:
        print(f"FAIL: {failing} mutants neither killed, proved nor waived, "
              f"{len(problems)} table errors, {len(failed_benches)} benches failing unmodified")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
