"""Inflate rate in output bytes a cycle: the same streams on one lane alone and on both lanes
at once."""

import json
from pathlib import Path

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from ampmodel.records import ErrCode
from tc_inf_unsupported import check_unsupported

TARGET_BYTES_PER_CYCLE = 3  # per lane, with both lanes busy (the specification's target)
LITERAL_HEAVY_MAX = 1.5  # bytes a symbol of the literal-heavy streams


@pyuvm.test()
class TcInfPerf(AmpBaseTest):
    """Two zlib streams of ``size`` bytes (default 16384) by Python's zlib at level 6, under a
    fixed read latency of ``latency`` cycles (default 200). ``kind``: "l6" the default
    strategy on the text-and-binary mix (dynamic blocks: the specification's case), "l6fixed"
    the same data with fixed blocks (Z_FIXED), "literal" the default strategy on data of
    under 1.5 bytes a symbol (checked with the streams' own symbol count).

    One lane alone: the two streams one after the other on one queue. Both lanes busy (when
    the configuration has two): the same two streams on two queues at once. A job's rate is
    its output bytes over the cycles from its doorbell to its completion record (the record's
    stamps); the one-lane figure is the two jobs' bytes over their cycles added, the two-lane
    figure the bytes over the cycles from the first doorbell to the last record, per lane.
    Every job's rate and its rate from its first source read to its last data write are
    printed. Every record and output is checked by the scoreboards as in any test.

    ``unsupported_ok``: a job may answer UNSUPPORTED (checked by check_unsupported); the rate
    is then not measured, no figure is written, and ``result_file`` names the jobs."""

    max_cycles = 3_000_000

    def streams(self):
        size = int(self.params.get("size", 16384))
        kind = self.params.get("kind", "l6")
        out = []
        for i in range(2):
            if kind == "literal":
                data = gen_inf_cases.literal_heavy(size, 500 + i)
            else:
                data = gen_inf_cases.text_binary_mix(size, 40000 + 77777 * i)
            stream = gen_inf_cases.zlib_stream(data, 6, "fixed" if kind == "l6fixed"
                                               else "default", "zlib")
            per_symbol = len(data) / gen_inf_cases.symbols_of(stream, "zlib")
            if kind == "literal" and per_symbol >= LITERAL_HEAVY_MAX:
                raise AssertionError(f"literal-heavy stream {i}: {per_symbol:.2f} bytes a "
                                     f"symbol, not under {LITERAL_HEAVY_MAX}")
            out.append((data, stream, per_symbol))
        return out

    def job(self, name, queue, stream, size):
        return AmpJob(name, op="decompress", queue=queue, fmt="zlib", src=stream, dst_cap=size)

    def _on_write(self, txn):
        for addr, _ in txn.ops:
            for job in self.watched:
                desc = getattr(job, "final_desc", None)
                if desc and desc["dst_addr"] <= addr < desc["dst_addr"] + desc["dst_cap"]:
                    self.last_write[id(job)] = txn.w_cycle

    def span(self, jobs):
        """(bytes, doorbell-to-record cycles, first-read-to-last-write cycles) of jobs that
        ran together."""
        produced = sum(j.expect.observed["produced"] for j in jobs)
        start = min(j.expect.observed["start_stamp"] for j in jobs)
        end = max(j.expect.observed["end_stamp"] for j in jobs)
        first_read = min(c for c, _, a in self.env.host.ar_log for j in jobs
                         if j.final_desc["src_addr"] // 64 * 64 <= a
                         < j.final_desc["src_addr"] + j.final_desc["src_len"])
        last_write = max(self.last_write.get(id(j), first_read) for j in jobs)
        return produced, (end - start) & 0xFFFFFFFF, last_write - first_read

    def answered_unsupported(self, jobs) -> bool:
        found = False
        for job in jobs:
            if (self.params.get("unsupported_ok")
                    and job.expect.observed["err_code"] == ErrCode.UNSUPPORTED):
                check_unsupported(self.env, job, "zlib")
                self.unsupported.append(job.get_name())
                found = True
        return found

    def report(self, label, jobs):
        for job in jobs:
            produced, cycles, lane_cycles = self.span([job])
            self.logger.info(f"{label} {job.get_name()}: {produced} B in {cycles} cycles "
                             f"doorbell to record ({produced / cycles:.3f} B/cycle), "
                             f"{lane_cycles} cycles first read to last write "
                             f"({produced / max(lane_cycles, 1):.3f} B/cycle)")

    async def body(self):
        env = self.env
        latency = int(self.params.get("latency", 200))
        env.host.set_read_latency(latency)
        env.host.set_write_latency(int(self.params.get("wr_latency", 2)))
        self.watched = []
        self.last_write = {}
        self.unsupported = []
        env.host.write_listeners.append(self._on_write)
        queues = self.queues(2)
        await self.setup(queues, ring_log2=3)
        cfg = env.cfg.name
        kind = self.params.get("kind", "l6")
        size = int(self.params.get("size", 16384))
        streams = self.streams()
        what = {"l6": "zlib level-6 streams of the text-and-binary mix",
                "l6fixed": "zlib level-6 fixed-Huffman streams of the text-and-binary mix",
                "literal": "zlib level-6 streams of literal-heavy data"}[kind]
        what += (f", {size} B each, {', '.join(f'{s[2]:.2f}' for s in streams)} B a symbol, "
                 f"{latency}-cycle read latency (make test)")
        alone = []
        for i, (_, stream, _) in enumerate(streams):
            job = self.job(f"one_lane_{i}", queues[0], stream, size)
            self.watched.append(job)
            await self.post([job])
            await env.wait_jobs([job], max_cycles=1_000_000)
            alone.append(job)
        together = []
        if env.cfg.num_inf_lanes >= 2:
            together = [self.job(f"two_lanes_{i}", queues[i], s[1], size)
                        for i, s in enumerate(streams)]
            self.watched += together
            await self.post(together, together=True)
            await env.wait_jobs(together, max_cycles=1_000_000)
        unsupported = self.answered_unsupported(alone + together)
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(json.dumps(
                {"jobs": len(alone + together), "unsupported": self.unsupported}))
        if unsupported:
            self.logger.info(f"no figure: {self.unsupported} answered UNSUPPORTED")
            return
        self.report("one lane alone", alone)
        spans = [self.span([j]) for j in alone]
        rate = round(sum(s[0] for s in spans) / sum(s[1] for s in spans), 3)
        job_rates = ", ".join(f"{s[0] / s[1]:.3f}" for s in spans)
        symbols = sum(len(d) / p for d, _, p in streams)
        what += (f"; {symbols / sum(s[1] for s in spans):.3f} literal/length symbols a cycle "
                 f"on one lane")
        self.figures.write(f"inflate_rate_{kind}_1lane_{cfg}", rate, "B/cycle",
                           target=TARGET_BYTES_PER_CYCLE if kind == "l6" else None,
                           better="high",
                           note=f"one lane alone, doorbell to record, jobs {job_rates}; {what}")
        if not together:
            return
        self.report("both lanes busy", together)
        produced, cycles, _ = self.span(together)
        rate = round(produced / 2 / cycles, 3)
        job_rates = ", ".join(f"{s[0] / s[1]:.3f}" for s in (self.span([j]) for j in together))
        self.figures.write(f"inflate_rate_{kind}_2lanes_{cfg}", rate, "B/cycle per lane",
                           target=TARGET_BYTES_PER_CYCLE if kind == "l6" else None,
                           better="high",
                           note=f"both lanes busy on the one-lane streams, first doorbell to "
                                f"last record, jobs {job_rates}; {what}")
