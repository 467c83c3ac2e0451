"""Coverage report of a `make test` run (make coverage).

    python dv/coverage/amp_coverage.py BUILD_TEST_DIR OUT_DIR

Collects the coverage data that the coverage builds of make test wrote (one coverage.dat per
top-level run in top_*_cov/runs/*/, one coverage_<module>.dat per unit test module in the
unit build folders marked coverage.on), merges them with verilator_coverage into
OUT_DIR/merged.dat (also merged.info for lcov and annotated/ sources), and prints:

* line and branch coverage of the RTL (files under rtl/ only) per unit folder and in total,
  a point counted once over all instances and configurations (hit when any run hit it), with
  the exclusions of dv/coverage/exclusions.txt applied and listed;
* every cover property of the checkers (dv/assertions) and every covergroup bin, hit or
  missed, with the builds that hit it; a miss needs a ``miss`` line with its reason;
* the test plan's hash-table cover points that the match-lane unit tests record.

Fails (exit 1) below 90% of lines or of branches, on a missing coverage file of a run that
passed, when no coverage data is found at all, on an unparsed data line, on an exclusion that
matches no point or a ``miss`` line whose point was hit, on a missed cover point without a
reason, on a cover property of dv/assertions that no build holds, and on a missing or missed
test-plan cover point. The report is also written to OUT_DIR/report.txt.
"""

import fnmatch
import json
import re
import subprocess
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COUNTED_TYPES = ("line", "branch")
# The match-lane tests that count the test plan's hash-table cover points, per configuration.
PLAN_RECORDS = ("MlCornerTest_cfg0", "MlCornerTest_cfg1", "MlRulesTest_cfg0", "MlRulesTest_cfg1")


def run_passed(results: Path) -> bool:
    """True when a cocotb or pytest results file holds test cases and none failed."""
    root = ET.parse(results).getroot()
    cases = list(root.iter("testcase"))
    bad = [c for c in cases if c.find("failure") is not None or c.find("error") is not None]
    return bool(cases) and not bad


def collect(build: Path):
    """(coverage files, problems, failed-run notes) of every coverage run under ``build``."""
    files, problems, notes = [], [], []
    runs = []
    for bdir in sorted(build.glob("top_*")):
        if not bdir.name.endswith("_cov"):
            if (bdir / "runs").is_dir():
                problems.append(f"{bdir.name}: a top-level build without coverage ran tests")
            continue
        for rdir in sorted((bdir / "runs").glob("*")):
            runs.append((f"{bdir.name}/{rdir.name}", rdir / "results.xml",
                         rdir / "coverage.dat"))
    for bdir in sorted((build / "unit").glob("*")):
        results = sorted(bdir.glob("results_*.xml"))
        if not results or bdir.name.startswith("chk_"):
            continue  # checker harnesses hold no RTL
        if not (bdir / "coverage.on").is_file():
            problems.append(f"unit/{bdir.name}: built without coverage (run make test)")
            continue
        for res in results:
            module = res.stem[len("results_"):]
            runs.append((f"unit/{bdir.name}/{module}", res, bdir / f"coverage_{module}.dat"))
    for label, res, cov in runs:
        if not res.is_file():
            notes.append(f"{label}: no results file (run stopped), not counted")
            continue
        passed = run_passed(res)
        if cov.is_file():
            files.append(cov)
            if not passed:
                notes.append(f"{label}: run failed, its coverage counted")
        elif passed:
            problems.append(f"{label}: passed but wrote no coverage file {cov.name}")
        else:
            notes.append(f"{label}: run failed without coverage data, not counted")
    if not files:
        problems.append(f"no coverage data under {build}")
    return files, problems, notes


def merge(files, out: Path):
    """verilator_coverage: merged.dat, merged.info and annotated sources in ``out``."""
    out.mkdir(parents=True, exist_ok=True)
    listing = out / "inputs.txt"
    listing.write_text("".join(f"{f}\n" for f in files))
    merged = out / "merged.dat"
    cmds = [["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
            ["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
            ["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)]]
    for cmd in cmds:
        res = subprocess.run(cmd, capture_output=True, text=True, check=False)
        if res.returncode != 0:
            raise RuntimeError(f"{' '.join(cmd[:3])} failed: {res.stderr[-1500:]}")
    return merged


def parse_points(merged: Path):
    """Points of a coverage data file: dicts of its keys with 'count'; unparsed lines."""
    points, bad = [], []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        m = pattern.match(line)
        if not m:
            bad.append(line[:100])
            continue
        keys = {}
        for field in m.group(1).split("\x01"):
            if "\x02" in field:
                k, v = field.split("\x02", 1)
                keys[k] = v
        if "f" not in keys or "t" not in keys:
            bad.append(line[:100])
            continue
        keys["count"] = int(m.group(2))
        points.append(keys)
    return points, bad


def rel(path: str) -> str:
    """Repository-relative path of a point's file (build paths are absolute)."""
    p = Path(path)
    try:
        return p.resolve().relative_to(REPO).as_posix()
    except ValueError:
        return p.as_posix()


def read_exclusions(path: Path):
    """(exclude rules, miss reasons, problems). Fields are separated by `` | `` (a bar with a
    space on each side). Lines: ``exclude | GLOB | REGEX | reason``
    (points whose source line matches), ``function | GLOB | NAME REGEX | reason`` (points
    inside a function of that name) or ``miss | NAME | reason``; ``#`` starts a comment."""
    excludes, misses, problems = [], {}, []
    if not path.is_file():
        return excludes, misses, [f"{path} not found"]
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = [p.strip() for p in re.split(r"\s\|\s", line)]
        if parts[0] in ("exclude", "function") and len(parts) == 4 and parts[3]:
            excludes.append({"kind": parts[0], "glob": parts[1], "regex": re.compile(parts[2]),
                             "reason": parts[3], "line": num, "points": 0})
        elif parts[0] == "miss" and len(parts) == 3 and parts[2]:
            misses[parts[1]] = parts[2]
        else:
            problems.append(f"{path.name}:{num}: cannot parse {line[:80]!r}")
    return excludes, misses, problems


class Sources:
    """Source lines by repository-relative path, read once."""

    def __init__(self):
        self.cache = {}

    def line(self, path: str, num: int) -> str:
        if path not in self.cache:
            f = REPO / path
            self.cache[path] = f.read_text(errors="replace").splitlines() if f.is_file() else []
        lines = self.cache[path]
        return lines[num - 1] if 0 < num <= len(lines) else ""

    def function_at(self, path: str, num: int) -> str:
        """Name of the function whose body holds line ``num`` ('' outside functions)."""
        self.line(path, num)
        lines = self.cache[path]
        for k in range(min(num, len(lines)) - 1, -1, -1):
            if re.match(r"\s*endfunction\b", lines[k]) and k != num - 1:
                return ""
            m = re.match(r"\s*function\b.*?(\w+)\s*\(", lines[k])
            if m:
                return m.group(1)
        return ""

    def label_before(self, path: str, num: int) -> str:
        """The ``Name_C :`` label of a cover property on its line or the two above it."""
        for k in (num, num - 1, num - 2):
            m = re.match(r"\s*(\w+)\s*:", self.line(path, k))
            if m and not m.group(1).startswith("cover"):
                return m.group(1)
        return f"line{num}"


def unit_of(path: str) -> str:
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(rtl)"


def build_of(point: dict) -> str:
    """Short name of the build a point comes from: the module page's parameter suffix."""
    page = point.get("page", "")
    return page.split("/", 1)[1] if "/" in page else page


def rtl_table(points, excludes, src: Sources):
    """Per-unit line and branch counts of rtl/ points, merged over instances; excluded points
    apart."""
    merged = {}
    for p in points:
        path = rel(p["f"])
        if not path.startswith("rtl/") or p["t"] not in COUNTED_TYPES:
            continue
        key = (path, int(p.get("l", 0)), p.get("n", ""), p["t"], p.get("o", ""))
        merged[key] = max(merged.get(key, 0), p["count"])
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    excluded = []
    unhit = []
    for (path, num, col, kind, comment), count in sorted(merged.items()):
        text = src.line(path, num)
        rule = next((r for r in excludes if fnmatch.fnmatch(path, r["glob"])
                     and r["regex"].search(text if r["kind"] == "exclude"
                                           else src.function_at(path, num))), None)
        if rule is not None:
            rule["points"] += 1
            excluded.append((path, num, kind, comment, count, rule))
            continue
        cell = table[unit_of(path)][kind]
        cell[1] += 1
        if count > 0:
            cell[0] += 1
        else:
            unhit.append((path, num, kind, comment, text.strip()))
    return table, excluded, unhit, {k[0] for k in merged}


def pct(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def cover_points(points, src: Sources):
    """Cover properties (user points of dv/assertions) and covergroup bins, merged over
    instances: name -> {count, builds}."""
    found = {}
    for p in points:
        path = rel(p["f"])
        if p["t"] == "user" and path.startswith("dv/assertions/"):
            module = Path(path).stem
            name = f"{module}.{src.label_before(path, int(p.get('l', 0)))}"
        elif p["t"] == "covergroup":
            name = f"covergroup {p.get('page', '').split('/')[-1]}.{p.get('h', '')}"
        else:
            continue
        entry = found.setdefault(name, {"count": 0, "builds": set()})
        entry["count"] += p["count"]
        if p["count"]:
            entry["builds"].add(build_of(p))
    return found


def declared_covers(src: Sources) -> list:
    """Names (CHECKER.LABEL) of every cover property written in dv/assertions."""
    names = []
    for f in sorted((REPO / "dv" / "assertions").glob("*.sv")):
        path = f.relative_to(REPO).as_posix()
        for num, text in enumerate(f.read_text(errors="replace").splitlines(), 1):
            if re.match(r"\s*cover property\b", text):
                names.append(f"{f.stem}.{src.label_before(path, num)}")
    return names


def plan_points(build: Path):
    """The test plan's hash-table cover points recorded by the match-lane unit tests
    (BUILD/cover/<test>_cfg<n>.json: {"test", "config", "points": {name: count}}), and the
    problems: a record of PLAN_RECORDS missing or unreadable."""
    rows, problems = [], []
    for stem in PLAN_RECORDS:
        f = build / "cover" / f"{stem}.json"
        try:
            rows.append(json.loads(f.read_text()))
        except (OSError, ValueError) as err:
            problems.append(f"test plan cover record {f.name} missing or unreadable: {err}")
    return rows, problems


def rtl_files_unbuilt(built: set):
    """RTL sources with no coverage point in any build (never elaborated by a test)."""
    out = []
    for f in sorted((REPO / "rtl").rglob("*.sv")):
        path = f.relative_to(REPO).as_posix()
        if path not in built:
            out.append(path)
    return out


def report(build: Path, out: Path) -> int:
    lines = []
    status = 0

    def say(text=""):
        lines.append(text)

    excludes, misses, problems = read_exclusions(EXCLUSIONS)
    files, found_problems, notes = collect(build)
    problems += found_problems
    points = []
    if files:
        try:
            merged = merge(files, out)
            points, bad = parse_points(merged)
            problems += [f"merged.dat: cannot parse {b!r}" for b in bad]
        except (RuntimeError, OSError) as err:
            problems.append(str(err))
    src = Sources()
    table, excluded, unhit, built = rtl_table(points, excludes, src)
    say(f"coverage: {len(files)} coverage files merged into {out / 'merged.dat'}")
    say("")
    say(f"{'unit (rtl/)':14s} {'lines hit/total':>18s} {'%':>7s} {'branches hit/total':>20s}"
        f" {'%':>7s}")
    tot = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(table):
        row = table[unit]
        for kind in COUNTED_TYPES:
            tot[kind][0] += row[kind][0]
            tot[kind][1] += row[kind][1]
        say(f"{unit:14s} {row['line'][0]:>8d}/{row['line'][1]:<9d} "
            f"{pct(*row['line']):6.1f}% {row['branch'][0]:>9d}/{row['branch'][1]:<10d} "
            f"{pct(*row['branch']):6.1f}%")
    line_pct, branch_pct = pct(*tot["line"]), pct(*tot["branch"])
    say(f"{'total':14s} {tot['line'][0]:>8d}/{tot['line'][1]:<9d} {line_pct:6.1f}% "
        f"{tot['branch'][0]:>9d}/{tot['branch'][1]:<10d} {branch_pct:6.1f}%")
    say(f"targets: lines >= {LINE_TARGET}%, branches >= {BRANCH_TARGET}% "
        f"(line: Verilator's statement-block points; branch: its if/else arm points)")
    if not points or tot["line"][1] == 0:
        problems.append("no RTL coverage point found")
    elif line_pct < LINE_TARGET or branch_pct < BRANCH_TARGET:
        problems.append(f"coverage below target: lines {line_pct:.1f}%, branches "
                        f"{branch_pct:.1f}%")
    say("")
    say(f"excluded points ({len(excluded)}), by rule of {EXCLUSIONS.name}:")
    for rule in excludes:
        say(f"  {rule['points']:5d}  {rule['kind']} {rule['glob']} /{rule['regex'].pattern}/: "
            f"{rule['reason']}")
        if rule["points"] == 0 and points:
            problems.append(f"{EXCLUSIONS.name}:{rule['line']}: exclusion matches no point")
    unbuilt = rtl_files_unbuilt(built) if points else []
    say("")
    say(f"RTL files with no coverage point in any build ({len(unbuilt)}; packages and "
        f"interfaces hold no statements):")
    for path in unbuilt:
        say(f"  {path}")
    say("")
    say(f"cover points (cover properties of dv/assertions, covergroup bins):")
    covers = cover_points(points, src)
    for name in sorted(covers):
        entry = covers[name]
        if entry["count"]:
            if name in misses:
                problems.append(f"cover point {name} is hit but listed as a miss")
            say(f"  hit   {name:44s} {entry['count']:>10d}  in {', '.join(sorted(entry['builds']))}")
        else:
            reason = misses.get(name)
            say(f"  MISS  {name:44s} {'':>10s}  {reason or 'no reason given'}")
            if reason is None:
                problems.append(f"cover point {name} missed with no reason in {EXCLUSIONS.name}")
    for name in sorted(set(misses) - set(covers)):
        if points:
            problems.append(f"{EXCLUSIONS.name}: miss {name} names no cover point")
    for name in declared_covers(src):
        if points and name not in covers:
            say(f"  ABSENT {name}: in no build")
            problems.append(f"cover property {name} is in no coverage build (checker not bound)")
    rows, plan_problems = plan_points(build)
    problems += plan_problems
    say("")
    say("test plan cover points of the hash table (dv/tests/unit/match_lane/ml_cover.py):")
    if not rows:
        say("  none recorded")
    for rec in rows:
        for name, count in sorted(rec["points"].items()):
            state = "hit " if count else "MISS"
            say(f"  {state}  {rec['test']}, config {rec['config']}: {name:24s} {count:>8d}")
            if not count:
                problems.append(f"test plan cover point {name} missed in {rec['test']}")
    say("")
    say(f"unhit RTL points ({len(unhit)}) in {out / 'unhit.txt'}")
    (out / "unhit.txt").write_text("".join(
        f"{path}:{num}: {kind} {comment}: {text}\n" for path, num, kind, comment, text in unhit))
    for note in notes:
        say(f"note: {note}")
    for text in problems:
        say(f"coverage: FAIL: {text}")
        status = 1
    say(f"coverage: {'passed' if status == 0 else 'failed'}")
    out.mkdir(parents=True, exist_ok=True)
    (out / "report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return status


def main(argv) -> int:
    if len(argv) != 3:
        print("usage: amp_coverage.py BUILD_TEST_DIR OUT_DIR", file=sys.stderr)
        return 2
    return report(Path(argv[1]).resolve(), Path(argv[2]).resolve())


if __name__ == "__main__":
    sys.exit(main(sys.argv))
