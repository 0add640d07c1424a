#!/usr/bin/env python3
# =============================================================================
# release.py : runner of the release mutant table
# =============================================================================
"""Every mutant of table.tsv is a deliberate test bug. It is applied to its
own copy of the tree under the build folder, never to the product, and run
against the tests named in its row. The old text is found by content in the
file of its row and must occur there exactly once. A text that is not found
is an error of the table and fails the run."""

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
def pytest_command(tests):
    return [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider"] + tests.split()


def bench_of(test):
    """The unit bench folder of a pytest node id."""
    return Path(test.split("::")[0]).parent.name


def run_baseline(bench, tests, work):
    """The named tests of one bench on an unmodified copy."""
    start = time.time()
    mutants.copy_tree(work, PARTS)
    status, out = mutants.run_command(work, pytest_command(" ".join(tests)),
                                      {"PDM_BUILD_DIR": str(work / "build")}, TIMEOUT)
    (work / "pytest.log").write_text(out)
    outcome = mutants.pytest_outcome(out, status, len(tests))
    named = {"survived": "passed", "killed": "failed"}
    return bench, named.get(outcome, outcome), time.time() - start


def run_mutant(row, work):
    """One mutant on its own copy, then its proof if it survived."""
    start = time.time()
    mutants.copy_tree(work, PARTS)
    if mutants.apply_by_content(work, [row["file"]], row["old"], row["new"]) is None:
        found = occurrences(work, row["file"], row["old"])
        return "not applied", f"old text found {found} times in {row['file']}", \
            time.time() - start
    tests = row["tests"].split()
    status, out = mutants.run_command(work, pytest_command(row["tests"]),
                                      {"PDM_BUILD_DIR": str(work / "build")}, TIMEOUT)
    (work / "pytest.log").write_text(out)
    outcome = mutants.pytest_outcome(out, status, len(tests))
    detail = failure_detail(out) if outcome == "killed" else ""
    if outcome == "survived":
        proof = PROOFS / f"{row['name']}.eqy"
        if proof.is_file():
            outcome, detail = run_proof(row, work, proof)
        elif row["waiver"] not in ("", "-"):
            outcome, detail = "waived", row["waiver"]
    return outcome, detail, time.time() - start


def failure_detail(out):
    """The failing cases and the first assertion or testbench message."""
    failed = [line.split("[")[1].split("]")[0] if "[" in line else line.split("::")[-1].split()[0]
              for line in out.splitlines() if line.startswith("FAILED")]
    cause = ""
    for line in out.splitlines():
        match = re.search(r"Assertion failed in \S*\.(\w+):", line)
        if match:
            cause = match.group(1)
            break
        match = re.search(r"BenchError: (?:\w+: )?(?:failure: )?(.+)", line)
        if match and not cause:
            cause = match.group(1).strip()[:70]
    return ", ".join(failed) + (f" ({cause})" if cause else "")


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
    for bench, outcome, seconds in baselines:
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
        results = {name: job.result() for name, job in mutant_jobs.items()}
    elapsed = time.time() - start

    # A kill on a bench whose tests fail unmodified shows nothing
    failed_benches = {bench for bench, outcome, _ in baselines if outcome != "passed"}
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
