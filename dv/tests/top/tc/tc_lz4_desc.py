"""Descriptor checks of format 4 (LZ4 blocks): the jobs that this build does not run, each
followed by a good job."""

import pyuvm

import gen_lz4_cases as cases
from ampmodel.records import FLAG_FIRST, FLAG_LAST, FLAG_MIDDLE, ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_predictor import built


@pyuvm.test()
class TcLz4Desc(AmpBaseTest):
    """doc/descriptors.rst, "Descriptor checks": format 4 on a compress job and format 4 with
    exactly one of first, last and middle (stateful LZ4) complete with UNSUPPORTED, the
    compress checks before it (BAD_LEVEL); the middle bit with last is BAD_FLAGS; a format
    above 4 is BAD_FORMAT; first and last together is a stateless job that decodes. Each
    descriptor is followed on its queue by a good LZ4 job. Codes and records come from the
    model's checks (``validate_desc``) and are compared with the test's table here, so that
    the table and the model cannot drift apart; while the build lacks LZ4 the predictor
    gives the build's BAD_FORMAT for every format-4 job instead, and the table is not
    compared."""

    max_cycles = 600_000

    def cases(self):
        text = cases.inputs("text", 3000, seed=71)
        block = cases.package_block(text)
        c = dict(op="compress", fmt="lz4", src=text[:500])
        d = dict(op="decompress", fmt="lz4", src=block)
        return [
            ("UNSUPPORTED", AmpJob("lz4_compress", **c)),
            ("UNSUPPORTED", AmpJob("lz4_compress_level1", level="default", huff="dynamic",
                                   **c)),
            ("BAD_LEVEL", AmpJob("lz4_compress_bad_level", level=2, **c)),
            ("UNSUPPORTED", AmpJob("lz4_compress_first", flags=FLAG_FIRST,
                                   ctx_addr=0x45_0000_0000, **c)),
            ("UNSUPPORTED", AmpJob("lz4_first", flags=FLAG_FIRST, ctx_addr=0x45_0000_0040,
                                   **d)),
            ("UNSUPPORTED", AmpJob("lz4_middle", flags=FLAG_MIDDLE, ctx_addr=0x45_0000_0080,
                                   **d)),
            ("UNSUPPORTED", AmpJob("lz4_last", flags=FLAG_LAST, ctx_addr=0x45_0000_00C0, **d)),
            ("BAD_FLAGS", AmpJob("lz4_middle_last", flags=FLAG_MIDDLE | FLAG_LAST,
                                 ctx_addr=0x45_0000_0100, **d)),
            ("BAD_FORMAT", AmpJob("format_5", op="decompress", fmt=5, src=block)),
            ("BAD_FORMAT", AmpJob("format_5_compress", op="compress", fmt=5, src=text[:100])),
            ("NONE", AmpJob("lz4_first_and_last", flags=FLAG_FIRST | FLAG_LAST, **d)),
        ]

    async def body(self):
        queues = self.queues(2)
        await self.setup(queues, ring_log2=4)
        good_block = cases.package_block(cases.inputs("records", 2000, seed=72), "hc9")
        for i, (name, job) in enumerate(self.cases()):
            job.queue = queues[i % len(queues)]
            good = AmpJob(f"good_{i}", op="decompress", fmt="lz4", queue=job.queue,
                          src=good_block)
            await self.post([job, good])
            want = job.expect.record["err_code"]
            if built("lz4") and want != ErrCode[name]:
                raise AssertionError(f"{job}: the model gives {ErrCode(want).name}, the test "
                                     f"table {name}")
            await self.env.wait_jobs([job, good])
