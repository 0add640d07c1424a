#!/usr/bin/env python3
# =============================================================================
# draw.py : candidate lines, unit shares and the release mutant draw
# =============================================================================
"""Lists the candidate lines of every unit, shares the mutants among the units
by their number of candidate lines and draws the lines with shuf from a fixed
seed. Each draw was made once on its commit below and its lines are kept in
table.tsv. Running this script again prints the same draw.

The second draw (--draw second, kept in draw2.txt) covers the training,
drift and lane units added after the first. Its pool leaves out every line
that a row of the first draw already holds, because pdm_train_sweep.v is
also a file of the first draw's catrain unit.

The third draw (--draw third, kept in draw3.txt) covers the lines of rtl/
added or changed between the second draw's commit and its own, as git diff
gives them. Those lines lie in more units than the draw has mutants, so its
pool is shared by kind alone, half control and half data, and a file takes
the unit of the first pattern that it matches, the second draw's units
first. Its pool also leaves out every line that a row of the table holds.

A drawn line that a later fix deletes is replaced once, never redrawn as a
whole. Its replacement is drawn with --replace FILE:KIND from the candidates
of the same file and kind at the current commit, less the lines already in
the table, by the same shuf procedure with the seed of the unit and kind
followed by -replace. A line of the second draw is replaced with --draw
second, so that the unit and seed are those of that draw."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

DRAW_COMMIT = "8bb06c5"
SEED = "porphyry-release-mutants"
TOTAL = 30

SECOND_COMMIT = "6e7167e"
SECOND_SEED = "porphyry-release-mutants-dq"
SECOND_TOTAL = 6

# -----------------------------------------------------------------------------
# Units and their files
# -----------------------------------------------------------------------------
UNITS = [
    ("port",    r"pdm_port.*\.v"),
    ("arb",     r"pdm_arb\.v"),
    ("sched",   r"(pdm_sched.*|pdm_age_matrix)\.v"),
    ("timing",  r"pdm_timing.*\.v"),
    ("refresh", r"pdm_refresh.*\.v"),
    ("dfi",     r"pdm_dfi.*\.v"),
    ("ecc",     r"pdm_ecc.*\.v"),
    ("scrub",   r"pdm_scrub\.v"),
    ("fsw",     r"pdm_fsw.*\.v"),
    ("catrain", r"(pdm_catrain|pdm_train_sweep)\.v"),
    ("regs",    r"pdm_regs.*\.v"),
]

SECOND_UNITS = [
    ("sweep",   r"pdm_train_sweep\.v"),
    ("dqtrain", r"pdm_dqtrain(_data)?\.v"),
    ("dqdrift", r"pdm_dqdrift\.v"),
    ("dfilane", r"pdm_dfi_lane\.v"),
]

THIRD_COMMIT = "0fac5db"
THIRD_SEED = "porphyry-release-mutants-changed"
THIRD_TOTAL = 6

# Files of the third draw outside every unit above
THIRD_UNITS = SECOND_UNITS + UNITS + [("top", r"pdm_(top|chan)\.v")]

# Draw name, units, commit, seed, total and the file of its lines
DRAWS = {
    "first":  (UNITS, DRAW_COMMIT, SEED, TOTAL, "draw.txt"),
    "second": (SECOND_UNITS, SECOND_COMMIT, SECOND_SEED, SECOND_TOTAL, "draw2.txt"),
    "third":  (THIRD_UNITS, THIRD_COMMIT, THIRD_SEED, THIRD_TOTAL, "draw3.txt"),
}

# -----------------------------------------------------------------------------
# Line rules
# -----------------------------------------------------------------------------
DECLARATION = re.compile(
    r"^(input|output|inout|reg|wire|integer|genvar|localparam|parameter)\b")
STRUCTURE = re.compile(
    r"^(end|begin|else|endcase|endgenerate|generate|endmodule|endfunction|default:)"
    r"(\s+(else|begin|:\s*\w+))*\s*(begin)?\s*(:\s*\w+)?$")
ALWAYS = re.compile(r"^always\b")
DIRECTIVE = re.compile(r"^(`|/\*|\*)")
FUNCTION = re.compile(r"^(function|module)\b")
INSTANCE = re.compile(r"^(pdm_\w+|fakeregfile_\w+)\s+(#\s*\(|\w+\s*\()")
LOOP = re.compile(r"^for\s*\(")
RESET = re.compile(r"^if\s*\(\s*!rst_n\s*\)")

LABEL = r"(?:[A-Z][A-Z0-9_]*|\d*'[bdhBDH][0-9a-fA-F_xXzZ?]+)"
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|case|casez|casex)\s*\(|"
                       rf"^({LABEL}(\s*,\s*{LABEL})*|default)\s*:(?!:)")
CONTROL_NAME = re.compile(r"(state|valid|ready|enable|_en\b|_en_|grant|hold|busy)", re.I)
TARGET = re.compile(r"^(?:assign\s+)?(?:wire\s+(?:\[[^\]]*\]\s*)?)?([\w\[\]+:*\-' ]+?)\s*(<=|=)(?!=)")


def strip_comment(line, in_block):
    """The code of a line without // and /* */ comments."""
    out = ""
    i = 0
    while i < len(line):
        if in_block:
            end = line.find("*/", i)
            if end < 0:
                return out, True
            i = end + 2
            in_block = False
        elif line.startswith("/*", i):
            in_block = True
            i += 2
        elif line.startswith("//", i):
            break
        else:
            out += line[i]
            i += 1
    return out, in_block


def candidates(text):
    """(line number, code, kind) of every candidate line of one file.

    A candidate is a line of a statement: an assignment, a condition of an if
    or case, a case label with its statement, or a continuation of one of
    these. Comments, blank lines, declarations without an assignment, module
    and function headers with their port lists, instance connections, always
    and for headers, reset conditions and begin/end lines are left out.

    A line is control when it is a condition (if, case, case label), or when
    the signal assigned by its statement is a state, valid, ready, enable,
    grant, hold or busy signal. Every other line is data. A continuation line
    has the kind of the line that starts its statement."""
    found = []
    in_block = False
    in_header = False
    statement_kind = None
    reset_depth = None
    in_instance = False
    for number, raw in enumerate(text.splitlines(), start=1):
        code, in_block = strip_comment(raw, in_block)
        code = code.strip()
        if not code:
            continue

        # Module and function headers run to their closing parenthesis
        if FUNCTION.match(code):
            in_header = not code.endswith(";") or code.startswith("module")
            if code.startswith("function"):
                in_header = False
            if code.endswith(");"):
                in_header = False
            statement_kind = None
            continue
        if in_header:
            if code.endswith(");"):
                in_header = False
            continue

        # Instances run to their closing parenthesis
        if statement_kind is None and INSTANCE.match(code):
            in_instance = True
        if in_instance:
            if code.endswith(");"):
                in_instance = False
            continue

        # Reset branches of flops hold reset values only
        if reset_depth is not None:
            reset_depth -= len(re.findall(r"\bend\b", code))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", code))
                continue
            reset_depth = None
            if not re.search(r"\bif\s*\(", code):
                continue
        if RESET.match(code):
            reset_depth = len(re.findall(r"\bbegin\b", code))
            if reset_depth == 0:
                reset_depth = None
            continue

        continuation = statement_kind is not None
        if not continuation:
            if (DIRECTIVE.match(code) or ALWAYS.match(code) or STRUCTURE.match(code)
                    or LOOP.match(code)
                    or code in (");", ")", ");")):
                continue
            if DECLARATION.match(code) and "=" not in code.split("//")[0]:
                continue
            if code.startswith(("localparam", "parameter")):
                continue
            if code.startswith(("integer", "genvar", "reg")) and "=" not in code:
                continue
            kind = classify(code)
        else:
            kind = statement_kind
        if re.search(r"[\w']", code):
            found.append((number, code, kind))

        # A statement or condition is open until its semicolon or begin
        closes = code.endswith(";") or re.search(r"\bbegin(\s*:\s*\w+)?$", code) \
            or code.endswith(")") and CONDITION.match(code) and code.count("(") == code.count(")")
        statement_kind = None if closes else kind
    return found


def classify(code):
    if CONDITION.match(code) and not code.startswith("assign"):
        return "control"
    target = TARGET.match(code)
    name = target.group(1) if target else code
    return "control" if CONTROL_NAME.search(name) else "data"


# -----------------------------------------------------------------------------
# Sources at the draw commit
# -----------------------------------------------------------------------------
def unit_files(commit, units=UNITS):
    listing = subprocess.run(["git", "-C", str(ROOT), "ls-tree", "--name-only", commit, "rtl/"],
                             check=True, capture_output=True, text=True).stdout.split()
    files = {}
    for unit, pattern in units:
        files[unit] = sorted(path for path in listing
                             if re.fullmatch(pattern, Path(path).name))
    return files


def read(commit, path):
    return subprocess.run(["git", "-C", str(ROOT), "show", f"{commit}:{path}"],
                          check=True, capture_output=True, text=True).stdout


# -----------------------------------------------------------------------------
# Shares
# -----------------------------------------------------------------------------
def shares(sizes, total):
    """Largest-remainder shares of total by size with at least one each.

    Every unit first takes the floor of its quota, raised to one where it is
    zero. The rest goes one by one to the largest fractional remainders of
    the quotas above the shares so far, or, when the floors already pass the total, is taken back
    from the units with the smallest remainders that hold more than one."""
    whole = sum(sizes.values())
    quota = {unit: total * size / whole for unit, size in sizes.items()}
    share = {unit: max(1, int(q)) for unit, q in quota.items()}
    order = sorted(quota, key=lambda unit: (-(quota[unit] - share[unit]), unit))
    while sum(share.values()) < total:
        for unit in order:
            if sum(share.values()) == total:
                break
            share[unit] += 1
    while sum(share.values()) > total:
        for unit in reversed(order):
            if sum(share.values()) == total:
                break
            if share[unit] > 1:
                share[unit] -= 1
    return share, quota


def split(share, units=UNITS):
    """Control and data counts per unit, half of the total each. An odd share
    gives its extra mutant to control and data in turn, in unit order."""
    counts = {}
    extra_control = True
    for unit, _ in units:
        control = share[unit] // 2
        data = share[unit] // 2
        if share[unit] % 2:
            if extra_control:
                control += 1
            else:
                data += 1
            extra_control = not extra_control
        counts[unit] = (control, data)
    return counts


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def shuf(lines, count, seed):
    """count lines of the list drawn by shuf from a source of repeated seed."""
    if count == 0:
        return []
    proc = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return proc.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draw", choices=sorted(DRAWS), default="first")
    parser.add_argument("--commit", default="", help="commit of the draw, its own by default")
    parser.add_argument("--list", action="store_true", help="print every candidate line")
    parser.add_argument("--replace", default="",
                        help="FILE:KIND of a deleted line, drawn again at --commit")
    args = parser.parse_args()
    units, draw_commit, seed, total, _ = DRAWS[args.draw]
    commit = args.commit or draw_commit
    if args.replace:
        return replace(commit, *args.replace.rsplit(":", 1), units, seed)
    if args.draw == "third":
        return draw_changed(commit, args.list)

    files = unit_files(commit, units)
    held = first_draw_texts() if args.draw == "second" else {}
    pools = {}
    for unit, _ in units:
        pools[unit] = {"control": [], "data": []}
        for path in files[unit]:
            for number, code, kind in candidates(read(commit, path)):
                if not holds(held.get(path, ()), code):
                    pools[unit][kind].append(f"{path}:{number}\t{code}")
    sizes = {unit: len(pool["control"]) + len(pool["data"]) for unit, pool in pools.items()}
    share, quota = shares(sizes, total)
    counts = split(share, units)

    if args.list:
        for unit, _ in units:
            for kind in ("control", "data"):
                for line in pools[unit][kind]:
                    print(f"{unit}\t{kind}\t{line}")
        return 0

    print(f"# draw of {commit}, seed {seed}")
    print(f"# {'unit':8} {'files':>5} {'control':>8} {'data':>6} {'lines':>6} "
          f"{'quota':>6} {'share':>6} {'ctl':>4} {'dat':>4}")
    for unit, _ in units:
        pool = pools[unit]
        print(f"# {unit:8} {len(files[unit]):5d} {len(pool['control']):8d} "
              f"{len(pool['data']):6d} {sizes[unit]:6d} {quota[unit]:6.2f} "
              f"{share[unit]:6d} {counts[unit][0]:4d} {counts[unit][1]:4d}")
    for unit, _ in units:
        for kind, count in zip(("control", "data"), counts[unit]):
            for line in shuf(pool_lines(pools, unit, kind), count, f"{seed}-{unit}-{kind}"):
                print(f"{unit}\t{kind}\t{line}")
    return 0


# -----------------------------------------------------------------------------
# Third draw over changed lines
# -----------------------------------------------------------------------------
HUNK = re.compile(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@")


def changed_lines(base, commit, path):
    """Line numbers at commit of the lines added or changed since base."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", base, commit, "--", path],
                          check=True, capture_output=True, text=True).stdout
    numbers = set()
    for line in diff.splitlines():
        match = HUNK.match(line)
        if match:
            first = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            numbers.update(range(first, first + count))
    return numbers


def first_unit(path, units):
    return next((unit for unit, pattern in units if re.fullmatch(pattern, Path(path).name)),
                None)


def draw_changed(commit, listing):
    listed = subprocess.run(["git", "-C", str(ROOT), "ls-tree", "--name-only", commit, "rtl/"],
                            check=True, capture_output=True, text=True).stdout.split()
    held = table_texts()
    pools = {"control": [], "data": []}
    sizes = {}
    for path in sorted(name for name in listed if name.endswith(".v")):
        unit = first_unit(path, THIRD_UNITS)
        if unit is None:
            sys.exit(f"{path} is in no unit of the third draw")
        numbers = changed_lines(SECOND_COMMIT, commit, path)
        for number, code, kind in candidates(read(commit, path)):
            if number in numbers and not holds(held.get(path, ()), code):
                pools[kind].append(f"{unit}\t{kind}\t{path}:{number}\t{code}")
                sizes.setdefault(unit, [0, 0])[kind == "data"] += 1

    if listing:
        for kind in ("control", "data"):
            print("\n".join(pools[kind]))
        return 0

    print(f"# draw of {commit}, lines changed since {SECOND_COMMIT}, seed {THIRD_SEED}")
    print(f"# {'unit':8} {'control':>8} {'data':>6}")
    for unit, _ in THIRD_UNITS:
        if unit in sizes:
            print(f"# {unit:8} {sizes[unit][0]:8d} {sizes[unit][1]:6d}")
    print(f"# {'total':8} {len(pools['control']):8d} {len(pools['data']):6d}")
    half = THIRD_TOTAL // 2
    for kind in ("control", "data"):
        for line in shuf(pools[kind], half, f"{THIRD_SEED}-{kind}"):
            print(line)
    return 0


# -----------------------------------------------------------------------------
# Lines already held by the table
# -----------------------------------------------------------------------------
def normal(text):
    return " ".join(text.replace("\\n", " ").split())


def table_texts(places=None):
    """Old texts of the table's rows by file, of every row or of the rows
    drawn at the given places."""
    texts = {}
    for line in (Path(__file__).resolve().parent / "table.tsv").read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) <= 5 or fields[0] == "name":
            continue
        if places is None or fields[3] in places:
            texts.setdefault(fields[4], set()).add(normal(fields[5]))
    return texts


def first_draw_texts():
    """Old texts of the rows of the first draw, from draw.txt. The file and
    line of a row's drawn place are those of the first draw's commit, so the
    text is matched in the file that the row names now."""
    places = set()
    for line in (Path(__file__).resolve().parent / "draw.txt").read_text().splitlines():
        fields = line.split("\t")
        if not line.startswith("#") and len(fields) > 2:
            places.add(fields[2])
    return table_texts(places)


def holds(texts, code):
    """Whether a candidate line is part of, or contains, a text of the table."""
    code = normal(code)
    return any(code in text or text in code for text in texts)


def pool_lines(pools, unit, kind):
    return pools[unit][kind]


def replace(commit, path, kind, units, seed):
    """One replacement line of the given file and kind."""
    unit = next(name for name, pattern in units if re.fullmatch(pattern, Path(path).name))
    taken = table_texts().get(path, ())
    lines = [f"{path}:{number}\t{code}" for number, code, found in candidates(read(commit, path))
             if found == kind and not any(normal(code) in text for text in taken)]
    print(f"# replacement in {path} at {commit}, seed {seed}-{unit}-{kind}-replace")
    for line in shuf(lines, 1, f"{seed}-{unit}-{kind}-replace"):
        print(f"{unit}\t{kind}\t{line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
