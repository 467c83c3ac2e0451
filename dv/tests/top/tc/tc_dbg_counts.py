"""Performance counters against the model's counts of a known compress and a known inflate
job, and the bus counts against the testbench's own count of the bus."""

import json
from collections import deque
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from ampmodel import perf
from ampmodel.records import ErrCode, Format
from tc_dbg_base import AmpDbgTest, known_compress_input, known_inflate_stream
from amp_clocks import AmpClocks
from amp_job import AmpJob

READ_LATENCY = 100
CMP_STAGES = range(6)  # STALL SUB 0 to 5: compression stages
INF_STAGES = (6, 7)  # STALL SUB 6 and 7: inflate decode and copy engine
GLOBAL_EVENTS = ("DOORBELLS", "JOBS_DONE", "JOB_ERRORS", "DESC_CACHE_FULL",
                 "AXI_RD_BEATS", "AXI_WR_BEATS", "AXI_RD_ERRORS", "AXI_WR_ERRORS")
LAT_BINS = range(perf.LAT_BINS)


@pyuvm.test()
class TcDbgCounts(AmpDbgTest):
    """``job`` "compress" or "inflate": every per-lane event of that path is selected on every
    lane of the configuration (with every match-length bin and stall stage), and the
    block-wide events beside them, in as many runs of the same job pair as the configuration's
    counters need, each run with CYCLES beside. The pair is the known job and a compress
    descriptor with a bad level (BAD_LEVEL: an error record, no lane work), each with its own
    doorbell.

    Checks, per (event, sub): the sum over lanes equals the model's count of the known job
    (ampmodel.perf), and only one lane counts bytes (one job, one segment); DOORBELLS 2,
    JOBS_DONE 2, JOB_ERRORS 1; AXI_RD_BEATS and AXI_WR_BEATS equal the beats the host memory
    served and took in the run; AXI_RD_LAT_BIN per bin equals the read bursts whose latency
    from the AR handshake to the first R beat, measured on the port by the test, falls in the
    bin (a burst within one cycle of a bin edge may count in either bin); no AXI error; each
    stall count and
    DESC_CACHE_FULL at most CYCLES of the same run.

    ``untapped``: events that the unit does not count yet (doc/known_issues.rst). Their
    counts are compared all the same; a mismatch does not fail the simulation but is written
    to ``result_file``, and the pytest side reports the test as an expected failure."""

    def build_selections(self):
        cfg = self.env.cfg
        job = self.params.get("job", "compress")
        lanes = cfg.num_cmp_lanes if job == "compress" else cfg.num_inf_lanes
        groups = []
        if job == "compress":
            groups += [(ev, 0) for ev in perf.CMP_EVENTS if ev != "MATCH_LEN_BIN"]
            groups += [("MATCH_LEN_BIN", s) for s in range(len(perf.MATCH_BIN_MAX))]
            groups += [("STALL", s) for s in CMP_STAGES]
        else:
            groups += [(ev, 0) for ev in perf.INF_EVENTS]
            groups += [("STALL", s) for s in INF_STAGES]
        # Every lane of one (event, sub) in one run: groups of ``lanes`` never straddle a run
        # (the counter count is a multiple of the lane count).
        sels = [(ev, lane, sub) for ev, sub in groups for lane in range(lanes)]
        sels += [(ev, 0, 0) for ev in GLOBAL_EVENTS]
        sels += [("AXI_RD_LAT_BIN", 0, b) for b in LAT_BINS]
        return sels, lanes

    def on_read(self, burst):
        self.bus["rd_bursts"] += 1
        self.bus["rd_beats"] += burst["len"]

    def on_write(self, txn):
        self.bus["wr_beats"] += txn.beats

    async def watch_reads(self):
        """Read latency of every burst on the port: AR handshake to its first R beat."""
        dut = self.env.dut
        ar_cycles = {}
        in_burst = {}
        while True:
            await RisingEdge(dut.clk_i)
            now = AmpClocks.cycle()
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                ar_cycles.setdefault(int(dut.m_axi_arid.value), deque()).append(now)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                rid = int(dut.m_axi_rid.value)
                if not in_burst.get(rid):
                    queue = ar_cycles.get(rid)
                    if not queue:
                        self.fail(f"R beat of ID {rid} at cycle {now} with no AR waiting")
                    else:
                        self.latencies.append(now - queue.popleft())
                    in_burst[rid] = True
                if int(dut.m_axi_rlast.value):
                    in_burst[rid] = False

    def make_pair(self, queue):
        if self.params.get("job", "compress") == "compress":
            known = self.compress_job("known_compress", queue, self.cmp_data)
        else:
            known = self.inflate_job("known_inflate", queue, self.inf_stream, len(self.inf_data))
        bad = AmpJob("bad_level", op="compress", queue=queue, src=self.cmp_data[:64], fmt="raw",
                     level=5, huff="fixed", expect_err=ErrCode.BAD_LEVEL)
        return [known, bad]

    async def body(self):
        self.errors = []
        env = self.env
        env.host.set_read_latency(READ_LATENCY)
        self.bus = {"rd_bursts": 0, "rd_beats": 0, "wr_beats": 0}
        self.latencies = []
        cocotb.start_soon(self.watch_reads())
        env.host.read_listeners.append(self.on_read)
        env.host.write_listeners.append(self.on_write)
        await self.setup([0], ring_log2=4)
        self.cmp_data = known_compress_input(env.cfg)
        self.inf_data, self.inf_stream = known_inflate_stream()
        if self.params.get("job", "compress") == "compress":
            model = self.model_compress(self.cmp_data)["total"]
        else:
            model = perf.inflate_counts(self.inf_stream, Format.ZLIB)
        sels, lanes = self.build_selections()
        n = env.cfg.num_perf_counters
        runs = []

        async def action():
            for key in self.bus:
                self.bus[key] = 0
            self.latencies = []
            await self.run_jobs(self.make_pair(0))

        # Each run counts CYCLES beside its selections, in a slot of a lane group's size.
        per_run = n - lanes
        for first in range(0, len(sels), per_run):
            batch = sels[first:first + per_run] + [("CYCLES", 0, 0)]
            counts = await self.measure(batch, action)
            runs.append((batch, counts, dict(self.bus, latencies=list(self.latencies))))
        self.check(runs, model, lanes)
        if self.params.get("result_file"):
            Path(self.params.get("result_file")).write_text(
                json.dumps({"untapped_misses": self.untapped_misses}))
        self.finish()

    def check(self, runs, model, lanes):
        totals = {}
        for batch, counts, bus in runs:
            self.check_run(batch, counts, bus)
            for (ev, lane, sub), value in counts.items():
                if ev in perf.CMP_EVENTS or ev in perf.INF_EVENTS:
                    totals.setdefault((ev, sub), []).append((lane, value))
        untapped = set(self.params.get("untapped", ()))
        self.untapped_misses = []
        for (ev, sub), per_lane in totals.items():
            got = sum(v for _, v in per_lane)
            want = model.get((ev, sub), 0)
            if got == want:
                continue
            text = f"{ev} SUB {sub}: lanes {dict(per_lane)} add up to {got}, model {want}"
            if ev in untapped:
                self.logger.warning(f"not counted yet: {text}")
                self.untapped_misses.append(text)
            else:
                self.fail(text)
        for ev in ("CMP_BYTES_IN", "INF_BYTES_IN"):
            if (ev, 0) in totals:
                busy = [lane for lane, v in totals[(ev, 0)] if v]
                if len(busy) != 1:
                    self.fail(f"{ev}: one job of one segment, but lanes {busy} counted bytes")
        self.logger.info(f"{len(totals)} per-lane counts over {lanes} lanes checked in "
                         f"{len(runs)} runs")

    def check_latency_bins(self, get, bus):
        """The bins of this run (with fewer counters than bins, a run holds some of them):
        each within its sure and edge counts; all of them add up to the bursts."""
        present = [b for b in LAT_BINS if ("AXI_RD_LAT_BIN", b) in get]
        if not present:
            return
        lats = bus["latencies"]
        if len(lats) != bus["rd_bursts"]:
            self.fail(f"{len(lats)} first R beats seen for {bus['rd_bursts']} read bursts")
        sure = [0] * perf.LAT_BINS
        either = [0] * perf.LAT_BINS
        for lat in lats:
            bins = {perf.latency_bin(max(0, lat + d)) for d in (-1, 0, 1)}
            if len(bins) == 1:
                sure[bins.pop()] += 1
            else:
                for b in bins:
                    either[b] += 1
        got = {b: get[("AXI_RD_LAT_BIN", b)] for b in present}
        whole = len(present) == perf.LAT_BINS
        if (whole and sum(got.values()) != len(lats)) or any(
                not sure[b] <= got[b] <= sure[b] + either[b] for b in present):
            self.fail(f"AXI_RD_LAT_BIN {got}, want {sure} (+ up to {either} within a cycle of "
                      f"a bin edge) from latencies {sorted(lats)}")

    def check_run(self, batch, counts, bus):
        get = {(ev, sub): v for (ev, lane, sub), v in counts.items() if lane == 0}
        cycles = get.get(("CYCLES", 0))
        want = {("DOORBELLS", 0): 2, ("JOBS_DONE", 0): 2, ("JOB_ERRORS", 0): 1,
                ("AXI_RD_BEATS", 0): bus["rd_beats"], ("AXI_WR_BEATS", 0): bus["wr_beats"],
                ("AXI_RD_ERRORS", 0): 0, ("AXI_WR_ERRORS", 0): 0}
        for key, value in want.items():
            if key in get and get[key] != value:
                self.fail(f"{key[0]} SUB {key[1]}: {get[key]}, want {value} (testbench "
                          f"count of the run: {bus['rd_bursts']} read bursts, "
                          f"{bus['rd_beats']} R beats, {bus['wr_beats']} W beats)")
        self.check_latency_bins(get, bus)
        if cycles is None:
            return
        if not cycles:
            self.fail("CYCLES counted 0 over a run")
        for (ev, lane, sub), value in counts.items():
            if ev in ("STALL", "DESC_CACHE_FULL") and value > cycles:
                self.fail(f"{ev} lane {lane} SUB {sub}: {value} cycles, more than CYCLES "
                          f"{cycles} of the same run")
