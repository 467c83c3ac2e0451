"""Inflate error codes and bit offsets on corrupted and hand-built streams.

Each expected offset is worked out here from the error table of doc/descriptors.rst (bit 0
is the least significant bit of the first source byte; "the symbol" is its first bit).
"""

import random
import zlib

from ampmodel.inflate import inflate
from ampmodel.records import ErrCode
from streams import FIXED_EOB, fixed_dist, fixed_length_sym, fixed_literal, pack

RAW, ZLIB, GZIP = 0, 1, 2
FIXED_FINAL = [(1, 1), (1, 2)]  # BFINAL 1, BTYPE 01
DYN_FINAL = [(1, 1), (2, 2)]  # BFINAL 1, BTYPE 10


# Python zlib's message for each error class (zlib's own words, as the error table gives).
ZLIB_MESSAGE = {
    ErrCode.HDR_CHECK: "incorrect header check",
    ErrCode.HDR_METHOD: "unknown compression method",
    ErrCode.HDR_WINDOW: "invalid window size",
    ErrCode.HDR_FLAGS: "unknown header flags set",
    ErrCode.HDR_CRC: "header crc mismatch",
    ErrCode.HDR_DICT: "Error 2 ",
    ErrCode.BLOCK_TYPE: "invalid block type",
    ErrCode.STORED_LEN: "invalid stored block lengths",
    ErrCode.TOO_MANY_SYMS: "too many length or distance symbols",
    ErrCode.CL_SET: "invalid code lengths set",
    ErrCode.BL_REPEAT: "invalid bit length repeat",
    ErrCode.MISSING_EOB: "invalid code -- missing end-of-block",
    ErrCode.LITLEN_SET: "invalid literal/lengths set",
    ErrCode.DIST_SET: "invalid distances set",
    ErrCode.LITLEN_CODE: "invalid literal/length code",
    ErrCode.DIST_CODE: "invalid distance code",
    ErrCode.DIST_TOO_FAR: "invalid distance too far back",
    ErrCode.DATA_CHECK: "incorrect data check",
    ErrCode.LENGTH_CHECK: "incorrect length check",
}
WBITS = {0: -15, 1: 15, 2: 31}


def zlib_agrees(stream, fmt, code):
    """Python's zlib gives the same class: the message, end of input, or success."""
    dec = zlib.decompressobj(WBITS[fmt])
    try:
        out = dec.decompress(stream)
    except zlib.error as exc:
        return code in ZLIB_MESSAGE and ZLIB_MESSAGE[code] in str(exc)
    if code == ErrCode.INPUT_END:
        return not dec.eof
    return code == 0 and dec.eof and out == inflate(stream, fmt)["output"]


def expect(stream, fmt, code, offset, **kwargs):
    res = inflate(stream, fmt, **kwargs)
    assert (res["err_code"], res["err_bit_offset"]) == (code, offset), (
        f"got 0x{res['err_code']:02x} at {res['err_bit_offset']}")
    if "dst_cap" not in kwargs:
        assert zlib_agrees(stream, fmt, code), "Python's zlib disagrees"
    return res


def deflate_raw(data):
    comp = zlib.compressobj(6, zlib.DEFLATED, -15)
    return comp.compress(data) + comp.flush()


BODY = deflate_raw(b"hello hello hello")


def test_zlib_header_errors():
    assert (0x79 * 256 + 0x18) % 31 == 0 and (0x88 * 256 + 0x1C) % 31 == 0
    expect(b"\x78\x9d" + BODY, ZLIB, ErrCode.HDR_CHECK, 0)
    expect(b"\x79\x18" + BODY, ZLIB, ErrCode.HDR_METHOD, 0)  # CM = 9
    expect(b"\x88\x1c" + BODY, ZLIB, ErrCode.HDR_WINDOW, 0)  # CINFO = 8
    expect(b"\x78\x20" + bytes(4) + BODY, ZLIB, ErrCode.HDR_DICT, 8)  # FDICT
    expect(b"\x78", ZLIB, ErrCode.INPUT_END, 8)
    expect(b"", ZLIB, ErrCode.INPUT_END, 0)


def gzip_header(flg=0, extra=b""):
    return bytes((0x1F, 0x8B, 8, flg, 0, 0, 0, 0, 0, 0xFF)) + extra


def gzip_trailer(data):
    return zlib.crc32(data).to_bytes(4, "little") + len(data).to_bytes(4, "little")


def test_gzip_header_errors():
    tail = BODY + gzip_trailer(b"hello hello hello")
    expect(b"\x1f\x8c" + gzip_header()[2:] + tail, GZIP, ErrCode.HDR_CHECK, 0)
    expect(b"\x1f\x8b\x07" + gzip_header()[3:] + tail, GZIP, ErrCode.HDR_METHOD, 16)
    expect(gzip_header(flg=0x20) + tail, GZIP, ErrCode.HDR_FLAGS, 24)
    expect(gzip_header(flg=0x80) + tail, GZIP, ErrCode.HDR_FLAGS, 24)
    # FHCRC alone: the CRC16 field is bytes 10..11.
    expect(gzip_header(flg=0x02) + b"\x00\x00" + tail, GZIP, ErrCode.HDR_CRC, 80)
    # FEXTRA (XLEN 3), FNAME "n", FCOMMENT "c", FHCRC: CRC16 at byte 10 + 5 + 2 + 2 = 19.
    head = gzip_header(flg=0x1E) + b"\x03\x00xyz" + b"n\x00" + b"c\x00"
    good_crc = (zlib.crc32(head) & 0xFFFF).to_bytes(2, "little")
    bad_crc = ((zlib.crc32(head) ^ 1) & 0xFFFF).to_bytes(2, "little")
    expect(head + bad_crc + tail, GZIP, ErrCode.HDR_CRC, 152)
    res = expect(head + good_crc + tail, GZIP, 0, 0)
    assert res["output"] == b"hello hello hello"
    assert res["consumed"] == len(head) + 2 + len(tail)
    # The header ends inside FNAME.
    expect(gzip_header(flg=0x08) + b"name", GZIP, ErrCode.INPUT_END, 8 * 14)


def test_block_type():
    expect(b"\x07", RAW, ErrCode.BLOCK_TYPE, 0)
    expect(b"\x06", RAW, ErrCode.BLOCK_TYPE, 0)
    # After an empty non-final stored block (5 bytes).
    expect(b"\x00\x00\x00\xff\xff\x07", RAW, ErrCode.BLOCK_TYPE, 40)
    expect(b"\x78\x9c\x07", ZLIB, ErrCode.BLOCK_TYPE, 16)


def test_stored_lengths():
    expect(b"\x01\x05\x00\xfa\xfe" + b"hello", RAW, ErrCode.STORED_LEN, 8)
    expect(b"\x78\x9c\x01\x05\x00\xfa\xfe" + b"hello", ZLIB, ErrCode.STORED_LEN, 24)
    # A non-final fixed block ('a', end-of-block: 3 + 8 + 7 bits), then a final stored block
    # whose header ends at bit 21: LEN starts at the byte boundary, bit 24.
    head = pack([(0, 1), (1, 2), fixed_literal(ord("a")), FIXED_EOB, (1, 1), (0, 2)])
    assert len(head) == 3
    expect(head + b"\x05\x00\xfa\xfe" + b"hello", RAW, ErrCode.STORED_LEN, 24)
    res = expect(head + b"\x05\x00\xfa\xff" + b"hello", RAW, 0, 0)
    assert res["output"] == b"ahello"
    # Stored bytes cut short: output up to the end, then INPUT_END.
    res = expect(b"\x01\x05\x00\xfa\xffhel", RAW, ErrCode.INPUT_END, 64)
    assert res["output"] == b"hel"


def test_too_many_symbols():
    expect(pack(DYN_FINAL + [(30, 5), (0, 5), (0, 4)]) + bytes(8), RAW, ErrCode.TOO_MANY_SYMS, 0)
    expect(pack(DYN_FINAL + [(0, 5), (30, 5), (0, 4)]) + bytes(8), RAW, ErrCode.TOO_MANY_SYMS, 0)
    expect(gzip_header() + pack(DYN_FINAL + [(31, 5), (0, 5), (0, 4)]) + bytes(8), GZIP,
           ErrCode.TOO_MANY_SYMS, 80)
    # HLIT 29 and HDIST 29 are the largest allowed: no TOO_MANY_SYMS (then truncated).
    expect(pack(DYN_FINAL + [(29, 5), (29, 5), (0, 4)]), RAW, ErrCode.INPUT_END, 24)


def test_code_length_code_set():
    # HCLEN 4 codes (16, 17, 18, 0), all of length 1: over-subscribed.
    over = pack(DYN_FINAL + [(0, 5), (0, 5), (0, 4), (1, 3), (1, 3), (1, 3), (1, 3)])
    expect(over + bytes(8), RAW, ErrCode.CL_SET, 0)
    # Only symbol 0, of length 2: incomplete.
    incomplete = pack(DYN_FINAL + [(0, 5), (0, 5), (0, 4), (0, 3), (0, 3), (0, 3), (2, 3)])
    expect(incomplete + bytes(8), RAW, ErrCode.CL_SET, 0)
    # Only symbol 0, of length 1: incomplete too (no exception for the code-length code).
    single = pack(DYN_FINAL + [(0, 5), (0, 5), (0, 4), (0, 3), (0, 3), (0, 3), (1, 3)])
    expect(single + bytes(8), RAW, ErrCode.CL_SET, 0)
    # All zero: accepted; every length then decodes as 0 from one bit: no end-of-block code.
    empty = pack(DYN_FINAL + [(0, 5), (0, 5), (0, 4), (0, 3), (0, 3), (0, 3), (0, 3)])
    expect(empty + bytes(40), RAW, ErrCode.MISSING_EOB, 0)
    expect(empty + bytes(20), RAW, ErrCode.INPUT_END, 8 * (len(empty) + 20))


# Header part of dynamic blocks with HCLEN 4 codes: 3 + 14 + 4 * 3 = 29 bits.
def dyn4(hlit, hdist, l16, l17, l18, l0):
    return DYN_FINAL + [(hlit, 5), (hdist, 5), (0, 4), (l16, 3), (l17, 3), (l18, 3), (l0, 3)]


def test_bit_length_repeat():
    # Code-length code: 0 -> '0', 16 -> '1'. The first symbol is 16 with nothing to repeat.
    stream = pack(dyn4(0, 0, 1, 0, 0, 1) + [("code", "1"), (0, 2)]) + bytes(4)
    expect(stream, RAW, ErrCode.BL_REPEAT, 29)
    # Code-length code: 0 -> '0', 18 -> '1'. 258 lengths: 138 zeros, then 138 more is past.
    stream = pack(dyn4(0, 0, 0, 0, 1, 1) + [("code", "1"), (127, 7), ("code", "1"), (127, 7)])
    expect(stream + bytes(4), RAW, ErrCode.BL_REPEAT, 29 + 8)
    # Lengths 0, 0, then 16 at bit 31 whose two extra bits are past the end: INPUT_END
    # comes first (zlib waits for them).
    stream = pack(dyn4(0, 0, 1, 0, 0, 1) + [("code", "0"), ("code", "0"), ("code", "1")])
    assert len(stream) == 4
    expect(stream, RAW, ErrCode.INPUT_END, 32)
    d = zlib.decompressobj(-15)
    assert d.decompress(stream) == b"" and not d.eof


def test_missing_end_of_block():
    # 138 + 120 zeros = all 258 lengths zero.
    stream = pack(dyn4(0, 0, 0, 0, 1, 1) + [("code", "1"), (127, 7), ("code", "1"), (109, 7)])
    expect(stream + bytes(4), RAW, ErrCode.MISSING_EOB, 0)


# Code-length code over symbols 0, 1, 2 and 18, two bits each (HCLEN 18 codes: 3 + 14 + 54 =
# 71 bits of header). Canonical codes: 0 -> '00', 1 -> '01', 2 -> '10', 18 -> '11'.
CL4 = {16: 0, 17: 0, 18: 2, 0: 2, 1: 2, 2: 2}
CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)
LEN = {0: ("code", "00"), 1: ("code", "01"), 2: ("code", "10")}


def dyn18(hlit, hdist):
    fields = DYN_FINAL + [(hlit, 5), (hdist, 5), (14, 4)]
    fields += [(CL4.get(sym, 0), 3) for sym in CL_ORDER[:18]]
    return fields


def zeros(count):
    """Runs of zero lengths with symbol 18 (11 to 138 each)."""
    fields = []
    while count:
        take = min(count, 138)
        assert take >= 11
        fields += [("code", "11"), (take - 11, 7)]
        count -= take
    return fields


def test_litlen_and_dist_sets():
    # Literal/length code: only 256, of length 2 (incomplete, not a single length-1 code).
    stream = pack(dyn18(0, 0) + zeros(256) + [LEN[2], LEN[0]]) + bytes(4)
    expect(stream, RAW, ErrCode.LITLEN_SET, 0)
    # Literal/length code: 0 and 256 of length 1 (complete); distances [2, 0] (incomplete).
    stream = pack(dyn18(0, 1) + [LEN[1]] + zeros(255) + [LEN[1], LEN[2], LEN[0]]) + bytes(4)
    expect(stream, RAW, ErrCode.DIST_SET, 0)
    # Two distance codes of length 1 and one more of length 1: over-subscribed.
    stream = pack(dyn18(0, 2) + [LEN[1]] + zeros(255) + [LEN[1], LEN[1], LEN[1], LEN[1]])
    expect(stream + bytes(4), RAW, ErrCode.DIST_SET, 0)


def test_accepted_incomplete_codes():
    # All-zero distance code, literal 0 -> '0', end-of-block -> '1': output one zero byte.
    stream = pack(dyn18(0, 1) + [LEN[1]] + zeros(255) + [LEN[1], LEN[0], LEN[0]]
                  + [("code", "0"), ("code", "1")])
    res = expect(stream, RAW, 0, 0)
    assert res["output"] == b"\x00"
    # A single literal/length code of length 1 (end-of-block only).
    fields = dyn18(0, 0) + zeros(256) + [LEN[1], LEN[0]]
    res = expect(pack(fields + [("code", "0")]), RAW, 0, 0)
    assert res["output"] == b""
    # The bit '1' is absent from that code: 71 + 9 + 9 + 2 + 2 = 93.
    expect(pack(fields + [("code", "1")]), RAW, ErrCode.LITLEN_CODE, 93)
    # A length symbol with the all-zero distance code. Literal/length code: 0 -> '0',
    # 256 -> '10', 257 -> '11'. 71 + 2 + 9 + 9 + 2 + 2 + 2 = 97 bits of header, then '0' and
    # '11': the distance symbol starts at bit 100.
    fields = dyn18(1, 0) + [LEN[1]] + zeros(255) + [LEN[2], LEN[2], LEN[0]]
    expect(pack(fields + [("code", "0"), ("code", "11")]), RAW, ErrCode.DIST_CODE, 100)


def test_fixed_block_symbol_errors():
    expect(pack(FIXED_FINAL + [fixed_length_sym(286)]), RAW, ErrCode.LITLEN_CODE, 3)
    expect(pack(FIXED_FINAL + [fixed_literal(0x61), fixed_length_sym(287)]), RAW,
           ErrCode.LITLEN_CODE, 11)
    # 'a', 'b', length 3 (symbol 257, 7 bits), distance code 30: at 3 + 8 + 8 + 7 = 26.
    for code in (30, 31):
        stream = pack(FIXED_FINAL + [fixed_literal(0x61), fixed_literal(0x62),
                                     fixed_length_sym(257), fixed_dist(code)]) + bytes(2)
        expect(stream, RAW, ErrCode.DIST_CODE, 26)


def test_distance_too_far():
    # 'a', length 3, distance 2 (code 1): the distance symbol is at 3 + 8 + 7 = 18.
    stream = pack(FIXED_FINAL + [fixed_literal(0x61), fixed_length_sym(257), fixed_dist(1),
                                 FIXED_EOB])
    expect(stream, RAW, ErrCode.DIST_TOO_FAR, 18)
    # Four literals, length 3, distance 6 (code 4, one extra bit 1): at 3 + 32 + 7 = 42.
    stream = pack(FIXED_FINAL + [fixed_literal(c) for c in b"abcd"]
                  + [fixed_length_sym(257), fixed_dist(4), (1, 1), FIXED_EOB])
    expect(stream, RAW, ErrCode.DIST_TOO_FAR, 42)
    # Five literals, then distance 5 (extra bit 0) is valid.
    stream = pack(FIXED_FINAL + [fixed_literal(c) for c in b"abcde"]
                  + [fixed_length_sym(257), fixed_dist(4), (0, 1), FIXED_EOB])
    assert inflate(stream, RAW)["output"] == b"abcdeabc"


def test_distance_32768():
    rng = random.Random(4)
    hist = rng.randbytes(32768)
    stored = b"\x00" + (32768).to_bytes(2, "little") + (32768 ^ 0xFFFF).to_bytes(2, "little")
    # Length 258 (symbol 285), distance 32768 (code 29, 13 extra bits 8191).
    tail = pack(FIXED_FINAL + [fixed_length_sym(285), fixed_dist(29), (8191, 13), FIXED_EOB])
    res = expect(stored + hist + tail, RAW, 0, 0)
    assert res["output"] == hist + hist[:258]
    # With one byte less of history the same match is too far: at the distance symbol,
    # 8 * (5 + 32767) + 3 + 8.
    stored = b"\x00" + (32767).to_bytes(2, "little") + (32767 ^ 0xFFFF).to_bytes(2, "little")
    expect(stored + hist[:32767] + tail, RAW, ErrCode.DIST_TOO_FAR, 8 * (5 + 32767) + 11)


def test_trailers():
    data = b"hello trailer " * 20
    z = bytearray(zlib.compress(data))
    z[-1] ^= 1
    expect(bytes(z), ZLIB, ErrCode.DATA_CHECK, 8 * (len(z) - 4))
    comp = zlib.compressobj(6, zlib.DEFLATED, 31)
    gz = comp.compress(data) + comp.flush()
    bad = bytearray(gz)
    bad[-8] ^= 0x80
    expect(bytes(bad), GZIP, ErrCode.DATA_CHECK, 8 * (len(gz) - 8))
    # CRC wrong and ISIZE missing: the CRC is judged first.
    expect(bytes(bad[:-4]), GZIP, ErrCode.DATA_CHECK, 8 * (len(gz) - 8))
    bad = bytearray(gz)
    bad[-1] ^= 1
    expect(bytes(bad), GZIP, ErrCode.LENGTH_CHECK, 8 * (len(gz) - 4))


def test_every_prefix_is_input_end():
    data = b"truncate me, truncate me, truncate me"
    for fmt, wbits in ((RAW, -15), (ZLIB, 15), (GZIP, 31)):
        comp = zlib.compressobj(6, zlib.DEFLATED, wbits)
        stream = comp.compress(data) + comp.flush()
        for cut in range(len(stream)):
            expect(stream[:cut], fmt, ErrCode.INPUT_END, 8 * cut)
        expect(stream, fmt, 0, 0)


def test_output_capacity():
    # Literals 'a', 'b', 'c' at bits 3, 11 and 19; capacity 2 stops at 'c'.
    abc = pack(FIXED_FINAL + [fixed_literal(c) for c in b"abc"] + [FIXED_EOB])
    res = expect(abc, RAW, ErrCode.OUT_OVERFLOW, 19, dst_cap=2)
    assert res["output"] == b"ab" and res["produced"] == 2
    res = expect(abc, RAW, 0, 0, dst_cap=3)
    assert res["output"] == b"abc"
    # Stored "hello", capacity 3: the fourth byte is at bit 8 * (5 + 3).
    res = expect(b"\x01\x05\x00\xfa\xffhello", RAW, ErrCode.OUT_OVERFLOW, 64, dst_cap=3)
    assert res["output"] == b"hel"
    # 'a' then length 5 distance 1 at bit 11; capacity 3 keeps "aaa".
    stream = pack(FIXED_FINAL + [fixed_literal(0x61), fixed_length_sym(259), fixed_dist(0),
                                 FIXED_EOB])
    res = expect(stream, RAW, ErrCode.OUT_OVERFLOW, 11, dst_cap=3)
    assert res["output"] == b"aaa"
    assert expect(stream, RAW, 0, 0, dst_cap=6)["output"] == b"aaaaaa"
    res = expect(stream, RAW, ErrCode.OUT_OVERFLOW, 3, dst_cap=0)
    assert res["produced"] == 0
