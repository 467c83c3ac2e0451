"""Build and run of the unit testbenches through cocotb_tools.runner on Verilator.

One build per testbench and configuration, in $AMP_BUILD/unit/<bench>_cfg<n>, with
assertions on and random initial state (--x-assign unique --x-initial unique, run with
+verilator+rand+reset+2 and a fixed seed). Each test module runs in its own simulator process,
so a failing concurrent assertion (which stops Verilator) fails exactly that test; a run that
writes no result, or whose log shows an assertion or error message, fails too. A failed run
raises AssertionError with the failed tests and the log's error lines, so that an
expected-failure mark can tell one failure from another.

Macro branch: with ``macros`` (default: the environment variable AMP_MACROS=1) the build
defines AMP_ASAP7_MACROS, so that RAM wrappers over 4,096 bits tile the ASAP7 macros, and adds
their simulation models (dv/models/amp_macro_models.f); it lives in <bench>_cfg<n>_macros.

Coverage: with AMP_COVERAGE=1 (set by make test) the build also counts lines, branches and
user cover points (COVERAGE_ARGS, marked by the file coverage.on in the build folder), and
each test module's run writes coverage_<module>.dat there, which make coverage merges. A
coverage run that writes no coverage file fails.
"""

import fcntl
import os
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner as cocotb_runner

UNIT = Path(__file__).resolve().parent
REPO = UNIT.parents[2]
if str(REPO / "dv" / "tests" / "top") not in sys.path:
    sys.path.insert(0, str(REPO / "dv" / "tests" / "top"))

# The runner of the top-level builds: the same C++ optimisation and bytecode folder.
from amp_sim import AmpVerilator  # noqa: E402
BUILD_JOBS = 2
FAIL_PATTERNS = re.compile(r"(%Error|Assertion failed|%Fatal| ERROR )")
MACRO_MODELS_F = "dv/models/amp_macro_models.f"
# Line and branch coverage (Verilator's line coverage counts both) and cover properties and
# covergroups (user coverage); no toggle coverage (the requirement is lines and branches).
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_MARK = "coverage.on"
# Generated functions split at about 1,000 statements (the model is the same): gcc's time on a
# function grows faster than its length: the inflate lane's bench (with the Zstandard block
# decoder) compiles in about two thirds of the processor time it took unsplit.
SPLIT_ARGS = ["--output-split-cfuncs", "1000"]


def build_root() -> Path:
    return Path(os.environ.get("AMP_BUILD", REPO / "build")).resolve() / "unit"


def macros_default(macros=None) -> bool:
    """``macros`` if given, otherwise whether the environment asks for the macro branch."""
    return os.environ.get("AMP_MACROS", "0") == "1" if macros is None else bool(macros)


def coverage_default() -> bool:
    """Whether the environment asks for coverage builds (AMP_COVERAGE=1)."""
    return os.environ.get("AMP_COVERAGE", "0") == "1"


def build_dir(bench: str, config: int, macros=None) -> Path:
    suffix = "_macros" if macros_default(macros) else ""
    return build_root() / f"{bench}_cfg{config}{suffix}"


def file_list(path: str) -> list:
    """Paths of a .f file list (one repository-relative path a line)."""
    lines = (REPO / path).read_text().split()
    return [REPO / line for line in lines if line and not line.startswith("//")]


def unit_checkers(prefixes) -> list:
    """Checker modules of the unit in dv/assertions (files starting with one of ``prefixes``),
    the bind files last."""
    found = sorted(p for p in (REPO / "dv" / "assertions").glob("*.sv")
                   if p.name.startswith(tuple(prefixes)))
    return [p for p in found if "bind" not in p.name] + [p for p in found if "bind" in p.name]


def _python_path(bench_dir: Path):
    for sub in (bench_dir, UNIT, REPO / "dv" / "model", REPO / "dv" / "tb"):
        if str(sub) not in sys.path:
            sys.path.insert(0, str(sub))


def build(bench: str, top: str, sources: list, config: int, macros=None) -> Path:
    """Build ``top`` for ``config`` once per test run (shared by pytest-xdist workers); with
    ``macros`` (see the module text) on the macro branch of the RAM wrappers."""
    macros = macros_default(macros)
    out = build_dir(bench, config, macros)
    defines = COVERAGE_ARGS if coverage_default() else []
    if macros:
        sources = list(sources) + file_list(MACRO_MODELS_F)
        defines = defines + ["+define+AMP_ASAP7_MACROS"]
    out.mkdir(parents=True, exist_ok=True)
    run_id = os.environ.get("PYTEST_XDIST_TESTRUNUID", f"pid{os.getpid()}")
    stamp = out / "built.stamp"
    with open(out / "build.lock", "w", encoding="utf-8") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == run_id:
            return out
        for old in (stamp, out / COVERAGE_MARK):
            if old.exists():
                old.unlink()
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
        runner = AmpVerilator()
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=top,
            build_dir=str(out),
            parameters={"Config": config},
            build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTITOP"]
            + SPLIT_ARGS + defines,
            log_file=str(out / "build.log"),
        )
        if coverage_default():
            (out / COVERAGE_MARK).write_text(" ".join(COVERAGE_ARGS))
        stamp.write_text(run_id)
    return out


def run(bench: str, top: str, bench_dir: Path, config: int, module: str, seed: int,
        macros=None):
    """Run the cocotb test module ``module`` on the build of ``bench`` for ``config`` (on the
    macro branch with ``macros``) and fail unless every test in it passed and the log is free
    of assertion and error messages."""
    _python_path(bench_dir)
    out = build_dir(bench, config, macros)
    results = out / f"results_{module}.xml"
    log = out / f"{module}.log"
    coverage = (out / COVERAGE_MARK).is_file()
    cov_file = out / f"coverage_{module}.dat"
    for path in (results, log, cov_file):
        if path.exists():
            path.unlink()
    runner = AmpVerilator()
    try:
        _run_test(runner, module, top, out, results, seed, config, log,
                  cov_file if coverage else None)
    except RuntimeError as exc:  # the simulator exited with an error: report its messages
        text = log.read_text(errors="replace") if log.exists() else ""
        bad = [ln for ln in text.splitlines() if FAIL_PATTERNS.search(ln)]
        raise AssertionError(f"{module}, config {config}, seed {seed} (log {log}): {exc}\n"
                             + "\n".join(bad[:20])) from None
    except SystemExit as exc:  # under pytest the runner exits when a test or the simulator failed
        _check(module, config, seed, results, log)
        raise AssertionError(f"{module}, config {config}, seed {seed} (log {log}): the runner "
                             f"exited with {exc.code}") from None
    _check(module, config, seed, results, log)
    if coverage and not cov_file.is_file():
        raise AssertionError(f"{module}, config {config}: coverage build wrote no {cov_file}")


def _run_test(runner, module, top, out, results, seed, config, log, cov_file):
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if cov_file is not None:
        plusargs.append(f"+verilator+coverage+file+{cov_file}")
    runner.test(
        test_module=module,
        hdl_toplevel=top,
        hdl_toplevel_lang="verilog",
        build_dir=str(out),
        test_dir=str(out),
        results_xml=str(results),
        seed=seed,
        plusargs=plusargs,
        extra_env={"AMP_CONFIG": str(config), "AMP_SEED": str(seed),
                   "AMP_BUILD": str(build_root().parent)},
        log_file=str(log),
    )


def _check(module, config, seed, results, log):
    where = f"{module}, config {config}, seed {seed} (log {log})"
    assert results.is_file(), f"{where}: the simulation ended without a result"
    cases = ElementTree.parse(results).getroot().findall(".//testcase")
    assert cases, f"{where}: no test ran"
    failed = [c.get("name") for c in cases
              if c.find("failure") is not None or c.find("error") is not None]
    text = log.read_text(errors="replace") if log.exists() else ""
    bad_lines = [ln for ln in text.splitlines() if FAIL_PATTERNS.search(ln)]
    assert not failed, f"{where}: failed {failed}\n" + "\n".join(bad_lines[:20])
    assert not bad_lines, f"{where}: log reports\n" + "\n".join(bad_lines[:20])
