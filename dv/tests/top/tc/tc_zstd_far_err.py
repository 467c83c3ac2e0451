"""Zstandard far read-back answered SLVERR while later far reads wait: the job ends with
RD_SLVERR and the queue and lanes go on."""

import json
from pathlib import Path

import pyuvm
import xxhash

import gen_zstd_cases as cases
from ampmodel.records import ErrCode
from ampmodel.zstd import zstd_decompress
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_dst_guard import AmpDstGuard
from amp_mem_error import RESP_SLVERR

# The record's checksum when no frame's content was complete (doc/descriptors.rst,
# "Zstandard frames"): the low 32 bits of XXH64 of no bytes.
NO_FRAME_CHECKSUM = xxhash.xxh64_intdigest(b"") & 0xFFFFFFFF


@pyuvm.test()
class TcZstdFarErr(AmpBaseTest):
    """doc/units/zstd_decoder.rst (*History past 32 KiB*): a match more than 32 KiB back is read
    back from the job's own destination; "a far read's SLVERR ... ends the job with RD_SLVERR
    at the block header's offset". doc/integration.rst and the specification: an error
    response ends the affected job with a status and the queue continues.

    The frame (cases.far_two_match_frame, window 128 KiB, not a gather job): one compressed
    block of 33,000 random bytes as raw literals, a match of 2,500 bytes 33,000 back (ten
    pieces of at most 256 bytes, more than the lane's far reads in flight) and a second far
    match. The first read burst of the job's destination answers SLVERR on every beat; reads
    take 10 cycles and write responses 45 (test parameters). Checks of the failed job: a read
    of the destination took the error (so the job did read its destination back); its record is
    RD_SLVERR at the block header (err_bit_offset 8 * its byte offset, consumed that byte
    offset); ``produced`` is at least the block's 33,000 literal bytes (the first sequence's
    literals come before its match) and at most the model's output, and those bytes in memory
    are the model's; nothing is written past them; the checksum is that of no complete
    frame. Then one valid job of the same frame per inflate lane, posted together on the same
    queue, must complete with the model's record and output (the model's content is checked
    against the zstandard package's). The checkers bound in the build must hold (a failing
    assertion stops the simulation). ``result_file`` (JSON) records that the failed job's
    checks passed, for the pytest side."""

    max_cycles = 1_000_000

    async def body(self):
        env = self.env
        host = env.host
        frame, content, block_at = cases.far_two_match_frame()
        model = zstd_decompress(frame)
        if model["err_code"] or model["output"] != content:
            raise AssertionError("the model's content of the frame is not the package's")
        q = self.queues(1)[0]
        await self.setup([q], ring_log2=4)
        cap = len(content) + 256
        dst = env.alloc.alloc("dst", cap, 64, 0)
        err = host.add_error(dst, dst + cap, RESP_SLVERR, "read", count=1)
        bad = AmpJob("far_slverr", op="decompress", queue=q, fmt="zstd", src=frame,
                     dst_addr=dst, dst_cap=cap, check="status", expect_err=ErrCode.RD_SLVERR,
                     expect_offset=8 * block_at)
        guard = AmpDstGuard(host)
        guard.watch([bad])
        await self.post([bad])
        await env.wait_jobs([bad], max_cycles=300000)
        self.check_failed(bad, err, content, block_at, dst, guard)
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps({"failed_job": "ok"}))
        after = [AmpJob(f"after_{i}", op="decompress", queue=q, fmt="zstd", src=frame)
                 for i in range(env.cfg.num_inf_lanes)]
        await self.post(after, together=True)
        for job in after:
            if job.expect.output != content or job.expect.record["err_code"]:
                raise AssertionError(f"{job.get_name()}: the model's answer is not the "
                                     f"package's content")
        await env.wait_jobs(after, max_cycles=300000)

    def check_failed(self, job, err, content, block_at, dst, guard):
        rec = job.expect.observed
        problems = []
        if err.hits != 1:
            problems.append("no read of the destination took the SLVERR (no far read-back)")
        if rec["consumed"] != block_at:
            problems.append(f"consumed {rec['consumed']}, want {block_at} (err_bit_offset / 8)")
        produced = rec["produced"]
        if not cases.FAR_LITERALS <= produced <= len(content):
            problems.append(f"produced {produced}, want {cases.FAR_LITERALS} to "
                            f"{len(content)}")
        else:
            got = bytes(self.env.host.read(dst, produced))
            if got != content[:produced]:
                first = next(i for i in range(produced) if got[i] != content[i])
                problems.append(f"the {produced} bytes produced differ from the model's "
                                f"output from byte {first}")
        if rec["checksum"] != NO_FRAME_CHECKSUM:
            problems.append(f"checksum {rec['checksum']:#x}, want {NO_FRAME_CHECKSUM:#x} (no "
                            f"frame complete)")
        problems += guard.check(job, produced)
        self.logger.info(f"failed job: {rec}; error burst at cycle {err.cycles}, other reads "
                         f"in flight {err.in_flight}")
        if problems:
            raise AssertionError("far read-back answered SLVERR: " + "; ".join(problems))
