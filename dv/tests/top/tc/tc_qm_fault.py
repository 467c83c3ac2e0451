"""A queue whose completion-record write fails dispatches nothing more: neither the job behind a
nop whose record write failed nor a job already in the descriptor cache when the fault came
(doc/units/queue_manager.rst, "Nop fence" and "Completion")."""

import pyuvm

import gen_inf_cases
from amp_base_test import AmpBaseTest
from amp_job import AmpJob
from amp_mem_error import RESP_SLVERR

# Cycles the held job is watched for source reads once an inflate lane is free.
WATCH = 4000
POLL = 100


@pyuvm.test()
class TcQmFault(AmpBaseTest):
    """A long decompress job on queue B takes the inflate lane (bring-up has one). Then on
    queue A, posted together: with ``case`` "nop" a nop whose record write answers SLVERR,
    with ``case`` "job" a short compress job whose record write answers SLVERR; behind it a
    decompress job (the held job), which waits for the inflate lane in the descriptor cache.
    The record error faults queue A (QSTATUS.FAULT) while the held job waits. The rules
    checked: a nop whose record write fails does not release its fence, and a faulted queue
    dispatches nothing more; so once queue B's job has completed and the lane is free, the
    held job makes no source read for WATCH cycles and has no record. The fault stays set;
    the held job and the failed record are then taken off the scoreboards (the queue is left
    faulted). Queue B's job is checked in full."""

    max_cycles = 2_000_000

    async def body(self):
        env = self.env
        host = env.host
        regs = env.regs
        case = self.params.get("case", "job")
        qa, qb = self.queues(2)
        await self.setup([qa, qb], ring_log2=4)
        long_data = gen_inf_cases.text_binary_mix(40000, 777)
        busy = AmpJob("busy", op="decompress", queue=qb, fmt="raw",
                      src=gen_inf_cases.zlib_stream(long_data, 0, "default", "raw"))
        await self.post([busy])
        cmpl = env.alloc.alloc("cmpl", 32, 32)
        err = host.add_error(cmpl, cmpl + 32, RESP_SLVERR, "write", count=1)
        text = gen_inf_cases.case("text100000.txt")
        if case == "nop":
            first = AmpJob("failed_nop", op="nop", queue=qa, cmpl_addr=cmpl)
        else:
            first = AmpJob("failed_record", op="compress", queue=qa, src=text[:300],
                           fmt="raw", cmpl_addr=cmpl)
        held_data = text[5000:7000]
        held = AmpJob("held", op="decompress", queue=qa, fmt="zlib",
                      src=gen_inf_cases.zlib_stream(held_data, 6, "fixed", "zlib"))
        reads = []
        host.read_listeners.append(reads.append)
        await self.post([first, held], together=True)
        for _ in range(400):
            status = await regs.read("QSTATUS", qa)
            if regs.map.field("QSTATUS", "FAULT", status):
                break
            await env.clocks.cycles(POLL)
        else:
            raise AssertionError(f"queue {qa}: QSTATUS.FAULT not set after the record write "
                                 f"error ({err.hits} hits)")
        if busy.expect.done.is_set():
            raise AssertionError("queue B's job ended before queue A's fault: the held job "
                                 "did not wait in the cache")
        env.cmpl_sb.drop(first.expect)
        await env.wait_jobs([busy], self.max_cycles)
        for _ in range(WATCH // POLL):
            await env.clocks.cycles(POLL)
            await regs.read("QSTATUS", qa)
        host.read_listeners.remove(reads.append)
        desc = held.final_desc
        src = [r for r in reads
               if desc["src_addr"] <= r["addr"] < desc["src_addr"] + desc["src_len"]]
        errors = []
        if src:
            errors.append(f"the held job of faulted queue {qa} was dispatched: {len(src)} "
                          f"source read bursts, the first at cycle {src[0]['cycle']}")
        if held.expect.observed is not None:
            errors.append(f"the held job of faulted queue {qa} wrote a record")
        status = await regs.read("QSTATUS", qa)
        if not regs.map.field("QSTATUS", "FAULT", status):
            errors.append(f"queue {qa}: QSTATUS.FAULT cleared without a write")
        env.cmpl_sb.drop(held.expect)
        if errors:
            raise AssertionError("; ".join(errors))
