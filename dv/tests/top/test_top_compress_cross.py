"""Compress jobs over the cross of format x level x huff (fixed, dynamic, auto) x size x
configuration, in a pairwise subset: every pair of values of any two of the five factors is
in at least one job (``CROSS``, checked when the module is collected). Each job is checked
byte for byte against the reference model and inflated by Python's zlib; the jobs whose block
types follow from the sizes (token-block cuts, auto on random bytes, the empty and one-byte
jobs under auto) also check them. One 512 KiB dynamic job runs in the server configuration.
"""

import itertools

import pytest

import cmp_huff
import ampmodel  # noqa: E402 (cmp_huff puts the model and the cases on the path)
import cmp_inputs  # noqa: E402
from ampmodel.tokenizer import tokenize_segment  # noqa: E402

FORMATS = ("raw", "zlib", "gzip")
LEVELS = ("fast", "default")
HUFFS = ("fixed", "dynamic", "auto")
CONFIGS = (0, 1)
# Sizes: the window is WIN bytes (32 KiB server, 4 KiB bring-up), the token block TB tokens
# (16K server, 4K bring-up); "tb" sizes are inputs of exactly that many literal tokens.
SIZES = ("0", "1", "3", "257", "258", "win-1", "win", "win+1", "tb-1", "tb", "tb+1")
WIN = {0: 32768, 1: 4096}
TB = {0: 16384, 1: 4096}
# Data kinds of the sized jobs, in turn.
KINDS = ("text", "random", "runs", "all256", "mix")
# (configuration, level) in turn over the jobs: with the format and huff rotations below,
# every pair of factor values meets.
CFG_LEVEL = ((0, "fast"), (1, "default"), (0, "default"), (1, "fast"))


def _cross():
    """Three jobs per size: job i has format i and huff (i + size index) mod 3, so each size
    meets every format and every huff, and the nine format-huff pairs all occur; the
    (configuration, level) pairs are taken in turn."""
    rows = []
    sized = 0
    for si, size in enumerate(SIZES):
        for i in range(3):
            config, level = CFG_LEVEL[(3 * si + i) % 4]
            row = {"config": config, "fmt": FORMATS[i], "level": level,
                   "huff": HUFFS[(i + si) % 3], "size": size}
            if size not in ("0", "1") and not size.startswith("tb"):
                row["kind"] = KINDS[sized % len(KINDS)]
                sized += 1
            rows.append(row)
    return rows


CROSS = _cross()


def _check_pairs(rows):
    factors = {"config": CONFIGS, "fmt": FORMATS, "level": LEVELS, "huff": HUFFS,
               "size": SIZES}
    missing = []
    for a, b in itertools.combinations(factors, 2):
        for va, vb in itertools.product(factors[a], factors[b]):
            if not any(r[a] == va and r[b] == vb for r in rows):
                missing.append(f"{a}={va} {b}={vb}")
    if missing:
        raise AssertionError(f"the compress cross misses the pairs {missing}")


_check_pairs(CROSS)


def auto_literal_btypes(tokens: int, tb: int) -> list:
    """Block types under auto of ``tokens`` tokens of random bytes (literals, and at level
    fast a few three-byte matches): a block of them is coded stored, and a block of one
    literal fixed."""
    full, rest = divmod(tokens, tb)
    return ["stored"] * full + ["fixed"] * (rest == 1) + ["stored"] * (rest > 1)


def model_tokens(spec, config) -> int:
    """The reference model's token count for the input of one job at its level."""
    cfg = ampmodel.SERVER if config == 0 else ampmodel.BRINGUP
    data = cmp_inputs.make_input(spec["input"], cfg)
    level = LEVELS.index(spec["level"])
    return len(tokenize_segment(data, 0, level, cfg)[0])


def job_spec(row) -> dict:
    """The TcCmpJobs spec of one cross job, with the block types it must have where the size
    decides them."""
    config, size, huff = row["config"], row["size"], row["huff"]
    spec = {"fmt": row["fmt"], "level": row["level"], "huff": huff}
    if size == "0":
        spec["input"] = "empty"
    elif size == "1":
        spec["input"] = "one"
    elif size.startswith("tb"):
        tokens = TB[config] + {"tb-1": -1, "tb": 0, "tb+1": 1}[size]
        spec["input"] = f"literals:{tokens}"
        if huff == "auto":
            btypes = auto_literal_btypes(tokens, TB[config])
        else:
            full, rest = divmod(tokens, TB[config])
            btypes = [huff] * (full + (rest > 0))
        spec["stream"] = {"btypes": btypes}
    else:
        n = WIN[config] + {"win-1": -1, "win": 0, "win+1": 1}.get(size, 0) \
            if size.startswith("win") else int(size)
        spec["input"] = f"{row['kind']}:{n}"
        if huff == "auto" and row["kind"] == "random" and n >= 257:
            # Random bytes: literal tokens, but for the chance three-byte repeats that level
            # fast codes as matches; the token count, which places the block cuts, comes from
            # the model at the job's level.
            spec["stream"] = {"btypes": auto_literal_btypes(model_tokens(spec, config),
                                                            TB[config])}
    if huff == "auto" and size in ("0", "1"):
        # An end-of-block code alone, or one literal and it: fixed is the cheapest.
        spec["stream"] = {"btypes": ["fixed"]}
    return spec


GROUPS = [pytest.param(c, h, id=f"cfg{c}-{h}",
                       marks=() if h == "fixed" else cmp_huff.xfail_unbuilt)
          for c in CONFIGS for h in HUFFS]


@pytest.mark.parametrize("config,huff", GROUPS)
def test_top_compress_cross(top_build, config, huff):
    jobs = [job_spec(r) for r in CROSS if r["config"] == config and r["huff"] == huff]
    cmp_huff.run_jobs(top_build, config, jobs, f"cmp_cross_{huff}_cfg{config}",
                      seed=101 + 3 * config + HUFFS.index(huff))


@cmp_huff.xfail_unbuilt
def test_top_compress_cross_512k(top_build):
    jobs = [{"input": "case:mix512k.bin", "fmt": "gzip", "level": "fast", "huff": "dynamic"}]
    cmp_huff.run_jobs(top_build, 0, jobs, "cmp_cross_512k_dynamic_cfg0", seed=111,
                      latency=20)
