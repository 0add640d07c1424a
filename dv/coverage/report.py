#!/usr/bin/env python3
# =============================================================================
# report.py : coverage figures of the make test data
# =============================================================================
"""Merges the coverage.dat of every make test run with verilator_coverage,
keeps the points of the shipped RTL and the cover properties of the bound
checkers, applies the exclusion file and prints the figures per unit. It fails
below the line or branch target, on a cover point not hit, and on anything it
cannot read."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CHECKERS = ROOT / "dv" / "checkers"
TARGET = 90.0

# Build folders of the benches that build shipped RTL, the top and every unit
BENCHES = ["top"] + sorted(path.name for path in (ROOT / "dv" / "unit").iterdir()
                           if path.is_dir() and not path.name.startswith(("_", ".")))

# Unit of a file: first matching name prefix, else the word after pdm_
UNITS = [
    ("port",    ("pdm_port",)),
    ("arb",     ("pdm_arb",)),
    ("sched",   ("pdm_sched", "pdm_age_matrix")),
    ("timing",  ("pdm_timing",)),
    ("refresh", ("pdm_refresh",)),
    ("dfi",     ("pdm_dfi",)),
    ("ecc",     ("pdm_ecc",)),
    ("scrub",   ("pdm_scrub",)),
    ("fsw",     ("pdm_fsw",)),
    ("catrain", ("pdm_catrain", "pdm_train_sweep")),
    ("regs",    ("pdm_regs",)),
    ("top",     ("pdm_top", "pdm_chan", "rtl/wrap/")),
]

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)
EXCLUSION = re.compile(r"^(\S+)\s+/(.+?)/(?:\.\./(.+?)/)?(?:\s+:(\w+))?\s+(\S.*)$")
ARMS = ("block", "case", "if", "elsif", "else", "cond_then", "cond_else")


class CoverageError(Exception):
    pass


def unit_of(path):
    for unit, prefixes in UNITS:
        if any(path.startswith(prefix) or Path(path).name.startswith(prefix)
               for prefix in prefixes):
            return unit
    return Path(path).stem.split("_")[1]


def shipped_files(file_list):
    files = []
    for raw in (ROOT / file_list).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            files.append(line)
    if not files:
        raise CoverageError(f"{file_list} names no source file")
    return files


def relative(name):
    path = Path(name)
    path = path if path.is_absolute() else ROOT / path
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return None


# -----------------------------------------------------------------------------
# Data sets and merge
# -----------------------------------------------------------------------------
def merge(build):
    out = build / "coverage"
    data = sorted(path for path in build.rglob("coverage.dat") if out not in path.parents)
    if not data:
        raise CoverageError(f"no coverage.dat under {build}, run make test first")
    # Every bench of the shipped RTL ran, and each of its runs left counts
    missing = []
    for bench in BENCHES:
        folders = [build / bench] + sorted(build.glob(bench + "_*"))
        runs = sorted(path.parent for folder in folders for path in folder.rglob("results.xml"))
        if not runs:
            missing.append(f"{bench}: no run")
        missing += [str(run) for run in runs if not (run / "coverage.dat").is_file()]
    if missing:
        raise CoverageError("runs without coverage.dat:\n  " + "\n  ".join(missing))
    empty = [str(path) for path in data if path.stat().st_size == 0]
    if empty:
        raise CoverageError("empty coverage data: " + ", ".join(empty))
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)
    return data, merged


def read_points(merged):
    """Counts summed over instances and builds, by file, line, column, type
    and comment."""
    points = defaultdict(int)
    for number, line in enumerate(merged.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{merged}:{number}: line not understood: {line[:80]}")
        items = [item.split("\x02", 1) for item in match.group(1).split("\x01") if item]
        fields = dict(item for item in items if len(item) == 2)
        if len(fields) != len(items) or not all(k in fields for k in ("f", "l", "t", "o")):
            raise CoverageError(f"{merged}:{number}: point without file, line, type "
                                f"or comment: {line[:80]!r}")
        if not fields["l"].isdigit():
            raise CoverageError(f"{merged}:{number}: line number {fields['l']!r}")
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        points[key] += int(match.group(2))
    if not points:
        raise CoverageError(f"{merged} holds no coverage point")
    return points


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path, sources):
    """Each entry names its lines by the text of the source, never by number,
    so an entry whose text has moved still finds it, and one whose text has
    gone or become ambiguous stops the report."""
    rules = []
    for number, raw in enumerate((ROOT / path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: needs file /start/[../end/] [:arm] reason")
        name, start, end, arm, _ = match.groups()
        if name not in sources:
            raise CoverageError(f"{path}:{number}: {name} is not a shipped source")
        if arm and arm not in ARMS:
            raise CoverageError(f"{path}:{number}: arm {arm} is none of {', '.join(ARMS)}")
        text = sources[name]
        found = [index for index, source in enumerate(text, 1) if re.search(start, source)]
        if len(found) != 1:
            raise CoverageError(f"{path}:{number}: /{start}/ matches {len(found)} lines "
                                f"of {name}, it must match exactly one")
        first = last = found[0]
        if end:
            closing = [index for index in range(first, len(text) + 1)
                       if re.search(end, text[index - 1])]
            if not closing:
                raise CoverageError(f"{path}:{number}: /{end}/ matches no line of {name} "
                                    f"after line {first}")
            last = closing[0]
        rules.append({"file": name, "arm": arm, "text": line, "lines": range(first, last + 1),
                      "where": f"{name}:{first}-{last}", "used": 0, "hit": 0})
    return rules


def excluded(rules, path, line, arm, count):
    for rule in rules:
        if rule["file"] != path or (rule["arm"] and rule["arm"] != arm):
            continue
        if line in rule["lines"]:
            rule["used"] += 1
            rule["hit"] += 1 if count else 0
            return True
    return False


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    build = Path(args.build)
    data, merged = merge(build)
    points = read_points(merged)
    files = shipped_files(args.files)
    sources = {path: (ROOT / path).read_text().splitlines() for path in files}
    rules = read_exclusions(args.exclusions, sources)

    # Line and branch points of the shipped RTL
    counts = defaultdict(lambda: [0, 0, 0, 0])
    gaps = []
    dropped = 0
    for (name, line, column, kind, arm), count in points.items():
        path = relative(name)
        if path not in sources or kind not in ("line", "branch"):
            continue
        if excluded(rules, path, line, arm, count):
            dropped += 1
            continue
        figure = counts[unit_of(path)]
        offset = 0 if kind == "line" else 2
        figure[offset + 1] += 1
        if count:
            figure[offset] += 1
        else:
            gaps.append(f"{path}:{line}: {kind} {arm}")
    unused = [rule["text"] for rule in rules if not rule["used"]]
    if unused:
        raise CoverageError("exclusions matching no point:\n  " + "\n  ".join(unused))
    reached = [f"{rule['where']} ({rule['hit']} hit): {rule['text']}"
               for rule in rules if rule["hit"]]
    if reached:
        raise CoverageError("excluded points that a test reached, so not unreachable:\n  "
                            + "\n  ".join(reached))
    if not counts:
        raise CoverageError("no point of the shipped RTL in the data")

    # Cover properties of the checkers, by label
    declared = {}
    places = {}
    for checker in sorted(CHECKERS.glob("*.sv")):
        text = checker.read_text()
        for match in COVER.finditer(text):
            declared[(checker.name, match.group(1))] = 0
            places[(checker.name, match.group(1))] = text.count("\n", 0, match.end()) + 1
    stale = []
    for (name, line, column, kind, arm), count in points.items():
        if kind == "user" and Path(name).parent.resolve() == CHECKERS:
            key = (Path(name).name, arm)
            if key not in declared:
                stale.append(f"{key[0]}:{line} {arm} is no longer declared")
            elif line != places[key]:
                stale.append(f"{key[0]}:{line} {arm} is now at line {places[key]}")
            else:
                declared[key] += count

    # A cover point counted by an older checker may have changed its event
    if stale:
        raise CoverageError("cover data older than the checkers, run make test again:\n  "
                            + "\n  ".join(sorted(set(stale))))

    # Table
    (build / "coverage" / "gaps.txt").write_text("\n".join(sorted(gaps)) + "\n")
    print(f"coverage of {len(data)} data sets, {dropped} points excluded "
          f"({len(rules)} exclusions)")
    print(f"{'unit':<10} {'lines':>18} {'branches':>18}")
    total = [0, 0, 0, 0]
    for unit in sorted(counts):
        figure = counts[unit]
        total = [a + b for a, b in zip(total, figure)]
        print(f"{unit:<10} {figure[0]:>6}/{figure[1]:<6} {percent(*figure[:2]):5.1f} %"
              f" {figure[2]:>6}/{figure[3]:<6} {percent(*figure[2:]):5.1f} %")
    lines, branches = percent(*total[:2]), percent(*total[2:])
    print(f"{'design':<10} {total[0]:>6}/{total[1]:<6} {lines:5.1f} %"
          f" {total[2]:>6}/{total[3]:<6} {branches:5.1f} %")
    missed = [f"{checker}:{label}" for (checker, label), count in sorted(declared.items())
              if not count]
    print(f"cover points hit: {len(declared) - len(missed)}/{len(declared)}")
    for name in missed:
        print(f"  not hit: {name}")

    failures = []
    if lines < TARGET:
        failures.append(f"line coverage {lines:.1f} % is below {TARGET:.0f} %")
    if branches < TARGET:
        failures.append(f"branch coverage {branches:.1f} % is below {TARGET:.0f} %")
    if not declared:
        failures.append("no cover property found in the checkers")
    if missed:
        failures.append(f"{len(missed)} cover points not hit")
    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


def report_or_fail(args):
    try:
        return report(args)
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        print(f"FAIL: {error}")
        return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions", required=True)
    return report_or_fail(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
