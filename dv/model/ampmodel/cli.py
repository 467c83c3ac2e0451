"""Command line: compress or decompress a file with the model and print the completion.

    python -m ampmodel compress --fmt gzip --level fast --huff fixed --lanes 1 --prime 0 \
        [--config server|bringup] [--cap N] IN OUT
    python -m ampmodel decompress --fmt zlib [--cap N] IN OUT
"""

import argparse
import sys

from .compress import compress
from .config import get_config
from .inflate import inflate
from .records import ErrCode, Format, Huff, Level, Opcode, make_desc

_FMT = {"raw": Format.RAW, "zlib": Format.ZLIB, "gzip": Format.GZIP}
_LEVEL = {"fast": Level.FAST, "default": Level.DEFAULT}
_CODING = {Huff.STORED: "stored", Huff.FIXED: "fixed", Huff.DYNAMIC: "dynamic"}
_HUFF = {"stored": Huff.STORED, "fixed": Huff.FIXED, "dynamic": Huff.DYNAMIC, "auto": Huff.AUTO}


def _print_fields(fields: dict) -> None:
    for key, value in fields.items():
        if key == "err_code":
            name = ErrCode(value).name if value in ErrCode._value2member_map_ else "?"
            print(f"{key:16s} 0x{value:02x} {name}")
        elif key == "checksum":
            print(f"{key:16s} 0x{value:08x}")
        else:
            print(f"{key:16s} {value}")


def main(argv=None) -> int:
    parser = argparse.ArgumentParser(prog="python -m ampmodel")
    sub = parser.add_subparsers(dest="command", required=True)
    cmp = sub.add_parser("compress")
    cmp.add_argument("--fmt", choices=_FMT, default="raw")
    cmp.add_argument("--level", choices=_LEVEL, default="fast")
    cmp.add_argument("--huff", choices=_HUFF, default="fixed")
    cmp.add_argument("--lanes", type=int, default=1)
    cmp.add_argument("--prime", type=int, default=0)
    cmp.add_argument("--config", choices=("server", "bringup"), default="server")
    cmp.add_argument("--cap", type=int, default=None, help="dst_cap (default: no limit)")
    cmp.add_argument("input")
    cmp.add_argument("output")
    dec = sub.add_parser("decompress")
    dec.add_argument("--fmt", choices=_FMT, default="raw")
    dec.add_argument("--cap", type=int, default=None, help="dst_cap (default: no limit)")
    dec.add_argument("input")
    dec.add_argument("output")
    args = parser.parse_args(argv)

    with open(args.input, "rb") as handle:
        data = handle.read()
    if args.command == "compress":
        cfg = get_config(args.config)
        cap = args.cap if args.cap is not None else 0xFFFFFFFF
        desc = make_desc(opcode=Opcode.COMPRESS, format=_FMT[args.fmt], level=_LEVEL[args.level],
                         huff=_HUFF[args.huff], lanes=args.lanes, prime_len=args.prime,
                         src_len=len(data), dst_cap=cap)
        output, cmpl, stats = compress(desc, data, cfg)
        _print_fields(cmpl)
        for seg in stats["segments"]:
            print("segment " + " ".join(f"{k}={v}" for k, v in seg.items()
                                        if k != "block_plans"))
            for i, plan in enumerate(seg.get("block_plans", [])):
                print(f"  block {i}: coding={_CODING[plan['choice']]} cost={plan['cost']} "
                      f"p={plan['p']} bytes={plan['bytes']} tokens={plan['tokens']}")
        print(" ".join(f"{k}={stats[k]}" for k in ("tokens", "literals", "matches",
                                                    "bank_drops", "blocks") if k in stats))
    else:
        result = inflate(data, _FMT[args.fmt], args.cap)
        output = result["output"]
        _print_fields({k: result[k] for k in ("err_code", "err_bit_offset", "consumed",
                                              "produced", "checksum")})
        print(f"blocks {result['blocks']}")
        cmpl = {"err_code": result["err_code"]}
    with open(args.output, "wb") as handle:
        handle.write(output)
    return 1 if cmpl["err_code"] else 0


if __name__ == "__main__":
    sys.exit(main())
