"""Compress jobs from a list in the test parameters, checked against the reference model."""

import pyuvm

import ampmodel
import amp_stream_parse as sp
import cmp_inputs
from ampmodel.records import ErrCode, Opcode, make_desc
from ampmodel.tokenizer import tokenize_segment
from amp_base_test import AmpBaseTest
from amp_job import FORMATS, HUFFS, LEVELS, AmpJob


@pyuvm.test()
class TcCmpJobs(AmpBaseTest):
    """Posts the compress jobs of parameter ``jobs`` (each a dict: ``input`` spec of
    cmp_inputs.py, ``fmt``, ``level``, ``huff``, ``lanes``, ``prime``, optional ``queue``
    index, ``src_offset``, ``dst_offset``, ``dst_cap``) on ``queues`` queues, one at a time or, with
    ``together``, all at once. Host memory takes ``latency`` (read and write response) and
    ``backpressure`` (share of paused cycles on every channel) from the parameters.

    The scoreboards check every record field and stamp against the model, the output byte for
    byte against the model and through Python's zlib back to the source. A job with
    ``require_match`` [length, distance] (distance "WIN": the configuration's window) also
    checks that the model's tokens hold that match, so the corner case is really in the input;
    one with ``expect_code`` (an ErrCode name) checks that the model expects that completion
    code. With ``build_limits`` false the expectations ignore this build's UNSUPPORTED limits
    (a test of a feature not built yet).

    A job with ``stream`` (a dict of checks, amp_stream_parse.case_problems) checks the
    model's output stream for that job, parsed by amp_stream_parse (not by the model), so
    that a case really holds what it is built for. The block must match that stream byte for
    byte, so the check holds for the block's output too.
    """

    max_cycles = 3_000_000

    def make_jobs(self, queues):
        cfg = self.env.cfg
        jobs = []
        for i, spec in enumerate(self.params.get("jobs", [])):
            data = cmp_inputs.make_input(spec["input"], cfg)
            if "require_match" in spec:
                self.require_match(spec, data)
            if "stream" in spec:
                self.check_stream(spec, data)
            q = queues[spec.get("queue", i) % len(queues)]
            job = AmpJob(f"cmp{i}_{spec['input']}", op="compress", queue=q, src=data,
                         fmt=spec.get("fmt", "raw"), level=spec.get("level", "fast"),
                         huff=spec.get("huff", "fixed"), lanes=spec.get("lanes", 1),
                         prime=spec.get("prime", 0), src_offset=spec.get("src_offset", 0),
                         dst_offset=spec.get("dst_offset", 0), dst_cap=spec.get("dst_cap"))
            job.spec = spec
            jobs.append(job)
        if not jobs:
            raise AssertionError("TcCmpJobs: no jobs in the parameters")
        return jobs

    def require_match(self, spec, data):
        cfg = self.env.cfg
        length, dist = spec["require_match"]
        dist = cfg.WIN if dist == "WIN" else int(dist)
        level = 1 if spec.get("level") == "default" else 0
        tok_len, tok_val, _ = tokenize_segment(data, 0, level, cfg)
        if not any(n == length and d == dist for n, d in zip(tok_len, tok_val)):
            raise AssertionError(f"input {spec['input']}: the model's tokens have no match of "
                                 f"length {length} at distance {dist}")

    def check_stream(self, spec, data):
        cfg = self.env.cfg
        fmt = spec.get("fmt", "raw")
        desc = make_desc(opcode=Opcode.COMPRESS, format=FORMATS[fmt],
                         level=LEVELS[spec.get("level", "fast")],
                         huff=HUFFS[spec.get("huff", "fixed")], lanes=spec.get("lanes", 1),
                         prime_len=spec.get("prime", 0), src_len=len(data),
                         dst_cap=2 * len(data) + 4096)
        out, rec, _ = ampmodel.compress(desc, data, cfg)
        where = f"input {spec['input']} ({fmt}, huff {spec.get('huff', 'fixed')})"
        if rec["err_code"]:
            raise AssertionError(f"{where}: the model answers {ErrCode(rec['err_code']).name}")
        blocks = sp.parse_blocks(out, fmt)
        problems = sp.case_problems(blocks, spec["stream"])
        if problems:
            raise AssertionError(f"{where}: the model's stream misses the case: "
                                 + "; ".join(problems))
        self.logger.info(f"{where}: stream holds the case, blocks "
                         f"{[b.btype for b in blocks]}")

    def check_code(self, job):
        want = job.spec.get("expect_code")
        if want is None:
            return
        got = job.expect.record["err_code"]
        if got != ErrCode[want]:
            raise AssertionError(f"{job}: the model expects {ErrCode(got).name}, the test "
                                 f"{want}")

    async def body(self):
        queues = self.queues(int(self.params.get("queues", 1)))
        await self.setup(queues)
        self.env.predictor.build_limits = bool(self.params.get("build_limits", True))
        jobs = self.make_jobs(queues)
        if self.params.get("together"):
            await self.post(jobs, together=True)
            for job in jobs:
                self.check_code(job)
            await self.env.wait_jobs(jobs, self.max_cycles)
        else:
            for job in jobs:
                await self.post([job])
                self.check_code(job)
                await self.env.wait_jobs([job], self.max_cycles)
        for job in jobs:
            exp = job.expect
            rec = exp.observed
            self.logger.info(f"{job.get_name()}: {len(job.src)} B -> {rec['produced']} B, "
                             f"err 0x{rec['err_code']:02x}, doorbell to record "
                             f"{exp.latency} cycles, stamps {rec['end_stamp'] - rec['start_stamp']}")
