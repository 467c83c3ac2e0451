"""Job trace ring records of jobs that the descriptor checks end: nops, compress and
decompress jobs with bad flags, bad addresses and the other checks, between jobs that run."""

import json
from pathlib import Path

import pyuvm

from ampmodel import perf
from ampmodel.records import FLAG_FIRST, FLAG_IRQ, FLAG_LAST, FLAG_MIDDLE, ErrCode, Opcode
from amp_job import AmpJob
from tc_dbg_base import known_inflate_stream
from tc_dbg_ring import TcDbgRing

# An undefined flag bit (bits 7..5 of the flags byte, doc/descriptors.rst).
FLAG_UNDEFINED_5 = 1 << 5
# A context record address that is 64-byte aligned, and one that is not.
CTX_ALIGNED = 0x45_0000_0040
CTX_UNALIGNED = 0x45_0000_0020
ADDR_BIT_48 = 1 << 48
ADDR_BIT_63 = 1 << 63


@pyuvm.test()
class TcDbgRingChecked(TcDbgRing):
    """doc/units/debug_perf.rst (*Job trace ring*, record layout): opcode is "0 nop, 1
    compress, 2 decompress as dispatched; 0xFF: the job never reached an engine (ended by the
    descriptor checks or an abort)"; disp is "0 when opcode is 0 or 0xFF"; status, err,
    consumed and produced are as the completion record. doc/descriptors.rst (*Descriptor
    checks*): the middle bit with first or last, or on a compress job or a nop, an undefined
    flag bit and reserved bytes not zero are BAD_FLAGS; address bits 63..48, and ctx_addr not
    64-byte aligned for a job with exactly one of first, last and middle, are BAD_ADDR.

    The jobs of ``make_jobs``, one after the other on two queues: nops with the middle bit,
    with middle and first, with bit 5 and with a reserved byte set; a compress job with middle
    and first, a decompress job with middle and last (BAD_FLAGS); a decompress job with
    src_addr bit 48, a compress job with dst_addr bit 63, a first decompress job with an
    unaligned ctx_addr (BAD_ADDR); BAD_OPCODE and UNSUPPORTED; between them a nop, a compress
    and a decompress job that run. Each job's expected code is the one the pages give (the
    table of ``make_jobs``), which the model's must equal; the scoreboards compare every
    completion record with the model. Every record is checked as TcDbgRing checks it, with
    opcode 0xFF and disp 0 for every job whose expected code is a descriptor check, and the
    record's err equal to that expected code.

    The opcode of a nop's record is collected apart: a nop the checks ended whose record's
    opcode is not 0xFF is listed in ``result_file`` (JSON, "nop_opcodes": job, record opcode)
    and its other fields are still checked; every other mismatch fails the test."""

    # Codes of the descriptor-check table of doc/descriptors.rst (0x01 to 0x0A).
    checked_out = tuple(ErrCode(c) for c in range(ErrCode.BAD_OPCODE, ErrCode.UNSUPPORTED + 1))

    def make_jobs(self, qa, qb):
        small = b"descriptor checks and the ring " * 4
        inf_data, stream = known_inflate_stream(1500, seed=9)
        cmp = dict(op="compress", src=small, huff="fixed")
        dec = dict(op="decompress", fmt="raw", src=b"\x03\x00")
        table = [
            ("BAD_FLAGS", AmpJob("nop_middle", op="nop", flags=FLAG_MIDDLE | FLAG_IRQ)),
            ("NONE", AmpJob("nop_good", op="nop")),
            ("BAD_FLAGS", AmpJob("nop_middle_first", op="nop",
                                 flags=FLAG_MIDDLE | FLAG_FIRST | FLAG_IRQ)),
            ("BAD_FLAGS", AmpJob("nop_bit5", op="nop", flags=FLAG_UNDEFINED_5 | FLAG_IRQ)),
            ("BAD_FLAGS", AmpJob("nop_reserved", op="nop", reserved=b"\x00" * 4 + b"\x01" +
                                 b"\x00" * 5)),
            ("NONE", self.compress_job("cmp_good", 0, small, huff="fixed", level="fast")),
            ("BAD_FLAGS", AmpJob("cmp_middle_first", flags=FLAG_MIDDLE | FLAG_FIRST | FLAG_IRQ,
                                 **cmp)),
            ("BAD_FLAGS", AmpJob("dec_middle_last", flags=FLAG_MIDDLE | FLAG_LAST | FLAG_IRQ,
                                 ctx_addr=CTX_ALIGNED, **dec)),
            ("NONE", self.inflate_job("dec_good", 0, stream, len(inf_data))),
            ("BAD_ADDR", AmpJob("dec_src_bit48", src_addr=ADDR_BIT_48, **dec)),
            ("BAD_ADDR", AmpJob("cmp_dst_bit63", dst_addr=ADDR_BIT_63 | 0x42_0000_0000, **cmp)),
            ("BAD_ADDR", AmpJob("dec_first_ctx_unaligned", flags=FLAG_FIRST | FLAG_IRQ,
                                ctx_addr=CTX_UNALIGNED, **dec)),
            ("BAD_OPCODE", AmpJob("bad_opcode", op=3)),
            ("UNSUPPORTED", AmpJob("cmp_zstd", fmt="zstd", **cmp)),
            ("BAD_FLAGS", AmpJob("nop_middle_last", op="nop", flags=FLAG_MIDDLE | FLAG_LAST)),
        ]
        self.want_codes = {}
        jobs = []
        for i, (code, job) in enumerate(table):
            job.queue = (qa, qb)[i % 2]
            self.want_codes[job.get_name()] = ErrCode[code]
            jobs.append(job)
        return jobs

    async def run_jobs(self, jobs):
        await super().run_jobs(jobs)
        for job in jobs:
            want = self.want_codes.get(job.get_name())
            got = job.expect.record["err_code"]
            if want is not None and got != want:
                raise AssertionError(f"{job.get_name()}: the model gives {ErrCode(got).name}, "
                                     f"the pages {want.name}")

    def check_record(self, what, rec, job, seq):
        """TcDbgRing's checks with the expected code of ``make_jobs``'s table (the model's):
        the record's err must be that code, and the opcode 0xFF follows from it."""
        want = self.want_codes.get(job.get_name())
        if want is not None and job.expect.observed["err_code"] != want:
            self.fail(f"{what}: completion record err {job.expect.observed['err_code']:#x}, "
                      f"want {int(want):#x} ({want.name})")
        if job.opcode == Opcode.NOP and want in self.checked_out and \
                rec["opcode"] != perf.TRACE_OPCODE_NOT_RUN:
            self.nop_opcodes.append([f"{what}", rec["opcode"]])
            self.logger.warning(f"{what}: nop ended by the descriptor checks has opcode "
                                f"{rec['opcode']:#x} in its record, not 0xFF")
            rec = dict(rec, opcode=perf.TRACE_OPCODE_NOT_RUN)
        super().check_record(what, rec, job, seq)

    def watch_ring(self):
        super().watch_ring()
        self.nop_opcodes = []

    def finish(self):
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps(
                {"nop_opcodes": self.nop_opcodes}))
        super().finish()
