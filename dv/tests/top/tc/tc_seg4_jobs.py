"""Compress jobs of one or more segments on the benchmark's memory, with the destination bounds,
figures and the output-size rule of the specification's four-lane targets."""

import json
from pathlib import Path

import pyuvm

import ampmodel
import amp_stream_parse as sp
import cmp_inputs
import gen_cases
from ampmodel.records import ErrCode, Opcode, make_desc
from ampmodel.segment import split_segments
from amp_base_test import AmpBaseTest
from amp_dst_guard import AmpDstGuard
from amp_job import FORMATS, HUFFS, LEVELS, AmpJob
from seg4_dst_writes import Seg4DstWrites


def job_input(spec: str, cfg) -> bytes:
    """The bytes of an input spec: a cmp_inputs.py spec, or ``head=A+B`` (the bytes of spec A
    followed by those of spec B: a compressible head and an incompressible tail), or
    ``slice=OFFSET+SIZE`` (SIZE bytes of mix512k.bin, gen_cases.py, from OFFSET)."""
    kind, _, rest = spec.partition("=")
    if kind == "head":
        first, second = rest.split("+")
        return cmp_inputs.make_input(first, cfg) + cmp_inputs.make_input(second, cfg)
    if kind == "slice":
        off, size = (int(x) for x in rest.split("+"))
        return gen_cases.case_bytes("mix512k.bin")[off:off + size]
    return cmp_inputs.make_input(spec, cfg)


@pyuvm.test()
class TcSeg4Jobs(AmpBaseTest):
    """Posts the compress jobs of parameter ``jobs`` (dicts: ``name``, ``input`` (see
    job_input), ``fmt``, ``level``, ``huff``, ``lanes``, ``prime``, ``queue`` index, optional
    ``dst_cap``) on ``queues`` queues: each after the one before has completed (``mode``
    "sequential", the default) or all at once ("together").

    Memory (``memory``): "bench", the specification's figures' memory (200-cycle reads
    returned out of order across IDs, at most the configuration's reads in flight, 200-cycle
    write responses), or the plain ``latency`` of the base test.

    Checks, besides the scoreboards (every record field against the model, the output byte for
    byte, Python's zlib back to the source, every data write inside a destination buffer):

    * each job's case holds what it is built for, by the model before the run: it has at least
      ``min_segments`` segments; with ``min_later_out`` it completes with no error and every
      segment after the first produces at least that many bytes (the held-output overflow
      case); with ``stream`` (amp_stream_parse.case_problems, e.g. ``{"all": "stored"}``) the
      model's stream, parsed on its own, holds those blocks;
    * the destination guard (AmpDstGuard): a job of one segment writes nothing at or past its
      produced bytes (a failure); for a job of several segments, the bytes written past
      produced go to ``summary`` (the pytest side decides, see seg4_checks.py);
    * in "sequential" mode every data write between a job's doorbell and its record lies in
      that job's ``[dst, dst + cap)``; in both modes no data write reaches a job's buffer after
      its record's AW;
    * with ``min_concurrent``, at least that many jobs read their sources at one time (each
      job from its first to its last source read): small jobs go whole to free lanes, so
      with enough queued every lane runs one;
    * ``size_rule`` [a, b, pct]: job a's produced bytes at most ``pct`` percent of job b's
      (the specification's 3% rule of lanes=4 prime=32K against lanes=1), with a figure.

    A job with ``figure`` writes its rate (source bytes / cycles from the doorbell to the
    record) as that figure, against ``target`` when one is given. ``aggregate`` names a figure
    of all jobs' source bytes over the cycles from the first doorbell to the last record.
    ``summary`` (a path) receives every job's record counts, cycles, guard result and the
    cycles of its doorbell, first and last source reads and record (how jobs overlap)."""

    max_cycles = 6_000_000

    def make_jobs(self, queues):
        cfg = self.env.cfg
        jobs = []
        for spec in self.params.get("jobs", []):
            data = job_input(spec["input"], cfg)
            q = queues[spec.get("queue", 0) % len(queues)]
            job = AmpJob(spec["name"], op="compress", queue=q, src=data,
                         fmt=spec.get("fmt", "gzip"), level=spec.get("level", "fast"),
                         huff=spec.get("huff", "dynamic"), lanes=spec.get("lanes", 4),
                         prime=spec.get("prime", 0), dst_cap=spec.get("dst_cap"),
                         src_offset=spec.get("src_offset", 0),
                         dst_offset=spec.get("dst_offset", 0), irq=False)
            job.spec = spec
            job.segments = len(split_segments(len(data), job.desc["lanes"],
                                              job.desc["prime_len"], cfg))
            self.check_case(job, data)
            jobs.append(job)
        if not jobs:
            raise AssertionError("TcSeg4Jobs: no jobs in the parameters")
        return jobs

    def check_case(self, job, data):
        """The case holds what it is built for, by the model (before anything is posted)."""
        spec = job.spec
        cfg = self.env.cfg
        want = int(spec.get("min_segments", 1))
        if job.segments < want:
            raise AssertionError(f"{spec['name']}: {job.segments} segments by the model's "
                                 f"split, the case needs {want}")
        if "min_later_out" not in spec and "stream" not in spec:
            return
        cap = job.dst_cap or len(data) + len(data) // 8 + 4096
        desc = make_desc(opcode=Opcode.COMPRESS, format=FORMATS[spec.get("fmt", "gzip")],
                         level=LEVELS[spec.get("level", "fast")],
                         huff=HUFFS[spec.get("huff", "dynamic")], lanes=job.desc["lanes"],
                         prime_len=job.desc["prime_len"], src_len=len(data), dst_cap=cap)
        out, rec, stats = ampmodel.compress(desc, data, cfg)
        if rec["err_code"]:
            raise AssertionError(f"{spec['name']}: the model answers "
                                 f"{ErrCode(rec['err_code']).name}")
        if "stream" in spec:
            problems = sp.case_problems(sp.parse_blocks(out, spec.get("fmt", "gzip")),
                                        spec["stream"])
            if problems:
                raise AssertionError(f"{spec['name']}: the model's stream misses the case: "
                                     + "; ".join(problems))
        if "min_later_out" in spec:
            later = [s["out_bytes"] for s in stats["segments"][1:]]
            if not later or min(later) < int(spec["min_later_out"]):
                raise AssertionError(f"{spec['name']}: segment outputs after the first "
                                     f"{later}, the case needs each at least "
                                     f"{spec['min_later_out']}")
            self.logger.info(f"{spec['name']}: segment outputs {later} after the first "
                             f"(each at least {spec['min_later_out']})")

    def set_memory(self):
        host = self.env.host
        if self.params.get("memory", "bench") == "bench":
            host.set_read_latency(200)
            host.set_write_latency(200)
            host.set_read_reorder(True)
            host.set_max_reads(self.env.cfg.max_rd_outstanding)

    def listen_reads(self, jobs):
        """First and last AR cycle of each job's source reads."""
        self.read_span = {}

        def listen(burst):
            for job in jobs:
                desc = getattr(job, "final_desc", None)
                # A burst's address is bus-aligned: it may start up to a beat below the source.
                if desc and desc["src_addr"] - 64 < burst["addr"] < desc["src_addr"] + \
                        desc["src_len"]:
                    first, _ = self.read_span.get(id(job), (burst["cycle"], 0))
                    self.read_span[id(job)] = (first, burst["cycle"])
                    return
        self.env.host.read_listeners.append(listen)

    def concurrency(self, jobs):
        """Most jobs reading at one time, and the cycles during which that many were."""
        events = []
        for job in jobs:
            span = self.read_span.get(id(job))
            if span:
                events += [(span[0], 1), (span[1] + 1, -1)]
        events.sort()
        most, level, since, cycles = 0, 0, 0, {}
        for cycle, step in events:
            cycles[level] = cycles.get(level, 0) + cycle - since
            level += step
            since = cycle
            most = max(most, level)
        return most, cycles.get(most, 0)

    async def body(self):
        self.env.watchdog.max_cycles = self.max_cycles
        self.set_memory()
        queues = self.queues(int(self.params.get("queues", 1)))
        await self.setup(queues, msi=False)
        self.guard = AmpDstGuard(self.env.host)
        self.dst_writes = Seg4DstWrites(self.env.host)
        jobs = self.make_jobs(queues)
        self.guard.watch(jobs)
        self.listen_reads(jobs)
        mode = self.params.get("mode", "sequential")
        if mode == "together":
            await self.post(jobs, together=True)
            await self.env.wait_jobs(jobs, self.max_cycles)
        elif mode == "sequential":
            for job in jobs:
                await self.post([job])
                await self.env.wait_jobs([job], self.max_cycles)
        else:
            raise AssertionError(f"mode {mode!r}")
        rows = [self.finish(job) for job in jobs]
        self.write_window_checks(jobs, mode == "sequential")
        self.size_rule(jobs)
        self.aggregate(jobs)
        self.check_concurrency(jobs)
        if self.params.get("summary"):
            Path(self.params.get("summary")).write_text(json.dumps({"jobs": rows}, indent=1))

    def finish(self, job) -> dict:
        """One job's summary row, its guard check and its figure."""
        exp = job.expect
        rec = exp.observed
        desc = job.final_desc
        high = self.guard.high.get(id(job))
        past = 0 if high is None else max(0, high - (desc["dst_addr"] + rec["produced"]))
        if past and job.segments == 1:
            for text in self.guard.check(job, rec["produced"]):
                self.env.data_sb.error(text)
        row = {"name": job.get_name(), "segments": job.segments, "src_bytes": len(job.src),
               "produced": rec["produced"], "err_code": rec["err_code"],
               "cycles": exp.latency, "dst_cap": desc["dst_cap"],
               "highest_written": None if high is None else high - desc["dst_addr"],
               "past_produced": past, "doorbell_cycle": exp.doorbell_cycle,
               "source_reads": self.read_span.get(id(job)),
               "record_cycle": exp.record_txn.w_cycle}
        self.logger.info(f"{job.get_name()}: {len(job.src)} B on {job.segments} segments -> "
                         f"{rec['produced']} B in {exp.latency} cycles, highest byte written "
                         f"{row['highest_written']} of cap {desc['dst_cap']}")
        name = job.spec.get("figure")
        if name:
            rate = round(len(job.src) / exp.latency, 3)
            target = job.spec.get("target")
            self.figures.write(f"{name}_{self.env.cfg.name}", rate, "B/cycle", target,
                               better="high", note=self.note(job, rec, exp.latency))
        return row

    def note(self, job, rec, cycles) -> str:
        d = job.desc
        huff = next(k for k, v in HUFFS.items() if v == d["huff"])
        level = next(k for k, v in LEVELS.items() if v == d["level"])
        memory = ("200-cycle reads out of order across IDs, 200-cycle write responses"
                  if self.params.get("memory", "bench") == "bench"
                  else f"{self.params.get('latency', 2)}-cycle memory")
        return (f"{job.spec['input']}, lanes={d['lanes']} ({job.segments} segments) "
                f"huff={huff} level={level} prime={d['prime_len']}; {len(job.src)} B in "
                f"{cycles} cycles, {memory}, output {rec['produced']} B")

    def write_window_checks(self, jobs, sequential: bool):
        for job in jobs:
            problems = self.dst_writes.after_record(job)
            if sequential:
                problems += self.dst_writes.outside_while_running(job)
            for text in problems:
                self.env.data_sb.error(text)

    def size_rule(self, jobs):
        rule = self.params.get("size_rule")
        if not rule:
            return
        name_a, name_b, pct = rule
        by_name = {j.get_name(): j for j in jobs}
        a = by_name[name_a].expect.observed["produced"]
        b = by_name[name_b].expect.observed["produced"]
        share = round(100.0 * a / b, 3)
        fig = self.params.get("size_figure")
        if fig:
            self.figures.write(f"{fig}_{self.env.cfg.name}", share, "%", pct, better="low",
                               note=f"{name_a} {a} B against {name_b} {b} B, same data, same "
                                    f"run")
        if share > pct:
            raise AssertionError(f"{name_a} produced {a} B, {share}% of {name_b}'s {b} B: "
                                 f"above the specification's {pct}%")
        self.logger.info(f"size rule: {name_a} {a} B is {share}% of {name_b} {b} B "
                         f"(at most {pct}%)")

    def check_concurrency(self, jobs):
        want = self.params.get("min_concurrent")
        most, cycles = self.concurrency(jobs)
        self.logger.info(f"at most {most} jobs read their sources at one time, for {cycles} "
                         f"cycles")
        if want is not None and most < int(want):
            raise AssertionError(f"at most {most} jobs read their sources at one time, not "
                                 f"{want}: lanes stayed idle with jobs queued")

    def aggregate(self, jobs):
        name = self.params.get("aggregate")
        if not name:
            return
        first = min(j.expect.doorbell_cycle for j in jobs)
        last = max(j.expect.record_txn.w_cycle for j in jobs)
        total = sum(len(j.src) for j in jobs)
        rate = round(total / (last - first), 3)
        aim = self.params.get("aim")
        most, cycles = self.concurrency(jobs)
        self.figures.write(f"{name}_{self.env.cfg.name}", rate, "B/cycle", None,
                           better="high",
                           note=f"{len(jobs)} jobs, {total} B in {last - first} cycles from "
                                f"the first doorbell to the last record; at most {most} of "
                                f"them reading their sources at one time, for {cycles} "
                                f"cycles"
                                + (f"; design aim {aim} (not a target)" if aim else ""))
