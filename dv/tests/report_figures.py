"""Summary of a `make test` run: the measured figures and the pass/fail count.

    python dv/tests/report_figures.py BUILD_TEST_DIR

Prints one line per figure written during the run (BUILD_TEST_DIR/figures/*.jsonl, by the
testbench's AmpFigures): name, value, unit, the specification's target and met or missed.
Then one closing line 'N passed, N failed' (with expected failures and skips) read from
BUILD_TEST_DIR/results.xml. Exits non-zero when results.xml is missing or cannot be parsed,
holds no test, or counts a failure or error, and when a figure file cannot be parsed.

Then one line per performance target of the specification (spec_targets.py): the figure
against the specification's value (not the target the test wrote). Fails when a target that
this release meets is missed (a regression), when a target's figure was not written in this
run, or when a test wrote a different target for it; a target listed as missed is reported
and does not fail.
"""

import datetime
import json
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from spec_targets import SPEC_TARGETS, meets


def read_results(path: Path):
    """Counts of the JUnit XML that pytest wrote: (passed, failed, xfailed, skipped, start)."""
    root = ET.parse(path).getroot()
    suites = [root] if root.tag == "testsuite" else root.findall("testsuite")
    if not suites:
        raise ValueError("no testsuite element")
    passed = failed = xfailed = skipped = 0
    start = None
    for suite in suites:
        stamp = suite.get("timestamp")
        if stamp:
            t = datetime.datetime.fromisoformat(stamp)
            if t.tzinfo is None:
                t = t.astimezone()
            start = t.timestamp() if start is None else min(start, t.timestamp())
        for case in suite.iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
                continue
            skip = case.find("skipped")
            if skip is None:
                passed += 1
            elif (skip.get("type") or "").endswith("xfail"):
                xfailed += 1
            else:
                skipped += 1
    return passed, failed, xfailed, skipped, start


def read_figures(folder: Path, since):
    """The last record of each figure file written at or after ``since`` (seconds)."""
    figures = []
    bad = []
    for path in sorted(folder.glob("*.jsonl")):
        last = None
        for line in path.read_text(encoding="utf-8").splitlines():
            if not line.strip():
                continue
            try:
                fig = json.loads(line)
                float(fig["value"])
                fig["name"]
            except (ValueError, KeyError, TypeError):
                bad.append(f"{path.name}: cannot parse {line[:80]!r}")
                continue
            if since is None or fig.get("time", 0) >= since - 1:
                last = fig
        if last is not None:
            figures.append(last)
    return figures, bad


def figure_line(fig: dict) -> str:
    target = fig.get("target")
    if target is None:
        goal, state = "no target", "-"
    else:
        sign = "<=" if fig.get("better", "low") == "low" else ">="
        goal, state = f"target {sign} {target}", "met" if fig.get("met") else "missed"
    line = f"figure {fig['name']:36s} {fig['value']:>12} {fig['unit']:8s} {goal:18s} {state}"
    if fig.get("note"):
        line += f"  ({fig['note']})"
    return line


def check_targets(figures) -> int:
    """Lines of the specification's targets against this run's figures; 1 on a regression,
    a figure not written, or a test's target that differs from the specification's."""
    by_name = {fig["name"]: fig for fig in figures}
    status = 0
    for name, target, op, text, release in SPEC_TARGETS:
        fig = by_name.get(name)
        if fig is None:
            print(f"target {name}: FAIL, no figure written in this run ({text})")
            status = 1
            continue
        value = float(fig["value"])
        ok = meets(value, target, op)
        if fig.get("target") is not None and float(fig["target"]) != float(target):
            print(f"target {name}: FAIL, the test's target {fig['target']} is not the "
                  f"specification's {target}")
            status = 1
        if ok:
            state = "met" if release == "met" else "met (listed as missed: update the list)"
        elif release == "met":
            state = "REGRESSION: FAIL (met in this release)"
            status = 1
        else:
            state = "missed (listed in doc/known_issues.rst)"
        print(f"target {name:36s} {fig['value']:>12} {op} {target:<8} {state}")
    return status


def main(argv) -> int:
    if len(argv) != 2:
        print("usage: report_figures.py BUILD_TEST_DIR", file=sys.stderr)
        return 2
    folder = Path(argv[1])
    results = folder / "results.xml"
    status = 0
    try:
        passed, failed, xfailed, skipped, start = read_results(results)
    except (OSError, ET.ParseError, ValueError) as err:
        print(f"report: cannot read {results}: {err}")
        passed = failed = xfailed = skipped = 0
        start = None
        status = 1
    figures, bad = read_figures(folder / "figures", start)
    for fig in figures:
        print(figure_line(fig))
    for text in bad:
        print(f"report: {text}")
        status = 1
    if check_targets(figures):
        status = 1
    if status == 0 and passed + failed + xfailed == 0:
        print(f"report: {results} counts no test")
        status = 1
    if failed:
        status = 1
    print(f"{passed} passed, {failed} failed, {xfailed} expected failures, {skipped} skipped")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
