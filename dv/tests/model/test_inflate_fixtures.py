"""The model's inflate on streams from other projects' test suites (dv/tests/fixtures/).

Expected results are those the sources state (README.rst there); valid streams must also give
Python zlib's output, and the error class must be the one Python's zlib reports.
"""

import zlib
from pathlib import Path

import pytest

from ampmodel.inflate import inflate
from ampmodel.records import ErrCode

FIXTURES = Path(__file__).resolve().parents[1] / "fixtures"
WBITS = {0: -15, 1: 15, 2: 31}

# file, format, expected error code (0: valid), expected output length, bit offset (None:
# not checked here).
CASES = [
    ("go_flate_03_empty_precode.raw", 0, ErrCode.MISSING_EOB, 0, 0),
    ("go_flate_20_spanning_repeat.raw", 0, 0, 0, None),
    ("go_flate_22_length_284_extra_31.raw", 0, 0, 259, None),
    ("go_flate_28_empty_distance_code.raw", 0, 0, 34, None),
    ("go_gzip_all_header_fields.gz", 2, 0, 0, None),
    ("libdeflate_poc2.zlib", 1, ErrCode.DIST_CODE, None, None),
    ("libdeflate_singleton_offset_code.raw", 0, 0, 5, None),
    ("libdeflate_too_many_codeword_lengths.raw", 0, ErrCode.BL_REPEAT, 0, None),
    # gzip header with FEXTRA (XLEN 1), empty FNAME and FCOMMENT: CRC16 at byte 15.
    ("zlib_infcover_bad_header_crc.gz", 2, ErrCode.HDR_CRC, 0, 120),
    ("zlib_infcover_window_end.raw", 0, 0, 33025, None),
]

ZLIB_MESSAGES = {
    ErrCode.MISSING_EOB: "invalid code -- missing end-of-block",
    ErrCode.DIST_CODE: "invalid distance code",
    ErrCode.BL_REPEAT: "invalid bit length repeat",
    ErrCode.HDR_CRC: "header crc mismatch",
}


@pytest.mark.parametrize("name, fmt, code, out_len, offset", CASES)
def test_fixture(name, fmt, code, out_len, offset):
    data = (FIXTURES / name).read_bytes()
    res = inflate(data, fmt)
    assert res["err_code"] == code
    if out_len is not None:
        assert res["produced"] == out_len
    if offset is not None:
        assert res["err_bit_offset"] == offset
    if code == 0:
        dec = zlib.decompressobj(WBITS[fmt])
        assert res["output"] == dec.decompress(data) and dec.eof
        assert res["consumed"] == len(data) - len(dec.unused_data)
    else:
        with pytest.raises(zlib.error, match=ZLIB_MESSAGES[code]):
            zlib.decompress(data, WBITS[fmt])


def test_fixture_list_is_complete():
    on_disk = {p.name for p in FIXTURES.iterdir() if p.name != "README.rst"}
    assert on_disk == {c[0] for c in CASES}
