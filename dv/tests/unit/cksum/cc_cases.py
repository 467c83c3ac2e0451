"""Requests of the checksum-combine bench, with expected values from Python's zlib over
concatenated bytes or, for lengths too long to hash, from the reference model's combine
(written from the checksum definitions of the zlib and gzip specifications)."""

import zlib

from ampmodel.checksum import ADLER_BASE, adler32_combine, crc32_combine
from cc_item import CcItem

# Lengths of B hashed by zlib: around the Adler-32 modulus and its powers of two.
ZLIB_LENGTHS = (0, 1, 2, 31, 32, 33, 65520, 65521, 65522, 2 ** 16, 2 ** 16 + 1, 2 ** 20)
# Lengths of B whose expected values come from the model: up to the 32-bit length port.
MODEL_LENGTHS = (2 ** 29, 2 ** 29 + 65521, 65521 * 65521, 2 ** 31, 2 ** 32 - 1)


def _bytes(rng, n: int) -> bytes:
    return rng.randbytes(n)


def from_data(name: str, a: bytes, b: bytes, gap: int = 0) -> CcItem:
    return CcItem(name, zlib.crc32(a), zlib.adler32(a), zlib.crc32(b), zlib.adler32(b),
                  len(b), zlib.crc32(a + b), zlib.adler32(a + b), "zlib", gap)


def from_model(name: str, crc_a, adler_a, crc_b, adler_b, len_b, gap: int = 0) -> CcItem:
    return CcItem(name, crc_a, adler_a, crc_b, adler_b, len_b,
                  crc32_combine(crc_a, crc_b, len_b), adler32_combine(adler_a, adler_b, len_b),
                  "model", gap)


def _adler(rng, s1=None, s2=None) -> int:
    s1 = rng.randrange(ADLER_BASE) if s1 is None else s1
    s2 = rng.randrange(ADLER_BASE) if s2 is None else s2
    return (s2 << 16) | s1


def value_cases(rng) -> list:
    """Directed requests: every length above, empty parts on either side, and sums that wrap
    the modulus."""
    items = []
    for n in ZLIB_LENGTHS:
        a = _bytes(rng, rng.randint(1, 300))
        items.append(from_data(f"len{n}", a, _bytes(rng, n)))
    items.append(from_data("empty_a", b"", _bytes(rng, 1000)))
    items.append(from_data("empty_both", b"", b""))
    # All 0xFF bytes drive s1 and s2 over the modulus many times; B of 65521 zero bytes
    # leaves s1 of B at 1 but multiplies s1a - 1 by 65521 = 0 modulo the base.
    items.append(from_data("ff_ff", b"\xff" * 5803, b"\xff" * 65522))
    items.append(from_data("ff_zero", b"\xff" * 5803, bytes(65521)))
    items.append(from_data("zero_ff", bytes(3), b"\xff" * 257))
    for n in MODEL_LENGTHS:
        items.append(from_model(f"model_len{n}", rng.getrandbits(32), _adler(rng),
                                rng.getrandbits(32), _adler(rng), n))
    top = ADLER_BASE - 1
    items.append(from_model("wrap_max", 0xFFFFFFFF, _adler(rng, top, top), 0xFFFFFFFF,
                            _adler(rng, top, top), 2 ** 32 - 1))
    items.append(from_model("s1a_zero", 0, _adler(rng, 0, top), 0, _adler(rng, top, 0),
                            ADLER_BASE - 1))
    items.append(from_model("s1_sum_wrap", 0x12345678, _adler(rng, top, 5), 0x9ABCDEF0,
                            _adler(rng, top, top), 2 ** 20 + 3))
    return items


def random_cases(rng, count: int, gap_max: int = 0) -> list:
    """Random requests: half from short random data (zlib), half random values and lengths
    (model); ``gap_max`` idle cycles at most before each."""
    items = []
    for k in range(count):
        gap = rng.randint(0, gap_max) if gap_max else 0
        if k % 2:
            a = _bytes(rng, rng.randint(0, 200))
            items.append(from_data(f"rnd{k}", a, _bytes(rng, rng.randint(0, 3000)), gap))
        else:
            items.append(from_model(f"rnd{k}", rng.getrandbits(32), _adler(rng),
                                    rng.getrandbits(32), _adler(rng), rng.getrandbits(32), gap))
    return items
