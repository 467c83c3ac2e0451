"""Stateful decompress cut at every byte: small stored, fixed and dynamic streams fed one
source byte a job, the jobs alternating between the inflate lanes."""

import pyuvm

import gen_inf_cases
from ampmodel.context import expected_record
from amp_dst_guard import AmpDstGuard
from amp_mem_alloc import AmpMemAlloc
from tc_inf_state import Stream, TcInfState

# (name, format, level, strategy, input bytes): one stored, one fixed, one dynamic block.
STREAMS = {
    "stored": ("zlib", 0, "default", 24),
    "fixed": ("raw", 6, "fixed", 60),
    "dynamic": ("gzip", 9, "huffman", 60),
}
BLOCK_TYPE = {"stored": 0, "fixed": 1, "dynamic": 2}


@pyuvm.test()
class TcInfBytes(TcInfState):
    """For each stream of ``streams`` (default all of STREAMS): Python's zlib stream of a
    piece of the text, cut at every byte, so a stream of L bytes runs as L jobs of one source
    byte (first, L - 2 middle jobs, last) and every byte boundary of the stream is a resume
    point of some job. Two copies of the stream, each with its own context record, run on one
    queue in rounds: each round posts one job of each copy (the copy posted first alternates)
    and waits for both records. The queue manager dispatches a queue's jobs in order and the
    inflate path gives a job to the lowest-numbered idle lane, so with two inflate lanes
    (server) each copy's jobs alternate between the lanes; the lane of a job is told by the
    AWID of its context-record writes (a write requester's index, doc/integration.rst), and
    consecutive saving jobs of a copy must show different AWIDs. With one lane (bring-up) the
    copies take turns on it.

    Checks (as TcInfState): every record and output against the model, the context record
    after each job against the model's (ampmodel.context.expected_record), each copy's
    outputs concatenated equal to Python's zlib's inflate of the stream, the host-memory
    guard's checks (destinations, context writes)."""

    max_cycles = 40_000_000

    async def body(self):
        self.rng = self.env.rng
        self.guard = AmpDstGuard(self.env.host)
        self.ctx_ranges = []
        self.problems = []
        self.awids = {}
        self.env.host.write_listeners.append(self._on_write)
        self.env.host.write_listeners.append(self._lane_of)
        self.env.host.set_read_latency(20, 60)
        self.env.host.set_write_latency(2, 20)
        names = self.params.get("streams") or list(STREAMS)
        await self.setup([0], ring_log2=4)
        text = gen_inf_cases.case("text100000.txt")
        for k, name in enumerate(names):
            fmt, level, strategy, size = STREAMS[name]
            data = text[5000 + 1000 * k:5000 + 1000 * k + size]
            stream = gen_inf_cases.zlib_stream(data, level, strategy, fmt)
            if gen_inf_cases.block_types(stream, fmt) != [BLOCK_TYPE[name]]:
                raise AssertionError(f"{name}: the stream's blocks are "
                                     f"{gen_inf_cases.block_types(stream, fmt)}")
            case = {"name": name, "fmt": fmt, "data": data, "stream": stream,
                    "cuts": list(range(1, len(stream)))}
            await self.run_pair(case)
        for text_ in self.problems:
            self.env.data_sb.error(text_)

    def _lane_of(self, txn):
        if AmpMemAlloc.region_of(txn.addr) == "ctx":
            self.awids.setdefault(self._ctx_of(txn.addr), []).append((txn.aw_cycle,
                                                                      txn.awid))

    def _ctx_of(self, addr: int) -> int:
        for lo, hi in self.ctx_ranges:
            if lo <= addr < hi:
                return lo
        return -1

    async def run_pair(self, case):
        copies = [Stream(self, dict(case, name=f"{case['name']}_{c}"), 0) for c in range(2)]
        lanes = []
        round_no = 0
        while not all(s.done() for s in copies):
            order = copies if round_no % 2 == 0 else copies[::-1]
            jobs = [s.job() for s in order if not s.done()]
            wants = await self.post_round(jobs)
            for stream, job, want in zip(order, jobs, wants):
                if not stream.done():
                    self.check_record(stream, want)
                lanes.append((stream.name, job, self._job_awid(stream, job)))
            round_no += 1
        for stream in copies:
            self.check_stream(stream)
            if stream.state.open:
                self.problems.append(f"{stream.name}: the model's stream is still open")
            want = expected_record(stream.state)
            self.check_record(stream, want)
        self.check_lanes(case["name"], copies, lanes)
        self.logger.info(f"{case['name']}: {len(case['stream'])} bytes, {len(copies[0].jobs)} "
                         f"jobs a copy")

    def _job_awid(self, stream, job):
        """The AWIDs of the context writes made while the job ran (before its record)."""
        rec_aw = job.expect.record_txn.aw_cycle if job.expect.record_txn else None
        start = getattr(stream, "_last_aw", -1)
        ids = {w for c, w in self.awids.get(stream.ctx, []) if start < c <= (rec_aw or c)}
        stream._last_aw = rec_aw if rec_aw is not None else start
        return ids

    def check_lanes(self, name, copies, lanes):
        if self.env.cfg.num_inf_lanes < 2:
            return
        for stream in copies:
            seq = [ids for n, _, ids in lanes if n == stream.name][:-1]
            for k in range(1, len(seq)):
                if len(seq[k]) != 1 or len(seq[k - 1]) != 1 or seq[k] == seq[k - 1]:
                    self.problems.append(f"{stream.name}: jobs {k - 1} and {k} wrote the "
                                         f"record with AWIDs {sorted(seq[k - 1])} and "
                                         f"{sorted(seq[k])}: not one lane each, in turn")
                    return
