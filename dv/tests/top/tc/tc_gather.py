"""Compress and decompress jobs whose source is a gather list (doc/descriptors.rst)."""

import random

import pyuvm

import cmp_inputs
import gen_inf_cases
import gen_zstd_cases
from ampmodel.gather import gather_desc_fields, gather_source, pack_gather_list
from ampmodel.records import FLAG_IRQ, ErrCode
from ampmodel.segment import segment_count
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob
from amp_mem_error import RESP_SLVERR

ENTRY_BYTES = 16


def piece_lengths(total: int, spec, rng) -> list:
    """Element lengths that sum to ``total``: ``spec`` is a list of lengths (the last element
    takes what is left, so it may be given as -1), or ``{"count": k, "zeros": [i, ...]}`` for
    ``k`` elements cut at random bytes with zero-length elements inserted at indices
    ``zeros``."""
    if isinstance(spec, list):
        fixed = [n for n in spec[:-1]]
        rest = total - sum(fixed)
        if rest < 0:
            raise AssertionError(f"element lengths {spec} exceed the source's {total} bytes")
        return fixed + [rest]
    count = int(spec["count"])
    cuts = sorted(rng.sample(range(1, total), count - 1)) if count > 1 else []
    bounds = [0] + cuts + [total]
    lengths = [b - a for a, b in zip(bounds, bounds[1:])]
    for index in sorted(spec.get("zeros", [])):
        lengths.insert(min(index, len(lengths)), 0)
    return lengths


@pyuvm.test()
class TcGather(AmpBaseTest):
    """Posts the jobs of parameter ``jobs`` with gathered sources, one at a time on one queue;
    the scoreboards check each record against the model, the output byte for byte against
    the model and a compress output through Python's zlib back to its source.

    A job is a dict: ``op`` (compress or decompress), ``input`` (a cmp_inputs spec: the source
    of a compress job, the original of a decompress job, which is compressed by Python's zlib
    at ``zlevel`` in ``fmt``, or by the zstandard package for ``fmt`` zstd), ``fmt``,
    ``huff``, ``level``, ``lanes``, ``prime``, ``pieces`` (see piece_lengths). Each element
    lies at its own address, 0 to 63 bytes past a 64-byte boundary, with gaps between the
    elements; the list lies at any byte offset
    (doc/descriptors.rst: the list may have any byte alignment). ``tail`` entries more
    follow the last byte used, the first of them with address bits 63..48 set: entries past
    the last byte used are ignored. ``fault`` makes the job fail on purpose (the expected
    code is the page's, from the model where the model decides it):

    * ``list_slverr``: the list's bytes answer SLVERR: RD_SLVERR;
    * ``data_slverr``: the longest element answers SLVERR: RD_SLVERR;
    * ``short``: the list misses the source's last ``extra`` bytes (default 100) while
      src_len counts them: GATHER_LIST;
    * ``high_addr``: the entry of the source's middle byte has address bit 48 set:
      GATHER_LIST;
    * ``count0``: gather_count 0: BAD_LENGTH (a descriptor check).

    A failing job is checked on its status fields only (its counts depend on timing); the
    same job with a good list follows on the queue and must complete normally."""

    max_cycles = 3_000_000

    def layout(self, name: str, src: bytes, spec, fault=None):
        """Write ``src`` as elements and their list into host memory; returns the descriptor
        fields of the gather source and the model's answer for that list."""
        used = src[:-int(spec.get("extra", 100))] if fault == "short" else src
        lengths = piece_lengths(len(used), spec["pieces"], self.rng)
        host = self.env.host
        entries = []
        pos = 0
        for length in lengths:
            addr = self.env.alloc.alloc("src", length, 64, self.rng.randrange(64))
            host.write(addr, used[pos:pos + length])
            entries.append((addr, length))
            pos += length
        if fault == "high_addr":
            k = next(i for i, (_, n) in enumerate(entries)
                     if sum(m for _, m in entries[:i + 1]) > len(src) // 2)
            entries[k] = (entries[k][0] | 1 << 48, entries[k][1])
        tail = int(spec.get("tail", 0))
        for k in range(tail):
            addr = self.env.alloc.alloc("src", 64, 64, self.rng.randrange(64))
            entries.append((addr | (1 << 48 if k == 0 else 0), 64))
        list_addr = self.env.alloc.alloc("src", ENTRY_BYTES * max(1, len(entries)), 64,
                                         self.rng.randrange(64))
        host.write(list_addr, pack_gather_list(entries))
        count = 0 if fault == "count0" else len(entries)
        fields = gather_desc_fields(list_addr, entries, FLAG_IRQ, len(src))
        fields["gather_count"] = count
        got, err = gather_source(host.read, list_addr, count, len(src))
        if not err and got != src:
            raise AssertionError(f"{name}: the model does not gather the list back to the "
                                 f"source")
        self.logger.info(f"{name}: {len(entries)} elements {lengths[:12]}"
                         f"{' ...' if len(lengths) > 12 else ''}, list at 0x{list_addr:x}, "
                         f"model {err.name}")
        return fields, entries, err

    def make_job(self, index: int, spec: dict, fault=None):
        cfg = self.env.cfg
        data = cmp_inputs.make_input(spec["input"], cfg)
        fmt = spec.get("fmt", "raw")
        name = f"g{index}_{spec['op']}_{spec['input']}{'_' + fault if fault else ''}"
        if spec["op"] == "compress":
            src = data
            kwargs = {"huff": spec.get("huff", "fixed"), "level": spec.get("level", "fast"),
                      "lanes": spec.get("lanes", 1), "prime": spec.get("prime", 0)}
        elif fmt == "zstd":
            src = gen_zstd_cases.package_frame(data, int(spec.get("zlevel", 3)))
            kwargs = {}
        else:
            src = gen_inf_cases.zlib_stream(data, int(spec.get("zlevel", 6)),
                                            spec.get("strategy", "default"), fmt)
            kwargs = {}
        fields, entries, model_err = self.layout(name, src, spec, fault)
        if spec["op"] == "decompress":
            kwargs["dst_cap"] = len(data) + 256
        job = AmpJob(name, op=spec["op"], queue=0, src=src, fmt=fmt,
                     dst_offset=self.rng.randrange(64), **kwargs, **fields)
        if spec["op"] == "decompress":
            job.original = data
        want = {None: ErrCode.NONE, "list_slverr": ErrCode.RD_SLVERR,
                "data_slverr": ErrCode.RD_SLVERR, "short": ErrCode.GATHER_LIST,
                "high_addr": ErrCode.GATHER_LIST, "count0": ErrCode.BAD_LENGTH}[fault]
        if fault in ("short", "high_addr", "count0", None) and model_err != want:
            raise AssertionError(f"{name}: the model answers {model_err.name} for the list, "
                                 f"the page {want.name}")
        if fault == "list_slverr":
            lo = fields["src_addr"]
            self.env.host.add_error(lo, lo + ENTRY_BYTES * len(entries), RESP_SLVERR)
        elif fault == "data_slverr":
            addr, length = max(entries, key=lambda e: e[1])
            self.env.host.add_error(addr, addr + length, RESP_SLVERR)
        if fault:
            job.expect_err = want
            # Counts and checksum under the model's rules (AmpPartial); a descriptor check
            # (count0) has no counts to check.
            job.check = "partial"
        return job

    def segmented(self, job) -> bool:
        desc = job.desc
        return desc["opcode"] == 1 and segment_count(len(job.src), desc.get("lanes", 1),
                                                     self.env.cfg) > 1

    async def body(self):
        self.rng = random.Random(self.params.seed)
        await self.setup([0], ring_log2=4)
        self.env.predictor.build_limits = False
        guard = AmpDstGuard(self.env.host)
        specs = self.params.get("jobs", [])
        if not specs:
            raise AssertionError("TcGather: no jobs in the parameters")
        done = []
        for index, spec in enumerate(specs):
            jobs = []
            if spec.get("fault"):
                jobs.append(self.make_job(index, spec, spec["fault"]))
            jobs.append(self.make_job(index, spec))
            # A multi-segment job stages segments in its destination past the bytes it
            # finally produces (doc/units/segment_scheduler.rst): no bound inside the buffer.
            guard.watch([j for j in jobs if not self.segmented(j)])
            for job in jobs:
                await self.post([job])
                await self.env.wait_jobs([job], self.max_cycles)
                self.env.host.clear_errors()
            done += jobs
        for job in done:
            exp = job.expect
            rec = exp.observed
            if job.expect_err is None and getattr(job, "original", None) is not None \
                    and exp.output != job.original:
                raise AssertionError(f"{job.get_name()}: the model does not inflate the "
                                     f"stream to its original")
            problems = [] if self.segmented(job) else guard.check(job)
            if problems:
                raise AssertionError(f"{job.get_name()}: {problems}")
            self.logger.info(f"{job.get_name()}: {len(job.src)} B -> {rec['produced']} B, "
                             f"err 0x{rec['err_code']:02x}, {exp.latency} cycles")
