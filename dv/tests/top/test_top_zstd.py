"""Zstandard decompress jobs (format 3) at the top level, in both configurations: frames from
the zstandard package, the zstd program and the project's frame builder (gen_zstd_cases.py),
trimmed to what simulation carries, and the error set, each frame corrupted at a known field.
Expected records and output come from the reference model (ampmodel.zstd), whose content of a
valid frame is checked to be the original.

Every set must match the model, compressed blocks included. A build that answers UNSUPPORTED
at a compressed block has each such answer checked in full (tc_zstd_unsupported) and the test
then raises CompressedBlockUnsupported. Matches that reach back more than 32 KiB are read back
from the destination (doc/units/zstd_decoder.rst, "History past 32 KiB"): the sets with such
matches (large, rate) must match the model like the others.
"""

import json
import os
import sys
from functools import lru_cache
from pathlib import Path

import pytest
import xxhash

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
for _d in (REPO / "dv" / "model", REPO / "dv" / "tests" / "cases"):
    if str(_d) not in sys.path:
        sys.path.insert(0, str(_d))

import amp_sim  # noqa: E402
import gen_inf_cases  # noqa: E402
import gen_zstd_cases as cases  # noqa: E402
from ampmodel.records import ErrCode  # noqa: E402
from ampmodel.zstd import zstd_decompress  # noqa: E402

# Added to every seed: AMP_SEED_OFFSET=n reruns the same tests on other seeds.
SEED_OFFSET = int(os.environ.get("AMP_SEED_OFFSET", "0"))


class CompressedBlockUnsupported(AssertionError):
    """Jobs answered UNSUPPORTED at a compressed block, as this build documents (checked)."""


def tools_dir() -> Path:
    return amp_sim.build_root() / "zstd_tools"


def build_answer(stream: bytes, cap=None):
    """This build's answer for a source with a compressed block, or None when the model's
    result stands: the first error before the block, or the block header's own
    ZSTD_BLOCK_SIZE check, comes first."""
    at, content, last = cases.walk_to_compressed(stream)
    if at is None:
        return None
    res = zstd_decompress(stream, cap)
    if res["err_code"] and res["err_bit_offset"] < 8 * at:
        return None
    # The block header's own Block_Size check: the same error with the source cut after it.
    header_only = zstd_decompress(stream[:at + 3], cap)
    if (header_only["err_code"], header_only["err_bit_offset"]) == (ErrCode.ZSTD_BLOCK_SIZE,
                                                                    8 * at):
        return None
    return {"at": at, "content": content.hex(),
            "checksum": xxhash.xxh64_intdigest(last or b"") & 0xFFFFFFFF}


def item(name, stream, data, cap=None):
    out = {"name": name, "fmt": "zstd", "stream": stream, "data": data,
           "unsupported": build_answer(stream, cap)}
    if cap is not None:
        out["dst_cap"] = cap
    return out


def small(data: bytes, size: int = 6000) -> bytes:
    return data[:size]


@lru_cache(maxsize=None)
def source_set(name: str, config: int) -> tuple:
    """The sources of one set; ``config`` 1 (bring-up) takes fewer and smaller ones."""
    noise = cases.gen_cases._Xorshift(99).raw(40000 if config == 0 else 12000)
    zeros = bytes(30000 if config == 0 else 9000)
    mixed = cases.mix(12000 if config == 0 else 5000, 2222)
    out = []
    if name == "raw_rle":
        for case_name, frames, content in cases.handmade_valid():
            if cases.walk_to_compressed(frames)[0] is None:
                out.append(item(case_name, frames, content))
        out.append(item("package_empty", cases.package_frame(b""), b""))
        out.append(item("package_one_byte", cases.package_frame(b"A"), b"A"))
        out.append(item("package_random", cases.package_frame(noise, 3), noise))
        out.append(item("package_random_no_checksum_no_size",
                        cases.package_frame(noise, 1, False, False, streamed=True), noise))
        for window_log in ((10, 17, 23) if config == 0 else (10, 23)):
            piece = noise[:20000 if config == 0 else 6000]
            out.append(item(f"package_random_window_log{window_log}",
                            cases.package_frame(piece, 3, window_log=window_log,
                                                content_size=False, streamed=True), piece))
        frames = (cases.skippable(b"meta", 1) + cases.package_frame(noise[:3000], 3)
                  + cases.skippable(b"", 15) + cases.package_frame(noise[5000:7000], 19)
                  + cases.skippable(bytes(100), 8))
        out.append(item("frames_and_skippable", frames, noise[:3000] + noise[5000:7000]))
        out.append(item("skippable_only", cases.skippable(b"only", 4), b""))
        for args in (("-3",), ("--fast=5",), ("-19", "--no-check")):
            tag = "".join(a.replace("-", "_").replace("=", "") for a in args)
            out.append(item(f"tool_random{tag}", cases.tool_frame(noise[:8000], args,
                                                                  tools_dir()), noise[:8000]))
        if config == 0:
            large = cases.gen_cases._Xorshift(123).raw(300 * 1024)
            out.append(item("package_random_300k_window_8m",
                            cases.package_frame(large, 3, window_log=23, streamed=True), large))
    elif name == "raw_rle_errors":
        for err in cases.error_set():
            entry = item(err["name"], err["frames"], None, err["cap"])
            if entry["unsupported"] is None:
                out.append(entry)
        fb = cases.FrameBuilder(did_bytes=4, dict_id=0, content_size=300, fcs_bytes=2,
                                checksum=True)
        fb.raw(noise[:200]).rle(0x33, 100, last=True)
        frame = fb.end()
        for cut in sorted({1, 4, 5, 6, 9, 11, 12, 14, 16, 20, 100, 216, 217, 218, 219,
                           len(frame) - 3, len(frame) - 1}):
            out.append(item(f"cut{cut}", frame[:cut], None))
        out.append(item("cut_in_next_magic", frame + b"\x28\xb5", None))
    elif name == "compressed":
        for level in ((-5, 1, 3, 9, 19) if config == 0 else (1, 19)):
            out.append(item(f"package_level{level}", cases.package_frame(mixed, level), mixed))
        text = cases.text(8000 if config == 0 else 4000)
        out.append(item("package_text", cases.package_frame(text, 3), text))
        out.append(item("package_zeros", cases.package_frame(zeros, 3), zeros))
        out.append(item("tool_zeros", cases.tool_frame(zeros, ("-3",), tools_dir()), zeros))
        for args in ((("-1",), ("-19",), ("--fast=3",)) if config == 0 else (("-3",),)):
            tag = "".join(a.replace("-", "_").replace("=", "") for a in args)
            out.append(item(f"tool_mix{tag}", cases.tool_frame(mixed, args, tools_dir()),
                            mixed))
        for case_name, frames, content in cases.handmade_valid():
            if cases.walk_to_compressed(frames)[0] is not None:
                out.append(item(case_name, frames, content))
        frames = cases.package_frame(zeros[:3000], 3) + cases.package_frame(mixed[:4000], 3)
        out.append(item("raw_frame_then_compressed", frames, zeros[:3000] + mixed[:4000]))
    elif name == "compressed_errors":
        for err in cases.error_set():
            entry = item(err["name"], err["frames"], None, err["cap"])
            if entry["unsupported"] is not None:
                out.append(entry)
    elif name == "mixed_formats":
        # Zstandard jobs between zlib and gzip jobs, so that each lane changes format from
        # one job to the next, errors included.
        errors = {e["name"]: e for e in cases.error_set()}
        text = cases.text(3000)
        for i in range(4 if config == 0 else 2):
            piece = noise[1000 * i:1000 * i + 2500]
            out.append(item(f"zstd_{i}", cases.package_frame(piece, 3), piece))
            deflate = {"name": f"zlib_{i}", "fmt": "zlib", "unsupported": None,
                       "stream": gen_inf_cases.zlib_stream(text, 6, "default", "zlib"),
                       "data": text}
            out.append(deflate)
            err = errors[("checksum_mismatch_raw", "content_size_larger", "dict_id_2",
                          "cap120_handmade")[i % 4]]
            out.append(item(f"zstd_err_{err['name']}", err["frames"], None, err["cap"]))
            out.append({"name": f"gzip_{i}", "fmt": "gzip", "unsupported": None,
                        "stream": gen_inf_cases.zlib_stream(text[i:], 1, "fixed", "gzip"),
                        "data": text[i:]})
    elif name == "large":
        far = cases.far_match_input()
        out.append(item("far_matches", cases.package_frame(far, 3, window_log=20), far))
        big = cases.mix(256 * 1024, 100000)
        out.append(item("mix_256k_level3", cases.package_frame(big, 3), big))
    else:
        raise KeyError(name)
    for entry in out:
        if entry["fmt"] == "zstd" and entry["data"] is not None and cases.package_decompress(
                entry["stream"]) != entry["data"]:
            raise AssertionError(f"{name}/{entry['name']}: the package's content differs")
    return tuple(out)


SETS = ("raw_rle", "raw_rle_errors", "compressed", "compressed_errors", "large", "raw_rle_stall",
        "mixed_formats")
# Sets whose sources reach a compressed block.
COMPRESSED = ("compressed", "compressed_errors", "large")
# Sets run again under memory stalls: (the set whose sources they take, test parameters).
STALLED = {"raw_rle_stall": ("raw_rle", {"latency": 150, "wr_latency": 40,
                                         "backpressure": 0.3})}


def _params():
    out = []
    for config in (0, 1):
        for name in SETS:
            if name == "large" and config == 1:
                continue
            out.append(pytest.param(config, name, id=f"cfg{config}-{name}"))
    return out


def run_set(top_build, config: int, name: str, items, seed: int, **params):
    label = f"zstd_{name}_cfg{config}"
    set_file = amp_sim.build_root() / "zstd_sets" / f"{label}.json"
    result_file = set_file.with_suffix(".result.json")
    gen_inf_cases.save_set(list(items), set_file)
    if result_file.exists():
        result_file.unlink()
    amp_sim.run(top_build(config), "tc_zstd_jobs", "TcZstdJobs",
                dict(params, config=config, set_file=str(set_file),
                     result_file=str(result_file)), seed=seed, name=label)
    if not result_file.is_file():
        raise AssertionError(f"{label}: the test wrote no result file {result_file}")
    result = json.loads(result_file.read_text())
    if result["jobs"] != len(items):
        raise AssertionError(f"{label}: {result['jobs']} of {len(items)} sources were run")
    names = result["unsupported"]
    if names:
        raise CompressedBlockUnsupported(
            f"{len(names)} of {len(items)} jobs answered UNSUPPORTED at a compressed block "
            f"(checked): {', '.join(names[:6])}{' ...' if len(names) > 6 else ''}")


@pytest.mark.parametrize("config,name", _params())
def test_top_zstd(top_build, config, name):
    """One set; a set of STALLED runs its sources with 150-cycle reads, 40-cycle write
    responses and 30% paused cycles on every AXI channel."""
    label = name
    name, params = STALLED.get(label, (label, {}))
    items = source_set(name, config)
    if not items:
        raise AssertionError(f"source set {name}: empty")
    if name not in COMPRESSED and any(i["unsupported"] for i in items):
        raise AssertionError(f"source set {name} has a compressed block")
    if name in COMPRESSED and not all(i["unsupported"] for i in items):
        raise AssertionError(f"source set {name} has a source without a compressed block "
                             f"reached: {[i['name'] for i in items if not i['unsupported']]}")
    seed = SEED_OFFSET + 301 + config + 2 * SETS.index(label)
    run_set(top_build, config, label, items, seed=seed, **params)


# Over 500,000 cycles (1 MiB of output at about 1 B a cycle per lane): make test-long. Far
# matches past 32 KiB are in make test through the large set (test_top_zstd[cfg0-large]).
@pytest.mark.long
def test_top_zstd_rate(top_build):
    """Output bytes a cycle per lane with both lanes busy: two jobs at once, each zstd level 3
    (the zstandard package) of the 512 KiB text-and-binary mix, 200-cycle reads, server
    configuration."""
    data = cases.case("mix512k.bin")
    frame = cases.package_frame(data, 3)
    items = [item(f"mix512k_level3_lane{i}", frame, data) for i in range(2)]
    run_set(top_build, 0, "rate", items, seed=SEED_OFFSET + 331, latency=200, wr_latency=2,
            figure="zstd_rate_l3_2lanes_server", lanes=2,
            note=f"zstd level 3 of the 512 KiB mix ({len(frame)} B a frame), 200-cycle reads")


# Format-3 jobs whose source is a gather list (tc_gather): frames of random bytes, so raw blocks,
# in many elements with zero-length ones, entries past the last byte used, and a list short of
# the source (GATHER_LIST).
GATHER_JOBS = [
    {"op": "decompress", "input": "random:6000", "fmt": "zstd",
     "pieces": {"count": 30, "zeros": [0, 12, 30]}, "tail": 2},
    {"op": "decompress", "input": "random:3000", "fmt": "zstd", "pieces": [5, 0, 1, -1]},
    {"op": "decompress", "input": "random:4000", "fmt": "zstd", "fault": "short",
     "pieces": {"count": 3}},
]


@pytest.mark.parametrize("config", (0, 1), ids=("cfg0", "cfg1"))
def test_top_zstd_gather(top_build, config):
    amp_sim.run(top_build(config), "tc_gather", "TcGather", {"config": config,
                                                             "jobs": GATHER_JOBS},
                seed=SEED_OFFSET + 341 + config, name=f"zstd_gather_cfg{config}")
