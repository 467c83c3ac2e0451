"""Inflate rate over the whole text-and-binary mix: zlib level-6 streams of pieces of the mix on
two queues, both lanes busy."""

import json
import zlib
from pathlib import Path

import pyuvm

import gen_inf_cases
import tc_inf_perf
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

TARGET_BYTES_PER_CYCLE = tc_inf_perf.TARGET_BYTES_PER_CYCLE
MIX = "mix512k.bin"
SPAN = 65536  # "sampled": one piece from each 64 KiB of the mix


def pieces(mode: str, size: int) -> list:
    """(offset, length) of the pieces of the mix. "whole": the mix cut into pieces of ``size``
    bytes from offset 0, covering all of it. "sampled": one piece of ``size`` bytes from each
    64 KiB of the mix, at offset ``size * (k mod (65536 / size))`` inside the k-th 64 KiB,
    so that the pieces' places inside their 64 KiB go round."""
    total = len(gen_inf_cases.case(MIX))
    if mode == "whole":
        return [(o, min(size, total - o)) for o in range(0, total, size)]
    if mode == "sampled":
        turns = max(SPAN // size, 1)
        return [(k * SPAN + size * (k % turns), size) for k in range(total // SPAN)]
    raise ValueError(f"unknown mode {mode!r}")


@pyuvm.test()
class TcInfPerfMix(AmpBaseTest):
    """The 512 KiB mix (gen_cases.py) as zlib level-6 streams (Python's zlib, default
    strategy), one a piece (``pieces``: ``mode`` and ``size``), under a fixed read latency
    of ``latency`` cycles (default 200). Piece k goes to queue k mod 2 of two queues; every
    descriptor is written first and both doorbells are then rung, so that both lanes are busy
    while two or more jobs wait. The figure is the output bytes over the cycles from the
    first doorbell to the last completion record (the records' stamps), per lane. Each
    job's output is read back from host memory and compared with Python's zlib inflate of its
    stream (which must be the piece), beside the scoreboards' check against the model. The
    figure and its target are written to ``result_file`` as well."""

    max_cycles = 3_000_000
    # Each job's last data write (self.watched, self.last_write) and the spans of jobs, as in
    # the two-stream inflate rate test.
    _on_write = tc_inf_perf.TcInfPerf._on_write
    span = tc_inf_perf.TcInfPerf.span

    async def body(self):
        env = self.env
        latency = int(self.params.get("latency", 200))
        env.host.set_read_latency(latency)
        env.host.set_write_latency(int(self.params.get("wr_latency", 2)))
        if env.cfg.num_inf_lanes < 2:
            raise AssertionError("the both-lanes figure needs two inflate lanes")
        mode = self.params.get("mode", "sampled")
        size = int(self.params.get("size", 16384))
        mix = gen_inf_cases.case(MIX)
        cuts = pieces(mode, size)
        queues = self.queues(2)
        per_queue = (len(cuts) + 1) // 2
        await self.setup(queues, ring_log2=max(per_queue.bit_length(), 3))
        self.watched = jobs = []
        self.last_write = {}
        env.host.write_listeners.append(self._on_write)
        streams = []
        symbols = 0
        for k, (offset, length) in enumerate(cuts):
            data = mix[offset:offset + length]
            stream = gen_inf_cases.zlib_stream(data, 6, "default", "zlib")
            if zlib.decompress(stream) != data:
                raise AssertionError(f"piece {k}: Python's zlib does not give it back")
            symbols += gen_inf_cases.symbols_of(stream, "zlib")
            streams.append((data, stream))
            jobs.append(AmpJob(f"mix_{offset}", op="decompress", queue=queues[k % 2],
                               fmt="zlib", src=stream, dst_cap=length))
        await self.post(jobs, together=True)
        await env.wait_jobs(jobs, max_cycles=self.max_cycles)
        job_rates = []
        for job, (data, stream) in zip(jobs, streams):
            rec = job.expect.observed
            got = bytes(env.host.read(job.final_desc["dst_addr"], rec["produced"]))
            if rec["err_code"] or got != zlib.decompress(stream):
                raise AssertionError(f"{job.get_name()}: error 0x{rec['err_code']:02x}, "
                                     f"{len(got)} bytes written; Python's zlib gives "
                                     f"{len(data)} bytes, equal: {got == data}")
            cycles = max(self.span([job])[2], 1)
            job_rates.append(f"{len(got) / cycles:.2f}")
            self.logger.info(f"{job.get_name()}: {len(got)} B in {cycles} cycles from its "
                             f"first source read to its last data write "
                             f"({len(got) / cycles:.3f} B/cycle)")
        produced, cycles, _ = self.span(jobs)
        rate = round(produced / 2 / cycles, 3)
        what = (f"{len(cuts)} zlib level-6 streams of {size} B pieces of the 512 KiB mix "
                f"({mode}: {produced} B, {produced / symbols:.2f} B a symbol), on two queues, "
                f"{latency}-cycle reads; first doorbell to last record, {cycles} cycles; "
                f"jobs from first read to last write {', '.join(job_rates)} B/cycle")
        fig = self.figures.write(f"inflate_rate_mix_{mode}_2lanes_{env.cfg.name}", rate,
                                 "B/cycle per lane", target=TARGET_BYTES_PER_CYCLE,
                                 better="high", note=what)
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps(fig))
