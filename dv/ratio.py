"""Compression ratio of the design on a corpus (make ratio), from the reference model.

    python dv/ratio.py [--huff auto|fixed] [--config 0|1] [--segments] [--cases DIR]
                       [FILE_OR_DIR ...]

The model is bit-exact to the RTL (the top-level tests check it byte for byte), so the sizes
are the block's. For every file (the files named, the files of the folders named, or without
any the cases that dv/tests/cases/gen_cases.py writes into DIR) it prints the raw Deflate size
at level fast and level default, lanes = 1, beside Python's zlib at levels 1 and 6 (raw
Deflate, 32 KiB window) measured in the same run, then the totals. With --huff auto (the
default) the design's aims are printed beside the figures: level fast no larger than 105% of
zlib level 1, level default no larger than zlib level 1. With --huff fixed the comparison is
zlib with the Z_FIXED strategy (fixed Huffman blocks only), and the aims are level fast no
larger than zlib level 1 and level default no larger than 95% of it.
With --segments it also prints, per file and in total, the size at level fast with all lanes
of the configuration and prime 32 KiB beside lanes = 1 (the specification's target: within 3%).
Exits non-zero when there is no file or the model fails.
"""

import argparse
import sys
import zlib
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
for sub in ("dv/model", "dv/tests/cases"):
    sys.path.insert(0, str(REPO / sub))

import ampmodel  # noqa: E402
import gen_cases  # noqa: E402
from ampmodel.records import Format, Huff, Level, Opcode, make_desc  # noqa: E402

AIM_FAST = 1.05  # level fast against zlib level 1, huff = auto
AIM_DEFAULT = 1.00  # level default against zlib level 1, huff = auto
AIM_FIXED_FAST = 1.00  # level fast against zlib level 1 with Z_FIXED, huff = fixed
AIM_FIXED_DEFAULT = 0.95  # level default against the same, huff = fixed
SEG_LIMIT = 1.03  # lanes = all and prime 32 KiB against lanes = 1 (specification's target)
SEG_PRIME = 32768


def corpus(paths, cases: Path) -> list:
    if not paths:
        cases.mkdir(parents=True, exist_ok=True)
        for name in gen_cases.CASES:
            path = cases / name
            if not path.is_file():
                path.write_bytes(gen_cases.case_bytes(name))
        paths = [str(cases)]
    files = []
    for arg in paths:
        p = Path(arg)
        if p.is_dir():
            files += sorted(f for f in p.iterdir() if f.is_file())
        elif p.is_file():
            files.append(p)
        else:
            raise SystemExit(f"ratio: {p} is neither a file nor a folder")
    if not files:
        raise SystemExit("ratio: no file in the corpus")
    return files


def model_size(data: bytes, level: int, huff: int, config, lanes: int = 1,
               prime: int = 0) -> int:
    desc = make_desc(opcode=Opcode.COMPRESS, format=Format.RAW, level=level, huff=huff,
                     lanes=lanes, prime_len=prime, src_len=len(data),
                     dst_cap=2 * len(data) + 4096)
    out, rec, _ = ampmodel.compress(desc, data, config)
    if rec["err_code"]:
        raise RuntimeError(f"the model answers error 0x{rec['err_code']:02x}")
    return len(out)


def zlib_size(data: bytes, level: int, strategy: int) -> int:
    comp = zlib.compressobj(level, zlib.DEFLATED, -15, 9, strategy)
    return len(comp.compress(data) + comp.flush())


def pct(num: int, den: int) -> str:
    return f"{100 * num / den:7.1f}%" if den else "      -"


def aim(value: int, ref: int, limit: float) -> str:
    if not ref:
        return "-"
    return "met" if value <= limit * ref else "missed"


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(prog="ratio.py", description=__doc__.splitlines()[0])
    ap.add_argument("--huff", choices=("auto", "fixed"), default="auto")
    ap.add_argument("--config", type=int, choices=(0, 1), default=0)
    ap.add_argument("--segments", action="store_true",
                    help="also lanes = all, prime 32 KiB beside lanes = 1 at level fast")
    ap.add_argument("--cases", default=str(REPO / "build" / "ratio" / "cases"),
                    help="folder for the generated cases (when no corpus is named)")
    ap.add_argument("paths", nargs="*", help="files or folders (default: generated cases)")
    args = ap.parse_args(argv)
    cfg = ampmodel.get_config(args.config)
    huff = Huff.AUTO if args.huff == "auto" else Huff.FIXED
    strategy = zlib.Z_DEFAULT_STRATEGY if args.huff == "auto" else zlib.Z_FIXED
    zname = "zlib" if args.huff == "auto" else "zlib Z_FIXED"
    files = corpus(args.paths, Path(args.cases))
    print(f"ratio: reference model, {cfg.name} configuration, huff={args.huff}, lanes=1, raw "
          f"Deflate; beside {zname} levels 1 and 6 (raw, 32 KiB window)")
    head = (f"{'file':24s} {'bytes':>9s} {'fast':>9s} {'default':>9s} {'zlib-1':>9s} "
            f"{'zlib-6':>9s} {'fast/z1':>8s} {'dflt/z1':>8s}")
    if huff == Huff.AUTO:
        head += "  aims (fast <= 105% z1, default <= z1)"
    else:
        head += "  aims (fast <= z1, default <= 95% z1)"
    print(head)
    total = [0] * 5
    for path in files:
        data = path.read_bytes()
        try:
            fast = model_size(data, Level.FAST, huff, cfg)
            default = model_size(data, Level.DEFAULT, huff, cfg)
        except (NotImplementedError, RuntimeError, ValueError) as err:
            print(f"ratio: the model cannot compress {path} with huff={args.huff}: {err}")
            return 1
        z1 = zlib_size(data, 1, strategy)
        z6 = zlib_size(data, 6, strategy)
        row = (len(data), fast, default, z1, z6)
        total = [t + v for t, v in zip(total, row)]
        print(line(path.name, row, huff))
    print(line("total", total, huff))
    if args.segments:
        return segments(files, huff, cfg)
    return 0


def segments(files, huff: int, cfg) -> int:
    """Level fast, lanes = all of the configuration with prime 32 KiB, beside lanes = 1."""
    lanes = cfg.num_cmp_lanes
    print(f"segments: level fast, lanes={lanes} prime={SEG_PRIME} beside lanes=1 "
          f"(target: at most {100 * SEG_LIMIT:.0f}% of lanes=1)")
    one_total = many_total = 0
    for path in files:
        data = path.read_bytes()
        one = model_size(data, Level.FAST, huff, cfg)
        many = model_size(data, Level.FAST, huff, cfg, lanes, SEG_PRIME)
        one_total += one
        many_total += many
        print(f"{path.name[:24]:24s} {len(data):9d} {one:9d} {many:9d} {pct(many, one):>8s}")
    met = "met" if many_total <= SEG_LIMIT * one_total else "missed"
    print(f"{'total':24s} {'':9s} {one_total:9d} {many_total:9d} "
          f"{pct(many_total, one_total):>8s}  {met}")
    return 0


def line(name: str, row, huff) -> str:
    size, fast, default, z1, z6 = row
    text = (f"{name[:24]:24s} {size:9d} {fast:9d} {default:9d} {z1:9d} {z6:9d} "
            f"{pct(fast, z1):>8s} {pct(default, z1):>8s}")
    limits = (AIM_FAST, AIM_DEFAULT) if huff == Huff.AUTO else (AIM_FIXED_FAST,
                                                                 AIM_FIXED_DEFAULT)
    text += f"  fast {aim(fast, z1, limits[0])}, default {aim(default, z1, limits[1])}"
    return text


if __name__ == "__main__":
    sys.exit(main())
