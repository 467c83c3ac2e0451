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
    # Dynamic-header cases (each source's expectation; offsets of header errors of a first
    # block are the block header, bit 0, per doc/descriptors.rst).
    ("go_flate_01_degenerate_precode.raw", 0, ErrCode.CL_SET, 0, 0),
    ("go_flate_04_empty_distance_code_used.raw", 0, ErrCode.DIST_CODE, None, None),
    ("go_flate_05_second_block_no_eob.raw", 0, ErrCode.MISSING_EOB, None, None),
    ("go_flate_08_missing_litlen_code_used.raw", 0, ErrCode.LITLEN_CODE, 0, None),
    ("go_flate_09_too_large_distance_code.raw", 0, ErrCode.TOO_MANY_SYMS, 0, 0),
    ("go_flate_10_excessive_repeat.raw", 0, ErrCode.BL_REPEAT, 0, None),
    ("go_flate_11_hdist_30.raw", 0, 0, 0, None),
    ("go_flate_12_hdist_31.raw", 0, ErrCode.TOO_MANY_SYMS, 0, 0),
    ("go_flate_13_oversubscribed_litlen.raw", 0, ErrCode.LITLEN_SET, 0, 0),
    ("go_flate_14_incomplete_litlen.raw", 0, ErrCode.LITLEN_SET, 0, 0),
    ("go_flate_15_single_literal_code.raw", 0, 0, 1, None),
    ("go_flate_17_single_distance_code_used.raw", 0, 0, 4, None),
    ("go_flate_18_single_litlen_code.raw", 0, 0, 0, None),
    ("go_flate_21_precode_with_lengths.raw", 0, 0, 0, None),
    ("go_flate_23_literals_and_copy.raw", 0, 0, 6, None),
    ("go_flate_26_oversubscribed_precode.raw", 0, ErrCode.CL_SET, 0, 0),
    ("go_flate_27_empty_distance_code.raw", 0, 0, 0, None),
    ("zlib_infcover_try_21_too_many_length_or_distance_symbols.raw", 0, ErrCode.TOO_MANY_SYMS,
     0, 0),
    ("zlib_infcover_try_22_invalid_code_lengths_set.raw", 0, ErrCode.CL_SET, 0, 0),
    ("zlib_infcover_try_23_invalid_bit_length_repeat.raw", 0, ErrCode.BL_REPEAT, 0, None),
    ("zlib_infcover_try_24_invalid_bit_length_repeat.raw", 0, ErrCode.BL_REPEAT, 0, None),
    ("zlib_infcover_try_25_invalid_code_missing_end_of_block.raw", 0, ErrCode.MISSING_EOB, 0,
     0),
    ("zlib_infcover_try_26_invalid_literal_lengths_set.raw", 0, ErrCode.LITLEN_SET, 0, 0),
    ("zlib_infcover_try_27_invalid_distances_set.raw", 0, ErrCode.DIST_SET, 0, 0),
    ("zlib_infcover_try_28_invalid_literal_length_code.raw", 0, ErrCode.LITLEN_CODE, 0, None),
    ("zlib_infcover_try_30_invalid_distance_too_far_back.raw", 0, ErrCode.DIST_TOO_FAR, 0,
     None),
    ("zlib_infcover_try_33_pull_17.raw", 0, 0, 0, None),
    ("zlib_infcover_try_34_long_code.raw", 0, 0, 0, None),
    ("zlib_infcover_try_35_length_extra.raw", 0, 0, 516, None),
    ("zlib_infcover_try_36_long_distance_and_extra.raw", 0, 0, 518, None),
    ("zlib_infcover_inf_40_fast_length_extra_bits.raw", 0, ErrCode.DIST_TOO_FAR, None, None),
    ("zlib_infcover_inf_41_fast_distance_extra_bits.raw", 0, ErrCode.DIST_TOO_FAR, None, None),
    ("zlib_infcover_inf_44_fast_2nd_level_codes_and_too_far_back.raw", 0,
     ErrCode.DIST_TOO_FAR, None, None),
    # puff stops at "repeat with no first length" before the repeat's bits; zlib (and this
    # block, doc/descriptors.rst) first needs the whole field, and the source ends there.
    ("zlib_puff_cov_08_truncated_header.raw", 0, ErrCode.INPUT_END, 0, 112),
    ("zlib_puff_cov_16_repeat_first_truncated.raw", 0, ErrCode.INPUT_END, 0, 32),
    ("libdeflate_incomplete_litlen_1x2.raw", 0, ErrCode.LITLEN_SET, 0, 0),
    ("libdeflate_incomplete_litlen_4x3.raw", 0, ErrCode.LITLEN_SET, 0, 0),
    ("libdeflate_incomplete_litlen_all_zero.raw", 0, ErrCode.MISSING_EOB, 0, 0),
    ("libdeflate_incomplete_offset_1x15.raw", 0, ErrCode.DIST_SET, 0, 0),
    ("libdeflate_incomplete_offset_3x2.raw", 0, ErrCode.DIST_SET, 0, 0),
    ("libdeflate_incomplete_precode_1x7.raw", 0, ErrCode.CL_SET, 0, 0),
    ("libdeflate_incomplete_precode_all_zero.raw", 0, ErrCode.MISSING_EOB, 0, 0),
    ("libdeflate_overfull_litlen_by_2pow-15.raw", 0, ErrCode.LITLEN_SET, 0, 0),
    ("libdeflate_overfull_offset_by_2pow-15.raw", 0, ErrCode.DIST_SET, 0, 0),
    ("libdeflate_overfull_precode_by_2pow-7.raw", 0, ErrCode.CL_SET, 0, 0),
    ("libdeflate_incomplete_codes_empty_offset_code.raw", 0, 0, 4, None),
    ("libdeflate_incomplete_codes_singleton_litrunlen_code.raw", 0, 0, 0, None),
    ("libdeflate_incomplete_codes_singleton_offset_code.raw", 0, 0, 4, None),
    ("libdeflate_poc1.zlib", 1, ErrCode.BL_REPEAT, 0, None),
    ("libdeflate_poc4.zlib", 1, ErrCode.BL_REPEAT, 0, None),
    ("libdeflate_fuzz_seed_gzip.gz", 2, 0, 500, None),
]

ZLIB_MESSAGES = {
    ErrCode.MISSING_EOB: "invalid code -- missing end-of-block",
    ErrCode.DIST_CODE: "invalid distance code",
    ErrCode.BL_REPEAT: "invalid bit length repeat",
    ErrCode.HDR_CRC: "header crc mismatch",
    ErrCode.CL_SET: "invalid code lengths set",
    ErrCode.TOO_MANY_SYMS: "too many length or distance symbols",
    ErrCode.LITLEN_SET: "invalid literal/lengths set",
    ErrCode.DIST_SET: "invalid distances set",
    ErrCode.LITLEN_CODE: "invalid literal/length code",
    ErrCode.DIST_TOO_FAR: "invalid distance too far back",
    ErrCode.INPUT_END: "incomplete or truncated stream",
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
