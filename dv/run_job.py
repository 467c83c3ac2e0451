"""Put one file through amp_cde_top (make run): a compress or decompress job in simulation.

    AMP_BUILD=build/run python dv/run_job.py --op compress --fmt gzip --level fast \
        --huff auto --lanes 1 --prime 0 --config 0 --latency 200 --in FILE --out OUT

Builds (or reuses) the Verilator simulation of the configuration under $AMP_BUILD, runs the job
through the top-level testbench (host memory with ``--latency`` cycles from each read request
to its data and from each write to its response, register agent, the scoreboards that check it
against the reference model and Python's zlib) and writes the destination bytes to OUT. With
--chunk n a decompress input goes as stateful jobs of n source bytes on one context record
(first, middle, last), each after the one before, and their outputs, concatenated, are checked
against Python's zlib. With --fmt zstd (decompress) the input is Zstandard frames, and the
output of a job that completes is also compared with the zstandard package's; with --fmt lz4
(decompress) it is one LZ4 block (no size header), the output compared with the lz4 package's
(bounded by dst_cap).

Each run has a folder of its own, $AMP_BUILD/RUN, named by --run or, by default, from the job
(operation, format, level, coding, lanes, priming, input, latency, configuration): it holds
the summary (run_summary.json), the log of the build and the simulation (sim.log) and, unless
--out names another file, the output. The simulation's folder is named after the run as well,
so two runs of different jobs, or with different --run names, never overwrite each other.

What it prints: for every job the completion record as the block wrote it (status, error code
and bit offset, consumed, produced, checksum; the model's value beside a field that differs),
the bytes written (a failed job's partial output), the core cycles from the doorbell write to
the completion record and the consumed and produced bytes per cycle; then the totals, the
block's own counters over the jobs that counted (read through the register port; counters
that stayed at zero are counted, not listed), every problem the checks found and where the
log is. A job that fails, answers UNSUPPORTED or differs from the model is reported like any
other; the exit status is then 1. An input named like a generated case
(dv/tests/cases/gen_cases.py) that does not exist yet is generated first; a bare case name
(``--in mix512k.bin``, the specification's benchmark input) is taken from, or generated into,
$AMP_BUILD/cases.
"""

import argparse
import contextlib
import json
import os
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
for sub in ("dv/tests/top", "dv/tb", "dv/model", "dv/tests/cases"):
    sys.path.insert(0, str(REPO / sub))

import amp_sim  # noqa: E402
import gen_cases  # noqa: E402
from amp_cmpl_scoreboard import AmpCmplScoreboard  # noqa: E402
from amp_job import FORMATS, HUFFS, LEVELS  # noqa: E402

DEFAULT_CASE = "text100000.txt"
DEFAULT_LATENCY = 100
# File name endings of a compress output, by format; a decompress output is plain bytes.
OUT_SUFFIX = {"raw": "deflate", "zlib": "zz", "gzip": "gz"}


def parse(argv):
    ap = argparse.ArgumentParser(prog="run_job.py", description=__doc__.splitlines()[0])
    ap.add_argument("--op", choices=("compress", "decompress"), default="compress")
    ap.add_argument("--fmt", choices=tuple(FORMATS), default="gzip")
    ap.add_argument("--level", choices=tuple(LEVELS), default="fast")
    ap.add_argument("--huff", choices=tuple(HUFFS), default="auto")
    ap.add_argument("--lanes", type=int, default=1)
    ap.add_argument("--prime", type=int, default=0)
    ap.add_argument("--config", type=int, choices=(0, 1), default=0)
    ap.add_argument("--in", dest="inp", default=None,
                    help=f"input file (default: the generated case {DEFAULT_CASE})")
    ap.add_argument("--out", default=None,
                    help="output file (default: out.gz, out.zz, out.deflate or out.bin in the "
                         "run's folder)")
    ap.add_argument("--cap", type=int, default=None, help="dst_cap (default: from the size)")
    ap.add_argument("--latency", type=int, default=DEFAULT_LATENCY,
                    help="memory read latency in cycles, AR to the first R beat (also the "
                         "write-response latency)")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--chunk", type=int, default=None,
                    help="decompress: post the stream as stateful jobs of CHUNK source bytes")
    ap.add_argument("--run", default=None,
                    help="name of the run's folder under $AMP_BUILD (default: from the job)")
    return ap.parse_args(argv)


def input_path(arg, build: Path) -> Path:
    path = Path(arg) if arg else build / "cases" / DEFAULT_CASE
    if not path.is_file() and path.name in gen_cases.CASES:
        if path.parent == Path("."):  # a bare case name: the generated cases' folder
            path = build / "cases" / path.name
    if not path.is_file() and path.name in gen_cases.CASES:
        path.parent.mkdir(parents=True, exist_ok=True)
        # Written under a name of this process and renamed, so that a second run started at
        # the same time never reads a half-written case.
        part = path.with_name(f".{path.name}.{os.getpid()}")
        part.write_bytes(gen_cases.case_bytes(path.name))
        os.replace(part, path)
        print(f"run: generated {path}")
    if not path.is_file():
        raise SystemExit(f"run: input {path} not found")
    return path


def check_options(args):
    """Stop with a message on an option that no descriptor can carry; every other choice,
    one that the specification or this build rejects included, goes to the block, whose
    answer is reported."""
    if not 0 <= args.lanes <= 255:
        raise SystemExit(f"run: --lanes {args.lanes}: the descriptor's lanes field is one byte")
    if not 0 <= args.prime <= 65535:
        raise SystemExit(f"run: --prime {args.prime}: the descriptor's prime_len field is two "
                         f"bytes")
    if args.chunk is not None and (args.op != "decompress" or args.chunk <= 0):
        raise SystemExit("run: --chunk n takes a decompress job and n of at least 1")
    if args.latency < 1:
        raise SystemExit(f"run: --latency {args.latency}: at least 1 cycle")
    if args.run is not None and (not args.run or args.run != amp_sim._safe(args.run)):
        raise SystemExit(f"run: --run {args.run!r}: use letters, digits, '-', '_' and '.' "
                         f"(at most 120)")


def run_name(args, inp: Path) -> str:
    """The run's folder name: --run, or the job's fields, so that two different jobs never
    share a folder."""
    if args.run:
        return args.run
    parts = [args.op, args.fmt]
    if args.op == "compress":
        parts += [args.level, args.huff, f"l{args.lanes}", f"p{args.prime}"]
    if args.chunk:
        parts.append(f"chunk{args.chunk}")
    if args.cap is not None:
        parts.append(f"cap{args.cap}")
    parts += [inp.name, f"lat{args.latency}", f"cfg{args.config}"]
    return amp_sim._safe("-".join(parts))


@contextlib.contextmanager
def logged(log: Path):
    """Sends everything written to the process's standard output and error (the build's and
    the simulator's subprocesses included) to ``log`` while the block is open."""
    sys.stdout.flush()
    sys.stderr.flush()
    saved = (os.dup(1), os.dup(2))
    with open(log, "ab") as handle:
        os.dup2(handle.fileno(), 1)
        os.dup2(handle.fileno(), 2)
        try:
            yield
        finally:
            sys.stdout.flush()
            sys.stderr.flush()
            os.dup2(saved[0], 1)
            os.dup2(saved[1], 2)
            os.close(saved[0])
            os.close(saved[1])


def print_job(job: dict):
    """One job's result as the block wrote it, and the model's fields where they differ."""
    rec = job["record"]
    print(f"run: job {job['name']}: {job['src_bytes']} source bytes")
    if rec is None:
        print(f"  no completion record; {job['written']} bytes written to the destination")
        return
    model = job.get("model") or {}
    for key in ("status", "err_code", "err_bit_offset", "consumed", "produced", "checksum",
                "job_id", "queue", "start_stamp", "end_stamp"):
        text = AmpCmplScoreboard._fmt(key, rec[key])
        if key in model and model[key] != rec[key] and key not in ("start_stamp", "end_stamp"):
            text += f"   (model: {AmpCmplScoreboard._fmt(key, model[key])})"
        print(f"  {key:16s} {text}")
    if rec["status"]:
        print(f"  partial output   {job['written']} bytes")
    cycles = job["cycles"]
    if cycles:
        print(f"  cycles           {cycles} from the doorbell write to the completion record")
        print(f"  rate             {rec['consumed'] / cycles:.3f} consumed bytes a cycle, "
              f"{rec['produced'] / cycles:.3f} produced bytes a cycle")


def print_counters(counters: dict):
    """The counters that counted; those that stayed at zero (idle lanes, events that did not
    occur) are only counted."""
    if not counters:
        print("run: no counters were read (the run ended before its last job's record)")
        return
    counted = {name: value for name, value in counters.items() if value}
    print(f"run: counters read through the register port (PERF_SEL, PERF_CNT), over all jobs, "
          f"{len(counted)} of {len(counters)} non-zero:")
    for name, value in counted.items():
        print(f"  {name:24s} {value}")


def report(res: dict, out: Path, op: str) -> int:
    """Prints every job and the totals; returns the exit status (0: every job succeeded and
    matched the model)."""
    jobs = res["jobs"]
    for job in jobs:
        print_job(job)
    recs = [j["record"] for j in jobs if j["record"] is not None]
    consumed = sum(r["consumed"] for r in recs)
    produced = sum(r["produced"] for r in recs)
    cycles = sum(j["cycles"] or 0 for j in jobs)
    if len(jobs) > 1:
        print(f"run: {len(jobs)} jobs, {consumed} bytes consumed, {produced} produced, "
              f"{cycles} cycles from each doorbell to its record, added")
    if cycles:
        print(f"run: {consumed / cycles:.3f} consumed bytes per cycle")
        print(f"run: {produced / cycles:.3f} produced bytes per cycle")
    if consumed and produced:
        if op == "compress":
            print(f"run: ratio {produced / consumed:.4f} (output / consumed bytes)")
        else:
            print(f"run: ratio {consumed / produced:.4f} (consumed / output bytes)")
    print(f"run: wrote {res['out_bytes']} B to {out}")
    print_counters(res.get("counters") or {})
    for text in res["problems"]:
        print(f"run: check: {text}")
    failed = len(recs) < len(jobs) or any(r["status"] for r in recs)
    if res["problems"]:
        print(f"run: {len(res['problems'])} problems found by the checks (above)")
    elif failed:
        print("run: the block reported an error (as the reference model predicts)")
    return 1 if failed or res["problems"] else 0


def main(argv=None) -> int:
    args = parse(argv)
    build = Path(os.environ.get("AMP_BUILD", REPO / "build" / "run")).resolve()
    os.environ["AMP_BUILD"] = str(build)
    build.mkdir(parents=True, exist_ok=True)
    check_options(args)
    inp = input_path(args.inp, build)
    data_len = inp.stat().st_size
    name = run_name(args, inp)
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    if args.out:
        out = Path(args.out)
    else:
        out = folder / f"out.{OUT_SUFFIX[args.fmt] if args.op == 'compress' else 'bin'}"
    out = out.resolve()
    out.parent.mkdir(parents=True, exist_ok=True)
    summary = folder / "run_summary.json"
    log = folder / "sim.log"
    for stale in (summary, log):
        if stale.exists():
            stale.unlink()
    params = {"config": args.config, "op": args.op, "fmt": args.fmt, "level": args.level,
              "huff": args.huff, "lanes": args.lanes, "prime": args.prime,
              "dst_cap": args.cap, "latency": args.latency, "in": str(inp.resolve()),
              "out": str(out), "summary": str(summary), "watchdog": 200000,
              "chunk": args.chunk}
    how = f" as stateful jobs of {args.chunk} source bytes" if args.chunk else ""
    job = (f"{args.fmt} {args.level} huff={args.huff} lanes={args.lanes} prime={args.prime}"
           if args.op == "compress" else args.fmt)
    print(f"run: {args.op} {job}: {inp} ({data_len} B){how} on amp_cde_top Config="
          f"{args.config}, {args.latency}-cycle memory")
    print(f"run: folder {folder}; build and simulator log {log}")
    failure = None
    try:
        with logged(log):
            bdir = amp_sim.build(args.config, True)
            amp_sim.run(bdir, "tc_cmp_run", "TcCmpRun", params, seed=args.seed, name=name)
    except AssertionError as err:
        failure = err
    except Exception as err:  # a build that fails: its output is in the log
        print(f"run: FAILED ({type(err).__name__}: {err}); see {log}")
        return 1
    if not summary.is_file():
        print(f"run: FAILED before any job was posted: {failure}")
        print(f"run: see {log}")
        return 1
    status = report(json.loads(summary.read_text()), out, args.op)
    if failure is not None and status == 0:
        print(f"run: FAILED: {failure}")
        status = 1
    if status:
        print(f"run: the simulator's log is {log}")
    return status


if __name__ == "__main__":
    sys.exit(main())
