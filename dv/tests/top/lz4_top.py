"""Shared by the top-level tests of LZ4 blocks (format 4, doc/descriptors.rst, section "LZ4
blocks"): whether this build decodes them, the source sets, and one call that runs a test
class in one simulation.

Whether the build has LZ4 is read from the testbench's statement of the build's features
(``amp_predictor.built("lz4")``). While it does not, the build answers format 4 with
BAD_FORMAT; the tests still post every job, the scoreboards check that answer in full (the
predictor gives it) and every other job of the test against the model, and the test then
fails with ``Lz4Unbuilt``, which its xfail mark expects. Any other failure (a wrong answer, a
time-out) is a real failure. Once "lz4" leaves the statement's list, the same tests check every
LZ4 record and output against the model.
"""

import sys

import pytest

import amp_sim

for _d in (amp_sim.TB_DIR, amp_sim.MODEL_DIR, amp_sim.CASES_DIR):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

import gen_inf_cases  # noqa: E402
import gen_lz4_cases as cases  # noqa: E402
import gen_zstd_cases  # noqa: E402
from amp_predictor import built  # noqa: E402
from ampmodel.lz4 import lz4_decompress  # noqa: E402

LZ4_BUILT = built("lz4")


class Lz4Unbuilt(AssertionError):
    """The jobs ran and were checked, but the build does not decode LZ4 blocks."""


xfail_unbuilt = pytest.mark.xfail(
    not LZ4_BUILT, raises=Lz4Unbuilt, strict=True,
    reason="LZ4 blocks (format 4) are not built: those jobs complete with BAD_FORMAT "
           "(doc/known_issues.rst)")


def run(top_build, config: int, module: str, testcase: str, params: dict, seed: int,
        name: str):
    """Run ``testcase`` of tc/``module``.py in one simulation of the configuration; then, while
    the build lacks LZ4, raise Lz4Unbuilt."""
    amp_sim.run(top_build(config), module, testcase, dict(params, config=config), seed=seed,
                name=name)
    if not LZ4_BUILT:
        raise Lz4Unbuilt(f"{name}: ran and checked with the format-4 jobs answered "
                         f"BAD_FORMAT, as this build specifies")


def item(name: str, block: bytes, data, cap=None) -> dict:
    """One source of a set: the block, the original (None for an invalid block) and an
    optional dst_cap. A valid block is checked here to be the original by lz4.block and by
    the model."""
    if data is not None:
        size = max(len(data), cap or 0)
        if cases.package_decompress(block, size) != data:
            raise AssertionError(f"{name}: lz4.block does not decode the block to the original")
        res = lz4_decompress(block, cap)
        if res["err_code"] or res["output"] != data:
            raise AssertionError(f"{name}: the model does not decode the block to the original")
    out = {"name": name, "fmt": "lz4", "stream": bytes(block), "data": data}
    if cap is not None:
        out["dst_cap"] = cap
    return out


def package_items(config: int) -> list:
    """Blocks of lz4.block (default and high-compression modes, and fast) of the project's
    inputs, 1 B to 20 KiB (bring-up: to 8 KiB)."""
    sizes = (1, 7, 100, 1500, 6000, 20000) if config == 0 else (1, 100, 2000, 8000)
    out = []
    for k, size in enumerate(sizes):
        for j, kind in enumerate(("text", "records", "random", "runs")):
            mode = ("default", "hc9", "hc12", "fast8")[(k + j) % 4]
            if size > 2000 and (k + j) % 2:
                continue
            data = cases.inputs(kind, size, seed=size + j)
            out.append(item(f"{kind}_{size}_{mode}", cases.package_block(data, mode), data))
    return out


def hand_items(config: int) -> list:
    """The hand-made valid blocks of gen_lz4_cases (every length class, offsets 1 to 16,
    edges), except the far offsets (set "far"); bring-up takes every other length."""
    out = []
    for k, (name, block, content) in enumerate(cases.valid_blocks()):
        if len(content) > 30000 or (config == 1 and k % 2 and name.startswith(("lit_", "match_"))):
            continue
        out.append({"name": name, "fmt": "lz4", "stream": block, "data": content})
    # Exact room: a destination of the output's size.
    block, content = dict((n, (b, c)) for n, b, c in cases.valid_blocks())["match_len_529"]
    out.append(item("match_len_529_exact_cap", block, content, len(content)))
    return out


def invalid_items(config: int) -> list:
    """The invalid blocks of gen_lz4_cases that a job without gather shows (the gather cases
    are test_top_lz4_gather's), with their dst_cap; the expected records are the model's."""
    del config
    out = []
    for case in cases.invalid_blocks():
        if case["gather"]:
            continue
        out.append({"name": case["name"], "fmt": "lz4", "stream": case["block"], "data": None,
                    **({"dst_cap": case["cap"]} if case["cap"] is not None else {})})
    return out


def far_items(config: int) -> list:
    """Matches past 32 KiB, read back from the destination: the hand-made blocks at offsets
    32769 and 65535 (bring-up: 32769 only; 32768 is test_top_lz4_gather's), and lz4.block of
    70 KiB whose repeats lie 33,000 to 80,000 bytes back (default and high compression;
    bring-up: default only)."""
    out = []
    for name, block, content in cases.valid_blocks():
        if name == "offset_32769" or (name == "offset_65535" and config == 0):
            out.append({"name": name, "fmt": "lz4", "stream": block, "data": content})
    data = cases.inputs("far", 70 * 1024, seed=9)
    for mode in ("default", "hc9") if config == 0 else ("default",):
        out.append(item(f"far_70k_{mode}", cases.package_block(data, mode), data))
    return out


def large_items(config: int) -> list:
    """200 KiB of the text-and-binary mix and of the far input, default and high
    compression."""
    del config
    out = []
    for kind in ("mix", "far"):
        data = cases.inputs(kind, 200 * 1024, seed=11)
        for mode in ("default", "hc12"):
            out.append(item(f"{kind}_200k_{mode}", cases.package_block(data, mode), data))
    return out


def mixed_items(config: int) -> list:
    """LZ4 jobs between zlib, gzip and Zstandard jobs, so that each lane changes format from
    one job to the next, invalid LZ4 blocks included."""
    text = cases.inputs("text", 12000, seed=21)
    invalid = [c for c in cases.invalid_blocks() if not c["gather"]]
    out = []
    for i in range(4 if config == 0 else 2):
        piece = text[2500 * i:2500 * i + 3000]
        out.append(item(f"lz4_{i}", cases.package_block(piece, ("default", "hc9")[i % 2]),
                        piece))
        out.append({"name": f"zlib_{i}", "fmt": "zlib", "data": piece,
                    "stream": gen_inf_cases.zlib_stream(piece, 6, "default", "zlib")})
        bad = invalid[(7 * i) % len(invalid)]
        out.append({"name": f"lz4_{bad['name']}", "fmt": "lz4", "stream": bad["block"],
                    "data": None, **({"dst_cap": bad["cap"]} if bad["cap"] else {})})
        out.append({"name": f"zstd_{i}", "fmt": "zstd", "data": piece,
                    "stream": gen_zstd_cases.package_frame(piece, 3)})
        out.append({"name": f"gzip_{i}", "fmt": "gzip", "data": piece[i:],
                    "stream": gen_inf_cases.zlib_stream(piece[i:], 1, "fixed", "gzip")})
    return out


def corrupt_items(config: int) -> list:
    """Blocks of lz4.block changed at random by a fixed seed (gen_lz4_cases.corrupt_blocks):
    40 (bring-up: 20); the expected records are the model's."""
    out = []
    for name, block, cap in cases.corrupt_blocks(40 if config == 0 else 20, 2027 + config):
        out.append({"name": name, "fmt": "lz4", "stream": block, "data": None,
                    **({"dst_cap": cap} if cap is not None else {})})
    return out


SETS = {"package": package_items, "mixed": mixed_items, "corrupt": corrupt_items, "hand": hand_items, "invalid": invalid_items,
        "far": far_items, "large": large_items}


def source_set(name: str, config: int) -> list:
    items = SETS[name](config)
    if not items:
        raise AssertionError(f"LZ4 source set {name}: empty")
    return items


def save(items: list, label: str):
    """Write a set for the simulation; returns its path."""
    path = amp_sim.build_root() / "lz4_sets" / f"{label}.json"
    gen_inf_cases.save_set(items, path)
    return path
