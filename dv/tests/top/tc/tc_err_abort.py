"""Queue abort while the aborted job's source reads are still returning."""

import random

import pyuvm

import gen_inf_cases
from ampmodel.records import ErrCode
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import AmpJob


@pyuvm.test()
class TcErrAbort(AmpBaseTest):
    """Queue A runs a long decompress job (stored blocks, ``size`` bytes) under a fixed read
    latency of ``latency`` cycles (default 300) while queue B runs decompress jobs on the other
    lane (server) or after it. Once several of the job's source bursts are in flight (and the
    lane has written output) QCTRL.ABORT of queue A is written.

    Expected (doc/units/queue_manager.rst, doc/units/inflate_lane.rst): the job completes with
    ABORTED (offset 0); what it wrote is a prefix of its output and inside its buffer;
    QSTATUS.ABORTED is set; queue B's jobs complete normally; after ABORTED is cleared, jobs on
    queue A complete normally and reuse IDs that the aborted job's bursts held."""

    max_cycles = 1_500_000

    async def body(self):
        rng = random.Random(self.params.seed)
        env = self.env
        host = env.host
        regs = env.regs
        latency = int(self.params.get("latency", 300))
        host.set_read_latency(latency)
        qa, qb = self.queues(2)
        await self.setup([qa, qb], ring_log2=4)
        guard = AmpDstGuard(host)
        text = gen_inf_cases.case("text100000.txt")
        size = int(self.params.get("size", 24000))
        data = text[:size]
        stream = gen_inf_cases.zlib_stream(data, 0, "default", "raw")
        src = env.alloc.alloc("src", len(stream), 64, rng.randrange(64))
        host.write(src, stream)
        victim = AmpJob("victim", op="decompress", queue=qa, fmt="raw", src=stream, src_addr=src,
                        check="partial", expect_err=ErrCode.ABORTED)
        side = [AmpJob(f"side_{i}", op="decompress", queue=qb, fmt="zlib",
                       src=gen_inf_cases.zlib_stream(text[50000 + 4000 * i:54000 + 4000 * i], 6,
                                                     "fixed", "zlib")) for i in range(3)]
        guard.watch([victim] + side)
        await self.post([victim])
        await self.post(side)
        block = host.read_if.byte_lanes * env.cfg.axi_max_burst_beats

        def victim_reads():
            return host.reads_in_range(src - 64, src + len(stream))
        # Abort with several of the victim's bursts in flight: four, or as many as one
        # requester may hold while the read DMA keeps each other requester's guaranteed ID
        # (three of the eight IDs in the bring-up configuration, doc/units/read_dma.rst).
        in_flight_wanted = min(4, env.cfg.max_rd_outstanding
                               - (env.cfg.num_rd_requesters - 1))
        await env.wait_for(lambda: victim_reads() >= in_flight_wanted
                           and guard.high.get(id(victim)),
                           "the victim's reads in flight and its first output", 100000)
        in_flight = victim_reads()
        ids_at_abort = {b["id"] for b in host.reads_in_flight.values()
                        if src - 64 <= b["addr"] < src + len(stream)}
        abort_cycle = env.clocks.cycle()
        qctrl = await regs.read("QCTRL", qa)
        await regs.write("QCTRL", qctrl | regs.map.pack("QCTRL", ABORT=1), qa)
        await env.wait_jobs([victim], max_cycles=100000)
        late = victim_reads()
        for _ in range(200):
            status = await regs.read("QSTATUS", qa)
            if regs.map.field("QSTATUS", "ABORTED", status):
                break
            await env.clocks.cycles(50)
        else:
            raise AssertionError(f"queue {qa}: QSTATUS.ABORTED not set after the abort")
        await regs.write("QSTATUS", regs.map.pack("QSTATUS", ABORTED=1), qa)
        after = [AmpJob(f"after_{i}", op="decompress", queue=qa, fmt="gzip",
                        src=gen_inf_cases.zlib_stream(text[70000 + 3000 * i:73000 + 3000 * i],
                                                      6 * (i % 2), "fixed", "gzip"))
                 for i in range(3)]
        guard.watch(after)
        await self.post(after)
        await env.wait_jobs(after + side, max_cycles=400000)
        rec = victim.expect.observed
        got = bytes(host.read(victim.final_desc["dst_addr"], rec["produced"]))
        if rec["produced"] >= size or got != data[:rec["produced"]]:
            env.data_sb.error(f"aborted job: produced {rec['produced']} of {size} bytes, not a "
                              f"prefix of its output")
        for job in [victim] + side + after:
            for text_ in guard.check(job):
                env.data_sb.error(text_)
        reused = {i for c, i, _ in host.ar_log if c > abort_cycle} & ids_at_abort
        if not reused:
            raise AssertionError(f"none of the IDs {sorted(ids_at_abort)} in flight for the "
                                 f"aborted job was issued again after the abort")
        self.logger.info(f"abort at cycle {abort_cycle} with {in_flight} of the job's bursts in "
                         f"flight ({late} still in flight at its record, bursts of {block} B); "
                         f"produced {rec['produced']}; IDs reused {sorted(reused)}")
