"""Descriptor field errors: each code of the descriptor-check table, then a normal job."""

import pyuvm

from ampmodel.context import StreamState
from ampmodel.records import FLAG_FIRST, FLAG_GATHER, FLAG_LAST, FLAG_MIDDLE, ErrCode
from amp_base_test import AmpBaseTest
from amp_job import AmpJob


@pyuvm.test()
class TcDescErrors(AmpBaseTest):
    """Posts one descriptor per check of doc/descriptors.rst (expected code from the model's
    validate_desc), each followed on its queue by a good job that must complete normally; then
    a descriptor whose cmpl_addr cannot report, which must stop its queue with QSTATUS.FAULT and
    IRQ_STATUS.DESC_FAULT, until an abort skips it and the queue runs again."""

    max_cycles = 800000

    def cases(self):
        cfg = self.env.cfg
        small = b"descriptor check " * 8
        c = dict(op="compress", src=small)
        return [
            ("BAD_OPCODE", AmpJob("bad_opcode", op=3, src=small)),
            ("BAD_OPCODE", AmpJob("bad_opcode_ff", op=0xFF)),
            ("BAD_FORMAT", AmpJob("bad_format", fmt=5, **c)),
            ("UNSUPPORTED", AmpJob("zstd_compress", fmt="zstd", **c)),
            ("UNSUPPORTED", AmpJob("zstd_first_d", op="decompress", fmt="zstd", src=small,
                                   flags=FLAG_FIRST, ctx_addr=0x45_0000_0080)),
            ("UNSUPPORTED", AmpJob("zstd_middle_d", op="decompress", fmt="zstd", src=small,
                                   flags=FLAG_MIDDLE, ctx_addr=0x45_0000_00C0)),
            ("BAD_FLAGS", AmpJob("zstd_middle_last_d", op="decompress", fmt="zstd", src=small,
                                 flags=FLAG_MIDDLE | FLAG_LAST, ctx_addr=0x45_0000_0100)),
            ("BAD_FORMAT", AmpJob("bad_format_d", op="decompress", fmt=7, src=b"\x03\x00")),
            ("BAD_LEVEL", AmpJob("bad_level", level=2, **c)),
            ("BAD_HUFF", AmpJob("bad_huff", huff=4, **c)),
            ("BAD_LANES", AmpJob("bad_lanes", lanes=cfg.num_cmp_lanes + 1, **c)),
            ("BAD_PRIME", AmpJob("bad_prime", prime=cfg.max_prime + 1, **c)),
            ("BAD_PRIME", AmpJob("bad_prime_big", prime=0xFFFF, **c)),
            ("BAD_LENGTH", AmpJob("bad_length_zero", op="decompress", fmt="raw", src=b"",
                                  src_len=0)),
            ("BAD_LENGTH", AmpJob("bad_length_big", src_len=1 << 29, **c)),
            ("BAD_ADDR", AmpJob("bad_addr_src", src_addr=1 << 48, **c)),
            ("BAD_ADDR", AmpJob("bad_addr_dst", dst_addr=0x8000_0000_0000_0000, **c)),
            ("BAD_FLAGS", AmpJob("bad_flags", flags=0x10, **c)),
            ("BAD_FLAGS", AmpJob("bad_reserved", reserved=b"\x00" * 9 + b"\x01", **c)),
            ("BAD_FLAGS", AmpJob("bad_nop_reserved", op="nop", reserved=b"\x01" + b"\x00" * 9)),
            ("BAD_LENGTH", AmpJob("gather_empty", flags=FLAG_GATHER, gather_count=0, **c)),
            ("UNSUPPORTED", AmpJob("first", flags=FLAG_FIRST, ctx_addr=0x45_0000_0000, **c)),
            ("CTX_INVALID", self.stateful(AmpJob("last_d", op="decompress", fmt="raw",
                                                 src=b"\x03\x00", flags=FLAG_LAST,
                                                 ctx_addr=self.env.alloc.alloc("ctx", 64)))),
            ("BAD_FLAGS", AmpJob("middle_first_d", op="decompress", fmt="raw", src=b"\x03\x00",
                                 flags=FLAG_MIDDLE | FLAG_FIRST, ctx_addr=0x45_0000_0040)),
            ("BAD_FLAGS", AmpJob("middle_nop", op="nop", flags=FLAG_MIDDLE)),
            ("NONE", AmpJob("dynamic", huff="dynamic", **c)),
            ("NONE", AmpJob("auto", huff="auto", **c)),
            ("BAD_ADDR", AmpJob("bad_ctx", op="decompress", fmt="raw", src=b"\x03\x00",
                                flags=FLAG_FIRST, ctx_addr=0x45_0000_0020)),
            ("BAD_ADDR", AmpJob("cmp_ctx", flags=FLAG_LAST, ctx_addr=0x45_0000_0020, **c)),
        ]

    @staticmethod
    def stateful(job):
        """A middle or last job on a context record that no job has written: the model's
        stream is not open (CTX_INVALID)."""
        job.stream = StreamState(job.desc["format"], job.queue)
        return job

    async def body(self):
        queues = self.queues(2)
        await self.setup(queues, ring_log2=4)
        jobs = []
        for i, (name, job) in enumerate(self.cases()):
            job.queue = queues[i % len(queues)]
            good = AmpJob("good", op="compress", queue=job.queue, src=b"after an error " * 5)
            jobs += [job, good]
            await self.post([job, good])
            want = job.expect.record["err_code"]
            if want != ErrCode[name]:
                raise AssertionError(f"{job}: the model gives {ErrCode(want).name}, the test "
                                     f"table {name}")
            await self.env.wait_jobs([job, good])
        await self.unusable_cmpl(queues[-1])

    async def unusable_cmpl(self, q):
        regs = self.env.regs
        await regs.write("IRQ_STATUS", 0xF)
        bad = AmpJob("bad_cmpl_addr", op="nop", queue=q, cmpl_addr=0x43_0000_0008)
        await self.post([bad])
        if bad.expect.record is not None:
            raise AssertionError("the predictor expects a record from an unusable cmpl_addr")

        async def fault_set():
            status = await regs.read("QSTATUS", q)
            return regs.map.field("QSTATUS", "FAULT", status)
        for _ in range(200):
            if await fault_set():
                break
            await self.env.clocks.cycles(50)
        else:
            raise AssertionError(f"queue {q}: QSTATUS.FAULT not set by an unusable cmpl_addr")
        irq = await regs.read("IRQ_STATUS")
        if not regs.map.field("IRQ_STATUS", "DESC_FAULT", irq):
            raise AssertionError(f"IRQ_STATUS {irq:#x}: DESC_FAULT not set")
        errq = await regs.read("IRQ_ERR_QUEUE")
        if not regs.map.field("IRQ_ERR_QUEUE", "VALID", errq) or \
                regs.map.field("IRQ_ERR_QUEUE", "QUEUE", errq) != q:
            raise AssertionError(f"IRQ_ERR_QUEUE {errq:#x}, want queue {q}")
        # An abort skips the descriptor; the queue then runs again.
        qctrl = await regs.read("QCTRL", q)
        await regs.write("QCTRL", qctrl | regs.map.pack("QCTRL", ABORT=1), q)
        for _ in range(200):
            status = await regs.read("QSTATUS", q)
            if regs.map.field("QSTATUS", "ABORTED", status):
                break
            await self.env.clocks.cycles(50)
        else:
            raise AssertionError(f"queue {q}: QSTATUS.ABORTED not set after the abort")
        await regs.write("QSTATUS", regs.map.pack("QSTATUS", ABORTED=1, FAULT=1), q)
        good = AmpJob("good_after_fault", op="compress", queue=q, src=b"queue runs again " * 4)
        await self.post([good])
        await self.env.wait_jobs([good])
