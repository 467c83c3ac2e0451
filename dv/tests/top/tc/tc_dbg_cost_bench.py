"""Throughput with counters and trace on against off on the specification's benchmarks, in
one run: the 512 KiB compress of the compression-rate target and the inflate of zlib level-6
streams with both lanes busy; a figure per benchmark."""

import pyuvm

import gen_cases
import gen_inf_cases
from amp_job import AmpJob
from tc_dbg_base import AmpDbgTest

TARGET_LOSS_PCT = 1.0  # the specification's target: under 1% throughput loss
LATENCY = 200
# The inflate benchmark's streams: bytes each and the seeds of the mix (as tc_inf_perf).
INF_BYTES = 16384
INF_SEEDS = (40000, 117777)
RUNS = ("off", "on", "off")


@pyuvm.test()
class TcDbgCostBench(AmpDbgTest):
    """``bench`` "compress": mix512k.bin (gen_cases.py) with lanes=4, level fast, huff
    dynamic, prime 8K, gzip, 200-cycle reads returned out of order across IDs (at most the
    configuration's reads in flight) and 200-cycle write responses, as tc_seg_rate runs it;
    the cycles are the job's, doorbell to completion record. ``bench`` "inflate": two zlib
    level-6 streams of INF_BYTES of the mix (as tc_inf_perf's "l6" kind) posted together on
    two queues, 200-cycle reads and 2-cycle write responses; the cycles are from the first
    doorbell to the last record. Each runs three times: counters and trace off, on
    (AmpDbgTest.trace_on: every counter selected and enabled, the on-chip trace with
    TRIG_NONE, the job trace ring), off. The loss is the "on" run's cycles over the mean of
    the two "off" runs, minus 1, written as a figure with the spread of the "off" runs; the
    test fails when it reaches TARGET_LOSS_PCT. Outputs are checked by the scoreboards."""

    max_cycles = 3_000_000

    async def compress_runs(self) -> tuple:
        host = self.env.host
        host.set_read_latency(LATENCY)
        host.set_write_latency(LATENCY)
        host.set_read_reorder(True)
        host.set_max_reads(self.env.cfg.max_rd_outstanding)
        self.env.predictor.build_limits = False
        await self.setup([0], msi=False)
        data = gen_cases.case_bytes("mix512k.bin")
        cycles = []
        for run, mode in enumerate(RUNS):
            await self.trace_on(mode == "on")
            job = AmpJob(f"mix512k_{run}", op="compress", src=data, fmt="gzip", level="fast",
                         huff="dynamic", lanes=4, prime=8192, irq=False)
            await self.post([job])
            await self.env.wait_jobs([job], self.max_cycles)
            if job.expect.observed["err_code"]:
                raise AssertionError(f"run {run} ended with error "
                                     f"0x{job.expect.observed['err_code']:02x}: no figure")
            cycles.append(job.expect.latency)
        what = (f"512 KiB mix compress, lanes=4 fast dynamic prime 8K gzip, {LATENCY}-cycle "
                f"reads out of order")
        return cycles, what

    async def inflate_runs(self) -> tuple:
        env = self.env
        env.host.set_read_latency(LATENCY)
        env.host.set_write_latency(2)
        queues = self.queues(2)
        if env.cfg.num_inf_lanes < 2:
            raise AssertionError("the inflate benchmark needs two inflate lanes")
        await self.setup(queues, ring_log2=3)
        streams = []
        for seed in INF_SEEDS:
            data = gen_inf_cases.text_binary_mix(INF_BYTES, seed)
            streams.append((data, gen_inf_cases.zlib_stream(data, 6, "default", "zlib")))
        cycles = []
        for run, mode in enumerate(RUNS):
            await self.trace_on(mode == "on")
            jobs = [AmpJob(f"inf_{run}_{i}", op="decompress", queue=queues[i], fmt="zlib",
                           src=stream, dst_cap=INF_BYTES)
                    for i, (_, stream) in enumerate(streams)]
            await self.post(jobs, together=True)
            await env.wait_jobs(jobs, self.max_cycles)
            recs = [j.expect.observed for j in jobs]
            start = min(r["start_stamp"] for r in recs)
            end = max(r["end_stamp"] for r in recs)
            cycles.append((end - start) & 0xFFFFFFFF)
        what = (f"inflate of two zlib level-6 streams of {INF_BYTES} B of the mix with both "
                f"lanes busy, {LATENCY}-cycle reads, first doorbell to last record")
        return cycles, what

    async def body(self):
        self.errors = []
        bench = self.params.get("bench", "compress")
        if bench == "compress":
            cycles, what = await self.compress_runs()
        else:
            cycles, what = await self.inflate_runs()
        await self.trace_on(False)
        off1, on, off2 = cycles
        off = (off1 + off2) / 2
        loss = round(100 * (on / off - 1), 3)
        spread = round(100 * abs(off2 - off1) / off, 3)
        self.figures.write(f"dbg_trace_on_loss_{bench}_bench_{self.env.cfg.name}", loss, "%",
                           TARGET_LOSS_PCT, better="low",
                           note=f"{what}: {on} cycles with counters and trace on, {off1} and "
                                f"{off2} off (spread {spread}%)")
        if loss >= TARGET_LOSS_PCT:
            self.fail(f"{bench} benchmark: {loss}% slower with counters and trace on ({on} "
                      f"cycles against {off1} and {off2})")
        self.finish()
