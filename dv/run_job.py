"""Put one file through amp_cde_top (make run): a compress or decompress job in simulation.

    AMP_BUILD=build/run python dv/run_job.py --op compress --fmt gzip --level fast \
        --huff fixed --lanes 1 --prime 0 --config 0 --in FILE --out OUT

Builds (or reuses) the Verilator simulation of the configuration under $AMP_BUILD, runs the job
through the top-level testbench (host memory, register agent, the scoreboards that check it
against the reference model and Python's zlib), writes the destination bytes to OUT and prints
the completion record, the core cycles from the doorbell write to the completion record, the
input bytes per cycle and the ratio. Options this build does not support stop with a message
before the simulation. An input named like a generated case (dv/tests/cases/gen_cases.py) that
does not exist yet is generated first.
"""

import argparse
import json
import os
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
for sub in ("dv/tests/top", "dv/tb", "dv/model", "dv/tests/cases"):
    sys.path.insert(0, str(REPO / sub))

import amp_sim  # noqa: E402
import ampmodel  # noqa: E402
import gen_cases  # noqa: E402
from amp_job import FORMATS, HUFFS, LEVELS  # noqa: E402
from amp_predictor import unsupported  # noqa: E402
from ampmodel.records import ErrCode, make_desc  # noqa: E402

DEFAULT_CASE = "text100000.txt"


def parse(argv):
    ap = argparse.ArgumentParser(prog="run_job.py", description=__doc__.splitlines()[0])
    ap.add_argument("--op", choices=("compress", "decompress"), default="compress")
    ap.add_argument("--fmt", choices=tuple(FORMATS), default="gzip")
    ap.add_argument("--level", choices=tuple(LEVELS), default="fast")
    ap.add_argument("--huff", choices=tuple(HUFFS), default="fixed")
    ap.add_argument("--lanes", type=int, default=1)
    ap.add_argument("--prime", type=int, default=0)
    ap.add_argument("--config", type=int, choices=(0, 1), default=0)
    ap.add_argument("--in", dest="inp", default=None,
                    help=f"input file (default: the generated case {DEFAULT_CASE})")
    ap.add_argument("--out", default=None, help="output file (default: $AMP_BUILD/out.FMT)")
    ap.add_argument("--cap", type=int, default=None, help="dst_cap (default: from the size)")
    ap.add_argument("--latency", type=int, default=100, help="memory latency in cycles")
    ap.add_argument("--seed", type=int, default=1)
    return ap.parse_args(argv)


def input_path(arg, build: Path) -> Path:
    path = Path(arg) if arg else build / "cases" / DEFAULT_CASE
    if not path.is_file() and path.name in gen_cases.CASES:
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_bytes(gen_cases.case_bytes(path.name))
        print(f"run: generated {path}")
    if not path.is_file():
        raise SystemExit(f"run: input {path} not found")
    return path


def check_options(args, size: int):
    """Stop with a message on an option the specification or this build rejects."""
    cfg = ampmodel.get_config(args.config)
    if args.op == "decompress":
        if size == 0:
            raise SystemExit("run: decompress of an empty input (BAD_LENGTH)")
        return
    if not 0 <= args.lanes <= cfg.num_cmp_lanes:
        raise SystemExit(f"run: --lanes {args.lanes}: the {cfg.name} configuration has "
                         f"{cfg.num_cmp_lanes} lanes (0 means all)")
    if not 0 <= args.prime <= cfg.max_prime:
        raise SystemExit(f"run: --prime {args.prime}: 0 to {cfg.max_prime} in the {cfg.name} "
                         f"configuration")
    desc = make_desc(opcode=1, format=FORMATS[args.fmt], level=LEVELS[args.level],
                     huff=HUFFS[args.huff], lanes=args.lanes, prime_len=args.prime,
                     src_len=size)
    if unsupported(desc, cfg):
        raise SystemExit(f"run: not supported by this build: a {size}-byte job with --lanes "
                         f"{args.lanes} needs more than one segment (multi-segment jobs are "
                         f"not built: use --lanes 1 and at most 524288 bytes, or at most 65536 "
                         f"bytes)")


def main(argv=None) -> int:
    args = parse(argv)
    build = Path(os.environ.get("AMP_BUILD", REPO / "build" / "run")).resolve()
    os.environ["AMP_BUILD"] = str(build)
    build.mkdir(parents=True, exist_ok=True)
    inp = input_path(args.inp, build)
    data_len = inp.stat().st_size
    check_options(args, data_len)
    out = Path(args.out) if args.out else build / f"out.{args.fmt}"
    out = out.resolve()
    out.parent.mkdir(parents=True, exist_ok=True)
    summary = build / "run_summary.json"
    if summary.exists():
        summary.unlink()
    params = {"config": args.config, "op": args.op, "fmt": args.fmt, "level": args.level,
              "huff": args.huff, "lanes": args.lanes, "prime": args.prime,
              "dst_cap": args.cap, "latency": args.latency, "in": str(inp.resolve()),
              "out": str(out), "summary": str(summary), "watchdog": 200000}
    print(f"run: building amp_cde_top, Config={args.config} (reused when up to date)")
    bdir = amp_sim.build(args.config, True)
    print(f"run: {args.op} {inp} ({data_len} B) on amp_cde_top, {args.latency}-cycle memory")
    try:
        amp_sim.run(bdir, "tc_cmp_run", "TcCmpRun", params, seed=args.seed, name="run_job")
    except AssertionError as err:
        print(f"run: FAILED: {err}")
        return 1
    res = json.loads(summary.read_text())
    rec = res["record"]
    for key, value in rec.items():
        if key == "err_code":
            name = ErrCode(value).name if value in ErrCode._value2member_map_ else "?"
            print(f"  {key:16s} 0x{value:02x} {name}")
        elif key == "checksum":
            print(f"  {key:16s} 0x{value:08x}")
        else:
            print(f"  {key:16s} {value}")
    cycles = res["cycles"]
    print(f"run: {cycles} cycles from the doorbell write to the completion record")
    if cycles:
        print(f"run: {res['in_bytes'] / cycles:.3f} input bytes per cycle")
        if args.op == "decompress":
            print(f"run: {res['out_bytes'] / cycles:.3f} output bytes per cycle")
    if args.op == "compress" and res["in_bytes"]:
        print(f"run: ratio {res['out_bytes'] / res['in_bytes']:.4f} (output / input bytes)")
    elif res["in_bytes"]:
        print(f"run: ratio {res['in_bytes'] / max(1, res['out_bytes']):.4f} (input / output "
              f"bytes)")
    print(f"run: wrote {res['out_bytes']} B to {out}")
    return 0 if rec["err_code"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
