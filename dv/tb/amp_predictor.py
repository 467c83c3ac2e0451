"""Expected results of a job from the reference model (dv/model/ampmodel)."""

import ampmodel
from ampmodel.compress import completion
from ampmodel.job import run_job
from ampmodel.records import (FLAG_GATHER, FLAG_IRQ, ErrCode, Format, Opcode, make_desc,
                              stateful_position, validate_desc)

from ampmodel.segment import split_segments
from amp_expect import STATUS_FIELDS, AmpExpect
from amp_partial import AmpPartial

ZLIB_WBITS = {Format.RAW: -15, Format.ZLIB: 15, Format.GZIP: 31}


# Features of the specification that this build does not have (doc/known_issues.rst), by
# name. "lz4": LZ4 blocks (format 4); the build's descriptor check answers format 4 as it
# answers a format above 4, with BAD_FORMAT. Tests of a feature listed here run their jobs
# against the build's answer and are expected failures; once the feature is built its name
# leaves the list and the same tests check the specification's results.
UNBUILT = frozenset()
# A format above every defined one: the build's answer to a format it lacks.
UNDEFINED_FORMAT = 0xFF


def built(feature: str) -> bool:
    """Whether the build has ``feature`` (a name of UNBUILT)."""
    return feature not in UNBUILT


def as_built(desc: dict) -> dict:
    """The descriptor as the build's checks see it: a format-4 job (not a nop, whose format is
    not read) while LZ4 is not built is checked as a format above every defined one."""
    if not built("lz4") and desc["opcode"] != Opcode.NOP and desc["format"] == Format.LZ4:
        return dict(desc, format=UNDEFINED_FORMAT)
    return desc


def unsupported(desc: dict, cfg=None) -> bool:
    """Descriptor features the build does not implement (doc/units/queue_manager.rst,
    descriptor checks): none since source gather is built. A stateful compress job is
    UNSUPPORTED by the descriptor checks of the model itself."""
    del desc, cfg
    return False


def decompress(src: bytes, fmt: int, dst_cap=None, gather: bool = False) -> dict:
    """The model's result of a stateless decompress job: Zstandard frames (format 3), an LZ4
    block (format 4; ``gather``: the job has flags.gather) or a Deflate, zlib or gzip
    stream."""
    if fmt == Format.ZSTD:
        return ampmodel.zstd_decompress(src, dst_cap)
    if fmt == Format.LZ4:
        return ampmodel.lz4_decompress(src, dst_cap, gather)
    return ampmodel.inflate(src, fmt, dst_cap)


def cmpl_addr_unusable(desc: dict) -> bool:
    return bool(desc["cmpl_addr"] >> 48) or desc["cmpl_addr"] % 32 != 0


class AmpPredictor:
    """Turns a job with its final descriptor into an AmpExpect."""

    def __init__(self, config):
        self.cfg = ampmodel.get_config(config)
        # Set to False by a test that asks for a feature not built yet and wants the
        # specification's result rather than UNSUPPORTED.
        self.build_limits = True

    def unsupported(self, desc: dict) -> bool:
        return self.build_limits and unsupported(desc, self.cfg)

    def predict(self, job, desc: dict, queue_msi) -> AmpExpect:
        exp = AmpExpect()
        exp.job = job
        exp.queue = job.queue
        exp.cmpl_addr = desc["cmpl_addr"]
        exp.dst_addr = desc["dst_addr"]
        exp.dst_cap = desc["dst_cap"]
        full = make_desc(**desc)
        if cmpl_addr_unusable(full):
            exp.record = None
            return exp
        checked = as_built(full) if self.build_limits else full
        err = validate_desc(checked, self.cfg, self.unsupported)
        if err:
            exp.record = completion(full, err, queue=job.queue)
        elif full["opcode"] == Opcode.NOP:
            exp.record = completion(full, 0, queue=job.queue)
        elif full["opcode"] == Opcode.COMPRESS:
            out, rec, _ = ampmodel.compress(full, job.src, self.cfg, queue=job.queue)
            exp.record = rec
            exp.output = out
            if not rec["err_code"]:
                exp.inflate_to = job.src
                exp.inflate_wbits = ZLIB_WBITS[Format(full["format"])]
        elif stateful_position(full["flags"]) != "whole" and job.check == "partial":
            exp.partial = self.stateful_partial(job, full)
        elif stateful_position(full["flags"]) != "whole" and job.expect_err is None:
            exp.output, exp.record = self.stateful(job, full)
        else:
            res = decompress(job.src, full["format"], full["dst_cap"],
                             bool(full["flags"] & FLAG_GATHER))
            exp.record = completion(full, res["err_code"], consumed=res["consumed"],
                                    produced=res["produced"], checksum=res["checksum"],
                                    err_bit_offset=res["err_bit_offset"], queue=job.queue)
            exp.output = res["output"]
        if job.check == "partial" and exp.partial is None and not err \
                and full["opcode"] != Opcode.NOP:
            out = exp.output if exp.output is not None else b""
            exp.partial = AmpPartial(job.expect_err, full, job.src, out, b"",
                                     self.multi_segment(full))
        if job.expect_err is not None:
            exp.record = completion(full, job.expect_err, queue=job.queue,
                                    err_bit_offset=getattr(job, "expect_offset", 0))
            exp.output = None
            exp.inflate_to = None
        if job.check in ("status", "partial"):
            exp.fields = STATUS_FIELDS + ("err_bit_offset",)
            exp.output = None
            exp.inflate_to = None
        if full["flags"] & FLAG_IRQ and queue_msi is not None and queue_msi[2]:
            exp.msi = (queue_msi[0], queue_msi[1])
        if exp.record["err_code"] == ErrCode.NONE and full["opcode"] == Opcode.NOP:
            exp.output = None
        if exp.record["err_code"] == ErrCode.CTX_INVALID:
            # doc/descriptors.rst gives CTX_INVALID's offset, consumed and produced (0), not
            # its checksum.
            exp.fields = tuple(f for f in exp.fields if f != "checksum")
        return exp

    def multi_segment(self, desc: dict) -> bool:
        if desc["opcode"] != Opcode.COMPRESS:
            return False
        return len(split_segments(desc["src_len"], desc["lanes"], desc["prime_len"],
                                  self.cfg)) > 1

    def stateful_partial(self, job, desc: dict) -> AmpPartial:
        """A stateful job that a test ends early (``expect_err``): the model runs the job
        whole for its output; then the stream stays as the job before left it after an abort
        (an aborted job writes no record) and is closed after any other error
        (doc/descriptors.rst, "Context record")."""
        state = job.stream
        saved = (state.source, state.output, state.run, state.jobs, state.open)
        out, _ = self.stateful(job, desc)
        partial = AmpPartial(job.expect_err, desc, job.src, out, saved[1], False)
        if job.expect_err == ErrCode.ABORTED:
            state.source, state.output, state.run, state.jobs, state.open = saved
        else:
            state.open = False
        return partial

    def stateful(self, job, desc: dict):
        """A stateful decompress job: the model's state of its stream (``job.stream``, an
        ampmodel.context.StreamState shared by the stream's jobs, predicted in posting
        order) advances by the job's source. Returns (output, record)."""
        state = getattr(job, "stream", None)
        if state is None:
            raise ValueError(f"{job}: a stateful job needs job.stream (StreamState)")
        out, rec, _ = run_job(desc, job.src, self.cfg, job.queue, stream=state)
        return out, rec
