"""The model's Zstandard decoder equals the zstandard package on valid frames: the package's
and the zstd program's frames at levels 1 to 19 and negative levels, with and without checksum
and content size, windows 1 KiB to 8 MiB, far matches, several and skippable frames, and
hand-made frames of every block and literals type. Also the decoder's parts against the
figures typed in from "Zstandard Compression Format" (version 0.4.3): the predefined decoding
tables of Appendix A, the Huffman example of section "Huffman Tree Description" and the repeat
offsets table of section "Repeat offsets"."""

from functools import lru_cache

import pytest
import xxhash

import gen_zstd_cases as cases
from ampmodel.zstd import resolve_offset, window_size, zstd_decompress
from ampmodel.zstd_fse import (PREDEFINED_LL, PREDEFINED_ML, PREDEFINED_OF, build_fse_table,
                               huf_table_from_weights, read_fse_description)
from casefiles import build_dir


@lru_cache(maxsize=None)
def valid_frames():
    found = cases.handmade_valid() + cases.package_valid() + cases.tool_valid(
        build_dir() / "zstd_tool")
    return {name: (frames, content) for name, frames, content in found}


def last_frame_checksum(content: bytes) -> int:
    return xxhash.xxh64_intdigest(content) & 0xFFFFFFFF


def check_valid(name):
    frames, content = valid_frames()[name]
    assert cases.package_decompress(frames) == content, "the package's content differs"
    res = zstd_decompress(frames)
    assert res["err_code"] == 0, (hex(res["err_code"]), res["err_detail"])
    assert res["output"] == content
    assert res["produced"] == len(content)
    assert res["consumed"] == len(frames)
    return res


HANDMADE = [name for name, _, _ in cases.handmade_valid()]


@pytest.mark.parametrize("name", HANDMADE)
def test_handmade_frames(name):
    check_valid(name)


def package_names():
    return [name for name, _, _ in cases.package_valid()]


@pytest.mark.parametrize("name", package_names())
def test_package_frames(name):
    res = check_valid(name)
    frames, content = valid_frames()[name]
    if name == "two_frames":
        # The record's checksum is that of the last frame's content.
        assert res["frames"] == 2
        assert res["checksum"] == last_frame_checksum(content[5000:])
    elif name == "skippable_between":
        assert (res["frames"], res["skippable"]) == (2, 3)
        assert res["checksum"] == last_frame_checksum(content[5000:])
    elif name == "skippable_only":
        # No Zstandard frame: the checksum of no bytes.
        assert (res["frames"], res["skippable"]) == (0, 1)
        assert res["checksum"] == 0x51D8E999 == last_frame_checksum(b"")
    else:
        assert res["frames"] == 1
        assert res["checksum"] == last_frame_checksum(content)


@pytest.mark.parametrize("args", cases.TOOL_ARGS, ids=" ".join)
def test_tool_frames(args):
    name = "zstd" + "".join(a.replace("-", "_").replace("=", "") for a in args)
    res = check_valid(name)
    assert res["checksum"] == last_frame_checksum(valid_frames()[name][1])


def test_window_descriptors():
    # Each window_log case carries the Window_Descriptor of 2**window_log, with no content
    # size, so its window comes from the descriptor.
    for window_log in range(10, 24):
        frames, _ = valid_frames()[f"window_log{window_log}"]
        assert frames[4] & 0x20 == 0
        assert window_size(frames[5]) == 1 << window_log
    assert window_size(0x00) == 1024 and window_size(13 << 3) == 8 << 20
    assert window_size((13 << 3) | 1) == 9 << 20


def test_far_matches_and_features():
    res = check_valid("far_matches")
    assert res["features"]["max_offset"] > 32768
    seen = {}
    for name in valid_frames():
        found = zstd_decompress(valid_frames()[name][0])["features"]
        for key, value in found.items():
            seen[key] = max(seen.get(key, 0), value)
    # The valid set reaches every block type, literals type, stream count, tree form,
    # sequence mode of each type and repeat-offset case.
    wanted = ["literals_raw", "literals_rle", "literals_compressed", "literals_treeless",
              "streams1", "streams4", "tree_direct", "tree_fse", "repeat0", "repeat1",
              "repeat2"]
    wanted += [f"{kind}_{mode}" for kind in ("ll", "of", "ml")
               for mode in ("predefined", "rle", "fse", "repeat")]
    missing = [key for key in wanted if not seen.get(key)]
    assert not missing, missing
    blocks = {}
    for name in valid_frames():
        for key, value in zstd_decompress(valid_frames()[name][0])["blocks"].items():
            blocks[key] = blocks.get(key, 0) + value
    assert all(blocks[key] for key in ("raw", "rle", "compressed")), blocks


def test_predefined_tables_appendix_a():
    # Rows (state: symbol, Number_Of_Bits, Base) of Appendix A.
    ll_rows = {0: (0, 4, 0), 1: (0, 4, 16), 2: (1, 5, 32), 10: (14, 6, 0), 17: (25, 5, 32),
               22: (0, 4, 32), 38: (25, 4, 0), 39: (25, 4, 16), 43: (0, 4, 48),
               53: (15, 6, 0), 60: (35, 6, 0), 63: (32, 6, 0)}
    ml_rows = {0: (0, 6, 0), 1: (1, 4, 0), 2: (2, 5, 32), 7: (10, 6, 0), 22: (1, 4, 16),
               43: (1, 4, 32), 44: (1, 4, 48), 57: (52, 6, 0), 63: (46, 6, 0)}
    of_rows = {0: (0, 5, 0), 1: (6, 4, 0), 15: (7, 4, 16), 20: (8, 4, 16), 24: (6, 4, 16),
               27: (28, 5, 0), 31: (24, 5, 0)}
    for table, rows, size in ((PREDEFINED_LL, ll_rows, 64), (PREDEFINED_ML, ml_rows, 64),
                              (PREDEFINED_OF, of_rows, 32)):
        assert len(table) == size
        for state, row in rows.items():
            assert table[state] == row, (state, table[state], row)


def test_fse_example_of_the_specification():
    # Section "From normalized distribution to decoding tables": a symbol of probability 5
    # at accuracy log 7 whose states are 1, 39, 77, 84 and 122.
    norm = [1, 5, 122]
    table = build_fse_table(norm, 7)
    states = sorted(s for s, row in enumerate(table) if row[0] == 1)
    assert states != []
    # The allocation rule starts symbol 1 right after symbol 0's one state.
    assert states == sorted([(83 * k + 83) % 128 for k in range(5)])
    rows = [table[s][1:] for s in states]
    assert rows == [(5, 32), (5, 64), (5, 96), (4, 0), (4, 16)]


def test_fse_description_round_trip():
    for norm, log in (([16, 16], 5), ([4, 3, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1, 2, 2, 2,
                                       2, 2, 2, 2, 2, 2, 3, 2, 1, 1, 1, 1, 1, -1, -1, -1, -1],
                                      6),
                      ([0, 0, 0, 0, 0, 0, 0, 30, -1, 0, 1], 5),
                      ([-1] * 10 + [0] * 20 + [502], 9)):
        data = cases.ncount_description(norm, log)
        got, got_log, used = read_fse_description(data + b"\xff\xff", 0, len(data) + 2, 9, 52)
        assert (got, got_log, used) == (norm, log, len(data))


def test_huffman_example_of_the_specification():
    # Weights A=4, B=3, C=2, D=0, E=1 listed; F completes to 16: prefix codes E 0000, F 0001,
    # C 001, B 01, A 1 over a 4-bit table.
    table, max_bits = huf_table_from_weights([4, 3, 2, 0, 1])
    assert max_bits == 4
    codes = {}
    for index, (sym, nbits) in enumerate(table):
        codes.setdefault(sym, (index >> (max_bits - nbits), nbits))
    assert codes == {4: (0b0000, 4), 5: (0b0001, 4), 2: (0b001, 3), 1: (0b01, 2), 0: (0b1, 1)}


def test_repeat_offsets_table():
    # Section "Repeat offsets", "Offset updates rules": (offset_value, literals_length) and
    # the three repeat offsets after each sequence.
    rows = ((1114, 11, (1111, 1, 4)), (1, 22, (1111, 1, 4)), (2225, 22, (2222, 1111, 1)),
            (1114, 111, (1111, 2222, 1111)), (3336, 33, (3333, 1111, 2222)),
            (2, 22, (1111, 3333, 2222)), (3, 33, (2222, 1111, 3333)),
            (3, 0, (2221, 2222, 1111)), (1, 0, (2222, 2221, 1111)))
    rep = [1, 4, 8]
    for offset_value, lit_length, after in rows:
        offset = resolve_offset(rep, offset_value, lit_length)
        assert tuple(rep) == after
        assert offset == rep[0]
