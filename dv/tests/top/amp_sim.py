"""Builds amp_cde_top with cocotb_tools.runner and runs one cocotb test per simulation.

One build per (configuration, assertion setting) under $AMP_BUILD (default build/dv),
shared by every test of a session and by parallel pytest workers (a file lock; a stamp of the
sources and arguments skips a build that is up to date). Each test runs in its own simulation,
so a failing concurrent assertion ($stop) fails that test and no other; a simulation that
ends without a passing result (crash, $stop, time-out) fails.

Macro branch: with ``macros`` (default: the environment variable AMP_MACROS=1) the build
defines AMP_ASAP7_MACROS, so that RAM wrappers over 4,096 bits tile the ASAP7 macros, and adds
their simulation models (dv/models/amp_macro_models.f); its folder name ends in _macros.

Coverage: with AMP_COVERAGE=1 (set by make test) the build also counts lines, branches and
the cover properties and covergroups (COVERAGE_ARGS); its folder name ends in _cov, and each
run writes coverage.dat into its run folder, which make coverage merges. A coverage run that
writes no coverage.dat fails.

Runner: AmpVerilator, cocotb's Verilator runner with the C++ optimisation of MAKE_ARGS and a
bytecode folder for the simulations' Python under $AMP_BUILD (PYCACHE); the unit benches
(dv/tests/unit/unit_sim.py) use it too.

Run as a script with ``--prebuild``, it makes the top-level builds of make test (both
configurations, behavioural RAMs and macro branch) at once, in parallel processes, so that no
test worker waits for a build that starts only when its first test is reached.
"""

import argparse
import fcntl
import hashlib
import json
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results

REPO = Path(__file__).resolve().parents[3]
TB_DIR = REPO / "dv" / "tb"
TC_DIR = Path(__file__).resolve().parent / "tc"
MODEL_DIR = REPO / "dv" / "model"
CASES_DIR = REPO / "dv" / "tests" / "cases"
TOP = "amp_cde_top"
RTL_F = Path(os.environ.get("AMP_RTL_F", REPO / "rtl" / "amp_cde.f"))
CHK_F = Path(os.environ.get("AMP_CHK_F", REPO / "dv" / "assertions" / "amp_chk.f"))
BUILD_JOBS = 2
PUBLIC_VLT = Path(__file__).resolve().parent / "amp_top_public.vlt"
MACRO_MODELS_F = REPO / "dv" / "models" / "amp_macro_models.f"

# Random initial state: every undefined bit and every initial value random per run.
X_ARGS = ["--x-assign", "unique", "--x-initial", "unique"]
# The server top makes one sequential-update function of about 18,000 lines, which gcc at -Os
# took over 20 minutes to compile on a loaded machine; with functions split, the whole server
# build and one test took under 10 minutes on the same machine (the model is the same).
SPLIT_ARGS = ["--output-split-cfuncs", "1000"]
WARN_ARGS = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SYMRSVDWORD"]
# Line and branch coverage (Verilator's line coverage counts both) and the cover properties
# and covergroups of the checkers (user coverage). Toggle coverage is not collected: the
# requirement is lines and branches.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILE = "coverage.dat"


# C++ optimisation, as make variables of Verilator's verilated.mk. Verilator's runtime library
# (OPT_GLOBAL: verilated.cpp, its VPI, coverage and assertion-control code; the model asks
# the assertion control once per assertion evaluated, which at -Os took about 6% of a server
# simulation's processor time) is compiled at -O3 rather than -Os (a few files: little more
# build time). The model's own files stay at Verilator's default -Os (OPT_FAST): at -O2 a
# bring-up simulation was no faster. With PYCACHE below, 28 top-level tests took 21% less
# processor time in all (doc/known_issues.rst, "Verification and build").
MAKE_ARGS = ["OPT_GLOBAL=-O3"]
# Bytecode of the simulations' Python (the testbench, the model, cocotb, pyuvm and the
# assertion rewriting of cocotb's pytest hook), kept under the build root so that each
# simulation does not compile it again, even where PYTHONDONTWRITEBYTECODE is set.
PYCACHE = "pycache"


class AmpVerilator(cocotb_runner.Verilator):
    """The cocotb Verilator runner with the project's C++ optimisation (MAKE_ARGS) and a
    shared bytecode folder for the simulations (PYCACHE under the build root)."""

    def build(self, *args, build_dir="sim_build", **kwargs):
        # make keeps objects whose sources did not change: the runtime library's objects of
        # a folder built with other MAKE_ARGS are removed, so that they are compiled again.
        marker = Path(build_dir) / "make_args.txt"
        if not marker.is_file() or marker.read_text() != " ".join(MAKE_ARGS):
            for obj in Path(build_dir).glob("verilated*.o"):
                obj.unlink()
        super().build(*args, build_dir=build_dir, **kwargs)
        marker.write_text(" ".join(MAKE_ARGS))

    def _build_command(self):
        cmds = super()._build_command()
        cmds[1] = cmds[1] + MAKE_ARGS
        return cmds

    def _set_env_test(self):
        super()._set_env_test()
        self.env.pop("PYTHONDONTWRITEBYTECODE", None)
        self.env["PYTHONPYCACHEPREFIX"] = str(build_root().resolve() / PYCACHE)


class PortsOnlyVerilator(AmpVerilator):
    """The project's Verilator runner without cocotb's ``--public-flat-rw``:
    amp_top_public.vlt makes only the top-level ports visible to VPI."""

    def _build_command(self):
        cmds = super()._build_command()
        cmds[0] = [arg for arg in cmds[0] if arg != "--public-flat-rw"]
        return cmds


def get_runner(_name: str = "verilator"):
    return PortsOnlyVerilator()


def build_root() -> Path:
    return Path(os.environ.get("AMP_BUILD", REPO / "build" / "dv"))


def read_filelist(path: Path, base: Path = REPO) -> list:
    """Source files of a .f list (paths relative to the repository root, ``-f`` nesting,
    ``//`` and ``#`` comments); ``+incdir+`` and other options are returned as they are."""
    out = []
    if not path.is_file():
        raise FileNotFoundError(f"file list {path} not found")
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            out += read_filelist(_resolve(line[3:].strip(), base), base)
        elif line.startswith("+") or line.startswith("-"):
            out.append(line)
        else:
            out.append(str(_resolve(line, base)))
    return out


def _resolve(name: str, base: Path) -> Path:
    p = Path(name)
    return p if p.is_absolute() else base / p


def _stamp(items: list) -> str:
    h = hashlib.sha256()
    for item in items:
        h.update(item.encode())
        p = Path(item)
        if p.is_file():
            h.update(p.read_bytes())
    return h.hexdigest()


def macros_default(macros=None) -> bool:
    """``macros`` if given, otherwise whether the environment asks for the macro branch."""
    return os.environ.get("AMP_MACROS", "0") == "1" if macros is None else bool(macros)


def coverage_default(coverage=None) -> bool:
    """``coverage`` if given, otherwise whether the environment asks for coverage builds."""
    return os.environ.get("AMP_COVERAGE", "0") == "1" if coverage is None else bool(coverage)


def build(config: int, asserts: bool = True, macros=None, coverage=None) -> Path:
    """Build (or reuse) the simulation of amp_cde_top for one configuration; returns its
    folder. With ``asserts`` the protocol checkers of amp_chk.f are bound and assertions on;
    with ``macros`` (see the module text) the RAM wrappers take their macro branch; with
    ``coverage`` (default: AMP_COVERAGE=1) the build counts coverage."""
    macros = macros_default(macros)
    coverage = coverage_default(coverage)
    name = f"top_cfg{config}_{'assert' if asserts else 'noassert'}"
    name += "_macros" if macros else ""
    name += "_cov" if coverage else ""
    bdir = build_root() / name
    bdir.mkdir(parents=True, exist_ok=True)
    entries = read_filelist(RTL_F)
    if asserts:
        entries += read_filelist(CHK_F)
    if macros:
        entries += read_filelist(MACRO_MODELS_F) + ["+define+AMP_ASAP7_MACROS"]
    sources = [e for e in entries if not e.startswith(("+", "-"))]
    opts = [e for e in entries if e.startswith(("+", "-"))]
    args = X_ARGS + SPLIT_ARGS + WARN_ARGS + opts + ([] if asserts else ["--no-assert"])
    args += COVERAGE_ARGS if coverage else []
    sources = [str(PUBLIC_VLT)] + sources
    stamp = _stamp(sources + args + MAKE_ARGS + [str(config), sys.version])
    with open(bdir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = bdir / ".stamp"
        if stamp_file.is_file() and stamp_file.read_text() == stamp \
                and (bdir / TOP).is_file():
            return bdir
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
        runner = get_runner("verilator")
        runner.build(
            sources=sources,
            hdl_toplevel=TOP,
            parameters={"Config": config},
            build_args=args,
            build_dir=str(bdir),
            timescale=("1ns", "1ps"),
            always=True,
        )
        stamp_file.write_text(stamp)
    return bdir


def build_netlist(netlist: Path, cells: list) -> Path:
    """Build (or reuse) the simulation of a synthesized amp_cde_top netlist (one
    configuration, elaborated by synthesis, so no parameter): the netlist, the standard-cell
    models ``cells`` (the platform's Verilog views) and the project's macro models
    (dv/models). No protocol checker is bound (they name RTL signals); random initial state as
    in the RTL builds, so every flop starts at a random value."""
    netlist = Path(netlist)
    if not netlist.is_file():
        raise FileNotFoundError(f"netlist {netlist} not found (make synth SYNTH_TOP={TOP} "
                                f"CONFIG=1 writes it)")
    if not cells:
        raise FileNotFoundError("no standard-cell models given")
    bdir = build_root() / "netlist"
    bdir.mkdir(parents=True, exist_ok=True)
    macros = [e for e in read_filelist(MACRO_MODELS_F) if not e.startswith(("+", "-"))]
    sources = [str(PUBLIC_VLT)] + [str(c) for c in cells] + macros + [str(netlist)]
    args = X_ARGS + SPLIT_ARGS + WARN_ARGS + ["-Wno-SPECIFYIGN", "--no-assert"]
    stamp = _stamp(sources + args + MAKE_ARGS + [sys.version])
    with open(bdir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = bdir / ".stamp"
        if stamp_file.is_file() and stamp_file.read_text() == stamp \
                and (bdir / TOP).is_file():
            return bdir
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("AMP_NETLIST_JOBS", "4"))
        runner = get_runner("verilator")
        runner.build(
            sources=sources,
            hdl_toplevel=TOP,
            build_args=args,
            build_dir=str(bdir),
            timescale=("1ns", "1ps"),
            always=True,
        )
        stamp_file.write_text(stamp)
    return bdir


def run(bdir: Path, module: str, testcase: str, params: dict, seed: int,
        name: str = None) -> dict:
    """Run one cocotb test (``testcase``, a pyuvm test class in dv/tests/top/tc/<module>.py)
    in a fresh simulation with random initial state; fails unless it passed."""
    for d in (TB_DIR, TC_DIR, MODEL_DIR, CASES_DIR):
        if str(d) not in sys.path:
            sys.path.insert(0, str(d))
    label = name or f"{testcase}_{seed}"
    tdir = bdir / "runs" / _safe(label)
    tdir.mkdir(parents=True, exist_ok=True)
    results = (tdir / "results.xml").resolve()
    cov_file = (tdir / COVERAGE_FILE).resolve()
    for stale in (results, cov_file):
        if stale.exists():
            stale.unlink()
    env = {
        "AMP_PARAMS": json.dumps(dict(params, seed=seed)),
        "AMP_BUILD": str(build_root()),
        "PYTHONPATH": os.pathsep.join(str(d) for d in (TB_DIR, TC_DIR, MODEL_DIR, CASES_DIR)),
    }
    runner = get_runner("verilator")
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    coverage = bdir.name.endswith("_cov")
    if coverage:
        plusargs.append(f"+verilator+coverage+file+{cov_file}")
    try:
        runner.test(
            test_module=module,
            testcase=testcase,
            hdl_toplevel=TOP,
            hdl_toplevel_lang="verilog",
            build_dir=str(bdir),
            test_dir=str(tdir),
            results_xml=str(results),
            extra_env=env,
            plusargs=plusargs,
            seed=seed,
            timescale=("1ns", "1ps"),
        )
    except (SystemExit, RuntimeError) as exc:
        raise AssertionError(f"{label}: simulation exited ({exc}); seed {seed}, log in {tdir}")
    if not results.is_file():
        raise AssertionError(f"{label}: no results (simulation crashed or stopped); seed {seed}"
                             f", log in {tdir}")
    total, failed = get_results(results)
    if total < 1 or failed:
        raise AssertionError(f"{label}: {failed} of {total} cocotb tests failed; seed {seed}, "
                             f"parameters {params}; log in {tdir}")
    if coverage and not cov_file.is_file():
        raise AssertionError(f"{label}: coverage build wrote no {COVERAGE_FILE}; log in {tdir}")
    return {"dir": tdir, "results": results}


def result_file(folder: str, label: str) -> Path:
    """``build_root()/folder/label.json``, for a simulation to write its findings to: the
    folder made, a file left by an earlier run removed."""
    path = build_root() / folder / f"{label}.json"
    path.parent.mkdir(parents=True, exist_ok=True)
    if path.exists():
        path.unlink()
    return path


def _safe(text: str) -> str:
    return "".join(c if c.isalnum() or c in "-_." else "_" for c in text)[:120]


# The top-level builds that make test uses: (configuration, macro branch), assertions on;
# None takes the environment's default (AMP_MACROS), as the tests' top_build fixture does.
PREBUILDS = ((0, None), (1, None), (0, True), (1, True))


def _prebuild(item) -> str:
    config, macros = item
    return str(build(config, True, macros=macros))


def main(argv) -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--prebuild", action="store_true",
                        help="make every top-level build of make test, in parallel")
    args = parser.parse_args(argv)
    if not args.prebuild:
        parser.print_usage()
        return 2
    with ProcessPoolExecutor(max_workers=len(PREBUILDS)) as pool:
        for item, folder in zip(PREBUILDS, pool.map(_prebuild, PREBUILDS)):
            print(f"prebuild: Config={item[0]} macros={int(macros_default(item[1]))}: {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
