"""CRC-32 (gzip spec., section 8) and Adler-32 (zlib spec., section 9).

``crc32`` and ``adler32`` use Python's zlib; ``crc32_bitwise`` and ``adler32_bitwise`` are
table-free forms written from the definitions, used to cross-check them.
"""

import zlib

CRC32_POLY_REFLECTED = 0xEDB88320
ADLER_BASE = 65521


def crc32(data: bytes, value: int = 0) -> int:
    return zlib.crc32(data, value) & 0xFFFFFFFF


def adler32(data: bytes, value: int = 1) -> int:
    return zlib.adler32(data, value) & 0xFFFFFFFF


def crc32_bitwise(data: bytes, value: int = 0) -> int:
    """Reflected CRC-32, one bit at a time: init and final XOR 0xFFFFFFFF."""
    crc = value ^ 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (CRC32_POLY_REFLECTED if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def adler32_bitwise(data: bytes, value: int = 1) -> int:
    """Adler-32 from its definition: s1 = 1 + sum of bytes, s2 = sum of s1, both mod 65521."""
    s1 = value & 0xFFFF
    s2 = value >> 16
    for byte in data:
        s1 = (s1 + byte) % ADLER_BASE
        s2 = (s2 + s1) % ADLER_BASE
    return (s2 << 16) | s1


def checksum_for_format(fmt: int, data: bytes) -> int:
    """The completion record's checksum: Adler-32 for zlib (format 1), CRC-32 otherwise."""
    return adler32(data) if fmt == 1 else crc32(data)


def self_test() -> None:
    """Cross-check the library and table-free forms on a few inputs (raises on mismatch)."""
    samples = [b"", b"a", b"123456789", bytes(range(256)) * 3, b"\xff" * 6000]
    for sample in samples:
        if crc32(sample) != crc32_bitwise(sample):
            raise AssertionError(f"CRC-32 mismatch on {len(sample)} bytes")
        if adler32(sample) != adler32_bitwise(sample):
            raise AssertionError(f"Adler-32 mismatch on {len(sample)} bytes")
    if crc32(b"123456789") != 0xCBF43926:
        raise AssertionError("CRC-32 check value")
