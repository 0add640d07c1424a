# =============================================================================
# test_coverage_report.py : make coverage refusals on hand-made data
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "coverage"))

import report  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
SOURCE = "rtl/pdm_scrub.v"


def point(path, line, kind, arm, count):
    fields = {"f": str(ROOT / path), "l": str(line), "n": "3", "t": kind,
              "page": f"v_{kind}/pdm_scrub", "o": arm, "h": "pdm_scrub"}
    key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
    return f"C '{key}' {count}\n"


class Args:
    def __init__(self, build, exclusions):
        self.build = str(build)
        self.files = "rtl/pdm_top.f"
        self.exclusions = str(exclusions)


def every_bench(build, data=True):
    for bench in report.BENCHES:
        run = build / bench / "runs" / "one"
        run.mkdir(parents=True)
        (run / "results.xml").write_text("<testsuites/>")
        if data:
            (run / "coverage.dat").write_text("# SystemC::Coverage-3\n" +
                                              point(SOURCE, 20, "line", "block", 1))


def no_exclusions(folder):
    path = folder / "exclusions.txt"
    path.write_text("# none\n")
    return path


def test_no_data_fails(tmp_path, capsys):
    assert report.report_or_fail(Args(tmp_path, no_exclusions(tmp_path))) == 1
    assert "no coverage.dat" in capsys.readouterr().out


def test_run_without_data_fails(tmp_path, capsys):
    every_bench(tmp_path)
    (tmp_path / "top" / "runs" / "one" / "coverage.dat").unlink()
    assert report.report_or_fail(Args(tmp_path, no_exclusions(tmp_path))) == 1
    assert "runs without coverage.dat" in capsys.readouterr().out


def test_bench_without_runs_fails(tmp_path, capsys):
    every_bench(tmp_path)
    for item in sorted((tmp_path / "scrub").rglob("*"), reverse=True):
        item.unlink() if item.is_file() else item.rmdir()
    assert report.report_or_fail(Args(tmp_path, no_exclusions(tmp_path))) == 1
    assert "scrub: no run" in capsys.readouterr().out


def test_unread_line_fails(tmp_path):
    merged = tmp_path / "merged.dat"
    merged.write_text("# SystemC::Coverage-3\n" + point(SOURCE, 20, "line", "block", 1) +
                      "C 'broken' x\n")
    with pytest.raises(report.CoverageError, match="line not understood"):
        report.read_points(merged)


def test_point_without_fields_fails(tmp_path):
    merged = tmp_path / "merged.dat"
    merged.write_text("C '\x01f\x02rtl/pdm_scrub.v\x01l\x0220' 4\n")
    with pytest.raises(report.CoverageError, match="without file, line, type"):
        report.read_points(merged)


@pytest.mark.parametrize("entry, message", [
    (f"{SOURCE} /no such text anywhere/ unreachable", "matches 0 lines"),
    (f"{SOURCE} /scrub_pos_q/ unreachable", "it must match exactly one"),
    (f"{SOURCE} /^module pdm_scrub/../no such end/ unreachable", "matches no line"),
    (f"{SOURCE} /^module pdm_scrub/ :branchy unreachable", "arm branchy"),
    ("rtl/pdm_none.v /x/ unreachable", "not a shipped source"),
    (f"{SOURCE}:120 line number", "needs file"),
])
def test_exclusion_refused(tmp_path, entry, message):
    path = tmp_path / "exclusions.txt"
    path.write_text(entry + "\n")
    sources = {SOURCE: (ROOT / SOURCE).read_text().splitlines()}
    with pytest.raises(report.CoverageError, match=message):
        report.read_exclusions(path, sources)


def test_excluded_point_that_was_hit_fails(tmp_path, capsys):
    every_bench(tmp_path)
    text = (ROOT / SOURCE).read_text().splitlines()
    line = next(number for number, source in enumerate(text, 1) if "module pdm_scrub" in source)
    data = tmp_path / "top" / "runs" / "one" / "coverage.dat"
    data.write_text(data.read_text() + point(SOURCE, line, "line", "block", 5))
    path = tmp_path / "exclusions.txt"
    path.write_text(f"{SOURCE} /^module pdm_scrub/ claimed unreachable\n")
    assert report.report_or_fail(Args(tmp_path, path)) == 1
    assert "excluded points that a test reached" in capsys.readouterr().out
