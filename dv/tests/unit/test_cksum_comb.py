"""Unit tests of the CRC-32 and Adler-32 combine (amp_cksum_comb, doc/units/checksum.rst,
"Checksum combine"), and of the reference model's combine functions that give the expected
values for lengths too long to hash."""

import random
import sys
import zlib
from pathlib import Path

import pytest

import unit_sim

BENCH = "cksum"
TOP = "tb_cksum_comb"
BENCH_DIR = Path(__file__).resolve().parent / BENCH
RTL = unit_sim.REPO / "rtl" / "feed" / "amp_cksum_comb.sv"
MODULES = ("cc_test_values", "cc_test_b2b", "cc_test_clear")
SEED = 47

sys.path.insert(0, str(unit_sim.REPO / "dv" / "model"))
from ampmodel.checksum import adler32_combine, crc32_combine  # noqa: E402

unbuilt = pytest.mark.xfail(not RTL.is_file(), strict=True,
                            reason="the checksum combine unit is not built in this release "
                                   "(doc/known_issues.rst)")


def sources():
    r = unit_sim.REPO
    return ([r / "rtl/pkg/amp_cfg_pkg.sv", r / "rtl/pkg/amp_pkg.sv"]
            + unit_sim.file_list("rtl/common/amp_common.f")
            + [RTL]
            + unit_sim.file_list("dv/assertions/amp_common_chk.f")
            + unit_sim.unit_checkers(("amp_cksum_comb",))
            + [BENCH_DIR / f"{TOP}.sv"])


@unbuilt
@pytest.mark.parametrize("module", MODULES)
def test_cksum_comb(module):
    unit_sim.build(BENCH, TOP, sources(), 0)
    unit_sim.run(BENCH, TOP, BENCH_DIR, 0, module, SEED)


@pytest.mark.parametrize("len_a,len_b", [(0, 0), (0, 5), (7, 0), (1, 65520), (3, 65521),
                                         (300, 65522), (11, 65536), (65521, 65521),
                                         (5, 1 << 20)])
def test_model_combine_zlib(len_a, len_b):
    """The model's combine against Python's zlib over the concatenated bytes."""
    rng = random.Random(len_a * 7919 + len_b)
    a = rng.randbytes(len_a)
    b = rng.randbytes(len_b)
    assert crc32_combine(zlib.crc32(a), zlib.crc32(b), len_b) == zlib.crc32(a + b)
    assert adler32_combine(zlib.adler32(a), zlib.adler32(b), len_b) == zlib.adler32(a + b)


def test_model_combine_long():
    """A chain of combines over 2**24 bytes in uneven parts equals zlib over all of them,
    and all-0xFF parts wrap both Adler-32 sums."""
    rng = random.Random(5)
    data = rng.randbytes(1 << 24)
    cuts = sorted(rng.sample(range(1, len(data)), 6))
    crc = 0
    adler = 1
    for lo, hi in zip([0] + cuts, cuts + [len(data)]):
        part = data[lo:hi]
        crc = crc32_combine(crc, zlib.crc32(part), len(part))
        adler = adler32_combine(adler, zlib.adler32(part), len(part))
    assert crc == zlib.crc32(data)
    assert adler == zlib.adler32(data)
    ff = b"\xff" * 70000
    assert adler32_combine(zlib.adler32(ff), zlib.adler32(ff), len(ff)) == zlib.adler32(ff + ff)
