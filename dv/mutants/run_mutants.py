"""Mutation run of the RTL: deliberate one-line test bugs, each applied to a copy of the tree.

``candidates`` prints the lines the mutants are drawn from (file:line, tab, text), in file
order: every line of the simulated RTL in rtl/<unit>/ (not rtl/pkg, rtl/if or the *_flat.sv
synthesis wrappers) that holds logic, that is without comments, blank lines, declarations,
module headers, port and parameter connections, enum bodies, elaboration checks ($fatal),
loop headers, the lint sinks of unused bits (unused_*) and the macro-only branches of the
RAM wrappers.

``run`` (make mutants) reads dv/mutants/mutants.tsv; for each mutant it copies rtl/, dv/ and
sw/ into build/mutants/<id>/, checks that the line holds the table's old text exactly,
replaces it by the new text and runs the table's pytest node in that copy. A mutant is
killed when its test fails by a concurrent assertion, by a mismatch against the reference
model or zlib, or by the testbench's cycle watchdog; it survives when the test passes. A
build error, a wall-clock time-out, a text mismatch or a failure of any other kind is an
error. Every test named in the table also runs once on an unmutated copy (build/mutants/base)
and must pass there, or it would kill nothing. The run fails on an error, on a failing base
test and on a survivor that the table does not mark waived or equivalent (the eqy scripts
dv/mutants/eqy/<id>*.eqy of an equivalent mutant run here and must prove it). The base runs
come first, then the mutants, nproc / 2 at a time (each build takes two jobs); with ccache on
PATH the copies' builds share a compiler cache. A drawn line that later edits moved is found
by its old text, which must then occur exactly once in the file.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
EQY_DIR = REPO / "dv" / "mutants" / "eqy"
COPY_DIRS = ("rtl", "dv", "sw")
RESULTS = ("killed", "survived", "waived", "equivalent")
TIME_LIMIT = 2400  # wall-clock seconds per test run, build included (a time-out is an error)

# --- candidate lines -----------------------------------------------------------------------
SKIP_DIRS = ("pkg", "if")
DECL = re.compile(r"^(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|"
                  r"genvar|localparam|parameter|typedef|import|function|endfunction|task|"
                  r"endtask|interface|modport|automatic|`)\b")
TYPED_DECL = re.compile(r"^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
                        r"(\s*,\s*[A-Za-z_]\w*)*\s*;$")
LOGIC = re.compile(r"(<=|[^=!<>]=[^=]|==|!=|&&|\|\||[!~^&|+\-*<>?])")
FOR_HEAD = re.compile(r"^(end\s+)?(else\s+)?for\s*\(")
UNUSED = re.compile(r"^(assign\s+)?unused\w*\s*=")  # lint sinks of unused bits: no function
MACRO_DEFINES = ("AMP_ASAP7_MACROS", "AMP_ASAP7_CELLS")


def candidate_files():
    files = []
    for path in sorted((REPO / "rtl").glob("*/*.sv")):
        if path.parent.name in SKIP_DIRS or path.stem.endswith("_flat"):
            continue
        files.append(path)
    return files


def _strip_comments(lines):
    """Lines without // and /* */ comments (a block comment may span lines)."""
    out = []
    in_block = False
    for raw in lines:
        text = ""
        i = 0
        while i < len(raw):
            if in_block:
                end = raw.find("*/", i)
                if end < 0:
                    i = len(raw)
                else:
                    in_block = False
                    i = end + 2
            elif raw.startswith("/*", i):
                in_block = True
                i += 2
            elif raw.startswith("//", i):
                break
            elif raw[i] == '"':
                end = raw.find('"', i + 1)
                end = len(raw) if end < 0 else end + 1
                text += raw[i:end]
                i = end
            else:
                text += raw[i]
                i += 1
        out.append(text.strip())
    return out


def candidates(path: Path):
    """(line number, text) of the candidate lines of one file."""
    raw = path.read_text().splitlines()
    code = _strip_comments(raw)
    found = []
    in_header = False  # module header: from 'module' to the ');' that ends the port list
    in_decl = False  # a declaration statement that goes on past its first line
    in_enum = 0  # brace depth inside a typedef body
    macro_branch = []  # per `ifdef level: True while in a macro-only branch
    for idx, text in enumerate(code):
        num = idx + 1
        if text.startswith("`ifdef") or text.startswith("`ifndef"):
            name = text.split()[1] if len(text.split()) > 1 else ""
            is_macro = name in MACRO_DEFINES
            macro_branch.append(is_macro if text.startswith("`ifdef") else False)
            continue
        if text.startswith("`else") and macro_branch:
            macro_branch[-1] = False
            continue
        if text.startswith("`endif") and macro_branch:
            macro_branch.pop()
            continue
        skip = any(macro_branch)
        if text.startswith("module"):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;$", text):
                in_header = False
            continue
        if in_enum:
            in_enum += text.count("{") - text.count("}")
            continue
        if text.startswith("typedef") and "{" in text:
            in_enum = text.count("{") - text.count("}")
            continue
        if in_decl:
            if text.endswith(";"):
                in_decl = False
            continue
        if not text:
            continue
        if DECL.match(text) or TYPED_DECL.match(text):
            if not text.endswith(";") and not text.startswith(("`", "endmodule",
                                                               "endfunction", "endtask")):
                in_decl = not text.startswith(("function", "task"))
            continue
        if skip or text.startswith((".", ")", "#(")) or "$fatal" in text or "$error" in text:
            continue
        if FOR_HEAD.match(text) or "gen_check" in text or UNUSED.match(text):
            continue
        nxt = next((c for c in code[idx + 1:idx + 4] if c), "")
        if "$fatal" in nxt:
            continue
        if not LOGIC.search(text):
            continue
        found.append((num, raw[idx].strip()))
    return found


def cmd_candidates(_args):
    for path in candidate_files():
        rel = path.relative_to(REPO)
        for num, text in candidates(path):
            print(f"{rel}:{num}\t{text}")
    return 0


# --- the table -------------------------------------------------------------------------------
def read_table():
    rows = []
    with open(TABLE, newline="", encoding="utf-8") as fh:
        lines = [ln for ln in fh if not ln.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        rows.append(row)
    return rows


# --- one run -----------------------------------------------------------------------------
def make_copy(dest: Path):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in COPY_DIRS:
        shutil.copytree(REPO / name, dest / name, ignore=shutil.ignore_patterns("__pycache__"))


def apply_mutant(dest: Path, row) -> str:
    """Replaces the table's old text by its new text on the line; '' or the mismatch."""
    path = dest / row["file"]
    lines = path.read_text().split("\n")
    num = int(row["line"])
    if not 1 <= num <= len(lines) or lines[num - 1].strip() != row["old"]:
        # The drawn line moved with later edits of the file: take it where the file holds the
        # table's old text exactly once; anywhere else, or more than once, is a mismatch.
        hits = [k + 1 for k, text in enumerate(lines) if text.strip() == row["old"]]
        if len(hits) != 1:
            return (f"{row['file']}:{num} does not hold the table's old text, and the file "
                    f"holds it {len(hits)} times")
        print(f"mutants: {row['id']}: old text found at {row['file']}:{hits[0]} (table: "
              f"{num})", flush=True)
        num = hits[0]
    line = lines[num - 1]
    if row["new"] == row["old"]:
        return "new text equals old text"
    indent = line[:len(line) - len(line.lstrip())]
    lines[num - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return ""


ASSERTION = re.compile(r"Assertion failed|%Error: .*\.sv:\d+: .*Assert|_A\b.*failed|"
                       r"failed assertion", re.IGNORECASE)
WATCHDOG = re.compile(r"watchdog: (no progress|\d+ cycles(, over the limit| passed))")
# A bench's own "no result" answers are read from pytest's exception lines ("E ..."): pytest
# also lists the source of the check that raised, which holds the same words.
CRASH = re.compile(r"^E\s.*(ended without a result|no test ran)|simulation crashed|"
                   r"Segmentation fault|core dumped", re.MULTILINE)
# Every bench's check phase reports its scoreboard and checker errors (outputs against the
# reference model or zlib) under "<test> FAILED at cycle"; a pytest-level check raises
# AssertionError.
MISMATCH = re.compile(r"FAILED at cycle|AssertionError")


def classify(rc: int, log: str, timed_out: bool, built: bool) -> tuple:
    """(outcome, reason) of one test run: passed, or killed (assertion, mismatch, watchdog),
    or error (build, time-out, other)."""
    if timed_out:
        return "error", "wall-clock time-out"
    if rc == 0 and re.search(r"\b1 passed\b", log):
        return "passed", ""
    if rc == 0:
        return "error", "pytest passed without one passed test"
    if not built:
        return "error", "build failed"
    if ASSERTION.search(log):
        return "killed", "assertion"
    if WATCHDOG.search(log):
        return "killed", "watchdog"
    if CRASH.search(log):
        return "error", "simulation crashed or wrote no result"
    if re.search(r"\b1 failed\b", log) and MISMATCH.search(log):
        return "killed", "mismatch"
    return "error", f"test failed for another reason (pytest exit {rc})"


def built_ok(build: Path) -> bool:
    """A simulation executable was linked in the copy's build folder."""
    for path in build.rglob("*"):
        if path.is_file() and os.access(path, os.X_OK) and path.parent.name != "bin" \
                and path.suffix == "" and "venv" not in path.parts:
            if path.stat().st_size > 100000:
                return True
    return False


def sim_logs(build: Path, since: float) -> str:
    """The simulation logs written under ``build`` since ``since`` (the unit benches write
    their simulator's output there, not to pytest's)."""
    texts = []
    for path in sorted(build.rglob("*.log")):
        if path.name != "build.log" and path.stat().st_mtime >= since:
            texts.append(path.read_text(errors="replace"))
    return "\n".join(texts)


def run_test(dest: Path, node: str, python: str, tag: str, run_id: str) -> tuple:
    build = dest / "build"
    build.mkdir(exist_ok=True)
    name = re.sub(r"[^\w.-]+", "_", node.split("::")[-1])[:100]
    log_path = dest / f"pytest_{name}.log"
    env = dict(os.environ, AMP_BUILD=str(build), TMPDIR="/tmp")
    if shutil.which("ccache"):
        # The copies differ from the base copy in one line: Verilator's generated C++ is the
        # same in most files, so a compiler cache shared by the copies (paths taken relative
        # to build/mutants) compiles only what the mutant changed.
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(dest.parent / "ccache"),
                   CCACHE_BASEDIR=str(dest.parent), CCACHE_NOHASHDIR="1")
    # The unit benches rebuild once per test run id: the runs on one copy share their builds.
    env["PYTEST_XDIST_TESTRUNUID"] = f"mutants-{run_id}"
    cmd = [python, "-m", "pytest", "-p", "no:cacheprovider", "-q", "-s", "-rA",
           "--junitxml", str(dest / f"results_{name}.xml"), node]
    start = time.time()
    timed_out = False
    with open(log_path, "w", encoding="utf-8") as log:
        proc = subprocess.Popen(cmd, cwd=dest, env=env, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            rc = proc.wait(timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            rc, timed_out = -9, True
    text = log_path.read_text(errors="replace") + sim_logs(build, start)
    outcome, reason = classify(rc, text, timed_out, built_ok(build))
    secs = time.time() - start
    print(f"mutants: {tag}: {outcome}{' (' + reason + ')' if reason else ''}, {secs:.0f} s, "
          f"log {log_path}", flush=True)
    return outcome, reason, secs


def run_mutant(row, root: Path, python: str):
    dest = root / row["id"]
    make_copy(dest)
    problem = apply_mutant(dest, row)
    if problem:
        print(f"mutants: {row['id']}: error ({problem})", flush=True)
        return row["id"], "error", problem, 0.0
    outcome, reason, secs = run_test(dest, row["test"], python, row["id"], row["id"])
    if outcome == "passed":
        outcome = "survived"
        if row["result"] == "equivalent":
            outcome = "equivalent" if run_eqy(row, root) else "survived"
    return row["id"], outcome, reason, secs


def run_base(node: str, dest: Path, python: str):
    outcome, reason, secs = run_test(dest, node, python, f"base {node}", "base")
    return node, outcome, reason, secs


def run_eqy(row, root: Path) -> bool:
    """Runs every dv/mutants/eqy/<id>*.eqy with gold/ linked to the tree and gate/ to the
    mutated copy; True only if each proves the designs equivalent."""
    scripts = sorted(EQY_DIR.glob(f"{row['id']}*.eqy"))
    if not scripts:
        print(f"mutants: {row['id']}: marked equivalent, but no {EQY_DIR}/{row['id']}*.eqy")
        return False
    dest = root / row["id"] / "eqy"
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    (dest / "gold").symlink_to(REPO)
    (dest / "gate").symlink_to(root / row["id"])
    env = dict(os.environ, TMPDIR="/tmp")
    ok = True
    for script in scripts:
        work = dest / script.stem
        try:
            proc = subprocess.run(["eqy", "-f", "-d", str(work), str(script)], cwd=dest,
                                  env=env, capture_output=True, text=True, timeout=TIME_LIMIT)
            (dest / f"{script.stem}.log").write_text(proc.stdout + proc.stderr)
            proved = proc.returncode == 0 and "DONE (PASS" in proc.stdout
        except subprocess.TimeoutExpired:
            proved = False
        print(f"mutants: {row['id']}: eqy {script.name}: "
              f"{'proved equivalent' if proved else 'NOT proved'} (log {dest}/{script.stem}.log)")
        ok &= proved
    return ok


def cmd_run(args):
    rows = read_table()
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    if not rows:
        print("mutants: no mutant in the table")
        return 1
    root = Path(args.build).resolve() / "mutants"
    root.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs // 2)
    nodes = sorted({r["test"] for r in rows})
    start = time.time()
    if not args.no_base:
        make_copy(root / "base")
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        # The base runs first: their builds fill the compiler cache that the mutants' builds
        # then take most of their objects from.
        base = [] if args.no_base else [pool.submit(run_base, node, root / "base", args.python)
                                        for node in nodes]
        base_results = [f.result() for f in base]
        futures = [pool.submit(run_mutant, row, root, args.python) for row in rows]
        results = {f.result()[0]: f.result()[1:] for f in futures}
    failed = False
    print("mutants: summary")
    for node, outcome, reason, _secs in base_results:
        if outcome != "passed":
            failed = True
            print(f"  base {node}: {outcome} {reason}: a test that fails unmutated kills nothing")
    counts = {}
    summary = ["id\tverdict\treason\tseconds"]
    for row in rows:
        outcome, reason, secs = results[row["id"]]
        want = row["result"]
        verdict = outcome
        if outcome == "survived" and want == "waived":
            verdict = "waived"
        counts[verdict] = counts.get(verdict, 0) + 1
        summary.append(f"{row['id']}\t{verdict}\t{reason}\t{secs:.0f}")
        bad = verdict in ("survived", "error")
        failed |= bad
        print(f"  {row['id']} {row['kind']:8} {row['file']}:{row['line']} {verdict}"
              f"{' (' + reason + ')' if reason else ''}, {secs:.0f} s, {row['test']}"
              f"{'  <-- FAIL' if bad else ''}")
    (root / "results.tsv").write_text("\n".join(summary) + "\n")
    waived = sum(1 for r in rows if r["result"] == "waived")
    if waived > 2:
        print(f"mutants: {waived} mutants marked waived; at most two may be")
        failed = True
    total = ", ".join(f"{v} {k}" for k, v in sorted(counts.items()))
    print(f"mutants: {len(rows)} mutants: {total}; wall time {time.time() - start:.0f} s with "
          f"{jobs} at a time")
    print("mutants: FAILED" if failed else "mutants: passed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    sub = parser.add_subparsers(dest="cmd", required=True)
    sub.add_parser("candidates", help="print the candidate lines")
    run = sub.add_parser("run", help="run every mutant of the table")
    run.add_argument("--build", default=str(REPO / "build"))
    run.add_argument("--python", default=sys.executable)
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run.add_argument("--only", default="", help="comma-separated mutant ids")
    run.add_argument("--no-base", action="store_true", help="skip the unmutated runs")
    args = parser.parse_args()
    return cmd_candidates(args) if args.cmd == "candidates" else cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
