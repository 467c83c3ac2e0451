"""Streams of the inflate-lane tests, from the stream sets of dv/tests/cases/gen_inf_cases.py
(small ones: the top-level tests run the full sets)."""

import gen_inf_cases as g
from inf_job import InfJob


def covering_streams() -> list:
    """Python's zlib at levels 1, 6 and 9 in every strategy and format; the bit writer's
    valid dynamic shapes; every dynamic-header error class (raw, and after a fixed block in
    gzip, for every other class); every third dynamic fixture; a dynamic stream cut short by
    its capacity. The top-level tests run the full sets."""
    items = []
    fmts = list(g.FORMATS)
    for k, strategy in enumerate(g.STRATEGIES):
        for j, level in enumerate((1, 6, 9)):
            fmt = fmts[(k + j) % 3]
            data = g.matrix_input(level, strategy, fmt, 600)
            items.append(g.entry(f"zlib_{strategy}_l{level}_{fmt}", fmt,
                                 g.zlib_stream(data, level, strategy, fmt), data))
    items += [i for i in g.dynamic_valid_set() if not i["name"].startswith(
        ("dyn_15bit_codes_zlib", "dyn_blocks_mixed_zlib"))]
    errors = g.dynamic_error_set()
    items += [i for i in errors if i["name"].endswith("_raw") or "truncated" in i["name"]]
    items += [i for i in errors if i["name"].endswith("_gzip_after_block")][::2]
    items += g.split(g.fixtures_set(), True)[::3]
    text = g.case("text100000.txt")
    stream = g.zlib_stream(text[500:2500], 6, "default", "zlib")
    for cap in (0, 700, 1999):
        items.append(g.entry(f"dyn_cap{cap}", "zlib", stream, None, dst_cap=cap))
    return [InfJob(i) for i in items]


def many_block_streams() -> list:
    """Streams of many dynamic blocks (zlib ends a block after 2 ** (mem_level + 6) symbols):
    the text-and-binary mix and text at level 6, literal-heavy data, and level 9 on 16 KiB of
    the mix in blocks of full size."""
    text = g.case("text100000.txt")
    mix = g.text_binary_mix(16384, 300000)
    lit = g.literal_heavy(8192, 77)
    big = g.text_binary_mix(16384, 100000)
    items = [g.entry("mix16k_l6_mem1", "raw", g.zlib_stream(mix, 6, "default", "raw", 1), mix),
             g.entry("text16k_l6_mem2", "zlib", g.zlib_stream(text[:16384], 6, "default",
                                                              "zlib", 2), text[:16384]),
             g.entry("literal8k_l6_mem2", "gzip", g.zlib_stream(lit, 6, "default", "gzip", 2),
                     lit),
             g.entry("mix16k_l9", "raw", g.zlib_stream(big, 9, "default", "raw"), big)]
    return [InfJob(i) for i in items]
