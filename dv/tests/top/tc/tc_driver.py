"""Jobs posted through the C driver of sw/ (a real client of the block), checked against the
reference model and Python's zlib."""

import ctypes
import random
import zlib

import pyuvm
from cocotb.task import resume
from cocotb.triggers import ClockCycles

import cmp_inputs
import gen_inf_cases
from ampmodel import perf
from ampmodel.context import CTX_BYTES, StreamState
from ampmodel.gather import gather_source
from ampmodel.records import ErrCode, Format, unpack_cmpl, unpack_desc
from amp_base_test import AmpBaseTest
from amp_c_driver import AmpCDriver, Cmpl, Desc, GatherEntry, Ring
from amp_clocks import AmpClocks
from amp_job import AmpJob
from amp_regmap import AmpRegMap

RING_LOG2 = 4
POLLS = 4000
POLL_CYCLES = 64
HELD_CYCLES = 1500
SETTLE_CYCLES = 300
TRACE_POST_DEPTH = 4
MSI_DATA_BASE = 0x4D530000
POS = {"whole": 0, "first": 1, "middle": 2, "last": 3}
FMT = {"raw": Format.RAW, "zlib": Format.ZLIB, "gzip": Format.GZIP}
# Register fields and encodings by name (doc/registers_map.rst).
REGS = AmpRegMap()
ENUMS = REGS.enums


def enum(kind: str, name: str) -> int:
    return ENUMS[kind][name]


@pyuvm.test()
class TcDriver(AmpBaseTest):
    """The C driver (sw/amp_cde.c, loaded from ``lib``) initializes the block and two queues
    with their MSIs, selects counters, enables the trace ring and the on-chip trace with the
    trigger job_id:0x2a, and posts, each through its descriptor builders, amp_cde_post,
    amp_cde_doorbell and amp_cde_wait: compress jobs (zlib dynamic, gzip fixed at level
    default, raw auto), a decompress job on a Python zlib stream, a nop, a descriptor that
    fails its checks (BAD_LEVEL), a stateful stream of three jobs (first, middle, last) on one
    context record, and the job with job_id 0x2a. With ``gather`` it also posts a compress
    and a decompress job whose sources are gather lists written by amp_cde_desc_gather, and
    each job of the stateful stream takes a list of its own part. With
    ``halt`` it halts at a job boundary (DBG_HALT = HALT_JOB), posts two jobs, steps one
    through with DBG_STEP and resumes.

    Each descriptor the driver writes is read back from the ring and handed to the
    predictor, so the scoreboards check its record and MSI against the model, its output
    byte for byte, and a compress output through Python's zlib; the record the driver
    returns must equal the one the block wrote. At the end the counters read through the
    driver must equal the model's counts (doorbells, jobs, errors, compress bytes in over
    the lanes, inflate bytes in and out over the lanes; taken after the stateless jobs), the
    trace ring must hold one record
    per job with its queue, job_id, consumed and produced, and the on-chip trace must have
    triggered."""

    max_cycles = 3_000_000

    def fail(self, text):
        self.errors.append(text)
        self.logger.error(text)

    # Scheduler side ------------------------------------------------------------------------
    async def publish(self, job, full):
        state = self.queue_state[job.queue]
        exp = self.env.predictor.predict(job, full, (state["msi"], state["data"], True))
        exp.qseq = state["posted"]
        state["posted"] += 1
        job.expect = exp
        job.final_desc = full
        job.desc = {k: v for k, v in full.items() if k != "reserved"}
        self.env.driver.exp_ap.write(exp)
        self.waiting.setdefault(job.queue, []).append(exp)

    def on_reg_write(self, offset, _value, issue, done):
        for q, exps in self.waiting.items():
            if offset == self.qtail[q]:
                for exp in exps:
                    exp.doorbell_cycle = issue
                    exp.doorbell_done = done
                self.doorbells += 1
                self.waiting[q] = []

    # Bridge thread side --------------------------------------------------------------------
    def alloc(self, region, size, align=64, offset=None):
        off = self.rng.randrange(64) if offset is None else offset
        return self.env.alloc.alloc(region, size, align, off)

    def post(self, drv, job, desc, ring):
        """Hand ``desc`` (filled by the builders) to amp_cde_post and the doorbell, wait for
        its record through amp_cde_wait and compare it with the block's write."""
        drv.call("amp_cde_desc_irq", ctypes.byref(desc))
        drv.call("amp_cde_post", ctypes.byref(self.dev), ctypes.byref(ring),
                 ctypes.byref(desc))
        slot = (ring.tail - 1) % (1 << RING_LOG2)
        full = unpack_desc(bytes(self.env.host.read(self.rings[job.queue] + 64 * slot, 64)))
        if full != unpack_desc(bytes(desc)):
            self.fail(f"{job.get_name()}: the ring slot does not hold the posted descriptor")
        resume(self.publish)(job, full)
        drv.call("amp_cde_doorbell", ctypes.byref(self.dev), ctypes.byref(ring))
        return full

    def wait(self, drv, job, full):
        rec = Cmpl()
        rc = drv.call("amp_cde_wait", ctypes.byref(self.dev), full["cmpl_addr"],
                      ctypes.byref(rec), POLLS, POLL_CYCLES, check=False)
        if rc:
            self.fail(f"{job.get_name()}: amp_cde_wait returned {rc}")
            return None
        got = unpack_cmpl(bytes(rec))
        self.records.append(got)
        observed = job.expect.observed
        if observed is not None and got != observed:
            self.fail(f"{job.get_name()}: amp_cde_wait returned {got}, the block wrote "
                      f"{observed}")
        return got

    def compress(self, drv, name, q, data, fmt, level, huff, job_id=None):
        src = self.alloc("src", len(data))
        self.env.host.write(src, data)
        cap = len(data) + len(data) // 8 + 4096
        dst = self.alloc("dst", cap)
        cmpl = self.alloc("cmpl", 32, 32, 0)
        desc = Desc()
        drv.call("amp_cde_desc_compress", ctypes.byref(desc), FMT[fmt], level, huff, 1, 0,
                 src, len(data), dst, cap, cmpl, self.job_id(job_id))
        job = AmpJob(name, op="compress", queue=q, src=data)
        job.kind = "compress"
        return job, desc

    def decompress(self, drv, name, q, stream, fmt, cap):
        src = self.alloc("src", len(stream))
        self.env.host.write(src, stream)
        dst = self.alloc("dst", cap)
        cmpl = self.alloc("cmpl", 32, 32, 0)
        desc = Desc()
        drv.call("amp_cde_desc_decompress", ctypes.byref(desc), FMT[fmt], src, len(stream),
                 dst, cap, cmpl, self.job_id())
        job = AmpJob(name, op="decompress", queue=q, src=stream)
        job.kind = "decompress"
        return job, desc

    def job_id(self, want=None):
        if want is not None:
            return want
        self.next_id += 1
        return self.next_id

    def run_one(self, drv, job, desc, ring):
        full = self.post(drv, job, desc, ring)
        self.jobs.append(job)
        self.wait(drv, job, full)

    def gather_desc(self, drv, job, desc, data):
        """Move the source of ``desc`` into a gather list of elements at odd addresses."""
        cuts = sorted(self.rng.sample(range(1, len(data)), min(6, len(data) - 1)))
        # One cut twice: a zero-length element.
        bounds = [0] + cuts[:1] + cuts + [len(data)]
        pieces = [data[a:b] for a, b in zip(bounds, bounds[1:])]
        entries = (GatherEntry * len(pieces))()
        for k, piece in enumerate(pieces):
            addr = self.alloc("src", len(piece))
            self.env.host.write(addr, piece)
            entries[k].addr = addr
            entries[k].len = len(piece)
        list_addr = self.alloc("src", 16 * len(pieces), 64, 16 * self.rng.randrange(4))
        drv.call("amp_cde_desc_gather", ctypes.byref(self.dev), ctypes.byref(desc), list_addr,
                 entries, len(pieces))
        got, err = gather_source(self.env.host.read, list_addr, len(pieces), desc.src_len)
        if err or got != data or desc.src_len != len(data):
            self.fail(f"{job.get_name()}: the list amp_cde_desc_gather wrote does not gather "
                      f"to the source")

    def scenario(self, drv):
        cfg = self.env.cfg
        dev = self.dev
        drv.call("amp_cde_init", ctypes.byref(dev), ctypes.byref(drv.bus))
        for what, got, want in (("queues", dev.num_queues, cfg.num_queues),
                                ("counters", dev.num_counters, cfg.num_perf_counters),
                                ("compression lanes", dev.num_cmp_lanes, cfg.num_cmp_lanes),
                                ("inflate lanes", dev.num_inf_lanes, cfg.num_inf_lanes)):
            if got != want:
                self.fail(f"amp_cde_init: {what} {got}, the configuration has {want}")
        rings = {}
        for q in self.qs:
            base = self.env.alloc.alloc("ring", 64 << RING_LOG2, 64)
            ring = Ring()
            drv.call("amp_cde_queue_init", ctypes.byref(dev), ctypes.byref(ring), q, base,
                     RING_LOG2, 0, 1)
            msi = self.env.alloc.alloc("msi", 4, 4)
            self.queue_state[q] = {"msi": msi, "data": MSI_DATA_BASE + q, "posted": 0}
            drv.call("amp_cde_queue_msi", ctypes.byref(dev), q, msi, MSI_DATA_BASE + q, 1)
            rings[q] = ring
            self.rings[q] = base
        self.select_counters(drv)
        trace_base = self.env.alloc.alloc("trace", 32 << 5, 64)
        drv.call("amp_cde_trace_ring", ctypes.byref(dev), trace_base, 5)
        drv.call("amp_cde_trace_trigger", ctypes.byref(dev),
                 enum("amp_trig_kind_e", "TRIG_JOB_ID"), 0x2A)
        drv.call("amp_cde_trace_ctrl", ctypes.byref(dev), REGS.pack(
            "TRACE_CTRL", ENABLE=1, RING_EN=1, POST_DEPTH=TRACE_POST_DEPTH))
        qa, qb = self.qs
        text = cmp_inputs.make_input("text:3000", cfg)
        mix = cmp_inputs.make_input("mix:2000", cfg)
        plain = [("cmp_zlib_dyn", qa, text, "zlib", 0, 2), ("cmp_gzip_fixed", qb, mix, "gzip",
                                                            1, 1),
                 ("cmp_raw_auto", qa, text[::-1], "raw", 0, 3)]
        for name, q, data, fmt, level, huff in plain:
            job, desc = self.compress(drv, name, q, data, fmt, level, huff)
            self.run_one(drv, job, desc, rings[q])
        inf_data = gen_inf_cases.text_binary_mix(5000, 777)
        stream = zlib.compress(inf_data, 6)
        job, desc = self.decompress(drv, "dec_zlib6", qb, stream, "zlib", len(inf_data) + 64)
        self.run_one(drv, job, desc, rings[qb])
        desc = Desc()
        drv.call("amp_cde_desc_nop", ctypes.byref(desc), self.alloc("cmpl", 32, 32, 0),
                 self.job_id())
        self.run_one(drv, AmpJob("nop", op="nop", queue=qa), desc, rings[qa])
        job, desc = self.compress(drv, "bad_level", qb, text[:100], "raw", 0, 1)
        desc.level = 5
        job.expect_err = ErrCode.BAD_LEVEL
        self.run_one(drv, job, desc, rings[qb])
        # Counters over the stateless jobs above (INF_BYTES_IN of a restored job is left
        # out: see doc/known_issues.rst).
        resume(self.settle)()
        self.check_counters(drv)
        self.stream_jobs(drv, rings[qa])
        job, desc = self.compress(drv, "cmp_trigger", qb, mix[:700], "zlib", 0, 1,
                                  job_id=0x2A)
        self.run_one(drv, job, desc, rings[qb])
        if self.params.get("gather"):
            job, desc = self.compress(drv, "gather_cmp", qa, text, "gzip", 0, 2)
            self.gather_desc(drv, job, desc, text)
            self.run_one(drv, job, desc, rings[qa])
            job, desc = self.decompress(drv, "gather_dec", qb, stream, "zlib",
                                        len(inf_data) + 64)
            self.gather_desc(drv, job, desc, stream)
            self.run_one(drv, job, desc, rings[qb])
        if self.params.get("halt"):
            self.halt_jobs(drv, rings[qa], text)
        for ring in rings.values():
            if drv.call("amp_cde_queue_check", ctypes.byref(dev), ctypes.byref(ring),
                        check=False):
                self.fail(f"queue {ring.queue}: QSTATUS reports a fault or DB_OVF")
        resume(self.settle)()
        self.check_trace(drv, trace_base)

    def stream_jobs(self, drv, ring):
        """One gzip stream cut into a first, a middle and a last job on one context record."""
        data = gen_inf_cases.text_binary_mix(9000, 4321)
        stream = gen_inf_cases.zlib_stream(data, 6, "default", "gzip")
        cuts = sorted(self.rng.sample(range(1, len(stream)), 2))
        parts = [stream[:cuts[0]], stream[cuts[0]:cuts[1]], stream[cuts[1]:]]
        ctx = self.env.alloc.alloc("ctx", CTX_BYTES, 64)
        state = StreamState(Format.GZIP, ring.queue)
        out = b""
        for pos, part in zip(("first", "middle", "last"), parts):
            job, desc = self.decompress(drv, f"stream_{pos}", ring.queue, part, "gzip",
                                        len(data) + 64)
            drv.call("amp_cde_desc_stream", ctypes.byref(desc), POS[pos], ctx)
            if self.params.get("gather"):
                self.gather_desc(drv, job, desc, part)
            job.stream = state
            full = self.post(drv, job, desc, ring)
            self.jobs.append(job)
            rec = self.wait(drv, job, full)
            if rec is not None:
                out += bytes(self.env.host.read(full["dst_addr"], rec["produced"]))
        if out != data:
            self.fail(f"stateful stream: the three jobs' outputs ({len(out)} bytes) are not "
                      f"the original ({len(data)} bytes)")

    def halt_jobs(self, drv, ring, text):
        """HALT_JOB while idle, two jobs posted, one DBG_STEP, then HALT_NONE."""
        dev = ctypes.byref(self.dev)
        where = ctypes.c_uint32()
        drv.call("amp_cde_dbg_halt", dev, enum("amp_halt_mode_e", "HALT_JOB"))
        drv.call("amp_cde_dbg_wait_halted", dev, ctypes.byref(where), 100, POLL_CYCLES)
        if where.value != enum("amp_halt_where_e", "WHERE_JOB"):
            self.fail(f"HALT_JOB while idle: DBG_STATUS.WHERE {where.value}")
        held = []
        for k in range(2):
            job, desc = self.compress(drv, f"halt_{k}", ring.queue, text[k * 500:k * 500 + 900],
                                      "raw", 0, 1)
            held.append((job, self.post(drv, job, desc, ring)))
            self.jobs.append(job)
        drv.call("amp_cde_wait", dev, held[0][1]["cmpl_addr"], ctypes.byref(Cmpl()),
                 HELD_CYCLES // POLL_CYCLES, POLL_CYCLES, check=False)
        if any(job.expect.done.is_set() for job, _ in held):
            self.fail("a job completed while the block was halted at a job boundary")
        drv.call("amp_cde_dbg_step", dev)
        self.wait(drv, *held[0])
        drv.call("amp_cde_dbg_wait_halted", dev, ctypes.byref(where), 100, POLL_CYCLES)
        drv.call("amp_cde_wait", dev, held[1][1]["cmpl_addr"], ctypes.byref(Cmpl()),
                 HELD_CYCLES // POLL_CYCLES, POLL_CYCLES, check=False)
        if held[1][0].expect.done.is_set():
            self.fail("the second job completed after a single DBG_STEP")
        drv.call("amp_cde_dbg_halt", dev, enum("amp_halt_mode_e", "HALT_NONE"))
        self.wait(drv, *held[1])

    # Counters and trace --------------------------------------------------------------------
    def select_counters(self, drv):
        """Counter n: (event, lane) of self.counters; set up, cleared and enabled."""
        cfg = self.env.cfg
        sel = [("DOORBELLS", 0), ("JOBS_DONE", 0), ("JOB_ERRORS", 0)]
        sel += [("INF_BYTES_IN", lane) for lane in range(cfg.num_inf_lanes)]
        sel += [("INF_BYTES_OUT", lane) for lane in range(cfg.num_inf_lanes)]
        sel += [("CMP_BYTES_IN", lane) for lane in range(cfg.num_cmp_lanes)]
        self.counters = sel[:cfg.num_perf_counters]
        for n, (event, lane) in enumerate(self.counters):
            drv.call("amp_cde_perf_select", ctypes.byref(self.dev), n,
                     enum("amp_perf_event_e", event), lane, 0)
        drv.call("amp_cde_perf_ctrl", ctypes.byref(self.dev), REGS.pack("PERF_CTRL", CLEAR=1))
        drv.call("amp_cde_perf_ctrl", ctypes.byref(self.dev), REGS.pack("PERF_CTRL", ENABLE=1))

    async def settle(self):
        """Every record and MSI in, then SETTLE_CYCLES idle, before the counters are read."""
        await self.env.wait_all(self.max_cycles)
        await ClockCycles(self.env.dut.clk_i, SETTLE_CYCLES)

    def check_counters(self, drv):
        dev = ctypes.byref(self.dev)
        drv.call("amp_cde_perf_ctrl", dev, REGS.pack("PERF_CTRL", ENABLE=1, SNAPSHOT=1))
        got = {}
        for n, key in enumerate(self.counters):
            value = ctypes.c_uint64()
            drv.call("amp_cde_perf_read", dev, n, ctypes.byref(value))
            got[key[0]] = got.get(key[0], 0) + value.value
        want = perf.queue_counts(self.records, self.doorbells)
        for job in self.jobs:
            rec = job.expect.record
            if rec is None or rec["err_code"]:
                continue
            kind = getattr(job, "kind", None)
            if kind == "compress":
                full = job.final_desc
                want.update(perf.compress_counts(full, job.src, self.env.cfg)["total"])
            elif kind == "decompress":
                want[("INF_BYTES_IN", 0)] += rec["consumed"]
                want[("INF_BYTES_OUT", 0)] += rec["produced"]
        self.logger.info(f"counters through the driver {got}, model "
                         f"{ {e: want.get((e, 0), 0) for e in got} }")
        for event in sorted(got):
            if got[event] != want.get((event, 0), 0):
                self.fail(f"counter {event} (summed over lanes) read {got[event]} through the "
                          f"driver, model {want.get((event, 0), 0)}")

    def check_trace(self, drv, base):
        raw = bytes(self.env.host.read(base, 32 << 5))
        records = [perf.unpack_trace_record(raw[32 * k:32 * k + 32]) for k in range(32)]
        by_id = {r["job_id"]: r for r in records if r["seq"]}
        for job in self.jobs:
            rec = job.expect.observed
            if rec is None:
                continue
            tr = by_id.get(rec["job_id"])
            if tr is None:
                self.fail(f"{job.get_name()}: no trace-ring record of job_id "
                          f"0x{rec['job_id']:x}")
                continue
            for key in ("queue", "consumed", "produced", "status"):
                if tr[key] != rec[key]:
                    self.fail(f"{job.get_name()}: trace record {key} {tr[key]}, completion "
                              f"record {rec[key]}")
        status = ctypes.c_uint32()
        drv.call("amp_cde_reg_read", ctypes.byref(self.dev),
                 REGS.addr("TRACE_STATUS"), ctypes.byref(status))
        if not REGS.field("TRACE_STATUS", "TRIGGERED", status.value):
            self.fail(f"TRACE_STATUS 0x{status.value:08x}: the job_id 0x2a trigger did not "
                      f"fire")
        # The trigger entry lies POST_DEPTH + 1 entries before the next write index.
        wr_idx = REGS.field("TRACE_STATUS", "WR_IDX", status.value)
        entries = []
        for back in range(1, TRACE_POST_DEPTH + 4):
            index = (wr_idx - back) % self.env.cfg.trace_entries
            word = ctypes.c_uint64()
            drv.call("amp_cde_trace_read", ctypes.byref(self.dev), index, ctypes.byref(word))
            entries.append(perf.unpack_trace_entry(word.value))
        self.logger.info(f"trace ring: {len(by_id)} records; TRACE_STATUS "
                         f"0x{status.value:08x}; entries before WR_IDX {entries}")
        if not any(e["trig"] and e["value"] == 0x2A for e in entries):
            self.fail("the on-chip trace holds no trigger entry with value 0x2a")

    async def body(self):
        self.rng = random.Random(self.params.seed)
        self.env.predictor.build_limits = not self.params.get("gather")
        self.errors = []
        self.records = []
        self.jobs = []
        self.waiting = {}
        self.queue_state = {}
        self.rings = {}
        self.doorbells = 0
        self.next_id = 0x300
        self.qs = self.queues(2)
        self.qtail = {q: REGS.addr("QTAIL", q) for q in self.qs}
        self.dev = None
        drv = AmpCDriver(self.params.get("lib"), self.env.regs, self.env.host,
                         self.env.dut.clk_i, AmpClocks.cycle)
        self.dev = drv.dev
        drv.on_reg_write = self.on_reg_write
        await drv.run(self.scenario)
        if self.errors:
            raise AssertionError("\n".join(self.errors[:20]))

