"""Errors and limits of multi-segment compress jobs: a read error inside a later segment, an
abort while several lanes of one job run, output staging slots too small."""

import json
import random
from pathlib import Path

import pyuvm

import ampmodel
import cmp_inputs
import seg_cases
from ampmodel.records import ErrCode, Opcode, make_desc
from ampmodel.segment import split_segments, staging_overflow, staging_slots
from amp_base_test import AmpBaseTest
from amp_job import FORMATS, HUFFS, AmpJob

GUARD = 4096  # guard bytes filled on each side of a destination buffer


@pyuvm.test()
class TcSegErrors(AmpBaseTest):
    """Parameter ``case``:

    * "read_err": a compress job of ``size`` bytes on ``lanes`` lanes with ``prime`` takes
      SLVERR on one source beat ``err_at`` bytes into segment ``err_seg``'s own bytes (default
      segment 2; not its priming range nor another segment's priming). Expected: the job
      ends with RD_SLVERR; the next job of the queue completes normally (full check); the
      share of its source ranges that the job read goes to ``result_file`` (JSON), where the
      pytest side checks that the other lanes stopped (less than ``stop_share``).
    * "abort": the same job without the error; once source bursts of at least three
      segments are in flight, QCTRL.ABORT of its queue is written. Expected: ABORTED,
      QSTATUS.ABORTED set; after it is cleared the next job of the queue completes normally.
    * "overflow": jobs with dst_cap chosen from the model's staging slots (segment.py): one
      whose second segment does not fit its slot although the whole output would fit the
      capacity, one whose first segment does not fit, one with the smallest cap at which all
      fit (a full check) and one with a byte less. Guard bytes around each buffer, and the
      buffer itself, are filled before the job; the guards must be unchanged after it.

    Every job's record is checked against the model by the completion scoreboard (status
    fields only for the failed and aborted jobs, whose counts depend on timing); every data
    write must fall inside a destination buffer (data scoreboard)."""

    max_cycles = 3_000_000

    def job(self, name, data, queue, **kw):
        spec = {"fmt": "raw", "huff": "fixed", "lanes": int(self.params.get("lanes", 4)),
                "prime": int(self.params.get("prime", 8192))}
        spec.update(kw)
        addr = self.env.alloc.alloc("src", len(data), 64, spec.pop("src_offset", 0))
        self.env.host.write(addr, data)
        return AmpJob(name, op="compress", queue=queue, src=data, src_addr=addr, **spec)

    def source_reads(self, lo, hi):
        """Counts source bytes the job's read bursts ask for (a read listener)."""
        lanes = self.env.host.read_if.byte_lanes
        counter = {"bytes": 0}

        def listen(burst):
            if lo <= burst["addr"] < hi:
                counter["bytes"] += burst["len"] * lanes
        self.env.host.read_listeners.append(listen)
        return counter

    async def body(self):
        self.rng = random.Random(self.params.seed)
        host = self.env.host
        host.set_read_latency(int(self.params.get("latency", 200)))
        host.set_read_reorder(True)
        qa, qb = self.queues(2)
        await self.setup([qa, qb])
        self.env.predictor.build_limits = False
        case = self.params.get("case")
        if case == "overflow":
            await self.overflow(qa)
        else:
            await self.stop_job(case, qa, qb)

    async def stop_job(self, case, qa, qb):
        env = self.env
        host = env.host
        regs = env.regs
        size = int(self.params.get("size", 266240))
        data = cmp_inputs.make_input(f"mix:{size}", env.cfg)
        victim = self.job("victim", data, qa, check="partial")
        segs = split_segments(size, victim.desc["lanes"], victim.desc["prime_len"], env.cfg)
        err_seg = int(self.params.get("err_seg", 2))
        if len(segs) <= max(err_seg, 2 if case == "abort" else 1):
            raise AssertionError(f"the job has {len(segs)} segments: too few for the case")
        src = victim.desc["src_addr"]
        reads = self.source_reads(src, src + size)
        side = [self.job(f"side{i}", cmp_inputs.make_input(f"text:{3000 + 500 * i}", env.cfg),
                         qb, lanes=1, prime=0) for i in range(2)]
        if case == "read_err":
            block = host.read_if.byte_lanes * env.cfg.axi_max_burst_beats
            at = src + segs[err_seg].start + int(self.params.get("err_at", 16384))
            lo = at // block * block
            err = host.add_error(lo, lo + block, 2, "read", beats={0}, count=1)
            victim.expect_err = ErrCode.RD_SLVERR
            await self.post([victim] + side, together=True)
            await env.wait_jobs([victim] + side, max_cycles=1_000_000)
            if err.hits != 1:
                raise AssertionError(f"the read error was taken {err.hits} times, not once")
            share = reads["bytes"] / (size + sum(s.prime for s in segs))
            self.logger.info(f"read error at source byte {lo - src} (segment {err_seg}), cycle "
                             f"{err.cycles[0]}; the job read {reads['bytes']} source bytes "
                             f"({share:.2f} of its ranges)")
            # The share is compared with stop_share on the pytest side (result_file), so that
            # the comparison is told apart from every other failure of the case
            Path(self.params.get("result_file")).write_text(json.dumps({"share": share}))
        else:
            victim.expect_err = ErrCode.ABORTED
            await self.post([victim] + side, together=True)

            def segments_in_flight():
                hit = set()
                for burst in host.reads_in_flight.values():
                    off = burst["addr"] - src
                    for seg in segs:
                        if seg.start - seg.prime <= off < seg.start + seg.size:
                            hit.add(seg.index)
                return len(hit)
            await env.wait_for(lambda: segments_in_flight() >= 3,
                               "source reads of three segments in flight", 200000)
            qctrl = await regs.read("QCTRL", qa)
            await regs.write("QCTRL", qctrl | regs.map.pack("QCTRL", ABORT=1), qa)
            await env.wait_jobs([victim] + side, max_cycles=1_000_000)
            status = await regs.read("QSTATUS", qa)
            if not regs.map.field("QSTATUS", "ABORTED", status):
                raise AssertionError(f"QSTATUS {status:#x}: ABORTED not set after the abort")
            await regs.write("QSTATUS", regs.map.pack("QSTATUS", ABORTED=1), qa)
        after = self.job("after", cmp_inputs.make_input("mix:70000", env.cfg), qa, lanes=2,
                         prime=1024, fmt="zlib")
        await self.post([after])
        await env.wait_jobs([after], max_cycles=1_000_000)

    def overflow_jobs(self, qa):
        """(job, expected error) of the overflow case, caps from the model's staging slots
        (ampmodel.segment.staging_overflow): the second segment too large for its slot, the
        first too large for its own, both with a cap the whole output fits; the smallest cap
        at which every segment fits its slot (full check), and one byte less."""
        cfg = self.env.cfg
        size = 131072
        lanes = 2
        prime = 1024
        segs = split_segments(size, lanes, prime, cfg)
        cases = (("second_slot", seg_cases.skewed(size), "second"),
                 ("first_slot", seg_cases.skewed(size)[::-1], "first"),
                 ("tight_fit", cmp_inputs.make_input(f"mix:{size}", cfg), "fit"))
        jobs = []
        for name, data, mode in cases:
            desc = make_desc(opcode=Opcode.COMPRESS, format=FORMATS["gzip"],
                             huff=HUFFS["auto"], lanes=lanes, prime_len=prime, src_len=size,
                             dst_cap=1 << 22)
            out, _, stats = ampmodel.compress(desc, data, cfg)
            ends = [s["start_byte"] for s in stats["segments"][1:]] + [len(out)]
            sizes = [e - s["start_byte"] for s, e in zip(stats["segments"], ends)]

            def first_over(cap):
                return staging_overflow(size, cap, segs, sizes, lanes)
            if mode == "fit":
                cap = len(out)
                while first_over(cap) is not None:
                    cap += 1
                caps = [(f"{name}", cap, None), (f"{name}_less_1", cap - 1, "any")]
            else:
                cap = len(out) + 64
                caps = [(name, cap, 1 if mode == "second" else 0)]
            for label, cap, over in caps:
                got = first_over(cap)
                holds = got is None if over is None else (got is not None and
                                                          over in ("any", got))
                self.logger.info(f"{label}: segment outputs {sizes}, cap {cap}, slots "
                                 f"{staging_slots(size, cap, segs)}, first overflow {got}")
                if not holds or len(out) > cap and over != "any":
                    raise AssertionError(f"{label}: the case does not hold (outputs {sizes}, "
                                         f"cap {cap}, first overflow {got})")
                want = ErrCode.NONE if over is None else ErrCode.OUT_OVERFLOW
                job = self.job(label, data, qa, fmt="gzip", huff="auto", lanes=lanes,
                               prime=prime, dst_cap=cap,
                               check="full" if over is None else "status")
                jobs.append((job, want))
        return jobs

    async def overflow(self, qa):
        env = self.env
        host = env.host
        guards = []
        for job, want in self.overflow_jobs(qa):
            cap = job.dst_cap
            base = env.alloc.alloc("dst", cap + 2 * GUARD, 64)
            dst = base + GUARD
            job.desc["dst_addr"] = dst
            fill = self.rng.randbytes(cap + 2 * GUARD)
            host.write(base, fill)
            guards.append((job, want, base, fill))
            await self.post([job])
            await env.wait_jobs([job], max_cycles=1_000_000)
        for job, want, base, fill in guards:
            rec = job.expect.observed
            if rec["err_code"] != want:
                raise AssertionError(f"{job.get_name()}: error 0x{rec['err_code']:02x}, "
                                     f"expected {ErrCode(want).name}")
            cap = job.dst_cap
            low = bytes(host.read(base, GUARD))
            high = bytes(host.read(base + GUARD + cap, GUARD))
            if low != fill[:GUARD] or high != fill[GUARD + cap:]:
                raise AssertionError(f"{job.get_name()}: bytes outside [dst, dst + cap) changed")
            self.logger.info(f"{job.get_name()}: error 0x{rec['err_code']:02x}, produced "
                             f"{rec['produced']} of cap {cap}; guard bytes unchanged")
