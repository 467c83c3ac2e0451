"""Zstandard decompress jobs (format 3) over a set of frames; records and output checked
against the model."""

import json
import random
from pathlib import Path

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob
from tc_zstd_unsupported import check_zstd_unsupported

# Output bytes a cycle per lane, both lanes busy, zstd level 3 of the text-and-binary mix: a
# design aim of the Zstandard decoder, not a figure of the specification.
DESIGN_AIM_BYTES_PER_CYCLE = 4


@pyuvm.test()
class TcZstdJobs(AmpBaseTest):
    """Posts one decompress job per source of the set in ``set_file`` (written by
    test_top_zstd with gen_inf_cases.save_set: ``name``, ``fmt`` ("zstd" for format 3, or a
    Deflate format between them), ``stream`` (the frames or stream), ``data``
    (the content of a valid source, else None), ``dst_cap`` (optional) and ``unsupported``
    (this build's answer when the source has a compressed block: its offset, the content
    before it as hex, the checksum; or None)), spread over two queues at unaligned source and
    destination offsets, ``batch`` at a time (default 8). The scoreboards compare every record
    (status, code, offset, consumed, produced, checksum) and the destination with the model,
    whose content for a valid source is checked here to be the original; AmpDstGuard and the
    data scoreboard report any byte written past the produced bytes or outside the buffer.

    A job that answers UNSUPPORTED where ``unsupported`` is set is checked in full by
    check_zstd_unsupported and named in ``result_file`` (JSON) for the pytest side.

    ``figure``: the name of a rate figure; all jobs are posted together, and the figure is
    the output bytes over the cycles from the first doorbell to the last record, per lane
    (``lanes``, default 2), written unless a job answered UNSUPPORTED."""

    max_cycles = 4_000_000

    async def body(self):
        rng = random.Random(self.params.seed)
        host = self.env.host
        items = gen_inf_cases.load_set(self.params.get("set_file"))
        if not items:
            raise AssertionError(f"source set {self.params.get('set_file')} is empty")
        queues = self.queues(2)
        await self.setup(queues, ring_log2=5)
        guard = AmpDstGuard(host)
        figure = self.params.get("figure")
        batch = len(items) if figure else int(self.params.get("batch", 8))
        unsupported = []
        jobs = []
        for start in range(0, len(items), batch):
            chunk = items[start:start + batch]
            part = []
            for i, item in enumerate(chunk):
                part.append(AmpJob(item["name"], op="decompress", queue=queues[i % len(queues)],
                                   fmt=item.get("fmt", "zstd"), src=item["stream"],
                                   dst_cap=item.get("dst_cap"),
                                   src_offset=rng.randrange(64), dst_offset=rng.randrange(64)))
            guard.watch(part)
            await self.post(part, together=bool(figure))
            for job, item in zip(part, chunk):
                exp = job.expect
                if item["data"] is not None and (exp.output != item["data"]
                                                 or exp.record["err_code"]):
                    raise AssertionError(f"{item['name']}: the model's content is not the "
                                         f"original")
            await self.env.wait_jobs(part, max_cycles=2_000_000)
            for job, item in zip(part, chunk):
                answer = item.get("unsupported")
                if answer and check_zstd_unsupported(self.env, job, dict(
                        answer, content=bytes.fromhex(answer["content"]))):
                    unsupported.append(item["name"])
                    produced = job.expect.observed["produced"]
                else:
                    produced = None
                for text in guard.check(job, produced):
                    self.env.data_sb.error(text)
                rec = job.expect.observed
                self.logger.info(f"{job.get_name()}: {rec['produced']} B, err "
                                 f"0x{rec['err_code']:02x} at bit {rec['err_bit_offset']}, "
                                 f"doorbell to record {job.expect.latency} cycles")
            jobs += part
        self.logger.info(f"{len(jobs)} jobs, {guard.data_writes} data bursts, "
                         f"{len(unsupported)} answered UNSUPPORTED at a compressed block")
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps(
                {"jobs": len(jobs), "unsupported": unsupported}))
        if figure and not unsupported:
            self.rate_figure(figure, jobs)

    def rate_figure(self, figure: str, jobs):
        lanes = int(self.params.get("lanes", 2))
        produced = sum(j.expect.observed["produced"] for j in jobs)
        start = min(j.expect.observed["start_stamp"] for j in jobs)
        end = max(j.expect.observed["end_stamp"] for j in jobs)
        cycles = (end - start) & 0xFFFFFFFF
        rate = round(produced / lanes / cycles, 3)
        self.figures.write(figure, rate, "B/cycle per lane", target=DESIGN_AIM_BYTES_PER_CYCLE,
                           better="high",
                           note=f"{len(jobs)} jobs at once on {lanes} lanes, {produced} B in "
                                f"{cycles} cycles from the first doorbell to the last record; "
                                f"{self.params.get('note', '')} (design aim, make test)")
