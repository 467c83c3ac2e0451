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


# Combining the checksums of two byte strings A and B into that of A followed by B, from the
# definitions above (no zlib call), as the segment scheduler does for the segments of a job.

def _crc_mul(a: int, b: int) -> int:
    """Product of two polynomials modulo the CRC-32 generator, both in the reflected form of
    the register (bit 31 is the coefficient of x**0, bit 0 that of x**31)."""
    prod = 0
    for bit in range(32):
        if a & (0x80000000 >> bit):
            prod ^= b
        # b times x: one right shift in the reflected form, reduced by the generator.
        b = (b >> 1) ^ CRC32_POLY_REFLECTED if b & 1 else b >> 1
    return prod


def crc32_xpow8n(n_bytes: int) -> int:
    """``x**(8 * n_bytes)`` modulo the generator (reflected form), by square and multiply over
    the bits of ``n_bytes``."""
    result = 0x80000000  # x**0
    power = _crc_mul(0x40000000, 0x40000000)  # x**2
    power = _crc_mul(power, power)  # x**4
    power = _crc_mul(power, power)  # x**8: one byte
    while n_bytes:
        if n_bytes & 1:
            result = _crc_mul(result, power)
        power = _crc_mul(power, power)
        n_bytes >>= 1
    return result


def crc32_combine(crc_a: int, crc_b: int, len_b: int) -> int:
    """CRC-32 of A followed by B from CRC-32(A), CRC-32(B) and the length of B.

    The register update is linear: running B through the register from state ``s`` gives
    ``Z(s) ^ R0(B)``, with ``Z`` the effect of ``len_b`` zero bytes (a product by
    ``x**(8 * len_b)``). The initial value and final XOR of 0xFFFFFFFF cancel, so
    ``crc(A B) = Z(crc(A)) ^ crc(B)``."""
    return _crc_mul(crc_a & 0xFFFFFFFF, crc32_xpow8n(len_b)) ^ (crc_b & 0xFFFFFFFF)


def adler32_combine(adler_a: int, adler_b: int, len_b: int) -> int:
    """Adler-32 of A followed by B. With ``s1``, ``s2`` of each part (``s1`` starts at 1):
    ``s1 = s1a + s1b - 1`` and ``s2 = s2a + s2b + len_b * (s1a - 1)``, modulo 65521, because
    every byte of B adds ``s1a - 1`` more to each of its ``len_b`` running sums."""
    s1a = adler_a & 0xFFFF
    s2a = adler_a >> 16
    s1b = adler_b & 0xFFFF
    s2b = adler_b >> 16
    s1 = (s1a + s1b + ADLER_BASE - 1) % ADLER_BASE
    s2 = (s2a + s2b + (len_b % ADLER_BASE) * ((s1a + ADLER_BASE - 1) % ADLER_BASE)) % ADLER_BASE
    return (s2 << 16) | s1


def combine_for_format(fmt: int, value_a: int, value_b: int, len_b: int) -> int:
    """The completion record's checksum of two consecutive parts (see checksum_for_format)."""
    if fmt == 1:
        return adler32_combine(value_a, value_b, len_b)
    return crc32_combine(value_a, value_b, len_b)
