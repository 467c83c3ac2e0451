"""A whole compress job that finds a free lane while both entries of the job table are taken:
it must start on that lane, not wait for an entry (doc/units/segment_scheduler.rst, "Job
table": whole jobs are never held behind the job table while a lane is free)."""

import pyuvm

import gen_cases
from ampmodel.segment import split_segments
from amp_base_test import AmpBaseTest
from amp_job import AmpJob

# Source slices of mix512k.bin (gen_cases.py): the two two-lane jobs and the 4 KiB job.
PAIR_SLICES = ((0, 68000), (200000, 71000))
SMALL_SLICE = (400000, 4096)


@pyuvm.test()
class TcSegWholeFree(AmpBaseTest):
    """Host memory answers reads and write responses after ``latency`` cycles (default 20).

    Queue A gets two compress jobs of 68,000 and 71,000 bytes of the mix (``lanes = 2``,
    ``huff = fixed``, zlib, ``dst_cap`` twice the source), posted with one doorbell; each is
    two segments by the model's split, so each takes an entry of the job table. The B of the
    burst that writes each job's last output byte is held ``hold`` cycles (default 8,000), so
    each job's completion record, and with it its entry, waits that long. Once the second
    job's first source read is seen, plus 200 cycles, queue B gets a 4 KiB compress job
    (``lanes = 1``, fixed), a whole job.

    Observed: the B cycles of every write burst into the two jobs' destinations, grouped by
    job and write ID (``awid`` is the requester's index, doc/integration.rst, "Memory
    traffic"; one compression lane runs one segment of a job at a time; the segment mover,
    the write requester after the inflate lanes, moves bytes after a segment's end and is
    left out). A
    group's last B is when that lane's segment has all its writes acknowledged, after which
    its encoder is done and the lane is free ("Segment end"). The segments of the two jobs
    take lanes before any whole job does ("Whole jobs": a segment takes the lowest free lane,
    a whole job one the segment does not take): with ``S`` segments in all and ``NL`` lanes,
    the first ``S - NL`` lane ends go to the segments that had no lane, and the lane end
    ``S - NL + 1`` (1 in the server configuration, 3 in bring-up) is the first free lane that
    no segment wants.

    Checks (besides the scoreboards: every record and output against the model):

    * the 4 KiB job's first source read comes at most ``bound`` cycles (default 100) after
      that lane end. From the unit page's schedule: the segment end is taken at ``t`` a few
      cycles after the last B (the write DMA's done FIFO, the encoder's done, the lane
      layer's end register), the waiting whole job is taken at ``t + 1``, its feeder gets the
      command at ``t + 2`` and asks for its first range at ``t + 3``, and the read DMA puts
      the first AR out 4 cycles after the request (doc/units/read_dma.rst): about 15
      cycles; 100 leaves room for the end report of another lane in the same cycle (one
      lane a cycle) and the register stages named only by function;
    * the 4 KiB job's completion record (its AW) comes before both two-lane jobs' records;
    * each hold was taken by a burst of its job's destination (the case really ran)."""

    max_cycles = 2_000_000

    def listen(self, pair, small):
        """Per job: the first source read's AR cycle; per (job, write ID) the last B cycle of
        the data bursts into the job's destination, and the holds taken."""
        self.first_read = {}
        self.lane_b = {}
        self.held = {}

        def inside(job, addr, field_addr, field_len):
            desc = getattr(job, "final_desc", None)
            return desc is not None and 0 <= addr - desc[field_addr] < desc[field_len]

        def on_read(burst):
            for job in pair + [small]:
                if inside(job, burst["addr"], "src_addr", "src_len"):
                    self.first_read.setdefault(job.get_name(), burst["cycle"])

        def on_write(txn):
            span = txn.byte_span()
            for job in pair:
                if span and inside(job, span[0], "dst_addr", "dst_cap"):
                    key = (job.get_name(), txn.awid)
                    self.lane_b[key] = max(self.lane_b.get(key, 0), txn.b_cycle)
                    if txn.b_hold:
                        self.held[job.get_name()] = txn
        self.env.host.read_listeners.append(on_read)
        self.env.host.write_listeners.append(on_write)

    async def body(self):
        env = self.env
        cfg = env.cfg
        host = env.host
        latency = int(self.params.get("latency", 20))
        hold = int(self.params.get("hold", 8000))
        bound = int(self.params.get("bound", 100))
        host.set_read_latency(latency)
        host.set_write_latency(latency)
        qa, qb = self.queues(2)
        await self.setup([qa, qb])
        mix = gen_cases.case_bytes("mix512k.bin")
        pair = []
        for i, (off, size) in enumerate(PAIR_SLICES):
            if len(split_segments(size, 2, 0, cfg)) != 2:
                raise AssertionError(f"{size} bytes on two lanes: not two segments")
            pair.append(AmpJob(f"pair{i}", op="compress", queue=qa, src=mix[off:off + size],
                               fmt="zlib", huff="fixed", lanes=2, dst_cap=2 * size))
        off, size = SMALL_SLICE
        small = AmpJob("small", op="compress", queue=qb, src=mix[off:off + size], fmt="zlib",
                       huff="fixed", lanes=1)
        if len(split_segments(size, 1, 0, cfg)) != 1:
            raise AssertionError("the small job is not one segment")
        self.listen(pair, small)
        await self.post(pair, together=True)
        for job in pair:
            last = job.final_desc["dst_addr"] + len(job.expect.output) - 1
            host.hold_write_response(last, hold)
        await env.wait_for(lambda: "pair1" in self.first_read, "pair1's first source read",
                           200000)
        await env.clocks.cycles(200)
        await self.post([small])
        await env.wait_jobs(pair + [small], max_cycles=self.max_cycles)
        self.check(pair, small, hold, bound)

    def check(self, pair, small, hold, bound):
        cfg = self.env.cfg
        # Write requesters in order: completion records, the encoders, the inflate lanes,
        # the segment mover, the job trace ring (ampmodel.config).
        mover = 1 + cfg.num_cmp_lanes + cfg.num_inf_lanes
        for job in pair:
            txn = self.held.get(job.get_name())
            if txn is None or txn.b_hold != hold:
                raise AssertionError(f"{job.get_name()}: no burst of its destination took the "
                                     f"{hold}-cycle B hold")
        ends = sorted(b for (_, awid), b in self.lane_b.items() if awid != mover)
        segments = 2 * len(pair)
        if len(ends) != segments:
            raise AssertionError(f"write IDs of the two jobs' lanes: {sorted(self.lane_b)}; "
                                 f"expected {segments} (job, lane) groups")
        free_at = ends[segments - cfg.num_cmp_lanes]
        start = self.first_read.get("small")
        small_aw = small.expect.record_txn.aw_cycle
        pair_aw = [job.expect.record_txn.aw_cycle for job in pair]
        self.logger.info(f"lane ends (last B per job and lane) {ends}; first free lane no "
                         f"segment wants at {free_at}; small job's first read at {start}, "
                         f"record AW {small_aw}; two-lane records AW {pair_aw}")
        self.figures.write(f"seg_whole_free_start_{cfg.name}", start - free_at, "cycles",
                           bound, note="4 KiB whole job's first source read after the first "
                           "free lane, job table full (tc_seg_whole_free)")
        problems = []
        if start - free_at > bound:
            problems.append(f"the 4 KiB job's first source read at cycle {start}, "
                            f"{start - free_at} cycles after a lane was free at {free_at} "
                            f"(bound {bound})")
        if small_aw >= min(pair_aw):
            problems.append(f"the 4 KiB job's record (AW {small_aw}) is not before the "
                            f"two-lane jobs' records (AW {pair_aw})")
        if problems:
            raise AssertionError("; ".join(problems))
