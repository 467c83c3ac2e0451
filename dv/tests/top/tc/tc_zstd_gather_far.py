"""A Zstandard gather job whose match reaches back past the lane's 32 KiB of history."""

import random

import pyuvm
import xxhash

import gen_zstd_cases
import gen_zstd_far
from ampmodel.gather import gather_desc_fields, pack_gather_list
from ampmodel.records import FLAG_IRQ, ErrCode
from amp_base_test import AmpBaseTest
from amp_expect import STATUS_FIELDS
from amp_job import AmpJob
from amp_mem_error import RESP_OKAY

DST_CAP = 47000
# The list lies this many bytes below dst_addr ("below") or past dst_addr + dst_cap ("above").
LIST_GAP = (100, 300)
FRAME_KINDS = ("literals", "earlier")


@pyuvm.test()
class TcZstdGatherFar(AmpBaseTest):
    """Decompress jobs of format 3 with flags.gather, a list of two entries that together hold
    the source, one at a time on one queue, under the memory latency of the parameters
    (``latency``). The source is one frame of gen_zstd_far (window 128 KiB, no content size or
    checksum): kind "literals", a compressed block of 33,000 raw literals and one sequence of
    them and a 2,000-byte match at offset 33,000, then a raw block of 12,000 bytes; kind
    "earlier", the same bytes with the 33,000 in a raw block before a compressed block whose one
    sequence is that match. ``place``: the list lies 100 to 300 bytes below dst_addr ("below")
    or that far past the destination's end ("above"); the elements lie in the source region.
    dst_cap 47,000.

    Expected (doc/descriptors.rst, "Zstandard frames"): the match is past the lane's 32 KiB
    history in a gather job, so the job ends ``ZSTD_HISTORY`` at the first byte of that
    block's sequence bitstream (err_bit_offset eight times its byte offset, ``consumed`` that
    byte offset), "before any byte of that sequence is written": ``produced`` is the frame's
    bytes before the sequence (0 for "literals", whose sequence holds the block's literals;
    33,000 for "earlier"), those bytes are the frame's content, no write reaches the
    destination past them, and ``checksum`` is ``0x51D8E999`` (XXH64 of no bytes, low 32
    bits: no frame's content was complete), computed here with xxhash. A valid Zstandard job
    follows on the queue and must complete normally."""

    max_cycles = 600_000

    async def body(self):
        self.rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        place = self.params.get("place", "below")
        queue = self.queues(1)[0]
        await self.setup([queue], ring_log2=4)
        self.writes = []
        host.write_listeners.append(self.writes.append)
        problems = []
        for kind in FRAME_KINDS:
            case = gen_zstd_far.far_frame(kind, seed=self.params.seed)
            gen_zstd_far.check(case)
            job, list_addr = self.far_job(f"far_{kind}", queue, case, place)
            await self.post([job])
            # The reference model has no gather history limit: the record is checked here
            # on its counts, the scoreboard checks the status fields.
            job.expect.fields = STATUS_FIELDS
            await env.wait_jobs([job], max_cycles=300_000)
            problems += self.check_far(job, case, list_addr)
        data = gen_zstd_cases.text(3000)
        follow = AmpJob("follow", op="decompress", queue=queue, fmt="zstd",
                        src=gen_zstd_cases.package_frame(data, 3),
                        dst_offset=self.rng.randrange(64))
        await self.post([follow])
        await env.wait_jobs([follow], max_cycles=100_000)
        if problems:
            raise AssertionError("\n".join(problems))

    def far_job(self, name: str, queue: int, case: dict, place: str):
        """The gather job of ``case``: two elements cut at a random byte, the list placed by
        ``place`` relative to the destination."""
        env = self.env
        host = env.host
        frame = case["frame"]
        cut = self.rng.randrange(1000, len(frame) - 1000)
        entries = []
        for lo, hi in ((0, cut), (cut, len(frame))):
            addr = env.alloc.alloc("src", hi - lo, 64, self.rng.randrange(64))
            host.write(addr, frame[lo:hi])
            entries.append((addr, hi - lo))
        raw_list = pack_gather_list(entries)
        gap = self.rng.randrange(LIST_GAP[0], LIST_GAP[1] + 1)
        base = env.alloc.alloc("dst", DST_CAP + 2 * 512, 64)
        if place == "below":
            dst = base + 512
            list_addr = dst - gap
        elif place == "above":
            dst = base + self.rng.randrange(64)
            list_addr = dst + DST_CAP + gap
        else:
            raise ValueError(f"place = {place}")
        host.write(list_addr, raw_list)
        fields = gather_desc_fields(list_addr, entries, FLAG_IRQ, len(frame))
        job = AmpJob(name, op="decompress", queue=queue, fmt="zstd", src=frame,
                     dst_cap=DST_CAP, dst_addr=dst, check="status",
                     expect_err=ErrCode.ZSTD_HISTORY, **fields)
        self.logger.info(f"{name}: {len(frame)}-byte frame in elements {entries}, list at "
                         f"0x{list_addr:x} ({place}, {gap} bytes), dst 0x{dst:x}")
        return job, list_addr

    def check_far(self, job, case: dict, list_addr: int) -> list:
        """The record's counts and the destination's writes against the specification."""
        rec = job.expect.observed
        dst = job.final_desc["dst_addr"]
        at = case["bitstream_at"]
        want = {"err_code": int(ErrCode.ZSTD_HISTORY), "err_bit_offset": 8 * at,
                "consumed": at, "produced": case["before"],
                "checksum": xxhash.xxh64_intdigest(b"") & 0xFFFFFFFF}
        bad = [f"{k} {rec[k]:#x}, want {v:#x}" for k, v in want.items() if rec[k] != v]
        produced = rec["produced"]
        got = bytes(self.env.host.read(dst, min(produced, DST_CAP)))
        content = case["content"]
        if got != content[:len(got)]:
            first = next(i for i in range(len(got)) if got[i] != content[i])
            bad.append(f"destination byte {first} of the {produced} produced is not the "
                       f"frame's content")
        late = [t for t in self.writes if t.bresp == RESP_OKAY and t.byte_span()
                and t.byte_span()[1] > dst + case["before"] and t.byte_span()[0] < dst + DST_CAP]
        if late:
            bad.append(f"{len(late)} destination writes past the {case['before']} bytes before "
                       f"the failing sequence, the first {late[0]}")
        if bad:
            return [f"{job.get_name()} (list 0x{list_addr:x}, bitstream at byte {at}): "
                    + "; ".join(bad)]
        self.logger.info(f"{job.get_name()}: ZSTD_HISTORY at bit {8 * at}, produced "
                         f"{produced}, as the specification gives")
        return []
