"""Streams cut into stateful decompress jobs: where each job's source ends.

Streams by Python's zlib (raw, zlib, gzip; levels 1, 6 and 9; fixed, dynamic and stored blocks;
text and binary inputs) and by the project's bit writer (a stored block, a fixed and a dynamic
block in one stream), each cut into 1 to 8 parts at random bytes on a fixed seed, and cuts
placed on purpose: inside a dynamic block header, inside a stored block's LEN/NLEN and inside
its data, after a length code before its distance is complete, inside the zlib or gzip header
and inside the trailer. A cut is a byte offset of the stream: a part ends before it.
"""

import random
import zlib

import gen_inf_cases
from ampmodel.inflate import (LAYER_BLOCK_HEADER, LAYER_HEADER, LAYER_STORED, LAYER_TRAILER,
                              _Run)
from gen_inf_cases import BTYPE_DYNAMIC, BTYPE_STORED, FORMATS, WBITS

MAX_PARTS = 8
# The block layer where the model stops on a cut of each kind (checked for every purpose cut).
KIND_LAYER = {"zlib_header": LAYER_HEADER, "gzip_header": LAYER_HEADER,
              "trailer": LAYER_TRAILER, "dynamic_header": LAYER_BLOCK_HEADER,
              "stored_len": LAYER_BLOCK_HEADER, "stored_data": LAYER_STORED}


def _stream(data: bytes, level: int, strategy: str, fmt: str, mem_level: int = 8) -> bytes:
    return gen_inf_cases.zlib_stream(data, level, strategy, fmt, mem_level)


def _inputs():
    text = gen_inf_cases.case("text100000.txt")
    return {"text": text[7000:10000], "binary": gen_inf_cases.text_binary_mix(3000, 90000)}


def cut_phase(stream: bytes, fmt: str, cut: int):
    """(layer, phase) where the model stops on the first ``cut`` bytes of the stream: the
    block layer (ampmodel.inflate LAYER_*) and, inside a Huffman block, which field of the
    symbol the cut falls in."""
    run = _Run(bytes(stream[:cut]), FORMATS[fmt], None, b"")
    try:
        run.stream()
    except Exception:  # input ended: the run says where
        pass
    return run.layer, run.cut_phase


def _first_cut(stream: bytes, fmt: str, lo: int, hi: int, want) -> int:
    """The first byte cut in [lo, hi) for which ``want(layer, phase)`` holds, or None."""
    for cut in range(max(1, lo), min(hi, len(stream))):
        if want(*cut_phase(stream, fmt, cut)):
            return cut
    return None


def purpose_cuts(stream: bytes, fmt: str) -> dict:
    """Cuts placed on purpose in one stream, by kind (a kind the stream has no place for is
    left out)."""
    cuts = {}
    layout = gen_inf_cases.block_layout(stream, fmt)
    if fmt == "zlib":
        cuts["zlib_header"] = 1
    elif fmt == "gzip":
        cuts["gzip_header"] = 5
    if fmt != "raw":
        cuts["trailer"] = len(stream) - 2
    for btype, bit in layout:
        if btype == BTYPE_DYNAMIC and "dynamic_header" not in cuts:
            cuts["dynamic_header"] = bit // 8 + 3
        if btype == BTYPE_STORED and "stored_len" not in cuts:
            len_at = (bit + 3 + 7) // 8
            cuts["stored_len"] = len_at + 2
            cuts["stored_data"] = len_at + 4 + 5
    cut = _first_cut(stream, fmt, len(stream) // 3, len(stream),
                     lambda layer, phase: phase == "dist")
    if cut is not None:
        cuts["length_distance"] = cut
    cuts = {k: v for k, v in cuts.items() if 0 < v < len(stream)}
    for kind, cut in cuts.items():
        layer, phase = cut_phase(stream, fmt, cut)
        if kind in KIND_LAYER and layer != KIND_LAYER[kind]:
            raise AssertionError(f"a {kind} cut at byte {cut} stops the model in layer {layer}")
        if kind == "length_distance" and phase != "dist":
            raise AssertionError(f"a {kind} cut at byte {cut} falls in the {phase} field")
    return cuts


def random_cuts(size: int, rng: random.Random) -> list:
    """1 to MAX_PARTS parts at random bytes."""
    parts = rng.randint(1, MAX_PARTS)
    return sorted(rng.sample(range(1, size), min(parts - 1, size - 1)))


def _hand_stream(fmt: str):
    """A stored, a fixed and a dynamic block in one stream (the project's bit writer)."""
    text = gen_inf_cases.case("text100000.txt")[20000:21500]
    w = gen_inf_cases.stored_block(text[:300], final=False)
    items = gen_inf_cases._lz_items(text[300:700], text[:300])
    gen_inf_cases.fixed_block(items, final=False, w=w)
    items = gen_inf_cases._lz_items(text[700:], text[:700])
    gen_inf_cases.dynamic_block(items, final=True, w=w)
    return text, gen_inf_cases._wrap_raw(w, text, fmt)


def streams() -> list:
    """(name, fmt, data, stream) of every stream cut by the tests."""
    inputs = _inputs()
    out = []
    plan = (("zlib", 6, "default", "text"), ("gzip", 1, "default", "binary"),
            ("raw", 9, "default", "text"), ("zlib", 9, "default", "binary"),
            ("gzip", 6, "fixed", "text"), ("raw", 1, "fixed", "binary"),
            ("zlib", 0, "default", "binary"), ("gzip", 6, "default", "text"))
    for fmt, level, strategy, kind in plan:
        data = inputs[kind]
        mem_level = 1 if level == 6 and kind == "text" else 8
        name = f"{fmt}_l{level}_{strategy}_{kind}"
        out.append((name, fmt, data, _stream(data, level, strategy, fmt, mem_level)))
    for fmt in ("zlib", "gzip", "raw"):
        data, stream = _hand_stream(fmt)
        out.append((f"{fmt}_stored_fixed_dynamic", fmt, data, stream))
    for name, fmt, data, stream in out:
        if zlib.decompress(stream, WBITS[fmt]) != data:
            raise AssertionError(f"{name}: Python's zlib does not inflate it to its input")
    return out


def cut_cases(seed: int = 2029) -> list:
    """Every stream with random cuts, and each stream with its purpose cuts (one case per
    stream holding all of them, a cut of each kind in its own job); ``dynamic`` says whether
    the stream has a dynamic Huffman block."""
    rng = random.Random(seed)
    cases = []
    for name, fmt, data, stream in streams():
        dynamic = gen_inf_cases.has_dynamic(stream, fmt)
        cases.append({"name": f"{name}_random", "fmt": fmt, "data": data, "stream": stream,
                      "cuts": random_cuts(len(stream), rng), "kinds": {}, "dynamic": dynamic})
        purpose = purpose_cuts(stream, fmt)
        if purpose:
            cuts = sorted(set(purpose.values()))
            cases.append({"name": f"{name}_purpose", "fmt": fmt, "data": data,
                          "stream": stream, "cuts": cuts, "kinds": purpose,
                          "dynamic": dynamic})
    return cases


def parts(stream: bytes, cuts) -> list:
    """The parts of a stream at the cuts."""
    bounds = [0] + list(cuts) + [len(stream)]
    return [stream[a:b] for a, b in zip(bounds, bounds[1:])]
