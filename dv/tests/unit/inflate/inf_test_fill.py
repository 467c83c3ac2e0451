"""Inflate-lane test: each dynamic block's header and table fill against the page's cycle bounds,
on headers with many zero literal/length code lengths."""

import json
import random
from pathlib import Path

import pyuvm

import gen_inf_cases as g
from inf_fill_bound import WORST, header_bound
from inf_job import InfJob
from inf_test_base import InfBaseTest

BTYPE_DYNAMIC = 2


def small_alphabet(size: int, alphabet: bytes, seed: int) -> bytes:
    """Random words over ``alphabet``: few literal codes, so most litlen lengths are zero."""
    rng = random.Random(seed)
    out = bytearray()
    while len(out) < size:
        out += bytes(rng.choice(alphabet) for _ in range(rng.randrange(1, 9))) + b" "
    return bytes(out[:size])


def fill_streams() -> list:
    """Dynamic blocks whose litlen lengths are mostly zero (text, digits, a four-letter
    alphabet, in blocks of zlib's memory level 1 and 2), and blocks with almost none zero
    (literal-heavy data and the mix) for the worst case."""
    text = g.case("text100000.txt")[20000:26000]
    digits = small_alphabet(4000, b"0123456789,.", 3)
    dna = small_alphabet(4000, b"ACGT", 4)
    lit = g.literal_heavy(3000, 78)
    mix = g.text_binary_mix(4000, 200000)
    items = [g.entry("text6k_l6_mem1", "raw", g.zlib_stream(text, 6, "default", "raw", 1),
                     text),
             g.entry("digits4k_l6_mem2", "zlib", g.zlib_stream(digits, 6, "default", "zlib",
                                                               2), digits),
             g.entry("dna4k_l9_mem1", "raw", g.zlib_stream(dna, 9, "default", "raw", 1), dna),
             g.entry("literal3k_l6_mem2", "gzip", g.zlib_stream(lit, 6, "default", "gzip", 2),
                     lit),
             g.entry("mix4k_l6_mem1", "raw", g.zlib_stream(mix, 6, "default", "raw", 1), mix)]
    return [InfJob(i) for i in items]


@pyuvm.test()
class InfFillTest(InfBaseTest):
    """Streams of fill_streams(), checked as in every lane test. For each dynamic block the
    measured cycles from the header's first bit to the decode start (InfBaseTest's
    header_cycles) must be at most the page's bound for that header without the zero-length
    skip (inf_fill_bound: the header parse, the longer fill at one symbol a cycle, plus one),
    which holds with or without the skip, and at most the worst case WORST. The bound with
    the skip is written beside each measurement to the file ``fill_rows.json`` of the build
    folder, for the pytest side to judge. At least a quarter of the blocks timed must have
    more than half of their litlen lengths zero, so that the skip is exercised. Figures
    inf_fill_zero_lengths_cycles_worst_<configuration> and _mean_."""

    def jobs(self):
        return fill_streams()

    def final_checks(self):
        problems = []
        rows = []
        for job in self.done_jobs:
            starts = dict(enumerate(job.blocks))
            for k, measured in job.header_cycles:
                btype, start = starts[k]
                if btype != BTYPE_DYNAMIC:
                    problems.append(f"{job.name} block {k}: timed but not dynamic")
                    continue
                b = header_bound(job.stream, start)
                full = header_bound(job.stream, start, skip_zeros=False)
                rows.append((job.name, k, measured, b))
                self.logger.info(f"{job.name} block {k}: {measured} cycles, bound "
                                 f"{b['bound']} with the skip, {full['bound']} without (parse "
                                 f"{b['parse']}, litlen {b['litlen']}, distance {b['dist']}; "
                                 f"{b['litlen_zeros']} of {b['litlen_symbols']} litlen "
                                 f"lengths zero)")
                if measured > full["bound"]:
                    problems.append(f"{job.name} block {k}: {measured} cycles from the header "
                                    f"to the decode start, above the page's bound "
                                    f"{full['bound']} for this header at one symbol a cycle "
                                    f"({full})")
                if measured > WORST:
                    problems.append(f"{job.name} block {k}: {measured} cycles, above the "
                                    f"page's worst case {WORST}")
        if self.unsupported:
            return problems
        want = sum(1 for job in self.done_jobs for t, _ in job.blocks if t == BTYPE_DYNAMIC)
        if len(rows) != want or not rows:
            problems.append(f"{len(rows)} dynamic blocks timed, {want} in the streams")
            return problems
        out = Path(self.params.build) / "unit" / f"inflate_cfg{self.params.config}"
        out.mkdir(parents=True, exist_ok=True)
        (out / "fill_rows.json").write_text(json.dumps(
            [{"job": r[0], "block": r[1], "measured": r[2], **r[3]} for r in rows]))
        sparse = [r for r in rows if 2 * r[3]["litlen_zeros"] > r[3]["litlen_symbols"]]
        if 4 * len(sparse) < len(rows):
            problems.append(f"only {len(sparse)} of {len(rows)} headers have mostly zero "
                            f"litlen lengths: the streams do not exercise the skip")
        cycles = [r[2] for r in sparse]
        if cycles:
            name = self.cfg.name
            note = (f"inflate-lane unit test, {len(cycles)} dynamic headers with more than "
                    f"half of the litlen lengths zero, header's first bit to decode start "
                    f"(make test, test_inflate_fill)")
            self.figures.write(f"inf_fill_zero_lengths_cycles_worst_{name}", max(cycles),
                               "cycles", note=note)
            self.figures.write(f"inf_fill_zero_lengths_cycles_mean_{name}",
                               round(sum(cycles) / len(cycles), 1), "cycles", note=note)
        return problems
