"""Inflate rate of one lane, and of each lane with both lanes busy, in output bytes a cycle."""

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

TARGET_BYTES_PER_CYCLE = 3  # per lane, with both lanes busy (the specification's target)


@pyuvm.test()
class TcInfPerf(AmpBaseTest):
    """zlib level-6 streams with fixed Huffman blocks (Python's zlib, Z_FIXED) of ``size``
    bytes (default 16384) of the text-and-binary mix, under a fixed read latency of ``latency``
    cycles (default 200). One lane: two jobs one after the other; two lanes (when the
    configuration has two): two jobs on two queues at once. The rate is output bytes over
    the cycles from the doorbell to the completion record (the record's stamps); the rate from
    the job's first source read to its last data write is printed as well. Every record and
    output is checked by the scoreboards as in any test."""

    max_cycles = 3_000_000

    def job(self, name, queue, index):
        size = int(self.params.get("size", 16384))
        data = gen_inf_cases.text_binary_mix(size, 40000 + 77777 * index)
        stream = gen_inf_cases.zlib_stream(data, 6, "fixed", "zlib")
        return AmpJob(name, op="decompress", queue=queue, fmt="zlib", src=stream,
                      dst_cap=size)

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
        last_write = max(self.last_write[id(j)] for j in jobs)
        return produced, (end - start) & 0xFFFFFFFF, last_write - first_read

    async def body(self):
        env = self.env
        latency = int(self.params.get("latency", 200))
        env.host.set_read_latency(latency)
        env.host.set_write_latency(int(self.params.get("wr_latency", 2)))
        self.watched = []
        self.last_write = {}
        env.host.write_listeners.append(self._on_write)
        queues = self.queues(2)
        await self.setup(queues, ring_log2=3)
        cfg = env.cfg.name
        size = int(self.params.get("size", 16384))
        what = (f"zlib level-6 fixed-Huffman streams of {size} B of the text-and-binary mix, "
                f"{latency}-cycle read latency")
        total = [0, 0, 0]
        for i in range(2):
            job = self.job(f"one_lane_{i}", queues[0], i)
            self.watched.append(job)
            await self.post([job])
            await env.wait_jobs([job], max_cycles=1_000_000)
            for k, value in enumerate(self.span([job])):
                total[k] += value
        rate = round(total[0] / total[1], 3)
        self.figures.write(f"inflate_rate_1lane_{cfg}", rate, "B/cycle",
                           target=TARGET_BYTES_PER_CYCLE, better="high",
                           note=f"one lane alone, doorbell to record; {what}; first read to "
                                f"last write {round(total[0] / total[2], 3)} B/cycle")
        if env.cfg.num_inf_lanes < 2:
            return
        jobs = [self.job(f"two_lanes_{i}", queues[i], 2 + i) for i in range(2)]
        self.watched += jobs
        await self.post(jobs, together=True)
        await env.wait_jobs(jobs, max_cycles=1_000_000)
        produced, cycles, lane_cycles = self.span(jobs)
        rate = round(produced / 2 / cycles, 3)
        self.figures.write(f"inflate_rate_2lanes_{cfg}", rate, "B/cycle per lane",
                           target=TARGET_BYTES_PER_CYCLE, better="high",
                           note=f"both lanes busy, doorbell to last record; {what}; first read "
                                f"to last write {round(produced / 2 / lane_cycles, 3)} "
                                f"B/cycle per lane")
