"""CRC-32 and Adler-32: library forms against the table-free forms and known values."""

import random

from ampmodel import checksum


def test_self_test():
    checksum.self_test()


def test_check_values():
    # CRC-32 check value of "123456789" (the gzip specification's CRC) and Adler-32 of "Wikipedia".
    assert checksum.crc32(b"123456789") == 0xCBF43926
    assert checksum.crc32_bitwise(b"123456789") == 0xCBF43926
    assert checksum.adler32(b"Wikipedia") == 0x11E60398
    assert checksum.adler32_bitwise(b"Wikipedia") == 0x11E60398
    assert checksum.adler32(b"") == 1
    assert checksum.crc32(b"") == 0


def test_random_and_running():
    rng = random.Random(7)
    for size in (1, 2, 100, 5551, 5552, 5553, 20000):
        data = rng.randbytes(size)
        assert checksum.crc32(data) == checksum.crc32_bitwise(data)
        assert checksum.adler32(data) == checksum.adler32_bitwise(data)
        cut = size // 3
        assert checksum.crc32_bitwise(data[cut:], checksum.crc32_bitwise(data[:cut])) == \
            checksum.crc32(data)
        assert checksum.adler32_bitwise(data[cut:], checksum.adler32_bitwise(data[:cut])) == \
            checksum.adler32(data)
    assert checksum.checksum_for_format(1, b"abc") == checksum.adler32(b"abc")
    assert checksum.checksum_for_format(0, b"abc") == checksum.crc32(b"abc")
    assert checksum.checksum_for_format(2, b"abc") == checksum.crc32(b"abc")
