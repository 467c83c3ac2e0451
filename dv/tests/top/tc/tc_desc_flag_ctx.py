"""Descriptor checks: the middle bit with first or last, with a ctx_addr that the ctx_addr
check would refuse, is BAD_FLAGS."""

import pyuvm

from ampmodel.records import FLAG_FIRST, FLAG_LAST, FLAG_MIDDLE, ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

FLAG_SETS = {"middle_first": FLAG_MIDDLE | FLAG_FIRST, "middle_last": FLAG_MIDDLE | FLAG_LAST,
             "all_three": FLAG_MIDDLE | FLAG_FIRST | FLAG_LAST}
# ctx_addr with bit 63 set (otherwise 64-byte aligned), and one not 64-byte aligned.
BAD_CTX = {"ctx_bit63": (1 << 63) | 0x45_0000_0000, "ctx_unaligned": 0x45_0000_0020}


@pyuvm.test()
class TcDescFlagCtx(AmpBaseTest):
    """doc/descriptors.rst (*Descriptor checks*, first matching code): ``0x08 BAD_ADDR`` takes
    ctx_addr only "for a job with exactly one of first, last and middle"; ``0x09 BAD_FLAGS``
    takes "the middle bit with first or last". A compress and a decompress descriptor,
    otherwise valid, with each of middle + first, middle + last and all three, each with
    ctx_addr bit 63 set and with ctx_addr not 64-byte aligned: twelve descriptors, each
    followed on its queue by a good job. The expected code is the model's (validate_desc),
    which must be BAD_FLAGS; the scoreboards compare every record field and the good jobs'
    output with the model."""

    def cases(self):
        small = b"flags and context address " * 6
        for op in ("compress", "decompress"):
            for fname, flags in FLAG_SETS.items():
                for cname, ctx in BAD_CTX.items():
                    if op == "compress":
                        kw = dict(op="compress", src=small, huff="fixed")
                    else:
                        kw = dict(op="decompress", fmt="raw", src=b"\x03\x00")
                    yield AmpJob(f"{op}_{fname}_{cname}", flags=flags, ctx_addr=ctx, **kw)

    async def body(self):
        queues = self.queues(2)
        await self.setup(queues, ring_log2=4)
        jobs = []
        for i, job in enumerate(self.cases()):
            job.queue = queues[i % len(queues)]
            good = AmpJob("good", op="compress", queue=job.queue, src=b"after the check " * 5)
            await self.post([job, good])
            want = job.expect.record["err_code"]
            if want != ErrCode.BAD_FLAGS:
                raise AssertionError(f"{job.get_name()}: the model gives {ErrCode(want).name}, "
                                     f"doc/descriptors.rst BAD_FLAGS")
            jobs += [job, good]
            await self.env.wait_jobs([job, good])
        got = {j.get_name(): j.expect.observed["err_code"] for j in jobs[::2]}
        self.logger.info(f"codes: {got}")
