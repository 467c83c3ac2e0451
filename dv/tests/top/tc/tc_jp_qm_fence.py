"""Nop fence: jobs behind a nop start only after every job before it has completed."""

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_dispatch_log import AmpDispatchLog
from amp_job import AmpJob


@pyuvm.test()
class TcJpQmFence(AmpBaseTest):
    """One queue gets: a long compress job, a short decompress job, a nop, a short compress
    and a short decompress job, a second nop, a decompress job. The engines behind the fence
    are free (the long job holds one compression lane), so without the fence the later jobs
    would start at once. doc/units/queue_manager.rst (*Nop fence*): the first source read of a
    job posted behind a nop comes after the AW of the nop's completion record and after the
    records of all earlier jobs of the queue. A second queue runs jobs meanwhile, which the
    fence must not hold back (one of them must complete before the first nop's record)."""

    max_cycles = 1_000_000

    async def body(self):
        env = self.env
        qa, qb = self.queues(2)
        await self.setup([qa, qb], ring_log2=4)
        text = gen_inf_cases.case("text100000.txt")
        size = 16000 if env.cfg.name == "server" else 8000

        def dec(name, q, lo):
            return AmpJob(name, op="decompress", queue=q, fmt="zlib",
                          src=gen_inf_cases.zlib_stream(text[lo:lo + 500], 6, "fixed", "zlib"))

        seq = [AmpJob("long", op="compress", queue=qa, src=text[:size], fmt="raw"),
               dec("dec0", qa, 30000),
               AmpJob("nop1", op="nop", queue=qa),
               AmpJob("cmp1", op="compress", queue=qa, src=text[40000:40300], fmt="zlib"),
               dec("dec1", qa, 41000),
               AmpJob("nop2", op="nop", queue=qa),
               dec("dec2", qa, 42000)]
        other = [dec(f"b{i}", qb, 43000 + 600 * i) for i in range(3)]
        log = AmpDispatchLog(env.host)
        log.watch(seq + other)
        await self.post(seq, together=True)
        await self.post(other, together=True)
        await env.wait_jobs(seq + other, max_cycles=800000)
        before = []
        report = []
        problems = []
        for job in seq:
            exp = job.expect
            if job.opcode == 0:  # nop: a fence for everything after it
                fence = exp.record_txn.aw_cycle
                fence_name = job.get_name()
                fenced = [b for b in before if b.opcode != 0]
            elif before and any(b.opcode == 0 for b in before):
                start = log.started(job)
                if start is None:
                    raise AssertionError(f"{job.get_name()}: no source read seen")
                last_job = max(fenced, key=lambda b: b.expect.record_txn.aw_cycle)
                last_rec = last_job.expect.record_txn.aw_cycle
                if start <= last_rec:
                    problems.append(f"{job.get_name()} read its source at {start}, before "
                                    f"{last_job.get_name()} (before {fence_name}) had its "
                                    f"record AW at {last_rec}")
                if start <= fence:
                    problems.append(f"{job.get_name()} read its source at {start}, not after "
                                    f"{fence_name}'s record AW at {fence} (records of the jobs "
                                    f"before it: last AW at {last_rec})")
                report.append(f"{job.get_name()} start {start}, {fence_name} record AW {fence}, "
                              f"last earlier job record AW {last_rec}")
            before.append(job)
        nop1_end = seq[2].expect.record_txn.aw_cycle
        if not any(j.expect.record_txn.aw_cycle < nop1_end for j in other):
            raise AssertionError(f"no job of queue {qb} completed before queue {qa}'s first "
                                 f"nop at {nop1_end}: the fence held another queue")
        self.logger.info("; ".join(report))
        if problems:
            raise AssertionError("; ".join(problems))
